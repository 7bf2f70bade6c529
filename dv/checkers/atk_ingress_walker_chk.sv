module atk_ingress_walker_chk (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] state_reg,
    input logic        heartbeat_emit,
    input logic        pkt_emit,
    input logic        act_msg,
    input logic        act_end,
    input logic        act_step,
    input logic        cur_valid_reg,
    input logic        len_known_reg,
    input logic [17:0] msg_ptr_reg,
    input logic [17:0] beat_base_reg,
    input logic [15:0] index_reg,
    input logic [15:0] count_reg,
    input logic        flush_reg,
    input logic        realign,
    input logic        pending_reg,
    input logic        start_beat,
    input logic        beat_valid,
    input logic        beat_ready,
    input logic        desc_ready,
    input logic        desc_valid,
    input logic        admr_ready,
    input logic        admr_valid
);

  localparam logic [1:0] ST_WALK = 2'd2;

  a_one_event :
  assert property (@(posedge clk) disable iff (rst) $onehot0({heartbeat_emit, pkt_emit, act_msg, act_end}))
  else $error("atk_ingress_walker_chk: two events in one cycle");

  a_step_in_walk :
  assert property (@(posedge clk) disable iff (rst) act_step |-> state_reg == ST_WALK)
  else $error("atk_ingress_walker_chk: message step outside a packet");

  // a length field may start at most one byte before the current beat
  a_window :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_WALK && cur_valid_reg && !len_known_reg |-> msg_ptr_reg + 18'd1 >= beat_base_reg)
  else $error("atk_ingress_walker_chk: message start left the beat window");

  a_index :
  assert property (@(posedge clk) disable iff (rst) state_reg == ST_WALK |-> index_reg <= count_reg)
  else $error("atk_ingress_walker_chk: more messages than the count");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (rst) flush_reg |-> !(realign && (pending_reg || start_beat)))
  else $error("atk_ingress_walker_chk: payload flush met a realigned beat");

  a_fifo_pops :
  assert property (@(posedge clk) disable iff (rst)
      (!beat_ready || beat_valid) && (!desc_ready || desc_valid) && (!admr_ready || admr_valid))
  else $error("atk_ingress_walker_chk: pop of an empty FIFO");

endmodule

bind atk_ingress_walker atk_ingress_walker_chk chk (
    .clk           (clk),
    .rst           (rst),
    .state_reg     (state_reg),
    .heartbeat_emit(heartbeat_emit),
    .pkt_emit      (pkt_emit),
    .act_msg       (act_msg),
    .act_end       (act_end),
    .act_step      (act_step),
    .cur_valid_reg (cur_valid_reg),
    .len_known_reg (len_known_reg),
    .msg_ptr_reg   (msg_ptr_reg),
    .beat_base_reg (beat_base_reg),
    .index_reg     (index_reg),
    .count_reg     (count_reg),
    .flush_reg     (flush_reg),
    .realign       (realign),
    .pending_reg   (pending_reg),
    .start_beat    (start_beat),
    .beat_valid    (beat_valid),
    .beat_ready    (beat_ready),
    .desc_ready    (desc_ready),
    .desc_valid    (desc_valid),
    .admr_ready    (admr_ready),
    .admr_valid    (admr_valid)
);
