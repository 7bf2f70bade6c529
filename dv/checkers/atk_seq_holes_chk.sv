`include "atk_seq_list.vh"

module atk_seq_holes_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   step_valid,
    input logic                   step_ready,
    input logic [ `ATK_SQT_W-1:0] step_data,
    input logic                   hole_valid,
    input logic [`ATK_SQLH_W-1:0] hole_data
);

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

endmodule

bind atk_seq_holes atk_seq_holes_chk u_atk_seq_holes_chk (
    .clk       (clk),
    .rst       (rst),
    .step_valid(step_valid),
    .step_ready(step_ready),
    .step_data (step_data),
    .hole_valid(hole_valid),
    .hole_data (hole_data)
);
