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
  localparam int NOISE_PORT = 3;
  localparam longint unsigned START_SEQ = 64'd1;
  localparam int SILENCE_NS = 2000;
  localparam int MAX_CYCLES = 400000;

  typedef logic [`ATK_EV_W-1:0] ev_t;
  typedef logic [`ATK_SESSION_W-1:0] session_t;

  `include "tb_atk_seq_harness.svh"

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  // ERRORS
  int errors = 0;

  // Errors are counted and printed so that one run reports all of them.
  function automatic void fail(string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endfunction

  // EVENTS
  function automatic ev_t make_event(logic [1:0] kind, int feed, int line);
    ev_t ev = '0;
    ev[`ATK_EV_KIND] = kind;
    ev[`ATK_EV_FEED] = feed[4:0];
    ev[`ATK_EV_LINE] = line[1:0];
    return ev;
  endfunction

  typedef struct {
    int gap;
    ev_t ev;
  } item_t;

  item_t line_queue[LINES][$];
  int line_wait[LINES];
  int next_cell = 0;
  longint unsigned tq_clock = 64'd1000;

  task automatic add(int line, int gap, ev_t ev);
    item_t item;
    item.gap = gap;
    item.ev  = ev;
    line_queue[line].push_back(item);
  endtask

  // One packet on a line: PKT, its messages with the given spacing, END.
  // A truncated copy ends after valid messages. The parser also flags a
  // packet that holds more messages than its count, so trunc may be set on a
  // packet that delivers them all.
  task automatic send_packet_flagged(int line, session_t session, longint unsigned first, int count,
                                     int start_gap, int msg_gap, int valid, longint unsigned tq,
                                     bit trunc);
    ev_t ev;
    ev = make_event(`ATK_EV_PKT, FEED, line);
    ev[`ATK_EV_SESSION] = session;
    ev[`ATK_EV_SEQ] = first;
    ev[`ATK_EV_COUNT] = count[15:0];
    ev[`ATK_EV_CELL] = next_cell[9:0];
    ev[`ATK_EV_TQ] = tq[39:0];
    next_cell = (next_cell + 1) % 1024;
    add(line, start_gap, ev);
    for (int i = 0; i < valid; i++) begin
      ev = make_event(`ATK_EV_MSG, FEED, line);
      ev[`ATK_EV_INDEX] = i[15:0];
      ev[`ATK_EV_TQ] = tq[39:0] + 40'(i * 8);
      add(line, (i == 0) ? 0 : msg_gap, ev);
    end
    ev = make_event(`ATK_EV_END, FEED, line);
    ev[`ATK_EV_INDEX] = valid[15:0];
    ev[`ATK_EV_TRUNC] = trunc;
    add(line, 0, ev);
  endtask

  int over_count_percent = 0;

  task automatic send_packet(int line, session_t session, longint unsigned first, int count,
                             int start_gap, int msg_gap, int valid, longint unsigned tq);
    bit trunc;
    trunc = valid < count;
    if (over_count_percent > 0 && chance(over_count_percent)) trunc = 1'b1;
    send_packet_flagged(line, session, first, count, start_gap, msg_gap, valid, tq, trunc);
  endtask

  task automatic send_heartbeat(int line, session_t session, longint unsigned next_seq, int gap,
                                longint unsigned tq);
    ev_t ev;
    ev = make_event(`ATK_EV_PKT, FEED, line);
    ev[`ATK_EV_HEARTBEAT] = 1'b1;
    ev[`ATK_EV_SESSION] = session;
    ev[`ATK_EV_SEQ] = next_seq;
    ev[`ATK_EV_TQ] = tq[39:0];
    add(line, gap, ev);
  endtask

  task automatic idle_line(int line, int cycles);
    add(line, cycles, '0);
  endtask

  // Pads every line's queue to the longest, so that lines stay in step.
  task automatic align_lines();
    int length[LINES];
    int longest;
    longest = 0;
    for (int l = 0; l < LINES; l++) begin
      length[l] = 0;
      for (int i = 0; i < line_queue[l].size(); i++) length[l] += line_queue[l][i].gap + 1;
      if (length[l] > longest) longest = length[l];
    end
    for (int l = 0; l < LINES; l++) if (length[l] < longest) idle_line(l, longest - length[l] - 1);
  endtask

  // REFERENCE MODEL
  // Written from the sequencer rules: verdicts against the state at the start
  // of a cycle, the lowest candidate number wins, then packet ends, then
  // packet starts and sessions in line order.
  typedef struct {
    logic [`ATK_PO_W-1:0] data;
    int ticket;
  } outcome_t;

  typedef struct {
    logic [7:0] kind;
    longint unsigned first;
    longint unsigned last;
    int line;
    logic [39:0] tq;
  } record_t;

  bit m_started, m_prev_valid, m_silent, m_owner_valid;
  int m_owner;
  longint unsigned m_expected, m_prev_expected;
  session_t m_cur, m_prev;
  longint unsigned m_last_live;
  int m_live_cycle;
  bit m_refreshed;
  bit l_open[LINES], l_current[LINES], l_hb[LINES], l_reorder_seen[LINES];
  longint unsigned l_first[LINES];
  int l_count[LINES];
  logic [39:0] l_tq[LINES];
  int l_cell[LINES];
  session_t l_session[LINES];
  int po_first[LINES], po_count[LINES], po_ticket[LINES];
  bit po_gap[LINES], po_ticketed[LINES];
  bit m_gap_pending;
  int m_next_ticket;
  int m_trunc_outcomes;
  outcome_t m_outcomes[int];
  record_t m_records[$];
  logic [31:0] m_skews[$];
  logic [31:0] h_key[4];
  logic [39:0] h_tq[4];
  bit h_b[4], h_valid[4];
  int h_ptr;
  logic [1:0] m_verdicts[$];
  int m_vd_line[$];
  int m_delivered_total, m_dup_total, m_holes, m_sessions, m_stale, m_reorder, m_late, m_skew_total;
  // end-to-end account of the DUT's deliveries, kept below
  bit e2e_delivered[session_t][longint unsigned];
  longint unsigned e2e_last[session_t];
  // scoreboard of deliveries per session, independent of the rules
  longint unsigned sb_last[session_t];
  bit sb_delivered[session_t][longint unsigned];
  int sb_lost[session_t][longint unsigned];
  longint unsigned sb_low[session_t];

  function automatic void model_reset();
    m_started = 0;
    m_prev_valid = 0;
    m_silent = 0;
    m_owner_valid = 0;
    m_owner = 0;
    m_expected = 0;
    m_prev_expected = 0;
    m_cur = '0;
    m_prev = '0;
    m_last_live = 0;
    m_live_cycle = 0;
    m_gap_pending = 0;
    m_next_ticket = 0;
    h_ptr = 0;
    for (int i = 0; i < 4; i++) h_valid[i] = 0;
    for (int l = 0; l < LINES; l++) begin
      l_open[l] = 0;
      l_current[l] = 0;
      l_hb[l] = 0;
      l_reorder_seen[l] = 0;
      po_ticketed[l] = 0;
      po_count[l] = 0;
      po_first[l] = 0;
      po_gap[l] = 0;
    end
  endfunction

  function automatic bit owner_open_now();
    return m_owner_valid && m_expected <= l_first[m_owner] + longint'(l_count[m_owner]) - 1;
  endfunction

  function automatic void note_lost(longint unsigned first, longint unsigned last);
    for (longint unsigned n = first; n <= last; n++) begin
      if (sb_delivered[m_cur].exists(n)) fail($sformatf("number %0d lost after delivery", n));
      if (sb_lost[m_cur].exists(n)) fail($sformatf("number %0d in two lost records", n));
      sb_lost[m_cur][n] = 1;
    end
  endfunction

  function automatic void note_delivered(longint unsigned n);
    if (sb_delivered[m_cur].exists(n)) fail($sformatf("number %0d delivered twice", n));
    if (sb_lost[m_cur].exists(n)) fail($sformatf("number %0d delivered after loss", n));
    if (sb_last.exists(m_cur) && n <= sb_last[m_cur])
      fail($sformatf("number %0d delivered after %0d", n, sb_last[m_cur]));
    sb_delivered[m_cur][n] = 1;
    sb_last[m_cur] = n;
  endfunction

  function automatic void add_hole(longint unsigned next_seq, int line);
    record_t rec;
    rec.first = m_expected;
    rec.last = next_seq - 1;
    rec.line = line;
    rec.tq = l_tq[line];
    rec.kind = `ATK_RK_GAP;
    m_records.push_back(rec);
    rec.kind = `ATK_RK_LOST;
    m_records.push_back(rec);
    note_lost(m_expected, next_seq - 1);
    m_holes++;
  endfunction

  function automatic void push_outcome(int line, bit trunc);
    outcome_t outcome;
    outcome.data = '0;
    outcome.data[`ATK_PO_CELL] = l_cell[line][9:0];
    outcome.data[`ATK_PO_FIRST] = po_first[line][15:0];
    outcome.data[`ATK_PO_COUNT] = po_count[line][15:0];
    outcome.data[`ATK_PO_GAP] = po_gap[line];
    outcome.data[`ATK_PO_RECOVERED] = (line == 2);
    outcome.data[`ATK_PO_LINE] = line[1:0];
    outcome.data[`ATK_PO_TRUNC] = trunc;
    if (trunc) m_trunc_outcomes++;
    if (!po_ticketed[line]) begin
      po_ticket[line] = m_next_ticket;
      m_next_ticket++;
    end
    outcome.ticket = po_ticket[line];
    m_outcomes[outcome.ticket] = outcome;
    if (line == 2 && po_count[line] == 0) m_late++;
  endfunction

  // A heartbeat waits until the next packet of its line arrives, which the
  // model learns one cycle ahead through next_pkt.
  function automatic void model_cycle(ev_t evs[LINES], bit valid[LINES], bit next_pkt[LINES],
                                      longint unsigned now, int decision_cycle);
    bit is_msg[LINES];
    longint unsigned seq[LINES];
    logic [1:0] verdict[LINES];
    bit cand[LINES];
    int win;
    int hb_win;
    bit changed;
    int look;
    m_refreshed = 0;
    for (int l = 0; l < LINES; l++) begin
      if (next_pkt[l] || (valid[l] && evs[l][`ATK_EV_KIND] == `ATK_EV_PKT)) l_hb[l] = 0;
    end

    // messages
    win = -1;
    for (int l = 0; l < LINES; l++) begin
      is_msg[l] = valid[l] && evs[l][`ATK_EV_KIND] == `ATK_EV_MSG;
      cand[l] = 0;
      verdict[l] = `ATK_VD_DROP;
      if (is_msg[l]) begin
        seq[l] = l_first[l] + 64'(evs[l][`ATK_EV_INDEX]);
        if (!l_current[l]) verdict[l] = `ATK_VD_DROP;
        else if (owner_open_now() && m_owner != l
                 && seq[l] <= l_first[m_owner] + longint'(l_count[m_owner]) - 1)
          verdict[l] = `ATK_VD_DUP;
        else if (seq[l] < m_expected) verdict[l] = `ATK_VD_DUP;
        else if (owner_open_now() && m_owner != l) verdict[l] = `ATK_VD_DROP;
        else begin
          cand[l] = 1;
          if (win < 0 || seq[l] < seq[win]) win = l;
        end
      end
    end
    for (int l = 0; l < LINES; l++) begin
      if (cand[l] && l != win) begin
        if (seq[l] <= l_first[win] + longint'(l_count[win]) - 1) verdict[l] = `ATK_VD_DUP;
        else verdict[l] = `ATK_VD_DROP;
      end
    end
    if (win >= 0) begin
      verdict[win] = `ATK_VD_DELIVER;
      if (seq[win] > m_expected) begin
        add_hole(seq[win], win);
        po_gap[win] = 1;
      end
      if (m_gap_pending) po_gap[win] = 1;
      m_gap_pending = 0;
      note_delivered(seq[win]);
      if (!po_ticketed[win]) begin
        po_ticketed[win] = 1;
        po_ticket[win] = m_next_ticket;
        m_next_ticket++;
        po_first[win] = evs[win][`ATK_EV_INDEX];
        if (win != 2 && evs[win][`ATK_EV_INDEX] == 0) begin
          h_key[h_ptr] = l_first[win][31:0];
          h_tq[h_ptr] = l_tq[win];
          h_b[h_ptr] = (win == 1);
          h_valid[h_ptr] = 1;
          h_ptr = (h_ptr + 1) % 4;
        end
      end
      po_count[win]++;
      m_expected = seq[win] + 1;
      m_owner_valid = 1;
      m_owner = win;
    end else begin
      hb_win = -1;
      for (int l = 0; l < LINES; l++) begin
        if (l_hb[l] && hb_win < 0) begin
          if (l_first[l] <= m_expected) l_hb[l] = 0;
          else if (!owner_open_now()) hb_win = l;
        end
      end
      if (hb_win >= 0) begin
        add_hole(l_first[hb_win], hb_win);
        m_expected = l_first[hb_win];
        m_owner_valid = 0;
        l_hb[hb_win] = 0;
        m_gap_pending = 1;
      end
    end
    for (int l = 0; l < LINES; l++) begin
      if (is_msg[l]) begin
        m_verdicts.push_back(verdict[l]);
        m_vd_line.push_back(l);
        if (verdict[l] == `ATK_VD_DELIVER) m_delivered_total++;
        if (verdict[l] == `ATK_VD_DUP) m_dup_total++;
        if (verdict[l] == `ATK_VD_DROP && l_current[l]) begin
          if (!l_reorder_seen[l]) m_reorder++;
          l_reorder_seen[l] = 1;
        end
      end
    end

    // skew lookup for the first message of a duplicate packet, line A first
    look = -1;
    for (int l = 1; l >= 0; l--) begin
      if (is_msg[l] && l_current[l] && verdict[l] == `ATK_VD_DUP && evs[l][`ATK_EV_INDEX] == 0)
        look = l;
    end

    // packet ends
    for (int l = 0; l < LINES; l++) begin
      if (valid[l] && evs[l][`ATK_EV_KIND] == `ATK_EV_END) begin
        if (l_open[l]) push_outcome(l, evs[l][`ATK_EV_TRUNC]);
        l_open[l] = 0;
        po_ticketed[l] = 0;
        po_count[l] = 0;
        po_first[l] = 0;
        po_gap[l] = 0;
        if (m_owner_valid && m_owner == l) m_owner_valid = 0;
      end
    end

    // packet starts and sessions
    changed = 0;
    for (int l = 0; l < LINES; l++) begin
      if (valid[l] && evs[l][`ATK_EV_KIND] == `ATK_EV_PKT) begin
        session_t session;
        longint unsigned first;
        session = evs[l][`ATK_EV_SESSION];
        first = evs[l][`ATK_EV_SEQ];
        l_hb[l] = 0;
        l_first[l] = first;
        l_count[l] = evs[l][`ATK_EV_COUNT];
        l_tq[l] = evs[l][`ATK_EV_TQ];
        l_cell[l] = evs[l][`ATK_EV_CELL];
        l_session[l] = session;
        l_reorder_seen[l] = 0;
        po_ticketed[l] = 0;
        po_count[l] = 0;
        po_first[l] = 0;
        po_gap[l] = 0;
        if (!m_started || (session != m_cur && (!m_prev_valid || session != m_prev || m_silent))) begin
          bit takeback;
          longint unsigned restored;
          takeback = m_started && m_prev_valid && session == m_prev;
          restored = m_prev_expected;
          m_prev = m_cur;
          m_prev_valid = m_started;
          m_prev_expected = m_expected;
          m_cur = session;
          if (takeback) m_expected = restored;
          else if (!m_started) begin
            m_expected = first;
            sb_low[session] = first;
          end else begin
            m_expected = START_SEQ;
            sb_low[session] = START_SEQ;
          end
          // a session that comes back as new starts a fresh account
          if (!takeback) begin
            e2e_delivered.delete(session);
            e2e_last.delete(session);
            sb_delivered[session].delete();
            sb_lost[session].delete();
            sb_last.delete(session);
          end
          m_started = 1;
          m_silent = 0;
          m_last_live = now;
          m_refreshed = 1;
          m_owner_valid = 0;
          for (int k = 0; k < LINES; k++) begin
            l_hb[k] = 0;
            l_current[k] = 0;
          end
          l_current[l] = 1;
          m_sessions++;
          changed = 1;
        end else if (session == m_cur) begin
          l_current[l] = 1;
          m_silent = 0;
          m_last_live = now;
          m_refreshed = 1;
        end else begin
          l_current[l] = 0;
          m_stale++;
        end
        if (evs[l][`ATK_EV_HEARTBEAT]) begin
          l_open[l] = 0;
          l_hb[l] = l_current[l] && !next_pkt[l];
        end else begin
          l_open[l] = 1;
        end
      end
    end
    if (changed) for (int i = 0; i < 4; i++) h_valid[i] = 0;

    if (look >= 0) begin
      for (int i = 0; i < 4; i++) begin
        if (h_valid[i] && h_key[i] == l_first[look][31:0] && h_b[i] != (look == 1)) begin
          logic [39:0] skew;
          skew = (look == 1) ? l_tq[look] - h_tq[i] : h_tq[i] - l_tq[look];
          m_skews.push_back(skew[31:0]);
          m_skew_total++;
        end
      end
    end

    // silence is measured on the block time two cycles before the decision,
    // and not within four cycles of the last live packet
    if (m_refreshed) m_live_cycle = decision_cycle;
    else if (m_started && m_prev_valid && decision_cycle >= m_live_cycle + 5
             && now - 64'h0002_9AAB * 2 - m_last_live >= longint'(SILENCE_NS) * 65536)
      m_silent = 1;
  endfunction

  // DRIVER
  int cycle = 0;
  bit drive_valid[LINES];
  ev_t drive_ev[LINES];
  int po_ready_percent = 100;
  bit noise = 1'b0;
  bit model_on = 1'b1;
  bit stamp_tq = 1'b0;
  bit trace = 1'b0;

  always @(posedge clk) begin
    now_ts <= now_ts + 64'h0002_9AAB;
    cycle <= cycle + 1;
  end

  task automatic drive_cycle();
    logic [NUM_PORTS-1:0] valid_bits;
    logic [NUM_PORTS*`ATK_EV_W-1:0] data_bits;
    valid_bits = '0;
    data_bits  = '0;
    for (int l = 0; l < LINES; l++) begin
      drive_valid[l] = 0;
      drive_ev[l] = '0;
      if (line_queue[l].size() != 0) begin
        if (line_queue[l][0].gap > 0) begin
          line_queue[l][0].gap--;
        end else begin
          item_t item;
          item = line_queue[l].pop_front();
          // timed tests give packets and heartbeats the block time as their packet time
          if (stamp_tq && item.ev[`ATK_EV_KIND] == `ATK_EV_PKT) item.ev[`ATK_EV_TQ] = now_ts[53:14];
          if (item.ev != '0) begin
            drive_valid[l] = 1;
            drive_ev[l] = item.ev;
            valid_bits[PORT_OF_LINE[l]] = 1'b1;
            data_bits[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W] = item.ev;
          end
        end
      end
    end
    // traffic of other feeds, and of this feed on a port that is not its line's
    if (noise) begin
      ev_t other;
      other = make_event(`ATK_EV_MSG, FEED + 1, 0);
      other[`ATK_EV_INDEX] = 16'(pick(0, 9));
      if (chance(50)) begin
        valid_bits[NOISE_PORT] = 1'b1;
        data_bits[NOISE_PORT*`ATK_EV_W+:`ATK_EV_W] = other;
      end
      if (!valid_bits[0] && chance(30)) begin
        valid_bits[0] = 1'b1;
        other[`ATK_EV_FEED] = 5'(FEED);
        other[`ATK_EV_LINE] = 2'd1;
        data_bits[0*`ATK_EV_W+:`ATK_EV_W] = other;
      end
    end
    s_ev_valid <= valid_bits;
    s_ev_data  <= data_bits;
    m_po_ready <= chance(po_ready_percent);
  endtask

  // The model sees the events as the DUT registers them, one cycle late.
  ev_t last_evs[LINES];
  bit last_valid[LINES];
  bit last_have = 1'b0;
  longint unsigned last_now;
  int last_cycle;

  always @(posedge clk) begin
    if (rst) begin
      last_have <= 1'b0;
    end else begin
      ev_t evs[LINES];
      bit valid[LINES];
      bit next_pkt[LINES];
      for (int l = 0; l < LINES; l++) begin
        evs[l] = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        valid[l] = s_ev_valid[PORT_OF_LINE[l]] && evs[l][`ATK_EV_FEED] == 5'(FEED)
            && evs[l][`ATK_EV_LINE] == 2'(l);
      end
      if (trace) begin
        for (int l = 0; l < LINES; l++) begin
          if (valid[l])
            $display("cycle %0d line %0d kind %0d seq %0d count %0d index %0d hb %0d trunc %0d session %0h",
                     cycle, l, evs[l][`ATK_EV_KIND], evs[l][`ATK_EV_SEQ], evs[l][`ATK_EV_COUNT],
                     evs[l][`ATK_EV_INDEX], evs[l][`ATK_EV_HEARTBEAT], evs[l][`ATK_EV_TRUNC],
                     evs[l][`ATK_EV_SESSION]);
        end
      end
      for (int l = 0; l < LINES; l++) next_pkt[l] = valid[l] && evs[l][`ATK_EV_KIND] == `ATK_EV_PKT;
      if (last_have && model_on) begin
        model_cycle(last_evs, last_valid, next_pkt, last_now + 64'h0002_9AAB * 3, last_cycle + 3);
        if (trace)
          $display("cycle %0d model expected %0d owner %0d/%0d", last_cycle, m_expected, m_owner_valid,
                   m_owner);
      end
      last_evs = evs;
      last_valid = valid;
      last_now = now_ts;
      last_cycle = cycle;
      last_have <= 1'b1;
    end
  end

  // END-TO-END CHECKS
  // These follow the DUT's own outputs and hold for every window and timeout:
  // a number is delivered at most once and in increasing order within its
  // session, every admitted packet gets one outcome after its END whose run
  // holds all its DELIVER verdicts, and a lost record never covers a
  // delivered number or one already lost. A run may also pass through
  // numbers that a held packet claims, whose messages there are DUP. Those
  // numbers must have had a HELD verdict by the end of the test. Record accounting is kept for the
  // session named by e2e_account, whose numbers from its low number up to the
  // highest one seen must each be delivered or lost exactly once at the end.
  typedef struct {
    longint unsigned number;
    session_t session;
    int pcell;
    int index;
  } e2e_msg_t;

  typedef struct {
    bit ended;
    bit out;
    bit gap;
    int count;
    int first_index;
    int last_index;
    int line;
    longint unsigned first;
    session_t session;
    int held_verdicts;
    int out_first;
    int out_count;
    bit out_held;
  } e2e_pkt_t;

  typedef struct {
    logic [7:0] kind;
    longint unsigned first;
    longint unsigned last;
    logic [2:0] reason;
    longint unsigned now;
  } e2e_rec_t;

  longint unsigned e2e_first[LINES];
  session_t e2e_session_of[LINES];
  int e2e_cell[LINES];
  bit e2e_open[LINES];
  e2e_msg_t e2e_msgs[LINES][$];
  e2e_pkt_t e2e_pkts[int];
  bit e2e_dlv_index[int][int];  // DELIVER indices per cell
  bit e2e_held_numbers[session_t][longint unsigned];
  longint unsigned e2e_run_claims[$];  // numbers a run delivered under DUP verdicts
  session_t e2e_run_claim_sessions[$];
  bit e2e_lost[longint unsigned];
  e2e_rec_t e2e_records[$];
  bit e2e_accounting;
  session_t e2e_session;
  longint unsigned e2e_low;
  int e2e_verdicts, e2e_outcomes, e2e_gap_records, e2e_lost_records;
  longint unsigned e2e_hb_now[$];  // block time of each heartbeat at the input

  function automatic void e2e_reset();
    for (int l = 0; l < LINES; l++) begin
      e2e_msgs[l].delete();
      e2e_open[l] = 0;
    end
    e2e_pkts.delete();
    e2e_dlv_index.delete();
    e2e_held_numbers.delete();
    e2e_run_claims.delete();
    e2e_run_claim_sessions.delete();
    e2e_delivered.delete();
    e2e_last.delete();
    e2e_lost.delete();
    e2e_records.delete();
    e2e_hb_now.delete();
    e2e_accounting = 0;
    e2e_verdicts = 0;
    e2e_outcomes = 0;
    e2e_gap_records = 0;
    e2e_lost_records = 0;
  endfunction

  function automatic void e2e_account(session_t session, longint unsigned low);
    e2e_accounting = 1;
    e2e_session = session;
    e2e_low = low;
  endfunction

  // A release reaches the outcome port a few cycles after its decision, so
  // a verdict that delivers the next numbers can come first. Released numbers
  // are checked for uniqueness only.
  function automatic void e2e_deliver(session_t session, longint unsigned n, bit released = 0);
    if (e2e_delivered.exists(session) && e2e_delivered[session].exists(n))
      fail($sformatf("e2e: number %0d delivered twice", n));
    if (released) begin
      if (e2e_accounting && session == e2e_session && e2e_lost.exists(n))
        fail($sformatf("e2e: number %0d released after it was declared lost", n));
      e2e_delivered[session][n] = 1;
      return;
    end
    if (e2e_last.exists(session) && n <= e2e_last[session])
      fail($sformatf("e2e: number %0d delivered after %0d", n, e2e_last[session]));
    if (e2e_accounting && session == e2e_session && e2e_lost.exists(n))
      fail($sformatf("e2e: number %0d delivered after it was declared lost", n));
    e2e_delivered[session][n] = 1;
    e2e_last[session] = n;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_FEED] == 5'(FEED) && ev[`ATK_EV_LINE] == 2'(l)) begin
          case (ev[`ATK_EV_KIND])
            `ATK_EV_PKT: begin
              e2e_first[l] = ev[`ATK_EV_SEQ];
              e2e_session_of[l] = ev[`ATK_EV_SESSION];
              if (ev[`ATK_EV_HEARTBEAT]) begin
                e2e_open[l] = 0;
                e2e_hb_now.push_back(now_ts);
              end else begin
                e2e_pkt_t pkt;
                e2e_cell[l] = int'(ev[`ATK_EV_CELL]);
                e2e_open[l] = 1;
                if (e2e_pkts.exists(e2e_cell[l]) && !e2e_pkts[e2e_cell[l]].out)
                  fail($sformatf("e2e: cell %0d reused before its outcome", e2e_cell[l]));
                pkt.ended = 0;
                pkt.out = 0;
                pkt.gap = 0;
                pkt.count = 0;
                pkt.first_index = 0;
                pkt.last_index = -1;
                pkt.line = l;
                pkt.first = ev[`ATK_EV_SEQ];
                pkt.session = ev[`ATK_EV_SESSION];
                pkt.held_verdicts = 0;
                e2e_pkts[e2e_cell[l]] = pkt;
                e2e_dlv_index.delete(e2e_cell[l]);
              end
            end
            `ATK_EV_MSG: begin
              e2e_msg_t msg;
              msg.number = e2e_first[l] + 64'(ev[`ATK_EV_INDEX]);
              msg.session = e2e_session_of[l];
              msg.pcell = e2e_cell[l];
              msg.index = int'(ev[`ATK_EV_INDEX]);
              e2e_msgs[l].push_back(msg);
            end
            `ATK_EV_END: begin
              if (e2e_open[l]) e2e_pkts[e2e_cell[l]].ended = 1;
              e2e_open[l] = 0;
            end
            default: ;
          endcase
        end
      end

      for (int l = 0; l < LINES; l++) begin
        if (m_vd_valid[l]) begin
          e2e_verdicts++;
          if (e2e_msgs[l].size() == 0) fail("e2e: verdict without a message");
          else begin
            e2e_msg_t msg;
            msg = e2e_msgs[l].pop_front();
            if (m_vd_data[l*2+:2] == `ATK_VD_DELIVER) begin
              e2e_deliver(msg.session, msg.number);
              if (e2e_pkts[msg.pcell].count == 0) e2e_pkts[msg.pcell].first_index = msg.index;
              else if (msg.index <= e2e_pkts[msg.pcell].last_index)
                fail($sformatf("e2e: cell %0d delivers index %0d after %0d", msg.pcell, msg.index,
                               e2e_pkts[msg.pcell].last_index));
              e2e_pkts[msg.pcell].count++;
              e2e_pkts[msg.pcell].last_index = msg.index;
              e2e_dlv_index[msg.pcell][msg.index] = 1;
            end else if (m_vd_data[l*2+:2] == `ATK_VD_HELD) begin
              e2e_pkts[msg.pcell].held_verdicts++;
              e2e_held_numbers[msg.session][msg.number] = 1;
            end
          end
        end
      end

      if (m_po_valid && m_po_ready) begin
        int pcell;
        e2e_outcomes++;
        pcell = int'(m_po_data[`ATK_PO_CELL]);
        if (!e2e_pkts.exists(pcell)) fail($sformatf("e2e: outcome for unknown cell %0d", pcell));
        else begin
          if (e2e_pkts[pcell].out) fail($sformatf("e2e: second outcome for cell %0d", pcell));
          if (!e2e_pkts[pcell].ended) fail($sformatf("e2e: outcome for cell %0d before its END", pcell));
          // a release delivers its run when it leaves the index
          if (m_po_data[`ATK_PO_HELD]) begin
            if (e2e_pkts[pcell].count != 0) fail($sformatf("e2e: released cell %0d also delivered", pcell));
            for (int k = 0; k < int'(m_po_data[`ATK_PO_COUNT]); k++)
              e2e_deliver(e2e_pkts[pcell].session,
                          e2e_pkts[pcell].first + 64'(m_po_data[`ATK_PO_FIRST]) + 64'(k), 1);
          end else begin
            int run_first, run_count;
            run_first = int'(m_po_data[`ATK_PO_FIRST]);
            run_count = int'(m_po_data[`ATK_PO_COUNT]);
            if (e2e_pkts[pcell].count != 0 && (e2e_pkts[pcell].first_index < run_first ||
                e2e_pkts[pcell].last_index >= run_first + run_count))
              fail($sformatf("e2e: outcome for cell %0d first %0d count %0d, delivered %0d from %0d to %0d",
                             pcell, run_first, run_count, e2e_pkts[pcell].count,
                             e2e_pkts[pcell].first_index, e2e_pkts[pcell].last_index));
            // numbers of the run without a DELIVER verdict were claimed by a held packet
            for (int k = run_first; k < run_first + run_count; k++) begin
              if (!(e2e_dlv_index.exists(pcell) && e2e_dlv_index[pcell].exists(k))) begin
                e2e_deliver(e2e_pkts[pcell].session, e2e_pkts[pcell].first + 64'(k), 1);
                e2e_run_claims.push_back(e2e_pkts[pcell].first + 64'(k));
                e2e_run_claim_sessions.push_back(e2e_pkts[pcell].session);
              end
            end
          end
          e2e_pkts[pcell].out = 1;
          e2e_pkts[pcell].gap = m_po_data[`ATK_PO_GAP];
          e2e_pkts[pcell].out_first = int'(m_po_data[`ATK_PO_FIRST]);
          e2e_pkts[pcell].out_count = int'(m_po_data[`ATK_PO_COUNT]);
          e2e_pkts[pcell].out_held = m_po_data[`ATK_PO_HELD];
        end
      end

      if (m_rec_valid) begin
        e2e_rec_t rec;
        rec.kind = m_rec_data[`ATK_REC_KIND];
        rec.first = m_rec_data[`ATK_REC_SEQ_FIRST];
        rec.last = m_rec_data[`ATK_REC_SEQ_LAST];
        rec.reason = m_rec_data[`ATK_RF_LOST_REASON];
        rec.now = now_ts;
        if (rec.kind == `ATK_RK_REORDER) begin
          if (m_rec_ring != `ATK_RING_OVERFLOW || m_rec_data[`ATK_REC_FEED] != 8'(FEED))
            fail("e2e: reorder-drop record on the wrong ring or feed");
        end else begin
          e2e_records.push_back(rec);
          if (m_rec_ring != `ATK_RING_GAP || m_rec_data[`ATK_REC_FEED] != 8'(FEED))
            fail("e2e: record on the wrong ring or feed");
          if (rec.last < rec.first) fail($sformatf("e2e: record %0d..%0d is empty", rec.first, rec.last));
          if (rec.kind == `ATK_RK_GAP) e2e_gap_records++;
          else if (rec.kind == `ATK_RK_LOST) begin
            e2e_lost_records++;
            if (e2e_accounting) begin
              for (longint unsigned n = rec.first; n <= rec.last && n < rec.first + 100000; n++) begin
                if (e2e_lost.exists(n)) fail($sformatf("e2e: number %0d in two lost records", n));
                if (e2e_delivered.exists(e2e_session) && e2e_delivered[e2e_session].exists(n))
                  fail($sformatf("e2e: number %0d lost after delivery", n));
                e2e_lost[n] = 1;
              end
            end
          end else fail($sformatf("e2e: record kind %0d", rec.kind));
        end
      end
    end
  end

  function automatic void e2e_finish(string name);
    foreach (e2e_pkts[pcell]) begin
      if (!e2e_pkts[pcell].out) fail($sformatf("%s: cell %0d has no outcome", name, pcell));
    end
    foreach (e2e_run_claims[i]) begin
      if (!(e2e_held_numbers.exists(e2e_run_claim_sessions[i]) &&
            e2e_held_numbers[e2e_run_claim_sessions[i]].exists(e2e_run_claims[i])))
        fail($sformatf("%s: number %0d delivered in a run under DUP, and no held packet claimed it", name,
                       e2e_run_claims[i]));
    end
    for (int l = 0; l < LINES; l++) begin
      if (e2e_msgs[l].size() != 0) fail($sformatf("%s: %0d messages on line %0d without a verdict", name,
                                                 e2e_msgs[l].size(), l));
    end
    if (e2e_accounting) begin
      longint unsigned top;
      top = e2e_low;
      if (e2e_last.exists(e2e_session)) top = e2e_last[e2e_session] + 1;
      if (e2e_delivered.exists(e2e_session)) foreach (e2e_delivered[e2e_session][n]) if (n + 1 > top) top = n + 1;
      foreach (e2e_lost[n]) if (n + 1 > top) top = n + 1;
      for (longint unsigned n = e2e_low; n < top; n++) begin
        bit delivered;
        delivered = e2e_delivered.exists(e2e_session) && e2e_delivered[e2e_session].exists(n);
        if (delivered == e2e_lost.exists(n))
          fail($sformatf("%s: number %0d neither delivered nor lost, or both", name, n));
      end
    end
  endfunction

  // Compares the records of a test with a list worked out by hand. Times are
  // block times, and a record must come after its due time and within slack.
  typedef struct {
    logic [7:0] kind;
    longint unsigned first;
    longint unsigned last;
    logic [2:0] reason;
    longint unsigned due;
  } want_rec_t;

  want_rec_t want_records[$];
  localparam longint unsigned RECORD_SLACK = 64'h0002_9AAB * 24;
  localparam longint unsigned TQ_STEP = 64'd1 << 14;  // packet times are taken in tq units

  function automatic void want_record(logic [7:0] kind, longint unsigned first, longint unsigned last,
                                      logic [2:0] reason, longint unsigned due);
    want_rec_t rec;
    rec.kind = kind;
    rec.first = first;
    rec.last = last;
    rec.reason = reason;
    rec.due = due;
    want_records.push_back(rec);
  endfunction

  function automatic void check_records(string name);
    if (e2e_records.size() != want_records.size())
      fail($sformatf("%s: %0d records, expected %0d", name, e2e_records.size(), want_records.size()));
    for (int i = 0; i < e2e_records.size() && i < want_records.size(); i++) begin
      e2e_rec_t got;
      want_rec_t want;
      got = e2e_records[i];
      want = want_records[i];
      if (got.kind != want.kind || got.first != want.first || got.last != want.last
          || (got.kind == `ATK_RK_LOST && got.reason != want.reason))
        fail($sformatf("%s: record %0d kind %0d %0d..%0d reason %0d, expected kind %0d %0d..%0d reason %0d",
                       name, i, got.kind, got.first, got.last, got.reason, want.kind, want.first,
                       want.last, want.reason));
      if (want.due != 0 && (got.now + TQ_STEP < want.due || got.now > want.due + RECORD_SLACK))
        fail($sformatf("%s: record %0d at %0d ns, due at %0d ns", name, i, got.now >> 16, want.due >> 16));
    end
    want_records.delete();
  endfunction

  // MONITORS
  int seen_outcomes = 0;
  int seen_verdicts = 0;
  int seen_records = 0;
  int seen_skews = 0;
  int seen_trunc = 0;
  int dut_delivered = 0, dut_dup = 0, dut_holes = 0, dut_sessions = 0, dut_stale = 0;
  int dut_reorder = 0, dut_late = 0, dut_skew_count = 0, dut_gaps = 0;
  int verdict_cycle_valid[$];

  always @(posedge clk) begin
    if (!rst && model_on) begin
      for (int l = 0; l < LINES; l++) begin
        if (m_vd_valid[l]) begin
          if (m_verdicts.size() == 0) fail("verdict without a message");
          else begin
            logic [1:0] want;
            int want_line;
            want = m_verdicts.pop_front();
            want_line = m_vd_line.pop_front();
            if (want_line != l || want != m_vd_data[l*2+:2])
              fail($sformatf("cycle %0d verdict line %0d got %0d, model line %0d verdict %0d",
                             cycle, l, m_vd_data[l*2+:2], want_line, want));
          end
          seen_verdicts++;
        end
      end
      if (m_po_valid && m_po_ready) begin
        if (!m_outcomes.exists(seen_outcomes)) fail($sformatf("outcome %0d not in the model", seen_outcomes));
        else if (m_outcomes[seen_outcomes].data != m_po_data)
          fail($sformatf("outcome %0d got %h model %h", seen_outcomes, m_po_data,
                         m_outcomes[seen_outcomes].data));
        if (m_po_data[`ATK_PO_TRUNC]) seen_trunc++;
        seen_outcomes++;
      end
      if (m_rec_valid) begin
        record_t want;
        if (seen_records >= m_records.size()) fail("record not in the model");
        else begin
          want = m_records[seen_records];
          if (m_rec_ring != `ATK_RING_GAP || m_rec_data[`ATK_REC_KIND] != want.kind
              || m_rec_data[`ATK_REC_SEQ_FIRST] != want.first || m_rec_data[`ATK_REC_SEQ_LAST] != want.last
              || m_rec_data[`ATK_REC_FEED] != 8'(FEED) || m_rec_data[`ATK_REC_FEED2] != 8'(want.line)
              || m_rec_data[`ATK_REC_TQ_EVENT] != want.tq
              || m_rec_data[`ATK_REC_FLAGS] != ((want.kind == `ATK_RK_LOST) ? 8'(`ATK_LR_IMMEDIATE) : 8'h00))
            fail($sformatf("record %0d got kind %0d %0d..%0d line %0d flags %h, model kind %0d %0d..%0d line %0d",
                           seen_records, m_rec_data[7:0], m_rec_data[`ATK_REC_SEQ_FIRST],
                           m_rec_data[`ATK_REC_SEQ_LAST], m_rec_data[`ATK_REC_FEED2], m_rec_data[15:8],
                           want.kind, want.first, want.last, want.line));
        end
        seen_records++;
      end
      if (m_sk_valid) begin
        if (seen_skews >= m_skews.size()) fail("skew sample not in the model");
        else if (m_sk_data[`ATK_SK_SKEW] != m_skews[seen_skews] || m_sk_data[`ATK_SK_FEED] != 5'(FEED))
          fail($sformatf("skew %0d got %0d model %0d", seen_skews, $signed(m_sk_data[`ATK_SK_SKEW]),
                         $signed(m_skews[seen_skews])));
        seen_skews++;
      end
    end
    if (!rst) begin
      dut_delivered += cnt_feed[`ATK_CF_DELIVERED];
      dut_dup += cnt_feed[`ATK_CF_DUPLICATE];
      dut_holes += cnt_feed[`ATK_CF_LOST];
      dut_gaps += cnt_feed[`ATK_CF_GAPS];
      dut_sessions += cnt_feed[`ATK_CF_SESSIONS];
      dut_stale += cnt_feed[`ATK_CF_STALE];
      dut_reorder += cnt_feed[`ATK_CF_REORDER];
      dut_late += cnt_feed[`ATK_CF_LATE_RECOV];
      dut_skew_count += cnt_feed[`ATK_CF_SKEW];
      if (cnt_feed[`ATK_CF_HELD] && (cfg_feed[`ATK_FT_WINDOW] == 0 ||
          (cfg_feed[`ATK_FT_REORDER_TO] == 0 && cfg_feed[`ATK_FT_RECOVER_TO] == 0)))
        fail("held packet in a feed with no reorder window");
    end
  end

  // CONFIGURATION
  function automatic logic [`ATK_FT_W-1:0] feed_entry(bit enable);
    logic [`ATK_FT_W-1:0] entry = '0;
    entry[`ATK_FT_ENABLE] = enable;
    entry[`ATK_FT_LINE_EN] = 3'b111;
    entry[`ATK_FT_PORT_A] = 3'(PORT_OF_LINE[0]);
    entry[`ATK_FT_PORT_B] = 3'(PORT_OF_LINE[1]);
    entry[`ATK_FT_PORT_R] = 3'(PORT_OF_LINE[2]);
    entry[`ATK_FT_START_SEQ] = START_SEQ;
    entry[`ATK_FT_SILENCE_TO] = 32'(SILENCE_NS);
    return entry;
  endfunction

  // RUN
  task automatic run_queues(int drain);
    int busy;
    do begin
      @(negedge clk);
      drive_cycle();
      busy = 0;
      for (int l = 0; l < LINES; l++) busy += line_queue[l].size();
    end while (busy != 0 && cycle < MAX_CYCLES);
    for (int i = 0; i < drain; i++) begin
      @(negedge clk);
      drive_cycle();
    end
  endtask

  // Checks after every test: all model output seen, counters agree and every
  // number below expected is accounted for exactly once.
  task automatic finish_test(string name);
    int errors_at_start;
    errors_at_start = errors;
    po_ready_percent = 100;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      drive_cycle();
    end
    e2e_finish(name);
    if (dut_gaps != e2e_gap_records || dut_holes != e2e_lost_records)
      fail($sformatf("%s: gap and lost counters %0d %0d, records %0d %0d", name, dut_gaps, dut_holes,
                     e2e_gap_records, e2e_lost_records));
    if (!model_on) begin
      $display("%s: %0d verdicts, %0d outcomes, %0d records, %0d errors", name, e2e_verdicts,
               e2e_outcomes, e2e_gap_records + e2e_lost_records, errors - errors_at_start);
      return;
    end
    if (m_verdicts.size() != 0) fail($sformatf("%s: %0d verdicts missing", name, m_verdicts.size()));
    if (seen_outcomes != m_outcomes.num())
      fail($sformatf("%s: outcomes %0d, model %0d", name, seen_outcomes, m_outcomes.num()));
    if (seen_records != m_records.size())
      fail($sformatf("%s: records %0d, model %0d", name, seen_records, m_records.size()));
    if (seen_skews != m_skews.size()) fail($sformatf("%s: skews %0d, model %0d", name, seen_skews, m_skews.size()));
    if (seen_trunc != m_trunc_outcomes)
      fail($sformatf("%s: truncated outcomes %0d, model %0d", name, seen_trunc, m_trunc_outcomes));
    if (dut_delivered != m_delivered_total || dut_dup != m_dup_total || dut_holes != m_holes
        || dut_sessions != m_sessions || dut_stale != m_stale || dut_reorder != m_reorder
        || dut_late != m_late || dut_skew_count != m_skew_total)
      fail($sformatf("%s: counters %0d %0d %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d %0d %0d",
                     name, dut_delivered, dut_dup, dut_holes, dut_sessions, dut_stale, dut_reorder,
                     dut_late, dut_skew_count, m_delivered_total, m_dup_total, m_holes, m_sessions,
                     m_stale, m_reorder, m_late, m_skew_total));
    foreach (sb_low[session]) begin
      longint unsigned top;
      top = (session == m_cur) ? m_expected : (session == m_prev && m_prev_valid) ? m_prev_expected
          : sb_low[session];
      for (longint unsigned n = sb_low[session]; n < top; n++) begin
        if (sb_delivered[session].exists(n) == sb_lost[session].exists(n))
          fail($sformatf("%s: number %0d neither delivered nor lost, or both", name, n));
      end
    end
    $display("%s: %0d verdicts, %0d outcomes (%0d truncated), %0d records, %0d skews, %0d errors", name,
             seen_verdicts, seen_outcomes, seen_trunc, seen_records, seen_skews, errors - errors_at_start);
  endtask

  task automatic new_test();
    rst = 1'b1;
    for (int l = 0; l < LINES; l++) line_queue[l].delete();
    repeat (4) begin
      @(negedge clk);
      drive_cycle();
    end
    model_reset();
    m_outcomes.delete();
    m_records.delete();
    m_skews.delete();
    m_verdicts.delete();
    m_vd_line.delete();
    sb_last.delete();
    sb_delivered.delete();
    sb_lost.delete();
    sb_low.delete();
    seen_outcomes = 0;
    seen_verdicts = 0;
    seen_records = 0;
    seen_skews = 0;
    seen_trunc = 0;
    m_trunc_outcomes = 0;
    m_delivered_total = 0;
    m_dup_total = 0;
    m_holes = 0;
    m_sessions = 0;
    m_stale = 0;
    m_reorder = 0;
    m_late = 0;
    m_skew_total = 0;
    dut_delivered = 0;
    dut_dup = 0;
    dut_holes = 0;
    dut_sessions = 0;
    dut_stale = 0;
    dut_reorder = 0;
    dut_late = 0;
    dut_skew_count = 0;
    dut_gaps = 0;
    e2e_reset();
    @(negedge clk);
    rst = 1'b0;
  endtask

  localparam session_t S1 = 80'h5331_0000_0000_0000_0001;
  localparam session_t S2 = 80'h5332_0000_0000_0000_0002;
  localparam session_t S3 = 80'h5333_0000_0000_0000_0003;

  // DIRECTED TESTS
  task automatic test_single_line();
    new_test();
    for (int p = 0; p < 20; p++) send_packet(0, S1, 1 + p * 4, 4, 2, 1, 4, 100 + p);
    run_queues(20);
    finish_test("single line");
  endtask

  // A and B carry the same packets at zero skew, with their messages
  // alternating in the lead (one copy has a VLAN tag, the other none).
  task automatic test_zero_skew();
    new_test();
    for (int p = 0; p < 12; p++) begin
      longint unsigned first = 1 + p * 13;
      ev_t ev;
      for (int line = 0; line < 2; line++) begin
        ev = make_event(`ATK_EV_PKT, FEED, line);
        ev[`ATK_EV_SESSION] = S1;
        ev[`ATK_EV_SEQ] = first;
        ev[`ATK_EV_COUNT] = 16'd13;
        ev[`ATK_EV_CELL] = 10'(p * 2 + line);
        ev[`ATK_EV_TQ] = 40'(5000 + p * 200);
        add(line, 3, ev);
        for (int i = 0; i < 13; i++) begin
          ev = make_event(`ATK_EV_MSG, FEED, line);
          ev[`ATK_EV_INDEX] = i[15:0];
          add(line, ((i + line) % 2 == 0) ? 0 : 1, ev);
        end
        ev = make_event(`ATK_EV_END, FEED, line);
        ev[`ATK_EV_INDEX] = 16'd13;
        add(line, (line == 0) ? 1 : 0, ev);
      end
    end
    run_queues(20);
    if (m_holes != 0) fail("zero skew: hole declared");
    finish_test("zero skew A/B interleave");
  endtask

  task automatic test_holes();
    new_test();
    send_packet(0, S1, 1, 3, 0, 0, 3, 10);
    send_packet(0, S1, 7, 2, 2, 0, 2, 20);  // 4 to 6 lost on both lines
    send_packet(1, S1, 1, 3, 30, 0, 3, 12);
    send_packet(1, S1, 7, 2, 2, 0, 2, 22);
    send_packet(0, S1, 20, 5, 2, 1, 5, 30);  // 9 to 19 lost
    run_queues(20);
    if (m_holes != 2) fail("holes: expected two holes");
    finish_test("holes");
  endtask

  // A heartbeat reveals that the last packet before an idle period was lost.
  task automatic test_heartbeat();
    new_test();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 5, 5, 11);  // nothing missing
    send_heartbeat(0, S1, 9, 5, 12);  // 5 to 8 lost
    idle_line(0, 50);
    send_packet(0, S1, 9, 2, 0, 0, 2, 13);
    send_heartbeat(0, S1, 3, 5, 14);  // old number, only liveness
    // a heartbeat on B while A owns a packet waits for the owner
    send_packet(0, S1, 11, 6, 5, 2, 6, 15);
    send_heartbeat(1, S1, 20, 88, 16);
    run_queues(20);
    if (m_holes != 2) fail("heartbeat: expected two holes");
    finish_test("heartbeat");
  endtask

  // A owns a packet and truncates it. B lags behind with the full copy and
  // delivers from the first missing number on.
  task automatic test_truncation();
    new_test();
    send_packet(0, S1, 1, 10, 0, 1, 4, 10);  // A ends after 1 to 4
    send_packet(1, S1, 1, 10, 3, 2, 10, 11);  // B fills 5 to 10
    send_packet(0, S1, 11, 5, 20, 0, 5, 12);
    send_packet(1, S1, 11, 5, 30, 0, 5, 13);
    // A truncates again and B's later copy delivers the rest
    send_packet(0, S1, 16, 4, 5, 3, 2, 14);
    send_packet(1, S1, 16, 4, 30, 0, 4, 15);
    send_packet(0, S1, 20, 2, 40, 0, 2, 16);
    // count below the messages present: every counted message delivers, the
    // packet is still marked truncated, and so is B's complete copy
    send_packet_flagged(0, S1, 22, 3, 10, 0, 3, 17, 1'b1);
    send_packet_flagged(1, S1, 22, 3, 12, 0, 3, 18, 1'b1);
    // a truncated duplicate that delivers nothing
    send_packet(1, S1, 20, 2, 10, 0, 1, 19);
    run_queues(20);
    if (m_trunc_outcomes != 5) fail($sformatf("truncation: %0d truncated outcomes, expected 5", m_trunc_outcomes));
    finish_test("truncation");
  endtask

  // Both lines change session. A loses the first packet of the new session.
  // The hole opens from the session start, and B's copy of it arrives late.
  task automatic test_new_session_start();
    new_test();
    send_packet(0, S1, 500, 3, 0, 0, 3, 10);
    send_packet(1, S1, 500, 3, 2, 0, 3, 10);
    send_packet(0, S2, 54, 53, 10, 0, 53, 20);  // A lost 1 to 53
    send_packet(1, S2, 1, 53, 30, 0, 53, 19);
    send_packet(1, S2, 54, 53, 0, 0, 53, 21);
    run_queues(20);
    if (m_sessions != 2) fail("new session: expected two sessions");
    finish_test("new session from the start number");
  endtask

  // After enable, A already sends S2 while B still sends S1. The previous
  // session comes back after the current one has been silent.
  task automatic test_previous_session();
    new_test();
    send_packet(0, S2, 40, 2, 0, 0, 2, 10);  // S2 is first, taken from its own number
    send_packet(1, S1, 900, 2, 10, 0, 2, 11);  // S1 is new, opens from the start number
    send_packet(0, S2, 42, 2, 10, 0, 2, 12);  // stale while S1 is live
    send_packet(0, S2, 44, 2, 10, 0, 2, 13);
    idle_line(0, 1200);  // S1 silent for over 2 us
    send_packet(0, S2, 46, 2, 0, 0, 2, 14);  // S2 taken back at its old expected
    send_packet(0, S2, 48, 2, 3, 0, 2, 15);
    send_packet(1, S1, 902, 2, 1300, 0, 2, 16);  // now stale
    run_queues(20);
    if (m_stale != 3) fail("previous session: expected three stale packets");
    finish_test("previous session taken back");
  endtask

  // A session change while the old session still has packets in flight.
  task automatic test_session_flush();
    new_test();
    send_packet(0, S1, 100, 10, 0, 0, 10, 10);
    send_packet(0, S1, 120, 10, 1, 0, 10, 11);  // 110 to 119 lost
    send_packet(1, S1, 130, 10, 15, 3, 10, 12);  // B opens its packet, then A changes session
    send_packet(0, S2, 1, 5, 14, 0, 5, 13);
    send_packet(1, S2, 1, 5, 10, 0, 5, 14);
    run_queues(20);
    finish_test("session change with packets in flight");
  endtask

  // The recovery line delivers like any line, but its late copies are counted.
  task automatic test_recovery();
    new_test();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_packet(2, S1, 5, 4, 10, 0, 4, 20);  // fills before A's next packet
    send_packet(0, S1, 9, 4, 20, 0, 4, 11);
    send_packet(2, S1, 1, 4, 40, 0, 4, 21);  // late
    run_queues(20);
    if (m_late != 1) fail("recovery: expected one late recovery packet");
    finish_test("recovery line");
  endtask

  // Two lines start packets in one cycle: the lower number wins and the
  // other line's copy that runs past the winner's range is dropped.
  task automatic test_same_cycle();
    new_test();
    send_packet(0, S1, 10, 3, 0, 0, 3, 10);
    send_packet(0, S1, 16, 2, 3, 0, 2, 11);
    send_packet(1, S1, 13, 3, 5, 0, 3, 12);
    send_packet(1, S1, 16, 2, 3, 0, 2, 13);
    send_packet(2, S1, 14, 4, 5, 0, 4, 14);
    run_queues(20);
    finish_test("same cycle");
  endtask

  // The first session opens while packets of other lines are being measured
  // (found by the bounded proof): a heartbeat two cycles behind it must be
  // rebased on the number that opened the session.
  task automatic test_first_session_in_flight();
    new_test();
    send_packet(2, S2, 1, 2, 0, 0, 2, 10);
    send_heartbeat(1, S2, 49, 0, 11);
    send_heartbeat(0, S2, 17, 2, 12);
    send_heartbeat(1, S2, 1, 1, 13);
    send_packet(0, S2, 49, 3, 6, 0, 3, 14);
    send_packet(1, S2, 52, 3, 20, 0, 3, 15);
    run_queues(20);
    if (m_holes != 0) fail("first session: no hole expected");
    finish_test("first session with packets in flight");
  endtask

  // RANDOM TESTS
  // The venue sends numbered packets on A and B with their own delays,
  // losses and truncations, heartbeats in idle time, retransmissions on the
  // recovery line and a change of session now and then.
  task automatic test_random(int packets, int max_count, int skew, int ready_percent);
    longint unsigned first;
    int t_line[LINES];
    session_t session;
    int sessions_left;
    new_test();
    noise = 1'b1;
    over_count_percent = 3;
    po_ready_percent = ready_percent;
    session = S1;
    sessions_left = 2;
    first = 64'(pick(1, 1000));
    for (int l = 0; l < LINES; l++) t_line[l] = 0;
    for (int p = 0; p < packets; p++) begin
      int count;
      count = pick(1, max_count);
      if (sessions_left > 0 && chance(3)) begin
        session = (session == S1) ? S2 : (session == S2) ? S3 : S1;
        first = START_SEQ + 64'(pick(0, 2));
        sessions_left--;
      end
      for (int l = 0; l < 2; l++) begin
        if (chance(8)) continue;
        send_packet(l, session, first, count, pick(0, skew), pick(0, 2),
                    chance(6) ? pick(0, count - 1) : count, 64'(p * 64 + l * pick(0, 40)));
        if (chance(5)) send_heartbeat(l, session, first + 64'(count), pick(0, 4), 64'(p * 64 + 1));
      end
      if (chance(4) && first > 64'(3 * count + 1))
        send_packet(2, session, first - 64'(pick(0, 3) * count), count, pick(0, skew), 0, count,
                    64'(p * 64 + 3));
      first = first + 64'(count);
    end
    run_queues(40);
    finish_test($sformatf("random packets %0d count %0d skew %0d ready %0d", packets, max_count, skew,
                          ready_percent));
    if (m_trunc_outcomes == 0) fail("random: no truncated outcome");
    noise = 1'b0;
    over_count_percent = 0;
  endtask

  // HOLE TIMEOUTS
  // A feed with a window and a timeout set keeps a hole open until its timer
  // runs out.
  // The cycle model above declares every hole at once, so these tests run on
  // the end-to-end checks and on records worked out by hand.
  localparam longint unsigned NS = 64'd65536;
  localparam int REORDER_NS = 400;
  localparam int RECOVER_NS = 600;

  function automatic logic [`ATK_FT_W-1:0] feed_entry_timed(int reorder_ns, int recover_ns);
    logic [`ATK_FT_W-1:0] entry;
    entry = feed_entry(1'b1);
    entry[`ATK_FT_REORDER_TO] = 32'(reorder_ns);
    entry[`ATK_FT_RECOVER_TO] = 32'(recover_ns);
    entry[`ATK_FT_WINDOW] = 7'd8;
    return entry;
  endfunction

  task automatic timed_test(int reorder_ns, int recover_ns);
    cfg_feed = feed_entry_timed(reorder_ns, recover_ns);
    model_on = 1'b0;
    stamp_tq = 1'b1;
    new_test();
  endtask

  task automatic end_timed_test(string name);
    check_records(name);
    finish_test(name);
    cfg_feed = feed_entry(1'b1);
    model_on = 1'b1;
    stamp_tq = 1'b0;
  endtask

  // A heartbeat shows the last packet before an idle time lost. The gap record
  // comes at the reorder timeout and the lost record at the sum of both, and
  // the next packet carries the gap marker.
  task automatic test_timeout_idle();
    int pcell;
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);  // 5 to 8 missing
    idle_line(0, 500);
    pcell = next_cell;
    send_packet(0, S1, 9, 2, 0, 0, 2, 13);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 8, 0, t0 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_TIMEOUT, t0 + (REORDER_NS + RECOVER_NS) * NS);
    if (!e2e_pkts[pcell].gap) fail("timeout idle: packet after the lost range has no gap marker");
    end_timed_test("timeout after an idle heartbeat");
  endtask

  // The other line fills the hole before the reorder timeout: no record.
  task automatic test_timeout_filled();
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    idle_line(0, 500);
    send_packet(0, S1, 9, 2, 0, 0, 2, 13);
    send_packet(1, S1, 5, 4, 40, 1, 4, 12);
    run_queues(20);
    end_timed_test("hole filled before its timeout");
  endtask

  // A fill after the gap record leaves the rest of the hole reported: only
  // the lost record follows, at the original age.
  task automatic test_timeout_fill_after_gap();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 13, 5, 11);  // 5 to 12 missing
    idle_line(0, 600);
    send_packet(0, S1, 13, 2, 0, 0, 2, 13);
    send_packet(1, S1, 5, 4, 220, 0, 4, 12);  // about 570 ns after the heartbeat
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 12, 0, t0 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 9, 12, `ATK_LR_TIMEOUT, t0 + (REORDER_NS + RECOVER_NS) * NS);
    end_timed_test("fill after the gap record");
  endtask

  // A fill before the gap record: the gap record covers what is left.
  task automatic test_timeout_fill_before_gap();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 13, 5, 11);
    idle_line(0, 600);
    send_packet(0, S1, 13, 2, 0, 0, 2, 13);
    send_packet(1, S1, 5, 4, 30, 0, 4, 12);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 9, 12, 0, t0 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 9, 12, `ATK_LR_TIMEOUT, t0 + (REORDER_NS + RECOVER_NS) * NS);
    end_timed_test("fill before the gap record");
  endtask

  // With no reorder window an early packet declares everything below it lost
  // at once, hole by hole with the heartbeat mark as a bound, and nothing is
  // left for the timer.
  task automatic test_timeout_window_jump();
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd0;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    send_packet(0, S1, 15, 4, 40, 0, 4, 12);
    idle_line(0, 500);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 8, 0, 0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 9, 14, 0, 0);
    want_record(`ATK_RK_LOST, 9, 14, `ATK_LR_WINDOW, 0);
    end_timed_test("early packet with an open hole");
  endtask

  // With a window the early packet after the gap record is held. The hole up
  // to the mark times out with no second gap record, and the rest up to the
  // held packet is the next hole, timed from that packet's arrival.
  task automatic test_timeout_window_after_gap();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    send_packet(0, S1, 15, 4, 220, 0, 4, 12);
    idle_line(0, 500);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 8, 0, t0 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_TIMEOUT, t0 + (REORDER_NS + RECOVER_NS) * NS);
    want_record(`ATK_RK_GAP, 9, 14, 0, 0);
    want_record(`ATK_RK_LOST, 9, 14, `ATK_LR_TIMEOUT, 0);
    end_timed_test("early packet after the gap record");
  endtask

  // A later heartbeat moves the end of the hole up and keeps its age.
  task automatic test_timeout_heartbeat_extends();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    send_heartbeat(1, S1, 13, 60, 12);
    send_heartbeat(0, S1, 11, 100, 13);  // inside the hole, liveness only
    idle_line(0, 500);
    idle_line(1, 500);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 12, 0, t0 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 5, 12, `ATK_LR_TIMEOUT, t0 + (REORDER_NS + RECOVER_NS) * NS);
    end_timed_test("later heartbeat moves the hole end");
  endtask

  // With no window the timeouts are not used: the heartbeat's hole is declared
  // at once, with the window reason because a timeout is set.
  task automatic test_timeout_no_window();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd0;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    idle_line(0, 500);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 8, 0, t0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_WINDOW, t0);
    end_timed_test("no window with timeouts set");
  endtask

  // A live packet that carries expected holds the lost timeout back, so a
  // slow copy still fills the hole after the timeout has passed.
  task automatic test_timeout_live_copy();
    longint unsigned t0;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    idle_line(0, 900);
    send_packet(1, S1, 5, 4, 340, 100, 4, 12);  // starts about 880 ns after the heartbeat
    idle_line(1, 300);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 8, 0, t0 + REORDER_NS * NS);
    end_timed_test("live copy holds the timeout back");
  endtask

  // A session change flushes the open hole with the session reason.
  task automatic test_timeout_session_change();
    int pcell;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    pcell = next_cell;
    send_packet(0, S2, 1, 3, 50, 0, 3, 12);
    idle_line(0, 500);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 8, 0, 0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_SESSION, 0);
    if (!e2e_pkts[pcell].gap) fail("session change: first packet after the flush has no gap marker");
    end_timed_test("session change with an open hole");
  endtask

  // A zero reorder timeout reports the gap at once and waits for the recovery
  // timeout alone before the loss.
  task automatic test_timeout_recovery_only();
    longint unsigned t0;
    timed_test(0, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_heartbeat(0, S1, 9, 5, 11);
    idle_line(0, 400);
    run_queues(20);
    t0 = e2e_hb_now[0];
    want_record(`ATK_RK_GAP, 5, 8, 0, t0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_TIMEOUT, t0 + RECOVER_NS * NS);
    end_timed_test("recovery timeout alone");
  endtask

  // Random traffic of one session with both timeouts set: A and B lose and
  // truncate packets on their own, heartbeats come before idle times longer
  // or shorter than the timeouts, and the recovery line resends at random.
  task automatic test_random_timeouts(int packets, int max_count, int skew, int window);
    longint unsigned first, low;
    int timeouts_seen;
    timed_test(REORDER_NS / 2, RECOVER_NS / 2);
    cfg_feed[`ATK_FT_WINDOW] = 7'(window);
    noise = 1'b1;
    first = 64'(pick(1, 1000));
    low = first;
    e2e_account(S1, low);
    for (int p = 0; p < packets; p++) begin
      int count;
      int quiet;
      count = pick(1, max_count);
      quiet = chance(12) ? pick(100, 500) : 0;
      // the first packet opens the session on both lines
      for (int l = 0; l < 2; l++) begin
        if (p != 0 && chance(10)) continue;
        send_packet(l, S1, first, count, (p == 0) ? 0 : pick(0, skew), pick(0, 2),
                    (p != 0 && chance(6)) ? pick(0, count - 1) : count, 64'(p * 64 + l));
      end
      if (chance(5) && first > low + 64'(3 * count))
        send_packet(2, S1, first - 64'(pick(0, 3) * count), count, pick(0, skew), 0, count, 64'(p * 64 + 3));
      first = first + 64'(count);
      if (quiet != 0) begin
        // the venue may skip numbers, which only the heartbeat shows
        if (chance(40)) first = first + 64'(pick(1, 3));
        for (int l = 0; l < 2; l++) begin
          if (chance(80)) send_heartbeat(l, S1, first, pick(0, 4), 64'(p * 64 + 5));
          idle_line(l, quiet);
        end
        if (chance(30)) send_packet(2, S1, first - 64'(count), count, quiet / 2, 0, count, 64'(p * 64 + 6));
      end
      align_lines();
    end
    for (int l = 0; l < 2; l++) send_heartbeat(l, S1, first, 2, 64'(packets * 64));
    for (int l = 0; l < LINES; l++) idle_line(l, 600);
    run_queues(20);
    timeouts_seen = 0;
    foreach (e2e_records[i]) begin
      if (e2e_records[i].kind == `ATK_RK_LOST && e2e_records[i].reason == `ATK_LR_TIMEOUT) timeouts_seen++;
    end
    // with no window every hole is declared at once, with the window reason
    if (window != 0 && timeouts_seen == 0) fail("random timeouts: no hole timed out");
    if (window == 0) begin
      if (timeouts_seen != 0) fail("random timeouts: a hole timed out with no window");
      foreach (e2e_records[i]) begin
        if (e2e_records[i].kind == `ATK_RK_LOST && e2e_records[i].reason != `ATK_LR_WINDOW)
          fail($sformatf("random timeouts: lost record %0d with reason %0d, no window", i,
                         e2e_records[i].reason));
      end
    end
    foreach (e2e_records[i]) want_record(e2e_records[i].kind, e2e_records[i].first, e2e_records[i].last,
                                         e2e_records[i].reason, 0);
    noise = 1'b0;
    end_timed_test($sformatf("random with timeouts, window %0d, packets %0d count %0d skew %0d, %0d timed out",
                             window, packets, max_count, skew, timeouts_seen));
  endtask

  // HELD PACKETS
  // Expected outcomes below are worked from the reorder rules by hand.
  function automatic void want_packet(string name, int pcell, int held_verdicts, int first, int count,
                                      bit held, bit gap);
    if (!e2e_pkts.exists(pcell) || !e2e_pkts[pcell].out) begin
      fail($sformatf("%s: cell %0d has no outcome", name, pcell));
      return;
    end
    if (e2e_pkts[pcell].held_verdicts != held_verdicts)
      fail($sformatf("%s: cell %0d has %0d HELD verdicts, expected %0d", name, pcell,
                     e2e_pkts[pcell].held_verdicts, held_verdicts));
    if (e2e_pkts[pcell].out_count != count || (count != 0 && e2e_pkts[pcell].out_first != first) ||
        e2e_pkts[pcell].out_held != held || e2e_pkts[pcell].gap != gap)
      fail($sformatf("%s: cell %0d outcome first %0d count %0d held %0d gap %0d, expected %0d %0d %0d %0d",
                     name, pcell, e2e_pkts[pcell].out_first, e2e_pkts[pcell].out_count,
                     e2e_pkts[pcell].out_held, e2e_pkts[pcell].gap, first, count, held, gap));
  endfunction

  // Window of one on line A, arrival 102, 101, 100 after 99. 102 is held.
  // 101 finds the window full below the head, so only 100 is declared lost
  // and 101 delivers, then 102 is released and 100 is a duplicate.
  task automatic test_held_window_one();
    int cell_102, cell_101, cell_100, cell_103;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 99);
    send_packet(0, S1, 99, 1, 0, 0, 1, 10);
    cell_102 = next_cell;
    send_packet(0, S1, 102, 1, 20, 0, 1, 11);
    cell_101 = next_cell;
    send_packet(0, S1, 101, 1, 20, 0, 1, 12);
    cell_100 = next_cell;
    send_packet(0, S1, 100, 1, 20, 0, 1, 13);
    cell_103 = next_cell;
    send_packet(0, S1, 103, 1, 20, 0, 1, 14);
    idle_line(0, 100);
    run_queues(20);
    want_record(`ATK_RK_GAP, 100, 100, 0, 0);
    want_record(`ATK_RK_LOST, 100, 100, `ATK_LR_WINDOW, 0);
    want_packet("held window one", cell_102, 1, 0, 1, 1, 0);
    want_packet("held window one", cell_101, 0, 0, 1, 0, 1);
    want_packet("held window one", cell_100, 0, 0, 0, 0, 0);
    want_packet("held window one", cell_103, 0, 0, 1, 0, 0);
    end_timed_test("held packets, window of one");
  endtask

  // Early packets start on A, B and the recovery line in one cycle and enter
  // the insert stage together. A's packet at expected then delivers, and the
  // three are released in number order with no record.
  task automatic test_held_same_cycle();
    int cell_a, cell_b, cell_r, cell_fill;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd8;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 2, 0, 0, 2, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 7, 2, 10, 0, 2, 20);
    cell_b = next_cell;
    send_packet(1, S1, 5, 2, 10, 0, 2, 21);
    cell_r = next_cell;
    send_packet(2, S1, 9, 2, 10, 0, 2, 22);
    cell_fill = next_cell;
    send_packet(0, S1, 3, 2, 10, 0, 2, 30);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("held same cycle", cell_fill, 0, 0, 2, 0, 0);
    want_packet("held same cycle", cell_b, 2, 0, 2, 1, 0);
    want_packet("held same cycle", cell_a, 2, 0, 2, 1, 0);
    want_packet("held same cycle", cell_r, 2, 0, 2, 1, 0);
    end_timed_test("held packets started on three lines in one cycle");
  endtask

  function automatic void want_delivers(string name, int pcell, int count);
    if (!e2e_pkts.exists(pcell)) fail($sformatf("%s: cell %0d never started", name, pcell));
    else if (e2e_pkts[pcell].count != count)
      fail($sformatf("%s: cell %0d has %0d DELIVER verdicts, expected %0d", name, pcell,
                     e2e_pkts[pcell].count, count));
  endfunction

  // Expected is 153 and A's 161-163 is held and complete when B's 153-170
  // starts. B owns from 153 and delivers through A's range in one run: its
  // 161-163 get DUP, A's packet is passed with count 0, and expected goes to
  // 171, where A's next packet delivers.
  task automatic test_held_straddle();
    int cell_held, cell_owner, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 152);
    send_packet(0, S1, 152, 1, 0, 0, 1, 10);
    cell_held = next_cell;
    send_packet(0, S1, 161, 3, 10, 0, 3, 11);
    align_lines();
    cell_owner = next_cell;
    send_packet(1, S1, 153, 18, 10, 0, 18, 12);
    align_lines();
    cell_next = next_cell;
    send_packet(0, S1, 171, 1, 10, 0, 1, 13);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("held straddle", cell_held, 3, 0, 0, 0, 0);
    want_packet("held straddle", cell_owner, 0, 0, 18, 0, 0);
    want_delivers("held straddle", cell_owner, 15);
    want_packet("held straddle", cell_next, 0, 0, 1, 0, 0);
    end_timed_test("owner through a held range");
  endtask

  // As above with A's packet 161-175. B's run ends at 170 and A's packet is
  // then released from 171 with first index 10 and count 5, after which A's
  // 176 delivers.
  task automatic test_held_straddle_release();
    int cell_held, cell_owner, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 152);
    send_packet(0, S1, 152, 1, 0, 0, 1, 10);
    cell_held = next_cell;
    send_packet(0, S1, 161, 15, 10, 0, 15, 11);
    align_lines();
    cell_owner = next_cell;
    send_packet(1, S1, 153, 18, 10, 0, 18, 12);
    align_lines();
    cell_next = next_cell;
    send_packet(0, S1, 176, 1, 10, 0, 1, 13);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("held straddle release", cell_held, 15, 10, 5, 1, 0);
    want_packet("held straddle release", cell_owner, 0, 0, 18, 0, 0);
    want_delivers("held straddle release", cell_owner, 8);
    want_packet("held straddle release", cell_next, 0, 0, 1, 0, 0);
    end_timed_test("owner through a held range, rest released");
  endtask

  // Expected is 13. A's 20-39 is held and B's copy starts while A's is
  // arriving, so B's copy is covered up to 39 and its messages are DUP. A's
  // copy ends after 20-27, which drops B's cover to 27, and B's 28-39 are
  // HELD from then on. The recovery line fills 13-19, A's 20-27 is released
  // and then B's copy from 28 with first index 8 and count 12.
  task automatic test_held_truncated_coverer();
    int cell_a, cell_b, cell_fill, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 10);
    send_packet(0, S1, 10, 3, 0, 0, 3, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 20, 20, 10, 1, 8, 11);
    cell_b = next_cell;
    send_packet(1, S1, 20, 20, 14, 2, 20, 12);
    align_lines();
    cell_fill = next_cell;
    send_packet(2, S1, 13, 7, 10, 0, 7, 13);
    align_lines();
    cell_next = next_cell;
    send_packet(0, S1, 40, 1, 10, 0, 1, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("truncated coverer", cell_a, 8, 0, 8, 1, 0);
    want_packet("truncated coverer", cell_b, 12, 8, 12, 1, 0);
    want_packet("truncated coverer", cell_fill, 0, 0, 7, 0, 0);
    want_packet("truncated coverer", cell_next, 0, 0, 1, 0, 0);
    end_timed_test("held copy handed back by a truncated coverer");
  endtask

  // A's 3 and 4-6 are held, B's 2 fills the hole and 3 is released, so the
  // head 4-6 carries expected 4 while its messages still arrive. R's 4-8 is
  // DUP up to 6 and held from 7, covered by the head. The head is released
  // at its END and R's copy after it from index 3 with count 2.
  task automatic test_held_live_past_head();
    int cell_3, cell_head, cell_fill, cell_copy, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    cell_3 = next_cell;
    send_packet(0, S1, 3, 1, 5, 0, 1, 11);
    cell_head = next_cell;
    send_packet(0, S1, 4, 3, 5, 30, 3, 12);
    cell_fill = next_cell;
    send_packet(1, S1, 2, 1, 30, 0, 1, 13);
    cell_copy = next_cell;
    send_packet(2, S1, 4, 5, 45, 0, 5, 14);
    align_lines();
    cell_next = next_cell;
    send_packet(0, S1, 9, 1, 10, 0, 1, 15);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("live copy past the head", cell_3, 1, 0, 1, 1, 0);
    want_packet("live copy past the head", cell_head, 3, 0, 3, 1, 0);
    want_packet("live copy past the head", cell_fill, 0, 0, 1, 0, 0);
    want_packet("live copy past the head", cell_copy, 2, 3, 2, 1, 0);
    want_packet("live copy past the head", cell_next, 0, 0, 1, 0, 0);
    end_timed_test("live copy held where it runs past a head still arriving");
  endtask

  // Window of one. B's 3-4 is held and fills the window, then A's copy
  // starts. The entry carries 3, so A's copy is not held and forces no loss:
  // its messages are DUP and its outcome has count 0. R's 2 fills the hole
  // and B's entry is released.
  task automatic test_held_window_full_covered();
    int cell_b, cell_a, cell_fill;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    align_lines();
    cell_b = next_cell;
    send_packet(1, S1, 3, 2, 8, 0, 2, 11);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 3, 2, 6, 0, 2, 12);
    align_lines();
    cell_fill = next_cell;
    send_packet(2, S1, 2, 1, 14, 0, 1, 13);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("window full, covered packet", cell_b, 2, 0, 2, 1, 0);
    want_packet("window full, covered packet", cell_a, 0, 0, 0, 0, 0);
    want_delivers("window full, covered packet", cell_a, 0);
    want_packet("window full, covered packet", cell_fill, 0, 0, 1, 0, 0);
    end_timed_test("window full, packet carried at its first number");
  endtask

  // A's 2-3 and B's 4-7 start in one cycle with expected 2. A owns from 2 and
  // its 3 is DELIVER, because the held packet claims only 4-7. B's entry
  // then carries expected and is released whole.
  task automatic test_held_same_cycle_owner();
    int cell_a, cell_b;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd2;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 2, 2, 6, 0, 2, 11);
    cell_b = next_cell;
    send_packet(1, S1, 4, 4, 6, 0, 4, 11);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("owner after same-cycle starts", cell_a, 0, 0, 2, 0, 0);
    want_delivers("owner after same-cycle starts", cell_a, 2);
    want_packet("owner after same-cycle starts", cell_b, 4, 0, 4, 1, 0);
    end_timed_test("owner next to a packet held in the same cycle");
  endtask

  // FEED DISABLE AND ENABLE
  // The feed is disabled while A owns a packet and B's copy is arriving, and
  // enabled again once both have ended. Both packets still get one outcome
  // each, A's with the run it delivered before the disable, nothing is
  // delivered or declared while the feed is off, and the first packet after
  // the enable starts the session afresh at its own number with no hole.
  task automatic test_feed_disable();
    int a_cell, b_cell;
    cfg_feed = feed_entry(1'b1);
    model_on = 1'b0;
    new_test();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    a_cell = next_cell;
    send_packet(0, S1, 5, 10, 2, 3, 10, 11);
    b_cell = next_cell;
    send_packet(1, S1, 5, 10, 20, 3, 10, 12);
    idle_line(0, 150);
    idle_line(1, 130);
    send_packet(0, S1, 500, 3, 0, 0, 3, 13);
    send_packet(1, S1, 500, 3, 2, 0, 3, 14);
    fork
      run_queues(20);
      begin
        repeat (25) @(negedge clk);
        cfg_feed = feed_entry(1'b0);
        repeat (80) @(negedge clk);
        cfg_feed = feed_entry(1'b1);
      end
    join
    if (!e2e_pkts.exists(a_cell) || e2e_pkts[a_cell].count == 0 || e2e_pkts[a_cell].count >= 10)
      fail("feed disable: A's packet should keep the part it delivered before the disable");
    if (!e2e_pkts.exists(b_cell) || e2e_pkts[b_cell].count != 0)
      fail("feed disable: B's copy should deliver nothing");
    if (!e2e_delivered.exists(S1) || !e2e_delivered[S1].exists(500) || !e2e_delivered[S1].exists(502))
      fail("feed disable: the session did not start afresh at 500");
    check_records("feed disable and enable");
    finish_test("feed disable and enable");
    model_on = 1'b1;
  endtask

  // RELEASE STEP, HOLES AND RECORDS
  // Reorder-drop records on ring 3, kept apart from the hole records.
  typedef struct {
    longint unsigned first;
    int count;
    int line;
  } drop_rec_t;

  drop_rec_t drop_records[$];

  always @(posedge clk) begin
    if (!rst && m_rec_valid && m_rec_data[`ATK_REC_KIND] == `ATK_RK_REORDER) begin
      drop_rec_t rec;
      rec.first = m_rec_data[`ATK_REC_SEQ_FIRST];
      rec.count = int'(m_rec_data[143:128]);
      rec.line = int'(m_rec_data[`ATK_REC_FEED2]);
      drop_records.push_back(rec);
    end
  end

  function automatic void want_drops(string name, longint unsigned first[$], int line[$]);
    if (drop_records.size() != first.size())
      fail($sformatf("%s: %0d reorder-drop records, expected %0d", name, drop_records.size(), first.size()));
    for (int i = 0; i < drop_records.size() && i < first.size(); i++) begin
      if (drop_records[i].first != first[i] || drop_records[i].line != line[i])
        fail($sformatf("%s: reorder-drop record %0d first %0d line %0d, expected %0d line %0d", name, i,
                       drop_records[i].first, drop_records[i].line, first[i], line[i]));
    end
    drop_records.delete();
  endfunction

  // Window 1 with a heartbeat mark at 9 and the head 20-29 still arriving on
  // B. Packet 12-13 on A starts below the head, so 5-8 and 9-11 are declared
  // lost with the window reason when its first message delivers, and in that
  // cycle the recovery line starts 30-31 above the arriving head, which is a
  // reorder drop. Both hole records and the drop record must come out. The
  // hole 14-19 then times out and the head is released.
  task automatic test_drop_meets_split_hole();
    int cell_head, cell_drop;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    send_heartbeat(1, S1, 9, 2, 11);
    cell_head = next_cell;
    send_packet(1, S1, 20, 10, 4, 60, 10, 12);
    send_packet(0, S1, 12, 2, 10, 0, 2, 13);
    cell_drop = next_cell;
    send_packet(2, S1, 30, 2, 11, 0, 2, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 900);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 8, 0, 0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 9, 11, 0, 0);
    want_record(`ATK_RK_LOST, 9, 11, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 14, 19, 0, 0);
    want_record(`ATK_RK_LOST, 14, 19, `ATK_LR_TIMEOUT, 0);
    want_drops("drop meets a split hole", '{64'd30}, '{2});
    want_packet("drop meets a split hole", cell_head, 10, 0, 10, 1, 1);
    want_packet("drop meets a split hole", cell_drop, 0, 0, 0, 0, 0);
    end_timed_test("reorder drop in the cycle of a split hole");
  endtask

  // Block time of every packet start of the feed at the input.
  longint unsigned pkt_now[$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int l = 0; l < LINES; l++) begin
        ev_t ev;
        ev = s_ev_data[PORT_OF_LINE[l]*`ATK_EV_W+:`ATK_EV_W];
        if (s_ev_valid[PORT_OF_LINE[l]] && ev[`ATK_EV_FEED] == 5'(FEED) && ev[`ATK_EV_LINE] == 2'(l) &&
            ev[`ATK_EV_KIND] == `ATK_EV_PKT && !ev[`ATK_EV_HEARTBEAT])
          pkt_now.push_back(now_ts);
      end
    end
  end

  // Held packets arrive in falling order, 40 at T1, 30 at T1 + 50 cycles and
  // 20 at T1 + 100 cycles, and B fills 5-19. 20 is released and leaves the
  // hole 22-29, whose age counts from T1, the arrival of 40, and not from
  // 30, its head. After its lost record and the release of 30 the hole 32-39
  // has the same age, so it is declared at once.
  task automatic test_hole_age_earliest();
    longint unsigned t1;
    int cell_20, cell_30, cell_40;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    pkt_now.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_40 = next_cell;
    send_packet(0, S1, 40, 2, 2, 0, 2, 11);
    cell_30 = next_cell;
    send_packet(0, S1, 30, 2, 46, 0, 2, 12);
    cell_20 = next_cell;
    send_packet(0, S1, 20, 2, 46, 0, 2, 13);
    send_packet(1, S1, 5, 15, 112, 0, 15, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    t1 = pkt_now[1];
    want_record(`ATK_RK_GAP, 22, 29, 0, t1 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 22, 29, `ATK_LR_TIMEOUT, t1 + (REORDER_NS + RECOVER_NS) * NS);
    want_record(`ATK_RK_GAP, 32, 39, 0, t1 + (REORDER_NS + RECOVER_NS) * NS);
    want_record(`ATK_RK_LOST, 32, 39, `ATK_LR_TIMEOUT, t1 + (REORDER_NS + RECOVER_NS) * NS);
    want_packet("hole age", cell_20, 2, 0, 2, 1, 0);
    want_packet("hole age", cell_30, 2, 0, 2, 1, 1);
    want_packet("hole age", cell_40, 2, 0, 2, 1, 1);
    end_timed_test("hole age from the earliest held packet");
  endtask

  // Cycle of every released outcome on the port.
  int release_cycles[$];
  int release_cells[$];

  always @(posedge clk) begin
    if (!rst && m_po_valid && m_po_ready && m_po_data[`ATK_PO_HELD]) begin
      release_cycles.push_back(cycle);
      release_cells.push_back(int'(m_po_data[`ATK_PO_CELL]));
    end
  end

  // Four complete packets are held on A and the recovery line, 10-11, 12-13,
  // 14-15 and 16-17, and B fills 5-9. The heads are then released one a
  // cycle, so their outcomes leave in four consecutive cycles, and the next
  // packet on B delivers from 18 with no record.
  task automatic test_release_every_cycle();
    int cells[4];
    int cell_fill, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cells[0] = next_cell;
    send_packet(0, S1, 10, 2, 2, 0, 2, 11);
    cells[1] = next_cell;
    send_packet(2, S1, 12, 2, 6, 0, 2, 12);
    cells[2] = next_cell;
    send_packet(0, S1, 14, 2, 6, 0, 2, 13);
    cells[3] = next_cell;
    send_packet(2, S1, 16, 2, 6, 0, 2, 14);
    cell_fill = next_cell;
    send_packet(1, S1, 5, 5, 30, 0, 5, 15);
    cell_next = next_cell;
    send_packet(1, S1, 18, 2, 30, 0, 2, 16);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    release_cycles.delete();
    run_queues(20);
    if (release_cycles.size() != 4)
      fail($sformatf("release every cycle: %0d released outcomes, expected 4", release_cycles.size()));
    for (int i = 1; i < release_cycles.size(); i++) begin
      if (release_cycles[i] != release_cycles[i-1] + 1)
        fail($sformatf("release every cycle: release %0d at cycle %0d, the one before at %0d", i,
                       release_cycles[i], release_cycles[i-1]));
    end
    want_packet("release every cycle", cell_fill, 0, 0, 5, 0, 0);
    for (int i = 0; i < 4; i++) want_packet("release every cycle", cells[i], 2, 0, 2, 1, 0);
    want_packet("release every cycle", cell_next, 0, 0, 2, 0, 0);
    end_timed_test("held packets released one a cycle");
  endtask

  // Session S1 holds 10-11 and 20-21 with the holes 5-9 and 12-19 open when
  // S2 starts with 1-3 on B. The flush declares 5-9 lost with the session
  // reason, releases 10-11, declares 12-19 lost and releases 20-21. S2's
  // packet is held behind them, and once the flush ends at expected 1 it is
  // released, so its messages are HELD. The next S2 packet delivers live.
  task automatic test_session_flush_two_holes();
    int cell_10, cell_20, cell_new, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_10 = next_cell;
    send_packet(0, S1, 10, 2, 2, 0, 2, 11);
    cell_20 = next_cell;
    send_packet(0, S1, 20, 2, 4, 0, 2, 12);
    cell_new = next_cell;
    send_packet(1, S2, 1, 3, 20, 0, 3, 13);
    cell_next = next_cell;
    send_packet(0, S2, 4, 2, 40, 0, 2, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    release_cells.delete();
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 9, 0, 0);
    want_record(`ATK_RK_LOST, 5, 9, `ATK_LR_SESSION, 0);
    want_record(`ATK_RK_GAP, 12, 19, 0, 0);
    want_record(`ATK_RK_LOST, 12, 19, `ATK_LR_SESSION, 0);
    want_packet("session flush", cell_10, 2, 0, 2, 1, 1);
    want_packet("session flush", cell_20, 2, 0, 2, 1, 1);
    want_packet("session flush", cell_new, 3, 0, 3, 1, 0);
    want_packet("session flush", cell_next, 0, 0, 2, 0, 0);
    if (release_cells.size() != 3 || release_cells[0] != cell_10 || release_cells[1] != cell_20 ||
        release_cells[2] != cell_new)
      fail($sformatf("session flush: releases %p, expected cells %0d %0d %0d", release_cells, cell_10,
                     cell_20, cell_new));
    end_timed_test("session flush with two holes and held packets");
  endtask

  // Window 64 with 3 to 66 held behind the hole at 2, and 100 arriving above
  // the ended head. 2 is declared lost with the window reason, the head is
  // released and 100 takes its slot, so the index is full with 100 waiting in
  // the insert stage. The held packets must still all be released, then
  // 67-99 times out and 100 is released.
  task automatic test_release_full_window();
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd64;
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    for (int n = 3; n <= 66; n++) send_packet(0, S1, 64'(n), 1, 2, 0, 1, 64'(n));
    send_packet(0, S1, 100, 1, 2, 0, 1, 100);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    release_cells.delete();
    run_queues(20);
    want_record(`ATK_RK_GAP, 2, 2, 0, 0);
    want_record(`ATK_RK_LOST, 2, 2, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 67, 99, 0, 0);
    want_record(`ATK_RK_LOST, 67, 99, `ATK_LR_TIMEOUT, 0);
    if (release_cells.size() != 65)
      fail($sformatf("full window: %0d released outcomes, expected 65", release_cells.size()));
    end_timed_test("release with the index full and a packet in the insert stage");
  endtask

  // A packet of the current session whose first number is 2^31 above
  // expected is a session fault: dropped like a stale packet, counted in
  // STALE, with no session change, no hole and an outcome of count 0. The
  // next packet at expected delivers.
  task automatic test_session_fault();
    int cell_far, cell_next;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    cell_far = next_cell;
    send_packet(0, S1, 64'd5 + (64'd1 << 31), 2, 4, 0, 2, 11);
    cell_next = next_cell;
    send_packet(0, S1, 5, 2, 4, 0, 2, 12);
    for (int l = 0; l < LINES; l++) idle_line(l, 600);
    run_queues(20);
    want_packet("session fault", cell_far, 0, 0, 0, 0, 0);
    want_packet("session fault", cell_next, 0, 0, 2, 0, 0);
    if (dut_stale != 1 || dut_sessions != 1)
      fail($sformatf("session fault: stale %0d sessions %0d, expected 1 and 1", dut_stale, dut_sessions));
    end_timed_test("session fault 2^31 above expected");
  endtask

  // S1 ends with nothing held, so S2 starts at once at START_SEQ (1). S2's
  // first packet (2) is above that number and is held like any later one;
  // B's (1) then delivers and (2) is released. No record.
  task automatic test_new_session_start_held();
    int cell_two, cell_one;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd2;
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    cell_two = next_cell;
    send_packet(0, S2, 2, 1, 10, 0, 1, 11);
    align_lines();
    cell_one = next_cell;
    send_packet(1, S2, 1, 1, 20, 0, 1, 12);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("new session held", cell_two, 1, 0, 1, 1, 0);
    want_packet("new session held", cell_one, 0, 0, 1, 0, 0);
    end_timed_test("first packet of a new session above its start number");
  endtask

  // COVERAGE ASKED BY THREE LINES
  // Each line holds an ended packet, then A, B and the recovery line start
  // copies in one cycle that overlap only their own line's held packet.
  // Every copy must take its covered prefix from the index: two DUP
  // verdicts, then two HELD ones. Fills on A then release all six in number
  // order with no record.
  task automatic test_cover_three_lines();
    int cell_a1, cell_b1, cell_r1, cell_a2, cell_b2, cell_r2, cell_fill;
    timed_test(2000, 2000);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 2, 0, 0, 2, 10);
    align_lines();
    cell_a1 = next_cell;
    send_packet(0, S1, 10, 4, 10, 0, 4, 20);
    cell_b1 = next_cell;
    send_packet(1, S1, 20, 4, 10, 0, 4, 21);
    cell_r1 = next_cell;
    send_packet(2, S1, 30, 4, 10, 0, 4, 22);
    align_lines();
    cell_a2 = next_cell;
    send_packet(0, S1, 12, 4, 10, 0, 4, 30);
    cell_b2 = next_cell;
    send_packet(1, S1, 22, 4, 10, 0, 4, 31);
    cell_r2 = next_cell;
    send_packet(2, S1, 32, 4, 10, 0, 4, 32);
    align_lines();
    cell_fill = next_cell;
    send_packet(0, S1, 3, 7, 10, 0, 7, 40);
    send_packet(0, S1, 16, 4, 30, 0, 4, 41);
    send_packet(0, S1, 26, 4, 30, 0, 4, 42);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet("cover three lines", cell_a1, 4, 0, 4, 1, 0);
    want_packet("cover three lines", cell_b1, 4, 0, 4, 1, 0);
    want_packet("cover three lines", cell_r1, 4, 0, 4, 1, 0);
    want_packet("cover three lines", cell_a2, 2, 2, 2, 1, 0);
    want_packet("cover three lines", cell_b2, 2, 2, 2, 1, 0);
    want_packet("cover three lines", cell_r2, 2, 2, 2, 1, 0);
    want_packet("cover three lines", cell_fill, 0, 0, 7, 0, 0);
    want_packet("cover three lines", cell_fill + 1, 0, 0, 4, 0, 0);
    want_packet("cover three lines", cell_fill + 2, 0, 0, 4, 0, 0);
    end_timed_test("coverage asked by three lines in one cycle");
  endtask

  // DECISION CASES
  // Expected values below are worked from the reorder rules by hand.

  // Expected is 10. A's 12-13 is held, B's copy of it is covered and takes an
  // entry, and A's 14-15 is held behind them. R fills 10-11, A's 12-13 is
  // released and B's copy passed. B's next packet 14-15 starts offset cycles
  // after R's packet, live at 14 or held below it, while the entry 14-15
  // carries both numbers, so its messages are DUP and its outcome has count
  // 0. The entry is released whole.
  task automatic test_dec_live_copy_behind_pass(int offset);
    string name;
    int cell_head, cell_copy, cell_next, cell_fill, cell_live;
    name = $sformatf("live copy behind a passed entry, offset %0d", offset);
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 9);
    send_packet(0, S1, 9, 1, 0, 0, 1, 10);
    align_lines();
    cell_head = next_cell;
    send_packet(0, S1, 12, 2, 4, 0, 2, 11);
    cell_copy = next_cell;
    send_packet(1, S1, 12, 2, 8, 0, 2, 12);
    cell_next = next_cell;
    send_packet(0, S1, 14, 2, 2, 0, 2, 13);
    align_lines();
    cell_fill = next_cell;
    send_packet(2, S1, 10, 2, 6, 0, 2, 14);
    cell_live = next_cell;
    send_packet(1, S1, 14, 2, 6 + offset, 0, 2, 15);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet(name, cell_head, 2, 0, 2, 1, 0);
    want_packet(name, cell_copy, 0, 0, 0, 0, 0);
    want_packet(name, cell_next, 2, 0, 2, 1, 0);
    want_packet(name, cell_fill, 0, 0, 2, 0, 0);
    want_packet(name, cell_live, 0, 0, 0, 0, 0);
    want_delivers(name, cell_live, 0);
    end_timed_test(name);
  endtask

  // A copy whose numbers an entry carries is freed with no DELIVER or HELD.
  function automatic void want_freed(string name, int pcell);
    if (!e2e_pkts.exists(pcell) || !e2e_pkts[pcell].out) fail($sformatf("%s: cell %0d has no outcome", name, pcell));
    else if (e2e_pkts[pcell].out_count != 0 || e2e_pkts[pcell].held_verdicts != 0 || e2e_pkts[pcell].count != 0)
      fail($sformatf("%s: cell %0d count %0d with %0d HELD and %0d DELIVER verdicts, expected none", name, pcell,
                     e2e_pkts[pcell].out_count, e2e_pkts[pcell].held_verdicts, e2e_pkts[pcell].count));
  endfunction

  // Expected is 10 and A's 12-15 is held, so 10-11 time out and expected
  // moves onto the entry. B's copy 12-13 starts near that timeout, held
  // below it or live at it, and the entry carries both numbers either way.
  task automatic test_dec_live_copy_at_timeout(int offset);
    string name;
    int cell_head, cell_copy;
    name = $sformatf("live copy at a timeout onto an entry, offset %0d", offset);
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 9);
    send_packet(0, S1, 9, 1, 0, 0, 1, 10);
    align_lines();
    cell_head = next_cell;
    send_packet(0, S1, 12, 4, 4, 0, 4, 11);
    cell_copy = next_cell;
    send_packet(1, S1, 12, 2, 360 + offset, 0, 2, 12);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_record(`ATK_RK_GAP, 10, 11, 0, 0);
    want_record(`ATK_RK_LOST, 10, 11, `ATK_LR_TIMEOUT, 0);
    want_packet(name, cell_head, 4, 0, 4, 1, 1);
    want_freed(name, cell_copy);
    end_timed_test(name);
  endtask

  // A packet whose END comes end_gap cycles after its last message.
  task automatic send_late_end(int line, session_t session, longint unsigned first, int count, int start_gap,
                               int end_gap, longint unsigned tq);
    ev_t ev;
    ev = make_event(`ATK_EV_PKT, FEED, line);
    ev[`ATK_EV_SESSION] = session;
    ev[`ATK_EV_SEQ] = first;
    ev[`ATK_EV_COUNT] = count[15:0];
    ev[`ATK_EV_CELL] = next_cell[9:0];
    ev[`ATK_EV_TQ] = tq[39:0];
    next_cell = (next_cell + 1) % 1024;
    add(line, start_gap, ev);
    for (int i = 0; i < count; i++) begin
      ev = make_event(`ATK_EV_MSG, FEED, line);
      ev[`ATK_EV_INDEX] = i[15:0];
      ev[`ATK_EV_TQ] = tq[39:0] + 40'(i * 8);
      add(line, 0, ev);
    end
    ev = make_event(`ATK_EV_END, FEED, line);
    ev[`ATK_EV_INDEX] = count[15:0];
    add(line, end_gap, ev);
  endtask

  // Expected is 10 and A's 15-17 is held. B fills 10-12 and A's 13-14 owns,
  // but its END comes late. The owner closes once E passes 14, so the head is
  // released while A's packet still arrives, and B's 18-20 that starts before
  // A's END is live and delivers.
  task automatic test_dec_release_beside_open_line();
    string name;
    int cell_head, cell_fill, cell_owner, cell_next;
    name = "release beside the owner's line before its END";
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd2;
    e2e_account(S1, 9);
    send_packet(0, S1, 9, 1, 0, 0, 1, 10);
    align_lines();
    cell_head = next_cell;
    send_packet(0, S1, 15, 3, 4, 0, 3, 11);
    cell_fill = next_cell;
    send_packet(1, S1, 10, 3, 12, 0, 3, 12);
    cell_owner = next_cell;
    send_late_end(0, S1, 13, 2, 7, 21, 13);
    cell_next = next_cell;
    send_packet(1, S1, 18, 3, 11, 0, 3, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet(name, cell_head, 3, 0, 3, 1, 0);
    want_packet(name, cell_fill, 0, 0, 3, 0, 0);
    want_packet(name, cell_owner, 0, 0, 2, 0, 0);
    want_packet(name, cell_next, 0, 0, 3, 0, 0);
    want_delivers(name, cell_next, 3);
    end_timed_test(name);
  endtask

  // Expected is 10. A's 20-21 is held and ends truncated after 20, and B's
  // copy starts offset cycles after A's packet, in the cycle of A's END among
  // them. B is covered up to 21 at most and the END lowers that to 20, so
  // B's 20 is DUP and its 21 HELD. R fills 10-19, then A's 20 and B's 21 are
  // released.
  task automatic test_dec_cover_lowered_at_start(int offset);
    string name;
    int cell_a, cell_b, cell_fill;
    name = $sformatf("cover lowered by an END in the copy's start cycle, offset %0d", offset);
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 9);
    send_packet(0, S1, 9, 1, 0, 0, 1, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 20, 2, 4, 0, 1, 11);
    cell_b = next_cell;
    send_packet(1, S1, 20, 2, 4 + offset, 2, 2, 12);
    align_lines();
    cell_fill = next_cell;
    send_packet(2, S1, 10, 10, 10, 0, 10, 13);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet(name, cell_a, 1, 0, 1, 1, 0);
    want_packet(name, cell_b, 1, 1, 1, 1, 0);
    want_packet(name, cell_fill, 0, 0, 10, 0, 0);
    end_timed_test(name);
  endtask

  // Expected is 10. A's 20-23 is held and complete, B's copy starts offset
  // cycles after it, in the cycle of A's END among them, and A's 17-19 is held
  // after both. B stays covered up to 23 when A's next packet ends, so all
  // four of its messages are DUP. R fills 10-16, then A's two packets are
  // released.
  task automatic test_dec_cover_kept_after_coverer_end(int offset);
    string name;
    int cell_a, cell_b, cell_below, cell_fill;
    name = $sformatf("cover kept after the coverer's END, offset %0d", offset);
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 9);
    send_packet(0, S1, 9, 1, 0, 0, 1, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 20, 4, 4, 0, 4, 11);
    cell_b = next_cell;
    send_packet(1, S1, 20, 4, 6 + offset, 3, 4, 12);
    cell_below = next_cell;
    send_packet(0, S1, 17, 3, 2, 1, 3, 13);
    align_lines();
    cell_fill = next_cell;
    send_packet(2, S1, 10, 7, 10, 0, 7, 14);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_packet(name, cell_a, 4, 0, 4, 1, 0);
    want_freed(name, cell_b);
    want_packet(name, cell_below, 3, 0, 3, 1, 0);
    want_packet(name, cell_fill, 0, 0, 7, 0, 0);
    end_timed_test(name);
  endtask

  // RELEASE, HOLES AND RECORDS
  // Expected values below are worked by hand from the reorder rules.
  function automatic void want_drop_counts(string name, longint unsigned first[$], int count[$],
                                           int line[$]);
    if (drop_records.size() != first.size())
      fail($sformatf("%s: %0d reorder-drop records, expected %0d", name, drop_records.size(), first.size()));
    for (int i = 0; i < drop_records.size() && i < first.size(); i++) begin
      if (drop_records[i].first != first[i] || drop_records[i].count != count[i] ||
          drop_records[i].line != line[i])
        fail($sformatf("%s: reorder-drop record %0d first %0d count %0d line %0d, expected %0d %0d %0d",
                       name, i, drop_records[i].first, drop_records[i].count, drop_records[i].line,
                       first[i], count[i], line[i]));
    end
    drop_records.delete();
  endfunction

  function automatic void want_counted(string name, int reorder, int late);
    if (dut_reorder != reorder || dut_late != late)
      fail($sformatf("%s: REORDER %0d LATE_RECOV %0d, expected %0d %0d", name, dut_reorder, dut_late,
                     reorder, late));
  endfunction

  // Window 1 with expected at 5. A, B and the recovery line start 7-10, 5-6
  // and 11 in one cycle. A's packet takes the only slot, so the recovery
  // packet finds the window full above a head that is still arriving and is
  // a reorder drop, although the head is still in the insert stage.
  task automatic test_window_full_same_cycle_head();
    int cell_a, cell_b, cell_r, cell_fill;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 7, 4, 10, 0, 4, 20);
    cell_b = next_cell;
    send_packet(1, S1, 5, 2, 10, 0, 2, 21);
    cell_r = next_cell;
    send_packet(2, S1, 11, 1, 10, 0, 1, 22);
    align_lines();
    cell_fill = next_cell;
    send_packet(1, S1, 11, 1, 30, 0, 1, 30);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_drop_counts("window full above a same-cycle head", '{64'd11}, '{1}, '{2});
    want_counted("window full above a same-cycle head", 1, 0);
    want_packet("window full above a same-cycle head", cell_a, 4, 0, 4, 1, 0);
    want_packet("window full above a same-cycle head", cell_b, 0, 0, 2, 0, 0);
    want_packet("window full above a same-cycle head", cell_r, 0, 0, 0, 0, 0);
    want_packet("window full above a same-cycle head", cell_fill, 0, 0, 1, 0, 0);
    end_timed_test("window full above a head started in the same cycle");
  endtask

  // Window 2 holds 8 and 11, both ended, with expected at 5. The recovery
  // line delivers 5-7, and B starts 9 in the cycle of its message 6. B is
  // above the head 8 and the owner is open, so it is a reorder drop, which
  // must hold although expected moves in that cycle. 9-10 then times out.
  task automatic test_window_full_start_on_delivery();
    int cell_8, cell_11, cell_r, cell_b;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd2;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    cell_8 = next_cell;
    send_packet(0, S1, 8, 1, 2, 0, 1, 11);
    cell_11 = next_cell;
    send_packet(0, S1, 11, 1, 2, 0, 1, 12);
    align_lines();
    cell_r = next_cell;
    send_packet(2, S1, 5, 3, 10, 3, 3, 20);
    cell_b = next_cell;
    send_packet(1, S1, 9, 1, 15, 0, 1, 21);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 9, 10, 0, 0);
    want_record(`ATK_RK_LOST, 9, 10, `ATK_LR_TIMEOUT, 0);
    want_drop_counts("start on a delivery", '{64'd9}, '{1}, '{1});
    want_counted("start on a delivery", 1, 0);
    want_packet("start on a delivery", cell_r, 0, 0, 3, 0, 0);
    want_packet("start on a delivery", cell_8, 1, 0, 1, 1, 0);
    want_packet("start on a delivery", cell_b, 0, 0, 0, 0, 0);
    want_packet("start on a delivery", cell_11, 1, 0, 1, 1, 1);
    end_timed_test("window full at a start in the cycle of a delivery");
  endtask

  // A recovery packet that carries expected at its start is live, even when
  // A delivers each of its numbers first, and is not a late recovery. The
  // next one lies wholly below expected at its start and is late.
  task automatic test_late_recovery_at_start();
    int cell_a, cell_live, cell_late;
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 1, 0, 0, 1, 10);
    align_lines();
    cell_a = next_cell;
    send_packet(0, S1, 2, 4, 10, 1, 4, 20);
    cell_live = next_cell;
    send_packet(2, S1, 2, 4, 11, 3, 4, 21);
    cell_late = next_cell;
    send_packet(2, S1, 3, 2, 30, 0, 2, 22);
    for (int l = 0; l < LINES; l++) idle_line(l, 100);
    run_queues(20);
    want_counted("late recovery at its start", 0, 1);
    want_packet("late recovery at its start", cell_a, 0, 0, 4, 0, 0);
    want_packet("late recovery at its start", cell_live, 0, 0, 0, 0, 0);
    want_packet("late recovery at its start", cell_late, 0, 0, 0, 0, 0);
    end_timed_test("late recovery judged at its start");
  endtask

  // Window 1 holds 12-18 on the recovery line, ended, with expected at 5. A
  // owns from 5, and B starts 9-11 below the head while A is open. With the
  // window full and an owner open, B is a reorder drop. 9-11 then times out
  // and the head is released.
  task automatic test_window_full_owner_open();
    int cell_head, cell_owner, cell_drop;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_head = next_cell;
    send_packet(2, S1, 12, 7, 2, 0, 7, 11);
    align_lines();
    cell_owner = next_cell;
    send_packet(0, S1, 5, 4, 10, 3, 4, 20);
    cell_drop = next_cell;
    send_packet(1, S1, 9, 3, 15, 0, 3, 21);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 9, 11, 0, 0);
    want_record(`ATK_RK_LOST, 9, 11, `ATK_LR_TIMEOUT, 0);
    want_drop_counts("window full, owner open", '{64'd9}, '{3}, '{1});
    want_counted("window full, owner open", 1, 0);
    want_packet("window full, owner open", cell_owner, 0, 0, 4, 0, 0);
    want_packet("window full, owner open", cell_drop, 0, 0, 0, 0, 0);
    want_packet("window full, owner open", cell_head, 7, 0, 7, 1, 1);
    end_timed_test("window full below the head with an owner open");
  endtask

  // Window 1 holds 10-13 on the recovery line, with expected at 5. A starts
  // 15 in the cycle of the head's END, so the head counts as ended: 5-9 is
  // declared lost with the window reason, the head is released and A takes
  // its slot. 14 then times out and A is released.
  task automatic test_window_full_head_ends();
    int cell_head, cell_a;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_head = next_cell;
    send_packet(2, S1, 10, 4, 10, 0, 4, 20);
    cell_a = next_cell;
    send_packet(0, S1, 15, 1, 15, 0, 1, 21);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 9, 0, 0);
    want_record(`ATK_RK_LOST, 5, 9, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 14, 14, 0, 0);
    want_record(`ATK_RK_LOST, 14, 14, `ATK_LR_TIMEOUT, 0);
    if (drop_records.size() != 0)
      fail($sformatf("head ends with the start: %0d reorder-drop records, expected none", drop_records.size()));
    want_counted("head ends with the start", 0, 0);
    want_packet("head ends with the start", cell_head, 4, 0, 4, 1, 1);
    want_packet("head ends with the start", cell_a, 1, 0, 1, 1, 1);
    end_timed_test("window full above a head that ends in the same cycle");
  endtask

  // Window 1 holds 20-21 with expected at 5. A owns 5-7 with slow messages,
  // and B's copy 5-10 passes the owner at 8 while A is still open. With the
  // window full B is dropped from 8, and its reorder-drop record gives 8 and
  // the rest of its count, 3. 8-19 then times out.
  task automatic test_drop_part_way();
    int cell_owner, cell_copy;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    send_packet(2, S1, 20, 2, 2, 0, 2, 11);
    align_lines();
    cell_owner = next_cell;
    send_packet(0, S1, 5, 3, 10, 6, 3, 20);
    cell_copy = next_cell;
    send_packet(1, S1, 5, 6, 13, 0, 6, 21);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 8, 19, 0, 0);
    want_record(`ATK_RK_LOST, 8, 19, `ATK_LR_TIMEOUT, 0);
    want_drop_counts("dropped part-way", '{64'd8}, '{3}, '{1});
    want_counted("dropped part-way", 1, 0);
    want_packet("dropped part-way", cell_owner, 0, 0, 3, 0, 0);
    want_packet("dropped part-way", cell_copy, 0, 0, 0, 0, 0);
    end_timed_test("copy dropped part-way past the owner");
  endtask

  // Window 2 holds 10-14 and 20-24 with expected at 5. B's 10-19 is covered
  // by the entry 10-14 at its first number, so it is not held: 10-14 get DUP
  // and 15-19 DROP, with one reorder-drop record naming 15 and 5 messages.
  task automatic test_drop_covered_window_full();
    int cell_copy;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd2;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_packet(0, S1, 10, 5, 2, 0, 5, 11);
    send_packet(0, S1, 20, 5, 2, 0, 5, 12);
    align_lines();
    cell_copy = next_cell;
    send_packet(1, S1, 10, 10, 4, 0, 10, 20);
    align_lines();
    send_packet(2, S1, 5, 5, 20, 0, 5, 30);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 15, 19, 0, 0);
    want_record(`ATK_RK_LOST, 15, 19, `ATK_LR_TIMEOUT, 0);
    want_drop_counts("covered with the window full", '{64'd15}, '{5}, '{1});
    want_counted("covered with the window full", 1, 0);
    want_packet("covered with the window full", cell_copy, 0, 0, 0, 0, 0);
    end_timed_test("covered copy with the window full");
  endtask

  // Expected is 5 and 10 is held, so the gap record for 5-9 is sent. 7 is
  // then held below the head, and the hole times out as 5-6. 7 is released
  // and 8-9 keeps the reported state and the age of 10, so it gets only its
  // lost record, at once.
  task automatic test_gap_past_new_head();
    timed_test(REORDER_NS, RECOVER_NS);
    e2e_account(S1, 1);
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    send_packet(0, S1, 10, 1, 2, 0, 1, 11);
    align_lines();
    send_packet(1, S1, 7, 1, 200, 0, 1, 12);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 9, 0, 0);
    want_record(`ATK_RK_LOST, 5, 6, `ATK_LR_TIMEOUT, 0);
    want_record(`ATK_RK_LOST, 8, 9, `ATK_LR_TIMEOUT, 0);
    end_timed_test("gap record past a later head");
  endtask

  // Session S1 holds 1010, 1020 and so on up to 1150 with expected at 1001,
  // so its flush declares fifteen holes. S2's 10 starts the change and S2's 5
  // arrives 40 cycles later, both during the flush. Once S2 starts at 1 the
  // hole 1-4 ages from the arrival of 10, the earliest above it, and not from
  // its head 5. After 5 is released, 6-9 has the same age.
  task automatic test_flush_held_age();
    longint unsigned t1;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd16;
    e2e_account(S1, 1000);
    pkt_now.delete();
    send_packet(0, S1, 1000, 1, 0, 0, 1, 10);
    for (int k = 1; k <= 15; k++) send_packet(0, S1, 64'(1000 + k * 10), 1, 2, 0, 1, 64'(10 + k));
    align_lines();
    send_packet(1, S2, 10, 1, 2, 0, 1, 30);
    send_packet(1, S2, 5, 1, 40, 0, 1, 31);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    t1 = pkt_now[16];
    for (int k = 0; k < 15; k++) begin
      want_record(`ATK_RK_GAP, 64'(1001 + k * 10), 64'(1009 + k * 10), 0, 0);
      want_record(`ATK_RK_LOST, 64'(1001 + k * 10), 64'(1009 + k * 10), `ATK_LR_SESSION, 0);
    end
    want_record(`ATK_RK_GAP, 1, 4, 0, t1 + REORDER_NS * NS);
    want_record(`ATK_RK_LOST, 1, 4, `ATK_LR_TIMEOUT, t1 + (REORDER_NS + RECOVER_NS) * NS);
    want_record(`ATK_RK_GAP, 6, 9, 0, t1 + (REORDER_NS + RECOVER_NS) * NS);
    want_record(`ATK_RK_LOST, 6, 9, `ATK_LR_TIMEOUT, t1 + (REORDER_NS + RECOVER_NS) * NS);
    end_timed_test("age of packets held during a session flush");
  endtask

  // Window 1 holds 9, which ends truncated before its first message, with
  // expected at 5. The recovery line starts 13-16 above that empty head: 5-8
  // is declared lost with the window reason, the head is passed and 13-16
  // takes the slot. 9-12 then ages from 13-16 and times out.
  task automatic test_window_full_empty_head();
    int cell_empty, cell_r;
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd1;
    e2e_account(S1, 1);
    drop_records.delete();
    send_packet(0, S1, 1, 4, 0, 0, 4, 10);
    align_lines();
    cell_empty = next_cell;
    send_packet(0, S1, 9, 1, 2, 0, 0, 20);
    align_lines();
    cell_r = next_cell;
    send_packet(2, S1, 13, 4, 17, 2, 4, 21);
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 5, 8, 0, 0);
    want_record(`ATK_RK_LOST, 5, 8, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 9, 12, 0, 0);
    want_record(`ATK_RK_LOST, 9, 12, `ATK_LR_TIMEOUT, 0);
    want_counted("empty head", 0, 0);
    want_packet("empty head", cell_empty, 0, 0, 0, 0, 1);
    want_packet("empty head", cell_r, 4, 0, 4, 1, 1);
    end_timed_test("window full above an empty head");
  endtask

  // A packet of session S1 that ends before its first message.
  task automatic send_empty(int line, longint unsigned first, int count, int start_gap, int end_gap,
                            longint unsigned tq);
    ev_t ev;
    ev = make_event(`ATK_EV_PKT, FEED, line);
    ev[`ATK_EV_SESSION] = S1;
    ev[`ATK_EV_SEQ] = first;
    ev[`ATK_EV_COUNT] = count[15:0];
    ev[`ATK_EV_CELL] = next_cell[9:0];
    ev[`ATK_EV_TQ] = tq[39:0];
    next_cell = (next_cell + 1) % 1024;
    add(line, start_gap, ev);
    ev = make_event(`ATK_EV_END, FEED, line);
    ev[`ATK_EV_TRUNC] = 1'b1;
    add(line, end_gap, ev);
  endtask

  function automatic void want_run(string name, int pcell, int held_verdicts, int first, int count);
    if (!e2e_pkts.exists(pcell) || !e2e_pkts[pcell].out) begin
      fail($sformatf("%s: cell %0d has no outcome", name, pcell));
      return;
    end
    if (e2e_pkts[pcell].held_verdicts != held_verdicts || e2e_pkts[pcell].out_count != count ||
        (count != 0 && (e2e_pkts[pcell].out_first != first || !e2e_pkts[pcell].out_held)))
      fail($sformatf("%s: cell %0d HELD %0d first %0d count %0d held %0d, expected %0d %0d %0d", name,
                     pcell, e2e_pkts[pcell].held_verdicts, e2e_pkts[pcell].out_first,
                     e2e_pkts[pcell].out_count, e2e_pkts[pcell].out_held, held_verdicts, first, count));
  endfunction

  // Window 4 and expected 18 from A's first packet, which ends with no
  // message. B's 20 and 19, the recovery line's 25 and A's 29 are held and
  // end empty, and the recovery line's 23 is a reorder drop above the arriving
  // head 19 and ends after one message. A's 30, B's 31 and the recovery line's 27 then each find the
  // window full above an ended empty head: 18, 19 and 20-24 are declared lost
  // with the window reason, and 19, 20 and 25 are released with nothing. 25-26
  // and, once 29 is passed, 29 time out, then 27-28, 30 and 31 are released.
  task automatic test_window_full_empty_entries();
    string name;
    int cell_a18, cell_b20, cell_r25, cell_a29, cell_b19, cell_r23, cell_a30, cell_b31, cell_r27;
    name = "window full above entries that end empty";
    timed_test(REORDER_NS, RECOVER_NS);
    cfg_feed[`ATK_FT_WINDOW] = 7'd4;
    e2e_account(S1, 18);
    drop_records.delete();
    cell_a18 = next_cell;
    send_empty(0, 18, 1, 2, 0, 10);
    cell_b20 = next_cell;
    send_empty(1, 20, 1, 4, 0, 11);
    cell_r25 = next_cell;
    send_empty(2, 25, 1, 4, 1, 12);
    cell_a29 = next_cell;
    send_empty(0, 29, 1, 1, 2, 13);
    cell_b19 = next_cell;
    send_empty(1, 19, 2, 1, 0, 14);
    cell_r23 = next_cell;
    send_packet(2, S1, 23, 2, 0, 0, 1, 15);
    line_queue[2][line_queue[2].size()-2].gap = 1;
    cell_a30 = next_cell;
    send_packet(0, S1, 30, 1, 0, 0, 1, 16);
    cell_b31 = next_cell;
    send_packet(1, S1, 31, 1, 1, 0, 1, 17);
    cell_r27 = next_cell;
    send_packet(2, S1, 27, 2, 0, 0, 2, 18);
    // the last three packets send their messages late
    line_queue[0][line_queue[0].size()-2].gap = 5;
    line_queue[1][line_queue[1].size()-2].gap = 1;
    line_queue[2][line_queue[2].size()-3].gap = 5;
    for (int l = 0; l < LINES; l++) idle_line(l, 700);
    run_queues(20);
    want_record(`ATK_RK_GAP, 18, 18, 0, 0);
    want_record(`ATK_RK_LOST, 18, 18, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 19, 19, 0, 0);
    want_record(`ATK_RK_LOST, 19, 19, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 20, 24, 0, 0);
    want_record(`ATK_RK_LOST, 20, 24, `ATK_LR_WINDOW, 0);
    want_record(`ATK_RK_GAP, 25, 26, 0, 0);
    want_record(`ATK_RK_LOST, 25, 26, `ATK_LR_TIMEOUT, 0);
    want_record(`ATK_RK_GAP, 29, 29, 0, 0);
    want_record(`ATK_RK_LOST, 29, 29, `ATK_LR_TIMEOUT, 0);
    want_drop_counts(name, '{64'd23}, '{2}, '{2});
    want_counted(name, 1, 0);
    want_run(name, cell_a18, 0, 0, 0);
    want_run(name, cell_b20, 0, 0, 0);
    want_run(name, cell_r25, 0, 0, 0);
    want_run(name, cell_a29, 0, 0, 0);
    want_run(name, cell_b19, 0, 0, 0);
    want_run(name, cell_r23, 0, 0, 0);
    want_run(name, cell_a30, 1, 0, 1);
    want_run(name, cell_b31, 1, 0, 1);
    want_run(name, cell_r27, 2, 0, 2);
    end_timed_test(name);
  endtask

  // WATCHDOG
  initial begin
    wait (cycle >= MAX_CYCLES);
    $display("FAIL");
    $fatal(1, "watchdog: %0d cycles", cycle);
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = (seed == 0) ? 32'h1 : seed;
    trace = $test$plusargs("trace");
    $display("seed %0d", seed);
    now_ts = 64'h0000_1000_0000_0000;
    cfg_feed = feed_entry(1'b1);
    s_ev_valid = '0;
    s_ev_data = '0;
    m_po_ready = 1'b1;

    test_single_line();
    test_zero_skew();
    test_holes();
    test_heartbeat();
    test_truncation();
    test_new_session_start();
    test_previous_session();
    test_session_flush();
    test_recovery();
    test_same_cycle();
    test_first_session_in_flight();
    test_random(300, 4, 6, 100);
    test_random(300, 2, 20, 70);
    test_random(200, 12, 40, 90);
    test_random(400, 3, 3, 100);
    test_timeout_idle();
    test_timeout_filled();
    test_timeout_fill_after_gap();
    test_timeout_fill_before_gap();
    test_timeout_window_jump();
    test_timeout_window_after_gap();
    test_timeout_heartbeat_extends();
    test_timeout_live_copy();
    test_timeout_no_window();
    test_timeout_session_change();
    test_timeout_recovery_only();
    test_random_timeouts(300, 4, 6, 0);
    test_feed_disable();
    test_random_timeouts(200, 8, 30, 1);
    test_random_timeouts(200, 3, 10, 2);
    test_random_timeouts(200, 6, 20, 64);
    test_held_window_one();
    test_held_same_cycle();
    test_held_straddle();
    test_held_straddle_release();
    test_held_truncated_coverer();
    test_held_live_past_head();
    test_held_window_full_covered();
    test_held_same_cycle_owner();
    test_drop_meets_split_hole();
    test_hole_age_earliest();
    test_release_every_cycle();
    test_session_flush_two_holes();
    test_release_full_window();
    test_session_fault();
    test_new_session_start_held();
    test_cover_three_lines();
    for (int offset = 0; offset < 10; offset++) test_dec_live_copy_behind_pass(offset);
    for (int offset = 0; offset < 60; offset++) test_dec_live_copy_at_timeout(offset);
    test_dec_release_beside_open_line();
    for (int offset = 0; offset < 5; offset++) test_dec_cover_lowered_at_start(offset);
    for (int offset = 0; offset < 5; offset++) test_dec_cover_kept_after_coverer_end(offset);

    // release, holes and records
    test_window_full_same_cycle_head();
    test_window_full_start_on_delivery();
    test_late_recovery_at_start();
    test_window_full_owner_open();
    test_window_full_head_ends();
    test_drop_part_way();
    test_drop_covered_window_full();
    test_gap_past_new_head();
    test_flush_held_age();
    test_window_full_empty_head();
    test_window_full_empty_entries();

    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
