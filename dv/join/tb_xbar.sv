// Unit testbench of the join crossbar.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb;
  localparam int NUM_PORTS = 4;
  localparam int NUM_BANKS = 4;
  localparam int JOP_W = `ATK_JOP_W;
  localparam int WAIT_BOUND = NUM_PORTS + 2;  // cycles for s_jop_ready with every bank ready

  logic                       clk = 1'b0;
  logic                       rst = 1'b1;
  logic [      NUM_PORTS-1:0] s_jop_valid;
  logic [      NUM_PORTS-1:0] s_jop_ready;
  logic [NUM_PORTS*JOP_W-1:0] s_jop_data;
  logic [      NUM_BANKS-1:0] m_jop_valid;
  logic [      NUM_BANKS-1:0] m_jop_ready;
  logic [NUM_BANKS*JOP_W-1:0] m_jop_data;

  always #1.3 clk = ~clk;

  atk_join_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .s_jop_valid(s_jop_valid),
      .s_jop_ready(s_jop_ready),
      .s_jop_data (s_jop_data),
      .m_jop_valid(m_jop_valid),
      .m_jop_ready(m_jop_ready),
      .m_jop_data (m_jop_data)
  );

  // RANDOM SOURCE
  int unsigned seed;
  int unsigned rng;

  function automatic int unsigned next_random();
    if (rng == 0) rng = 32'h1;
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return next_random() % range;
  endfunction

  // STIMULUS
  // Every operation carries its source and number in the fingerprint field,
  // so the scoreboard can name it at the bank.
  int unsigned live_percent;
  int unsigned ready_percent;
  int unsigned bank_spread;  // banks in use, 1 sends everything to bank 0
  int unsigned next_number[NUM_PORTS];
  int errors = 0;
  int shown = 0;

  function automatic bit [JOP_W-1:0] make_op(int port, int number);
    bit [JOP_W-1:0] op = '0;
    op[`ATK_JOP_FP] = {8'(port), 8'd0, 32'(number)};
    op[`ATK_JOP_BANK] = 3'(pick(bank_spread));
    op[`ATK_JOP_TQ] = 40'(next_random());
    return op;
  endfunction

  task automatic fail(string text);
    errors++;
    if (shown < 20) $display("ERROR: %s", text);
    shown++;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst) begin
        s_jop_valid[p] <= 1'b0;
      end else begin
        if (!s_jop_valid[p] || s_jop_ready[p]) begin
          if (pick(100) < live_percent) begin
            s_jop_valid[p] <= 1'b1;
            s_jop_data[p*JOP_W+:JOP_W] <= make_op(p, next_number[p]);
            next_number[p]++;
          end else begin
            s_jop_valid[p] <= 1'b0;
          end
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) m_jop_ready[b] <= (pick(100) < ready_percent);
  end

  // SCOREBOARD
  // Expected order at a bank is the order of acceptance at the inputs,
  // ordered by cycle and then by source. While no bank queue fills this
  // order is exact; under backpressure only each source's own order is kept.
  bit [JOP_W-1:0] expected[NUM_BANKS][$];
  bit             exact_order;
  int             wait_cycles[NUM_PORTS];
  int             max_wait;
  longint         accepted = 0;
  longint         delivered = 0;
  int             last_number[NUM_BANKS][NUM_PORTS];

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [JOP_W-1:0] op;
        if (s_jop_valid[p] && s_jop_ready[p]) begin
          op = s_jop_data[p*JOP_W+:JOP_W];
          expected[int'(op[`ATK_JOP_BANK])].push_back(op);
          accepted++;
        end
        if (s_jop_valid[p] && !s_jop_ready[p]) begin
          wait_cycles[p]++;
          if (wait_cycles[p] > max_wait) max_wait = wait_cycles[p];
        end else begin
          wait_cycles[p] = 0;
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (m_jop_valid[b] && m_jop_ready[b]) begin
          bit [JOP_W-1:0] op;
          int index;
          int port;
          int number;
          op = m_jop_data[b*JOP_W+:JOP_W];
          port = int'(op[47:40]);
          number = int'(op[31:0]);
          delivered++;
          if (int'(op[`ATK_JOP_BANK]) != b) fail($sformatf("bank %0d got an op for bank %0d", b, op[`ATK_JOP_BANK]));
          if (last_number[b][port] >= 0 && number <= last_number[b][port])
            fail($sformatf("bank %0d: source %0d out of order", b, port));
          last_number[b][port] = number;
          index = -1;
          foreach (expected[b][i]) if (index < 0 && expected[b][i] == op) index = i;
          if (index < 0) fail($sformatf("bank %0d: op %h never accepted or delivered twice", b, op));
          else begin
            if (exact_order && index != 0)
              fail($sformatf("bank %0d: op %h overtook %0d earlier ops", b, op, index));
            expected[b].delete(index);
          end
        end
      end
    end
  end

  task automatic run_phase(string name, int cycles, int live, int ready, int spread, bit exact);
    live_percent = live;
    ready_percent = ready;
    bank_spread = spread;
    exact_order = exact;
    max_wait = 0;
    repeat (cycles) @(posedge clk);
    live_percent = 0;
    ready_percent = 100;
    repeat (200) @(posedge clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (expected[b].size() != 0) fail($sformatf("%s: bank %0d lost %0d ops", name, b, expected[b].size()));
      expected[b].delete();
    end
    $display("%s: %0d accepted, %0d delivered, longest wait for ready %0d cycles", name, accepted,
             delivered, max_wait);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = (seed + 1) * 32'h9E3779B9;
    live_percent = 0;
    ready_percent = 100;
    bank_spread = NUM_BANKS;
    exact_order = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_number[p] = 0;
      wait_cycles[p] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++)
    for (int p = 0; p < NUM_PORTS; p++) last_number[b][p] = -1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // light load, every bank ready: arrival order is exact
    run_phase("light load", 4000, 20, 100, NUM_BANKS, 1'b1);

    // every source on one bank, bank always ready: the wait bound holds
    run_phase("one bank", 4000, 100, 100, 1, 1'b0);
    if (max_wait > WAIT_BOUND) fail($sformatf("a source waited %0d cycles, bound %0d", max_wait, WAIT_BOUND));

    // random backpressure on every bank
    run_phase("backpressure", 20000, 90, 30, NUM_BANKS, 1'b0);
    run_phase("backpressure on two banks", 20000, 100, 50, 2, 1'b0);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d crossbar errors", errors);
    end
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL");
    $fatal(1, "watchdog");
  end
endmodule
