`include "atk_defs.vh"

module atk_seq_feed_chk #(
    parameter int IDX_W = 32
) (
    input logic                      clk,
    input logic                      rst,
    input logic [               2:0] ins_valid,
    input logic [       3*IDX_W-1:0] ins_key,
    input logic [3*`ATK_CNT16_W-1:0] ins_count,
    input logic [ 3*`ATK_CELL_W-1:0] ins_cell,
    input logic [   3*`ATK_TQ_W-1:0] ins_tq,
    input logic [       3*IDX_W-1:0] hold_keys,
    input logic [   3*`ATK_TQ_W-1:0] hold_times,
    input logic [       3*IDX_W-1:0] line_keys,
    input logic [3*`ATK_CNT16_W-1:0] line_count,
    input logic [ 3*`ATK_CELL_W-1:0] line_cells,
    input logic [   3*`ATK_TQ_W-1:0] line_times
);

  localparam int CNT_W = `ATK_CNT16_W;
  localparam int CELL_W = `ATK_CELL_W;
  localparam int TQ_W = `ATK_TQ_W;

  // The index and the hole timer read a held packet from the line registers,
  // so these must carry what the decision inserts.
  for (genvar l = 0; l < 3; l++) begin : g_line
    a_hold_fields :
    assert property (@(posedge clk) disable iff (rst) ins_valid[l] |->
        hold_keys[l*IDX_W+:IDX_W] == ins_key[l*IDX_W+:IDX_W] &&
        hold_times[l*TQ_W+:TQ_W] == ins_tq[l*TQ_W+:TQ_W])
    else $error("line %0d: hole timer key or time differs from the insert", l);

    a_line_fields :
    assert property (@(posedge clk) disable iff (rst) ins_valid[l] |=>
        line_keys[l*IDX_W+:IDX_W] == $past(
        ins_key[l*IDX_W+:IDX_W]
    ) && line_count[l*CNT_W+:CNT_W] == $past(
        ins_count[l*CNT_W+:CNT_W]
    ) && line_cells[l*CELL_W+:CELL_W] == $past(
        ins_cell[l*CELL_W+:CELL_W]
    ) && line_times[l*TQ_W+:TQ_W] == $past(
        ins_tq[l*TQ_W+:TQ_W]
    ))
    else $error("line %0d: line registers differ from the insert a cycle before", l);
  end

endmodule

bind atk_seq_feed atk_seq_feed_chk #(
    .IDX_W(IDX_W)
) u_atk_seq_feed_chk (
    .clk(clk),
    .rst(rst),
    .ins_valid(ins_valid),
    .ins_key(ins_key),
    .ins_count(ins_count),
    .ins_cell(ins_cell),
    .ins_tq(ins_tq),
    .hold_keys(hold_keys),
    .hold_times(hold_times),
    .line_keys(key_bus),
    .line_count(count_bus),
    .line_cells(cell_bus),
    .line_times(time_bus)
);
