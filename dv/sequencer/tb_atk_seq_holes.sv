// Directed cases of the holes and records units.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module tb;

  localparam int K_W = `ATK_SEQ_KEY_W;
  localparam int TQ_W = `ATK_TQ_W;
  localparam longint BASE = 64'd1_000_000_000;  // full number of key 0

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic [31:0] reorder_to = 32'd10;
  logic [31:0] recover_to = 32'd10;
  logic [TQ_W-1:0] now_tq = '0;
  logic front_ctx = 1'b0;
  logic lowest_ctx = 1'b0;
  logic init_valid = 1'b0;
  logic init_ctx = 1'b0;
  logic [2*K_W-1:0] run_key;
  logic [K_W-1:0] run_last = K_W'(99);  // R of context 0
  logic [K_W-1:0] run_last_1 = '0;  // R of context 1
  logic [`ATK_SQM_W-1:0] lowest = '0;
  logic hole_read_valid;
  logic [`ATK_SEQ_ENTRY_W-1:0] hole_read_entry;
  logic hole_read_ready = 1'b1;
  logic read_valid = 1'b0;
  logic [`ATK_SQR_W-1:0] read_data;
  logic decision_valid = 1'b0;
  logic [`ATK_SQD_W-1:0] decision_data = '0;
  logic [`ATK_SQS_W-1:0] decision_start = '0;
  logic trunc_valid = 1'b0;
  logic [`ATK_SQU_W-1:0] trunc_data = '0;
  logic lost_valid = 1'b0;
  logic [K_W-1:0] lost_from = '0;
  logic [K_W-1:0] lost_to = '0;
  logic [`ATK_SQL_W-1:0] lost_tag = '0;
  logic write_valid = 1'b0;
  logic [`ATK_SEQ_ENTRY_W-1:0] write_entry = '0;
  logic [2*TQ_W+1:0] write_reveal = '0;
  logic [1:0] mark_valid;
  logic [2*K_W-1:0] mark_key;
  logic step_valid;
  logic [`ATK_SQT_W-1:0] step_data;
  logic step_ready = 1'b0;
  logic hole_room;
  logic hole_valid;
  logic [`ATK_SQLH_W-1:0] hole_data;
  logic [`ATK_SEQ_HOLES_W-1:0] hole_count;
  logic m_rec_valid;
  logic m_rec_ready = 1'b1;
  logic [`ATK_RING_W-1:0] m_rec_ring;
  logic [`ATK_REC_W-1:0] m_rec_data;
  logic m_rec_drop;
  logic cnt_gap;
  logic cnt_lost;

  assign run_key = {run_last_1, run_last};

  // E of each context, which may pass a hole before its record is formatted
  logic [K_W-1:0] expected_key = K_W'(100);
  logic [63:0] expected_full = BASE + 64'd100;
  logic [K_W-1:0] expected_key_1 = '0;
  logic [63:0] expected_full_1 = '0;

  atk_seq_holes u_holes (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (1'b1),
      .reorder_to     (reorder_to),
      .recover_to     (recover_to),
      .now_tq         (now_tq),
      .front_ctx      (front_ctx),
      .flush          (1'b0),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .clear          (2'b00),
      .run_key        (run_key),
      .arriving       (2'b00),
      .lowest         (lowest),
      .lowest_ctx     (lowest_ctx),
      .hole_read_valid(hole_read_valid),
      .hole_read_entry(hole_read_entry),
      .hole_read_ready(hole_read_ready),
      .read_valid     (read_valid),
      .read_data      (read_data),
      .write_valid    (write_valid),
      .write_entry    (write_entry),
      .write_reveal   (write_reveal),
      .decision_valid (decision_valid),
      .decision_data  (decision_data),
      .decision_start (decision_start),
      .trunc_valid    (trunc_valid),
      .trunc_data     (trunc_data),
      .lost_valid     (lost_valid),
      .lost_ctx       (1'b0),
      .lost_from      (lost_from),
      .lost_to        (lost_to),
      .lost_tag       (lost_tag),
      .mark_valid     (mark_valid),
      .mark_key       (mark_key),
      .step_valid     (step_valid),
      .step_data      (step_data),
      .step_ready     (step_ready),
      .hole_room      (hole_room),
      .hole_valid     (hole_valid),
      .hole_data      (hole_data),
      .hole_count     (hole_count)
  );

  atk_seq_records #(
      .FEED(3)
  ) u_records (
      .clk           (clk),
      .rst           (rst),
      .line_ports    ({3'd6, 3'd5, 3'd4}),
      .expected_key  ({expected_key_1, expected_key}),
      .expected_full ({expected_full_1, expected_full}),
      .hole_valid    (hole_valid),
      .hole_data     (hole_data),
      .hole_count    (hole_count),
      .decision_valid(decision_valid),
      .decision_data (decision_data),
      .decision_start(decision_start),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_ring    (m_rec_ring),
      .m_rec_data    (m_rec_data),
      .m_rec_drop    (m_rec_drop),
      .cnt_gap       (cnt_gap),
      .cnt_lost      (cnt_lost)
  );

  // one ns a cycle
  always @(posedge clk) now_tq <= now_tq + 40'd4;

  // SLOT TABLE
  // Rows as the write port leaves them. A read sees the table as it was
  // before the write of its own cycle, and its row comes two cycles after
  // the request is taken.
  logic [2*TQ_W+1:0] table_row[`ATK_SEQ_ENTRIES];
  logic read_taken = 1'b0;
  logic [2*TQ_W+1:0] read_row[0:1];

  always @(posedge clk) begin
    if (write_valid) table_row[write_entry] <= write_reveal;
    read_taken <= hole_read_valid && hole_read_ready;
    read_valid <= read_taken;
    read_row[0] <= table_row[hole_read_entry];
    read_row[1] <= read_row[0];
  end

  always @(*) begin
    read_data = '0;
    {read_data[`ATK_SQR_REVEAL_TQ], read_data[`ATK_SQR_REVEAL_LINE], read_data[`ATK_SQR_REVEAL_PACKET_TQ]} =
        read_row[1];
  end

  // RECORDS SEEN
  typedef struct {
    logic [1:0] ring;
    logic [7:0] kind;
    logic [2:0] reason;
    logic [1:0] line;
    logic [63:0] first;
    logic [63:0] last;
    logic [TQ_W-1:0] tq;
  } record_t;

  record_t seen[$];
  int errors = 0;

  always @(posedge clk) begin
    if (!rst && m_rec_valid && m_rec_ready) begin
      record_t one;
      one.ring = m_rec_ring;
      one.kind = m_rec_data[`ATK_REC_KIND];
      one.reason = m_rec_data[`ATK_RF_LOST_REASON];
      one.line = m_rec_data[`ATK_REC_FEED2];
      one.first = m_rec_data[`ATK_REC_SEQ_FIRST];
      one.last = m_rec_data[`ATK_REC_SEQ_LAST];
      one.tq = m_rec_data[`ATK_REC_TQ_EVENT];
      seen.push_back(one);
      if (m_rec_data[`ATK_REC_FEED] !== 8'd3) begin
        errors++;
        $display("FAIL: record of feed %0d", m_rec_data[`ATK_REC_FEED]);
      end
    end
  end

  task automatic expect_record(input logic [1:0] ring, input logic [7:0] kind, input logic [2:0] reason,
                               input logic [1:0] line, input longint first, input longint last,
                               input logic [TQ_W-1:0] tq);
    record_t one;
    if (seen.size() == 0) begin
      errors++;
      $display("FAIL: no record, expected kind %0d %0d to %0d", kind, first, last);
      return;
    end
    one = seen.pop_front();
    if (one.ring !== ring || one.kind !== kind || one.reason !== reason || one.line !== line ||
        one.first !== first || (kind != `ATK_RK_REORDER && one.last !== last) || one.tq !== tq) begin
      errors++;
      $display("FAIL: record ring %0d kind %0d reason %0d line %0d %0d to %0d tq %0d, expected %0d %0d %0d %0d %0d to %0d tq %0d",
               one.ring, one.kind, one.reason, one.line, one.first, one.last, one.tq, ring, kind, reason, line,
               first, last, tq);
    end
  endtask

  task automatic expect_none(input string when);
    if (seen.size() != 0) begin
      errors++;
      $display("FAIL: %0d records %s, first kind %0d from %0d", seen.size(), when, seen[0].kind, seen[0].first);
      seen.delete();
    end
  endtask

  task automatic heartbeat(input int key, input int line, input int packet);
    @(negedge clk);
    decision_valid = 1'b1;
    decision_data = '0;
    decision_data[`ATK_SQD_KIND] = `ATK_EV_PKT;
    decision_data[`ATK_SQD_HEARTBEAT] = 1'b1;
    decision_data[`ATK_SQD_LINE] = line[1:0];
    decision_start = '0;
    decision_start[`ATK_SQS_KEY] = K_W'(key);
    decision_start[`ATK_SQS_START_TQ] = now_tq;
    decision_start[`ATK_SQS_LINE] = line[1:0];
    decision_start[`ATK_SQS_PACKET_TQ] = TQ_W'(packet);
    @(negedge clk);
    decision_valid = 1'b0;
  endtask

  // the engine takes a step request, and the R stage applies it
  task automatic take_step(input int from, input int to, input logic [2:0] reason, output bit taken);
    int cycles = 0;
    taken = 1'b0;
    while (!step_valid && cycles < 400) begin
      @(negedge clk);
      cycles++;
    end
    if (!step_valid) return;
    taken = 1'b1;
    if (step_data[`ATK_SQT_TO] !== K_W'(to) || step_data[`ATK_SQT_REASON] !== reason) begin
      errors++;
      $display("FAIL: step to %0d reason %0d, expected %0d reason %0d", step_data[`ATK_SQT_TO],
               step_data[`ATK_SQT_REASON], to, reason);
    end
    step_ready = 1'b1;
    @(negedge clk);
    step_ready = 1'b0;
    @(negedge clk);
    apply_loss(from, to, reason, 1'b0, 0, 0, '0);
  endtask

  task automatic apply_loss(input int from, input int to, input logic [2:0] reason, input bit declarer,
                            input int line, input int packet, input logic [TQ_W-1:0] start_time);
    lost_valid = 1'b1;
    lost_from = K_W'(from);
    lost_to = K_W'(to);
    lost_tag = '0;
    lost_tag[`ATK_SQL_REASON] = reason;
    lost_tag[`ATK_SQL_DECLARER] = declarer;
    lost_tag[`ATK_SQL_LINE] = line[1:0];
    lost_tag[`ATK_SQL_PACKET_TQ] = TQ_W'(packet);
    lost_tag[`ATK_SQL_START_TQ] = start_time;
    run_last = K_W'(to);
    @(negedge clk);
    lost_valid = 1'b0;
  endtask

  // a window-full loss below L, with L named by its entry
  task automatic named_loss(input int from, input int to, input int entry);
    lost_valid = 1'b1;
    lost_from = K_W'(from);
    lost_to = K_W'(to);
    lost_tag = '0;
    lost_tag[`ATK_SQL_REASON] = `ATK_LR_WINDOW;
    lost_tag[`ATK_SQL_DECLARER] = 1'b1;
    lost_tag[`ATK_SQL_LINE] = 2'd2;
    lost_tag[`ATK_SQL_PACKET_TQ] = 40'd888;
    lost_tag[`ATK_SQL_START_TQ] = now_tq;
    lost_tag[`ATK_SQL_LOWEST_SENT] = 1'b1;
    lost_tag[`ATK_SQL_LOWEST_VALID] = 1'b1;
    lost_tag[`ATK_SQL_LOWEST_ENTRY] = entry[`ATK_SEQ_ENTRY_W-1:0];
    run_last = K_W'(to);
    @(negedge clk);
    lost_valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // a row as the slot table writes it, with its reveal time, line and packet time
  task automatic write_row(input int entry, input logic [TQ_W-1:0] reveal, input int line, input int packet);
    write_valid = 1'b1;
    write_entry = entry[`ATK_SEQ_ENTRY_W-1:0];
    write_reveal = {reveal, line[1:0], TQ_W'(packet)};
    @(negedge clk);
    write_valid = 1'b0;
  endtask

  task automatic show_lowest(input int entry, input int key);
    lowest = '0;
    lowest[`ATK_SQM_VALID] = 1'b1;
    lowest[`ATK_SQM_ENTRY] = entry[`ATK_SEQ_ENTRY_W-1:0];
    lowest[`ATK_SQM_KEY] = K_W'(key);
  endtask

  // The read of L or of a named entry is taken in this cycle.
  task automatic expect_read(input int entry);
    #1;
    if (hole_read_valid !== 1'b1 || hole_read_entry !== entry[`ATK_SEQ_ENTRY_W-1:0]) begin
      errors++;
      $display("FAIL: no read of entry %0d in this cycle", entry);
    end
  endtask

  // a reset between cases, with context 0 in front and its R + 1 and E at key
  task automatic restart(input int key);
    rst = 1'b1;
    lowest = '0;
    front_ctx = 1'b0;
    lowest_ctx = 1'b0;
    run_last = K_W'(key - 1);
    expected_key = K_W'(key);
    expected_full = BASE + 64'(key);
    idle(3);
    rst = 1'b0;
    idle(2);
    seen.delete();
  endtask

  initial begin
    bit taken;
    logic [TQ_W-1:0] mark_time;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    idle(2);

    // HEARTBEAT HOLE THROUGH BOTH TIMEOUTS
    // R + 1 is 100 and heartbeat 110 opens 100-109: a gap record after 10 ns,
    // a loss request after 20 ns, and a lost record without a second gap.
    heartbeat(110, 1, 777);
    idle(1);
    if (mark_valid[0] !== 1'b1 || mark_key[K_W-1:0] !== K_W'(110)) begin
      errors++;
      $display("FAIL: mark %b %0d, expected 110", mark_valid[0], mark_key[K_W-1:0]);
    end
    idle(4);
    expect_none("before the reorder timeout");
    idle(16);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd1, BASE + 100, BASE + 109, 777);
    take_step(100, 109, `ATK_LR_TIMEOUT, taken);
    if (!taken) begin
      errors++;
      $display("FAIL: no loss request for 100-109");
    end
    idle(12);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_TIMEOUT, 2'd1, BASE + 100, BASE + 109, 777);
    expect_none("after the timeout loss");
    if (mark_valid[0] !== 1'b0) begin
      errors++;
      $display("FAIL: mark still set after R + 1 reached it");
    end

    // WINDOW LOSS CUT AT THE MARK
    // R + 1 is 110, heartbeat 120 at T1, and a window-full start at 130 that
    // started later declares 110-129: two pieces, each with a gap and a lost
    // record, the lower one revealed by the heartbeat and the upper one by
    // the declaring start.
    heartbeat(120, 0, 999);
    mark_time = now_tq;
    idle(3);
    apply_loss(110, 129, `ATK_LR_WINDOW, 1'b1, 2, 888, now_tq);
    idle(24);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, BASE + 110, BASE + 119, 999);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd0, BASE + 110, BASE + 119, 999);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd2, BASE + 120, BASE + 129, 888);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd2, BASE + 120, BASE + 129, 888);
    expect_none("after the window loss");

    // IMMEDIATE LOSS
    // Both timeouts zero: heartbeat 140 gives the gap record of 130-139 at
    // once and then a loss request with the immediate reason.
    reorder_to = 32'd0;
    recover_to = 32'd0;
    heartbeat(140, 2, 444);
    take_step(130, 139, `ATK_LR_IMMEDIATE, taken);
    if (!taken) begin
      errors++;
      $display("FAIL: no immediate loss request");
    end
    idle(12);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd2, BASE + 130, BASE + 139, 444);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_IMMEDIATE, 2'd2, BASE + 130, BASE + 139, 444);
    expect_none("after the immediate loss");

    // HOLE BELOW L
    // R + 1 is 140 and L (entry 5) starts at 150. Its row gives the reveal,
    // and the gap record of 140-149 carries the row's line and packet time.
    // E stands above the hole, so its record counts back from E.
    expected_key = K_W'(160);
    expected_full = BASE + 64'd160;
    reorder_to = 32'd10;
    recover_to = 32'd1000;
    table_row[5] = {now_tq, 2'd1, 40'd555};
    lowest = '0;
    lowest[`ATK_SQM_VALID] = 1'b1;
    lowest[`ATK_SQM_ENTRY] = 7'd5;
    lowest[`ATK_SQM_KEY] = K_W'(150);
    idle(8);
    expect_none("before L's hole is due");
    idle(14);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd1, BASE + 140, BASE + 149, 555);
    idle(20);
    expect_none("with the hole reported");
    lowest = '0;

    // WINDOW LOSS BELOW A NEW L
    // The loss names L (entry 9), which the unit knows only from the row the
    // slot table wrote two cycles before. L's reveal is older than the
    // declaring start, so both records of 200-204 carry L's line and packet
    // time.
    run_last = K_W'(199);
    idle(2);
    @(negedge clk);
    write_valid = 1'b1;
    write_entry = 7'd9;
    write_reveal = {now_tq - 40'd40, 2'd1, 40'd4242};
    @(negedge clk);
    write_valid = 1'b0;
    idle(1);
    named_loss(200, 204, 9);
    idle(12);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd1, BASE + 200, BASE + 204, 4242);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd1, BASE + 200, BASE + 204, 4242);
    expect_none("after the loss below the new L");

    // The named entry 11 is neither among the recent rows nor the row read
    // for L, so the unit reads its row before the records go out.
    table_row[11] = {now_tq - 40'd80, 2'd0, 40'd3131};
    idle(8);
    named_loss(205, 209, 11);
    idle(14);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, BASE + 205, BASE + 209, 3131);
    expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd0, BASE + 205, BASE + 209, 3131);
    expect_none("after the loss that read L's row");

    // REORDER DROP
    @(negedge clk);
    decision_valid = 1'b1;
    decision_data = '0;
    decision_data[`ATK_SQD_KIND] = `ATK_EV_PKT;
    decision_data[`ATK_SQD_REORDER] = 1'b1;
    decision_data[`ATK_SQD_DROP] = 1'b1;
    decision_data[`ATK_SQD_LINE] = 2'd1;
    decision_start = '0;
    decision_start[`ATK_SQS_FIRST] = 64'h1234_5678_9abc;
    decision_start[`ATK_SQS_COUNT] = 16'd5;
    decision_start[`ATK_SQS_PACKET_TQ] = 40'd321;
    @(negedge clk);
    decision_valid = 1'b0;
    idle(4);
    if (seen.size() != 0 && seen[0].kind == `ATK_RK_REORDER && seen[0].last !== 64'd5) begin
      errors++;
      $display("FAIL: reorder drop count %0d", seen[0].last);
    end
    expect_record(`ATK_RING_OVERFLOW, `ATK_RK_REORDER, 3'd0, 2'd1, 64'h1234_5678_9abc, 0, 321);
    expect_none("after the reorder drop");

    // L'S ENTRY FREED AND TAKEN AGAIN
    // Session S1 in context 0 (base 100) holds 111 (key 11) in entry 2, and
    // its row is read for the hole 101-110. The hole is filled. Much later
    // session S2 in context 1 (base 1) holds 12, also key 11, in the same
    // entry. The hole 2-11 takes its reveal from the new row, so its gap
    // record is due 200 ns after the new row's start and carries its line
    // and packet time. The fill comes before the loss is due.
    restart(1);
    reorder_to = 32'd200;
    recover_to = 32'd200;
    run_last = K_W'(0);
    expected_key = K_W'(1);
    expected_full = 64'd101;
    write_row(2, now_tq, 1, 300);
    show_lowest(2, 11);
    idle(20);
    expect_none("while S1's hole is young");
    run_last = K_W'(11);
    expected_key = K_W'(12);
    expected_full = 64'd112;
    lowest = '0;
    idle(450);
    expect_none("after S1's hole was filled");

    init_valid = 1'b1;
    init_ctx = 1'b1;
    run_last_1 = K_W'(0);
    expected_key_1 = K_W'(1);
    expected_full_1 = 64'd2;
    front_ctx = 1'b1;
    lowest_ctx = 1'b1;
    @(negedge clk);
    init_valid = 1'b0;
    idle(4);
    write_row(2, now_tq, 0, 5000);
    show_lowest(2, 11);
    idle(190);
    expect_none("before S2's hole is due");
    idle(30);
    expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, 2, 11, 5000);
    run_last_1 = K_W'(11);
    expected_key_1 = K_W'(12);
    expected_full_1 = 64'd13;
    lowest = '0;
    idle(250);
    expect_none("after S2's hole was filled");
    init_ctx = 1'b0;

    // A ROW WRITE WHILE L'S READ IS IN FLIGHT
    // Entry 4 holds an old row when L (key 411) is read, and the new row is
    // written in the cycle of the read, a cycle later or in the cycle the
    // row comes back. The hole 400-410 takes its reveal from the new row.
    for (int delay = 0; delay < 3; delay++) begin
      restart(400);
      reorder_to = 32'd100;
      recover_to = 32'd100;
      write_row(4, now_tq - 40'd1600, 1, 3100 + delay);
      idle(4);
      show_lowest(4, 411);
      expect_read(4);
      idle(delay);
      write_row(4, now_tq, 0, 3200 + delay);
      idle(90);
      expect_none($sformatf("before the hole of the row written %0d cycles after the read is due", delay));
      idle(30);
      expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, BASE + 400, BASE + 410, 3200 + delay);
      run_last = K_W'(411);
      lowest = '0;
      idle(10);
      expect_none("after the hole below entry 4 was filled");
    end

    // A LOSS NAMING AN ENTRY TAKEN AGAIN
    // The unit keeps the row of entry 9 (key 505), which is then written
    // again. A window-full loss of 500-504 names entry 9 more than four
    // cycles later, with L at entry 9 again or elsewhere. The records carry
    // the line and packet time of the new row, which is older than the
    // declaring start.
    for (int away = 0; away < 2; away++) begin
      restart(500);
      reorder_to = 32'd1000;
      recover_to = 32'd1000;
      write_row(9, now_tq - 40'd8, 1, 5100 + away);
      show_lowest(9, 505);
      idle(10);
      if (away) lowest = '0;
      write_row(9, now_tq - 40'd4, 0, 5200 + away);
      idle(10);
      named_loss(500, 504, 9);
      idle(16);
      expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, BASE + 500, BASE + 504, 5200 + away);
      expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd0, BASE + 500, BASE + 504, 5200 + away);
      expect_none("after the loss naming entry 9");
    end

    // A ROW WRITE WHILE A LOSS READS ITS NAMED ENTRY
    // Entry 11 is neither kept nor recent when a window-full loss of 600-604
    // names it, and its new row is written in the cycle of the unit's read,
    // a cycle later or in the cycle the row comes back. The records carry
    // the new row's line and packet time.
    for (int delay = 0; delay < 3; delay++) begin
      restart(600);
      write_row(11, now_tq - 40'd80, 1, 6100 + delay);
      idle(8);
      named_loss(600, 604, 11);
      expect_read(11);
      idle(delay);
      write_row(11, now_tq - 40'd40, 0, 6200 + delay);
      idle(16);
      expect_record(`ATK_RING_GAP, `ATK_RK_GAP, 3'd0, 2'd0, BASE + 600, BASE + 604, 6200 + delay);
      expect_record(`ATK_RING_GAP, `ATK_RK_LOST, `ATK_LR_WINDOW, 2'd0, BASE + 600, BASE + 604, 6200 + delay);
      expect_none($sformatf("after the loss whose row was written %0d cycles after the read", delay));
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
