// Bound checker of the lane's stream scheduler.
module atk_out_stream_chk #(
    parameter int LANE_SLOTS = 8,
    parameter int SLOT_W = 3,
    parameter int BEAT_W = 4
) (
    input logic clk,
    input logic rst,
    input logic st_any,
    input logic st_slot_done,
    input logic [SLOT_W-1:0] st_slot,
    input logic [BEAT_W-1:0] st_beat,
    input logic [BEAT_W-1:0] slot_end_reg[LANE_SLOTS],
    input logic [LANE_SLOTS-1:0] slot_ready_reg
);

  // The per-feed end flag must agree with the beat and the slot's end
  // whenever the feed is picked.
  a_slot_end :
  assert property (@(posedge clk) disable iff (rst)
      st_any |-> st_slot_done == (st_beat == slot_end_reg[st_slot]))
  else $error("atk_out_stream_chk: slot %0d beat %0d end flag wrong", st_slot, st_beat);

  a_pick_ready :
  assert property (@(posedge clk) disable iff (rst) st_any |-> slot_ready_reg[st_slot]);

endmodule

bind atk_out_stream atk_out_stream_chk #(
    .LANE_SLOTS(LANE_SLOTS),
    .SLOT_W(SLOT_W),
    .BEAT_W(BEAT_W)
) u_atk_out_stream_chk (
    .*
);
