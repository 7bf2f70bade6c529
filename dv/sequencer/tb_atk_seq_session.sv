`timescale 1ns / 1ps
`include "atk_seq_defs.vh"

// Sessions and open packets: session classes, keys, drain and its early end,
// the cut at the drain end, the flush end and a takeback, case by case from
// the specification's session rules.
module tb;

  localparam int K_W = `ATK_SEQ_KEY_W;
  localparam int EV_W = `ATK_EV_W;
  localparam int START_SEQ = 1;
  localparam int DRAIN_NS = 100;
  localparam int SILENCE_NS = 300;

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
  logic [`ATK_TQ_W-1:0] now_tq;
  logic [`ATK_TQ_W-1:0] now_tq_next;
  logic [2:0] ev_valid;
  logic [3*EV_W-1:0] ev_data;
  logic [2:0] ev_abandon;
  logic [2*K_W-1:0] expected_key;
  logic [2*`ATK_SEQ_W-1:0] expected_full;
  logic [`ATK_SEQ_COUNT_W-1:0] count;
  logic [1:0] empty;
  logic [1:0] mark_valid;
  logic release_settled;
  logic start_valid;
  logic [`ATK_SQS_W-1:0] start_data;
  logic class_ctx, class_drop, class_far;
  logic [K_W-1:0] class_key;
  logic init_valid, init_ctx;
  logic [K_W-1:0] init_key;
  logic [`ATK_SEQ_W-1:0] init_full;
  logic cur_ctx, old_open, old_flush, flush_end;
  logic cnt_stale, cnt_session;
  logic [2:0] msg_valid, msg_ctx, msg_drop, msg_far;
  logic [3*K_W-1:0] msg_key;
  logic [2:0] end_valid;
  logic [2:0] close_valid;
  logic [3*`ATK_SQE_W-1:0] close_data;

  atk_seq_session u_session (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (feed_enable),
      .start_seq      (64'(START_SEQ)),
      .silence_to     (32'(SILENCE_NS)),
      .drain_to       (32'(DRAIN_NS)),
      .now_tq         (now_tq),
      .now_tq_next    (now_tq_next),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .ev_abandon     (ev_abandon),
      .expected_key   (expected_key),
      .expected_full  (expected_full),
      .count          (count),
      .empty          (empty),
      .mark_valid     (mark_valid),
      .release_settled(release_settled),
      .start_valid    (start_valid),
      .start_data     (start_data),
      .class_ctx      (class_ctx),
      .class_drop     (class_drop),
      .class_far      (class_far),
      .class_key      (class_key),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .init_key       (init_key),
      .init_full      (init_full),
      .cur_ctx        (cur_ctx),
      .old_open       (old_open),
      .old_flush      (old_flush),
      .flush_end      (flush_end),
      .cnt_stale      (cnt_stale),
      .cnt_session    (cnt_session)
  );

  for (genvar line = 0; line < 3; line++) begin : g_open
    atk_seq_open u_open (
        .clk        (clk),
        .rst        (rst),
        .feed_enable(feed_enable),
        .now_tq     (now_tq_next),
        .cur_ctx    (cur_ctx),
        .old_flush  (old_flush),
        .ev_valid   (ev_valid[line]),
        .ev_data    (ev_data[line*EV_W+:EV_W]),
        .ev_abandon (ev_abandon[line]),
        .class_ctx  (class_ctx),
        .class_drop (class_drop),
        .class_far  (class_far),
        .class_key  (class_key),
        .msg_valid  (msg_valid[line]),
        .msg_ctx    (msg_ctx[line]),
        .msg_drop   (msg_drop[line]),
        .msg_far    (msg_far[line]),
        .msg_key    (msg_key[line*K_W+:K_W]),
        .end_valid  (end_valid[line]),
        .close_valid(close_valid[line]),
        .close_data (close_data[line*`ATK_SQE_W+:`ATK_SQE_W])
    );
  end

  // BLOCK TIME
  // now_tq_next is the value of the next cycle, 4 tq units (1 ns) a cycle.
  always @(posedge clk) begin
    if (rst) now_tq <= '0;
    else now_tq <= now_tq_next;
  end

  assign now_tq_next = rst ? '0 : now_tq + `ATK_TQ_W'(4);

  // E OF EACH CONTEXT
  // The release step sets a context's E at its set-up; the test moves it by
  // hand where a case needs it.
  logic [K_W-1:0] e_key[2];
  logic [63:0] e_full[2];

  always @(posedge clk) begin
    if (init_valid) begin
      e_key[init_ctx]  <= init_key;
      e_full[init_ctx] <= init_full;
    end
  end

  assign expected_key  = {e_key[1], e_key[0]};
  assign expected_full = {e_full[1], e_full[0]};

  // COUNTS
  int stale_count = 0;
  int session_count = 0;

  always @(posedge clk) begin
    if (!rst && cnt_stale) stale_count++;
    if (!rst && cnt_session) session_count++;
  end

  // EVENTS
  function automatic logic [EV_W-1:0] event_of(logic [1:0] kind, int line, logic [79:0] session, longint first,
                                                int number, bit heartbeat, int cell_id);
    logic [EV_W-1:0] data = '0;
    data[`ATK_EV_KIND] = kind;
    data[`ATK_EV_LINE] = 2'(line);
    data[`ATK_EV_HEARTBEAT] = heartbeat;
    data[`ATK_EV_CELL] = `ATK_CELL_W'(cell_id);
    data[`ATK_EV_TQ] = now_tq;
    data[`ATK_EV_COUNT] = 16'(number);
    data[`ATK_EV_SEQ] = 64'(first);
    data[`ATK_EV_SESSION] = session;
    return data;
  endfunction

  task automatic send(int line, logic [EV_W-1:0] data, bit abandon = 1'b0);
    @(negedge clk);
    ev_valid <= 3'b000;
    ev_valid[line] <= 1'b1;
    ev_data[line*EV_W+:EV_W] <= data;
    ev_abandon <= 3'b000;
    ev_abandon[line] <= abandon;
    @(negedge clk);
    ev_valid <= 3'b000;
    ev_abandon <= 3'b000;
  endtask

  task automatic pkt(int line, logic [79:0] session, longint first, int number, int cell_id = 0);
    send(line, event_of(`ATK_EV_PKT, line, session, first, number, 1'b0, cell_id));
  endtask

  task automatic msg(int line, int index);
    logic [EV_W-1:0] data = '0;
    data[`ATK_EV_KIND] = `ATK_EV_MSG;
    data[`ATK_EV_LINE] = 2'(line);
    data[`ATK_EV_INDEX] = 16'(index);
    send(line, data);
  endtask

  task automatic pkt_end(int line, int valid, bit trunc);
    logic [EV_W-1:0] data = '0;
    data[`ATK_EV_KIND] = `ATK_EV_END;
    data[`ATK_EV_LINE] = 2'(line);
    data[`ATK_EV_INDEX] = 16'(valid);
    data[`ATK_EV_TRUNC] = trunc;
    send(line, data);
  endtask

  // The start bus of the event just sent, a cycle after its line stage.
  task automatic expect_start(string name, logic [1:0] class_value, bit ctx, longint key, int number, bit change);
    if (!start_valid) begin
      fail($sformatf("%s: no start on the start bus", name));
      return;
    end
    if (start_data[`ATK_SQS_CLASS] !== class_value)
      fail($sformatf("%s: class %0d, expected %0d", name, start_data[`ATK_SQS_CLASS], class_value));
    if (class_value == `ATK_SQC_SEQUENCED) begin
      if (start_data[`ATK_SQS_CTX] !== ctx) fail($sformatf("%s: context %0d, expected %0d", name,
                                                          start_data[`ATK_SQS_CTX], ctx));
      if (start_data[`ATK_SQS_KEY] !== K_W'(key))
        fail($sformatf("%s: key %0d, expected %0d", name, start_data[`ATK_SQS_KEY], key));
      if (start_data[`ATK_SQS_LAST] !== K_W'(key + number - 1))
        fail($sformatf("%s: last key %0d, expected %0d", name, start_data[`ATK_SQS_LAST], key + number - 1));
    end
    if (start_data[`ATK_SQS_CHANGE] != change) fail($sformatf("%s: change flag %0d", name, start_data[`ATK_SQS_CHANGE]));
  endtask

  // Samples the start bus in the cycle after the event's line stage.
  logic start_seen_valid;
  logic [`ATK_SQS_W-1:0] start_seen;

  task automatic start(string name, int line, logic [79:0] session, longint first, int number,
                       logic [1:0] class_value, bit ctx, longint key, bit change);
    @(negedge clk);
    ev_valid <= 3'b000;
    ev_valid[line] <= 1'b1;
    ev_data[line*EV_W+:EV_W] <= event_of(`ATK_EV_PKT, line, session, first, number, 1'b0, 0);
    ev_abandon <= 3'b000;
    @(negedge clk);
    ev_valid <= 3'b000;
    expect_start(name, class_value, ctx, key, number, change);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // CASES
  localparam logic [79:0] S1 = 80'h51;
  localparam logic [79:0] S2 = 80'h52;
  localparam logic [79:0] S3 = 80'h53;

  task automatic reset_all();
    rst <= 1'b1;
    feed_enable <= 1'b1;
    ev_valid <= 3'b000;
    ev_abandon <= 3'b000;
    ev_data <= '0;
    count <= '0;
    empty <= 2'b11;
    mark_valid <= 2'b00;
    release_settled <= 1'b1;
    idle(4);
    rst <= 1'b0;
    idle(2);
  endtask

  // Waits for the flush to end once the old context is empty and settled.
  task automatic flush_out(string name);
    int waited = 0;
    while (old_open && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (old_open) fail($sformatf("%s: flush did not end", name));
    else if (waited < 6) fail($sformatf("%s: flush ended after %0d quiet cycles", name, waited));
  endtask

  task automatic case_sessions();
    reset_all();

    // The first session starts at its own first number, key 0.
    start("first session", 0, S1, 50, 4, `ATK_SQC_SEQUENCED, 1'b0, 0, 1'b1);
    idle(1);
    if (e_full[0] !== 50 || e_key[0] !== 0) fail("first session: E not set up at its first number");
    start("same session", 1, S1, 60, 3, `ATK_SQC_SEQUENCED, 1'b0, 10, 1'b0);

    // A new session opens the other context at START_SEQ, and the old one
    // drains.
    start("new session", 0, S2, 7, 2, `ATK_SQC_SEQUENCED, 1'b1, 6, 1'b1);
    idle(1);
    if (!old_open || old_flush || cur_ctx != 1'b1) fail("new session: old context not draining");
    if (e_full[1] !== START_SEQ || e_key[1] !== 0) fail("new session: E not set up at START_SEQ");
    empty <= 2'b10;
    start("old session in the drain", 1, S1, 64, 2, `ATK_SQC_SEQUENCED, 1'b0, 14, 1'b0);
    start("third session in the drain", 2, S3, 5, 2, `ATK_SQC_STALE, 1'b0, 0, 1'b0);

    // An old-session packet still arriving at the drain end is cut.
    pkt(1, S1, 70, 5, 33);
    msg(1, 0);
    msg(1, 1);
    while (!old_flush) @(negedge clk);
    msg(1, 2);
    if (!msg_drop[1]) fail("cut packet: a message after the drain end is not dropped");
    start("old session after the drain", 0, S1, 66, 1, `ATK_SQC_STALE, 1'b0, 0, 1'b0);
    pkt_end(1, 5, 1'b1);
    idle(4);

    // The flush ends once the old context is empty, without a mark and with
    // nothing in the release step, for six cycles. E of the old context has
    // moved meanwhile, and that is the E a takeback restores.
    e_key[0] <= K_W'(20);
    e_full[0] <= 64'd70;
    empty <= 2'b11;
    release_settled <= 1'b0;
    idle(10);
    if (!old_open) fail("flush ended while the release step was busy");
    release_settled <= 1'b1;
    flush_out("flush");
    empty <= 2'b11;

    // The previous session is stale until the current one has been silent.
    start("previous session, not silent", 2, S1, 71, 1, `ATK_SQC_STALE, 1'b0, 0, 1'b0);
    // Its takeback restores the saved E and base, so its key counts from 50.
    start("current session", 0, S2, 9, 1, `ATK_SQC_SEQUENCED, 1'b1, 8, 1'b0);
    idle(SILENCE_NS + 10);
    start("takeback", 1, S1, 75, 3, `ATK_SQC_SEQUENCED, 1'b0, 25, 1'b1);
    idle(1);
    if (e_key[0] !== 20 || e_full[0] !== 70) fail("takeback: saved E not restored");
    if (!old_open || cur_ctx != 1'b0) fail("takeback: S2 not draining");

    if (stale_count != 3) fail($sformatf("%0d stale starts counted, expected 3", stale_count));
    if (session_count != 3) fail($sformatf("%0d session changes counted, expected 3", session_count));
  endtask

  // The close bus of the cut packet and of its late END.
  int closes = 0;
  bit watch_closes = 1'b1;

  always @(posedge clk) begin
    if (!rst && watch_closes && close_valid[1]) begin
      logic [`ATK_SQE_W-1:0] c;
      c = close_data[`ATK_SQE_W+:`ATK_SQE_W];
      if (c[`ATK_SQE_CUT]) begin
        closes++;
        if (c[`ATK_SQE_COUNT] != 2 || c[`ATK_SQE_TRUNC] || c[`ATK_SQE_CTX] != 1'b0 ||
            c[`ATK_SQE_LAST] != K_W'(20 + 1) || c[`ATK_SQE_FIRST] != K_W'(20))
          fail($sformatf("cut close: count %0d trunc %0d last %0d", c[`ATK_SQE_COUNT], c[`ATK_SQE_TRUNC],
                         c[`ATK_SQE_LAST]));
      end else if (c[`ATK_SQE_LATE]) begin
        closes++;
      end
    end
  end

  // The drain ends early when the count leaves fewer than the reserve free,
  // and the numbers of a start are classed against E.
  task automatic case_early_and_classes();
    reset_all();
    start("first session", 0, S1, 1000, 4, `ATK_SQC_SEQUENCED, 1'b0, 0, 1'b1);
    idle(1);
    e_key[0] <= K_W'(100000);
    e_full[0] <= 64'd101000;
    idle(1);
    start("far below", 1, S1, 1000, 2, `ATK_SQC_SEQUENCED, 1'b0, 0, 1'b0);
    if (!start_data[`ATK_SQS_FAR]) fail("start 2^16 below E not far");
    start("near below", 1, S1, 100990, 2, `ATK_SQC_SEQUENCED, 1'b0, 99990, 1'b0);
    if (start_data[`ATK_SQS_FAR]) fail("start 10 below E far");
    start("fault", 2, S1, 101000 + (64'd1 << 31), 1, `ATK_SQC_FAULT, 1'b0, 0, 1'b0);
    start("just below a fault", 2, S1, 101000 + (64'd1 << 31) - 1, 1, `ATK_SQC_SEQUENCED, 1'b0,
          100000 + (64'd1 << 31) - 1, 1'b0);
    start("new session", 0, S2, 3, 1, `ATK_SQC_SEQUENCED, 1'b1, 2, 1'b1);
    count <= 7'(`ATK_SEQ_ENTRIES - `ATK_SEQ_FREE_RESERVE);
    idle(3);
    if (old_flush) fail("drain ended with the reserve still free");
    count <= 7'(`ATK_SEQ_ENTRIES - `ATK_SEQ_FREE_RESERVE + 1);
    idle(2);
    if (!old_flush) fail("drain did not end with fewer than the reserve free");
    count <= '0;

    // A packet of a disabled line is foreign: it starts no session.
    send(2, event_of(`ATK_EV_PKT, 2, S3, 9, 1, 1'b0, 0), 1'b1);
    expect_start("foreign", `ATK_SQC_FOREIGN, 1'b0, 0, 1, 1'b0);
    // A refused packet of another session during the flush is stale and not
    // counted.
    send(1, event_of(`ATK_EV_REFUSED, 1, S3, 9, 1, 1'b0, 0));
    expect_start("refused", `ATK_SQC_STALE, 1'b0, 0, 1, 1'b0);
    if (stale_count != 1) fail($sformatf("%0d stale starts counted, expected 1 (the fault)", stale_count));
  endtask

  initial begin
    case_sessions();
    if (closes != 2) fail($sformatf("%0d closes of the cut packet, expected the cut and its late END", closes));
    stale_count = 0;
    session_count = 0;
    watch_closes = 1'b0;
    case_early_and_classes();
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
