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
  localparam int SETTLE_CYCLES = LAT + 120;  // disable outcomes within 80 cycles, records within 24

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
    int at;
    int line;
    ev_t ev;
  } item_t;

  typedef struct {
    int at;
    bit enable;
  } control_t;

  item_t items[$];  // events of the case in cycle order
  control_t controls[$];
  int next_item;
  int next_control;

  // CONFIGURATION
  function automatic logic [`ATK_FT_W-1:0] feed_entry(int window, int reorder_ns, int recover_ns,
                                                      longint unsigned start_seq, int unsigned silence_ns,
                                                      int unsigned drain_ns);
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
`ifdef ATK_FT_DRAIN_TO
    entry[`ATK_FT_DRAIN_TO] = drain_ns;
`else
    if (drain_ns != 0) fail("the feed entry has no DRAIN_TO field, so this case cannot run");
`endif
    return entry;
  endfunction

  // DRIVER
  int ready_percent = 100;
  int rec_ready_base = 100;  // +rec_ready=N holds m_rec_ready low at random
  int rec_ready_percent = 100;
  bit rec_backpressure = 1'b0;
  int rec_waits = 0;  // cycles in which a record was held back, over all cases
  int rec_drops = 0;  // reorder-drop records dropped, over all cases
  bit trace = 1'b0;

  always @(posedge clk) begin
    now_ts <= now_ts + NOW_STEP;
    cycle <= cycle + 1;
    case_cycle <= case_cycle + 1;
  end

  // Called at a falling edge: the events of case cycle case_cycle go to the next rising edge.
  task automatic drive_cycle();
    logic [NUM_PORTS-1:0] valid_bits;
    logic [NUM_PORTS*`ATK_EV_W-1:0] data_bits;
    valid_bits = '0;
    data_bits  = '0;
    while (next_control < controls.size() && controls[next_control].at <= case_cycle) begin
      cfg_feed[`ATK_FT_ENABLE] = controls[next_control].enable;
      next_control++;
    end
    while (next_item < items.size() && items[next_item].at <= case_cycle) begin
      item_t item;
      item = items[next_item++];
      if (item.at < case_cycle) fail("testbench: an event fell behind its cycle");
      else if (valid_bits[PORT_OF_LINE[item.line]]) fail($sformatf("testbench: two events on line %0d", item.line));
      else begin
        valid_bits[PORT_OF_LINE[item.line]] = 1'b1;
        data_bits[PORT_OF_LINE[item.line]*`ATK_EV_W+:`ATK_EV_W] = item.ev;
      end
    end
    s_ev_valid <= valid_bits;
    s_ev_data  <= data_bits;
    m_po_ready <= chance(ready_percent);
    // No draw is taken at 100, so the default keeps the draws of m_po_ready.
    m_rec_ready <= rec_ready_percent >= 100 ? 1'b1 : chance(rec_ready_percent);
  endtask

  // CHECKER STATE
  // Everything below is kept from the ports alone: the events driven, the verdicts, outcomes, records,
  // skew samples and counter pulses of the sequencer.
  typedef struct {
    int line;
    int session;
    longint unsigned first;
    int count;
    bit ended;
    bit trunc;
    int valid;
    int received;
    bit cut_allowed;  // a session change or a disable since its PKT
    bit out;
    int out_first;
    int out_count;
    bit out_held;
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
    int cycle;
    int due;  // the model's record of a timeout, which must leave within 24 cycles of its cycle
  } rec_t;

  typedef struct {
    int session;
    longint unsigned low;
    longint unsigned high;
  } acct_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  pkt_t pkts[int];
  logic [1:0] verdict_of[int][int];
  msg_t msgs[LINES][$];
  int line_cell[LINES];
  bit line_open[LINES];
  int last_pkt_session;
  bit any_pkt;
  bit joined[int][longint unsigned];
  bit received[int][longint unsigned];
  span_t runs[int][$];
  span_t losses[int][$];
  longint unsigned run_last[int];
  rec_t gaps[$];
  rec_t got_rec[$];
  acct_t accts[$];
  int session_changes;
  bit refused_driven;

  int n_deliver, n_held, n_dup, n_drop, n_outcomes, n_run_outcomes, n_gap, n_lost, n_skew, n_reorder;
  int n_reorder_lost;  // reorder-drop records dropped in the sequencer (m_rec_drop)
  int n_trunc, n_heartbeat, n_three_starts, n_recovery, n_same_cycle;
  int start_run_cycle, start_run_length;
  bit [2:0] start_run_lines;
  int c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew;
  int lost_reasons[8];
  bit random_case;
  int reorder_cfg, recover_cfg;

  // expected from the model
  bit exact;
  int exp_vd[int][int];
  int exp_po_first[int];
  int exp_po_count[int];
  int exp_po_held[int];
  int exp_po_gap[int];
  int exp_po_early[int];
  int exp_po_position[int];
  int exp_po_trunc[int];
  rec_t exp_rec[$];
  longint unsigned exp_sk[$];
  longint unsigned skews[$];
  int exp_cnt[10];

  // passes after a disable
  int disable_at;
  bit owed[int];
  bit arriving_at_disable;
  int last_owed_at;
  int owed_total;

  function automatic void clear_checker();
    pkts.delete();
    verdict_of.delete();
    for (int l = 0; l < LINES; l++) begin
      msgs[l].delete();
      line_open[l] = 0;
    end
    any_pkt = 0;
    joined.delete();
    received.delete();
    runs.delete();
    losses.delete();
    run_last.delete();
    gaps.delete();
    got_rec.delete();
    accts.delete();
    session_changes = 0;
    refused_driven = 0;
    {n_deliver, n_held, n_dup, n_drop, n_outcomes, n_run_outcomes, n_gap, n_lost, n_skew, n_reorder} = '0;
    n_reorder_lost = 0;
    {n_trunc, n_heartbeat, n_three_starts, n_recovery, n_same_cycle} = '0;
    {start_run_cycle, start_run_length, start_run_lines} = '0;
    {c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew} = '0;
    for (int i = 0; i < 8; i++) lost_reasons[i] = 0;
    exact = 0;
    exp_vd.delete();
    exp_po_first.delete();
    exp_po_count.delete();
    exp_po_held.delete();
    exp_po_gap.delete();
    exp_po_early.delete();
    exp_po_position.delete();
    exp_po_trunc.delete();
    exp_rec.delete();
    disable_at = -1;
    owed.delete();
    arriving_at_disable = 0;
    last_owed_at = -1;
    exp_sk.delete();
    skews.delete();
  endfunction

  // Sessions of one case use disjoint number ranges, so a record belongs to the session whose range starts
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

  function automatic bit reason_allowed(int reason);
    case (reason)
      `ATK_LR_TIMEOUT: return reorder_cfg != 0 || recover_cfg != 0;
      `ATK_LR_IMMEDIATE: return reorder_cfg == 0 && recover_cfg == 0;
      `ATK_LR_WINDOW: return 1'b1;
      `ATK_LR_QUOTA: return refused_driven;
      `ATK_LR_SESSION: return session_changes != 0;
      default: return 1'b0;
    endcase
  endfunction

  // A streamed run or a lost range must not meet an earlier one of its session.
  function automatic void claim(int session, longint unsigned first, longint unsigned last, string what);
    span_t span;
    if (runs.exists(session))
      foreach (runs[session][i])
        if (first <= runs[session][i].last && runs[session][i].first <= last)
          fail($sformatf("%s %0d..%0d meets the streamed run %0d..%0d", what, first, last, runs[session][i].first,
                         runs[session][i].last));
    if (losses.exists(session))
      foreach (losses[session][i])
        if (first <= losses[session][i].last && losses[session][i].first <= last)
          fail($sformatf("%s %0d..%0d meets the lost record %0d..%0d", what, first, last, losses[session][i].first,
                         losses[session][i].last));
  endfunction

  // INPUT MONITOR
  always @(posedge clk) begin
    if (!rst) begin
      int starts, messages;
      bit [LINES-1:0] start_lines;
      starts      = 0;
      messages    = 0;
      start_lines = '0;
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_KIND] == `ATK_EV_PKT && !ev[`ATK_EV_HEARTBEAT]) begin
          starts++;
          start_lines[l] = 1'b1;
        end
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_KIND] == `ATK_EV_MSG) messages++;
      end
      // The feed takes one start a cycle, so three lines start together as a run of three cycles.
      if (starts == 1) begin
        if (start_run_cycle == case_cycle - 1 && (start_run_lines & start_lines) == 0) begin
          start_run_lines |= start_lines;
          start_run_length++;
        end else begin
          start_run_lines = start_lines;
          start_run_length = 1;
        end
        start_run_cycle = case_cycle;
        if (start_run_length == LINES && start_run_lines == 3'b111) n_three_starts++;
      end
      if (messages > 1) n_same_cycle++;
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_FEED] == 5'(FEED) && ev[`ATK_EV_LINE] == 2'(l)) begin
          if (trace)
            $display("%0d: line %0d kind %0d seq %0d count %0d index %0d hb %0d trunc %0d session %0d cell %0d",
                     case_cycle, l, ev[`ATK_EV_KIND], ev[`ATK_EV_SEQ], ev[`ATK_EV_COUNT], ev[`ATK_EV_INDEX],
                     ev[`ATK_EV_HEARTBEAT], ev[`ATK_EV_TRUNC], int'(ev[`ATK_EV_SESSION][63:0]), ev[`ATK_EV_CELL]);
          case (ev[`ATK_EV_KIND])
            `ATK_EV_PKT, `ATK_EV_REFUSED: begin
              int session;
              session = int'(ev[`ATK_EV_SESSION][63:0]);
              if (any_pkt && session != last_pkt_session) begin
                session_changes++;
                foreach (pkts[pcell]) if (!pkts[pcell].ended) pkts[pcell].cut_allowed = 1;
              end
              any_pkt = 1;
              last_pkt_session = session;
              if (ev[`ATK_EV_KIND] == `ATK_EV_REFUSED) refused_driven = 1;
              else if (ev[`ATK_EV_HEARTBEAT]) n_heartbeat++;
              else begin
                pkt_t pkt;
                int pcell;
                if (l == 2) n_recovery++;
                pcell = int'(ev[`ATK_EV_CELL]);
                if (pkts.exists(pcell) && !pkts[pcell].out) fail($sformatf("cell %0d reused before its outcome", pcell));
                pkt = '{line: l, session: session, first: ev[`ATK_EV_SEQ], count: int'(ev[`ATK_EV_COUNT]), default: 0};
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

  // A disable may abandon every packet that has not ended.
  always @(negedge clk) begin
    if (!rst && !cfg_feed[`ATK_FT_ENABLE]) foreach (pkts[pcell]) if (!pkts[pcell].ended) pkts[pcell].cut_allowed = 1;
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
              fail($sformatf("line %0d verdict %0d cycles after its message, expected %0d", l, cycle - msg.cycle, LAT));
            verdict_of[msg.pcell][msg.index] = verdict;
            if (trace)
              $display("%0d: verdict line %0d cell %0d index %0d number %0d: %0d", case_cycle, l, msg.pcell, msg.index,
                       number, verdict);
            case (verdict)
              `ATK_VD_DELIVER: n_deliver++;
              `ATK_VD_HELD: n_held++;
              `ATK_VD_DUP: n_dup++;
              default: n_drop++;
            endcase
            if (verdict == `ATK_VD_DELIVER || verdict == `ATK_VD_HELD) begin
              if (received.exists(session) && received[session].exists(number))
                fail($sformatf("number %0d received twice (line %0d cell %0d index %0d)", number, l, msg.pcell,
                               msg.index));
              received[session][number] = 1;
              if (l != 2) joined[session][number] = 1;
            end
            if (exact) begin
              if (!exp_vd.exists(msg.pcell) || !exp_vd[msg.pcell].exists(msg.index))
                fail($sformatf("cell %0d index %0d has no expected verdict", msg.pcell, msg.index));
              else if (exp_vd[msg.pcell][msg.index] != int'(verdict))
                fail($sformatf("line %0d cell %0d number %0d verdict %0d, model %0d", l, msg.pcell, number, verdict,
                               exp_vd[msg.pcell][msg.index]));
            end
          end
        end
      end
    end
  end

  // OUTCOMES
  always @(posedge clk) begin
    if (!rst && m_po_valid && m_po_ready) begin
      int pcell, first_index, count;
      bit held, gap;
      n_outcomes++;
      pcell = int'(m_po_data[`ATK_PO_CELL]);
      first_index = int'(m_po_data[`ATK_PO_FIRST]);
      count = int'(m_po_data[`ATK_PO_COUNT]);
      held = m_po_data[`ATK_PO_HELD];
      gap = m_po_data[`ATK_PO_GAP];
      if (trace)
        $display("%0d: outcome cell %0d first %0d count %0d held %0d gap %0d", case_cycle, pcell, first_index, count,
                 held, gap);
      if (!pkts.exists(pcell)) fail($sformatf("outcome for unknown cell %0d", pcell));
      else if (pkts[pcell].out) fail($sformatf("second outcome for cell %0d", pcell));
      else begin
        pkt_t pkt;
        pkt = pkts[pcell];
        // A flush cuts a packet and a disable abandons it, so either may send its outcome before its END.
        if (!pkt.ended && !pkt.cut_allowed) fail($sformatf("outcome for cell %0d before its END", pcell));
        if (int'(m_po_data[`ATK_PO_LINE]) != pkt.line || m_po_data[`ATK_PO_RECOVERED] != (pkt.line == 2))
          fail($sformatf("outcome for cell %0d names line %0d, recovered %0d", pcell, m_po_data[`ATK_PO_LINE],
                         m_po_data[`ATK_PO_RECOVERED]));
        if (pkt.ended && count != 0 && m_po_data[`ATK_PO_TRUNC] != pkt.trunc)
          fail($sformatf("outcome for cell %0d truncated flag %0d, END said %0d", pcell, m_po_data[`ATK_PO_TRUNC],
                         pkt.trunc));
        if (count != 0) begin
          longint unsigned run_first, run_final;
          if (first_index + count > (pkt.ended ? pkt.valid : pkt.received))
            fail($sformatf("cell %0d run %0d+%0d past its messages", pcell, first_index, count));
          run_first = pkt.first + 64'(first_index);
          run_final = run_first + 64'(count) - 1;
          if (run_last.exists(pkt.session) && run_first <= run_last[pkt.session])
            fail($sformatf("run %0d..%0d of cell %0d after a run that ended at %0d", run_first, run_final, pcell,
                           run_last[pkt.session]));
          claim(pkt.session, run_first, run_final, "run");
          runs[pkt.session].push_back('{run_first, run_final});
          run_last[pkt.session] = run_final;
        end
        if (exact) begin
          if (!exp_po_count.exists(pcell)) fail($sformatf("cell %0d has no expected outcome", pcell));
          else begin
            if (exp_po_count[pcell] != count || exp_po_first[pcell] != first_index || exp_po_held[pcell] != int'(held)
                || exp_po_gap[pcell] != int'(gap))
              fail($sformatf("cell %0d outcome first %0d count %0d held %0d gap %0d, model %0d %0d %0d %0d", pcell,
                             first_index, count, held, gap, exp_po_first[pcell], exp_po_count[pcell],
                             exp_po_held[pcell], exp_po_gap[pcell]));
            if (exp_po_trunc[pcell] != int'(m_po_data[`ATK_PO_TRUNC]))
              fail($sformatf("cell %0d outcome truncated flag %0d, model %0d", pcell, m_po_data[`ATK_PO_TRUNC],
                             exp_po_trunc[pcell]));
            if (count != 0 && exp_po_position[pcell] != n_run_outcomes)
              fail($sformatf("cell %0d run outcome is number %0d in stream order, model %0d", pcell, n_run_outcomes,
                             exp_po_position[pcell]));
            if (!pkt.ended && !(exp_po_early[pcell] && count != 0))
              fail($sformatf("outcome for cell %0d before its END, the model sends it after", pcell));
          end
        end
        if (count != 0) n_run_outcomes++;
        pkts[pcell].out = 1;
        pkts[pcell].out_first = first_index;
        pkts[pcell].out_count = count;
        pkts[pcell].out_held = held;
      end
    end
  end

  // RECORDS
  // AXI-Stream rules on m_rec: a record that is not taken stays as it is.
  logic rec_held_reg = 1'b0;
  logic [1:0] rec_ring_reg;
  logic [`ATK_REC_W-1:0] rec_data_reg;

  always @(posedge clk) begin
    if (!rst && rec_held_reg && (!m_rec_valid || m_rec_ring != rec_ring_reg || m_rec_data != rec_data_reg))
      fail("m_rec changed before it was taken");
    rec_held_reg <= !rst && m_rec_valid && !m_rec_ready;
    if (!rst && m_rec_valid && !m_rec_ready) rec_waits++;
    rec_ring_reg <= m_rec_ring;
    rec_data_reg <= m_rec_data;
    if (!rst && m_rec_drop) begin
      n_reorder_lost++;
      rec_drops++;
      if (!rec_backpressure) fail("a reorder-drop record was dropped while m_rec_ready stayed high");
    end
  end

  always @(posedge clk) begin
    if (!rst && m_rec_valid && m_rec_ready) begin
      rec_t rec;
      rec.ring = int'(m_rec_ring);
      rec.kind = int'(m_rec_data[`ATK_REC_KIND]);
      rec.first = m_rec_data[`ATK_REC_SEQ_FIRST];
      rec.last = m_rec_data[`ATK_REC_SEQ_LAST];
      rec.reason = int'(m_rec_data[`ATK_RF_LOST_REASON]);
      rec.line = int'(m_rec_data[`ATK_REC_FEED2]);
      rec.tq = m_rec_data[`ATK_REC_TQ_EVENT];
      rec.cycle = case_cycle;
      rec.due = 0;
      if (trace)
        $display("%0d: record ring %0d kind %0d %0d..%0d reason %0d line %0d", case_cycle, rec.ring, rec.kind,
                 rec.first, rec.last, rec.reason, rec.line);
      if (m_rec_data[`ATK_REC_FEED] != 8'(FEED)) fail($sformatf("record for feed %0d", m_rec_data[`ATK_REC_FEED]));
      if (rec.kind == `ATK_RK_REORDER) begin
        n_reorder++;
        rec.last = m_rec_data[143:128];
        rec.reason = 0;
        if (rec.ring != `ATK_RING_OVERFLOW) fail("reorder-drop record off ring 3");
        if (rec.line > 2 || int'(m_rec_data[`ATK_REC_PORT]) != PORT_OF_LINE[rec.line % LINES])
          fail($sformatf("reorder-drop record line %0d port %0d", rec.line, m_rec_data[`ATK_REC_PORT]));
      end else if (rec.kind == `ATK_RK_GAP || rec.kind == `ATK_RK_LOST) begin
        int session;
        if (rec.ring != `ATK_RING_GAP) fail("gap or lost record off ring 2");
        if (rec.line > 2) fail($sformatf("record line %0d", rec.line));
        if (rec.last < rec.first) fail($sformatf("record range %0d..%0d", rec.first, rec.last));
        session = session_of_number(rec.first);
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
          if (!reason_allowed(rec.reason))
            fail($sformatf("lost record %0d..%0d with reason %0d", rec.first, rec.last, rec.reason));
          reported = 0;
          foreach (gaps[i])
            if (session_of_number(gaps[i].first) == session && gaps[i].first <= rec.first && rec.first <= gaps[i].last)
              reported = 1;
          if (!reported) fail($sformatf("lost record %0d..%0d with no gap record before it", rec.first, rec.last));
          claim(session, rec.first, rec.last, "lost record");
          losses[session].push_back('{rec.first, rec.last});
        end
      end else fail($sformatf("record kind %0d", rec.kind));
      got_rec.push_back(rec);
    end
  end

  // PASSES AFTER A DISABLE
  // The packets that had ended without an outcome when cfg_feed first showed ENABLE clear are the entries to
  // pass. passing must be set from the next cycle until the last of their outcomes is taken, and clear in the
  // cycle after that when no packet was still arriving at the disable. N of them are taken within 8 N cycles
  // of that next cycle. The handshakes are taken from the ports here, so the order of this block against the
  // outcome monitor does not matter.
  always @(posedge clk) begin
    if (!rst) begin
      if (!cfg_feed[`ATK_FT_ENABLE] && disable_at < 0) begin
        disable_at = cycle;
        owed.delete();
        arriving_at_disable = 0;
        last_owed_at = -1;
        foreach (pkts[pcell]) begin
          if (pkts[pcell].ended && !pkts[pcell].out) owed[pcell] = 1;
          if (!pkts[pcell].ended) arriving_at_disable = 1;
        end
        owed_total = owed.num();
      end else if (cfg_feed[`ATK_FT_ENABLE]) begin
        if (disable_at >= 0 && owed.num() != 0)
          fail($sformatf("the feed was enabled with %0d ended packets not yet passed", owed.num()));
        disable_at = -1;
        owed.delete();
      end
      if (disable_at >= 0 && cycle > disable_at) begin
        if (owed.num() != 0 && !passing)
          fail($sformatf("passing clear with %0d ended packets not passed since the disable", owed.num()));
        if (owed.num() == 0 && last_owed_at >= 0 && cycle == last_owed_at + 1 && !arriving_at_disable && passing)
          fail("passing still set in the cycle after the last pass was taken");
        if (owed.num() != 0 && ready_percent == 100 && cycle == disable_at + 1 + 8 * owed_total + 1)
          fail($sformatf("%0d of %0d ended packets not passed within 8 cycles an entry of the disable", owed.num(),
                         owed_total));
      end
      if (disable_at >= 0 && m_po_valid && m_po_ready && owed.exists(int'(m_po_data[`ATK_PO_CELL]))) begin
        owed.delete(int'(m_po_data[`ATK_PO_CELL]));
        if (owed.num() == 0) last_owed_at = cycle;
      end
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
      c_skew += cnt_feed[`ATK_CF_SKEW];
    end
  end

  // END OF A CASE
  // Verdicts of a released packet can still be on their way when its outcome leaves, so they are compared
  // with the runs here.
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
          if (in_run && verdict == `ATK_VD_DROP) fail($sformatf("cell %0d index %0d DROP inside its run", pcell, index));
        end
      end
      if (has_deliver && has_held) fail($sformatf("cell %0d has both DELIVER and HELD verdicts", pcell));
      if ((has_held && !pkt.out_held) || (has_deliver && pkt.out_held))
        fail($sformatf("cell %0d outcome held %0d disagrees with its verdicts", pcell, pkt.out_held));
      if (has_held) held_packets++;
    end
    if (c_held < held_packets) fail($sformatf("HELD counter %0d, but %0d packets got HELD verdicts", c_held, held_packets));
  endfunction

  // Every number of an account is streamed or lost exactly once, and a streamed number was received.
  function automatic void check_accounts();
    foreach (accts[i]) begin
      int session;
      longint unsigned low, high, next;
      span_t spans[$];
      session = accts[i].session;
      low = accts[i].low;
      high = accts[i].high;
      if (runs.exists(session))
        foreach (runs[session][k]) begin
          spans.push_back(runs[session][k]);
          for (longint unsigned n = runs[session][k].first; n <= runs[session][k].last; n++)
            if (n >= low && (high == 0 || n <= high) && !(received.exists(session) && received[session].exists(n)))
              fail($sformatf("session %0d number %0d streamed but never received", session, n));
        end
      if (losses.exists(session)) foreach (losses[session][k]) spans.push_back(losses[session][k]);
      spans.sort() with (item.first);
      next = low;
      foreach (spans[k]) begin
        if (spans[k].last < low || (high != 0 && spans[k].first > high)) continue;
        if (spans[k].first > next) begin
          fail($sformatf("session %0d numbers %0d..%0d neither streamed nor lost", session, next, spans[k].first - 1));
          break;
        end
        if (spans[k].last + 1 > next) next = spans[k].last + 1;
      end
      if (high != 0 && next <= high)
        fail($sformatf("session %0d numbers %0d..%0d neither streamed nor lost", session, next, high));
      if (high != 0 && next > high + 1)
        fail($sformatf("session %0d numbers up to %0d streamed or lost past the last sent %0d", session, next - 1,
                       high));
    end
  endfunction

  function automatic string rec_text(rec_t rec);
    return $sformatf("ring %0d kind %0d %0d..%0d reason %0d line %0d tq %0d", rec.ring, rec.kind, rec.first, rec.last,
                     rec.reason, rec.line, rec.tq);
  endfunction

  // Records and skew samples are compared as sets: the model fixes what is made, not the cycle it leaves.
  function automatic void compare_records();
    rec_t want[$];
    bit matched[$];
    int unmatched;
    int lost_drops;
    want = exp_rec;
    matched = {};
    foreach (want[i]) matched.push_back(1'b0);
    unmatched = 0;
    foreach (got_rec[g]) begin
      bit found;
      found = 0;
      foreach (want[w])
        if (!found && !matched[w] && want[w].ring == got_rec[g].ring && want[w].kind == got_rec[g].kind
            && want[w].first == got_rec[g].first && want[w].last == got_rec[g].last
            && want[w].reason == got_rec[g].reason && want[w].line == got_rec[g].line && want[w].tq == got_rec[g].tq) begin
          matched[w] = 1;
          found = 1;
          // Directed cases keep the hole open after a due record, so its 24 cycles are checked there.
          if (!random_case && !rec_backpressure && want[w].due && got_rec[g].cycle > want[w].cycle + 24)
            fail($sformatf("%s left at cycle %0d, due at %0d", rec_text(got_rec[g]), got_rec[g].cycle,
                           want[w].cycle));
        end
      if (!found && unmatched++ < 6) fail({"record not in the model: ", rec_text(got_rec[g])});
    end
    // A reorder-drop record may be missing for each pulse of m_rec_drop.
    lost_drops = n_reorder_lost;
    foreach (want[w])
      if (!matched[w]) begin
        if (want[w].kind == `ATK_RK_REORDER && lost_drops > 0) lost_drops--;
        else if (unmatched++ < 12) fail({"model record not made: ", rec_text(want[w])});
      end
  endfunction

  function automatic void compare_skews();
    longint unsigned got[$], want[$];
    got = skews;
    want = exp_sk;
    got.sort();
    want.sort();
    if (got != want)
      fail($sformatf("%0d skew samples, model %0d, or their values differ (first %0d, model %0d)", got.size(),
                     want.size(), got.size() ? $signed(32'(got[0])) : 0, want.size() ? $signed(32'(want[0])) : 0));
  endfunction

  function automatic void check_counters();
    if (c_delivered != n_deliver + n_held || c_dup != n_dup)
      fail($sformatf("DELIVERED %0d and DUPLICATE %0d counters, verdicts %0d and %0d", c_delivered, c_dup,
                     n_deliver + n_held, n_dup));
    if (c_gaps != n_gap || c_lost != n_lost || c_reorder != n_reorder + n_reorder_lost)
      fail($sformatf("GAPS %0d LOST %0d REORDER %0d counters, %0d gap, %0d lost and %0d reorder-drop records (%0d dropped)",
                     c_gaps, c_lost, c_reorder, n_gap, n_lost, n_reorder, n_reorder_lost));
    if (c_skew < n_skew) fail($sformatf("SKEW counter %0d below the %0d samples", c_skew, n_skew));
    if (!exact) return;
    compare_records();
    compare_skews();
    if ({c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew}
        != {exp_cnt[0], exp_cnt[1], exp_cnt[2], exp_cnt[3], exp_cnt[4], exp_cnt[5], exp_cnt[6], exp_cnt[7],
            exp_cnt[8], exp_cnt[9]})
      fail($sformatf("counters %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                     c_delivered, c_dup, c_held, c_gaps, c_lost, c_stale, c_sessions, c_reorder, c_late, c_skew,
                     exp_cnt[0], exp_cnt[1], exp_cnt[2], exp_cnt[3], exp_cnt[4], exp_cnt[5], exp_cnt[6], exp_cnt[7],
                     exp_cnt[8], exp_cnt[9]));
  endfunction

  // RUN
  task automatic start_case(string name, logic [`ATK_FT_W-1:0] entry, int ready);
    case_name = name;
    case_errors = 0;
    shown = 0;
    cfg_feed = entry;
    reorder_cfg = int'(entry[`ATK_FT_REORDER_TO]);
    recover_cfg = int'(entry[`ATK_FT_RECOVER_TO]);
    ready_percent = ready;
    rec_ready_percent = rec_ready_base;
    rst = 1'b1;
    next_item = 0;
    next_control = 0;
    repeat (4) begin
      @(negedge clk);
      s_ev_valid <= '0;
      m_po_ready <= 1'b1;
      m_rec_ready <= 1'b1;
    end
    clear_checker();
    @(negedge clk);
    rst = 1'b0;
    now_ts = NOW0;
    case_cycle = 0;
  endtask

  task automatic run_case(int cycles);
    while ((next_item < items.size() || case_cycle < cycles) && case_cycle < MAX_CASE_CYCLES) begin
      drive_cycle();
      @(negedge clk);
    end
    ready_percent = 100;
    rec_ready_percent = 100;
    repeat (SETTLE_CYCLES) begin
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
      $display("%s: %0d truncations, %0d heartbeats, %0d recovery packets, %0d three-line starts, %0d same-cycle messages",
               case_name, n_trunc, n_heartbeat, n_recovery, n_three_starts, n_same_cycle);
    $display("%s: %0d packets, verdicts %0d DELIVER %0d HELD %0d DUP %0d DROP, %0d outcomes, %0d gap and %0d lost records (timeout %0d, window %0d, quota %0d, session %0d, at once %0d), %0d reorder drops, %0d skews, %0d errors",
             case_name, pkts.num(), n_deliver, n_held, n_dup, n_drop, n_outcomes, n_gap, n_lost,
             lost_reasons[`ATK_LR_TIMEOUT], lost_reasons[`ATK_LR_WINDOW], lost_reasons[`ATK_LR_QUOTA],
             lost_reasons[`ATK_LR_SESSION], lost_reasons[`ATK_LR_IMMEDIATE], n_reorder, n_skew, case_errors);
  endfunction

  // CASE FILES
  task automatic run_file(string path);
    int fd, code;
    string word, name;
    int window, reorder_ns, recover_ns, exact_flag, cycles;
    longint unsigned start_seq, silence, drain;
    item_t pending[$];
    control_t pending_controls[$];
    rec_t want_rec[$];
    longint unsigned sk[$];
    acct_t file_accts[$];
    int vd[int][int];
    int po_first[int], po_count[int], po_held[int], po_gap[int], po_early[int], po_position[int], po_trunc[int];
    int cnt[10];
    bit done;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      case_name = path;
      fail($sformatf("cannot open %s", path));
      return;
    end
    code = $fscanf(fd, "%s %s %d %d %d %d %d %d %d %d", word, name, window, reorder_ns, recover_ns, start_seq,
                   silence, drain, exact_flag, cycles);
    if (code != 10 || word != "case") begin
      case_name = path;
      fail("case file does not start with its case line");
      $fclose(fd);
      return;
    end
    done = 0;
    while (!done) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) break;
      if (word == "ev") begin
        int at, line, kind, heartbeat, trunc, session, count, index, pid;
        longint unsigned seq, tq;
        item_t item;
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", at, line, kind, heartbeat, trunc, session, seq, count,
                       index, pid, tq);
        if (code != 11) break;
        item.at = at;
        item.line = line;
        item.ev = make_event(kind[1:0], line);
        case (kind)
          `ATK_EV_PKT, `ATK_EV_REFUSED: begin
            item.ev[`ATK_EV_HEARTBEAT] = heartbeat[0];
            item.ev[`ATK_EV_SESSION] = session_bits(session);
            item.ev[`ATK_EV_SEQ] = seq;
            item.ev[`ATK_EV_COUNT] = count[15:0];
            item.ev[`ATK_EV_CELL] = (heartbeat || kind == `ATK_EV_REFUSED) ? 10'd0 : pid[9:0];
            item.ev[`ATK_EV_TQ] = tq[39:0];
          end
          `ATK_EV_MSG: begin
            item.ev[`ATK_EV_INDEX] = index[15:0];
            item.ev[`ATK_EV_TQ] = tq[39:0] + 40'(index * 8);
          end
          default: begin
            item.ev[`ATK_EV_INDEX] = index[15:0];
            item.ev[`ATK_EV_TRUNC] = trunc[0];
          end
        endcase
        pending.push_back(item);
      end else if (word == "ctl") begin
        control_t control;
        int at, enable;
        code = $fscanf(fd, "%d %d", at, enable);
        if (code != 2) break;
        control.at = at;
        control.enable = enable[0];
        pending_controls.push_back(control);
      end else if (word == "acct") begin
        acct_t acct;
        code = $fscanf(fd, "%d %d %d", acct.session, acct.low, acct.high);
        if (code != 3) break;
        file_accts.push_back(acct);
      end else if (word == "vd") begin
        int pid, index, verdict;
        code = $fscanf(fd, "%d %d %d", pid, index, verdict);
        if (code != 3) break;
        vd[pid%1024][index] = verdict;
      end else if (word == "po") begin
        int pid, first, count, held, gap, early, position, trunc;
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d", pid, first, count, held, gap, early, position, trunc);
        if (code != 8) break;
        po_first[pid%1024] = first;
        po_count[pid%1024] = count;
        po_held[pid%1024] = held;
        po_gap[pid%1024] = gap;
        po_early[pid%1024] = early;
        po_position[pid%1024] = position;
        po_trunc[pid%1024] = trunc;
      end else if (word == "rec") begin
        rec_t rec;
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", rec.ring, rec.kind, rec.first, rec.last, rec.reason,
                       rec.line, rec.tq, rec.cycle, rec.due);
        if (code != 9) break;
        want_rec.push_back(rec);
      end else if (word == "sk") begin
        longint unsigned value;
        code = $fscanf(fd, "%d", value);
        if (code != 1) break;
        sk.push_back(value);
      end else if (word == "cnt") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", cnt[0], cnt[1], cnt[2], cnt[3], cnt[4], cnt[5], cnt[6],
                       cnt[7], cnt[8], cnt[9]);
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
    start_case(name, feed_entry(window, reorder_ns, recover_ns, start_seq, silence[31:0], drain[31:0]),
               exact_flag ? 100 : 85);
    // Flags 2 and 3 mark a short directed stimulus, with the model's results or with the rules here only.
    random_case = exact_flag < 2;
    if (!done) fail($sformatf("case file %s has an unreadable line after '%s'", path, word));
    foreach (file_accts[i]) accts.push_back(file_accts[i]);
    exact = exact_flag == 1 || exact_flag == 2;
    exp_vd = vd;
    exp_po_first = po_first;
    exp_po_count = po_count;
    exp_po_held = po_held;
    exp_po_gap = po_gap;
    exp_po_early = po_early;
    exp_po_position = po_position;
    exp_po_trunc = po_trunc;
    exp_rec = want_rec;
    exp_sk = sk;
    exp_cnt = cnt;
    items = pending;
    controls = pending_controls;
    run_case(cycles);
    // A random case that lacks one of these tests less than it claims.
    if (random_case && (n_trunc == 0 || n_heartbeat == 0 || n_three_starts == 0 || n_recovery == 0 || n_same_cycle == 0))
      fail($sformatf("traffic has %0d truncations, %0d heartbeats, %0d three-line starts, %0d recovery packets, %0d same-cycle messages",
                     n_trunc, n_heartbeat, n_three_starts, n_recovery, n_same_cycle));
    if (random_case && window != 0 && lost_reasons[`ATK_LR_TIMEOUT] + lost_reasons[`ATK_LR_IMMEDIATE] == 0)
      fail("no hole timed out");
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
    string list, path, only;
    int fd, cases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("rec_ready=%d", rec_ready_base)) rec_ready_base = 100;
    rec_backpressure = rec_ready_base < 100;
    if (rec_backpressure) $display("m_rec_ready high in %0d%% of cycles", rec_ready_base);
    if (!$value$plusargs("only=%s", only)) only = "";
    rng = (seed == 0) ? 32'h1 : seed;
    base_seed = rng;
    $display("seed %0d", seed);
    now_ts = NOW0;
    cfg_feed = '0;
    s_ev_valid = '0;
    s_ev_data = '0;
    m_po_ready = 1'b1;
    cases = 0;

`ifdef SEQ_CASES
    list = `SEQ_CASES;
`else
    list = "";
`endif
    void'($value$plusargs("cases=%s", list));
    if (list == "") begin
      case_name = "case list";
      fail("no case list given (SEQ_CASES or +cases=)");
    end else begin
      fd = $fopen(list, "r");
      if (fd == 0) begin
        case_name = "case list";
        fail($sformatf("cannot open %s", list));
      end else begin
        while ($fscanf(fd, "%s", path) == 1) begin
          if (only != "" && path.len() >= only.len() + 4 && path.substr(path.len() - only.len() - 4, path.len() - 5) != only)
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

    if (rec_backpressure)
      $display("records held back in %0d cycles, %0d reorder-drop records dropped", rec_waits, rec_drops);
    $display("%0d case files, %0d errors", cases, errors);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
