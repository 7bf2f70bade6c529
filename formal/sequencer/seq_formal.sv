`include "atk_defs.vh"

module seq_formal (
    input logic            clk,
    input logic [2:0]      ev_valid,
    input logic [2:0][1:0] ev_kind_in,
    input logic [2:0][4:0] ev_first_in,
    input logic [2:0][1:0] ev_count_in,   // 0 makes a PKT a heartbeat
    input logic [1:0]      now_step,      // tq units added in this cycle
    input logic            po_ready_in,
    input logic [1:0]      window_pick,
    input logic [2:0]      time_pick      // reorder, recover and drain timeouts, 0 or 1 ns
);

  localparam int SEQ_W = 8;
  localparam int FEED = 1;
  localparam int LAT = `ATK_SEQ_LAT;
  localparam int NUMBERS = 32;

  // RESET
  // Reset is held for three cycles. Requests that the release step and the
  // index register in a reset cycle from the state before it, and starts
  // that the session unit decodes then, are cleared only by the later
  // reset cycles. The task reset1 holds reset for one cycle, and so do the
  // tasks that start every register at zero, which have no state from
  // before the reset. Events start once the registered feed entry shows
  // the feed enabled.
`ifdef ATK_FORMAL_RESET1
  localparam int RESET_CYCLES = 1;
`else
  localparam int RESET_CYCLES = 3;
