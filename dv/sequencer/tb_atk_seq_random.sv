`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb;

  // BUILD
  localparam int NUM_PORTS = 4;
  localparam int FEED = 3;
  localparam int SEQ_W = 64;
  localparam int LINES = 3;
  localparam int LAT = `ATK_SEQ_LAT;
  localparam int PORT_OF_LINE[3] = '{0, 1, 2};
  localparam longint unsigned NOW0 = 64'h0000_1000_0000_0000;
  localparam longint unsigned NOW_STEP = 64'h0002_9AAB;
  localparam int MAX_CASE_CYCLES = 400000;

  typedef logic [`ATK_EV_W-1:0] ev_t;
  typedef logic [`ATK_SESSION_W-1:0] session_t;

  `include "tb_atk_seq_harness.svh"

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  int unsigned base_seed = 1;

  // ERRORS
  int cycle = 0;
  int case_cycle = 0;
  int errors = 0;
  int case_errors = 0;
  int shown = 0;
  string case_name = "";

  // Every error counts, and the first 40 of a case are printed.
  function automatic void fail(string text);
    errors++;
    case_errors++;
    if (shown < 40) $display("ERROR %s at cycle %0d: %s", case_name, case_cycle, text);
    shown++;
  endfunction

  // EVENTS
  function automatic session_t session_bits(int session);
    return {16'h5300 + 16'(session), 64'(session)};
  endfunction

  function automatic ev_t make_event(logic [1:0] kind, int line);
    ev_t ev = '0;
    ev[`ATK_EV_KIND] = kind;
    ev[`ATK_EV_FEED] = 5'(FEED);
    ev[`ATK_EV_LINE] = line[1:0];
    return ev;
  endfunction

  typedef struct {
    int gap;
    ev_t ev;
  } item_t;

  item_t line_queue[LINES][$];
  int line_last[LINES];  // case cycle of the last item queued on each line
  int next_cell = 0;

  function automatic void add(int line, int gap, ev_t ev);
    item_t item;
    item.gap = gap;
    item.ev  = ev;
    line_queue[line].push_back(item);
    line_last[line] += gap + 1;
  endfunction

  // One packet: PKT, valid messages msg_gap cycles apart, END. Returns its pcell.
  function automatic int send_packet(int line, int session, longint unsigned first, int count,
                                     int start_gap, int msg_gap, int valid, longint unsigned tq);
    ev_t ev;
    int pcell;
    pcell = next_cell;
    next_cell = (next_cell + 1) % 1024;
    ev = make_event(`ATK_EV_PKT, line);
    ev[`ATK_EV_SESSION] = session_bits(session);
    ev[`ATK_EV_SEQ] = first;
    ev[`ATK_EV_COUNT] = count[15:0];
    ev[`ATK_EV_CELL] = pcell[9:0];
    ev[`ATK_EV_TQ] = tq[39:0];
    add(line, start_gap, ev);
    for (int i = 0; i < valid; i++) begin
      ev = make_event(`ATK_EV_MSG, line);
      ev[`ATK_EV_INDEX] = i[15:0];
      ev[`ATK_EV_TQ] = tq[39:0] + 40'(i * 8);
      add(line, (i == 0) ? 0 : msg_gap, ev);
    end
    ev = make_event(`ATK_EV_END, line);
    ev[`ATK_EV_INDEX] = valid[15:0];
    ev[`ATK_EV_TRUNC] = valid < count;
    add(line, 0, ev);
    return pcell;
  endfunction

  function automatic longint unsigned tq_at(int at);
    return (NOW0 + 64'(at) * NOW_STEP) >> 14;
  endfunction

  // A packet whose PKT is at case cycle at, and messages msg_gap cycles apart after it.
  function automatic int send_at(int line, int session, longint unsigned first, int count, int at, int msg_gap,
                                 int valid);
    if (at <= line_last[line]) $fatal(1, "testbench: line %0d has cycle %0d taken", line, at);
    return send_packet(line, session, first, count, at - line_last[line] - 1, msg_gap, valid, tq_at(at));
  endfunction

  // A packet with each message and its END at a given case cycle.
  function automatic int send_timed(int line, int session, longint unsigned first, int count, int at,
                                    int msg_at[$], int end_at);
    ev_t ev;
    int pcell;
    pcell = send_at(line, session, first, count, at, 0, 0);
    void'(line_queue[line].pop_back());
    line_last[line]--;
    foreach (msg_at[i]) begin
      ev = make_event(`ATK_EV_MSG, line);
      ev[`ATK_EV_INDEX] = i[15:0];
      add(line, msg_at[i] - line_last[line] - 1, ev);
    end
    ev = make_event(`ATK_EV_END, line);
    ev[`ATK_EV_INDEX] = 16'(msg_at.size());
    ev[`ATK_EV_TRUNC] = msg_at.size() < count;
    add(line, end_at - line_last[line] - 1, ev);
    return pcell;
  endfunction

  function automatic void idle_line(int line, int cycles);
    add(line, cycles, '0);
  endfunction

  // CONFIGURATION
  function automatic logic [`ATK_FT_W-1:0] feed_entry(int window, int reorder_ns, int recover_ns,
                                                      longint unsigned start_seq, int unsigned silence_ns);
    logic [`ATK_FT_W-1:0] entry = '0;
    entry[`ATK_FT_ENABLE] = 1'b1;
    entry[`ATK_FT_LINE_EN] = 3'b111;
    entry[`ATK_FT_PORT_A] = 3'(PORT_OF_LINE[0]);
    entry[`ATK_FT_PORT_B] = 3'(PORT_OF_LINE[1]);
    entry[`ATK_FT_PORT_R] = 3'(PORT_OF_LINE[2]);
    entry[`ATK_FT_OUT_EN] = 1'b1;
    entry[`ATK_FT_WINDOW] = 7'(window);
    entry[`ATK_FT_START_SEQ] = start_seq;
    entry[`ATK_FT_REORDER_TO] = 32'(reorder_ns);
    entry[`ATK_FT_RECOVER_TO] = 32'(recover_ns);
    entry[`ATK_FT_SILENCE_TO] = silence_ns;
    return entry;
  endfunction

  // DRIVER
  int ready_percent = 100;
  bit trace = 1'b0;

  always @(posedge clk) begin
    now_ts <= now_ts + NOW_STEP;
    cycle <= cycle + 1;
    case_cycle <= case_cycle + 1;
  end

  task automatic drive_cycle();
    logic [NUM_PORTS-1:0] valid_bits;
    logic [NUM_PORTS*`ATK_EV_W-1:0] data_bits;
    valid_bits = '0;
    data_bits  = '0;
    for (int l = 0; l < LINES; l++) begin
      if (line_queue[l].size() != 0) begin
        if (line_queue[l][0].gap > 0) begin
          line_queue[l][0].gap--;
        end else begin
          item_t item;
          item = line_queue[l].pop_front();
          if (item.ev != '0) begin
            valid_bits[PORT_OF_LINE[l]] = 1'b1;
            data_bits[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W] = item.ev;
          end
        end
      end
    end
    s_ev_valid <= valid_bits;
    s_ev_data  <= data_bits;
    m_po_ready <= chance(ready_percent);
  endtask

  function automatic bit queues_busy();
    for (int l = 0; l < LINES; l++) if (line_queue[l].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // CHECKER STATE
  // Everything below is kept from the ports alone: the events driven, the verdicts, outcomes,
  // records, skew samples and counter pulses of the sequencer.
  typedef struct {
    int line;
    int session;
    longint unsigned first;
    int count;
    bit ended;
    bit trunc;
    int valid;
    int received;
    bit out;
    int out_first;
    int out_count;
    bit out_held;
    int epoch;
  } pkt_t;

  typedef struct {
    int pcell;
    int index;
    int cycle;
  } msg_t;

  typedef struct {
    int ring;
    int kind;
    longint unsigned first;
    longint unsigned last;
    int reason;
    int line;
    longint unsigned tq;
    int at;
  } rec_t;

  typedef struct {
    int session;
    longint unsigned low;
    longint unsigned high;
  } acct_t;

  pkt_t pkts[int];
  logic [1:0] verdict_of[int][int];
  msg_t msgs[LINES][$];
  int line_cell[LINES];
  int line_session[LINES];
  bit line_open[LINES];
  int epoch;
  int last_pkt_session;
  bit any_pkt;
  bit delivered[int][longint unsigned];
  bit joined[int][longint unsigned];
  bit lost[int][longint unsigned];
  longint unsigned out_last[int];
  longint unsigned deliver_last[int];
  rec_t gaps[$];
  rec_t records[$];  // gap and lost records in order
  rec_t reorder_records[$];
  acct_t accts[$];
  int sessions_started;

  int n_deliver, n_held, n_dup, n_drop, n_outcomes, n_gap, n_lost, n_skew, n_reorder;
  int n_trunc, n_heartbeat, n_three_starts, n_recovery;
  int c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew;
  int lost_reasons[8];
  bit random_case;
  int window_cfg, reorder_cfg, recover_cfg;

  // expected from the model
  bit exact;
  int exp_vd[int][int];
  int exp_po_first[int];
  int exp_po_count[int];
  int exp_po_held[int];
  rec_t exp_rec2[$];
  rec_t exp_rec3[$];
  longint unsigned exp_sk[$];
  longint unsigned skews[$];
  int exp_cnt[10];
  int seen_rec2, seen_rec3;

  function automatic void clear_checker();
    pkts.delete();
    verdict_of.delete();
    for (int l = 0; l < LINES; l++) begin
      msgs[l].delete();
      line_open[l] = 0;
    end
    epoch = 0;
    any_pkt = 0;
    delivered.delete();
    joined.delete();
    lost.delete();
    out_last.delete();
    deliver_last.delete();
    gaps.delete();
    records.delete();
    reorder_records.delete();
    accts.delete();
    n_deliver = 0;
    n_held = 0;
    n_dup = 0;
    n_drop = 0;
    n_outcomes = 0;
    n_gap = 0;
    n_lost = 0;
    n_skew = 0;
    n_reorder = 0;
    n_trunc = 0;
    n_heartbeat = 0;
    n_three_starts = 0;
    n_recovery = 0;
    c_delivered = 0;
    c_dup = 0;
    c_held = 0;
    c_gaps = 0;
    c_lost = 0;
    c_stale = 0;
    c_sessions = 0;
    c_reorder = 0;
    c_late = 0;
    c_skew = 0;
    for (int i = 0; i < 8; i++) lost_reasons[i] = 0;
    exact = 0;
    exp_vd.delete();
    exp_po_first.delete();
    exp_po_count.delete();
    exp_po_held.delete();
    exp_rec2.delete();
    exp_rec3.delete();
    exp_sk.delete();
    skews.delete();
    seen_rec2 = 0;
    seen_rec3 = 0;
  endfunction

  function automatic void add_acct(int session, longint unsigned low, longint unsigned high);
    acct_t acct;
    acct.session = session;
    acct.low = low;
    acct.high = high;
    accts.push_back(acct);
  endfunction

  // Sessions use disjoint number ranges, so a record belongs to the session whose range starts
  // highest at or below its first number.
  function automatic int session_of_number(longint unsigned number);
    int best;
    longint unsigned best_low;
    best = -1;
    best_low = 0;
    foreach (accts[i]) begin
      if (accts[i].low <= number && (best < 0 || accts[i].low >= best_low)) begin
        best = accts[i].session;
        best_low = accts[i].low;
      end
    end
    return best;
  endfunction

  function automatic bit holds();
    return window_cfg != 0 && (reorder_cfg != 0 || recover_cfg != 0);
  endfunction

  function automatic bit reason_allowed(int reason);
    if (reorder_cfg == 0 && recover_cfg == 0) return reason == `ATK_LR_IMMEDIATE;
    if (window_cfg == 0) return reason == `ATK_LR_WINDOW;
    // No REFUSED event is driven, and a session loss needs a session change.
    return reason == `ATK_LR_TIMEOUT || reason == `ATK_LR_WINDOW || (reason == `ATK_LR_SESSION && epoch != 0);
  endfunction

  // INPUT MONITOR
  always @(posedge clk) begin
    if (!rst) begin
      int starts;
      starts = 0;
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_KIND] == `ATK_EV_PKT && !ev[`ATK_EV_HEARTBEAT]) starts++;
      end
      if (starts == LINES) n_three_starts++;
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_FEED] == 5'(FEED) && ev[`ATK_EV_LINE] == 2'(l)) begin
          if (trace)
            $display("%0d: line %0d kind %0d seq %0d count %0d index %0d hb %0d trunc %0d session %0d cell %0d",
                     case_cycle, l, ev[`ATK_EV_KIND], ev[`ATK_EV_SEQ], ev[`ATK_EV_COUNT], ev[`ATK_EV_INDEX],
                     ev[`ATK_EV_HEARTBEAT], ev[`ATK_EV_TRUNC], int'(ev[`ATK_EV_SESSION][63:0]), ev[`ATK_EV_CELL]);
          case (ev[`ATK_EV_KIND])
            `ATK_EV_PKT: begin
              int session;
              session = int'(ev[`ATK_EV_SESSION][63:0]);
              if (any_pkt && session != last_pkt_session) epoch++;
              any_pkt = 1;
              last_pkt_session = session;
              line_session[l] = session;
              if (ev[`ATK_EV_HEARTBEAT]) begin
                line_open[l] = 0;
                n_heartbeat++;
              end else begin
                pkt_t pkt;
                int pcell;
                if (l == 2) n_recovery++;
                pcell = int'(ev[`ATK_EV_CELL]);
                if (pkts.exists(pcell) && !pkts[pcell].out) fail($sformatf("cell %0d reused before its outcome", pcell));
                pkt.line = l;
                pkt.session = session;
                pkt.first = ev[`ATK_EV_SEQ];
                pkt.count = int'(ev[`ATK_EV_COUNT]);
                pkt.ended = 0;
                pkt.trunc = 0;
                pkt.valid = 0;
                pkt.received = 0;
                pkt.out = 0;
                pkt.out_first = 0;
                pkt.out_count = 0;
                pkt.out_held = 0;
                pkt.epoch = epoch;
                pkts[pcell] = pkt;
                verdict_of.delete(pcell);
                line_cell[l] = pcell;
                line_open[l] = 1;
              end
            end
            `ATK_EV_MSG: begin
              msg_t msg;
              if (!line_open[l]) fail($sformatf("testbench: message on line %0d outside a packet", l));
              msg.pcell = line_cell[l];
              msg.index = int'(ev[`ATK_EV_INDEX]);
              msg.cycle = cycle;
              msgs[l].push_back(msg);
              pkts[line_cell[l]].received = msg.index + 1;
            end
            `ATK_EV_END: begin
              if (line_open[l]) begin
                pkts[line_cell[l]].ended = 1;
                pkts[line_cell[l]].valid = int'(ev[`ATK_EV_INDEX]);
                pkts[line_cell[l]].trunc = ev[`ATK_EV_TRUNC];
                if (ev[`ATK_EV_TRUNC]) n_trunc++;
              end
              line_open[l] = 0;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // VERDICTS
  always @(posedge clk) begin
    if (!rst) begin
      for (int l = 0; l < LINES; l++) begin
        if (m_vd_valid[l]) begin
          logic [1:0] verdict;
          verdict = m_vd_data[l*2+:2];
          if (msgs[l].size() == 0) fail($sformatf("verdict on line %0d without a message", l));
          else begin
            msg_t msg;
            longint unsigned number;
            int session;
            msg = msgs[l].pop_front();
            number = pkts[msg.pcell].first + 64'(msg.index);
            session = pkts[msg.pcell].session;
            if (cycle - msg.cycle != LAT)
              fail($sformatf("line %0d verdict %0d cycles after its message, expected %0d", l,
                             cycle - msg.cycle, LAT));
            verdict_of[msg.pcell][msg.index] = verdict;
            if (trace)
              $display("%0d: verdict line %0d cell %0d index %0d number %0d: %0d", case_cycle, l, msg.pcell,
                       msg.index, number, verdict);
            case (verdict)
              `ATK_VD_DELIVER: begin
                n_deliver++;
                if (deliver_last.exists(session) && number <= deliver_last[session])
                  fail($sformatf("DELIVER of %0d after DELIVER of %0d", number, deliver_last[session]));
                deliver_last[session] = number;
              end
              `ATK_VD_HELD: n_held++;
              `ATK_VD_DUP: n_dup++;
              default: n_drop++;
            endcase
            if (l != 2 && (verdict == `ATK_VD_DELIVER || verdict == `ATK_VD_HELD)) begin
              if (joined.exists(session) && joined[session].exists(number))
                fail($sformatf("number %0d joined twice (line %0d cell %0d index %0d)", number, l, msg.pcell,
                               msg.index));
              joined[session][number] = 1;
            end
            if (exact) begin
              if (!exp_vd.exists(msg.pcell) || !exp_vd[msg.pcell].exists(msg.index))
                fail($sformatf("cell %0d index %0d has no expected verdict", msg.pcell, msg.index));
              else if (exp_vd[msg.pcell][msg.index] != int'(verdict))
                fail($sformatf("line %0d cell %0d number %0d verdict %0d, model %0d", l, msg.pcell, number,
                               verdict, exp_vd[msg.pcell][msg.index]));
            end
          end
        end
      end
    end
  end

  // OUTCOMES
  always @(posedge clk) begin
    if (!rst && m_po_valid && m_po_ready) begin
      int pcell;
      int first_index;
      int count;
      bit held;
      n_outcomes++;
      pcell = int'(m_po_data[`ATK_PO_CELL]);
      first_index = int'(m_po_data[`ATK_PO_FIRST]);
      count = int'(m_po_data[`ATK_PO_COUNT]);
      held = m_po_data[`ATK_PO_HELD];
      if (trace) $display("%0d: outcome cell %0d first %0d count %0d held %0d", case_cycle, pcell, first_index, count, held);
      if (!pkts.exists(pcell)) fail($sformatf("outcome for unknown cell %0d", pcell));
      else if (pkts[pcell].out) fail($sformatf("second outcome for cell %0d", pcell));
      else begin
        pkt_t pkt;
        pkt = pkts[pcell];
        // A session change cuts the old session's packets, and the flush may release one before its END.
        if (!pkt.ended && pkt.epoch == epoch) fail($sformatf("outcome for cell %0d before its END", pcell));
        if (int'(m_po_data[`ATK_PO_LINE]) != pkt.line || m_po_data[`ATK_PO_RECOVERED] != (pkt.line == 2))
          fail($sformatf("outcome for cell %0d names line %0d, recovered %0d", pcell, m_po_data[`ATK_PO_LINE],
                         m_po_data[`ATK_PO_RECOVERED]));
        if (pkt.ended && m_po_data[`ATK_PO_TRUNC] != pkt.trunc)
          fail($sformatf("outcome for cell %0d truncated flag %0d, END said %0d", pcell, m_po_data[`ATK_PO_TRUNC],
                         pkt.trunc));
        if (count != 0) begin
          int limit;
          longint unsigned run_first;
          limit = pkt.ended ? pkt.valid : pkt.received;
          if (first_index + count > limit)
            fail($sformatf("cell %0d run %0d+%0d past its %0d messages", pcell, first_index, count, limit));
          run_first = pkt.first + 64'(first_index);
          if (out_last.exists(pkt.session) && run_first <= out_last[pkt.session])
            fail($sformatf("run %0d..%0d of cell %0d after a run that ended at %0d", run_first,
                           run_first + 64'(count) - 1, pcell, out_last[pkt.session]));
          for (int k = 0; k < count; k++) begin
            longint unsigned number;
            number = run_first + 64'(k);
            if (delivered.exists(pkt.session) && delivered[pkt.session].exists(number))
              fail($sformatf("number %0d delivered twice", number));
            if (lost.exists(pkt.session) && lost[pkt.session].exists(number))
              fail($sformatf("number %0d delivered after its lost record", number));
            delivered[pkt.session][number] = 1;
          end
          out_last[pkt.session] = run_first + 64'(count) - 1;
        end
        if (exact) begin
          if (!exp_po_count.exists(pcell)) fail($sformatf("cell %0d has no expected outcome", pcell));
          else if (exp_po_count[pcell] != count || (count != 0 && (exp_po_first[pcell] != first_index
                   || exp_po_held[pcell] != int'(held))))
            fail($sformatf("cell %0d outcome first %0d count %0d held %0d, model %0d %0d %0d", pcell, first_index,
                           count, held, exp_po_first[pcell], exp_po_count[pcell], exp_po_held[pcell]));
        end
        pkts[pcell].out = 1;
        pkts[pcell].out_first = first_index;
        pkts[pcell].out_count = count;
        pkts[pcell].out_held = held;
      end
    end
  end

  // RECORDS
  // A reorder-drop record names its packet from the first dropped message to the end of the
  // announced count, which is the whole packet unless a live copy was dropped part way.
  function automatic bit names_packet_tail(int line, longint unsigned first, longint unsigned count);
    foreach (pkts[pcell])
      if (pkts[pcell].line == line && pkts[pcell].first <= first
          && first + count == pkts[pcell].first + 64'(pkts[pcell].count)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void compare_record(rec_t got, ref rec_t want[$], ref int seen);
    if (seen >= want.size()) fail($sformatf("ring %0d record %0d not in the model", got.ring, seen));
    else if (got.kind != want[seen].kind || got.first != want[seen].first || got.last != want[seen].last
             || got.reason != want[seen].reason || got.line != want[seen].line || got.tq != want[seen].tq)
      fail($sformatf("ring %0d record %0d kind %0d %0d..%0d reason %0d line %0d tq %0d, model kind %0d %0d..%0d reason %0d line %0d tq %0d",
                     got.ring, seen, got.kind, got.first, got.last, got.reason, got.line, got.tq, want[seen].kind,
                     want[seen].first, want[seen].last, want[seen].reason, want[seen].line, want[seen].tq));
    seen++;
  endfunction

  always @(posedge clk) begin
    if (!rst && m_rec_valid) begin
      rec_t rec;
      rec.ring = int'(m_rec_ring);
      rec.kind = int'(m_rec_data[`ATK_REC_KIND]);
      rec.first = m_rec_data[`ATK_REC_SEQ_FIRST];
      rec.last = m_rec_data[`ATK_REC_SEQ_LAST];
      rec.reason = int'(m_rec_data[`ATK_RF_LOST_REASON]);
      rec.line = int'(m_rec_data[`ATK_REC_FEED2]);
      rec.tq = m_rec_data[`ATK_REC_TQ_EVENT];
      rec.at = case_cycle;
      if (trace)
        $display("%0d: record ring %0d kind %0d %0d..%0d reason %0d line %0d", case_cycle, rec.ring, rec.kind, rec.first,
                 rec.last, rec.reason, rec.line);
      if (m_rec_data[`ATK_REC_FEED] != 8'(FEED)) fail($sformatf("record for feed %0d", m_rec_data[`ATK_REC_FEED]));
      if (rec.kind == `ATK_RK_REORDER) begin
        n_reorder++;
        if (rec.ring != `ATK_RING_OVERFLOW) fail("reorder-drop record off ring 3");
        if (int'(m_rec_data[`ATK_REC_PORT]) != PORT_OF_LINE[rec.line % LINES] || rec.line > 2)
          fail($sformatf("reorder-drop record line %0d port %0d", rec.line, m_rec_data[`ATK_REC_PORT]));
        rec.last = m_rec_data[143:128];
        if (!names_packet_tail(rec.line, rec.first, rec.last))
          fail($sformatf("reorder-drop record %0d count %0d line %0d names no packet", rec.first, rec.last,
                         rec.line));
        reorder_records.push_back(rec);
        if (exact) compare_record(rec, exp_rec3, seen_rec3);
      end else if (rec.kind == `ATK_RK_GAP || rec.kind == `ATK_RK_LOST) begin
        int session;
        if (rec.ring != `ATK_RING_GAP) fail("gap or lost record off ring 2");
        if (rec.line > 2) fail($sformatf("record line %0d", rec.line));
        if (rec.last < rec.first || rec.last - rec.first > 100000)
          fail($sformatf("record range %0d..%0d", rec.first, rec.last));
        session = session_of_number(rec.first);
        records.push_back(rec);
        if (rec.kind == `ATK_RK_GAP) begin
          n_gap++;
          if (rec.reason != 0) fail($sformatf("gap record with reason %0d", rec.reason));
          foreach (gaps[i])
            if (session_of_number(gaps[i].first) == session && rec.first <= gaps[i].last && gaps[i].first <= rec.last)
              fail($sformatf("gap record %0d..%0d overlaps gap record %0d..%0d", rec.first, rec.last, gaps[i].first,
                             gaps[i].last));
          gaps.push_back(rec);
        end else begin
          bit reported;
          n_lost++;
          if (rec.reason < 8) lost_reasons[rec.reason]++;
          if (!reason_allowed(rec.reason)) fail($sformatf("lost record %0d..%0d with reason %0d", rec.first,
                                                          rec.last, rec.reason));
          reported = 0;
          foreach (gaps[i])
            if (session_of_number(gaps[i].first) == session && gaps[i].first <= rec.first && rec.first <= gaps[i].last)
              reported = 1;
          if (!reported) fail($sformatf("lost record %0d..%0d with no gap record before it", rec.first, rec.last));
          for (longint unsigned n = rec.first; n <= rec.last && n < rec.first + 100000; n++) begin
            if (lost.exists(session) && lost[session].exists(n)) fail($sformatf("number %0d in two lost records", n));
            if (delivered.exists(session) && delivered[session].exists(n))
              fail($sformatf("number %0d lost after its delivery", n));
            lost[session][n] = 1;
          end
        end
        if (exact) compare_record(rec, exp_rec2, seen_rec2);
      end else fail($sformatf("record kind %0d", rec.kind));
    end
  end

  // SKEW AND COUNTERS
  always @(posedge clk) begin
    if (!rst) begin
      if (m_sk_valid) begin
        n_skew++;
        if (m_sk_data[`ATK_SK_FEED] != 5'(FEED)) fail("skew sample for another feed");
        skews.push_back(64'(m_sk_data[`ATK_SK_SKEW]));
        if (trace) $display("%0d: skew %0d", case_cycle, $signed(m_sk_data[`ATK_SK_SKEW]));
      end
      c_delivered += cnt_feed[`ATK_CF_DELIVERED];
      c_dup += cnt_feed[`ATK_CF_DUPLICATE];
      c_held += cnt_feed[`ATK_CF_HELD];
      c_gaps += cnt_feed[`ATK_CF_GAPS];
      c_lost += cnt_feed[`ATK_CF_LOST];
      c_stale += cnt_feed[`ATK_CF_STALE];
      c_sessions += cnt_feed[`ATK_CF_SESSIONS];
      c_reorder += cnt_feed[`ATK_CF_REORDER];
      c_late += cnt_feed[`ATK_CF_LATE_RECOV];
      if (trace && (cnt_feed[`ATK_CF_LATE_RECOV] || cnt_feed[`ATK_CF_STALE] || cnt_feed[`ATK_CF_REORDER]))
        $display("%0d: counters late %0d stale %0d reorder %0d", case_cycle, cnt_feed[`ATK_CF_LATE_RECOV],
                 cnt_feed[`ATK_CF_STALE], cnt_feed[`ATK_CF_REORDER]);
      c_skew += cnt_feed[`ATK_CF_SKEW];
    end
  end

  // END OF A CASE
  // Verdicts of a released packet can still be on their way when its outcome leaves, so the run is
  // compared with the verdicts here.
  function automatic void check_runs();
    int held_packets;
    held_packets = 0;
    foreach (pkts[pcell]) begin
      pkt_t pkt;
      bit has_deliver, has_held;
      pkt = pkts[pcell];
      if (!pkt.out) begin
        fail($sformatf("cell %0d (line %0d first %0d) has no outcome", pcell, pkt.line, pkt.first));
        continue;
      end
      has_deliver = 0;
      has_held = 0;
      if (verdict_of.exists(pcell)) begin
        foreach (verdict_of[pcell][index]) begin
          logic [1:0] verdict;
          bit in_run;
          verdict = verdict_of[pcell][index];
          in_run = pkt.out_count != 0 && index >= pkt.out_first && index < pkt.out_first + pkt.out_count;
          if (verdict == `ATK_VD_DELIVER) has_deliver = 1;
          if (verdict == `ATK_VD_HELD) has_held = 1;
          if (verdict == `ATK_VD_DELIVER && (!in_run || pkt.out_held))
            fail($sformatf("cell %0d index %0d DELIVER outside its live run (first %0d count %0d held %0d)", pcell,
                           index, pkt.out_first, pkt.out_count, pkt.out_held));
          if (in_run && verdict == `ATK_VD_DROP)
            fail($sformatf("cell %0d index %0d DROP inside its run", pcell, index));
          if (in_run && !pkt.out_held && verdict == `ATK_VD_HELD)
            fail($sformatf("cell %0d index %0d HELD inside a live run", pcell, index));
        end
      end
      if (has_held) held_packets++;
    end
    if (c_held < held_packets)
      fail($sformatf("HELD counter %0d, but %0d packets got HELD verdicts", c_held, held_packets));
    if (!holds() && (c_held != 0 || n_held != 0))
      fail("a packet was held in a feed that holds nothing");
  endfunction

  function automatic void check_accounts();
    foreach (accts[i]) begin
      int session;
      longint unsigned top;
      session = accts[i].session;
      if (accts[i].high != 0) top = accts[i].high + 1;
      else begin
        top = accts[i].low;
        if (delivered.exists(session)) foreach (delivered[session][n]) if (n + 1 > top) top = n + 1;
        if (lost.exists(session)) foreach (lost[session][n]) if (n + 1 > top) top = n + 1;
      end
      for (longint unsigned n = accts[i].low; n < top; n++) begin
        bit is_delivered, is_lost;
        is_delivered = delivered.exists(session) && delivered[session].exists(n);
        is_lost = lost.exists(session) && lost[session].exists(n);
        if (is_delivered == is_lost)
          fail($sformatf("session %0d number %0d is %s", session, n, is_delivered ? "delivered and lost"
                                                                                    : "neither delivered nor lost"));
      end
      if (accts[i].high != 0) begin
        if (delivered.exists(session)) foreach (delivered[session][n])
          if (n > accts[i].high) fail($sformatf("session %0d number %0d delivered past the last sent", session, n));
        if (lost.exists(session)) foreach (lost[session][n])
          if (n > accts[i].high) fail($sformatf("session %0d number %0d lost past the last sent", session, n));
      end
    end
  endfunction

  // A cycle with index-0 duplicates on A and B makes one sample, so samples are compared as a set.
  function automatic void compare_skews();
    longint unsigned got[$], want[$];
    int i, j, shown_here;
    got = skews;
    want = exp_sk;
    got.sort();
    want.sort();
    i = 0;
    j = 0;
    shown_here = 0;
    while (i < got.size() || j < want.size()) begin
      if (j >= want.size() || (i < got.size() && got[i] < want[j])) begin
        if (shown_here++ < 4) fail($sformatf("skew sample %0d not in the model", $signed(32'(got[i]))));
        i++;
      end else if (i >= got.size() || want[j] < got[i]) begin
        if (shown_here++ < 4) fail($sformatf("model skew sample %0d not made", $signed(32'(want[j]))));
        j++;
      end else begin
        i++;
        j++;
      end
    end
    if (shown_here != 0) fail($sformatf("%0d skew samples, model %0d, %0d differ", got.size(), want.size(),
                                        shown_here));
  endfunction

  function automatic void check_counters();
    if (c_delivered != n_deliver + n_held || c_dup != n_dup)
      fail($sformatf("DELIVERED %0d and DUPLICATE %0d counters, verdicts %0d and %0d", c_delivered, c_dup,
                     n_deliver + n_held, n_dup));
    if (c_gaps != n_gap || c_lost != n_lost || c_skew != n_skew)
      fail($sformatf("GAPS %0d LOST %0d SKEW %0d counters, %0d gap and %0d lost records, %0d samples", c_gaps,
                     c_lost, c_skew, n_gap, n_lost, n_skew));
    // Holes declared at once count a drop past the owner with no record.
    if (holds() && c_reorder != n_reorder)
      fail($sformatf("REORDER counter %0d, %0d reorder-drop records", c_reorder, n_reorder));
    if (!holds() && n_reorder != 0) fail($sformatf("%0d reorder-drop records in a feed that holds nothing", n_reorder));
    if (!exact) return;
    if (seen_rec2 != exp_rec2.size() || seen_rec3 != exp_rec3.size())
      fail($sformatf("records %0d on ring 2 and %0d on ring 3, model %0d and %0d", seen_rec2, seen_rec3,
                     exp_rec2.size(), exp_rec3.size()));
    compare_skews();
    if (c_delivered != exp_cnt[0] || c_dup != exp_cnt[1] || c_held != exp_cnt[2] || c_gaps != exp_cnt[3]
        || c_lost != exp_cnt[4] || c_stale != exp_cnt[5] || c_sessions != exp_cnt[6] || c_reorder != exp_cnt[7]
        || c_late != exp_cnt[8] || c_skew != exp_cnt[9])
      fail($sformatf("counters %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                     c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew,
                     exp_cnt[0], exp_cnt[1], exp_cnt[2], exp_cnt[3], exp_cnt[4], exp_cnt[5], exp_cnt[6],
                     exp_cnt[7], exp_cnt[8], exp_cnt[9]));
  endfunction

  // RUN
  task automatic start_case(string name, logic [`ATK_FT_W-1:0] entry, int ready);
    case_name = name;
    random_case = 0;
    case_errors = 0;
    shown = 0;
    cfg_feed = entry;
    window_cfg = int'(entry[`ATK_FT_WINDOW]);
    reorder_cfg = int'(entry[`ATK_FT_REORDER_TO]);
    recover_cfg = int'(entry[`ATK_FT_RECOVER_TO]);
    ready_percent = ready;
    rst = 1'b1;
    for (int l = 0; l < LINES; l++) begin
      line_queue[l].delete();
      line_last[l] = -1;
    end
    next_cell = 0;
    repeat (4) begin
      @(negedge clk);
      drive_cycle();
    end
    clear_checker();
    @(negedge clk);
    rst = 1'b0;
    now_ts = NOW0;
    case_cycle = 0;
  endtask

  task automatic run_case(int cycles);
    while ((queues_busy() || case_cycle < cycles) && case_cycle < MAX_CASE_CYCLES) begin
      drive_cycle();
      @(negedge clk);
    end
    ready_percent = 100;
    repeat (LAT + 40) begin
      drive_cycle();
      @(negedge clk);
    end
    if (case_cycle >= MAX_CASE_CYCLES) fail("case ran out of cycles");
  endtask

  function automatic void finish_case();
    for (int l = 0; l < LINES; l++)
      if (msgs[l].size() != 0) fail($sformatf("%0d messages on line %0d got no verdict", msgs[l].size(), l));
    check_runs();
    check_accounts();
    check_counters();
    if (random_case)
      $display("%s: %0d truncations, %0d heartbeats, %0d recovery packets, %0d three-line starts", case_name, n_trunc,
               n_heartbeat, n_recovery, n_three_starts);
    $display("%s: %0d packets, verdicts %0d DELIVER %0d HELD %0d DUP %0d DROP, %0d outcomes, %0d gap and %0d lost records (timeout %0d, window %0d, session %0d, at once %0d), %0d reorder drops, %0d skews, %0d errors",
             case_name, pkts.num(), n_deliver, n_held, n_dup, n_drop, n_outcomes, n_gap, n_lost,
             lost_reasons[`ATK_LR_TIMEOUT], lost_reasons[`ATK_LR_WINDOW], lost_reasons[`ATK_LR_SESSION],
             lost_reasons[`ATK_LR_IMMEDIATE], n_reorder, n_skew, case_errors);
  endfunction

  // CASE FILES
  task automatic run_file(string path);
    int fd;
    string word;
    string name;
    int window, reorder_ns, recover_ns, exact_flag, cycles, code;
    longint unsigned start_seq, silence;
    int prev_cycle[LINES];
    item_t pending[LINES][$];
    rec_t exp2[$], exp3[$];
    longint unsigned sk[$];
    acct_t file_accts[$];
    int vd[int][int];
    int po_first[int], po_count[int], po_held[int];
    int cnt[10];
    bit done;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      case_name = path;
      fail($sformatf("cannot open %s", path));
      return;
    end
    code = $fscanf(fd, "%s %s %d %d %d %d %d %d %d", word, name, window, reorder_ns, recover_ns, start_seq,
                   silence, exact_flag, cycles);
    if (code != 9 || word != "case") begin
      case_name = path;
      fail("case file does not start with its case line");
      $fclose(fd);
      return;
    end
    for (int l = 0; l < LINES; l++) prev_cycle[l] = -1;
    done = 0;
    while (!done) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) break;
      if (word == "ev") begin
        int at, line, kind, heartbeat, trunc, session, count, index, pid;
        longint unsigned seq, tq;
        ev_t ev;
        item_t item;
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", at, line, kind, heartbeat, trunc, session, seq,
                       count, index, pid, tq);
        if (code != 11) break;
        ev = make_event(kind[1:0], line);
        case (kind)
          `ATK_EV_PKT: begin
            ev[`ATK_EV_HEARTBEAT] = heartbeat[0];
            ev[`ATK_EV_SESSION] = session_bits(session);
            ev[`ATK_EV_SEQ] = seq;
            ev[`ATK_EV_COUNT] = count[15:0];
            ev[`ATK_EV_CELL] = heartbeat ? 10'd0 : pid[9:0];
            ev[`ATK_EV_TQ] = tq[39:0];
          end
          `ATK_EV_MSG: begin
            ev[`ATK_EV_INDEX] = index[15:0];
            ev[`ATK_EV_TQ] = tq[39:0] + 40'(index * 8);
          end
          default: begin
            ev[`ATK_EV_INDEX] = index[15:0];
            ev[`ATK_EV_TRUNC] = trunc[0];
          end
        endcase
        item.gap = at - prev_cycle[line] - 1;
        item.ev = ev;
        prev_cycle[line] = at;
        pending[line].push_back(item);
      end else if (word == "acct") begin
        acct_t acct;
        int session;
        code = $fscanf(fd, "%d %d %d", session, acct.low, acct.high);
        if (code != 3) break;
        acct.session = session;
        file_accts.push_back(acct);
      end else if (word == "vd") begin
        int pid, index, verdict;
        code = $fscanf(fd, "%d %d %d", pid, index, verdict);
        if (code != 3) break;
        vd[pid][index] = verdict;
      end else if (word == "po") begin
        int pid, first, count, held;
        code = $fscanf(fd, "%d %d %d %d", pid, first, count, held);
        if (code != 4) break;
        po_first[pid] = first;
        po_count[pid] = count;
        po_held[pid] = held;
      end else if (word == "rec") begin
        rec_t rec;
        code = $fscanf(fd, "%d %d %d %d %d %d %d", rec.ring, rec.kind, rec.first, rec.last, rec.reason, rec.line,
                       rec.tq);
        if (code != 7) break;
        if (rec.ring == 3) exp3.push_back(rec);
        else exp2.push_back(rec);
      end else if (word == "sk") begin
        longint unsigned value;
        code = $fscanf(fd, "%d", value);
        if (code != 1) break;
        sk.push_back(value);
      end else if (word == "cnt") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", cnt[0], cnt[1], cnt[2], cnt[3], cnt[4], cnt[5],
                       cnt[6], cnt[7], cnt[8], cnt[9]);
        if (code != 10) break;
      end else if (word == "done") begin
        done = 1;
      end else break;
    end
    $fclose(fd);

    // Each case file draws its outcome backpressure from its own name, so a case behaves the same alone,
    // in the known list and in the regular one.
    rng = base_seed;
    foreach (name[i]) rng = rng * 32'd31 + 32'(name[i]);
    if (rng == 0) rng = 32'h1;
    start_case(name, feed_entry(window, reorder_ns, recover_ns, start_seq, silence[31:0]),
               exact_flag ? 100 : 85);
    // Flag 2 marks a short directed stimulus with the model's results, not random traffic.
    random_case = exact_flag != 2;
    if (!done) fail($sformatf("case file %s has an unreadable line after '%s'", path, word));
    foreach (file_accts[i]) accts.push_back(file_accts[i]);
    exact = exact_flag != 0;
    exp_vd = vd;
    exp_po_first = po_first;
    exp_po_count = po_count;
    exp_po_held = po_held;
    exp_rec2 = exp2;
    exp_rec3 = exp3;
    exp_sk = sk;
    exp_cnt = cnt;
    for (int l = 0; l < LINES; l++) line_queue[l] = pending[l];
    run_case(cycles);
    // A random case that lacks one of these tests less than it claims.
    if (random_case && (n_trunc == 0 || n_heartbeat == 0 || n_three_starts == 0 || n_recovery == 0))
      fail($sformatf("traffic has %0d truncations, %0d heartbeats, %0d three-line starts, %0d recovery packets",
                     n_trunc, n_heartbeat, n_three_starts, n_recovery));
    if (random_case && holds() && lost_reasons[`ATK_LR_TIMEOUT] == 0) fail("no hole timed out");
    finish_case();
  endtask

  // DIRECTED CASES
  // Expected values below are worked by hand from the sequencer rules.
  function automatic void want_verdicts(int pcell, string verdicts);
    for (int i = 0; i < verdicts.len(); i++) begin
      logic [1:0] want;
      case (verdicts[i])
        "D": want = `ATK_VD_DELIVER;
        "H": want = `ATK_VD_HELD;
        "U": want = `ATK_VD_DUP;
        default: want = `ATK_VD_DROP;
      endcase
      if (!verdict_of.exists(pcell) || !verdict_of[pcell].exists(i)) fail($sformatf("cell %0d index %0d has no verdict", pcell, i));
      else if (verdict_of[pcell][i] != want)
        fail($sformatf("cell %0d index %0d verdict %0d, expected %0d (%s)", pcell, i, verdict_of[pcell][i], want,
                       verdicts));
    end
  endfunction

  function automatic void want_outcome(int pcell, int first, int count, bit held);
    if (!pkts.exists(pcell) || !pkts[pcell].out) fail($sformatf("cell %0d has no outcome", pcell));
    else if (pkts[pcell].out_count != count || (count != 0 && (pkts[pcell].out_first != first
             || pkts[pcell].out_held != held)))
      fail($sformatf("cell %0d outcome first %0d count %0d held %0d, expected %0d %0d %0d", pcell,
                     pkts[pcell].out_first, pkts[pcell].out_count, pkts[pcell].out_held, first, count, held));
  endfunction

  function automatic void want_lost_records(longint unsigned first, longint unsigned last, int reason);
    bit found_gap, found_lost;
    found_gap = 0;
    found_lost = 0;
    foreach (gaps[i]) if (gaps[i].first == first && gaps[i].last == last) found_gap = 1;
    if (!found_gap) fail($sformatf("no gap record %0d..%0d", first, last));
    if (n_lost != 1 || lost_reasons[reason] != 1)
      fail($sformatf("%0d lost records, %0d with reason %0d, expected one", n_lost, lost_reasons[reason], reason));
    for (longint unsigned n = first; n <= last; n++) begin
      int session;
      session = session_of_number(n);
      if (!lost.exists(session) || !lost[session].exists(n)) fail($sformatf("number %0d not lost", n));
    end
  endfunction

  localparam int DIRECTED_WINDOW = 2;
  localparam int DIRECTED_TO_NS = 1000;
  localparam int SILENCE_SHORT_NS = 200;

  function automatic void want_no_records();
    if (n_gap != 0 || n_lost != 0 || n_reorder != 0)
      fail($sformatf("%0d gap, %0d lost and %0d reorder-drop records, expected none", n_gap, n_lost, n_reorder));
  endfunction

  function automatic void add_heartbeat(int line, int session, longint unsigned number, int gap, int at);
    ev_t ev;
    ev = make_event(`ATK_EV_PKT, line);
    ev[`ATK_EV_HEARTBEAT] = 1'b1;
    ev[`ATK_EV_SESSION] = session_bits(session);
    ev[`ATK_EV_SEQ] = number;
    ev[`ATK_EV_TQ] = tq_at(at);
    add(line, gap, ev);
  endfunction

  // A session taken back after silence, whose own packet arrives while the other session is
  // flushed, is covered from the taken-back session's expected number (M1). B's copy of 1 is
  // a duplicate. With wide set it also carries 2, which is held and released from index 1.
  task automatic test_m1(bit wide);
    int a1, a21, a23, b1, a3;
    string name;
    name = wide ? "M1 taken-back session, B carries 1-2" : "M1 taken-back session, B carries 1";
    start_case(name, feed_entry(DIRECTED_WINDOW, DIRECTED_TO_NS, DIRECTED_TO_NS, 1, SILENCE_SHORT_NS), 100);
    // S2 is added last, so its lost record is taken as its own although both sessions start at 1
    add_acct(1, 1, wide ? 4 : 3);
    add_acct(2, 1, 0);
    a1 = send_packet(0, 1, 1, 1, 2, 0, 1, tq_at(2));  // S1 starts at 1, E(S1) = 2
    a21 = send_packet(0, 2, 1, 1, 10, 0, 1, tq_at(15));  // S2 from START_SEQ, E(S2) = 2
    a23 = send_packet(0, 2, 3, 1, 4, 0, 1, tq_at(22));  // held, hole 2
    idle_line(0, 140);  // S2 silent past SILENCE_TO, its hole not yet timed out
    idle_line(1, 180);
    b1 = send_packet(1, 1, 1, wide ? 2 : 1, 0, 0, wide ? 2 : 1, tq_at(181));  // S1 taken back, S2 flushed
    idle_line(1, 40);
    a3 = send_packet(0, 1, wide ? 3 : 2, 2, 60, 0, 2, tq_at(229));
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a1, "D");
    want_verdicts(a21, "D");
    want_verdicts(a23, "H");
    want_verdicts(b1, wide ? "UH" : "U");
    want_verdicts(a3, "DD");
    want_outcome(a1, 0, 1, 0);
    want_outcome(a21, 0, 1, 0);
    want_outcome(a23, 0, 1, 1);
    want_outcome(b1, 1, wide ? 1 : 0, 1);
    want_outcome(a3, 0, 2, 0);
    want_lost_records(2, 2, `ATK_LR_SESSION);
    if (c_sessions != 3) fail($sformatf("%0d sessions counted, expected 3", c_sessions));
    if (c_stale != 0) fail($sformatf("%0d stale pulses, expected none", c_stale));
    finish_case();
  endtask

  // A session change with nothing to flush starts the new session at once, and the packet that
  // started it is decided under START_SEQ like any later one: above it, the packet is held.
  task automatic test_new_session_held();
    int a1, a22, b21;
    start_case("new session's first packet above START_SEQ", feed_entry(DIRECTED_WINDOW, DIRECTED_TO_NS,
                                                                       DIRECTED_TO_NS, 1, 32'hFFFF_FFFF), 100);
    add_acct(1, 1, 1);
    add_acct(2, 1, 2);
    a1 = send_packet(0, 1, 1, 1, 2, 0, 1, tq_at(2));  // S1 starts at 1
    a22 = send_packet(0, 2, 2, 1, 10, 0, 1, tq_at(15));  // S2 at E = 1: held
    idle_line(1, 40);
    b21 = send_packet(1, 2, 1, 1, 0, 0, 1, tq_at(41));  // fills 1, then 2 is released
    idle_line(1, 60);
    run_case(0);
    want_verdicts(a1, "D");
    want_verdicts(a22, "H");
    want_verdicts(b21, "D");
    want_outcome(a1, 0, 1, 0);
    want_outcome(a22, 0, 1, 1);
    want_outcome(b21, 0, 1, 0);
    want_no_records();
    if (c_sessions != 2) fail($sformatf("%0d sessions counted, expected 2", c_sessions));
    finish_case();
  endtask

  // A live recovery copy runs past a held head that is still arriving at E (M2). R's 4 to 6 are
  // copies of the head's numbers, so they get DUP. At 7 nothing carries the number and the head
  // carries E, so R's packet is held from there, covered up to 6, and released after the head.
  task automatic test_m2_release();
    int a1, a3, a4, b2, r4, a9;
    start_case("M2 live copy past a held head at E after a release",
               feed_entry(DIRECTED_WINDOW, DIRECTED_TO_NS, DIRECTED_TO_NS, 1, 32'hFFFF_FFFF), 100);
    add_acct(1, 1, 9);
    a1 = send_packet(0, 1, 1, 1, 2, 0, 1, tq_at(2));  // E = 2
    a3 = send_packet(0, 1, 3, 1, 4, 0, 1, tq_at(9));  // held, hole 2
    a4 = send_packet(0, 1, 4, 3, 4, 30, 3, tq_at(16));  // held, its messages at 17, 48 and 79
    idle_line(1, 30);
    b2 = send_packet(1, 1, 2, 1, 0, 0, 1, tq_at(31));  // fills 2, then 3 is released and 4-6 carries E
    idle_line(2, 45);
    r4 = send_packet(2, 1, 4, 5, 0, 0, 5, tq_at(46));
    idle_line(0, 10);
    a9 = send_packet(0, 1, 9, 1, 0, 0, 1, tq_at(92));
    add_heartbeat(0, 1, 10, 5, 99);
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a1, "D");
    want_verdicts(a3, "H");
    want_verdicts(a4, "HHH");
    want_verdicts(b2, "D");
    want_verdicts(r4, "UUUHH");
    want_verdicts(a9, "D");
    want_outcome(a1, 0, 1, 0);
    want_outcome(a3, 0, 1, 1);
    want_outcome(a4, 0, 3, 1);
    want_outcome(b2, 0, 1, 0);
    want_outcome(r4, 3, 2, 1);
    want_outcome(a9, 0, 1, 0);
    want_no_records();
    if (c_held != 3) fail($sformatf("HELD counter %0d, expected 3", c_held));
    finish_case();
  endtask

  // The set-up of the protocol model's M2: the head at E is a new-session packet that was held
  // behind the old session's flush and still arrives when recovery sends 1-3.
  task automatic test_m2_flush();
    int a10, a12, a1, r1, a4;
    start_case("M2 live copy past a held head at E after a flush",
               feed_entry(DIRECTED_WINDOW, DIRECTED_TO_NS, DIRECTED_TO_NS, 1, 32'hFFFF_FFFF), 100);
    add_acct(1, 10, 0);
    add_acct(2, 1, 4);
    a10 = send_packet(0, 1, 10, 1, 2, 0, 1, tq_at(2));  // S1 starts at 10
    a12 = send_packet(0, 1, 12, 1, 4, 0, 1, tq_at(9));  // held, hole 11
    a1 = send_packet(0, 2, 1, 1, 10, 70, 0, tq_at(22));  // S2 change, S1 flushed, 1 held
    begin
      ev_t ev;
      // the held head's only message comes after the recovery copy has ended
      line_queue[0].pop_back();
      idle_line(0, 70);
      ev = make_event(`ATK_EV_MSG, 0);
      ev[`ATK_EV_INDEX] = 16'd0;
      add(0, 0, ev);
      ev = make_event(`ATK_EV_END, 0);
      ev[`ATK_EV_INDEX] = 16'd1;
      add(0, 0, ev);
    end
    idle_line(2, 50);
    r1 = send_packet(2, 2, 1, 3, 0, 1, 3, tq_at(51));
    idle_line(0, 20);
    a4 = send_packet(0, 2, 4, 1, 0, 0, 1, tq_at(117));
    add_heartbeat(0, 2, 5, 5, 125);
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a10, "D");
    want_verdicts(a12, "H");
    want_verdicts(a1, "H");
    want_verdicts(r1, "UHH");
    want_verdicts(a4, "D");
    want_outcome(a10, 0, 1, 0);
    want_outcome(a12, 0, 1, 1);
    want_outcome(a1, 0, 1, 1);
    want_outcome(r1, 1, 2, 1);
    want_outcome(a4, 0, 1, 0);
    want_lost_records(11, 11, `ATK_LR_SESSION);
    if (c_held != 3) fail($sformatf("HELD counter %0d, expected 3", c_held));
    finish_case();
  endtask

  // due is the case cycle at which the record is expected (0 leaves its time unchecked), and it may
  // come up to RECORD_SLACK cycles later.
  localparam int RECORD_SLACK = 24;

  function automatic void want_record(int index, int kind, longint unsigned first, longint unsigned last, int reason,
                                      int line, longint unsigned tq, int due = 0);
    rec_t got;
    if (index >= records.size()) begin
      fail($sformatf("record %0d missing (kind %0d %0d..%0d)", index, kind, first, last));
      return;
    end
    got = records[index];
    if (got.kind != kind || got.first != first || got.last != last || got.reason != reason || got.line != line
        || got.tq != tq)
      fail($sformatf("record %0d kind %0d %0d..%0d reason %0d line %0d tq %0d, expected %0d %0d..%0d %0d %0d %0d",
                     index, got.kind, got.first, got.last, got.reason, got.line, got.tq, kind, first, last, reason,
                     line, tq));
    if (due != 0 && (got.at < due || got.at > due + RECORD_SLACK))
      fail($sformatf("record %0d at cycle %0d, due at %0d", index, got.at, due));
  endfunction

  // Case cycle at which a timeout of ns nanoseconds runs out for an item of case cycle at.
  function automatic int due_after(int at, int ns);
    return at + int'($ceil(real'(ns) * 65536.0 / real'(NOW_STEP)));
  endfunction

  function automatic void want_record_count(int count);
    if (records.size() != count) fail($sformatf("%0d gap and lost records, expected %0d", records.size(), count));
  endfunction

  function automatic logic [`ATK_FT_W-1:0] directed_entry(int window);
    return feed_entry(window, DIRECTED_TO_NS, DIRECTED_TO_NS, 1, 32'hFFFF_FFFF);
  endfunction

  // A hole that was filled, and a heartbeat mark that E reached, leave no age behind: a later hole
  // ages from its own entries.
  task automatic test_hole_age();
    int a1, a5, b3, r9, a6, b8;
    start_case("hole age from the entries above E", directed_entry(8), 100);
    add_acct(1, 1, 9);
    a1 = send_at(0, 1, 1, 2, 2, 0, 2);  // E = 3
    add_heartbeat(1, 1, 6, 8 - line_last[1] - 1, 8);  // mark 6 from cycle 8
    a5 = send_at(0, 1, 5, 1, 10, 0, 1);  // held, hole 3-4
    b3 = send_at(1, 1, 3, 2, 20, 0, 2);  // fills, 5 released, E = 6 clears the mark
    r9 = send_at(2, 1, 9, 1, 900, 0, 1);  // held, hole 6-8 from cycle 900
    a6 = send_at(0, 1, 6, 2, 910, 0, 2);
    b8 = send_at(1, 1, 8, 1, 920, 0, 1);  // fills, 9 released, E = 10
    idle_line(0, 100);
    run_case(0);
    want_verdicts(a1, "DD");
    want_verdicts(a5, "H");
    want_verdicts(b3, "DD");
    want_verdicts(r9, "H");
    want_verdicts(a6, "DD");
    want_verdicts(b8, "D");
    want_outcome(a5, 0, 1, 1);
    want_outcome(r9, 0, 1, 1);
    want_outcome(b8, 0, 1, 0);
    want_record_count(0);
    finish_case();
  endtask

  // A hole times out, and the entries above it that carry E are released one by one up to the
  // heartbeat mark with no further record.
  task automatic test_timeout_then_release();
    int a1, a3, b3, a5, b5, a7;
    start_case("timeout then release up to the mark", directed_entry(8), 100);
    add_acct(1, 1, 7);
    a1 = send_at(0, 1, 1, 1, 2, 0, 1);  // E = 2
    a3 = send_at(0, 1, 3, 2, 10, 0, 2);  // held, hole 2 from cycle 10
    b3 = send_at(1, 1, 3, 2, 12, 0, 2);  // covered copy
    a5 = send_at(0, 1, 5, 2, 16, 0, 2);
    b5 = send_at(1, 1, 5, 2, 18, 0, 2);  // covered copy
    add_heartbeat(0, 1, 7, 22 - line_last[0] - 1, 22);  // mark 7
    add_heartbeat(1, 1, 7, 24 - line_last[1] - 1, 24);
    a7 = send_at(0, 1, 7, 1, 1000, 0, 1);  // after both timeouts
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a3, "HH");
    want_verdicts(a5, "HH");
    want_verdicts(a7, "D");
    want_verdicts(b3, "UU");
    want_verdicts(b5, "UU");
    want_outcome(a3, 0, 2, 1);
    want_outcome(b3, 0, 0, 0);
    want_outcome(a5, 0, 2, 1);
    want_outcome(b5, 0, 0, 0);
    want_outcome(a7, 0, 1, 0);
    want_record_count(2);
    want_record(0, `ATK_RK_GAP, 2, 2, 0, 0, tq_at(10), due_after(10, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 2, 2, `ATK_LR_TIMEOUT, 0, tq_at(10), due_after(10, 2 * DIRECTED_TO_NS));
    finish_case();
  endtask

  // The revealing packet of a hole is the earliest entry above E, here A's, ahead of R's covered
  // copy and B's later packet. The hole opens only when B's live copy of 2 ends with no message.
  task automatic test_revealing_line();
    int b2, a3, r3, b5;
    int none[$];
    start_case("revealing packet of a hole", directed_entry(8), 100);
    add_acct(1, 1, 5);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    none = {};
    b2 = send_timed(1, 1, 2, 1, 5, none, 30);  // live at E, ends with no message: the hole opens at 30
    a3 = send_at(0, 1, 3, 2, 10, 0, 2);
    r3 = send_at(2, 1, 3, 2, 14, 0, 2);  // covered by A's entry
    b5 = send_at(1, 1, 5, 1, 40, 0, 1);
    idle_line(0, 1000);
    run_case(0);
    want_verdicts(a3, "HH");
    want_verdicts(r3, "UU");
    want_verdicts(b5, "H");
    want_outcome(b2, 0, 0, 0);
    want_outcome(a3, 0, 2, 1);
    want_outcome(r3, 0, 0, 0);
    want_outcome(b5, 0, 1, 1);
    want_record_count(2);
    want_record(0, `ATK_RK_GAP, 2, 2, 0, 0, tq_at(10), due_after(10, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 2, 2, `ATK_LR_TIMEOUT, 0, tq_at(10), due_after(10, 2 * DIRECTED_TO_NS));
    finish_case();
  endtask

  // Items that arrive after a hole has opened do not change its revealing packet. Once E passes
  // the held packet, the rest up to the heartbeat mark is a hole aged from the mark: its gap record
  // is already due, and its lost record follows 20 cycles later.
  task automatic test_revealing_after_later_items();
    int a3, r3;
    start_case("revealing packet with later arrivals", directed_entry(8), 100);
    add_acct(1, 1, 4);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a3 = send_at(0, 1, 3, 1, 10, 0, 1);  // held, hole 2 from cycle 10
    r3 = send_at(2, 1, 3, 1, 20, 0, 1);  // covered copy
    add_heartbeat(1, 1, 5, 30, 30);  // mark 5 from cycle 30
    idle_line(0, 1000);
    run_case(0);
    want_verdicts(a3, "H");
    want_verdicts(r3, "U");
    want_outcome(a3, 0, 1, 1);
    want_outcome(r3, 0, 0, 0);
    want_record_count(4);
    want_record(0, `ATK_RK_GAP, 2, 2, 0, 0, tq_at(10), due_after(10, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 2, 2, `ATK_LR_TIMEOUT, 0, tq_at(10), due_after(10, 2 * DIRECTED_TO_NS));
    want_record(2, `ATK_RK_GAP, 4, 4, 0, 1, tq_at(30), due_after(10, 2 * DIRECTED_TO_NS));
    want_record(3, `ATK_RK_LOST, 4, 4, `ATK_LR_TIMEOUT, 1, tq_at(30), due_after(30, 2 * DIRECTED_TO_NS));
    finish_case();
  endtask

  // After a hole was filled and its entry released, A, B and R start in one cycle and R's packet is
  // held. The next hole ages from R's packet, not from the old entry.
  task automatic test_hole_age_after_three_starts();
    int a6, b6, r15, a9;
    start_case("hole age after three same-cycle starts", directed_entry(8), 100);
    add_acct(1, 1, 17);
    void'(send_at(0, 1, 1, 2, 2, 0, 2));  // E = 3
    void'(send_at(0, 1, 5, 1, 10, 0, 1));  // held, hole 3-4 from cycle 10
    void'(send_at(1, 1, 3, 2, 20, 0, 2));  // fills, 5 released, E = 6
    a6 = send_at(0, 1, 6, 3, 900, 0, 3);
    b6 = send_at(1, 1, 6, 3, 900, 0, 3);
    r15 = send_at(2, 1, 15, 3, 900, 0, 3);  // held, hole 13-14 once A has delivered to 12
    a9 = send_at(0, 1, 9, 4, 905, 0, 4);
    idle_line(0, 1000);
    run_case(0);
    want_verdicts(a6, "DDD");
    want_verdicts(b6, "UUU");
    want_verdicts(r15, "HHH");
    want_verdicts(a9, "DDDD");
    want_outcome(a6, 0, 3, 0);
    want_outcome(b6, 0, 0, 0);
    want_outcome(r15, 0, 3, 1);
    want_outcome(a9, 0, 4, 0);
    want_record_count(2);
    want_record(0, `ATK_RK_GAP, 13, 14, 0, 2, tq_at(900), due_after(900, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 13, 14, `ATK_LR_TIMEOUT, 2, tq_at(900), due_after(900, 2 * DIRECTED_TO_NS));
    finish_case();
  endtask

  // B's held packet is released when A fills up to it, so the hole above it ages from R's packet, the
  // only entry still above E, although B's arrived earlier.
  // With together set, A, B and R start in one cycle, B's packet time one below R's.
  task automatic test_hole_age_after_release_below(bit together);
    int b6, a2, r10;
    longint unsigned r_tq;
    start_case(together ? "hole age after a release below it, three starts" : "hole age after a release below it",
               directed_entry(8), 100);
    add_acct(1, 1, 11);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    if (together) begin
      b6 = send_packet(1, 1, 6, 2, 10 - line_last[1] - 1, 0, 2, tq_at(10) + 1);  // held
      a2 = send_at(0, 1, 2, 4, 10, 1, 4);  // delivers 2-5, then B's 6-7 is released
      r_tq = tq_at(10) + 2;
      r10 = send_packet(2, 1, 10, 2, 10 - line_last[2] - 1, 0, 2, r_tq);  // held, hole 8-9
    end else begin
      b6 = send_at(1, 1, 6, 2, 9, 0, 2);
      a2 = send_at(0, 1, 2, 4, 20, 0, 4);
      r_tq = tq_at(21);
      r10 = send_at(2, 1, 10, 2, 21, 0, 2);
    end
    idle_line(0, 1000);
    run_case(0);
    want_verdicts(b6, "HH");
    want_verdicts(a2, "DDDD");
    want_verdicts(r10, "HH");
    want_outcome(b6, 0, 2, 1);
    want_outcome(r10, 0, 2, 1);
    want_record_count(2);
    want_record(0, `ATK_RK_GAP, 8, 9, 0, 2, r_tq, due_after(together ? 10 : 21, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 8, 9, `ATK_LR_TIMEOUT, 2, r_tq, due_after(together ? 10 : 21, 2 * DIRECTED_TO_NS));
    finish_case();
  endtask

  // Window 1 full: a packet whose first number an entry carries is a duplicate and forces no loss.
  task automatic test_window_full_covered();
    int b3, a3, r2;
    start_case("window full, covered packet", directed_entry(1), 100);
    add_acct(1, 1, 4);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    b3 = send_at(1, 1, 3, 2, 10, 0, 2);  // held, window full
    a3 = send_at(0, 1, 3, 2, 16, 0, 2);  // case 1: a duplicate
    r2 = send_at(2, 1, 2, 1, 30, 0, 1);  // fills 2, then B's entry is released
    idle_line(0, 60);
    run_case(0);
    want_verdicts(b3, "HH");
    want_verdicts(a3, "UU");
    want_verdicts(r2, "D");
    want_outcome(b3, 0, 2, 1);
    want_outcome(a3, 0, 0, 0);
    want_outcome(r2, 0, 1, 0);
    want_record_count(0);
    if (n_reorder != 0 || c_reorder != 0) fail("a covered packet was taken as a reorder drop");
    finish_case();
  endtask

  // Window 1 full while A owns: B's early packet is a reorder drop, and its messages stay DROP
  // after the owner has ended.
  task automatic test_reorder_drop_after_owner();
    int r8, a2, b6;
    int a_msgs[$], b_msgs[$];
    start_case("reorder drop outlives the owner", directed_entry(1), 100);
    add_acct(1, 1, 8);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    r8 = send_at(2, 1, 8, 1, 10, 0, 1);  // held, window full, hole 2-7
    a_msgs = '{21, 24, 27, 30};
    a2 = send_timed(0, 1, 2, 4, 20, a_msgs, 31);  // owner of 2-5
    b_msgs = '{40, 41};
    b6 = send_timed(1, 1, 6, 2, 23, b_msgs, 42);  // case 4: reorder drop
    idle_line(0, 1000);
    run_case(0);
    want_verdicts(r8, "H");
    want_verdicts(a2, "DDDD");
    want_verdicts(b6, "XX");
    want_outcome(b6, 0, 0, 0);
    want_outcome(r8, 0, 1, 1);
    want_record_count(2);
    want_record(0, `ATK_RK_GAP, 6, 7, 0, 2, tq_at(10), due_after(10, DIRECTED_TO_NS));
    want_record(1, `ATK_RK_LOST, 6, 7, `ATK_LR_TIMEOUT, 2, tq_at(10), due_after(10, 2 * DIRECTED_TO_NS));
    if (n_reorder != 1 || c_reorder != 1)
      fail($sformatf("%0d reorder-drop records and %0d counted, expected one", n_reorder, c_reorder));
    else if (reorder_records[0].first != 6 || reorder_records[0].last != 2 || reorder_records[0].line != 1)
      fail("reorder-drop record does not name B's packet");
    finish_case();
  endtask

  // A held head still arriving at E: a live copy's messages at and above E are duplicates.
  task automatic test_live_copy_at_arriving_head();
    int a3, b4, r2, a4;
    int b_msgs[$];
    start_case("live copy at a head still arriving", directed_entry(8), 100);
    add_acct(1, 1, 6);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a3 = send_at(0, 1, 3, 1, 5, 0, 1);  // held and complete
    b_msgs = '{11, 40, 41};
    b4 = send_timed(1, 1, 4, 3, 10, b_msgs, 42);  // held, still arriving until 42
    r2 = send_at(2, 1, 2, 1, 15, 0, 1);  // fills 2, 3 released, the head now carries E = 4
    a4 = send_at(0, 1, 4, 3, 20, 0, 3);  // live at E
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a3, "H");
    want_verdicts(b4, "HHH");
    want_verdicts(r2, "D");
    want_verdicts(a4, "UUU");
    want_outcome(a3, 0, 1, 1);
    want_outcome(b4, 0, 3, 1);
    want_outcome(a4, 0, 0, 0);
    want_record_count(0);
    finish_case();
  endtask

  // As above, with a covered copy passed between the release and the head still arriving at E.
  task automatic test_live_copy_after_pass();
    int a3, r3, b4, a2, a4;
    int b_msgs[$];
    start_case("live copy at a head still arriving, after a pass", directed_entry(8), 100);
    add_acct(1, 1, 6);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a3 = send_at(0, 1, 3, 1, 5, 0, 1);  // held and complete
    r3 = send_at(2, 1, 3, 1, 8, 0, 1);  // covered copy
    b_msgs = '{11, 40, 41};
    b4 = send_timed(1, 1, 4, 3, 10, b_msgs, 42);  // held, still arriving until 42
    a2 = send_at(0, 1, 2, 1, 15, 0, 1);  // fills 2, 3 released, R's copy passed, the head carries E = 4
    a4 = send_at(0, 1, 4, 3, 25, 0, 3);  // live at E
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a3, "H");
    want_verdicts(r3, "U");
    want_verdicts(b4, "HHH");
    want_verdicts(a2, "D");
    want_verdicts(a4, "UUU");
    want_outcome(a3, 0, 1, 1);
    want_outcome(r3, 0, 0, 0);
    want_outcome(b4, 0, 3, 1);
    want_outcome(a4, 0, 0, 0);
    want_record_count(0);
    finish_case();
  endtask

  // A and B (with_r: and R) start in one cycle: A is live at E and owns from its first message, B is
  // held, R is a live copy whose messages are duplicates of A's and then of B's entry. With together
  // set, R's first message is at E in the cycle of A's, and A delivers it (line order).
  task automatic test_owner_after_same_cycle_starts(bit with_r, bit together);
    int a2, b4, r2;
    int a_msgs[$], r_msgs[$];
    start_case($sformatf("owner after %s same-cycle starts%s", with_r ? "three" : "two",
                         together ? ", messages at E together" : ""), directed_entry(2), 100);
    add_acct(1, 1, 7);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a_msgs = '{11, 12};
    a2 = send_timed(0, 1, 2, 2, 10, a_msgs, 13);
    b4 = send_at(1, 1, 4, 4, 10, 0, 4);
    if (with_r) begin
      if (together) r_msgs = '{11, 14, 17, 20, 23, 26};
      else r_msgs = '{14, 17, 20, 23, 26, 29};
      r2 = send_timed(2, 1, 2, 6, 10, r_msgs, r_msgs[5] + 1);
    end
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a2, "DD");
    want_verdicts(b4, "HHHH");
    want_outcome(a2, 0, 2, 0);
    want_outcome(b4, 0, 4, 1);
    if (with_r) begin
      want_verdicts(r2, "UUUUUU");
      want_outcome(r2, 0, 0, 0);
    end
    want_record_count(0);
    finish_case();
  endtask

  // A recovery packet that carries E at its start is live, not a late recovery, even when A delivers
  // every number first. One that starts wholly below E is late.
  task automatic test_late_recovery();
    int a2, r2, r3;
    int r_msgs[$];
    start_case("late recovery only below E at the start", directed_entry(8), 100);
    add_acct(1, 1, 5);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a2 = send_at(0, 1, 2, 4, 10, 0, 4);  // delivers 2-5
    r_msgs = '{20, 21, 22, 23};
    r2 = send_timed(2, 1, 2, 4, 11, r_msgs, 24);  // live at its start, all duplicates
    r3 = send_at(2, 1, 3, 2, 30, 0, 2);  // wholly below E: late
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a2, "DDDD");
    want_verdicts(r2, "UUUU");
    want_verdicts(r3, "UU");
    want_outcome(r2, 0, 0, 0);
    want_outcome(r3, 0, 0, 0);
    want_record_count(0);
    if (c_late != 1) fail($sformatf("LATE_RECOV counted %0d, expected 1", c_late));
    finish_case();
  endtask

  // A and B start in one cycle. B's packet is covered by R's entry that started before it (T5).
  task automatic test_same_cycle_coverage();
    int r4, a2, b4, a3;
    start_case("same-cycle starts, coverage by an earlier entry", directed_entry(8), 100);
    add_acct(1, 1, 4);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    r4 = send_at(2, 1, 4, 1, 10, 0, 1);  // held
    a2 = send_at(0, 1, 2, 1, 20, 0, 1);  // live, delivers 2
    b4 = send_at(1, 1, 4, 1, 20, 0, 1);  // same cycle, covered by R's entry
    a3 = send_at(0, 1, 3, 1, 40, 0, 1);  // fills 3, R's entry released
    idle_line(0, 60);
    run_case(0);
    want_verdicts(r4, "H");
    want_verdicts(a2, "D");
    want_verdicts(b4, "U");
    want_verdicts(a3, "D");
    want_outcome(r4, 0, 1, 1);
    want_outcome(b4, 0, 0, 0);
    want_record_count(0);
    finish_case();
  endtask

  // Delivery through a held range (T4): R owns from 153 and runs through the held packet's 161-170,
  // which it delivers with DUP verdicts. The held packet is then released from 171.
  task automatic test_delivery_through_held();
    int a161, r153, a176;
    start_case("T4 delivery through a held range", directed_entry(8), 100);
    add_acct(1, 150, 176);
    void'(send_at(0, 1, 150, 3, 2, 0, 3));  // E = 153
    a161 = send_at(0, 1, 161, 15, 10, 0, 15);  // held, complete at 26
    r153 = send_at(2, 1, 153, 18, 30, 0, 18);
    a176 = send_at(0, 1, 176, 1, 80, 0, 1);
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a161, "HHHHHHHHHHHHHHH");
    want_verdicts(r153, "DDDDDDDDUUUUUUUUUU");
    want_verdicts(a176, "D");
    want_outcome(r153, 0, 18, 0);
    want_outcome(a161, 10, 5, 1);
    want_outcome(a176, 0, 1, 0);
    want_record_count(0);
    finish_case();
  endtask

  // T1: the coverer ends truncated, so the covered copy claims the rest from then on. Messages
  // decided before the END keep DUP.
  task automatic test_truncated_coverer();
    int a3, b3, r2;
    int a_msgs[$], b_msgs[$];
    start_case("T1 truncated coverer hands back", directed_entry(8), 100);
    add_acct(1, 1, 6);
    void'(send_at(0, 1, 1, 1, 2, 0, 1));  // E = 2
    a_msgs = '{11, 13};
    a3 = send_timed(0, 1, 3, 4, 10, a_msgs, 30);  // held, ends after 3-4
    b_msgs = '{14, 16, 40, 42};
    b3 = send_timed(1, 1, 3, 4, 12, b_msgs, 43);  // covered by A's entry
    r2 = send_at(2, 1, 2, 1, 50, 0, 1);  // fills 2
    idle_line(0, 60);
    run_case(0);
    want_verdicts(a3, "HH");
    want_verdicts(b3, "UUHH");
    want_verdicts(r2, "D");
    want_outcome(a3, 0, 2, 1);
    want_outcome(b3, 2, 2, 1);
    want_outcome(r2, 0, 1, 0);
    want_record_count(0);
    finish_case();
  endtask

  // WATCHDOG
  initial begin
    #(64'd2_000_000_000);
    $display("FAIL");
    $fatal(1, "watchdog");
  end

  // MAIN
  initial begin
    int unsigned seed;
    string list;
    string path;
    string only;
    int fd;
    int cases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("only=%s", only)) only = "";
    rng = (seed == 0) ? 32'h1 : seed;
    base_seed = rng;
    $display("seed %0d", seed);
    now_ts = NOW0;
    cfg_feed = feed_entry(8, 0, 0, 1, 0);
    s_ev_valid = '0;
    s_ev_data = '0;
    m_po_ready = 1'b1;
    cases = 0;

    // Directed cases run in the regular list only. None of them is a known failure
    // now, so the known list runs its case files alone.
`ifndef SEQ_DIRECTED_KNOWN
    test_reorder_drop_after_owner();
    test_late_recovery();
    test_hole_age();
    test_revealing_line();
    test_live_copy_at_arriving_head();
    test_live_copy_after_pass();
    test_hole_age_after_release_below(1'b0);
    test_hole_age_after_release_below(1'b1);
    test_m1(1'b0);
    test_m1(1'b1);
    test_new_session_held();
    test_m2_release();
    test_m2_flush();
    test_timeout_then_release();
    test_revealing_after_later_items();
    test_hole_age_after_three_starts();
    test_window_full_covered();
    test_same_cycle_coverage();
    test_owner_after_same_cycle_starts(1'b0, 1'b0);
    test_owner_after_same_cycle_starts(1'b1, 1'b1);
    test_delivery_through_held();
    test_truncated_coverer();
`endif

`ifdef SEQ_CASES
    list = `SEQ_CASES;
`else
    list = "";
`endif
    void'($value$plusargs("cases=%s", list));
    if (list != "") begin
      fd = $fopen(list, "r");
      if (fd == 0) begin
        case_name = "case list";
        fail($sformatf("cannot open %s", list));
      end else begin
        while ($fscanf(fd, "%s", path) == 1) begin
          if (only != "" && path.len() >= only.len() && path.substr(path.len() - only.len(), path.len() - 1) != only)
            continue;
          run_file(path);
          cases++;
        end
        $fclose(fd);
        if (cases == 0) begin
          case_name = "case list";
          fail($sformatf("%s names no case", list));
        end
      end
    end

    $display("%0d case files, %0d errors", cases, errors);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
