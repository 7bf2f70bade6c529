`include "atk_defs.vh"

module atk_sequencer_chk #(
    parameter int FEED      = 0,
    parameter int NUM_PORTS = 8,
    parameter int SEQ_W     = 64
) (
    input logic                           clk,
    input logic                           rst,
    input logic [          NUM_PORTS-1:0] s_ev_valid,
    input logic [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data,
    input logic [          `ATK_FT_W-1:0] cfg_feed,
    input logic [                    2:0] m_vd_valid,
    input logic [                    5:0] m_vd_data,
    input logic                           m_po_valid,
    input logic                           m_po_ready,
    input logic [          `ATK_PO_W-1:0] m_po_data,
    input logic                           m_rec_valid,
    input logic [                    1:0] m_rec_ring,
    input logic [         `ATK_REC_W-1:0] m_rec_data,
    input logic [                    2:0] in1_msg,
    input logic [                    2:0] line_open,
    input logic                           owner_valid,
    input logic [                    1:0] owner_line,
    input logic                           owner_open,
    input logic                           hole,
    input logic                           win_valid,
    input logic [              SEQ_W-1:0] win_number,
    input logic [              SEQ_W-1:0] expected,
    input logic [              SEQ_W-1:0] expected_next,
    input logic                           session_change,
    input logic                           rec_push,
    input logic                           rec_lost,
    input logic [              SEQ_W-1:0] rec_next,
    input logic                           more_push,
    input logic [              SEQ_W-1:0] more_first,
    input logic [              SEQ_W-1:0] more_next,
    input logic [                    2:0] more_reason,
    input logic                           advance,
    input logic                           reorder_on,
    input logic                           released,
    input logic [                    6:0] window,
    input logic [                    6:0] index_used,
    input logic [                    1:0] force_owed
);

  // VERDICTS
  // every message of the feed gets exactly one verdict, ATK_SEQ_LAT cycles on
  property p_verdict_latency;
    @(posedge clk) disable iff (rst) m_vd_valid == $past(
        in1_msg, `ATK_SEQ_LAT - 1
    );
  endproperty
  a_verdict_latency :
  assert property (p_verdict_latency)
  else $error("verdict not ATK_SEQ_LAT cycles after its message");

  logic [2:0] deliver_bits;
  always_comb begin
    for (int l = 0; l < 3; l++)
    deliver_bits[l] = m_vd_valid[l] && m_vd_data[l*2+:2] == `ATK_VD_DELIVER;
  end

  a_one_delivery :
  assert property (@(posedge clk) disable iff (rst) $onehot0(deliver_bits))
  else $error("two lines delivered in one cycle");

  a_no_held :
  assert property (@(posedge clk) disable iff (rst)
      !$past(reorder_on, `ATK_SEQ_LAT) |-> !(m_vd_valid[0] && m_vd_data[1:0] == `ATK_VD_HELD)
      && !(m_vd_valid[1] && m_vd_data[3:2] == `ATK_VD_HELD)
      && !(m_vd_valid[2] && m_vd_data[5:4] == `ATK_VD_HELD))
  else $error("held verdict, but the sequencer holds no packet");

  // WINDOW
  // Only a start admitted above an ended head may pass the window, until a
  // head leaves for it. The largest window since reset is used, so that a
  // lowered window is not taken for an overflow.
  logic [6:0] window_max;

  always_ff @(posedge clk) begin
    if (rst) window_max <= window;
    else if (window > window_max) window_max <= window;
  end

  a_window_room :
  assert property (@(posedge clk) disable iff (rst) index_used <= window_max + 7'(force_owed))
  else $error("index and insert stage past the window");

  // OWNERSHIP
  a_owner_has_packet :
  assert property (@(posedge clk) disable iff (rst) owner_valid |-> line_open[owner_line])
  else $error("owner without an open packet");

  a_hole_without_owner :
  assert property (@(posedge clk) disable iff (rst) hole && win_valid |-> !owner_open)
  else $error("hole declared past an open owner");

  // EXPECTED NUMBER
  // Lost records start at expected by construction. With these properties
  // every live delivery is at or above expected, expected only grows within a
  // session and moves past a lost range in the cycle the range is recorded.
  logic [SEQ_W-1:0] lost_end;  // one past the last number lost in this cycle
  logic declared;
  always_comb begin
    declared = rec_push && rec_lost;
    lost_end = (more_push && more_reason != `ATK_LR_SESSION) ? more_next : rec_next;
  end

  a_deliver_at_expected :
  assert property (@(posedge clk) disable iff (rst) win_valid |-> win_number >= expected)
  else $error("number delivered below expected");

  a_deliver_after_loss :
  assert property (@(posedge clk) disable iff (rst)
      win_valid && win_number != expected |-> declared && lost_end == win_number)
  else $error("numbers skipped by a delivery without one lost record");

  a_expected_moves :
  assert property (@(posedge clk) disable iff (rst)
      !session_change && expected_next != expected |->
      (win_valid && expected_next == win_number + 1'b1) || (!win_valid && declared && expected_next == lost_end)
      || (!win_valid && released && expected_next > expected))
  else $error("expected moved without a delivery or a lost record");

  a_loss_moves_expected :
  assert property (@(posedge clk) disable iff (rst)
      declared && !win_valid && !session_change |-> expected_next == lost_end && lost_end != expected)
  else $error("lost record left expected inside its range");

  a_second_record_follows :
  assert property (@(posedge clk) disable iff (rst)
      more_push && more_reason != `ATK_LR_SESSION |-> declared && more_first == rec_next)
  else $error("second lost record does not follow the first");

  a_expected_grows :
  assert property (@(posedge clk) disable iff (rst)
      !session_change |-> expected_next >= expected)
  else $error("expected went back within a session");

  // OUTCOME STREAM
  a_po_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_po_valid && !m_po_ready |=> m_po_valid && $stable(
      m_po_data
  ))
  else $error("outcome changed while not taken");

  // RECORDS
  a_record_ring :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid |-> m_rec_ring == `ATK_RING_GAP || m_rec_ring == `ATK_RING_OVERFLOW)
  else $error("sequencer record outside the gap and overflow rings");

  // DELIVERY AND LOSS ACCOUNTING
  // Only ports are used here. A number is delivered by a DELIVER verdict or by
  // the run of an outcome, and every DELIVER verdict must lie in the run of
  // its own packet, so the runs in outcome order are the delivery order. Runs
  // and lost records leave on separate ports, so a number is settled only when
  // both streams have passed it.
  localparam int SLOTS = 4;
  localparam int QUEUE_LIMIT = 512;
  localparam int CELLS = 1024;
  localparam int LAT = `ATK_SEQ_LAT;

  typedef logic [SEQ_W-1:0] number_t;
  typedef struct packed {
    number_t first;
    number_t last;
  } range_t;

  // a comes before b, modulo 2^SEQ_W
  function automatic bit earlier(number_t a, number_t b);
    number_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  // packets by head cell
  logic             cell_valid   [CELLS];
  number_t          cell_first   [CELLS];
  logic    [  79:0] cell_session [CELLS];
  logic             cell_done    [CELLS];
  logic             cell_live    [CELLS];  // a DELIVER verdict was seen
  int               cell_live_low[CELLS];
  int               cell_live_high[CELLS];
  int               cell_run_first[CELLS];
  int               cell_run_count[CELLS];

  // per line: latest packet, and messages along the verdict delay
  number_t          line_first   [3];
  logic    [   9:0] line_cell    [3];
  logic             line_known   [3];
  logic             pipe_valid   [LAT][3];
  number_t          pipe_number  [LAT][3];
  logic    [   9:0] pipe_cell    [LAT][3];
  int               pipe_index   [LAT][3];

  // per session: runs and lost ranges not yet settled
  logic             slot_valid   [SLOTS];
  logic    [  79:0] slot_session [SLOTS];
  longint           slot_used    [SLOTS];
  logic             run_seen     [SLOTS];
  logic             lost_seen    [SLOTS];
  logic             deliver_seen [SLOTS];
  number_t          run_next     [SLOTS];
  number_t          lost_next    [SLOTS];
  number_t          deliver_next [SLOTS];
  logic             settle_valid [SLOTS];
  number_t          settle_next  [SLOTS];
  range_t           run_queue    [SLOTS][$];
  range_t           lost_queue   [SLOTS][$];

  // revealing packet times, for the session of a lost record
  logic    [  79:0] tq_session   [logic [39:0]];
  bit               tq_mixed     [logic [39:0]];
  logic    [  79:0] last_session;
  logic             last_session_valid;
  logic             enable_reg;
  longint           cycle = 0;
  int               unattributed = 0;
  longint           settled_total = 0;
  int               runs_total = 0;
  int               losses_total = 0;

  // one flag per property, set for the cycle after the event
  logic             err_deliver_order;
  logic             err_deliver_outside;
  logic             err_run_order;
  logic             err_run_shape;
  logic             err_lost_order;
  logic             err_overlap;
  logic             err_unsettled;
  string            text_deliver_order;
  string            text_deliver_outside;
  string            text_run_order;
  string            text_run_shape;
  string            text_lost_order;
  string            text_overlap;
  string            text_unsettled;

  function automatic int slot_of(logic [79:0] session);
    int pick;
    for (int s = 0; s < SLOTS; s++) if (slot_valid[s] && slot_session[s] == session) return s;
    pick = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_valid[s]) begin
        pick = s;
        break;
      end
      if (slot_used[s] < slot_used[pick]) pick = s;
    end
    clear_slot(pick);
    slot_valid[pick] = 1'b1;
    slot_session[pick] = session;
    return pick;
  endfunction

  function automatic void clear_slot(int s);
    slot_valid[s] = 1'b0;
    run_seen[s] = 1'b0;
    lost_seen[s] = 1'b0;
    deliver_seen[s] = 1'b0;
    settle_valid[s] = 1'b0;
    run_queue[s].delete();
    lost_queue[s].delete();
  endfunction

  // A stream that runs far ahead of the other drops its oldest ranges, and
  // settling starts again from the ranges still queued.
  function automatic void trim(int s);
    while (run_queue[s].size() > QUEUE_LIMIT / 2) void'(run_queue[s].pop_front());
    while (lost_queue[s].size() > QUEUE_LIMIT / 2) void'(lost_queue[s].pop_front());
    settle_valid[s] = 1'b0;
  endfunction

  function automatic bit overlaps(range_t a, range_t b);
    return !(earlier(a.last, b.first) || earlier(b.last, a.first));
  endfunction

  // Numbers of a session are settled from the later of its first run and
  // its first lost record, so that ranges sent before a slot was cleared
  // cannot be missed.
  function automatic void settle(int s);
    number_t frontier;
    int guard;
    if (!run_seen[s] || !lost_seen[s]) return;
    if (!settle_valid[s]) begin
      number_t run_from;
      number_t lost_from;
      run_from = run_queue[s].size() != 0 ? run_queue[s][0].first : run_next[s];
      lost_from = lost_queue[s].size() != 0 ? lost_queue[s][0].first : lost_next[s];
      settle_valid[s] = 1'b1;
      settle_next[s] = earlier(run_from, lost_from) ? lost_from : run_from;
    end
    frontier = earlier(run_next[s], lost_next[s]) ? run_next[s] : lost_next[s];
    guard = 0;
    while (earlier(settle_next[s], frontier) && guard < 4096) begin
      guard++;
      if (run_queue[s].size() != 0 && !earlier(settle_next[s], run_queue[s][0].first)
          && !earlier(run_queue[s][0].last, settle_next[s])) begin
        settled_total += run_queue[s][0].last - settle_next[s] + 1'b1;
        settle_next[s] = run_queue[s][0].last + 1'b1;
        void'(run_queue[s].pop_front());
      end else if (lost_queue[s].size() != 0 && !earlier(settle_next[s], lost_queue[s][0].first)
          && !earlier(lost_queue[s][0].last, settle_next[s])) begin
        settled_total += lost_queue[s][0].last - settle_next[s] + 1'b1;
        settle_next[s] = lost_queue[s][0].last + 1'b1;
        void'(lost_queue[s].pop_front());
      end else if (run_queue[s].size() != 0 && earlier(run_queue[s][0].last, settle_next[s])) begin
        void'(run_queue[s].pop_front());
      end else if (lost_queue[s].size() != 0 && earlier(lost_queue[s][0].last, settle_next[s])) begin
        void'(lost_queue[s].pop_front());
      end else begin
        err_unsettled = 1'b1;
        text_unsettled = $sformatf("number %0d of session %0h neither delivered nor lost", settle_next[s],
                             slot_session[s]);
        settle_next[s] = frontier;
      end
    end
  endfunction

  function automatic void add_run(int s, range_t run);
    if (run_seen[s] && earlier(run.first, run_next[s])) begin
      err_run_order = 1'b1;
      text_run_order = $sformatf("run %0d-%0d after a run up to %0d", run.first, run.last, run_next[s] - 1'b1);
    end
    for (int k = 0; k < lost_queue[s].size(); k++) begin
      if (overlaps(run, lost_queue[s][k])) begin
        err_overlap = 1'b1;
        text_overlap = $sformatf("run %0d-%0d inside lost record %0d-%0d", run.first, run.last,
                             lost_queue[s][k].first, lost_queue[s][k].last);
      end
    end
    runs_total++;
    run_seen[s] = 1'b1;
    run_next[s] = run.last + 1'b1;
    run_queue[s].push_back(run);
    if (run_queue[s].size() > QUEUE_LIMIT) trim(s);
    settle(s);
  endfunction

  function automatic void add_lost(int s, range_t lost);
    if (earlier(lost.last, lost.first) || (lost_seen[s] && earlier(lost.first, lost_next[s]))) begin
      err_lost_order = 1'b1;
      text_lost_order = $sformatf("lost record %0d-%0d after one up to %0d", lost.first, lost.last,
                           lost_next[s] - 1'b1);
    end
    for (int k = 0; k < run_queue[s].size(); k++) begin
      if (overlaps(lost, run_queue[s][k])) begin
        err_overlap = 1'b1;
        text_overlap = $sformatf("lost record %0d-%0d over run %0d-%0d", lost.first, lost.last,
                             run_queue[s][k].first, run_queue[s][k].last);
      end
    end
    losses_total++;
    lost_seen[s] = 1'b1;
    lost_next[s] = lost.last + 1'b1;
    lost_queue[s].push_back(lost);
    if (lost_queue[s].size() > QUEUE_LIMIT) trim(s);
    settle(s);
  endfunction

  always @(posedge clk) begin
    err_deliver_order = 1'b0;
    err_deliver_outside = 1'b0;
    err_run_order = 1'b0;
    err_run_shape = 1'b0;
    err_lost_order = 1'b0;
    err_overlap = 1'b0;
    err_unsettled = 1'b0;
    cycle++;

    // a reset or a new enable starts every session afresh
    if (rst || (cfg_feed[`ATK_FT_ENABLE] && !enable_reg)) begin
      for (int s = 0; s < SLOTS; s++) clear_slot(s);
      for (int c = 0; c < CELLS; c++) cell_valid[c] = 1'b0;
      tq_session.delete();
      tq_mixed.delete();
      last_session_valid = 1'b0;
    end
    enable_reg = cfg_feed[`ATK_FT_ENABLE];
    if (rst) begin
      for (int s = 0; s < LAT; s++) for (int l = 0; l < 3; l++) pipe_valid[s][l] = 1'b0;
      for (int l = 0; l < 3; l++) line_known[l] = 1'b0;
    end else begin

      // live deliveries
      for (int l = 0; l < 3; l++) begin
        if (deliver_bits[l] && pipe_valid[LAT-1][l] && cell_valid[pipe_cell[LAT-1][l]]) begin
          int c;
          int s;
          number_t number;
          c = pipe_cell[LAT-1][l];
          number = pipe_number[LAT-1][l];
          s = slot_of(cell_session[c]);
          slot_used[s] = cycle;
          if (deliver_seen[s] && earlier(number, deliver_next[s])) begin
            err_deliver_order = 1'b1;
            text_deliver_order = $sformatf("DELIVER %0d on line %0d after %0d", number, l, deliver_next[s] - 1'b1);
          end
          deliver_seen[s] = 1'b1;
          deliver_next[s] = number + 1'b1;
          if (cell_done[c]) begin
            if (pipe_index[LAT-1][l] < cell_run_first[c]
                || pipe_index[LAT-1][l] >= cell_run_first[c] + cell_run_count[c]) begin
              err_deliver_outside = 1'b1;
              text_deliver_outside = $sformatf("DELIVER of index %0d of cell %0d outside its run", pipe_index[LAT-1][l], c);
            end
          end else if (!cell_live[c]) begin
            cell_live[c] = 1'b1;
            cell_live_low[c] = pipe_index[LAT-1][l];
            cell_live_high[c] = pipe_index[LAT-1][l];
          end else begin
            cell_live_high[c] = pipe_index[LAT-1][l];
          end
        end
      end

      // outcomes
      if (m_po_valid && m_po_ready && cell_valid[m_po_data[`ATK_PO_CELL]]) begin
        int c;
        int first;
        int count;
        c = m_po_data[`ATK_PO_CELL];
        first = m_po_data[`ATK_PO_FIRST];
        count = m_po_data[`ATK_PO_COUNT];
        if (cell_live[c] && (count == 0 || cell_live_low[c] < first || cell_live_high[c] >= first + count)) begin
          err_run_shape = 1'b1;
          text_run_shape = $sformatf("cell %0d: run %0d+%0d leaves out DELIVER verdicts %0d to %0d", c, first, count,
                               cell_live_low[c], cell_live_high[c]);
        end
        if (count != 0) begin
          int s;
          range_t run;
          s = slot_of(cell_session[c]);
          slot_used[s] = cycle;
          run.first = cell_first[c] + number_t'(first);
          run.last = run.first + number_t'(count - 1);
          add_run(s, run);
        end
        cell_done[c] = 1'b1;
        cell_run_first[c] = first;
        cell_run_count[c] = count;
      end

      // lost records, by the session of their revealing packet or heartbeat
      if (m_rec_valid && m_rec_ring == `ATK_RING_GAP && m_rec_data[`ATK_REC_KIND] == `ATK_RK_LOST) begin
        logic [39:0] tq;
        range_t lost;
        tq = m_rec_data[`ATK_REC_TQ_EVENT];
        lost.first = number_t'(m_rec_data[`ATK_REC_SEQ_FIRST]);
        lost.last = number_t'(m_rec_data[`ATK_REC_SEQ_LAST]);
        if (tq_session.exists(tq) && !tq_mixed.exists(tq)) begin
          int s;
          s = slot_of(tq_session[tq]);
          slot_used[s] = cycle;
          add_lost(s, lost);
        end else begin
          unattributed++;
          for (int s = 0; s < SLOTS; s++) clear_slot(s);
        end
      end

      // verdict delay
      for (int s = LAT - 1; s > 0; s--) begin
        pipe_valid[s] = pipe_valid[s-1];
        pipe_number[s] = pipe_number[s-1];
        pipe_cell[s] = pipe_cell[s-1];
        pipe_index[s] = pipe_index[s-1];
      end
      for (int l = 0; l < 3; l++) pipe_valid[0][l] = 1'b0;

      // events of the feed's lines, in line order
      for (int l = 0; l < 3; l++) begin
        int port;
        logic [`ATK_EV_W-1:0] ev;
        case (l)
          0: port = cfg_feed[`ATK_FT_PORT_A];
          1: port = cfg_feed[`ATK_FT_PORT_B];
          default: port = cfg_feed[`ATK_FT_PORT_R];
        endcase
        if (port < NUM_PORTS && s_ev_valid[port]) begin
          ev = s_ev_data[port*`ATK_EV_W+:`ATK_EV_W];
          if (ev[`ATK_EV_FEED] == 5'(FEED) && ev[`ATK_EV_LINE] == 2'(l)) begin
            if (ev[`ATK_EV_KIND] == `ATK_EV_PKT || ev[`ATK_EV_KIND] == `ATK_EV_REFUSED) begin
              logic [39:0] tq;
              logic [79:0] session;
              tq = ev[`ATK_EV_TQ];
              session = ev[`ATK_EV_SESSION];
              if (tq_session.exists(tq) && tq_session[tq] != session) tq_mixed[tq] = 1'b1;
              tq_session[tq] = session;
              // a session left for another may come back at a new start
              if (last_session_valid && last_session != session) begin
                for (int s = 0; s < SLOTS; s++)
                if (slot_valid[s] && slot_session[s] == session) clear_slot(s);
              end
              last_session = session;
              last_session_valid = 1'b1;
            end
            if (ev[`ATK_EV_KIND] == `ATK_EV_PKT && !ev[`ATK_EV_HEARTBEAT]) begin
              int c;
              c = ev[`ATK_EV_CELL];
              line_known[l] = 1'b1;
              line_first[l] = number_t'(ev[`ATK_EV_SEQ]);
              line_cell[l] = ev[`ATK_EV_CELL];
              cell_valid[c] = 1'b1;
              cell_first[c] = number_t'(ev[`ATK_EV_SEQ]);
              cell_session[c] = ev[`ATK_EV_SESSION];
              cell_done[c] = 1'b0;
              cell_live[c] = 1'b0;
            end
            if (ev[`ATK_EV_KIND] == `ATK_EV_MSG && line_known[l]) begin
              pipe_valid[0][l] = 1'b1;
              pipe_number[0][l] = line_first[l] + number_t'(ev[`ATK_EV_INDEX]);
              pipe_cell[0][l] = line_cell[l];
              pipe_index[0][l] = ev[`ATK_EV_INDEX];
            end
          end
        end
      end
    end
  end

  a_deliver_order :
  assert property (@(posedge clk) disable iff (rst) !err_deliver_order)
  else $error("%s", text_deliver_order);

  a_deliver_in_run :
  assert property (@(posedge clk) disable iff (rst) !err_deliver_outside)
  else $error("%s", text_deliver_outside);

  a_run_order :
  assert property (@(posedge clk) disable iff (rst) !err_run_order)
  else $error("%s", text_run_order);

  a_run_shape :
  assert property (@(posedge clk) disable iff (rst) !err_run_shape)
  else $error("%s", text_run_shape);

  a_lost_order :
  assert property (@(posedge clk) disable iff (rst) !err_lost_order)
  else $error("%s", text_lost_order);

  a_deliver_not_lost :
  assert property (@(posedge clk) disable iff (rst) !err_overlap)
  else $error("%s", text_overlap);

  a_settled :
  assert property (@(posedge clk) disable iff (rst) !err_unsettled)
  else $error("%s", text_unsettled);

  final
    if (runs_total != 0 || losses_total != 0 || unattributed != 0)
      $display("atk_sequencer_chk feed %0d: %0d runs, %0d lost records, %0d numbers settled, %0d lost records of no known session",
             FEED, runs_total, losses_total, settled_total, unattributed);

endmodule

bind atk_sequencer atk_sequencer_chk #(
    .FEED(FEED),
    .NUM_PORTS(NUM_PORTS),
    .SEQ_W(SEQ_W)
) u_atk_sequencer_chk (
    .clk(clk),
    .rst(rst),
    .s_ev_valid(s_ev_valid),
    .s_ev_data(s_ev_data),
    .cfg_feed(cfg_feed),
    .m_vd_valid(m_vd_valid),
    .m_vd_data(m_vd_data),
    .m_po_valid(m_po_valid),
    .m_po_ready(m_po_ready),
    .m_po_data(m_po_data),
    .m_rec_valid(m_rec_valid),
    .m_rec_ring(m_rec_ring),
    .m_rec_data(m_rec_data),
    .in1_msg({
      u_measure.in1_valid_reg[2] && u_measure.in1_data_reg[2][`ATK_EV_KIND] == `ATK_EV_MSG,
      u_measure.in1_valid_reg[1] && u_measure.in1_data_reg[1][`ATK_EV_KIND] == `ATK_EV_MSG,
      u_measure.in1_valid_reg[0] && u_measure.in1_data_reg[0][`ATK_EV_KIND] == `ATK_EV_MSG
    }),
    .line_open({pkt_open_reg[2], pkt_open_reg[1], pkt_open_reg[0]}),
    .owner_valid(owner_valid_reg),
    .owner_line(owner_line_reg),
    .owner_open(owner_open),
    .hole(win_hole),
    .win_valid(win_valid),
    .win_number(ms2_seq_reg[win_line]),
    .expected(expected_reg),
    .expected_next(expected_next),
    .session_change(restart || !feed_enable),
    .rec_push(u_holes.u_records.hole),
    .rec_lost(u_holes.u_records.hole_lost),
    .rec_next(u_holes.u_records.hole_next),
    .more_push(u_holes.u_records.more),
    .more_first(u_holes.u_records.more_first),
    .more_next(u_holes.u_records.more_next),
    .more_reason(u_holes.u_records.more_reason),
    .advance(chg_kind == CHG_ADVANCE),
    .reorder_on(reorder_on),
    .released(release_take),
    .window(window),
    .index_used(index_used),
    .force_owed(u_release.force_owed_reg)
);

module atk_seq_index_chk #(
    parameter int DEPTH = 64,
    parameter int KEY_W = 32
) (
    input logic             clk,
    input logic             rst,
    input logic [      2:0] ins_valid,
    input logic [      2:0] stage_valid,
    input logic             drain,
    input logic [      6:0] entry_total,
    input logic [DEPTH-1:0] entry_valid,
    input logic [DEPTH-1:0] entry_order  // entry sorts at or after the one before it
);

  a_stage_room :
  assert property (@(posedge clk) disable iff (rst)
      $countones(ins_valid) + $countones(stage_valid) - drain <= 3)
  else $error("insert stage overflow");

  a_entries_packed :
  assert property (@(posedge clk) disable iff (rst)
      entry_valid == (DEPTH'(1) << entry_total) - DEPTH'(1) || entry_total == 7'(DEPTH) && &entry_valid)
  else $error("index entries not packed from the head");

  a_entries_sorted :
  assert property (@(posedge clk) disable iff (rst) &entry_order)
  else $error("index out of order");

endmodule

bind atk_seq_index atk_seq_index_chk #(
    .DEPTH(DEPTH),
    .KEY_W(KEY_W)
) u_atk_seq_index_chk (
    .clk(clk),
    .rst(rst),
    .ins_valid(ins_valid),
    .stage_valid({stage_valid_reg[2], stage_valid_reg[1], stage_valid_reg[0]}),
    .drain(drain),
    .entry_total(entry_total_reg),
    .entry_valid(chk_valid),
    .entry_order(chk_order)
);

module atk_seq_outcome_chk (
    input logic       clk,
    input logic       rst,
    input logic [2:0] oq_count_0,
    input logic [2:0] oq_count_1,
    input logic [2:0] oq_count_2
);

  a_outcome_queues :
  assert property (@(posedge clk) disable iff (rst)
      oq_count_0 <= 3'd4 && oq_count_1 <= 3'd4 && oq_count_2 <= 3'd4)
  else $error("outcome queue overflow");

endmodule

bind atk_seq_outcome atk_seq_outcome_chk u_atk_seq_outcome_chk (
    .clk       (clk),
    .rst       (rst),
    .oq_count_0(oq_count_reg[0]),
    .oq_count_1(oq_count_reg[1]),
    .oq_count_2(oq_count_reg[2])
);

module atk_seq_records_chk (
    input logic       clk,
    input logic       rst,
    input logic       hole,
    input logic       more,
    input logic       pop,
    input logic [2:0] hq_count,
    input logic [1:0] drop_pushes,
    input logic       drop_pop,
    input logic [3:0] dq_count
);

  a_hole_queue :
  assert property (@(posedge clk) disable iff (rst) hq_count <= 3'd4)
  else $error("hole queue overflow");

  a_hole_full :
  assert property (@(posedge clk) disable iff (rst)
      {1'b0, hq_count} + hole + more <= 4'd4 + pop)
  else $error("hole pushed into a full queue");

  // A drop may take the slot that the record of the same cycle frees.
  a_drop_full :
  assert property (@(posedge clk) disable iff (rst)
      {1'b0, dq_count} + drop_pushes <= 5'd8 + drop_pop)
  else $error("reorder drop pushed into a full queue");

endmodule

bind atk_seq_records atk_seq_records_chk u_atk_seq_records_chk (
    .clk     (clk),
    .rst     (rst),
    .hole    (hole_push_reg),
    .more    (more_push_reg),
    .pop     (hq_pop),
    .hq_count(hq_count_reg),
    .drop_pushes(dq_pushes),
    .drop_pop(drop_out),
    .dq_count(dq_count_reg)
);