`endif

  logic [2:0] age_reg = 3'd0;
  logic rst;
  logic running;

  always_ff @(posedge clk) if (age_reg != 3'd7) age_reg <= age_reg + 3'd1;

  assign rst = age_reg < 3'(RESET_CYCLES);
  assign running = age_reg > 3'(RESET_CYCLES);

  // CONFIGURATION
  logic [6:0] window;
  logic [`ATK_FT_W-1:0] cfg_feed;

  assign window = 7'(window_pick) + 7'd1;

  always_comb begin
    cfg_feed = '0;
    cfg_feed[`ATK_FT_ENABLE] = 1'b1;
    cfg_feed[`ATK_FT_LINE_EN] = 3'b111;
    cfg_feed[`ATK_FT_PORT_A] = 3'd0;
    cfg_feed[`ATK_FT_PORT_B] = 3'd1;
    cfg_feed[`ATK_FT_PORT_R] = 3'd2;
    cfg_feed[`ATK_FT_WINDOW] = window;
    cfg_feed[`ATK_FT_START_SEQ] = 64'd1;
    cfg_feed[`ATK_FT_REORDER_TO] = {31'd0, time_pick[0]};
    cfg_feed[`ATK_FT_RECOVER_TO] = {31'd0, time_pick[1]};
    cfg_feed[`ATK_FT_DRAIN_TO] = {31'd0, time_pick[2]};
    cfg_feed[`ATK_FT_SILENCE_TO] = 32'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst) assume (window_pick == $past(window_pick) && time_pick == $past(time_pick));
  end

  always_comb assume (window_pick != 2'd0);

  // BLOCK TIME
  // Time only grows, by up to three tq units a cycle.
  logic [7:0] now_reg = 8'd0;
  logic [63:0] now_ts;

  always_ff @(posedge clk) now_reg <= now_reg + 8'(now_step);

  assign now_ts = {42'd0, now_reg, 14'd0};

  always_comb assume (now_reg < 8'd200);

  // DESIGN
  logic [2:0] vd_valid;
  logic [5:0] vd_data;
  logic po_valid;
  logic po_ready;
  logic [`ATK_PO_W-1:0] po_data;
  logic rec_valid;
  logic [1:0] rec_ring;
  logic [`ATK_REC_W-1:0] rec_data;
  logic [3*`ATK_EV_W-1:0] ev_data;

  atk_sequencer #(
      .FEED       (FEED),
      .NUM_PORTS  (3),
      .SEQ_W      (SEQ_W),
      .INDEX_DEPTH(8),
      .LIST_DEPTH (8)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .s_ev_valid (ev_valid),
      .s_ev_data  (ev_data),
      .cfg_feed   (cfg_feed),
      .now_ts     (now_ts),
      .m_vd_valid (vd_valid),
      .m_vd_data  (vd_data),
      .m_po_valid (po_valid),
      .m_po_ready (po_ready),
      .m_po_data  (po_data),
      .m_rec_valid(rec_valid),
      .m_rec_ready(1'b1),
      .m_rec_ring (rec_ring),
      .m_rec_data (rec_data),
      .m_rec_drop (),
      .m_sk_valid (),
      .m_sk_data  (),
      .cnt_feed   (),
      .passing    ()
  );

  // LINE STATE
  logic [2:0] open_reg;
  logic [4:0] first_reg[3];
  logic [1:0] count_reg[3];
  logic [1:0] index_reg[3];
  logic [1:0] spacing_reg[3];  // cycles since the line's last start, up to 3
  logic started_reg;  // session 1 has begun
  logic quiet_reg;  // no event sent since reset

  // EVENTS
  // Each line is on the port of its own number. The session follows from
  // the first number. Session 1 keeps to 16 to 31 and session 2 to 0 to 15,
  // so the sessions never share a number. Packet times are zero.
  logic [2:0] ev_pkt;  // admitted packet
  logic [2:0] ev_beat;
  logic [2:0] ev_start;  // PKT, heartbeat or REFUSED
  logic [2:0] ev_msg;
  logic [2:0] ev_end;
  logic [`ATK_EV_W-1:0] ev[3];

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      ev_start[l] = ev_valid[l] && (ev_kind_in[l] == `ATK_EV_PKT || ev_kind_in[l] == `ATK_EV_REFUSED);
      ev_pkt[l] = ev_valid[l] && ev_kind_in[l] == `ATK_EV_PKT && ev_count_in[l] != 2'd0;
      ev_beat[l] = ev_valid[l] && ev_kind_in[l] == `ATK_EV_PKT && ev_count_in[l] == 2'd0;
      ev_msg[l] = ev_valid[l] && ev_kind_in[l] == `ATK_EV_MSG;
      ev_end[l] = ev_valid[l] && ev_kind_in[l] == `ATK_EV_END;

      ev[l] = '0;
      ev[l][`ATK_EV_KIND] = ev_kind_in[l];
      ev[l][`ATK_EV_FEED] = 5'(FEED);
      ev[l][`ATK_EV_LINE] = 2'(l);
      case (ev_kind_in[l])
        `ATK_EV_MSG: ev[l][`ATK_EV_INDEX] = 16'(index_reg[l]);
        `ATK_EV_END: begin
          ev[l][`ATK_EV_INDEX] = 16'(index_reg[l]);
          ev[l][`ATK_EV_TRUNC] = index_reg[l] != count_reg[l];
        end
        default: begin
          ev[l][`ATK_EV_HEARTBEAT] = ev_kind_in[l] == `ATK_EV_PKT && ev_count_in[l] == 2'd0;
          ev[l][`ATK_EV_CELL] = ev_pkt[l] ? {3'd0, ev_count_in[l], ev_first_in[l]} : 10'd0;
          ev[l][`ATK_EV_COUNT] = 16'(ev_count_in[l]);
          ev[l][`ATK_EV_SEQ] = 64'(ev_first_in[l]);
          ev[l][`ATK_EV_SESSION] = ev_first_in[l][4] ? 80'd1 : 80'd2;
        end
      endcase
      ev_data[l*`ATK_EV_W+:`ATK_EV_W] = ev[l];
    end
  end

  // LEGAL EVENTS
  // A line sends PKT, MSG in index order and END, may end a packet early,
  // and starts at most once every three cycles. Session 1 begins before any
  // other session is seen.
  always_comb begin
    if (!running) assume (ev_valid == 3'b000);
    for (int l = 0; l < 3; l++) begin
      if (ev_start[l]) begin
        assume (!open_reg[l] && spacing_reg[l] == 2'd3);
        assume ({1'b0, ev_first_in[l][3:0]} + 5'(ev_count_in[l]) <= 5'd16);
        if (!started_reg) assume (ev_first_in[l][4]);
      end
      if (ev_valid[l] && ev_kind_in[l] == `ATK_EV_REFUSED) assume (ev_count_in[l] != 2'd0);
      if (ev_msg[l]) assume (open_reg[l] && index_reg[l] != count_reg[l]);
      if (ev_end[l]) assume (open_reg[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      if (rst) begin
        open_reg[l] <= 1'b0;
        spacing_reg[l] <= 2'd3;
      end else begin
        if (ev_start[l]) spacing_reg[l] <= 2'd1;
        else if (spacing_reg[l] != 2'd3) spacing_reg[l] <= spacing_reg[l] + 2'd1;
        if (ev_pkt[l]) begin
          open_reg[l] <= 1'b1;
          first_reg[l] <= ev_first_in[l];
          count_reg[l] <= ev_count_in[l];
          index_reg[l] <= 2'd0;
        end
        if (ev_msg[l]) index_reg[l] <= index_reg[l] + 2'd1;
        if (ev_end[l]) open_reg[l] <= 1'b0;
      end
    end
    if (rst) started_reg <= 1'b0;
    else if (ev_start != 3'b000) started_reg <= 1'b1;
    if (rst) quiet_reg <= 1'b1;
    else if (ev_valid != 3'b000) quiet_reg <= 1'b0;
  end

  // KNOWN FAULTS LEFT OUT
  // The task past keeps away the trigger of the fault that bmc finds
  // first, so that it can look deeper. A REFUSED event there comes neither
  // in the cycle of a start on an earlier line nor in the two cycles after
  // any start.
  logic [1:0] recent_start_reg;  // a PKT in the last two cycles

  always_ff @(posedge clk) recent_start_reg <= rst ? 2'b00 : {recent_start_reg[0], ev_pkt != 3'b000};

`ifdef ATK_FORMAL_PAST
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (ev_valid[l] && ev_kind_in[l] == `ATK_EV_REFUSED) begin
        assume (recent_start_reg == 2'b00);
        for (int e = 0; e < l; e++) assume (!ev_pkt[e]);
      end
    end
  end
`endif

  // START OF SESSION 1
  // The first PKT, heartbeat or REFUSED event in line order sets the
  // session's expected number.
  logic [4:0] start_number;

  always_comb begin
    start_number = 5'd16;
    for (int l = 2; l >= 0; l--) if (ev_start[l]) start_number = ev_first_in[l];
  end

  // OUTCOME PORT
  // The port may stall only while at most one ended packet is owed its
  // outcome, so it takes outcomes as fast as packets end. A packet cut by a
  // session flush gets its outcome before its END, so the count of ended
  // packets stops at zero, and an outcome is checked against the packets
  // started instead.
  logic [5:0] owed_reg;  // ended packets without an outcome
  logic [5:0] pending_reg;  // admitted packets without an outcome
  logic po_take;
  logic [1:0] ends;
  logic [1:0] starts;

  assign po_ready = po_ready_in;
  assign po_take = po_valid && po_ready;
  assign ends = 2'(ev_end[0]) + 2'(ev_end[1]) + 2'(ev_end[2]);
  assign starts = 2'(ev_pkt[0]) + 2'(ev_pkt[1]) + 2'(ev_pkt[2]);

  always_comb if (owed_reg >= 6'd2) assume (po_ready_in);

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_reg <= 6'd0;
      pending_reg <= 6'd0;
    end else begin
      owed_reg <= (owed_reg + 6'(ends) == 6'd0) ? 6'd0 : owed_reg + 6'(ends) - 6'(po_take);
      pending_reg <= pending_reg + 6'(starts) - 6'(po_take);
    end
  end

  // MESSAGES ALONG THE VERDICT DELAY
  logic [2:0] pipe_valid_reg[LAT];
  logic [4:0] pipe_number_reg[LAT][3];

  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      pipe_valid_reg[0][l] <= !rst && ev_msg[l];
      pipe_number_reg[0][l] <= first_reg[l] + 5'(index_reg[l]);
    end
    for (int s = 1; s < LAT; s++) begin
      pipe_valid_reg[s] <= rst ? 3'b000 : pipe_valid_reg[s-1];
      pipe_number_reg[s] <= pipe_number_reg[s-1];
    end
  end

  // SHADOW STATE
  logic [NUMBERS-1:0] streamed_reg;
  logic [NUMBERS-1:0] lost_reg;
  logic [NUMBERS-1:0] joined_reg;
  logic [NUMBERS-1:0] received_reg;  // joined, or taken first on the recovery line
  logic [4:0] begin_reg[2];  // first expected number, session 1 then 2
  logic [5:0] run_next_reg[2];  // one past the session's last streamed number
  logic [5:0] lost_next_reg[2];  // one past its last lost number

  function automatic logic session_of(logic [4:0] number);
    return !number[4];
  endfunction

  function automatic logic [NUMBERS-1:0] span(logic [5:0] low, logic [5:0] high);
    for (int n = 0; n < NUMBERS; n++) span[n] = 6'(n) >= low && 6'(n) <= high;
  endfunction

  // VERDICTS
  logic [2:0] vd_first;
  logic [NUMBERS-1:0] joined_next;
  logic [NUMBERS-1:0] received_next;
  logic err_join_twice;
  logic err_receive_twice;
  logic err_receive_lost;

  always_comb begin
    joined_next = joined_reg;
    received_next = received_reg;
    err_join_twice = 1'b0;
    err_receive_twice = 1'b0;
    err_receive_lost = 1'b0;
    for (int l = 0; l < 3; l++) begin
      logic [4:0] number;
      number = pipe_number_reg[LAT-1][l];
      vd_first[l] = vd_valid[l] && (vd_data[l*2+:2] == `ATK_VD_DELIVER || vd_data[l*2+:2] == `ATK_VD_HELD);
      if (vd_first[l]) begin
        if (received_next[number]) err_receive_twice = 1'b1;
        if (lost_reg[number]) err_receive_lost = 1'b1;
        received_next[number] = 1'b1;
        if (l != `ATK_LINE_R) begin
          if (joined_next[number]) err_join_twice = 1'b1;
          joined_next[number] = 1'b1;
        end
      end
    end
  end

  // OUTCOMES
  logic [4:0] po_base;
  logic [2:0] po_announced;
  logic [16:0] po_first;
  logic [16:0] po_count;
  logic po_run;
  logic po_session;
  logic [5:0] po_low;
  logic [5:0] po_high;
  logic [NUMBERS-1:0] po_mask;
  logic err_run_shape;
  logic err_stream_twice;
  logic err_stream_order;
  logic err_stream_lost;
  logic err_stream_unreceived;
  logic err_gap_flag;

  always_comb begin
    po_base = po_data[4:0];
    po_announced = {1'b0, po_data[6:5]};
    po_first = {1'b0, po_data[`ATK_PO_FIRST]};
    po_count = {1'b0, po_data[`ATK_PO_COUNT]};
    po_run = po_take && po_count != 17'd0;
    po_session = session_of(po_base);
    po_low = {1'b0, po_base} + 6'(po_first[1:0]);
    po_high = po_low + 6'(po_count[1:0]) - 6'd1;
    po_mask = span(po_low, po_high);
    err_run_shape = po_run && po_first + po_count > 17'(po_announced);
    err_stream_twice = po_run && (po_mask & streamed_reg) != '0;
    err_stream_order = po_run && po_low < run_next_reg[po_session];
    err_stream_lost = po_run && (po_mask & lost_reg) != '0;
    err_stream_unreceived = po_run && (po_mask & ~received_next) != '0;
    err_gap_flag = po_run && po_low > run_next_reg[po_session] && !po_data[`ATK_PO_GAP];
  end

  // LOST RECORDS
  logic rec_lost;
  logic [63:0] rec_first;
  logic [63:0] rec_last;
  logic rec_session;
  logic [NUMBERS-1:0] rec_mask;
  logic err_lost_shape;
  logic err_lost_twice;
  logic err_lost_order;
  logic err_lost_streamed;
  logic err_lost_received;

  always_comb begin
    rec_lost = rec_valid && rec_ring == `ATK_RING_GAP && rec_data[`ATK_REC_KIND] == `ATK_RK_LOST;
    rec_first = rec_data[`ATK_REC_SEQ_FIRST];
    rec_last = rec_data[`ATK_REC_SEQ_LAST];
    rec_session = session_of(rec_first[4:0]);
    rec_mask = span(rec_first[5:0], rec_last[5:0]);
    err_lost_shape = rec_lost && (rec_last < rec_first || rec_last >= 64'(NUMBERS) ||
                                  session_of(rec_last[4:0]) != rec_session);
    err_lost_twice = rec_lost && (rec_mask & lost_reg) != '0;
    err_lost_order = rec_lost && rec_first[5:0] < lost_next_reg[rec_session];
    err_lost_streamed = rec_lost && (rec_mask & (streamed_reg | (po_run ? po_mask : '0))) != '0;
    err_lost_received = rec_lost && (rec_mask & received_next) != '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      streamed_reg <= '0;
      lost_reg <= '0;
      joined_reg <= '0;
      received_reg <= '0;
      begin_reg[0] <= 5'd16;
      begin_reg[1] <= 5'd1;
      run_next_reg[0] <= 6'd16;
      run_next_reg[1] <= 6'd1;
      lost_next_reg[0] <= 6'd16;
      lost_next_reg[1] <= 6'd1;
    end else begin
      joined_reg <= joined_next;
      received_reg <= received_next;
      if (!started_reg && ev_start != 3'b000) begin
        begin_reg[0] <= start_number;
        run_next_reg[0] <= {1'b0, start_number};
        lost_next_reg[0] <= {1'b0, start_number};
      end
      if (po_run) begin
        streamed_reg <= streamed_reg | po_mask;
        run_next_reg[po_session] <= po_high + 6'd1;
      end
      if (rec_lost) begin
        lost_reg <= lost_reg | rec_mask;
        lost_next_reg[rec_session] <= rec_last[5:0] + 6'd1;
      end
    end
  end

  // COMPLETENESS
  // A number is settled once both the stream and the lost records of its
  // session have passed it. The two leave on separate ports, so a number
  // above either frontier may still come on the other.
  logic [NUMBERS-1:0] settled;

  always_comb begin
    for (int n = 0; n < NUMBERS; n++) begin
      logic session;
      session = session_of(5'(n));
      settled[n] = 5'(n) >= begin_reg[session] && 6'(n) < run_next_reg[session] &&
          6'(n) < lost_next_reg[session];
    end
  end

  // ROOM OF THE SMALLER ARRAYS AND QUEUES
  logic err_list_room;
  logic err_hole_room;

  assign err_list_room = (dut.u_coverage.make_valid & ~dut.u_coverage.spare_valid) != 3'b000;
  assign err_hole_room = {1'b0, dut.u_reorder.u_records.hole_count_reg} + 4'(dut.u_reorder.u_records.hole_push) >
      4'd4 + 4'(dut.u_reorder.u_records.hole_pop);

  // PROPERTIES
  // The bounded tasks take the verdict properties and the stream and loss
  // properties apart, because with both the solver time grows more than
  // tenfold a step from step 9 on.
  always_ff @(posedge clk) begin
    if (!rst) begin
`ifndef ATK_FORMAL_STREAM_ONLY
      a_join_once : assert (!err_join_twice);
      a_receive_once : assert (!err_receive_twice);
      a_receive_not_lost : assert (!err_receive_lost);
      a_verdict_delay : assert (vd_valid == pipe_valid_reg[LAT-1]);
      a_quiet : assert (!(quiet_reg && (po_valid || rec_valid || vd_valid != 3'b000)));
      a_list_room : assert (!err_list_room);
`endif
`ifndef ATK_FORMAL_JOINS_ONLY
      a_stream_once : assert (!err_stream_twice);
      a_stream_order : assert (!err_stream_order);
      a_stream_not_lost : assert (!err_stream_lost);
      a_stream_received : assert (!err_stream_unreceived);
      a_run_shape : assert (!err_run_shape);
      a_gap_flag : assert (!err_gap_flag);
      a_lost_once : assert (!err_lost_twice);
      a_lost_order : assert (!err_lost_order);
      a_lost_shape : assert (!err_lost_shape);
      a_lost_not_streamed : assert (!err_lost_streamed);
      a_lost_not_received : assert (!err_lost_received);
      a_settled : assert ((settled & ~(streamed_reg | lost_reg)) == '0);
      a_outcome_due : assert (!(po_take && pending_reg == 6'd0));
      a_hole_room : assert (!err_hole_room);
`endif
    end
  end

  // REACHABILITY
  logic rec_gap;
  logic [2:0] rec_reason;
  logic [2:0] copy_start;
  logic session2_open_reg;  // session 2 has had a context

  assign rec_gap = rec_valid && rec_ring == `ATK_RING_GAP && rec_data[`ATK_REC_KIND] == `ATK_RK_GAP;
  assign rec_reason = rec_data[`ATK_RF_LOST_REASON];

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      copy_start[l] = 1'b0;
      for (int e = 0; e < 3; e++)
        if (e != l && ev_pkt[l] && open_reg[e] && first_reg[e] == ev_first_in[l]) copy_start[l] = 1'b1;
    end
  end

  // A context of session 1 opened after one of session 2 is a takeback,
  // because a fresh session starts at START_SEQ, which is in session 2.
  always_ff @(posedge clk) begin
    if (rst) session2_open_reg <= 1'b0;
    else if (dut.init_valid && !dut.init_full[4]) session2_open_reg <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      c_run : cover (po_run);
      c_release : cover (po_run && po_data[`ATK_PO_HELD]);
      c_recovery_run : cover (po_run && po_data[`ATK_PO_RECOVERED]);
      c_copy : cover (copy_start != 3'b000);
      c_three_starts : cover (ev_pkt == 3'b111);
      c_gap : cover (rec_gap);
      c_lost_timeout : cover (rec_lost && rec_reason == `ATK_LR_TIMEOUT);
      c_window_full : cover (rec_lost && rec_reason == `ATK_LR_WINDOW);
      c_session_change : cover (dut.init_valid && !dut.init_full[4]);
      c_takeback : cover (dut.init_valid && dut.init_full[4] && session2_open_reg);
      c_lost_session : cover (rec_lost && rec_reason == `ATK_LR_SESSION);
      c_lost_immediate : cover (rec_lost && rec_reason == `ATK_LR_IMMEDIATE);
      c_lost_quota : cover (rec_lost && rec_reason == `ATK_LR_QUOTA);
      c_reorder_drop : cover (rec_valid && rec_ring == `ATK_RING_OVERFLOW);
    end
  end

endmodule
