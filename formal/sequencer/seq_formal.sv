`include "atk_defs.vh"

module seq_formal (
    input logic                 clk,
    input logic [1:0]           ev_valid,
    input logic [1:0][1:0]      ev_kind_in,
    input logic                 ev_recovery,    // port 0 carries line R, else A
    input logic [1:0][4:0]      ev_seq_in,
    input logic [1:0][1:0]      ev_count_in,
    input logic [1:0]           ev_session_in,  // session 2, else 1
    input logic [1:0][3:0]      ev_serial_in,
    input logic [1:0][2:0]      ev_tq_in,
    input logic [3:0]           now_in,
    input logic                 po_ready,
    input logic [1:0]           timeout_pick,
    input logic [1:0]           window_pick
);

  localparam int SEQ_W = 8;
  localparam int FEED = 1;
  localparam int MAX_COUNT = 3;
  localparam int NUMBERS = 32;  // every number of the run is below this
  localparam int SPLIT = 16;  // session 1 numbers from here, session 2 below
  localparam int SERIALS = 16;
  localparam int LAT = `ATK_SEQ_LAT;

  // RESET
  // The sequencer registers its feed entry, so events start one cycle after
  // the reset cycle to avoid meeting a disabled feed.
  logic rst = 1'b1;
  logic running_reg = 1'b0;
  always_ff @(posedge clk) begin
    rst <= 1'b0;
    running_reg <= !rst;
  end

  // CONFIGURATION
  // A and R on port 0, B on port 1. New sessions start at 1, and a silence of
  // zero lets the previous session be taken back by its next packet.
  logic [`ATK_FT_W-1:0] cfg_feed;
  always_comb begin
    cfg_feed = '0;
    cfg_feed[`ATK_FT_ENABLE] = 1'b1;
    cfg_feed[`ATK_FT_LINE_EN] = 3'b111;
    cfg_feed[`ATK_FT_PORT_A] = 3'd0;
    cfg_feed[`ATK_FT_PORT_B] = 3'd1;
    cfg_feed[`ATK_FT_PORT_R] = 3'd0;
    cfg_feed[`ATK_FT_START_SEQ] = 64'd1;
    cfg_feed[`ATK_FT_SILENCE_TO] = 32'd0;
    cfg_feed[`ATK_FT_REORDER_TO] = {31'd0, timeout_pick[0]};
    cfg_feed[`ATK_FT_RECOVER_TO] = {31'd0, timeout_pick[1]};
    cfg_feed[`ATK_FT_WINDOW] = (window_pick == 2'd0) ? 7'd0 : {5'd0, window_pick} + 7'd1;
  end

  // the timeouts and the window (0, 2, 3 or 4) are fixed for a run, and time is free
  always_ff @(posedge clk) begin
    if (!rst) assume (timeout_pick == $past(timeout_pick) && window_pick == $past(window_pick));
  end

  // Events and time are built from a few free bits, and every other field is
  // zero, so that the solver sees a small input space.
  logic [2*`ATK_EV_W-1:0] ev_data;
  logic [63:0] now_ts;
  assign now_ts = {46'd0, now_in, 14'd0};

  logic [2:0] vd_valid;
  logic [5:0] vd_data;
  logic po_valid;
  logic [`ATK_PO_W-1:0] po_data;
  logic rec_valid;
  logic [1:0] rec_ring;
  logic [255:0] rec_data;
  logic sk_valid;
  logic [`ATK_SK_W-1:0] sk_data;
  logic [`ATK_CF_W-1:0] cnt_feed;

  atk_sequencer #(
      .FEED     (FEED),
      .NUM_PORTS(2),
      .SEQ_W    (SEQ_W)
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
      .m_rec_ring (rec_ring),
      .m_rec_data (rec_data),
      .m_sk_valid (sk_valid),
      .m_sk_data  (sk_data),
      .cnt_feed   (cnt_feed)
  );

  // SMALLER ARRAYS
  // The index and the insert stage together stay within the window, at most
  // 4 here, and the list of first arrivals holds at most one entry a held
  // packet, so both arrays are cut from 64 entries to 8. The room assertions
  // below fail where either array fills, which is the first point at which
  // the smaller arrays could behave differently from the full ones.
  defparam dut.u_held.u_index.DEPTH = 8;
  defparam dut.u_held.u_index.SLOT_W = 3;
  defparam dut.u_holes.u_timer.DEPTH = 8;

  // EVENT FIELDS
  logic [`ATK_EV_W-1:0] ev[2];
  logic [1:0] ev_kind[2];
  logic [1:0] ev_line[2];
  logic [15:0] ev_count[2];
  logic [63:0] ev_seq[2];
  logic [79:0] ev_session[2];
  logic [9:0] ev_cell[2];
  logic ev_start[2];  // PKT, heartbeat or REFUSED
  logic ev_admit[2];  // PKT of a packet that will get an outcome

  logic       open_reg  [4];
  logic [1:0] count_reg [4];
  logic [1:0] index_reg [4];
  logic [5:0] first_reg [4];
  logic [3:0] serial_reg[4];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ev_kind[p] = ev_kind_in[p];
      ev_line[p] = p == 1 ? `ATK_LINE_B : ev_recovery ? `ATK_LINE_R : `ATK_LINE_A;
      ev_count[p] = 16'(ev_count_in[p]);
      ev_seq[p] = 64'(ev_seq_in[p]);
      ev_session[p] = ev_session_in[p] ? 80'd2 : 80'd1;
      ev_cell[p] = (ev_kind[p] == `ATK_EV_PKT) ? {1'b0, ev_seq_in[p], ev_serial_in[p]} : 10'd0;
      ev[p] = '0;
      ev[p][`ATK_EV_KIND] = ev_kind[p];
      ev[p][`ATK_EV_FEED] = 5'(FEED);
      ev[p][`ATK_EV_LINE] = ev_line[p];
      case (ev_kind[p])
        `ATK_EV_MSG: ev[p][`ATK_EV_INDEX] = 16'(index_reg[ev_line[p]]);
        `ATK_EV_END: begin
          ev[p][`ATK_EV_INDEX] = 16'(index_reg[ev_line[p]]);
          ev[p][`ATK_EV_TRUNC] = index_reg[ev_line[p]] < count_reg[ev_line[p]];
        end
        default: begin
          ev[p][`ATK_EV_HEARTBEAT] = ev_kind[p] == `ATK_EV_PKT && ev_count_in[p] == 2'd0;
          ev[p][`ATK_EV_CELL] = ev_cell[p];
          ev[p][`ATK_EV_TQ] = 40'(ev_tq_in[p]);
          ev[p][`ATK_EV_COUNT] = ev_count[p];
          ev[p][`ATK_EV_SEQ] = ev_seq[p];
          ev[p][`ATK_EV_SESSION] = ev_session[p];
        end
      endcase
      ev_data[p*`ATK_EV_W+:`ATK_EV_W] = ev[p];
      ev_start[p] = ev_valid[p] && (ev_kind[p] == `ATK_EV_PKT || ev_kind[p] == `ATK_EV_REFUSED);
      ev_admit[p] = ev_valid[p] && ev_kind[p] == `ATK_EV_PKT && ev_count_in[p] != 2'd0;
    end
  end

  // PIPELINE OF MESSAGES ALONG THE VERDICT DELAY
  logic       pipe_valid_reg [LAT][3];
  logic [5:0] pipe_number_reg[LAT][3];
  logic [3:0] pipe_serial_reg[LAT][3];
  logic [1:0] pipe_index_reg [LAT][3];

  // PACKETS BY SERIAL
  logic [SERIALS-1:0] inflight_reg;  // admitted, outcome not yet taken
  logic [2:0] live_reg[SERIALS];  // indices delivered by a DELIVER verdict
  logic [2:0] run_reg[SERIALS];  // indices of the outcome's run
  logic [SERIALS-1:0] done_reg;  // outcome taken

  // NUMBERS
  logic [NUMBERS-1:0] delivered_reg;
  logic [NUMBERS-1:0] lost_reg;

  // per session (0 is session 1, 1 is session 2): one past the last number of each stream
  logic [5:0] low_reg[2];
  logic [5:0] run_next_reg[2];
  logic [5:0] lost_next_reg[2];
  logic [5:0] deliver_next_reg[2];
  logic started_reg;  // session 1 has started

  function automatic int session_of(logic [5:0] number);
    return (number >= 6'(SPLIT)) ? 0 : 1;
  endfunction

  // LEGAL EVENTS
  // Each line sends PKT, MSG in index order, then END. Session 1 numbers stay
  // in 16 to 31 and session 2 numbers in 1 to 15, and session 1 starts first,
  // so the two sessions never share a number and nothing wraps.
  logic [SERIALS-1:0] serial_busy;
  always_comb begin
    serial_busy = inflight_reg;
    for (int l = 0; l < 3; l++) if (open_reg[l]) serial_busy[serial_reg[l]] = 1'b1;
    for (int s = 0; s < LAT; s++)
    for (int l = 0; l < 3; l++) if (pipe_valid_reg[s][l]) serial_busy[pipe_serial_reg[s][l]] = 1'b1;
  end

  // The sequencer requires at most one PKT event every three cycles on a
  // line, heartbeats included, which the window and the insert stage rely on.
  logic [2:0] start_gap_reg[3];  // cycles since the line's last PKT, up to 4
  logic ev_pkt[2];

  always_comb for (int p = 0; p < 2; p++) ev_pkt[p] = ev_valid[p] && ev_kind[p] == `ATK_EV_PKT;

  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      if (rst) start_gap_reg[l] <= 3'd4;
      else if (start_gap_reg[l] != 3'd4) start_gap_reg[l] <= start_gap_reg[l] + 3'd1;
    end
    for (int p = 0; p < 2; p++) if (!rst && ev_pkt[p]) start_gap_reg[ev_line[p]] <= 3'd1;
  end

  always_comb begin
    if (!running_reg) assume (ev_valid == 2'b00);
    for (int p = 0; p < 2; p++) if (ev_pkt[p]) assume (start_gap_reg[ev_line[p]] >= 3'd3);
    if (ev_admit[0] && ev_admit[1]) assume (ev_serial_in[0] != ev_serial_in[1]);
    for (int p = 0; p < 2; p++) begin
      if (ev_valid[p]) begin
        if (!started_reg) assume (ev_admit[p] && !ev_session_in[p]);
        if (ev_start[p]) begin
          assume (!open_reg[ev_line[p]]);
          if (ev_kind[p] == `ATK_EV_REFUSED) assume (ev_count_in[p] != 2'd0);
          if (!ev_session_in[p])
            assume (ev_seq_in[p] >= 5'(SPLIT) && 6'(ev_seq_in[p]) + 6'(ev_count_in[p]) <= 6'(NUMBERS));
          else assume (ev_seq_in[p] >= 5'd1 && 6'(ev_seq_in[p]) + 6'(ev_count_in[p]) <= 6'(SPLIT));
        end
        if (ev_admit[p]) assume (!serial_busy[ev_serial_in[p]]);
        if (ev_kind[p] == `ATK_EV_MSG) begin
          assume (open_reg[ev_line[p]]);
          assume (index_reg[ev_line[p]] < count_reg[ev_line[p]]);
        end
        if (ev_kind[p] == `ATK_EV_END) assume (open_reg[ev_line[p]]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int l = 0; l < 4; l++) open_reg[l] <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (ev_valid[p]) begin
          case (ev_kind[p])
            `ATK_EV_PKT: begin
              open_reg[ev_line[p]] <= ev_admit[p];
              count_reg[ev_line[p]] <= ev_count[p][1:0];
              index_reg[ev_line[p]] <= 2'd0;
              first_reg[ev_line[p]] <= ev_seq[p][5:0];
              serial_reg[ev_line[p]] <= ev_serial_in[p];
            end
            `ATK_EV_MSG: index_reg[ev_line[p]] <= index_reg[ev_line[p]] + 2'd1;
            `ATK_EV_END: open_reg[ev_line[p]] <= 1'b0;
            default: open_reg[ev_line[p]] <= 1'b0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) pipe_valid_reg[0][l] <= 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (ev_valid[p] && ev_kind[p] == `ATK_EV_MSG) begin
        pipe_valid_reg[0][ev_line[p]] <= 1'b1;
        pipe_number_reg[0][ev_line[p]] <= first_reg[ev_line[p]] + 6'(index_reg[ev_line[p]]);
        pipe_serial_reg[0][ev_line[p]] <= serial_reg[ev_line[p]];
        pipe_index_reg[0][ev_line[p]] <= index_reg[ev_line[p]];
      end
    end
    for (int s = 1; s < LAT; s++) begin
      pipe_valid_reg[s] <= pipe_valid_reg[s-1];
      pipe_number_reg[s] <= pipe_number_reg[s-1];
      pipe_serial_reg[s] <= pipe_serial_reg[s-1];
      pipe_index_reg[s] <= pipe_index_reg[s-1];
    end
    if (rst) begin
      for (int s = 0; s < LAT; s++) for (int l = 0; l < 3; l++) pipe_valid_reg[s][l] <= 1'b0;
    end
  end

  // FIRST NUMBER OF SESSION 1
  // The first packet in line order (A, B, R) starts the session at its own number.
  logic [5:0] start_number;
  always_comb begin
    if (ev_admit[0] && ev_line[0] == `ATK_LINE_A) start_number = ev_seq[0][5:0];
    else if (ev_admit[1]) start_number = ev_seq[1][5:0];
    else start_number = ev_seq[0][5:0];
  end

  // DELIVERY ACCOUNTING
  // A number is delivered by a DELIVER verdict, or by the run of an outcome
  // (a release, or an owner that delivered through a held range or took over
  // with DUP verdicts). A DELIVER verdict of a packet whose outcome was taken
  // first must lie in that run, which has already counted it.
  logic [2:0] vd_deliver;
  logic [NUMBERS-1:0] delivered_next, lost_next;
  logic [2:0] live_next[SERIALS];
  logic [SERIALS-1:0] done_next, inflight_next;
  logic [2:0] run_next[SERIALS];
  logic [5:0] run_next_next[2], lost_next_next[2], deliver_next_next[2];

  logic err_deliver_twice;  // a number delivered a second time
  logic err_deliver_lost;  // a delivered number inside a lost record
  logic err_deliver_order;  // DELIVER verdicts not increasing within a session
  logic err_deliver_outside;  // DELIVER verdict outside its packet's run
  logic err_run_order;  // runs not increasing within a session
  logic err_run_shape;  // run outside the packet, or a live delivery left out of it
  logic err_outcome_unknown;  // outcome for a packet that has none due
  logic err_lost_twice;  // a number inside two lost records
  logic err_lost_order;  // lost records not increasing within a session
  logic err_lost_shape;  // lost range empty, outside the numbers or across sessions

  logic po_take;
  logic [3:0] po_serial;
  logic [5:0] po_first_number;
  logic [16:0] po_first, po_count;
  logic [2:0] po_mask;
  logic [5:0] po_low, po_high;

  logic rec_lost;
  logic [63:0] rec_first, rec_last;
  logic [NUMBERS-1:0] rec_mask;

  always_comb begin
    for (int l = 0; l < 3; l++) vd_deliver[l] = vd_valid[l] && vd_data[l*2+:2] == `ATK_VD_DELIVER;

    delivered_next = delivered_reg;
    lost_next = lost_reg;
    live_next = live_reg;
    run_next = run_reg;
    done_next = done_reg;
    inflight_next = inflight_reg;
    run_next_next = run_next_reg;
    lost_next_next = lost_next_reg;
    deliver_next_next = deliver_next_reg;
    err_deliver_twice = 1'b0;
    err_deliver_lost = 1'b0;
    err_deliver_order = 1'b0;
    err_deliver_outside = 1'b0;
    err_run_order = 1'b0;
    err_run_shape = 1'b0;
    err_outcome_unknown = 1'b0;
    err_lost_twice = 1'b0;
    err_lost_order = 1'b0;
    err_lost_shape = 1'b0;

    // live deliveries
    for (int l = 0; l < 3; l++) begin
      if (vd_deliver[l]) begin
        logic [5:0] number;
        logic [3:0] serial;
        logic [1:0] index;
        int session;
        number = pipe_number_reg[LAT-1][l];
        serial = pipe_serial_reg[LAT-1][l];
        index = pipe_index_reg[LAT-1][l];
        session = session_of(number);
        if (number < deliver_next_next[session]) err_deliver_order = 1'b1;
        deliver_next_next[session] = number + 6'd1;
        if (done_next[serial]) begin
          if (!run_next[serial][index] || live_next[serial][index]) err_deliver_outside = 1'b1;
        end else begin
          if (delivered_next[number[4:0]]) err_deliver_twice = 1'b1;
          if (lost_next[number[4:0]]) err_deliver_lost = 1'b1;
          delivered_next[number[4:0]] = 1'b1;
        end
        live_next[serial][index] = 1'b1;
      end
    end

    // outcomes
    po_take = po_valid && po_ready;
    po_serial = po_data[3:0];
    po_first_number = {1'b0, po_data[8:4]};
    po_first = {1'b0, po_data[`ATK_PO_FIRST]};
    po_count = {1'b0, po_data[`ATK_PO_COUNT]};
    po_mask = 3'b000;
    for (int i = 0; i < 3; i++) po_mask[i] = 17'(i) >= po_first && 17'(i) < po_first + po_count;
    po_low = po_first_number + 6'(po_first[1:0]);
    po_high = po_low + 6'(po_count[1:0]) - 6'd1;
    if (po_take) begin
      int session;
      session = session_of(po_first_number);
      if (!inflight_next[po_serial] || done_next[po_serial]) err_outcome_unknown = 1'b1;
      if (po_count != 17'd0 && po_first + po_count > 17'(MAX_COUNT)) err_run_shape = 1'b1;
      if ((live_next[po_serial] & ~po_mask) != 3'b000) err_run_shape = 1'b1;
      if (po_count != 17'd0) begin
        if (po_low < run_next_next[session]) err_run_order = 1'b1;
        run_next_next[session] = po_high + 6'd1;
        for (int i = 0; i < 3; i++) begin
          if (po_mask[i] && !live_next[po_serial][i]) begin
            logic [5:0] number;
            number = po_first_number + 6'(i);
            if (delivered_next[number[4:0]]) err_deliver_twice = 1'b1;
            if (lost_next[number[4:0]]) err_deliver_lost = 1'b1;
            delivered_next[number[4:0]] = 1'b1;
          end
        end
      end
      done_next[po_serial] = 1'b1;
      run_next[po_serial] = po_mask;
      inflight_next[po_serial] = 1'b0;
    end

    // lost records
    rec_lost = rec_valid && rec_ring == `ATK_RING_GAP && rec_data[`ATK_REC_KIND] == `ATK_RK_LOST;
    rec_first = rec_data[`ATK_REC_SEQ_FIRST];
    rec_last = rec_data[`ATK_REC_SEQ_LAST];
    for (int n = 0; n < NUMBERS; n++) rec_mask[n] = 64'(n) >= rec_first && 64'(n) <= rec_last;
    if (rec_lost) begin
      int session;
      session = session_of(rec_first[5:0]);
      if (rec_last < rec_first || rec_last >= 64'(NUMBERS) || session_of(rec_last[5:0]) != session)
        err_lost_shape = 1'b1;
      if (rec_first[5:0] < lost_next_next[session]) err_lost_order = 1'b1;
      lost_next_next[session] = rec_last[5:0] + 6'd1;
      if ((rec_mask & lost_next) != '0) err_lost_twice = 1'b1;
      if ((rec_mask & delivered_next) != '0) err_deliver_lost = 1'b1;
      lost_next = lost_next | rec_mask;
    end

    // new packets
    for (int p = 0; p < 2; p++) begin
      if (ev_admit[p]) begin
        inflight_next[ev_cell[p][3:0]] = 1'b1;
        done_next[ev_cell[p][3:0]] = 1'b0;
        live_next[ev_cell[p][3:0]] = 3'b000;
        run_next[ev_cell[p][3:0]] = 3'b000;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      delivered_reg <= '0;
      lost_reg <= '0;
      inflight_reg <= '0;
      done_reg <= '0;
      started_reg <= 1'b0;
      low_reg[0] <= 6'(SPLIT);
      low_reg[1] <= 6'd1;
      run_next_reg[0] <= 6'(SPLIT);
      run_next_reg[1] <= 6'd1;
      lost_next_reg[0] <= 6'(SPLIT);
      lost_next_reg[1] <= 6'd1;
      deliver_next_reg[0] <= 6'(SPLIT);
      deliver_next_reg[1] <= 6'd1;
    end else begin
      delivered_reg <= delivered_next;
      lost_reg <= lost_next;
      live_reg <= live_next;
      run_reg <= run_next;
      done_reg <= done_next;
      inflight_reg <= inflight_next;
      run_next_reg <= run_next_next;
      lost_next_reg <= lost_next_next;
      deliver_next_reg <= deliver_next_next;
      if (!started_reg && (ev_admit[0] || ev_admit[1])) begin
        started_reg <= 1'b1;
        low_reg[0] <= start_number;
        run_next_reg[0] <= start_number;
        lost_next_reg[0] <= start_number;
        deliver_next_reg[0] <= start_number;
      end
    end
  end

  // PROPERTIES
  // Every number of a session below both the run and the lost frontier is
  // delivered or lost. A number above one of them can still be covered by
  // that stream, because records and outcomes leave on separate ports.
  logic [NUMBERS-1:0] settled;
  always_comb begin
    for (int n = 0; n < NUMBERS; n++) begin
      int session;
      logic [5:0] frontier;
      session = session_of(6'(n));
      frontier = (run_next_reg[session] < lost_next_reg[session]) ? run_next_reg[session]
                                                                  : lost_next_reg[session];
      settled[n] = 6'(n) >= low_reg[session] && 6'(n) < frontier;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
`ifndef ATK_FORMAL_RECORDS
      a_deliver_once : assert (!err_deliver_twice);
      a_deliver_order : assert (!err_deliver_order);
      a_deliver_in_run : assert (!err_deliver_outside);
      a_run_order : assert (!err_run_order);
      a_run_shape : assert (!err_run_shape);
      a_outcome_due : assert (!err_outcome_unknown);
      a_deliver_not_lost : assert (!err_deliver_lost);
      a_deliver_one_line : assert ((vd_deliver & (vd_deliver - 3'd1)) == 3'd0);
      a_settled : assert ((settled & ~(delivered_reg | lost_reg)) == '0);
`endif
      a_lost_once : assert (!err_lost_twice);
      a_lost_order : assert (!err_lost_order);
      a_lost_shape : assert (!err_lost_shape);
      a_index_room : assert (dut.u_held.u_index.entry_total_reg < 7'd8);
      a_arrival_room : assert (dut.u_holes.u_timer.count_reg < 4'd8);
      a_drop_room :
      assert ({1'b0, dut.u_holes.u_records.dq_count_reg} + 5'(dut.u_holes.u_records.dq_pushes) <= 5'd8 +
              5'(dut.u_holes.u_records.drop_out));
    end
  end

  // REACHABILITY
  logic [2:0] rec_reason;
  assign rec_reason = rec_data[`ATK_RF_LOST_REASON];

  always_ff @(posedge clk) begin
    if (!rst) begin
      c_release : cover (po_take && po_data[`ATK_PO_HELD] && po_count != 17'd0);
      c_lost_timeout : cover (rec_lost && rec_reason == `ATK_LR_TIMEOUT);
      c_lost_window : cover (rec_lost && rec_reason == `ATK_LR_WINDOW);
      c_lost_session : cover (rec_lost && rec_reason == `ATK_LR_SESSION);
      c_lost_immediate : cover (rec_lost && rec_reason == `ATK_LR_IMMEDIATE);
      c_gap : cover (rec_valid && rec_ring == `ATK_RING_GAP && rec_data[`ATK_REC_KIND] == `ATK_RK_GAP);
      c_reorder_drop : cover (rec_valid && rec_ring == `ATK_RING_OVERFLOW);
      c_session_change :
      cover (po_take && po_count != 17'd0 && session_of(po_first_number) == 1 && run_next_reg[0] != low_reg[0]);
      c_start_every_third : cover (ev_admit[1] && start_gap_reg[`ATK_LINE_B] == 3'd3);
      c_window_full : cover (rec_lost && rec_reason == `ATK_LR_WINDOW && window_pick == 2'd1);
    end
  end

endmodule
