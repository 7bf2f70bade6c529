`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb #(
    parameter int NUM_BANKS   = 8,
    parameter int NUM_FEEDS   = 32,
    parameter int NUM_DOMAINS = 64,
    parameter int NUM_HISTS   = 64
);

  localparam int NUM_ALL = NUM_HISTS + NUM_FEEDS;
  localparam int SCRUB_WAIT = NUM_ALL * 64 + 200;
  localparam int SCRUB_CYCLES = NUM_ALL * 64;
  localparam int DRAIN_CYCLES = 4;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.302 clk = ~clk;

  logic [NUM_BANKS-1:0] js_valid;
  wire [NUM_BANKS-1:0] js_ready;
  logic [NUM_BANKS*`ATK_JS_W-1:0] js_data;
  logic [NUM_FEEDS-1:0] sk_valid;
  logic [NUM_FEEDS*`ATK_SK_W-1:0] sk_data;
  logic [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap;
  logic snapshot;
  wire swap_ready;
  logic hrd_valid;
  wire hrd_ready;
  logic [6:0] hrd_hist;
  logic [6:0] hrd_word;
  wire hrd_data_valid;
  wire [63:0] hrd_data;
  wire init_done;

  atk_delay_stats #(
      .NUM_BANKS  (NUM_BANKS),
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_HISTS  (NUM_HISTS)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .s_js_valid (js_valid),
      .s_js_ready (js_ready),
      .s_js_data  (js_data),
      .s_sk_valid (sk_valid),
      .s_sk_data  (sk_data),
      .cfg_pairmap(cfg_pairmap),
      .snapshot   (snapshot),
      .swap_ready (swap_ready),
      .s_hrd_valid(hrd_valid),
      .s_hrd_ready(hrd_ready),
      .s_hrd_hist (hrd_hist),
      .s_hrd_word (hrd_word),
      .m_hrd_valid(hrd_data_valid),
      .m_hrd_data (hrd_data),
      .init_done  (init_done)
  );

  int errors = 0;
  longint cycle = 0;
  longint held_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL");
      $fatal(1, "watchdog expired");
    end
    if (!rst && (js_valid & ~js_ready) != 0) held_cycles <= held_cycles + 1;
  end

  task automatic check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endtask

  // SWAP READY MONITOR
  // ready_gap is the number of cycles from the last pulse to the first cycle
  // with swap_ready high again.
  longint pulse_cycle = -1;
  longint ready_gap = -1;
  int pulses = 0;
  bit ready_before = 1'b0;

  always @(negedge clk) begin
    if (!rst) begin
      if (snapshot) begin
        pulses++;
        pulse_cycle = cycle;
        ready_gap = -1;
        check(ready_before, "snapshot pulse without swap_ready in the cycle before");
        check(!swap_ready, "swap_ready in the pulse cycle");
      end else if (swap_ready && ready_gap < 0 && pulse_cycle >= 0) begin
        ready_gap = cycle - pulse_cycle;
      end
      if (hrd_valid && hrd_ready) check(!swap_ready, "swap_ready in a read accept cycle");
    end
    ready_before = !rst && swap_ready;
  end

  // MODEL
  // One histogram per index, as the host should see it after the lanes are
  // merged. exp_* is the period being filled, tot_* the whole run.
  typedef struct {
    longint unsigned bin_count[64];
    longint unsigned count;
    longint signed minimum;
    longint signed maximum;
    longint unsigned sum;
  } hist_t;

  hist_t exp_h[NUM_ALL];
  hist_t tot_h[NUM_ALL];
  hist_t got_h[NUM_ALL];

  function automatic int floor_log2(longint unsigned value);
    int result;
    result = 0;
    while ((value >> (result + 1)) != 0) result++;
    return result;
  endfunction

  function automatic int join_bin(longint unsigned value);
    int top;
    if (value < 2) return int'(value);
    top = floor_log2(value);
    return 2 * top + int'((value >> (top - 1)) & 1);
  endfunction

  function automatic int skew_bin(longint signed value);
    if (value == 0) return 0;
    if (value > 0) return 1 + floor_log2(value);
    return 32 + floor_log2(-value);
  endfunction

  function automatic hist_t empty_hist();
    hist_t h;
    foreach (h.bin_count[i]) h.bin_count[i] = 0;
    h.count = 0;
    h.minimum = 0;
    h.maximum = 0;
    h.sum = 0;
    return h;
  endfunction

  function automatic hist_t with_sample(hist_t h, int bin, longint signed value);
    h.bin_count[bin]++;
    if (h.count == 0 || value < h.minimum) h.minimum = value;
    if (h.count == 0 || value > h.maximum) h.maximum = value;
    h.count++;
    h.sum += value;
    return h;
  endfunction

  function automatic hist_t merged(hist_t into, hist_t from);
    if (from.count == 0) return into;
    foreach (into.bin_count[i]) into.bin_count[i] += from.bin_count[i];
    if (into.count == 0 || from.minimum < into.minimum) into.minimum = from.minimum;
    if (into.count == 0 || from.maximum > into.maximum) into.maximum = from.maximum;
    into.count += from.count;
    into.sum += from.sum;
    return into;
  endfunction

  // Pair map: (domain, slot) to histogram (domain * 4 + slot) mod 64 for
  // domains below 40, other pairs unmapped.
  function automatic int pair_hist(int domain, int slot);
    if (domain >= 40 || domain >= NUM_DOMAINS) return -1;
    return (domain * 4 + slot) % NUM_HISTS;
  endfunction

  function automatic void model_join(int domain, int slot, longint unsigned delay);
    int h;
    h = pair_hist(domain, slot);
    if (h < 0) return;
    exp_h[h] = with_sample(exp_h[h], join_bin(delay), longint'(delay));
    tot_h[h] = with_sample(tot_h[h], join_bin(delay), longint'(delay));
  endfunction

  function automatic void model_skew(int feed, longint signed skew);
    exp_h[NUM_HISTS+feed] = with_sample(exp_h[NUM_HISTS+feed], skew_bin(skew), skew);
    tot_h[NUM_HISTS+feed] = with_sample(tot_h[NUM_HISTS+feed], skew_bin(skew), skew);
  endfunction

  // DRIVERS
  // Each bank has a queue of samples and presents the head until taken.
  typedef struct {
    int domain;
    int slot;
    longint unsigned delay;
  } join_t;

  join_t bank_q[NUM_BANKS][$];
  bit bank_busy[NUM_BANKS];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (js_valid[b] && js_ready[b]) begin
        void'(bank_q[b].pop_front());
      end
    end
    #0.1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_q[b].size() > 0) begin
        logic [`ATK_JS_W-1:0] sample;
        sample = '0;
        sample[`ATK_JS_DOMAIN] = 6'(bank_q[b][0].domain);
        sample[`ATK_JS_SLOT] = 2'(bank_q[b][0].slot);
        sample[`ATK_JS_DELAY] = 32'(bank_q[b][0].delay);
        js_data[b*`ATK_JS_W+:`ATK_JS_W] = sample;
        js_valid[b] = 1'b1;
      end else begin
        js_valid[b] = 1'b0;
      end
    end
  end

  task automatic queue_join(int b, int domain, int slot, longint unsigned delay);
    join_t item;
    item.domain = domain;
    item.slot = slot;
    item.delay = delay;
    bank_q[b].push_back(item);
    model_join(domain, slot, delay);
  endtask

  task automatic send_skews(int feeds[$], longint signed values[$]);
    @(posedge clk);
    #0.1;
    foreach (feeds[i]) begin
      logic [`ATK_SK_W-1:0] sample;
      sample = '0;
      sample[`ATK_SK_FEED] = 5'(feeds[i]);
      sample[`ATK_SK_SKEW] = 32'(values[i]);
      sk_data[feeds[i]*`ATK_SK_W+:`ATK_SK_W] = sample;
      sk_valid[feeds[i]] = 1'b1;
      model_skew(feeds[i], values[i]);
    end
    @(posedge clk);
    #0.1;
    sk_valid = '0;
  endtask

  task automatic wait_banks_empty();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) if (bank_q[b].size() > 0) busy = 1'b1;
    end while (busy);
    repeat (30) @(posedge clk);
  endtask

  // HOST READS
  task automatic read_word(int hist, int word, output logic [63:0] value);
    @(posedge clk);
    #0.1;
    hrd_valid = 1'b1;
    hrd_hist = 7'(hist);
    hrd_word = 7'(word);
    do @(posedge clk); while (!hrd_ready);
    #0.1;
    hrd_valid = 1'b0;
    do @(posedge clk); while (!hrd_data_valid);
    value = hrd_data;
  endtask

  task automatic read_hist(int index, output hist_t h);
    logic [63:0] value;
    int hist;
    hist = (index < NUM_HISTS) ? index : 64 + index - NUM_HISTS;
    for (int w = 0; w < 64; w++) begin
      read_word(hist, w, value);
      h.bin_count[w] = value;
    end
    read_word(hist, 64, value);
    h.count = value;
    read_word(hist, 65, value);
    h.minimum = longint'(value);
    read_word(hist, 66, value);
    h.maximum = longint'(value);
    read_word(hist, 67, value);
    h.sum = value;
  endtask

  // As the CSR does, the pulse goes out in the cycle after one with
  // swap_ready high. waited counts the cycles spent waiting for it.
  task automatic pulse_snapshot(output int waited);
    waited = 0;
    @(posedge clk);
    @(negedge clk);
    while (!swap_ready && waited < 2 * SCRUB_WAIT) begin
      @(negedge clk);
      waited++;
    end
    check(swap_ready, "swap_ready never rose");
    @(posedge clk);
    #0.1;
    snapshot = 1'b1;
    @(posedge clk);
    #0.1;
    snapshot = 1'b0;
  endtask

  task automatic take_snapshot();
    int waited;
    // The previous swap must have finished its scrub first.
    repeat (SCRUB_WAIT) @(posedge clk);
    pulse_snapshot(waited);
    check(waited == 0, $sformatf("swap_ready low %0d cycles after the scrub", waited));
    repeat (10) @(posedge clk);
  endtask

  function automatic bit same_hist(hist_t a, hist_t b);
    if (a.count != b.count || a.sum != b.sum) return 0;
    if (a.count != 0 && (a.minimum != b.minimum || a.maximum != b.maximum)) return 0;
    foreach (a.bin_count[i]) if (a.bin_count[i] != b.bin_count[i]) return 0;
    return 1;
  endfunction

  task automatic compare_period(string name);
    for (int i = 0; i < NUM_ALL; i++) begin
      hist_t h;
      read_hist(i, h);
      if (!same_hist(h, exp_h[i])) begin
        check(0, $sformatf("%s: histogram %0d count %0d/%0d sum %0d/%0d min %0d/%0d max %0d/%0d",
                           name, i, h.count, exp_h[i].count, h.sum, exp_h[i].sum, h.minimum,
                           exp_h[i].minimum, h.maximum, exp_h[i].maximum));
      end
      if (h.count == 0) begin
        check(h.minimum == 0 && h.maximum == 0, $sformatf("%s: empty histogram %0d min or max", name,
                                                          i));
      end
      exp_h[i] = empty_hist();
    end
  endtask

  task automatic read_period_into_total();
    for (int i = 0; i < NUM_ALL; i++) begin
      hist_t h;
      read_hist(i, h);
      got_h[i] = merged(got_h[i], h);
      exp_h[i] = empty_hist();
    end
  endtask

  // SEQUENCE
  initial begin
    int seed;
    longint held_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    js_valid = '0;
    js_data = '0;
    sk_valid = '0;
    sk_data = '0;
    snapshot = 1'b0;
    hrd_valid = 1'b0;
    hrd_hist = '0;
    hrd_word = '0;
    cfg_pairmap = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int s = 0; s < 4; s++) begin
        logic [`ATK_PM_W-1:0] entry;
        entry = '0;
        if (pair_hist(d, s) >= 0) begin
          entry[`ATK_PM_VALID] = 1'b1;
          entry[`ATK_PM_HIST] = 6'(pair_hist(d, s));
        end
        cfg_pairmap[(d*4+s)*`ATK_PM_W+:`ATK_PM_W] = entry;
      end
    end
    for (int i = 0; i < NUM_ALL; i++) begin
      exp_h[i] = empty_hist();
      tot_h[i] = empty_hist();
      got_h[i] = empty_hist();
    end
    repeat (5) @(posedge clk);
    #0.1;
    rst = 1'b0;
    wait (init_done);
    repeat (5) @(posedge clk);

    // No scrub runs after reset, so the first snapshot must swap at once and
    // a read shortly after it already returns the new period.
    $display("test first snapshot");
    begin
      hist_t h;
      int waited;
      for (int i = 0; i < 4; i++) queue_join(1 % NUM_BANKS, 9, 3, 1000 + i);
      wait_banks_empty();
      pulse_snapshot(waited);
      check(waited == 0, $sformatf("first snapshot: swap_ready low for %0d cycles", waited));
      repeat (20) @(posedge clk);
      read_hist(39, h);
      check(same_hist(h, exp_h[39]), $sformatf(
            "first snapshot: count %0d/%0d min %0d max %0d", h.count, exp_h[39].count, h.minimum,
            h.maximum));
      check(exp_h[39].count == 4, "first snapshot: model holds no samples");
      exp_h[39] = empty_hist();
    end

    // Samples of one histogram in both lanes, and one only in lane 1.
    $display("test lanes");
    for (int i = 0; i < 3; i++) queue_join(0, 1, 1, 40);
    for (int i = 0; i < 2; i++) queue_join(1, 1, 1, 900);
    queue_join(3 % NUM_BANKS, 2, 0, 7);
    queue_join(5 % NUM_BANKS, 2, 0, 123456);
    wait_banks_empty();
    take_snapshot();
    compare_period("lanes");

    // Back-to-back samples to one histogram, large enough to carry.
    $display("test back to back");
    for (int i = 0; i < 300; i++) queue_join(2, 3, 2, 32'h7FFF_FF00 + $urandom_range(255));
    for (int i = 0; i < 100; i++) queue_join(2, 3, 2, $urandom_range(3));
    wait_banks_empty();
    take_snapshot();
    compare_period("back to back");

    // Four banks of lane 0 every cycle, the lane must hold them back.
    $display("test four into one lane");
    held_before = held_cycles;
    for (int i = 0; i < 400; i++) begin
      for (int b = 0; b < NUM_BANKS; b += 2) begin
        queue_join(b, $urandom_range(47), $urandom_range(3), $urandom_range(32'h7FFF_FFFF) >>
                   $urandom_range(31));
      end
    end
    wait_banks_empty();
    check(held_cycles > held_before, "four into one lane: banks were never held");
    take_snapshot();
    compare_period("four into one lane");

    // Skew samples of every sign, several feeds in one cycle.
    $display("test skew");
    begin
      int feeds[$];
      longint signed values[$];
      feeds = '{0, 1, 2, 3};
      values = '{0, -1, 32'sh7FFF_FFFF, -64'sh8000_0000};
      send_skews(feeds, values);
      for (int i = 0; i < 200; i++) begin
        feeds.delete();
        values.delete();
        for (int f = 0; f < NUM_FEEDS; f++) begin
          if ($urandom_range(99) < 10) begin
            feeds.push_back(f);
            values.push_back(longint'($signed(32'($urandom))) >>> $urandom_range(31));
          end
        end
        send_skews(feeds, values);
        repeat (8) @(posedge clk);
      end
    end
    repeat (50) @(posedge clk);
    take_snapshot();
    compare_period("skew");

    // Traffic on every bank and feed across two snapshots. Every sample must
    // land in exactly one period.
    $display("test snapshot under traffic");
    for (int i = 0; i < NUM_ALL; i++) begin
      tot_h[i] = empty_hist();
      got_h[i] = empty_hist();
    end
    fork
      begin
        for (int c = 0; c < 3 * SCRUB_WAIT; c++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if ($urandom_range(99) < 15) begin
              queue_join(b, $urandom_range(63), $urandom_range(3), $urandom_range(1_000_000));
            end
          end
          if ($urandom_range(99) < 5) begin
            automatic int feeds[$] = {};
            automatic longint signed values[$] = {};
            feeds.push_back($urandom_range(NUM_FEEDS - 1));
            values.push_back(longint'($urandom_range(2_000_000)) - 1_000_000);
            send_skews(feeds, values);
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        take_snapshot();
        read_period_into_total();
        take_snapshot();
        read_period_into_total();
      end
    join
    wait_banks_empty();
    take_snapshot();
    read_period_into_total();
    for (int i = 0; i < NUM_ALL; i++) begin
      check(same_hist(got_h[i], tot_h[i]), $sformatf(
            "snapshot: histogram %0d over periods count %0d/%0d sum %0d/%0d", i, got_h[i].count,
            tot_h[i].count, got_h[i].sum, tot_h[i].sum));
    end

    // swap_ready stays low through the drain and the scrub after a swap.
    $display("test ready during scrub");
    begin
      for (int i = 0; i < NUM_ALL; i++) exp_h[i] = empty_hist();
      take_snapshot();
      repeat (SCRUB_WAIT) @(posedge clk);
      check(ready_gap >= SCRUB_CYCLES + DRAIN_CYCLES && ready_gap <= SCRUB_CYCLES + DRAIN_CYCLES + 4,
            $sformatf("ready during scrub: swap_ready back %0d cycles after the pulse", ready_gap));
    end

    // A snapshot asked for during the scrub waits for swap_ready. Reads in
    // the meantime still return the period before it.
    $display("test held snapshot");
    begin
      hist_t h;
      int waited;
      longint swapped;
      for (int i = 0; i < NUM_ALL; i++) exp_h[i] = empty_hist();
      for (int i = 0; i < 20; i++) queue_join(4 % NUM_BANKS, 5, 1, 300 + i);
      wait_banks_empty();
      take_snapshot();
      swapped = pulse_cycle;
      for (int i = 0; i < NUM_ALL; i++) exp_h[i] = empty_hist();
      for (int i = 0; i < 7; i++) queue_join(6 % NUM_BANKS, 5, 1, 5000);
      wait_banks_empty();
      check(!swap_ready, "held snapshot: swap_ready during the scrub");
      read_hist(21, h);
      check(h.count == 20 && h.minimum == 300 && h.maximum == 319, $sformatf(
            "held snapshot: count %0d min %0d before the scrub ended", h.count, h.minimum));
      pulse_snapshot(waited);
      check(waited > 0, "held snapshot: swap_ready high during the scrub");
      check(pulse_cycle - swapped > SCRUB_CYCLES + DRAIN_CYCLES, $sformatf(
            "held snapshot: swapped %0d cycles after the one before", pulse_cycle - swapped));
      repeat (10) @(posedge clk);
      compare_period("held snapshot");
    end

    // A read in flight holds swap_ready low, so a snapshot asked for in its
    // accept cycle swaps after it and the read returns the period before.
    $display("test snapshot during a read");
    begin
      hist_t h;
      int waited;
      logic [63:0] value;
      for (int i = 0; i < NUM_ALL; i++) exp_h[i] = empty_hist();
      for (int i = 0; i < 5; i++) queue_join(2 % NUM_BANKS, 7, 2, 70 + i);
      wait_banks_empty();
      take_snapshot();
      for (int i = 0; i < NUM_ALL; i++) exp_h[i] = empty_hist();
      for (int i = 0; i < 3; i++) queue_join(0, 7, 2, 9000 + i);
      wait_banks_empty();
      repeat (SCRUB_WAIT) @(posedge clk);
      @(posedge clk);
      fork
        read_word(30, 64, value);
        pulse_snapshot(waited);
      join
      check(value == 5, $sformatf("snapshot during a read: count %0d read in flight", value));
      check(waited > 0, "snapshot during a read: pulse while the read was in flight");
      repeat (10) @(posedge clk);
      compare_period("snapshot during a read");
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
