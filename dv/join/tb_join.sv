// Testbench of the crossbar feeding two join banks, against a one-operation-at-a-time model.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb;
  localparam int NUM_PORTS = 4;
  localparam int NUM_BANKS = 2;
  localparam int NUM_BUCKETS = 4;
  localparam int NUM_WAYS = 2;
  localparam int NUM_DOMAINS = 2;
  localparam int JOP_W = `ATK_JOP_W;
  localparam int DT_W = `ATK_DT_W;

  logic                        clk = 1'b0;
  logic                        rst = 1'b1;
  logic [       NUM_PORTS-1:0] s_jop_valid;
  logic [       NUM_PORTS-1:0] s_jop_ready;
  logic [ NUM_PORTS*JOP_W-1:0] s_jop_data;
  logic [       NUM_BANKS-1:0] bop_valid;
  logic [       NUM_BANKS-1:0] bop_ready;
  logic [ NUM_BANKS*JOP_W-1:0] bop_data;
  logic [NUM_DOMAINS*DT_W-1:0] cfg_domain;
  logic [                63:0] now_ts;
  logic [                39:0] now_tq;
  logic [       NUM_BANKS-1:0] rec_valid;
  logic [                 1:0] rec_ring    [NUM_BANKS];
  logic [               255:0] rec_data    [NUM_BANKS];
  logic [       NUM_BANKS-1:0] js_valid;
  logic [       `ATK_JS_W-1:0] js_data     [NUM_BANKS];
  logic [       NUM_BANKS-1:0] init_done;

  always #1.3 clk = ~clk;

  assign now_ts = {10'd0, now_tq, 14'd0};

  always @(posedge clk) now_tq <= rst ? 40'hFF_FFFF_FF00 : now_tq + 40'd1;

  atk_join_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
      .clk        (clk),
      .rst        (rst),
      .s_jop_valid(s_jop_valid),
      .s_jop_ready(s_jop_ready),
      .s_jop_data (s_jop_data),
      .m_jop_valid(bop_valid),
      .m_jop_ready(bop_ready),
      .m_jop_data (bop_data)
  );

  // The guard keeps the sweeper from aging any entry during the test.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [`ATK_CB_W-1:0] cnt_bank;

    atk_join_bank #(
        .BANK       (b),
        .NUM_BUCKETS(NUM_BUCKETS),
        .NUM_WAYS   (NUM_WAYS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_bank (
        .clk               (clk),
        .rst               (rst),
        .s_jop_valid       (bop_valid[b]),
        .s_jop_ready       (bop_ready[b]),
        .s_jop_data        (bop_data[b*JOP_W+:JOP_W]),
        .cfg_domain        (cfg_domain),
        .cfg_sweep_interval(16'd0),
        .cfg_aging_guard   (32'd1_000_000),
        .now_ts            (now_ts),
        .m_rec_valid       (rec_valid[b]),
        .m_rec_ring        (rec_ring[b]),
        .m_rec_data        (rec_data[b]),
        .m_rec_wait        (),
        .m_rec_credit      (1'b0),
        .m_js_valid        (js_valid[b]),
        .m_js_ready        (1'b1),
        .m_js_data         (js_data[b]),
        .init_done         (init_done[b]),
        .cnt_bank          (cnt_bank)
    );
  end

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

  // CONFIGURATION
  int unsigned dom_window[NUM_DOMAINS];
  bit [3:0] dom_members[NUM_DOMAINS];

  task automatic set_domain(int d, int unsigned window, bit [3:0] members);
    logic [DT_W-1:0] entry;
    dom_window[d] = window;
    dom_members[d] = members;
    entry = '0;
    entry[`ATK_DT_ENABLE] = 1'b1;
    entry[`ATK_DT_MEMBERS] = members;
    entry[`ATK_DT_WINDOW] = window[30:0];
    cfg_domain[d*DT_W+:DT_W] = entry;
  endtask

  // REFERENCE MODEL
  // One entry per key and bank, wherever the bank keeps it. The tests never
  // fill a bucket pair and the stash, so no entry is evicted, and nothing
  // ages.
  typedef struct {
    bit [39:0] tq;
    bit [4:0]  feed;
    bit [3:0]  mask;
    bit [1:0]  slot;
  } entry_t;

  typedef struct {
    bit [1:0]   ring;
    bit [255:0] data;
  } rec_t;

  entry_t table_of[NUM_BANKS][bit [53:0]];
  rec_t exp_rec[NUM_BANKS][$];
  bit [`ATK_JS_W-1:0] exp_js[NUM_BANKS][$];
  string last_result;
  int errors = 0;
  int shown = 0;
  longint match_count = 0;

  task automatic fail(string text);
    errors++;
    if (shown < 20) $display("ERROR: %s", text);
    shown++;
  endtask

  function automatic longint signed40(bit [39:0] v);
    return v[39] ? longint'(v) - (longint'(1) << 40) : longint'(v);
  endfunction

  function automatic void model_op(bit [JOP_W-1:0] op);
    int bank = int'(op[`ATK_JOP_BANK]) % NUM_BANKS;
    bit [5:0] dom = op[`ATK_JOP_DOMAIN];
    bit [53:0] key = {dom, op[`ATK_JOP_FP]};
    bit [1:0] slot = op[`ATK_JOP_SLOT];
    bit [3:0] slot_bit = 4'b0001 << slot;
    bit [39:0] tq = op[`ATK_JOP_TQ];
    bit [4:0] feed = op[`ATK_JOP_FEED];
    int unsigned window = dom_window[int'(dom)%NUM_DOMAINS];
    bit [3:0] members = dom_members[int'(dom)%NUM_DOMAINS];
    entry_t e;
    entry_t fresh;
    rec_t r;

    fresh.tq = tq;
    fresh.feed = feed;
    fresh.mask = slot_bit;
    fresh.slot = slot;
    r.data = '0;

    if (!table_of[bank].exists(key)) begin
      table_of[bank][key] = fresh;
      last_result = "insert";
      return;
    end

    e = table_of[bank][key];
    begin
      longint d = signed40(tq - e.tq);
      bit [1:0] late_slot;
      if (d > longint'(window) || d < -longint'(window)) begin
        r.ring = `ATK_RING_AGED;
        r.data[`ATK_REC_KIND] = `ATK_RK_UNMATCHED;
        r.data[`ATK_REC_FEED] = 8'(e.feed);
        r.data[`ATK_REC_DOMAIN] = 8'(dom);
        r.data[`ATK_REC_MASK] = 8'(e.mask);
        r.data[`ATK_REC_FP] = op[`ATK_JOP_FP];
        r.data[`ATK_REC_TQ_FIRST] = e.tq;
        r.data[`ATK_REC_DELAY] = 32'(d);
        r.data[`ATK_RF_AGED_INLINE] = 1'b1;
        exp_rec[bank].push_back(r);
        table_of[bank][key] = fresh;
        last_result = "aged";
        return;
      end
      if ((e.mask & slot_bit) != 0) begin
        last_result = "duplicate";
        return;
      end
      e.mask |= slot_bit;
      r.ring = `ATK_RING_MATCH;
      r.data[`ATK_REC_KIND] = `ATK_RK_MATCH;
      r.data[`ATK_REC_DOMAIN] = 8'(dom);
      r.data[`ATK_REC_FP] = op[`ATK_JOP_FP];
      if (d < 0) begin
        r.data[`ATK_RF_MATCH_SHIFT] = 1'b1;
        r.data[`ATK_REC_FEED] = 8'(feed);
        r.data[`ATK_REC_FEED2] = 8'(e.feed);
        r.data[`ATK_REC_TQ_FIRST] = tq;
        r.data[`ATK_REC_DELAY] = 32'(-d);
        r.data[`ATK_REC_SHIFT] = 32'(-d);
        late_slot = e.slot;
        e.tq = tq;
        e.feed = feed;
        e.slot = slot;
      end else begin
        r.data[`ATK_REC_FEED] = 8'(e.feed);
        r.data[`ATK_REC_FEED2] = 8'(feed);
        r.data[`ATK_REC_TQ_FIRST] = e.tq;
        r.data[`ATK_REC_DELAY] = 32'(d);
        late_slot = slot;
      end
      r.data[`ATK_REC_MASK] = 8'(e.mask);
      last_result = "match";
      if ((e.mask & members) == members) begin
        r.data[`ATK_RF_MATCH_COMPLETE] = 1'b1;
        table_of[bank].delete(key);
        last_result = "complete";
      end else begin
        table_of[bank][key] = e;
      end
      exp_rec[bank].push_back(r);
      exp_js[bank].push_back({r.data[`ATK_REC_DELAY], late_slot, dom});
      match_count++;
    end
  endfunction

  // ADMISSION MONITOR
  // Operations admitted in one cycle are decided in ascending port order.
  // The model takes them at the crossbar's admission and records the cycle
  // of each port's last admission for the directed cases.
  longint cycle = 0;
  longint admitted_at[NUM_PORTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_xbar.src_take[p]) begin
          model_op(u_xbar.src_data[p*JOP_W+:JOP_W]);
          admitted_at[p] = cycle;
        end
      end
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (!rst) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rec_valid[b]) begin
          if (exp_rec[b].size() == 0) begin
            fail($sformatf("bank %0d: unexpected record ring %0d %h", b, rec_ring[b], rec_data[b]));
          end else begin
            rec_t e;
            e = exp_rec[b].pop_front();
            if (e.ring != rec_ring[b] || e.data != rec_data[b])
              fail($sformatf(
                   "bank %0d: record ring %0d %h, model ring %0d %h",
                   b,
                   rec_ring[b],
                   rec_data[b],
                   e.ring,
                   e.data
                   ));
          end
        end
        if (js_valid[b]) begin
          if (exp_js[b].size() == 0)
            fail($sformatf("bank %0d: unexpected sample %h", b, js_data[b]));
          else begin
            bit [`ATK_JS_W-1:0] e;
            e = exp_js[b].pop_front();
            if (e != js_data[b]) fail($sformatf("bank %0d: sample %h, model %h", b, js_data[b], e));
          end
        end
      end
    end
  end

  // DRIVER
  function automatic bit [JOP_W-1:0] make_op(bit [47:0] fp, int dom, int slot, bit [39:0] tq,
                                             int feed, int bank, int b0, int b1);
    bit [JOP_W-1:0] op = '0;
    op[`ATK_JOP_FP] = fp;
    op[`ATK_JOP_DOMAIN] = 6'(dom);
    op[`ATK_JOP_SLOT] = 2'(slot);
    op[`ATK_JOP_TQ] = tq;
    op[`ATK_JOP_FEED] = 5'(feed);
    op[`ATK_JOP_BKT0] = 11'(b0);
    op[`ATK_JOP_BKT1] = 11'(b1);
    op[`ATK_JOP_BANK] = 3'(bank);
    return op;
  endfunction

  bit [JOP_W-1:0] offer[NUM_PORTS];
  bit [NUM_PORTS-1:0] offer_valid;

  // Offers every valid entry of offer[] in one cycle and waits until all
  // are taken.
  task automatic offer_together();
    for (int p = 0; p < NUM_PORTS; p++) begin
      s_jop_valid[p] <= offer_valid[p];
      s_jop_data[p*JOP_W+:JOP_W] <= offer[p];
    end
    @(posedge clk);
    while ((s_jop_valid & ~s_jop_ready) != '0) begin
      s_jop_valid <= s_jop_valid & ~s_jop_ready;
      @(posedge clk);
    end
    s_jop_valid <= '0;
    offer_valid = '0;
  endtask

  task automatic settle();
    repeat (16) @(posedge clk);
  endtask

  task automatic same_cycle(string what, int port_a, int port_b, string want);
    if (admitted_at[port_a] != admitted_at[port_b])
      fail($sformatf(
           "%s: ports %0d and %0d admitted in cycles %0d and %0d",
           what,
           port_a,
           port_b,
           admitted_at[port_a],
           admitted_at[port_b]
           ));
    if (last_result != want)
      fail($sformatf("%s: model gave %s, case wants %s", what, last_result, want));
  endtask

  // DIRECTED CASES
  // Domain 1 has window 8 and two members, domain 0 window 20 and three.
  task automatic directed_cases();
    bit [39:0] t0 = now_tq;

    // two copies of one key in one cycle: port 1 is decided first, so port
    // 3's earlier copy arrives second and takes over as first
    offer[1] = make_op(48'hA1, 1, 1, t0 + 5, 11, 0, 1, 2);
    offer[3] = make_op(48'hA1, 1, 0, t0, 13, 0, 1, 2);
    offer_valid = 4'b1010;
    offer_together();
    settle();
    same_cycle("two copies in one cycle", 1, 3, "complete");

    // the same on bank 1, the later copy on the higher port
    offer[0] = make_op(48'hA2, 1, 0, t0, 10, 1, 3, 0);
    offer[2] = make_op(48'hA2, 1, 1, t0 + 7, 12, 1, 3, 0);
    offer_valid = 4'b0101;
    offer_together();
    settle();
    same_cycle("two copies in one cycle on bank 1", 0, 2, "complete");

    // copies exactly one window apart, in one cycle
    offer[2] = make_op(48'hB1, 1, 0, t0, 12, 0, 2, 2);
    offer[3] = make_op(48'hB1, 1, 1, t0 + 8, 13, 0, 2, 2);
    offer_valid = 4'b1100;
    offer_together();
    settle();
    same_cycle("copy at the window's end", 2, 3, "complete");

    offer[0] = make_op(48'hB2, 1, 1, t0 + 8, 10, 1, 2, 2);
    offer[1] = make_op(48'hB2, 1, 0, t0, 11, 1, 2, 2);
    offer_valid = 4'b0011;
    offer_together();
    settle();
    same_cycle("earlier copy at the window's start", 0, 1, "complete");

    // one past the window: the stored copy ages, the arrival takes its place
    offer[0] = make_op(48'hB3, 1, 0, t0, 10, 0, 3, 1);
    offer[3] = make_op(48'hB3, 1, 1, t0 + 9, 13, 0, 3, 1);
    offer_valid = 4'b1001;
    offer_together();
    settle();
    same_cycle("copy one past the window", 0, 3, "aged");

    // three members in one cycle on four ports, with a duplicate slot
    offer[0] = make_op(48'hC1, 0, 2, t0 + 3, 10, 1, 0, 1);
    offer[1] = make_op(48'hC1, 0, 2, t0 + 4, 11, 1, 0, 1);
    offer[2] = make_op(48'hC1, 0, 0, t0 + 20, 12, 1, 0, 1);
    offer[3] = make_op(48'hC1, 0, 1, t0 - 17, 13, 1, 0, 1);
    offer_valid = 4'b1111;
    offer_together();
    settle();
    same_cycle("four copies in one cycle", 0, 3, "complete");
  endtask

  // RANDOM TRAFFIC
  // Six keys on both banks, copies on every port. No bucket pair holds more
  // keys than it has ways.
  task automatic random_traffic(int cycles);
    bit [47:0] key_fp[6];
    int key_bank[6];
    for (int k = 0; k < 6; k++) begin
      key_fp[k]   = 48'hD000 + 48'(k);
      key_bank[k] = pick(NUM_BANKS);
    end
    for (int c = 0; c < cycles; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!s_jop_valid[p] || s_jop_ready[p]) begin
          if (pick(100) < 30) begin
            int k = pick(6);
            s_jop_valid[p] <= 1'b1;
            s_jop_data[p*JOP_W+:JOP_W] <= make_op(
                key_fp[k],
                k % NUM_DOMAINS,
                pick(
                    3
                ),
                now_tq - 40'(pick(
                    24
                )),
                p,
                key_bank[k],
                k % 4,
                (k + 1) % 4
            );
          end else begin
            s_jop_valid[p] <= 1'b0;
          end
        end
      end
      @(posedge clk);
    end
    while (s_jop_valid != '0) begin
      s_jop_valid <= s_jop_valid & ~s_jop_ready;
      @(posedge clk);
    end
    settle();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = (seed + 1) * 32'h9E3779B9;
    s_jop_valid = '0;
    s_jop_data = '0;
    offer_valid = '0;
    cfg_domain = '0;
    set_domain(0, 20, 4'b0111);
    set_domain(1, 8, 4'b0011);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    while (init_done != '1) @(posedge clk);

    directed_cases();
    random_traffic(4000);

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (exp_rec[b].size() != 0)
        fail($sformatf("bank %0d: %0d records missing", b, exp_rec[b].size()));
      if (exp_js[b].size() != 0)
        fail($sformatf("bank %0d: %0d samples missing", b, exp_js[b].size()));
    end
    $display("join: %0d matches, %0d errors", match_count, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d join errors", errors);
    end
  end

  initial begin
    repeat (100000) @(posedge clk);
    $display("FAIL");
    $fatal(1, "watchdog");
  end
endmodule
