// Directed cases of the sequencer, each worked by hand from the first-arrival rules.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb;

  localparam int NUM_PORTS = 8;
  localparam int FEED = 3;
  localparam int SEQ_W = 64;
  localparam int EV_W = `ATK_EV_W;
  localparam longint TICK = 64'd170394;  // 2.6 ns in Q48.16

  `include "tb_atk_seq_harness.svh"

  // SCHEDULED EVENTS
  typedef struct {
    longint cycle;
    int port;
    logic [EV_W-1:0] data;
  } event_t;

  event_t schedule[$];
  logic [NUM_PORTS*EV_W-1:0] idle_data = '0;  // on the buses while valid is low
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  function automatic logic [EV_W-1:0] base_event(int line, logic [1:0] kind);
    logic [EV_W-1:0] data = '0;
    data[`ATK_EV_KIND] = kind;
    data[`ATK_EV_FEED] = FEED[4:0];
    data[`ATK_EV_LINE] = line[1:0];
    return data;
  endfunction

  function automatic void add(longint at, int line, logic [EV_W-1:0] data);
    event_t item;
    item.cycle = at;
    item.port  = line;
    item.data  = data;
    schedule.push_back(item);
  endfunction

  // A packet on a line: PKT at start, message k at start + lead + k * gap,
  // END a cycle after the last message. A truncated packet ends after valid
  // messages. Returns the cycle of its END.
  function automatic longint packet(int line, longint start, longint first, int count, int gap,
                                    int cell_id, int valid = -1, logic [79:0] session = 80'h1,
                                    int lead = 1);
    logic [EV_W-1:0] data;
    int sent = (valid < 0) ? count : valid;
    longint at = start;
    data = base_event(line, `ATK_EV_PKT);
    data[`ATK_EV_CELL] = cell_id[9:0];
    data[`ATK_EV_TQ] = 40'(start * 10);
    data[`ATK_EV_COUNT] = count[15:0];
    data[`ATK_EV_SEQ] = first;
    data[`ATK_EV_SESSION] = session;
    add(start, line, data);
    for (int k = 0; k < sent; k++) begin
      at = start + lead + k * gap;
      data = base_event(line, `ATK_EV_MSG);
      data[`ATK_EV_INDEX] = k[15:0];
      data[`ATK_EV_TQ] = 40'(at * 10);
      add(at, line, data);
    end
    at = at + 1;
    data = base_event(line, `ATK_EV_END);
    data[`ATK_EV_INDEX] = sent[15:0];
    data[`ATK_EV_TRUNC] = sent != count;
    add(at, line, data);
    return at;
  endfunction

  function automatic void heartbeat(int line, longint at, longint number,
                                    logic [79:0] session = 80'h1);
    logic [EV_W-1:0] data = base_event(line, `ATK_EV_PKT);
    data[`ATK_EV_HEARTBEAT] = 1'b1;
    data[`ATK_EV_TQ] = 40'(at * 10);
    data[`ATK_EV_SEQ] = number;
    data[`ATK_EV_SESSION] = session;
    add(at, line, data);
  endfunction

  // CONFIGURATION
  task automatic configure(int window, int reorder_ns, int recover_ns, longint start_seq = 1,
                           int drain_ns = 0, int silence_ns = 1000000);
    cfg_feed = '0;
    cfg_feed[`ATK_FT_ENABLE] = 1'b1;
    cfg_feed[`ATK_FT_LINE_EN] = 3'b111;
    cfg_feed[`ATK_FT_PORT_A] = 3'd0;
    cfg_feed[`ATK_FT_PORT_B] = 3'd1;
    cfg_feed[`ATK_FT_PORT_R] = 3'd2;
    cfg_feed[`ATK_FT_WINDOW] = window[6:0];
    cfg_feed[`ATK_FT_START_SEQ] = start_seq;
    cfg_feed[`ATK_FT_REORDER_TO] = reorder_ns;
    cfg_feed[`ATK_FT_RECOVER_TO] = recover_ns;
    cfg_feed[`ATK_FT_SILENCE_TO] = silence_ns;
    cfg_feed[`ATK_FT_DRAIN_TO] = drain_ns;
  endtask

  // DRIVER AND MONITORS
  string verdicts[3];
  logic [`ATK_PO_W-1:0] outcomes[$];
  longint outcome_cycles[$];  // cycle in which each outcome was taken
  logic [255:0] records[$];
  longint record_cycles[$];  // cycle in which each record was taken
  logic [`ATK_SK_W-1:0] skews[$];
  int pulses = 0;
  int session_pulses = 0;
  int stale_pulses = 0;
  bit passing_seen[longint];  // passing by cycle
  longint last_take = -1;  // cycle of the last outcome taken

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    now_ts <= now_ts + TICK;
    for (int line = 0; line < 3; line++) begin
      if (m_vd_valid[line]) begin
        case (m_vd_data[line*2+:2])
          `ATK_VD_DELIVER: verdicts[line] = {verdicts[line], "D"};
          `ATK_VD_HELD: verdicts[line] = {verdicts[line], "H"};
          `ATK_VD_DUP: verdicts[line] = {verdicts[line], "u"};
          default: verdicts[line] = {verdicts[line], "x"};
        endcase
      end
    end
    if (m_po_valid && m_po_ready) begin
      outcomes.push_back(m_po_data);
      outcome_cycles.push_back(cycle);
    end
    if (m_rec_valid && m_rec_ready) begin
      records.push_back(m_rec_data);
      record_cycles.push_back(cycle);
    end
    if (m_sk_valid) skews.push_back(m_sk_data);
    if (cnt_feed != '0) pulses++;
    if (cnt_feed[`ATK_CF_SESSIONS]) session_pulses++;
    if (cnt_feed[`ATK_CF_STALE]) stale_pulses++;
    passing_seen[cycle] = passing;
    if (m_po_valid && m_po_ready) last_take = cycle;
  end

  always @(negedge clk) begin
    s_ev_valid = '0;
    s_ev_data  = idle_data;
    foreach (schedule[i]) begin
      if (schedule[i].cycle == cycle) begin
        s_ev_valid[schedule[i].port] = 1'b1;
        s_ev_data[schedule[i].port*EV_W+:EV_W] = schedule[i].data;
      end
    end
  end

  task automatic start_case(string name, int reset_cycles = 4);
    foreach (outcomes[i])
      $display(
          "  outcome cell %0d first %0d count %0d at cycle %0d",
          outcomes[i][`ATK_PO_CELL],
          outcomes[i][`ATK_PO_FIRST],
          outcomes[i][`ATK_PO_COUNT],
          outcome_cycles[i]
      );
    foreach (records[i])
      $display(
          "  record kind %0d %0d..%0d line %0d tq %0d at cycle %0d",
          records[i][`ATK_REC_KIND],
          records[i][`ATK_REC_SEQ_FIRST],
          records[i][`ATK_REC_SEQ_LAST],
          records[i][`ATK_REC_FEED2],
          records[i][`ATK_REC_TQ_EVENT],
          record_cycles[i]
      );
    $display("case %s", name);
    schedule.delete();
    outcomes.delete();
    outcome_cycles.delete();
    records.delete();
    record_cycles.delete();
    skews.delete();
    foreach (verdicts[i]) verdicts[i] = "";
    pulses = 0;
    session_pulses = 0;
    stale_pulses = 0;
    @(negedge clk);
    rst = 1'b1;
    repeat (reset_cycles) @(negedge clk);
    rst = 1'b0;
    @(posedge clk);
    cycle = 0;
  endtask

  task automatic run_until(longint last);
    while (cycle < last) @(posedge clk);
  endtask

  // CHECKS
  task automatic expect_verdicts(int line, string expected);
    checks++;
    if (verdicts[line] != expected) begin
      errors++;
      $display("FAIL line %0d verdicts %s, expected %s", line, verdicts[line], expected);
    end
  endtask

  // index of a cell's outcome, or -1 and an error when it has none
  function automatic int outcome_of(int cell_id);
    int found = -1;
    foreach (outcomes[i]) if (outcomes[i][`ATK_PO_CELL] == cell_id[9:0]) found = i;
    if (found < 0) begin
      errors++;
      $display("FAIL outcome of cell %0d missing", cell_id);
    end
    return found;
  endfunction

  // outcome of a cell: first index, count, held, gap; runs leave in stream
  // order, which the bound checker tests
  task automatic expect_outcome(int cell_id, int first, int count, bit held = 0, bit gap = 0);
    int found;
    checks++;
    found = outcome_of(cell_id);
    if (found >= 0 && (outcomes[found][`ATK_PO_FIRST] != first[15:0] ||
                 outcomes[found][`ATK_PO_COUNT] != count[15:0] ||
                 (count != 0 && outcomes[found][`ATK_PO_HELD] != held) ||
                 outcomes[found][`ATK_PO_GAP] != gap)) begin
      errors++;
      $display(
          "FAIL outcome of cell %0d first %0d count %0d held %0d gap %0d, expected %0d %0d %0d %0d",
          cell_id, outcomes[found][`ATK_PO_FIRST], outcomes[found][`ATK_PO_COUNT],
          outcomes[found][`ATK_PO_HELD], outcomes[found][`ATK_PO_GAP], first, count, held, gap);
    end
  endtask

  // ATK_PO_HELD alone, which expect_outcome leaves out at count 0
  task automatic expect_outcome_held(int cell_id, bit held);
    int found;
    checks++;
    found = outcome_of(cell_id);
    if (found >= 0 && outcomes[found][`ATK_PO_HELD] != held) begin
      errors++;
      $display("FAIL outcome of cell %0d held %0d, expected %0d", cell_id, outcomes[found][`ATK_PO_HELD], held);
    end
  endtask

  // An END of port cycle e is decided in e + 6 at the earliest, and no outcome of its packet is made
  // before that decision.
  task automatic expect_outcome_after_end(int cell_id, longint end_cycle);
    int found;
    checks++;
    found = outcome_of(cell_id);
    if (found >= 0 && outcome_cycles[found] < end_cycle + 6) begin
      errors++;
      $display("FAIL outcome of cell %0d taken in cycle %0d, before the decision of its END of cycle %0d",
               cell_id, outcome_cycles[found], end_cycle);
    end
  endtask

  task automatic expect_outcome_count(int total);
    checks++;
    if (outcomes.size() != total) begin
      errors++;
      $display("FAIL %0d outcomes, expected %0d", outcomes.size(), total);
    end
  endtask

  // cells of the outcomes with a count above 0, in the order they left
  task automatic expect_stream(int cells[$]);
    int streamed[$];
    string got = "";
    string want = "";
    checks++;
    foreach (outcomes[i]) if (outcomes[i][`ATK_PO_COUNT] != 0) streamed.push_back(int'(outcomes[i][`ATK_PO_CELL]));
    foreach (streamed[i]) got = {got, $sformatf(" %0d", streamed[i])};
    foreach (cells[i]) want = {want, $sformatf(" %0d", cells[i])};
    if (got != want) begin
      errors++;
      $display("FAIL stream of cells%s, expected%s", got, want);
    end
  endtask

  task automatic expect_record(int index, logic [7:0] kind, longint first, longint last,
                               logic [2:0] reason = 3'd0);
    checks++;
    if (index >= records.size()) begin
      errors++;
      $display("FAIL record %0d missing", index);
    end else if (records[index][`ATK_REC_KIND] != kind ||
                 records[index][`ATK_REC_SEQ_FIRST] != first ||
                 (kind != `ATK_RK_REORDER && records[index][`ATK_REC_SEQ_LAST] != last) ||
                 (kind == `ATK_RK_LOST && records[index][`ATK_RF_LOST_REASON] != reason)) begin
      errors++;
      $display("FAIL record %0d kind %0d %0d..%0d reason %0d, expected %0d %0d..%0d %0d", index,
               records[index][`ATK_REC_KIND], records[index][`ATK_REC_SEQ_FIRST],
               records[index][`ATK_REC_SEQ_LAST], records[index][`ATK_RF_LOST_REASON], kind, first,
               last, reason);
    end
  endtask

  // line and packet time of the item that revealed the record's hole
  task automatic expect_record_source(int index, int line, longint tq);
    checks++;
    if (index >= records.size()) begin
      errors++;
      $display("FAIL record %0d missing", index);
    end else if (records[index][`ATK_REC_FEED2] != line[7:0] || records[index][`ATK_REC_TQ_EVENT] != 40'(tq)) begin
      errors++;
      $display("FAIL record %0d names line %0d tq %0d, expected line %0d tq %0d", index,
               records[index][`ATK_REC_FEED2], records[index][`ATK_REC_TQ_EVENT], line, tq);
    end
  endtask

  // A hole's age runs from the event time of its revealing start, now_tq of the cycle after the PKT, and a
  // due record leaves within 24 cycles. One more cycle is allowed for the monitor's count.
  function automatic longint due_cycles(int ns);
    return (longint'(ns) * 4 * 16384 + TICK - 1) / TICK;
  endfunction

  task automatic expect_record_due(int index, longint start, int ns);
    longint earliest = start + 1 + due_cycles(ns);
    checks++;
    if (index >= records.size()) begin
      errors++;
      $display("FAIL record %0d missing", index);
    end else if (record_cycles[index] < earliest || record_cycles[index] > earliest + 25) begin
      errors++;
      $display("FAIL record %0d taken in cycle %0d, due from cycle %0d", index, record_cycles[index], earliest);
    end
  endtask

  task automatic expect_record_count(int total);
    checks++;
    if (records.size() != total) begin
      errors++;
      $display("FAIL %0d records, expected %0d", records.size(), total);
    end
  endtask

  // nothing at all since the reset
  task automatic expect_quiet();
    checks++;
    if (verdicts[0] != "" || verdicts[1] != "" || verdicts[2] != "" || outcomes.size() != 0 ||
        records.size() != 0 || skews.size() != 0 || pulses != 0) begin
      errors++;
      $display("FAIL after reset: verdicts %s/%s/%s, %0d outcomes, %0d records, %0d skews, %0d pulses",
               verdicts[0], verdicts[1], verdicts[2], outcomes.size(), records.size(), skews.size(),
               pulses);
    end
  endtask

  task automatic expect_session_counts(int changes, int stale);
    checks++;
    if (session_pulses != changes || stale_pulses != stale) begin
      errors++;
      $display("FAIL %0d session changes and %0d stale events, expected %0d and %0d", session_pulses,
               stale_pulses, changes, stale);
    end
  endtask

  task automatic expect_skew_count(int total);
    checks++;
    if (skews.size() != total) begin
      errors++;
      $display("FAIL %0d skew samples, expected %0d", skews.size(), total);
    end
  endtask

  function automatic string repeat_text(string text, int times);
    string result = "";
    repeat (times) result = {result, text};
    return result;
  endfunction

  // CASES
  initial begin
    longint done;
    longint ends[4];
    longint disable_at;
    int passing_wrong;
    s_ev_valid = '0;
    s_ev_data = '0;
    m_po_ready = 1'b1;
    now_ts = 64'd1 << 32;
    configure(4, 1000, 1000);

    // A packet at E, with B's copy a cycle behind: A joins, B duplicates.
    start_case("copy_behind");
    done = packet(0, 2, 100, 4, 1, 11);
    done = packet(1, 3, 100, 4, 1, 12);
    run_until(done + 40);
    expect_verdicts(0, "DDDD");
    expect_verdicts(1, "uuuu");
    expect_outcome(11, 0, 4);
    expect_outcome(12, 0, 0);
    expect_outcome_count(2);
    expect_record_count(0);

    // B overtakes A inside a packet: A's messages come every fourth cycle.
    start_case("b_overtakes_a");
    done = packet(0, 2, 100, 6, 4, 21);
    void'(packet(1, 4, 100, 6, 1, 22));
    run_until(done + 40);
    expect_verdicts(0, "Duuuuu");
    expect_verdicts(1, "uDDDDD");
    expect_outcome(21, 0, 6);
    expect_outcome(22, 0, 0);
    expect_outcome_count(2);

    // A held packet, released once the number below it arrives.
    start_case("held_released");
    void'(packet(0, 2, 100, 2, 1, 31));
    void'(packet(0, 12, 104, 2, 1, 32));
    done = packet(1, 24, 102, 2, 1, 33);
    run_until(done + 40);
    expect_verdicts(0, "DDHH");
    expect_verdicts(1, "DD");
    expect_outcome(31, 0, 2);
    expect_outcome(33, 0, 2);
    expect_outcome(32, 0, 2, 1);
    expect_outcome_count(3);
    expect_record_count(0);

    // A hole reported by a gap record and declared lost at the timeouts.
    start_case("hole_timeouts");
    configure(4, 100, 100);
    void'(packet(0, 2, 100, 2, 1, 41));
    done = packet(0, 12, 104, 2, 1, 42);
    run_until(done + 200);
    expect_verdicts(0, "DDHH");
    expect_outcome(41, 0, 2);
    expect_outcome(42, 0, 2, 1, 1);
    expect_outcome_count(2);
    expect_record(0, `ATK_RK_GAP, 102, 103);
    expect_record(1, `ATK_RK_LOST, 102, 103, `ATK_LR_TIMEOUT);
    expect_record_count(2);

    // A truncated head: B's later copy streams the rest.
    start_case("truncated_head");
    configure(4, 1000, 1000);
    done = packet(0, 2, 100, 6, 1, 51, 3);
    done = packet(1, done + 4, 100, 6, 1, 52);
    run_until(done + 40);
    expect_verdicts(0, "DDD");
    expect_verdicts(1, "uuuDDD");
    expect_outcome(51, 0, 3);
    expect_outcome(52, 3, 3);
    expect_outcome_count(2);
    expect_record_count(0);

    // A truncated with B intact and behind: B's rest is joined at arrival.
    start_case("a_truncated_b_intact");
    done = packet(0, 2, 100, 6, 1, 61, 2);
    done = packet(1, 3, 100, 6, 2, 62);
    run_until(done + 40);
    expect_verdicts(0, "DD");
    expect_verdicts(1, "uuDDDD");
    expect_outcome(61, 0, 2);
    expect_outcome(62, 2, 4);
    expect_outcome_count(2);

    // Three lines start in three consecutive cycles with one first number.
    start_case("three_starts");
    void'(packet(0, 2, 100, 3, 1, 71));
    void'(packet(1, 3, 100, 3, 1, 72));
    done = packet(2, 4, 100, 3, 1, 73);
    run_until(done + 40);
    expect_verdicts(0, "DDD");
    expect_verdicts(1, "uuu");
    expect_verdicts(2, "uuu");
    expect_outcome(71, 0, 3);
    expect_outcome_count(3);

    // One-message held packets at every other number, then a recovery
    // packet across all of them: its cursor keeps pace.
    start_case("recovery_across_singles");
    configure(8, 1000, 1000);
    void'(packet(0, 2, 100, 1, 1, 80));
    for (int k = 0; k < 6; k++) void'(packet(0, 10 + 10 * k, 102 + 2 * k, 1, 1, 81 + k));
    done = packet(2, 90, 101, 12, 1, 90);
    run_until(done + 60);
    expect_verdicts(0, "DHHHHHH");
    expect_verdicts(2, "DuDuDuDuDuDu");
    expect_outcome(80, 0, 1);
    expect_outcome(90, 0, 12);
    expect_record_count(0);

    // A session whose numbers cross 2^32.
    start_case("past_2_32");
    configure(4, 1000, 1000);
    void'(packet(0, 2, 64'hFFFF_FFFE, 4, 1, 101));
    void'(packet(0, 12, 64'h1_0000_0004, 2, 1, 102));
    done = packet(1, 20, 64'h1_0000_0002, 2, 1, 103);
    run_until(done + 40);
    expect_verdicts(0, "DDDDHH");
    expect_verdicts(1, "DD");
    expect_outcome(101, 0, 4);
    expect_outcome(103, 0, 2);
    expect_outcome(102, 0, 2, 1);
    expect_record_count(0);

    // A heartbeat 2^30 ahead reveals a hole that is declared lost.
    start_case("heartbeat_far");
    configure(4, 100, 100);
    void'(packet(0, 2, 100, 2, 1, 111));
    heartbeat(0, 20, 102 + (64'd1 << 30));
    run_until(300);
    expect_verdicts(0, "DD");
    expect_record(0, `ATK_RK_GAP, 102, 101 + (64'd1 << 30));
    expect_record(1, `ATK_RK_LOST, 102, 101 + (64'd1 << 30), `ATK_LR_TIMEOUT);
    expect_record_count(2);

    // With WINDOW 0, B's next packet while A's copy of the head still arrives
    // is not early: no loss.
    start_case("window_zero_slow_a");
    configure(0, 0, 0);
    done = packet(0, 2, 100, 4, 5, 121);
    void'(packet(1, 3, 100, 4, 1, 122));
    void'(packet(1, 10, 104, 2, 1, 123));
    run_until(done + 40);
    expect_verdicts(0, "Duuu");
    expect_verdicts(1, "uDDDDD");
    expect_record_count(0);
    expect_outcome_count(3);

    // WINDOW 0: an early packet declares the numbers below it lost.
    start_case("window_zero_loss");
    void'(packet(0, 2, 100, 2, 1, 131));
    done = packet(0, 12, 105, 2, 1, 132);
    run_until(done + 40);
    expect_verdicts(0, "DDDD");
    expect_outcome(131, 0, 2);
    expect_outcome(132, 0, 2, 0, 1);
    expect_record(0, `ATK_RK_GAP, 102, 104);
    expect_record(1, `ATK_RK_LOST, 102, 104, `ATK_LR_WINDOW);
    expect_record_count(2);

    // A session change: the new session starts at START_SEQ and the old one
    // drains, then its hole is flushed as lost.
    start_case("session_change");
    configure(4, 1000, 1000, 500, 200);
    void'(packet(0, 2, 100, 2, 1, 141));
    void'(packet(0, 10, 104, 2, 1, 142));
    void'(packet(0, 20, 500, 2, 1, 143, -1, 80'h2));
    done = packet(1, 30, 500, 2, 1, 144, -1, 80'h2);
    run_until(done + 200);
    expect_verdicts(0, "DDHHDD");
    expect_verdicts(1, "uu");
    expect_record(0, `ATK_RK_GAP, 102, 103);
    expect_record(1, `ATK_RK_LOST, 102, 103, `ATK_LR_SESSION);
    expect_outcome_count(4);

    // B's S1 16 starts inside the drain and finds the window full with the
    // ended 14 as L. The old context is sequenced as usual, so 11-13 are lost
    // with the window reason and 16 takes 14's slot. The flush declares 15.
    start_case("drain_old_start_above_ended");
    configure(1, 2000, 2000, 1000, 1500);
    void'(packet(0, 2, 10, 1, 1, 401));
    void'(packet(0, 202, 14, 1, 1, 402));
    void'(packet(0, 402, 1000, 1, 1, 403, -1, 80'h2));
    void'(packet(1, 602, 16, 1, 1, 404));
    run_until(1600);
    expect_verdicts(0, "DHD");
    expect_verdicts(1, "H");
    expect_outcome(401, 0, 1);
    expect_outcome(402, 0, 1, 1, 1);
    expect_outcome(404, 0, 1, 1, 1);
    expect_outcome(403, 0, 1);
    expect_outcome_count(4);
    expect_stream('{401, 402, 404, 403});
    expect_record(0, `ATK_RK_GAP, 11, 13);
    expect_record(1, `ATK_RK_LOST, 11, 13, `ATK_LR_WINDOW);
    expect_record(2, `ATK_RK_GAP, 15, 15);
    expect_record(3, `ATK_RK_LOST, 15, 15, `ATK_LR_SESSION);
    expect_record_count(4);

    // The same with B's S1 12 below L: 11 is lost with the window reason, 12
    // is at the run, and the flush declares 13.
    start_case("drain_old_start_below_held");
    configure(1, 4000, 2000, 1000, 1500);
    void'(packet(0, 2, 10, 1, 1, 411));
    void'(packet(0, 202, 14, 1, 1, 412));
    void'(packet(0, 402, 1000, 1, 1, 413, -1, 80'h2));
    void'(packet(1, 602, 12, 1, 1, 414));
    run_until(1600);
    expect_verdicts(0, "DHD");
    expect_verdicts(1, "D");
    expect_outcome(411, 0, 1);
    expect_outcome(414, 0, 1, 0, 1);
    expect_outcome(412, 0, 1, 1, 1);
    expect_outcome(413, 0, 1);
    expect_outcome_count(4);
    expect_stream('{411, 414, 412, 413});
    expect_record(0, `ATK_RK_GAP, 11, 11);
    expect_record(1, `ATK_RK_LOST, 11, 11, `ATK_LR_WINDOW);
    expect_record(2, `ATK_RK_GAP, 13, 13);
    expect_record(3, `ATK_RK_LOST, 13, 13, `ATK_LR_SESSION);
    expect_record_count(4);

    // L, B's S1 14-15, still arrives when R's S1 16 finds the window full in
    // the drain: a reorder drop. The flush declares 11-13.
    start_case("drain_old_start_above_arriving");
    void'(packet(0, 2, 10, 1, 1, 421));
    void'(packet(1, 202, 14, 2, 499, 422));
    void'(packet(0, 402, 1000, 1, 1, 423, -1, 80'h2));
    void'(packet(2, 602, 16, 1, 1, 424));
    run_until(1600);
    expect_verdicts(0, "DD");
    expect_verdicts(1, "HH");
    expect_verdicts(2, "x");
    expect_outcome(421, 0, 1);
    expect_outcome(422, 0, 2, 1, 1);
    expect_outcome(423, 0, 1);
    expect_outcome(424, 0, 0);
    expect_outcome_count(4);
    expect_stream('{421, 422, 423});
    expect_record(0, `ATK_RK_REORDER, 16, 1);
    expect_record(1, `ATK_RK_GAP, 11, 13);
    expect_record(2, `ATK_RK_LOST, 11, 13, `ATK_LR_SESSION);
    expect_record_count(3);

    // A new-session packet that finds the window full during the drain is a
    // reorder drop.
    start_case("drain_new_start_window_full");
    void'(packet(0, 2, 10, 1, 1, 431));
    void'(packet(0, 202, 14, 1, 1, 432));
    void'(packet(0, 402, 1000, 1, 1, 433, -1, 80'h2));
    void'(packet(1, 502, 1002, 1, 1, 434, -1, 80'h2));
    run_until(1600);
    expect_verdicts(0, "DHD");
    expect_verdicts(1, "x");
    expect_outcome(431, 0, 1);
    expect_outcome(432, 0, 1, 1, 1);
    expect_outcome(433, 0, 1);
    expect_outcome(434, 0, 0);
    expect_outcome_count(4);
    expect_stream('{431, 432, 433});
    expect_record(0, `ATK_RK_REORDER, 1002, 1);
    expect_record(1, `ATK_RK_GAP, 11, 13);
    expect_record(2, `ATK_RK_LOST, 11, 13, `ATK_LR_SESSION);
    expect_record_count(3);

    // R's first message comes three cycles after its PKT, and B makes the
    // interval of 104 after R's cursor is installed and before that message.
    // R's 108 must still go after B's interval, so that A's later 104 to 108
    // are duplicates. E is 101 when B and R start, a cycle apart, so both are
    // held.
    start_case("cursor_follows_new_interval");
    configure(8, 1000, 1000);
    void'(packet(0, 2, 100, 1, 1, 151));
    void'(packet(1, 10, 104, 4, 1, 152));
    void'(packet(2, 11, 108, 2, 1, 153, -1, 80'h1, 3));
    done = packet(0, 30, 101, 8, 1, 154);
    run_until(done + 40);
    expect_verdicts(0, "DDDDuuuuu");
    expect_verdicts(1, "HHHH");
    expect_verdicts(2, "HH");
    expect_outcome(151, 0, 1);
    expect_outcome(154, 0, 8);
    expect_outcome(152, 0, 0);
    expect_outcome(153, 1, 1, 1);
    expect_outcome_count(4);
    expect_record_count(0);

    // A's run 100 to 103 ends just below R's held packet from 104, which
    // arrives slowly. After A's release, B's copy of 104 and 105 must find
    // them received.
    start_case("release_below_held");
    configure(4, 1000, 1000);
    void'(packet(0, 2, 100, 4, 1, 161));
    done = packet(2, 3, 104, 6, 8, 162);
    void'(packet(1, 30, 104, 2, 1, 163));
    run_until(done + 40);
    expect_verdicts(0, "DDDD");
    expect_verdicts(2, "HHHHHH");
    expect_verdicts(1, "uu");
    expect_outcome(161, 0, 4);
    expect_outcome(162, 0, 6, 1);
    expect_outcome(163, 0, 0);
    expect_outcome_count(3);
    expect_record_count(0);

    // A fills 101 up to B's held 102 and 103, so R is 103 and R's packet
    // from 104 is at the run.
    start_case("run_across_intervals");
    void'(packet(0, 2, 100, 2, 3, 171));
    void'(packet(1, 3, 102, 2, 1, 172));
    done = packet(2, 12, 104, 2, 1, 173);
    run_until(done + 40);
    expect_verdicts(0, "DD");
    expect_verdicts(1, "HH");
    expect_verdicts(2, "DD");
    expect_outcome(171, 0, 2);
    expect_outcome(172, 0, 2, 1);
    expect_outcome(173, 0, 2);
    expect_outcome_count(3);
    expect_record_count(0);

    // A's start at 107 finds the window full and its held 105 ended, so 102
    // to 104 are lost and R runs to 106. A's packet takes 105's slot as an
    // early packet, because its decision sees R before the loss. B's start at
    // 102 in the next cycle is then a duplicate packet, and its first message,
    // which meets that start decision, is a DUP too.
    start_case("loss_covers_b_start");
    configure(1, 1000, 1000);
    void'(packet(0, 2, 100, 2, 1, 181));
    void'(packet(0, 10, 105, 2, 1, 182));
    void'(packet(0, 30, 107, 2, 1, 183));
    done = packet(1, 31, 102, 3, 1, 184);
    run_until(done + 40);
    expect_verdicts(0, "DDHHHH");
    expect_verdicts(1, "uuu");
    expect_outcome(181, 0, 2);
    expect_outcome(184, 0, 0);
    expect_record(0, `ATK_RK_GAP, 102, 104);
    expect_record(1, `ATK_RK_LOST, 102, 104, `ATK_LR_WINDOW);

    // B's start at 103, a cycle after A's at 106, declares 102 lost just
    // after A makes the interval of 106 behind the empty first interval,
    // which the loss then leaves.
    // R's later packet from 104 must walk onto A's 106 to 108.
    start_case("loss_meets_new_interval");
    configure(1, 1000, 1000);
    void'(packet(0, 2, 100, 2, 1, 191));
    void'(packet(0, 30, 106, 3, 1, 192));
    void'(packet(1, 31, 103, 1, 1, 193, -1, 80'h1, 3));
    done = packet(2, 60, 104, 5, 1, 194);
    run_until(done + 40);
    expect_verdicts(0, "DDHHH");
    expect_verdicts(1, "D");
    expect_verdicts(2, "DDuuu");
    expect_outcome(191, 0, 2);
    expect_outcome(193, 0, 1, 0, 1);
    expect_record(0, `ATK_RK_GAP, 102, 102);
    expect_record(1, `ATK_RK_LOST, 102, 102, `ATK_LR_WINDOW);

    // S1's 111 on B is L until A fills 101-110. Much later S2's 12 is early in an empty index, at the same
    // distance from its session's first number as 111 (11). Its hole 2-11 ages from its own start, so A's
    // 2-11 come in time: no record, and the stream has no gap marker.
    start_case("session_reuse_entry");
    configure(8, 2000, 2000, 1, 1000, 100000);
    void'(packet(0, 2, 100, 1, 1, 501));
    void'(packet(1, 302, 111, 1, 1, 502));
    void'(packet(0, 602, 101, 10, 1, 503));
    void'(packet(0, 1002, 1, 1, 1, 504, -1, 80'h2));
    void'(packet(0, 5002, 12, 1, 1, 505, -1, 80'h2));
    done = packet(0, 5302, 2, 10, 1, 506, -1, 80'h2);
    run_until(done + 2000);
    expect_verdicts(0, "DDDDDDDDDDDDHDDDDDDDDDD");
    expect_verdicts(1, "H");
    expect_outcome(501, 0, 1);
    expect_outcome(502, 0, 1, 1);
    expect_outcome(503, 0, 10);
    expect_outcome(504, 0, 1);
    expect_outcome(505, 0, 1, 1);
    expect_outcome(506, 0, 10);
    expect_outcome_count(6);
    expect_stream('{501, 503, 502, 504, 506, 505});
    expect_record_count(0);

    // The same without the fill: 2-11 get their gap record at the reorder timeout after 12's start and their
    // lost record at the sum of both, each naming A and 12's packet time.
    start_case("session_reuse_entry_timeout");
    void'(packet(0, 2, 100, 1, 1, 511));
    void'(packet(1, 302, 111, 1, 1, 512));
    void'(packet(0, 602, 101, 10, 1, 513));
    void'(packet(0, 1002, 1, 1, 1, 514, -1, 80'h2));
    done = packet(0, 5002, 12, 1, 1, 515, -1, 80'h2);
    run_until(5002 + due_cycles(4000) + 200);
    expect_verdicts(0, "DDDDDDDDDDDDH");
    expect_verdicts(1, "H");
    expect_outcome(511, 0, 1);
    expect_outcome(512, 0, 1, 1);
    expect_outcome(513, 0, 10);
    expect_outcome(514, 0, 1);
    expect_outcome(515, 0, 1, 1, 1);
    expect_outcome_count(5);
    expect_stream('{511, 513, 512, 514, 515});
    expect_record(0, `ATK_RK_GAP, 2, 11);
    expect_record_source(0, 0, 50020);
    expect_record_due(0, 5002, 2000);
    expect_record(1, `ATK_RK_LOST, 2, 11, `ATK_LR_TIMEOUT);
    expect_record_source(1, 0, 50020);
    expect_record_due(1, 5002, 4000);
    expect_record_count(2);

    // S2 sends only 1, so S3 opens in S1's context and its 12 meets 111's entry and distance as above.
    start_case("session_reuse_entry_third");
    void'(packet(0, 2, 100, 1, 1, 521));
    void'(packet(1, 302, 111, 1, 1, 522));
    void'(packet(0, 602, 101, 10, 1, 523));
    void'(packet(0, 1002, 1, 1, 1, 524, -1, 80'h2));
    void'(packet(0, 3002, 1, 1, 1, 525, -1, 80'h3));
    void'(packet(0, 7002, 12, 1, 1, 526, -1, 80'h3));
    done = packet(0, 7302, 2, 10, 1, 527, -1, 80'h3);
    run_until(done + 2000);
    expect_verdicts(0, "DDDDDDDDDDDDDHDDDDDDDDDD");
    expect_verdicts(1, "H");
    expect_outcome(521, 0, 1);
    expect_outcome(522, 0, 1, 1);
    expect_outcome(523, 0, 10);
    expect_outcome(524, 0, 1);
    expect_outcome(525, 0, 1);
    expect_outcome(526, 0, 1, 1);
    expect_outcome(527, 0, 10);
    expect_outcome_count(7);
    expect_stream('{521, 523, 522, 524, 525, 527, 526});
    expect_record_count(0);

    // A's S1 10-149 is cut when B's S2 heartbeat ends S1's drain at once, and the flush releases its 10-28
    // and declares 29-149. Its END at 143 comes long after that, while B's early S2 5-8 is arriving. R's
    // S2 1-8 streams 1-8, so 5-8 is passed but waits for its END. R's S3 heartbeat then cuts 5-8 after
    // 5 and 6. Its count-0 outcome must still wait for the decision of its own END at 162.
    start_case("late_end_retaken_entry");
    configure(4, 1000, 1000, 1, 0);
    ends[0] = packet(0, 2, 10, 140, 1, 601);
    heartbeat(1, 20, 1, 80'h2);
    ends[1] = packet(1, 100, 5, 4, 20, 602, -1, 80'h2);
    ends[2] = packet(2, 105, 1, 8, 1, 603, -1, 80'h2);
    heartbeat(2, 130, 1, 80'h3);
    run_until(ends[1] + 100);
    expect_verdicts(0, {repeat_text("D", 19), repeat_text("x", 121)});
    expect_verdicts(1, "Huxx");
    expect_verdicts(2, "DDDDuDDD");
    expect_outcome(601, 0, 19);
    expect_outcome(603, 0, 8, 0, 1);
    expect_outcome(602, 0, 0);
    expect_outcome_held(602, 1);
    expect_outcome_count(3);
    expect_stream('{601, 603});
    expect_outcome_after_end(603, ends[2]);
    expect_outcome_after_end(602, ends[1]);
    expect_record(0, `ATK_RK_GAP, 29, 149);
    expect_record_source(0, 0, 20);
    expect_record(1, `ATK_RK_LOST, 29, 149, `ATK_LR_SESSION);
    expect_record_source(1, 0, 20);
    expect_record_count(2);
    expect_session_counts(3, 0);
    expect_skew_count(0);

    // With both timeouts 0, S1's hole 11 below B's 12 asks for a loss step at once. R's heartbeats keep the
    // engine deciding starts up to cycle 99, so the step waits, and A's 11 fills the hole meanwhile. S1's
    // flush after B's S2 heartbeat cannot end while the step waits, so B's and R's S3 heartbeats of cycles
    // 90-95 are stale. The empty loss sends nothing, and A's S3 1-2 then open S3 and are delivered.
    start_case("step_after_flush_end");
    configure(8, 0, 0, 1, 0);
    ends[0] = packet(0, 2, 10, 1, 1, 611);
    ends[1] = packet(1, 20, 12, 1, 1, 612);
    for (longint at = 21; at <= 95; at++) begin
      if (at == 24 || at == 50 || at == 54 || at == 70 || at == 90) continue;
      if (at < 70) heartbeat(2, at, 10);
      else if (at < 90) heartbeat(2, at, 1, 80'h2);
      else heartbeat(2, at, 1, 80'h3);
    end
    ends[2] = packet(0, 50, 11, 1, 1, 613);
    heartbeat(1, 70, 1, 80'h2);
    heartbeat(1, 90, 1, 80'h3);
    ends[3] = packet(0, 110, 1, 2, 1, 614, -1, 80'h3);
    run_until(ends[3] + 100);
    expect_verdicts(0, "DDDD");
    expect_verdicts(1, "H");
    expect_verdicts(2, "");
    expect_outcome(611, 0, 1);
    expect_outcome(612, 0, 1, 1);
    expect_outcome(613, 0, 1);
    expect_outcome(614, 0, 2);
    expect_outcome_count(4);
    expect_stream('{611, 613, 612, 614});
    expect_outcome_after_end(611, ends[0]);
    expect_outcome_after_end(612, ends[1]);
    expect_outcome_after_end(613, ends[2]);
    expect_outcome_after_end(614, ends[3]);
    expect_record(0, `ATK_RK_GAP, 11, 11);
    expect_record_source(0, 1, 200);
    expect_record_count(1);
    expect_session_counts(3, 6);
    expect_skew_count(0);

    // Events of this feed stay on the buses with valid low through a reset
    // and after it. The sequencer must take none of them, so the first
    // packet afterwards opens the session at its own number 100 rather than
    // at the stale 90.
    for (int line = 0; line < 3; line++) begin
      automatic logic [EV_W-1:0] data = base_event(line, `ATK_EV_PKT);
      data[`ATK_EV_CELL] = 10'(1 + line);
      data[`ATK_EV_TQ] = 40'd5;
      data[`ATK_EV_COUNT] = 16'd4;
      data[`ATK_EV_SEQ] = 64'd90;
      data[`ATK_EV_SESSION] = 80'h1;
      idle_data[line*EV_W+:EV_W] = data;
    end
    configure(4, 100, 100);
    start_case("stale_packets_one_cycle_reset", 1);
    run_until(20);
    expect_quiet();
    done = packet(0, 22, 100, 4, 1, 211);
    done = packet(1, 23, 100, 4, 1, 212);
    run_until(done + 200);
    expect_verdicts(0, "DDDD");
    expect_verdicts(1, "uuuu");
    expect_outcome(211, 0, 4);
    expect_outcome(212, 0, 0);
    expect_outcome_count(2);
    expect_record_count(0);
    expect_skew_count(1);

    // The same with a longer reset, and a stale message, end and heartbeat.
    idle_data = '0;
    idle_data[0*EV_W+:EV_W] = base_event(0, `ATK_EV_MSG);
    begin
      automatic logic [EV_W-1:0] data = base_event(1, `ATK_EV_END);
      data[`ATK_EV_INDEX] = 16'd4;
      idle_data[1*EV_W+:EV_W] = data;
      data = base_event(2, `ATK_EV_PKT);
      data[`ATK_EV_HEARTBEAT] = 1'b1;
      data[`ATK_EV_TQ] = 40'd5;
      data[`ATK_EV_SEQ] = 64'd200;
      data[`ATK_EV_SESSION] = 80'h1;
      idle_data[2*EV_W+:EV_W] = data;
    end
    start_case("stale_events_long_reset", 6);
    run_until(20);
    expect_quiet();
    done = packet(0, 22, 100, 4, 1, 221);
    done = packet(1, 23, 100, 4, 1, 222);
    run_until(done + 200);
    expect_verdicts(0, "DDDD");
    expect_verdicts(1, "uuuu");
    expect_outcome(221, 0, 4);
    expect_outcome(222, 0, 0);
    expect_outcome_count(2);
    expect_record_count(0);
    expect_skew_count(1);
    idle_data = '0;

    // A disable with six ended held entries: each is passed with count 0, and
    // passing stays up from the cycle after the disable until the cycle after
    // the last pass is taken, also while m_po_ready is low.
    start_case("disable_passes_held");
    configure(16, 1000, 1000);
    passing_seen.delete();
    void'(packet(0, 2, 100, 2, 1, 301));
    void'(packet(0, 12, 104, 2, 1, 302));
    void'(packet(0, 22, 106, 2, 1, 303));
    void'(packet(1, 32, 108, 2, 1, 304));
    void'(packet(0, 42, 110, 2, 1, 305));
    void'(packet(1, 52, 112, 2, 1, 306));
    done = packet(0, 62, 114, 2, 1, 307);
    run_until(done + 20);
    @(negedge clk);
    m_po_ready = 1'b0;
    run_until(done + 30);
    @(negedge clk);
    cfg_feed[`ATK_FT_ENABLE] = 1'b0;
    disable_at = cycle;
    run_until(disable_at + 60);
    @(negedge clk);
    m_po_ready = 1'b1;
    run_until(disable_at + 300);
    expect_verdicts(0, "DDHHHHHHHH");
    expect_verdicts(1, "HHHH");
    expect_outcome(301, 0, 2);
    for (int held = 302; held <= 307; held++) expect_outcome(held, 0, 0);
    expect_outcome_count(7);
    checks++;
    passing_wrong = 0;
    foreach (passing_seen[at]) begin
      if (passing_seen[at] != (at > disable_at && at <= last_take)) begin
        if (passing_wrong == 0) $display("FAIL passing %0d in cycle %0d", passing_seen[at], at);
        passing_wrong++;
      end
    end
    if (last_take <= disable_at + 60 || passing_wrong != 0) begin
      errors++;
      $display("FAIL passing wrong in %0d cycles, disable in %0d, last outcome taken in %0d", passing_wrong,
               disable_at, last_take);
    end
    configure(4, 1000, 1000);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL time-out");
    $finish;
  end

endmodule
