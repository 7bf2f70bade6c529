module tb;

  localparam integer NUM_PORTS = 8;
  // sof on s_sof_* in cycle k shows on now_ts in cycle k + LOAD_LAT when it loads
  localparam integer LOAD_LAT = 9;
  localparam integer HISTORY = 64;
  localparam longint unsigned HISTORY_L = 64;
  localparam longint unsigned LOAD_LAT_L = 9;

  logic                    clk = 1'b0;
  logic                    rst = 1'b1;
  logic [   NUM_PORTS-1:0] s_sof_valid;
  logic [NUM_PORTS*64-1:0] s_sof_ts;
  logic [            31:0] cfg_tick;
  logic [            31:0] cfg_resync_step;
  logic [            63:0] now_ts;
  logic                    now_valid;
  logic                    cnt_time_step;

  always #1 clk = ~clk;

  atk_timebase #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_sof_valid    (s_sof_valid),
      .s_sof_ts       (s_sof_ts),
      .cfg_tick       (cfg_tick),
      .cfg_resync_step(cfg_resync_step),
      .now_ts         (now_ts),
      .now_valid      (now_valid),
      .cnt_time_step  (cnt_time_step)
  );

  // REFERENCE MODEL
  // Candidates are taken one cycle at a time in arrival order, the newest of
  // each cycle first, against the anchor left by the cycle before.
  int              errors = 0;
  longint unsigned cycle = 0;
  bit              cand_valid[HISTORY];
  longint unsigned cand_ts[HISTORY];
  bit              model_valid = 1'b0;
  longint unsigned model_now = 0;
  longint unsigned anchor = 0;
  bit              pending_load[HISTORY];
  longint unsigned pending_value[HISTORY];
  bit              pending_step[HISTORY];
  int              model_steps = 0;
  int              dut_steps = 0;
  int              loads = 0;
  longint          max_ahead = 0;
  string           phase = "start";

  function automatic bit newer(input longint unsigned a, input longint unsigned b);
    longint d;
    d = longint'(a - b);
    return d > 0;
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0d (%s): %s", cycle, phase, text);
    if (errors > 20) begin
      $display("FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // decide a candidate LOAD_LAT - 1 cycles after it arrives
  task automatic model_cycle();
    int slot;
    longint d;
    longint unsigned step_q;
    slot = int'((cycle + 1) % HISTORY_L);
    pending_load[slot] = 1'b0;
    pending_step[slot] = 1'b0;
    if (cycle >= LOAD_LAT_L - 1) begin
      int from;
      from = int'((cycle - (LOAD_LAT_L - 1)) % HISTORY_L);
      if (cand_valid[from]) begin
        d = longint'(cand_ts[from] - anchor);
        step_q = longint'(cfg_resync_step) << 16;
        if (!model_valid || d > 0 || (d < 0 && longint'(-d) > longint'(step_q))) begin
          pending_load[slot]  = 1'b1;
          pending_value[slot] = cand_ts[from];
          pending_step[slot]  = model_valid && d < 0;
          anchor              = cand_ts[from];
        end
      end
    end
  endtask

  // DRIVE AND CHECK
  longint unsigned true_ts;
  longint unsigned true_tick;
  int              sof_rate;
  int              jitter_ns;
  bit              send_old;
  bit              send_step;
  longint unsigned sof_override;
  logic [31:0]     tick_applied;
  logic [31:0]     tick_registered;
  logic [31:0]     tick_before;

  always @(negedge clk) begin
    longint unsigned best;
    bit any;
    int slot;
    if (!rst) begin
      cycle++;
      true_ts = true_ts + true_tick;

      // check the DUT against the model for this cycle
      slot = int'(cycle % HISTORY_L);
      if (pending_load[slot]) begin
        model_now   = pending_value[slot];
        model_valid = 1'b1;
        loads++;
        if (pending_step[slot]) model_steps++;
      end else if (model_valid) begin
        model_now = model_now + {32'd0, tick_before};
      end
      if (now_valid !== model_valid) fail($sformatf("now_valid %0d, want %0d", now_valid, model_valid));
      else if (!model_valid && now_ts !== 64'd0) fail($sformatf("now_ts %h before the first sof", now_ts));
      else if (model_valid && now_ts !== model_now) begin
        fail($sformatf("now_ts %h, want %h", now_ts, model_now));
      end
      if ($isunknown({now_valid, cnt_time_step, now_ts})) fail("output unknown after reset");
      if (cnt_time_step) dut_steps++;
      if (model_valid && longint'(now_ts - true_ts) > max_ahead) max_ahead = longint'(now_ts - true_ts);

      // new start-of-frame timestamps
      s_sof_valid = '0;
      any = 1'b0;
      best = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ($urandom_range(sof_rate - 1) == 0) begin
          s_sof_valid[p] = 1'b1;
          s_sof_ts[p*64+:64] = true_ts - (longint'($urandom_range(jitter_ns)) << 16);
        end
      end
      if (send_old) begin
        s_sof_valid[3] = 1'b1;
        s_sof_ts[3*64+:64] = sof_override;
        send_old = 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_sof_valid[p] && (!any || newer(s_sof_ts[p*64+:64], best))) begin
          best = s_sof_ts[p*64+:64];
          any  = 1'b1;
        end
      end
      slot = int'(cycle % HISTORY_L);
      cand_valid[slot] = any;
      cand_ts[slot]    = best;
      model_cycle();
      tick_before     = tick_registered;
      tick_registered = tick_applied;
      tick_applied    = cfg_tick;
    end
  end

  task automatic run(input string name, input int cycles);
    phase = name;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send(input longint unsigned value);
    sof_override = value;
    send_old = 1'b1;
    @(negedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < HISTORY; k++) begin
      cand_valid[k]   = 1'b0;
      pending_load[k] = 1'b0;
      pending_step[k] = 1'b0;
    end
    s_sof_valid     = '0;
    s_sof_ts        = '0;
    cfg_tick        = 32'h0002_9AAB;  // 2.6042 ns
    cfg_resync_step = 32'd1000;
    true_tick       = 64'h0002_9AAB;
    tick_applied    = cfg_tick;
    tick_registered = cfg_tick;
    tick_before     = cfg_tick;
    sof_rate        = 1 << 30;
    jitter_ns       = 0;
    send_old        = 1'b0;
    // first sof just below the wrap, 10 ms before 2^64
    true_ts         = 64'd0 - (64'd10_000_000 << 16);

    repeat (4) @(negedge clk);
    rst = 1'b0;

    // R2: the first sof loads whatever its value
    run("idle after reset", 20);
    send(true_ts);
    run("first sof below the wrap", 40);
    if (!now_valid) fail("first sof did not load");

    // newer sofs on several ports, across the wrap of 2^64
    sof_rate  = 8;
    jitter_ns = 30;
    run("eight ports across the wrap", 3000);

    // older sofs inside the step are ignored, far older ones are time steps
    sof_rate = 1 << 30;
    run("quiet", 20);
    send(true_ts - (64'd500 << 16));
    run("older inside the step", 20);
    send(true_ts - (64'd5000 << 16));
    run("time step back", 20);
    send(true_ts + (64'd3_000_000_000 << 16));
    run("jump forward", 20);
    true_ts = true_ts + (64'd3_000_000_000 << 16);
    send(true_ts - (64'd1000 << 16));
    run("older near the step", 20);
    send(true_ts - (64'd1001 << 16));
    run("older just past the step", 20);
    send(true_ts - (64'd1 << 62) - (64'd1 << 40));
    run("step back by more than 2^62", 20);
    send(true_ts);
    run("forward by more than 2^62", 20);
    send(true_ts - (64'd1 << 63) + (64'd1 << 16));
    run("just under half the range back", 20);
    send(true_ts);
    run("back to the MAC clock", 20);

    // R1: the tick is 1% fast against the MAC clock
    cfg_tick  = 32'h0002_9AAB + 32'h0000_06AE;
    sof_rate  = 24;
    jitter_ns = 0;
    run("tick 1% fast, settling", 100);
    max_ahead = -(64'sd1 << 62);
    run("tick 1% fast", 20000);
    $display("tick 1%% fast: now ahead of the MAC clock by at most %0d ps", (max_ahead * 1000) >>> 16);
    if (max_ahead > (longint'(2) << 16)) fail("block time ran ahead of the MAC timestamps");

    // random traffic with steps and a slow tick
    sof_rate = 1 << 30;
    run("quiet", 20);
    cfg_tick  = 32'h0002_9000;
    sof_rate  = 4;
    jitter_ns = 2000;
    for (int k = 0; k < 20; k++) begin
      run("random", 300);
      send(true_ts - (longint'($urandom_range(3000)) << 16));
    end
    sof_rate = 1 << 30;
    run("drain", 40);

    if (dut_steps != model_steps) fail($sformatf("time steps %0d, want %0d", dut_steps, model_steps));
    if (model_steps < 10) fail($sformatf("only %0d time steps exercised", model_steps));
    $display("%0d cycles, %0d loads, %0d time steps", cycle, loads, model_steps);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
