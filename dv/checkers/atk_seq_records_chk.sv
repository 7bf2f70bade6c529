`include "atk_seq_list.vh"

module atk_seq_records_chk (
    input logic                        clk,
    input logic                        rst,
    input logic                        hole_valid,
    input logic                        hole_pop,
    input logic [`ATK_SEQ_HOLES_W-1:0] hole_count,
    input logic [                 3:0] drop_count
);

  // QUEUES
  a_hole_room :
  assert property (@(posedge clk) disable iff (rst) hole_valid |-> int'(hole_count) < `ATK_SEQ_HOLES || hole_pop)
  else $error("atk_seq_records_chk: hole record pushed into a full queue");

  a_hole_count :
  assert property (@(posedge clk) disable iff (rst) int'(hole_count) <= `ATK_SEQ_HOLES)
  else $error("atk_seq_records_chk: hole queue count %0d", hole_count);

  a_drop_count :
  assert property (@(posedge clk) disable iff (rst) drop_count <= 4'd8)
  else $error("atk_seq_records_chk: drop queue count %0d", drop_count);

endmodule

bind atk_seq_records atk_seq_records_chk u_atk_seq_records_chk (
    .clk       (clk),
    .rst       (rst),
    .hole_valid(hole_valid),
    .hole_pop  (hole_pop),
    .hole_count(hole_count_reg),
    .drop_count(drop_count_reg)
);
