`include "atk_seq_list.vh"

module atk_seq_holes_chk (
    input logic                          clk,
    input logic                          rst,
    input logic                          feed_enable,
    input logic                          step_valid,
    input logic                          step_ready,
    input logic [       `ATK_SQT_W-1:0]  step_data,
    input logic                          hole_valid,
    input logic [      `ATK_SQLH_W-1:0]  hole_data,
    // row writes of the slot table and the rows the unit takes as L's
    input logic                          write_valid,
    input logic [ `ATK_SEQ_ENTRY_W-1:0]  write_entry,
    input logic [   2*`ATK_TQ_W+1:0]     write_reveal,
    input logic                          reveal_known,
    input logic [ `ATK_SEQ_ENTRY_W-1:0]  reveal_entry,
    input logic [   2*`ATK_TQ_W+1:0]     reveal_row,
    input logic                          named_use,       // a loss takes the kept row for its named entry
    input logic [ `ATK_SEQ_ENTRY_W-1:0]  named_entry,
    input logic                          cut_fetch,
    input logic [ `ATK_SEQ_ENTRY_W-1:0]  cut_entry,
    input logic [     `ATK_TQ_W+1:0]     cut_row          // line and packet time of L's item
);

  localparam int ROW_W = 2 * `ATK_TQ_W + 2;

  // STEP REQUEST
  a_step_hold :
  assert property (@(posedge clk) disable iff (rst) step_valid && !step_ready |=> step_valid && $stable(step_data))
  else $error("atk_seq_holes_chk: step request dropped or changed while waiting");

  // HOLE RECORDS
  logic [`ATK_SEQ_KEY_W-1:0] span;

  assign span = hole_data[`ATK_SQLH_TO] - hole_data[`ATK_SQLH_FROM];

  a_hole_order :
  assert property (@(posedge clk) disable iff (rst) hole_valid |-> !span[`ATK_SEQ_KEY_W-1])
  else $error("atk_seq_holes_chk: hole record ends below its first number");

  a_hole_kind :
  assert property (@(posedge clk) disable iff (rst) hole_valid |-> hole_data[`ATK_SQLH_GAP] || hole_data[`ATK_SQLH_LOST])
  else $error("atk_seq_holes_chk: hole record with neither a gap nor a lost record");

  // ROWS OF THE TABLE
  // The shadow holds the reveal of every row written since reset. Rows set
  // by a testbench without a write are not known and not checked.
  logic [ROW_W-1:0] shadow[`ATK_SEQ_ENTRIES];
  logic [`ATK_SEQ_ENTRIES-1:0] shadow_valid;

  always_ff @(posedge clk) begin
    if (rst) shadow_valid <= '0;
    else if (write_valid) shadow_valid[write_entry] <= 1'b1;
    if (write_valid) shadow[write_entry] <= write_reveal;
  end

  a_reveal_current :
  assert property (@(posedge clk) disable iff (rst)
      reveal_known && shadow_valid[reveal_entry] |-> reveal_row == shadow[reveal_entry])
  else $error("atk_seq_holes_chk: L's row of entry %0d taken as known but the table holds another", reveal_entry);

  a_named_current :
  assert property (@(posedge clk) disable iff (rst)
      named_use && shadow_valid[named_entry] |-> reveal_row == shadow[named_entry])
  else $error("atk_seq_holes_chk: loss takes the kept row of entry %0d but the table holds another", named_entry);

  a_fetch_current :
  assert property (@(posedge clk) disable iff (rst)
      $fell(cut_fetch) && $past(feed_enable && !rst) && shadow_valid[cut_entry] |->
      cut_row == shadow[cut_entry][`ATK_TQ_W+1:0])
  else $error("atk_seq_holes_chk: loss took a fetched row of entry %0d that the table no longer holds", cut_entry);

endmodule

bind atk_seq_holes atk_seq_holes_chk u_atk_seq_holes_chk (
    .clk         (clk),
    .rst         (rst),
    .feed_enable (feed_enable),
    .step_valid  (step_valid),
    .step_ready  (step_ready),
    .step_data   (step_data),
    .hole_valid  (hole_valid),
    .hole_data   (hole_data),
    .write_valid (write_valid),
    .write_entry (write_entry),
    .write_reveal(write_reveal),
    .reveal_known(reveal_known),
    .reveal_entry(reveal_entry_reg),
    .reveal_row  ({reveal_time_reg, reveal_line_reg, reveal_packet_reg}),
    .named_use   (lost_valid && named && named_valid && named_read && !named_written),
    .named_entry (named_entry),
    .cut_fetch   (cut_fetch_reg),
    .cut_entry   (cut_entry_reg),
    .cut_row     ({cut_line_reg[0], cut_packet_reg[0]})
);
