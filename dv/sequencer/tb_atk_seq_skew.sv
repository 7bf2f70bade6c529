`timescale 1ns / 1ps
`include "atk_seq_defs.vh"

// A/B skew history: samples, lagging copies without a partner, the depth of
// the history and its clear at a flush end, case by case from the
// specification's skew rules.
module tb;

  localparam int K_W = `ATK_SEQ_KEY_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  int errors = 0;

  task automatic fail(string text);
    $display("FAIL: %s", text);
    errors++;
  endtask

  logic decision_valid;
  logic [`ATK_SQS_W-1:0] decision_start;
  logic [`ATK_SQD_W-1:0] decision_data;
  logic clear_valid;
  logic clear_ctx;
  logic m_sk_valid;
  logic [`ATK_SK_W-1:0] m_sk_data;
  logic cnt_skew;

  atk_seq_skew #(
      .FEED(5)
  ) u_skew (
      .clk           (clk),
      .rst           (rst),
      .feed_enable   (1'b1),
      .decision_valid(decision_valid),
      .decision_data (decision_data),
      .decision_start(decision_start),
      .clear_valid   (clear_valid),
      .clear_ctx     (clear_ctx),
      .m_sk_valid    (m_sk_valid),
      .m_sk_data     (m_sk_data),
      .cnt_skew      (cnt_skew)
  );

  // A start comes with its decision and the decision's settled flag.
  logic settled_now;

  always_comb begin
    decision_data = '0;
    decision_data[`ATK_SQD_SETTLED] = settled_now;
  end

  int samples[$];
  int none[$];
  int counted = 0;

  always @(posedge clk) begin
    if (!rst && m_sk_valid) begin
      samples.push_back(int'($signed(m_sk_data[`ATK_SK_SKEW])));
      if (m_sk_data[`ATK_SK_FEED] != 5'd5) fail("sample of another feed");
    end
    if (!rst && cnt_skew) counted++;
  end

  task automatic start(int line, bit ctx, int key, int tq, bit settled, logic [1:0] class_value = `ATK_SQC_SEQUENCED,
                       bit heartbeat = 1'b0);
    @(negedge clk);
    decision_valid <= 1'b1;
    decision_start <= '0;
    decision_start[`ATK_SQS_KIND] <= `ATK_EV_PKT;
    decision_start[`ATK_SQS_HEARTBEAT] <= heartbeat;
    decision_start[`ATK_SQS_LINE] <= 2'(line);
    decision_start[`ATK_SQS_CTX] <= ctx;
    decision_start[`ATK_SQS_CLASS] <= class_value;
    decision_start[`ATK_SQS_KEY] <= K_W'(key);
    decision_start[`ATK_SQS_PACKET_TQ] <= `ATK_TQ_W'(tq);
    settled_now <= settled;
    @(negedge clk);
    decision_valid <= 1'b0;
    settled_now <= 1'b0;
  endtask

  task automatic settle();
    repeat (6) @(negedge clk);
  endtask

  task automatic expect_samples(string name, int want[$], int want_counted);
    settle();
    if (samples != want) fail($sformatf("%s: samples %p, expected %p", name, samples, want));
    if (counted != want_counted) fail($sformatf("%s: %0d lagging copies counted, expected %0d", name, counted,
                                                want_counted));
    samples.delete();
    counted = 0;
  endtask

  initial begin
    decision_valid = 1'b0;
    decision_start = '0;
    settled_now = 1'b0;
    clear_valid = 1'b0;
    clear_ctx = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // A leads by 300 units, then B leads by 100: B minus A, A leading positive.
    start(0, 1'b0, 10, 1000, 1'b0);
    start(1, 1'b0, 10, 1300, 1'b1);
    start(1, 1'b0, 20, 2000, 1'b0);
    start(0, 1'b0, 20, 2100, 1'b1);
    expect_samples("A leads, then B leads", '{300, -100}, 2);

    // The recovery line, heartbeats and stale starts are not written, and a
    // partner of the other context is no partner.
    start(2, 1'b0, 30, 3000, 1'b0);
    start(0, 1'b0, 40, 4000, 1'b0, `ATK_SQC_SEQUENCED, 1'b1);
    start(0, 1'b0, 50, 5000, 1'b0, `ATK_SQC_STALE);
    start(0, 1'b1, 60, 6000, 1'b0);
    start(1, 1'b0, 30, 3100, 1'b1);
    start(1, 1'b0, 40, 4100, 1'b1);
    start(1, 1'b0, 50, 5100, 1'b1);
    start(1, 1'b0, 60, 6100, 1'b1);
    expect_samples("starts that are not written", none, 4);

    // A partner 16 starts back is found, one 17 back has left the history.
    start(0, 1'b0, 100, 10000, 1'b0);
    start(0, 1'b0, 101, 10000, 1'b0);
    for (int k = 0; k < 15; k++) start(0, 1'b0, 200 + k, 20000, 1'b0);
    start(1, 1'b0, 100, 10050, 1'b1);
    expect_samples("a partner 17 starts back", none, 1);
    start(0, 1'b0, 300, 30000, 1'b0);
    for (int k = 0; k < 14; k++) start(0, 1'b0, 400 + k, 40000, 1'b0);
    start(1, 1'b0, 300, 30070, 1'b1);
    expect_samples("a partner 16 starts back", '{70}, 1);

    // A flush end clears its context's starts.
    start(0, 1'b1, 500, 50000, 1'b0);
    @(negedge clk);
    clear_valid <= 1'b1;
    clear_ctx <= 1'b1;
    @(negedge clk);
    clear_valid <= 1'b0;
    start(1, 1'b1, 500, 50010, 1'b1);
    expect_samples("after a flush end", none, 1);

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
