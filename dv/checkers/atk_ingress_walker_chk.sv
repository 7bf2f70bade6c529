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
    input logic        admr_valid,
    input logic        cut_reg,
    input logic        act_cut,
    input logic        packet_open,
    input logic [ 4:0] feed_reg,
    input logic        m_abandon_valid,
    input logic [31:0] abandoning,
    input logic        pl_push,
    input logic [ 2:0] pl_count
);

  localparam logic [1:0] ST_WALK = 2'd2;

  // CYCLES SINCE RESET
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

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

  // A packet cut off before its first message releases none and ends at once.
  a_cut_silent :
  assert property (@(posedge clk) disable iff (rst) act_msg |-> !(cut_reg && index_reg == 16'd0))
  else $error("atk_ingress_walker_chk: message released after its packet was cut off");

  a_cut_ends :
  assert property (@(posedge clk) disable iff (rst)
      state_reg == ST_WALK && cut_reg && index_reg == 16'd0 |-> act_end && act_cut)
  else $error("atk_ingress_walker_chk: cut packet did not end at once");

  a_abandon_after_end :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 && m_abandon_valid |-> $past(act_end && act_cut))
  else $error("atk_ingress_walker_chk: abandon mark without the END of a cut packet");

  a_pl_room :
  assert property (@(posedge clk) disable iff (rst) pl_push |-> pl_count < 3'd6)
  else $error("atk_ingress_walker_chk: payload pushed into a full FIFO");

  a_cut_shown :
  assert property (@(posedge clk) disable iff (rst) packet_open && cut_reg |-> abandoning[feed_reg])
  else $error("atk_ingress_walker_chk: open cut packet not shown as abandoning");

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
    .admr_valid    (admr_valid),
    .cut_reg       (cut_reg),
    .act_cut       (act_cut),
    .packet_open   (packet_open),
    .feed_reg      (feed_reg),
    .m_abandon_valid(m_abandon_valid),
    .abandoning    (abandoning),
    .pl_push       (pl_push),
    .pl_count      (pl_count)
);
