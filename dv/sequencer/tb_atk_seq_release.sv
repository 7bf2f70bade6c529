`timescale 1ns / 1ps
`include "atk_seq_defs.vh"

// The release step and the outcome path against the index and its summaries.
// The testbench inserts and ends entries, posts lost ranges and lets the step
// run, then compares the outcomes on m_po with the stream that the release
// rules give for the same entries.
module tb;

  localparam int K_W = `ATK_SEQ_KEY_W;
  localparam int N = `ATK_SEQ_ENTRIES;
  localparam int E_W = `ATK_SEQ_ENTRY_W;
  localparam int PO_W = `ATK_PO_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    $display("FAIL cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // DESIGN
  logic feed_enable;
  logic init_valid;
  logic [K_W-1:0] init_key;
  logic [2*K_W-1:0] expected_key;
  logic [2*`ATK_SEQ_W-1:0] expected_full;
  logic insert_valid;
  logic [`ATK_SQI_W-1:0] insert_data;
  logic close_valid;
  logic [`ATK_SQW_W-1:0] close_data;
  logic remove_valid;
  logic [E_W-1:0] remove_entry;
  logic [N-1:0] entry_used, entry_ctx, entry_ended, entry_slot, entry_trunc, entry_waiting;
  logic [N-1:0] entry_ready, entry_ready_now, entry_reached, entry_passed, arriving_front;
  logic [N*N-1:0] entry_older;
  logic [N*K_W-1:0] entry_first, entry_last;
  logic [1:0] free_valid;
  logic [2*E_W-1:0] free_entry;
  logic [`ATK_SEQ_COUNT_W-1:0] count;
  logic [N-1:0] compare_match, compare_above;
  logic [N-1:0] release_mask;
  logic head_valid, head_ended, pass_valid;
  logic [E_W-1:0] head_entry, pass_entry;
  logic [K_W-1:0] head_first, head_last;
  logic [`ATK_SQM_W-1:0] lowest;
  logic [2*`ATK_SEQ_SLOTS_W-1:0] slots_taken;
  logic [1:0] arriving, empty;
  logic read_valid, read_ready;
  logic [E_W-1:0] read_entry;
  logic [`ATK_SQR_W-1:0] read_data;
  logic applied_valid;
  logic [K_W-1:0] applied_from, applied_to;
  logic skip_room, settled;
  logic out_valid, out_room;
  logic [PO_W-1:0] out_data;
  logic [1:0] out_pending;
  logic m_po_valid, m_po_ready;
  logic [PO_W-1:0] m_po_data;
  logic release_left;

  atk_seq_index u_index (
      .clk          (clk),
      .rst          (rst),
      .run_key_next ({K_W'(0), K_W'(100000)}),
      .expected_key (expected_key),
      .insert_valid (insert_valid),
      .insert_data  (insert_data),
      .close_valid  (close_valid),
      .close_data   (close_data),
      .remove_valid (remove_valid),
      .remove_entry (remove_entry),
      .compare_key  (K_W'(0)),
      .compare_ctx  (1'b0),
      .compare_match(compare_match),
      .compare_above(compare_above),
      .entry_used   (entry_used),
      .entry_ctx    (entry_ctx),
      .entry_ended  (entry_ended),
      .entry_slot   (entry_slot),
      .entry_trunc  (entry_trunc),
      .entry_waiting(entry_waiting),
      .entry_ready  (entry_ready),
      .entry_ready_now(entry_ready_now),
      .entry_reached(entry_reached),
      .entry_passed (entry_passed),
      .entry_older  (entry_older),
      .entry_first  (entry_first),
      .entry_last   (entry_last),
      .free_valid   (free_valid),
      .free_entry   (free_entry),
      .count        (count)
  );

  atk_seq_summary u_summary (
      .clk          (clk),
      .rst          (rst),
      .feed_enable  (feed_enable),
      .release_ctx  (1'b0),
      .lowest_ctx   (1'b0),
      .release_mask (release_mask),
      .entry_used   (entry_used),
      .entry_ctx    (entry_ctx),
      .entry_ended  (entry_ended),
      .entry_slot   (entry_slot),
      .entry_waiting(entry_waiting),
      .entry_ready  (entry_ready),
      .entry_ready_now(entry_ready_now),
      .entry_reached(entry_reached),
      .entry_passed (entry_passed),
      .entry_older  (entry_older),
      .entry_first  (entry_first),
      .entry_last   (entry_last),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .head_ended   (head_ended),
      .head_first   (head_first),
      .head_last    (head_last),
      .pass_valid   (pass_valid),
      .pass_entry   (pass_entry),
      .lowest_data  (),
      .slots_taken  (slots_taken),
      .arriving     (arriving),
      .arriving_front(arriving_front),
      .empty        (empty)
  );

  atk_seq_release u_release (
      .clk          (clk),
      .rst          (rst),
      .feed_enable  (feed_enable),
      .front_ctx    (1'b0),
      .init_valid   (init_valid),
      .init_ctx     (1'b0),
      .init_key     (init_key),
      .init_full    (64'(init_key)),
      .expected_key (expected_key),
      .expected_full(expected_full),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .head_ended   (head_ended),
      .head_first   (head_first),
      .head_last    (head_last),
      .pass_valid   (pass_valid),
      .pass_entry   (pass_entry),
      .release_mask (release_mask),
      .entry_trunc  (entry_trunc),
      .read_valid   (read_valid),
      .read_entry   (read_entry),
      .read_ready   (read_ready),
      .read_data    (read_data),
      .remove_valid (remove_valid),
      .remove_entry (remove_entry),
      .applied_valid(applied_valid),
      .applied_ctx  (1'b0),
      .applied_from (applied_from),
      .applied_to   (applied_to),
      .skip_room    (skip_room),
      .settled      (settled),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_pending  (out_pending),
      .out_room     (out_room)
  );

  atk_seq_outcomes u_outcomes (
      .clk            (clk),
      .rst            (rst),
      .release_valid  (out_valid),
      .release_data   (out_data),
      .release_pending(out_pending),
      .release_room   (out_room),
      .free_valid     (1'b0),
      .free_data      ('0),
      .m_po_valid     (m_po_valid),
      .m_po_ready     (m_po_ready),
      .m_po_data      (m_po_data),
      .release_left   (release_left)
  );

  // ENTRIES OF THE TEST
  typedef struct {
    int first;
    int last;  // last valid number
    int cell_id;
    int line;
    bit held;
    bit trunc;
    bit void_entry;  // ended with nothing received, freed at its END
    int entry;
    bit done;  // outcome seen
  } packet_t;

  packet_t packets[$];
  int cell_packet[int];

  // SLOT ROWS
  // The table answers two cycles after a read, as the slot table does.
  // The read port is busy in some cycles, as when the engine reads.
  int busy_pct = 0;
  logic [E_W-1:0] read_pipe[2];
  logic [1:0] read_pipe_valid;
  int row_packet[N];

  always @(posedge clk) begin
    read_ready <= ($urandom_range(0, 99) >= busy_pct);
    read_pipe_valid <= rst ? 2'b00 : {read_pipe_valid[0], read_valid && read_ready};
    read_pipe[0] <= read_entry;
    read_pipe[1] <= read_pipe[0];
  end

  always_comb begin
    read_data = '0;
    if (read_pipe_valid[1]) begin
      automatic packet_t p = packets[row_packet[read_pipe[1]]];
      read_data[`ATK_SQR_CELL] = `ATK_CELL_W'(p.cell_id);
      read_data[`ATK_SQR_LINE] = 2'(p.line);
      read_data[`ATK_SQR_HELD] = p.held;
    end
  end

  always @(posedge clk) begin
    if (!rst && read_valid && !read_ready) fail("slot read issued while the port was busy");
    if (!rst && out_valid && !read_pipe_valid[1]) fail("outcome without its row");
  end

  // ACTIONS
  // No entry is acted on twice, and no action hits a free entry.
  bit acted[N];

  always @(posedge clk) begin
    if (!rst && remove_valid) begin
      if (!entry_used[remove_entry]) fail($sformatf("entry %0d removed while free", remove_entry));
      if (acted[remove_entry]) fail($sformatf("entry %0d acted on twice", remove_entry));
      acted[remove_entry] = 1'b1;
    end
  end

  // OUTCOMES
  int m_po_pct = 100;
  typedef struct {
    int cell_id;
    int first;
    int count;
    bit gap;
    bit held;
    bit trunc;
    int line;
  } outcome_t;
  outcome_t streamed[$];
  outcome_t freed[$];
  int release_cycles[$];

  always @(posedge clk) begin
    m_po_ready <= ($urandom_range(0, 99) < m_po_pct);
    if (!rst && m_po_valid && m_po_ready) begin
      outcome_t o;
      o.cell_id = int'(m_po_data[`ATK_PO_CELL]);
      o.first = int'(m_po_data[`ATK_PO_FIRST]);
      o.count = int'(m_po_data[`ATK_PO_COUNT]);
      o.gap = m_po_data[`ATK_PO_GAP];
      o.held = m_po_data[`ATK_PO_HELD];
      o.trunc = m_po_data[`ATK_PO_TRUNC];
      o.line = int'(m_po_data[`ATK_PO_LINE]);
      if (o.count != 0) streamed.push_back(o);
      else freed.push_back(o);
    end
    if (!rst && u_release.do_release) release_cycles.push_back(cycle);
  end

  // Handshake rules on m_po.
  logic m_po_valid_last;
  logic m_po_ready_last;
  logic [PO_W-1:0] m_po_data_last;

  always @(posedge clk) begin
    if (!rst && m_po_valid_last && !m_po_ready_last && (!m_po_valid || m_po_data != m_po_data_last))
      fail("outcome withdrawn or changed before it was taken");
    m_po_valid_last <= !rst && m_po_valid;
    m_po_ready_last <= m_po_ready;
    m_po_data_last  <= m_po_data;
  end

  // DRIVERS
  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_all(int e0);
    rst <= 1'b1;
    feed_enable <= 1'b1;
    init_valid <= 1'b0;
    insert_valid <= 1'b0;
    close_valid <= 1'b0;
    applied_valid <= 1'b0;
    packets.delete();
    cell_packet.delete();
    streamed.delete();
    freed.delete();
    release_cycles.delete();
    for (int entry = 0; entry < N; entry++) acted[entry] = 1'b0;
    idle(4);
    rst <= 1'b0;
    idle(2);
    init_valid <= 1'b1;
    init_key <= K_W'(e0);
    @(posedge clk);
    init_valid <= 1'b0;
    idle(2);
  endtask

  // An entry is inserted with its announced range and ended at once with
  // its valid one.
  task automatic add(int first, int announced_last, int last, int line, bit held);
    packet_t p;
    int index;
    p.first = first;
    p.last = last;
    p.cell_id = 100 + packets.size();
    p.line = line;
    p.held = held;
    p.trunc = (last != announced_last);
    p.void_entry = 1'b0;
    p.done = 1'b0;
    @(negedge clk);
    if (!free_valid[0]) fail("no free entry for an insert");
    p.entry = int'(free_entry[0+:E_W]);
    index = packets.size();
    packets.push_back(p);
    cell_packet[p.cell_id] = index;
    row_packet[p.entry] = index;
    acted[p.entry] = 1'b0;
    insert_valid <= 1'b1;
    insert_data <= '0;
    insert_data[`ATK_SQI_ENTRY] <= E_W'(p.entry);
    insert_data[`ATK_SQI_CTX] <= 1'b0;
    insert_data[`ATK_SQI_FIRST] <= K_W'(first);
    insert_data[`ATK_SQI_LAST] <= K_W'(announced_last);
    insert_data[`ATK_SQI_SLOT] <= 1'b0;
    @(negedge clk);
    insert_valid <= 1'b0;
  endtask

  task automatic finish(int index);
    @(negedge clk);
    close_valid <= 1'b1;
    close_data <= '0;
    close_data[`ATK_SQW_ENTRY] <= E_W'(packets[index].entry);
    close_data[`ATK_SQW_LAST] <= K_W'(packets[index].last);
    close_data[`ATK_SQW_TRUNC] <= packets[index].trunc;
    close_data[`ATK_SQW_FREE] <= packets[index].void_entry;
    @(negedge clk);
    close_valid <= 1'b0;
  endtask

  task automatic lose(int from, int to);
    @(negedge clk);
    if (!skip_room) fail("no room for a lost range");
    applied_valid <= 1'b1;
    applied_from <= K_W'(from);
    applied_to <= K_W'(to);
    @(negedge clk);
    applied_valid <= 1'b0;
  endtask

  task automatic wait_quiet(int limit);
    int quiet = 0;
    int start = cycle;
    while (quiet < 8) begin
      @(posedge clk);
      if (u_release.acted || u_release.do_skip || m_po_valid || release_left || out_pending != 0) quiet = 0;
      else quiet++;
      if (cycle - start > limit) begin
        fail("release step still busy");
        break;
      end
    end
  endtask

  // REFERENCE
  // The release rules on the entries of the test: at each step a lost range
  // at E is skipped, or the oldest entry that E has reached and not passed
  // is released from E, and E moves past it. Entries E has passed get an
  // outcome of count 0, and a disable passes every entry left.
  typedef struct {
    int from;
    int to;
  } range_t;
  range_t losses[$];

  task automatic check(string name, int e0, bit disabled, bit releases = 1'b1);
    int e = e0;
    bit gap = 1'b0;
    bit left[$];
    outcome_t want[$];
    int passes = 0;
    range_t pending[$];
    pending = losses;
    foreach (packets[k]) left.push_back(1'b1);
    forever begin
      int pick = -1;
      if (pending.size() != 0 && pending[0].from == e) begin
        e = pending[0].to + 1;
        gap = 1'b1;
        void'(pending.pop_front());
        continue;
      end
      foreach (packets[k]) begin
        if (left[k] && !packets[k].void_entry && packets[k].first <= e && packets[k].last >= e && pick < 0) pick = k;
      end
      if (pick < 0 || !releases) break;
      begin
        outcome_t o;
        o.cell_id = packets[pick].cell_id;
        o.first = (e > packets[pick].first) ? e - packets[pick].first : 0;
        o.count = packets[pick].last + 1 - ((e > packets[pick].first) ? e : packets[pick].first);
        o.gap = gap;
        want.push_back(o);
        gap = 1'b0;
        e = packets[pick].last + 1;
        left[pick] = 1'b0;
      end
    end
    foreach (packets[k]) if (left[k] && !packets[k].void_entry && (disabled || packets[k].last < e)) passes++;
    if (streamed.size() != want.size()) begin
      fail($sformatf("%s: %0d runs streamed, %0d expected", name, streamed.size(), want.size()));
    end else begin
      foreach (want[k]) begin
        if (streamed[k].cell_id != want[k].cell_id || streamed[k].first != want[k].first ||
            streamed[k].count != want[k].count || streamed[k].gap != want[k].gap)
          fail($sformatf("%s: run %0d is cell %0d first %0d count %0d gap %0d, expected %0d %0d %0d %0d", name, k,
                         streamed[k].cell_id, streamed[k].first, streamed[k].count, streamed[k].gap, want[k].cell_id,
                         want[k].first, want[k].count, want[k].gap));
        if (packets[cell_packet[streamed[k].cell_id]].trunc != streamed[k].trunc ||
            packets[cell_packet[streamed[k].cell_id]].held != streamed[k].held ||
            packets[cell_packet[streamed[k].cell_id]].line != streamed[k].line)
          fail($sformatf("%s: run %0d carries the wrong flags of its packet", name, k));
      end
    end
    if (freed.size() != passes)
      fail($sformatf("%s: %0d passes, %0d expected", name, freed.size(), passes));
    foreach (freed[k]) begin
      if (!cell_packet.exists(freed[k].cell_id)) fail($sformatf("%s: pass of unknown cell %0d", name, freed[k].cell_id));
      else if (packets[cell_packet[freed[k].cell_id]].done) fail($sformatf("%s: cell %0d passed twice", name, freed[k].cell_id));
      else packets[cell_packet[freed[k].cell_id]].done = 1'b1;
    end
    foreach (streamed[k]) begin
      if (packets[cell_packet[streamed[k].cell_id]].done) fail($sformatf("%s: cell %0d streamed and passed", name, streamed[k].cell_id));
    end
    if (int'(expected_key[0+:K_W]) != e)
      fail($sformatf("%s: E is %0d, expected %0d", name, int'(expected_key[0+:K_W]), e));
    $display("%s: %0d runs, %0d passes, E %0d", name, streamed.size(), freed.size(), e);
  endtask

  // CASES
  // Three entries that one fill makes ready, and a copy of each: the
  // releases are dependent, so they come every third cycle, and the copies
  // are passed in the cycles between.
  task automatic case_chain();
    reset_all(100);
    losses.delete();
    add(100, 109, 109, 0, 1'b1);
    add(110, 119, 119, 0, 1'b1);
    add(120, 129, 129, 0, 1'b1);
    add(100, 109, 109, 1, 1'b1);
    add(110, 119, 119, 1, 1'b1);
    add(120, 129, 129, 1, 1'b1);
    for (int k = 0; k < 6; k++) finish(k);
    wait_quiet(200);
    check("three dependent releases", 100, 1'b0);
    if (release_cycles.size() == 3) begin
      if (release_cycles[1] - release_cycles[0] != 3 || release_cycles[2] - release_cycles[1] != 3)
        fail($sformatf("dependent releases at cycles %0d, %0d, %0d, not every third cycle", release_cycles[0],
                       release_cycles[1], release_cycles[2]));
    end
  endtask

  // A truncated head leaves E at its first missing number, and a copy that
  // carries the rest goes on from there with a first index above 0. A lost
  // range below the next entry is skipped and marks the next run.
  task automatic case_truncated_and_lost();
    reset_all(200);
    losses.delete();
    add(200, 219, 209, 0, 1'b0);
    add(200, 219, 219, 1, 1'b0);
    add(225, 229, 229, 2, 1'b1);
    for (int k = 0; k < 3; k++) finish(k);
    losses.push_back('{220, 224});
    lose(220, 224);
    wait_quiet(200);
    check("truncated head and a lost range", 200, 1'b0);
  endtask

  // The consumer holds m_po_ready low: the release queue fills and the
  // step waits, and every outcome comes out once it is taken again.
  task automatic case_stalled();
    reset_all(300);
    losses.delete();
    m_po_pct = 0;
    for (int k = 0; k < 12; k++) add(300 + 4 * k, 303 + 4 * k, 303 + 4 * k, k % 3, 1'b0);
    for (int k = 0; k < 12; k++) add(300 + 4 * k, 303 + 4 * k, 303 + 4 * k, (k + 1) % 3, 1'b0);
    for (int k = 0; k < 24; k++) finish(k);
    idle(100);
    if (u_outcomes.release_count > 4) fail("release queue above its depth");
    m_po_pct = 100;
    wait_quiet(500);
    check("stalled consumer", 300, 1'b0);
  endtask

  // A disable passes every ended entry, released or not, and releases
  // nothing.
  task automatic case_disable();
    reset_all(400);
    losses.delete();
    add(400, 409, 409, 0, 1'b0);
    add(420, 429, 429, 1, 1'b1);
    add(430, 439, 439, 2, 1'b1);
    finish(1);
    finish(2);
    idle(20);
    feed_enable <= 1'b0;
    finish(0);
    wait_quiet(200);
    check("disable", 400, 1'b1, 1'b0);
    if (count != 0) fail("entries left after the disable");
  endtask

  // Random entries over a range with copies on the three lines, some
  // truncated, lost ranges between them and one hole that stops E, then a
  // disable. The slot port and the consumer are busy at random.
  task automatic case_random(int seed);
    int number;
    int e0 = 1000;
    int order[$];
    int group_first[$];
    int group_last[$];
    reset_all(e0);
    losses.delete();
    busy_pct = 20;
    m_po_pct = 60;
    number = e0;
    for (int group = 0; group < 12; group++) begin
      int size = $urandom_range(1, 8);
      if ($urandom_range(0, 4) == 0 && losses.size() < 2) begin
        losses.push_back('{number, number + 2});
        number += 3;
      end
      group_first.push_back(number);
      group_last.push_back(number + size - 1);
      number += size;
    end
    foreach (group_first[g]) begin
      int copies = $urandom_range(1, 3);
      for (int c = 0; c < copies; c++) order.push_back(g);
    end
    // A straddling packet (a recovery packet with other boundaries) starts
    // inside one group and ends with the next.
    for (int k = 0; k < 3; k++) order.push_back(-1 - $urandom_range(0, group_first.size() - 2));
    order.shuffle();
    foreach (order[k]) begin
      if (order[k] >= 0) begin
        int g = order[k];
        int last = group_last[g];
        if ($urandom_range(0, 3) == 0 && last > group_first[g]) last = $urandom_range(group_first[g], last - 1);
        add(group_first[g], group_last[g], last, $urandom_range(0, 2), $urandom_range(0, 1));
        if ($urandom_range(0, 5) == 0) packets[packets.size()-1].void_entry = 1'b1;
      end else begin
        int g = -1 - order[k];
        int first = $urandom_range(group_first[g], group_last[g]);
        if (g + 1 < group_first.size() && group_first[g+1] == group_last[g] + 1)
          add(first, group_last[g+1], group_last[g+1], 2, 1'b0);
      end
    end
    foreach (losses[k]) lose(losses[k].from, losses[k].to);
    order.delete();
    foreach (packets[k]) order.push_back(k);
    order.shuffle();
    foreach (order[k]) finish(order[k]);
    wait_quiet(2000);
    feed_enable <= 1'b0;
    wait_quiet(2000);
    check($sformatf("random %0d", seed), e0, 1'b1);
    busy_pct = 0;
    m_po_pct = 100;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case_chain();
    case_truncated_and_lost();
    case_stalled();
    case_disable();
    for (int k = 0; k < 20; k++) case_random(k);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
