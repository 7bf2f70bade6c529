`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb #(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_FEEDS   = 8,
    parameter int NUM_BANKS   = 4,
    parameter int NUM_DOMAINS = 16
);

  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic axi_rst = 1'b1;
  always #1.302 clk = ~clk;

  // SOURCES
  logic [NUM_BANKS-1:0] brec_valid;
  logic [NUM_BANKS*2-1:0] brec_ring;
  logic [NUM_BANKS*256-1:0] brec_data;
  logic [NUM_FEEDS-1:0] frec_valid;
  logic [NUM_FEEDS*2-1:0] frec_ring;
  logic [NUM_FEEDS*256-1:0] frec_data;
  logic [NUM_PORTS-1:0] prec_valid;
  logic [NUM_PORTS*256-1:0] prec_data;
  logic [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain;

  // RING REGISTERS
  logic [4*64-1:0] cfg_ring_base;
  logic [4*5-1:0] cfg_ring_size_log2;
  logic [3:0] cfg_ring_enable;
  logic [3:0] cfg_ring_restart;
  logic [4*32-1:0] cfg_ring_cons;
  wire [4*32-1:0] ring_prod;
  wire [3:0] ring_error;
  wire [3:0] ring_error_set;
  wire [4*`ATK_CR_W-1:0] cnt_ring;

  // LINK
  wire rec_valid;
  wire [1:0] rec_ring;
  wire [255:0] rec_data;
  wire [3:0] ring_open;
  wire [15:0] dma_written;
  wire [31:0] dma_dropped;

  // AXI
  wire [3:0] awid;
  wire [63:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  wire awready;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  wire wvalid;
  wire wready;
  wire [3:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  wire bready;

  atk_record_writer #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_BANKS  (NUM_BANKS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) writer (
      .clk         (clk),
      .rst         (rst),
      .s_brec_valid(brec_valid),
      .s_brec_ring (brec_ring),
      .s_brec_data (brec_data),
      .s_frec_valid(frec_valid),
      .s_frec_ring (frec_ring),
      .s_frec_data (frec_data),
      .s_frec_ready(),
      .s_frec_drop ('0),
      .s_prec_valid(prec_valid),
      .s_prec_data (prec_data),
      .cfg_domain  (cfg_domain),
      .m_rec_valid (rec_valid),
      .m_rec_ring  (rec_ring),
      .m_rec_data  (rec_data),
      .ring_open   (ring_open),
      .dma_written (dma_written),
      .dma_dropped (dma_dropped),
      .cnt_ring    (cnt_ring)
  );

  atk_ring_dma dma (
      .clk               (clk),
      .rst               (rst),
      .axi_rst           (axi_rst),
      .s_rec_valid       (rec_valid),
      .s_rec_ring        (rec_ring),
      .s_rec_data        (rec_data),
      .ring_open         (ring_open),
      .dma_written       (dma_written),
      .dma_dropped       (dma_dropped),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(cfg_ring_size_log2),
      .cfg_ring_enable   (cfg_ring_enable),
      .cfg_ring_restart  (cfg_ring_restart),
      .cfg_ring_cons     (cfg_ring_cons),
      .ring_prod         (ring_prod),
      .ring_error        (ring_error),
      .ring_error_set    (ring_error_set),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready)
  );

  tb_axi_mem mem (
      .clk    (clk),
      .rst    (axi_rst),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
  );

  // SCOREBOARD STATE
  int errors = 0;
  longint cycle = 0;
  int written[4];
  int dropped[4];
  int filtered[4];
  int error_sets[4];
  longint last_activity = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL");
      $fatal(1, "watchdog expired");
    end
    if (awvalid || wvalid || bvalid || rec_valid) last_activity <= cycle;
    if (!rst) begin
      for (int r = 0; r < 4; r++) begin
        written[r] += cnt_ring[r*`ATK_CR_W+`ATK_CR_WRITTEN];
        dropped[r] += cnt_ring[r*`ATK_CR_W+`ATK_CR_DROPPED];
        filtered[r] += cnt_ring[r*`ATK_CR_W+`ATK_CR_FILTERED];
        error_sets[r] += ring_error_set[r];
      end
    end
  end

  task automatic check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endtask

  // HELPERS
  function automatic logic [255:0] make_record(logic [7:0] kind, logic [7:0] domain,
                                               logic [31:0] delay, logic [47:0] id);
    logic [255:0] value;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    value[`ATK_REC_KIND] = kind;
    value[`ATK_REC_DOMAIN] = domain;
    value[`ATK_REC_FP] = id;
    value[`ATK_REC_DELAY] = delay;
    return value;
  endfunction

  function automatic logic [47:0] record_id(logic [255:0] value);
    return value[`ATK_REC_FP];
  endfunction

  task automatic set_domain(int d, bit enable, logic [4:0] k, logic [31:0] threshold);
    logic [`ATK_DT_W-1:0] entry;
    entry = '0;
    entry[`ATK_DT_ENABLE] = enable;
    entry[`ATK_DT_SAMPLE_K] = k;
    entry[`ATK_DT_THRESHOLD] = threshold;
    cfg_domain[d*`ATK_DT_W+:`ATK_DT_W] = entry;
  endtask

  task automatic set_ring(int r, longint unsigned base, int size_log2);
    cfg_ring_base[r*64+:64] = base;
    cfg_ring_size_log2[r*5+:5] = size_log2[4:0];
    cfg_ring_enable[r] = 1'b1;
  endtask

  function automatic longint unsigned ring_base(int r);
    return cfg_ring_base[r*64+:64] & ~64'h1F;
  endfunction

  function automatic int ring_size(int r);
    return 1 << cfg_ring_size_log2[r*5+:5];
  endfunction

  function automatic int prod(int r);
    return ring_prod[r*32+:32];
  endfunction

  function automatic int cons(int r);
    return cfg_ring_cons[r*32+:32];
  endfunction

  function automatic logic [255:0] slot_record(int r, int index);
    return mem.read_record(ring_base(r) + longint'(index % ring_size(r)) * 32);
  endfunction

  task automatic tick();
    @(posedge clk);
    #0.1;
    brec_valid = '0;
    frec_valid = '0;
    prec_valid = '0;
  endtask

  task automatic put_bank(int b, logic [1:0] ring, logic [255:0] value);
    brec_valid[b] = 1'b1;
    brec_ring[b*2+:2] = ring;
    brec_data[b*256+:256] = value;
  endtask

  task automatic put_feed(int f, logic [1:0] ring, logic [255:0] value);
    frec_valid[f] = 1'b1;
    frec_ring[f*2+:2] = ring;
    frec_data[f*256+:256] = value;
  endtask

  task automatic put_port(int p, logic [255:0] value);
    prec_valid[p] = 1'b1;
    prec_data[p*256+:256] = value;
  endtask

  task automatic reset_block(bit with_axi);
    #0.1;
    rst = 1'b1;
    axi_rst = with_axi;
    brec_valid = '0;
    frec_valid = '0;
    prec_valid = '0;
    repeat (4) @(posedge clk);
    #0.1;
    rst = 1'b0;
    axi_rst = 1'b0;
    cfg_ring_cons = '0;
    for (int r = 0; r < 4; r++) begin
      written[r] = 0;
      dropped[r] = 0;
      filtered[r] = 0;
      error_sets[r] = 0;
    end
  endtask

  task automatic wait_idle();
    forever begin
      @(posedge clk);
      if (cycle - last_activity > 400 && mem.outstanding == 0 && mem.b_q.size() == 0) break;
    end
  endtask

  // HOST MODEL
  // Each ring keeps the ids it expects in order. The host reads every slot
  // between its consumer index and the producer and checks it against the
  // next expected record. A record missing from a ring must have been dropped,
  // which the drop counters account for at the end of a test.
  logic [255:0] sent_q[4][$];
  int drained[4];
  bit host_run[4];
  bit host_any_order[4];  // several sources feed the ring
  int host_lag = 0;

  task automatic host_step(int r);
    logic [255:0] got;
    if (cons(r) == prod(r)) return;
    got = slot_record(r, cons(r));
    if (host_any_order[r]) begin
      int index;
      index = -1;
      for (int i = 0; i < sent_q[r].size(); i++) begin
        if (index < 0 && record_id(sent_q[r][i]) == record_id(got)) index = i;
      end
      if (index < 0) begin
        check(0, $sformatf("ring %0d slot %0d holds unknown record %h", r, cons(r), record_id(got)
              ));
      end else begin
        check(sent_q[r][index] == got, $sformatf("ring %0d slot %0d data mismatch", r, cons(r)));
        sent_q[r].delete(index);
      end
      drained[r]++;
      cfg_ring_cons[r*32+:32] = cons(r) + 1;
      return;
    end
    while (sent_q[r].size() > 0 && record_id(
        sent_q[r][0]
    ) != record_id(
        got
    )) begin
      void'(sent_q[r].pop_front());  // dropped on the way
    end
    if (sent_q[r].size() == 0) begin
      check(0, $sformatf("ring %0d slot %0d holds unknown record %h", r, cons(r), record_id(got)));
    end else begin
      check(sent_q[r][0] == got, $sformatf("ring %0d slot %0d data mismatch", r, cons(r)));
      void'(sent_q[r].pop_front());
    end
    drained[r]++;
    cfg_ring_cons[r*32+:32] = cons(r) + 1;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      #0.2;
      for (int r = 0; r < 4; r++) begin
        if (host_run[r] && !rst && ($urandom_range(99) >= host_lag)) host_step(r);
      end
    end
  end

  task automatic host_reset();
    for (int r = 0; r < 4; r++) begin
      sent_q[r].delete();
      drained[r] = 0;
      host_run[r] = 1'b0;
      host_any_order[r] = 1'b0;
    end
  endtask

  task automatic check_accounting(int r, int sent, string name);
    check(written[r] == drained[r], $sformatf(
          "%s: ring %0d written %0d, host read %0d", name, r, written[r], drained[r]));
    check(
        written[r] + dropped[r] == sent, $sformatf(
        "%s: ring %0d written %0d + dropped %0d != sent %0d", name, r, written[r], dropped[r], sent
        ));
    check(prod(r) == drained[r], $sformatf(
          "%s: ring %0d producer %0d, host read %0d", name, r, prod(r), drained[r]));
  endtask

  // TEST: RING WRAP
  task automatic test_wrap();
    int sent[4];
    longint id;
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 70;
    mem.w_ready_pct  = 85;
    mem.b_delay_min  = 1;
    mem.b_delay_max  = 24;
    set_ring(0, 64'h0000_0001_0000_0000, 4);
    set_ring(1, 64'h0000_0000_2000_0F00, 6);  // slot 8 starts a new 4 KB page
    set_ring(2, 64'h0000_0000_3000_0000, 5);
    set_ring(3, 64'h0000_0000_4000_0000, 4);
    for (int r = 0; r < 4; r++) begin
      host_run[r] = 1'b1;
      sent[r] = 0;
    end
    host_lag = 0;
    id = 1000;
    for (int c = 0; c < 6000; c++) begin
      logic [255:0] value;
      if ($urandom_range(99) < 6 && sent[0] < 200) begin
        value = make_record(`ATK_RK_MATCH, 8'd0, $urandom_range(1000), 48'(id++));
        put_bank(0, `ATK_RING_MATCH, value);
        sent_q[0].push_back(value);
        sent[0]++;
      end
      if ($urandom_range(99) < 6 && sent[1] < 200) begin
        value = make_record(`ATK_RK_UNMATCHED, 8'd0, 32'd0, 48'(id++));
        put_bank(1, `ATK_RING_AGED, value);
        sent_q[1].push_back(value);
        sent[1]++;
      end
      if ($urandom_range(99) < 6 && sent[2] < 200) begin
        value = make_record(`ATK_RK_GAP, 8'd0, 32'd0, 48'(id++));
        put_feed(0, `ATK_RING_GAP, value);
        sent_q[2].push_back(value);
        sent[2]++;
      end
      if ($urandom_range(99) < 6 && sent[3] < 200) begin
        value = make_record(`ATK_RK_REFUSED, 8'd0, 32'd0, 48'(id++));
        put_port(0, value);
        sent_q[3].push_back(value);
        sent[3]++;
      end
      tick();
    end
    wait_idle();
    for (int r = 0; r < 4; r++) begin
      check(sent[r] == 200, $sformatf("wrap: ring %0d sent only %0d", r, sent[r]));
      check(dropped[r] <= sent[r] / 50, $sformatf("wrap: ring %0d dropped %0d", r, dropped[r]));
      check_accounting(r, sent[r], "wrap");
      check(prod(r) > 2 * ring_size(r), $sformatf("wrap: ring %0d did not wrap", r));
    end
    $display("wrap: written %0d %0d %0d %0d", written[0], written[1], written[2], written[3]);
  endtask

  // TEST: RING FULL WITH SLOW RESPONSES
  // Consumer at 0, 24 records in a row, responses 150 cycles late. Exactly
  // 16 fit, 8 are dropped and slots are never overwritten.
  task automatic test_full();
    logic [255:0] first[$];
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 100;
    mem.w_ready_pct  = 100;
    mem.b_delay_min  = 150;
    mem.b_delay_max  = 200;
    set_ring(0, 64'h0000_0000_5000_0000, 4);
    for (int i = 0; i < 24; i++) begin
      logic [255:0] value;
      value = make_record(`ATK_RK_MATCH, 8'd0, 32'd5, 48'(i));
      put_bank(i % 2, `ATK_RING_MATCH, value);
      first.push_back(value);
      tick();
    end
    wait_idle();
    check(prod(0) == 16, $sformatf("full: producer %0d, expected 16", prod(0)));
    check(dropped[0] == 8, $sformatf("full: dropped %0d, expected 8", dropped[0]));
    check(written[0] == 16, $sformatf("full: written %0d, expected 16", written[0]));
    for (int i = 0; i < 16; i++) begin
      check(slot_record(0, i) == first[i], $sformatf("full: slot %0d does not hold record %0d", i, i
            ));
    end

    // Host frees the ring, eight more records go to slots 0 to 7.
    cfg_ring_cons[0+:32] = 16;
    repeat (4) tick();
    for (int i = 24; i < 32; i++) begin
      logic [255:0] value;
      value = make_record(`ATK_RK_MATCH, 8'd0, 32'd5, 48'(i));
      put_bank(0, `ATK_RING_MATCH, value);
      first.push_back(value);
      tick();
    end
    wait_idle();
    check(prod(0) == 24, $sformatf("full: producer %0d, expected 24", prod(0)));
    check(dropped[0] == 8, $sformatf("full: dropped %0d after refill", dropped[0]));
    for (int i = 0; i < 8; i++) begin
      check(slot_record(0, i) == first[24+i], $sformatf("full: slot %0d after refill", i));
      check(slot_record(0, 8 + i) == first[8+i], $sformatf("full: slot %0d overwritten", 8 + i));
    end
  endtask

  // TEST: SOURCE BURST
  // Eight sources of one group send every cycle. The merge takes one record a
  // cycle, so most are lost in the source FIFOs or at the ring queues, and
  // every record must be either written or counted as dropped.
  task automatic test_burst();
    int sent[4];
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 90;
    mem.w_ready_pct  = 90;
    mem.b_delay_min  = 1;
    mem.b_delay_max  = 8;
    set_ring(1, 64'h0000_0000_9000_0000, 8);
    set_ring(2, 64'h0000_0000_9100_0000, 8);
    host_run[1] = 1'b1;
    host_run[2] = 1'b1;
    host_any_order[1] = 1'b1;
    host_any_order[2] = 1'b1;
    sent = '{default: 0};
    for (int c = 0; c < 30; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [255:0] value;
        value = make_record(`ATK_RK_UNMATCHED, 8'd0, 32'd0, 48'(c * 16 + b));
        put_bank(b, `ATK_RING_AGED, value);
        sent_q[1].push_back(value);
        sent[1]++;
      end
      for (int f = 0; f < 4; f++) begin
        logic [255:0] value;
        value = make_record(`ATK_RK_GAP, 8'd0, 32'd0, 48'(c * 16 + 8 + f));
        put_feed(f, `ATK_RING_GAP, value);
        sent_q[2].push_back(value);
        sent[2]++;
      end
      tick();
    end
    wait_idle();
    for (int r = 1; r <= 2; r++) begin
      check(dropped[r] > 0, $sformatf("burst: ring %0d dropped nothing", r));
      check(sent_q[r].size() == dropped[r], $sformatf(
            "burst: ring %0d %0d records missing, %0d dropped", r, sent_q[r].size(), dropped[r]));
      check_accounting(r, sent[r], "burst");
    end
    $display("burst: written %0d %0d, dropped %0d %0d", written[1], written[2], dropped[1],
             dropped[2]);
  endtask

  // TEST: THRESHOLD AND SAMPLING FILTERS
  // The reference takes match records of a domain in cycle order and bank
  // order inside a cycle. The n-th record (from 0) passes the sampler when n
  // is a multiple of 2^k, k = 31 turns sampling off.
  task automatic test_filter();
    int position[NUM_DOMAINS];
    int k_of[NUM_DOMAINS];
    longint threshold_of[NUM_DOMAINS];
    int sent;
    int expected_filtered;
    int expected_pass;
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 90;
    mem.w_ready_pct  = 90;
    mem.b_delay_min  = 1;
    mem.b_delay_max  = 10;
    set_ring(0, 64'h0000_0000_6000_0000, 10);
    set_ring(1, 64'h0000_0000_6100_0000, 10);
    host_run[0] = 1'b1;
    host_run[1] = 1'b1;
    host_any_order[0] = 1'b1;
    k_of = '{default: 31};
    threshold_of = '{default: 0};
    k_of[1] = 2;
    threshold_of[1] = 100;
    k_of[2] = 0;
    threshold_of[2] = 32'hFFFF_FFFF;
    k_of[3] = 31;
    threshold_of[3] = 32'hFFFF_FFFF;
    k_of[4] = 31;
    threshold_of[4] = 50;
    k_of[5] = 3;
    threshold_of[5] = 32'hFFFF_FFFF;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      set_domain(d, 1'b1, 5'(k_of[d]), 32'(threshold_of[d]));
      position[d] = 0;
    end
    repeat (3) tick();
    sent = 0;
    expected_filtered = 0;
    expected_pass = 0;
    for (int c = 0; c < 4000; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ($urandom_range(99) < 9) begin
          logic [255:0] value;
          int d;
          logic [31:0] delay;
          bit fire;
          d = 1 + $urandom_range(4);
          delay = $urandom_range(200);
          value = make_record(`ATK_RK_MATCH, 8'(d), delay, 48'(sent++));
          put_bank(b, `ATK_RING_MATCH, value);
          fire = (k_of[d] != 31) && ((position[d] % (1 << k_of[d])) == 0);
          position[d]++;
          if (fire || delay >= threshold_of[d]) begin
            sent_q[0].push_back(value);
            expected_pass++;
          end else begin
            expected_filtered++;
          end
        end
      end
      if ($urandom_range(99) < 2 && !brec_valid[3]) begin
        logic [255:0] value;
        value = make_record(`ATK_RK_UNMATCHED, 8'd3, 32'd0, 48'(sent++));
        put_bank(3, `ATK_RING_AGED, value);
        sent_q[1].push_back(value);
      end
      tick();
    end
    wait_idle();
    check(filtered[0] == expected_filtered, $sformatf(
          "filter: filtered %0d, expected %0d", filtered[0], expected_filtered));
    // A bank whose FIFO is full loses a record now and then. It must show up
    // in the drop count and nowhere else.
    check(dropped[0] < expected_pass / 50, $sformatf("filter: dropped %0d", dropped[0]));
    check(sent_q[0].size() == dropped[0], $sformatf(
          "filter: %0d passed records never written, %0d dropped", sent_q[0].size(), dropped[0]));
    check(sent_q[1].size() == 0, "filter: unmatched records missing");
    check_accounting(0, expected_pass, "filter");
    $display("filter: passed %0d, filtered %0d", expected_pass, expected_filtered);
  endtask

  // TEST: ERROR RESPONSE AND RESTART
  task automatic test_error();
    int stop_prod;
    int sent;
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 80;
    mem.w_ready_pct  = 80;
    mem.b_delay_min  = 1;
    mem.b_delay_max  = 30;
    set_ring(2, 64'h0000_0000_7000_0000, 5);
    mem.error_lo = 64'h7000_0000 + 10 * 32;
    mem.error_hi = 64'h7000_0000 + 32 * 32;
    mem.errors_left = 1;
    host_run[2] = 1'b1;
    sent = 0;
    for (int c = 0; c < 3000 && sent < 40; c++) begin
      if ($urandom_range(99) < 10) begin
        logic [255:0] value;
        value = make_record(`ATK_RK_GAP, 8'd0, 32'd0, 48'(sent++));
        put_feed(1, `ATK_RING_GAP, value);
        sent_q[2].push_back(value);
      end
      tick();
    end
    wait_idle();
    stop_prod = prod(2);
    check(ring_error[2], "error: ring 2 not stopped");
    check(error_sets[2] == 1, $sformatf("error: %0d error pulses", error_sets[2]));
    check(stop_prod >= 10 && stop_prod < 40, $sformatf("error: producer %0d", stop_prod));
    check(mem.errors_left == 0, "error: injected error never used");
    check_accounting(2, sent, "error");

    // Restart: new records continue at the producer index.
    cfg_ring_restart[2] = 1'b1;
    tick();
    cfg_ring_restart[2] = 1'b0;
    repeat (8) tick();
    check(!ring_error[2], "error: restart did not clear the error");
    sent_q[2].delete();
    for (int i = 0; i < 10; i++) begin
      logic [255:0] value;
      value = make_record(`ATK_RK_GAP, 8'd0, 32'd0, 48'(100 + i));
      put_feed(1, `ATK_RING_GAP, value);
      sent_q[2].push_back(value);
      repeat (3) tick();
    end
    wait_idle();
    check(prod(2) == stop_prod + 10, $sformatf(
          "error: producer %0d after restart, expected %0d", prod(2), stop_prod + 10));
    check(sent_q[2].size() == 0, "error: records after restart missing");
    check(written[2] == prod(2), "error: written count after restart");
    check(error_sets[2] == 1, "error: extra error pulse after restart");
  endtask

  // TEST: RESET DURING A BURST
  // Only the block reset is asserted. The memory and the interconnect side
  // keep running and must see every burst completed.
  task automatic test_reset_in_burst();
    int zero_before;
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 60;
    mem.w_ready_pct  = 40;
    mem.b_delay_min  = 20;
    mem.b_delay_max  = 60;
    set_ring(3, 64'h0000_0000_8000_0000, 6);
    for (int i = 0; i < 16; i++) begin
      put_port(i % NUM_PORTS, make_record(`ATK_RK_REFUSED, 8'd0, 32'd0, 48'(i)));
      tick();
    end

    // Wait for a burst that has sent two beats but not its last.
    begin
      int beats;
      beats = 0;
      forever begin
        @(posedge clk);
        if (wvalid && wready) beats = wlast ? 0 : beats + 1;
        if (beats >= 2 && wvalid && !wlast) break;
      end
    end
    zero_before = mem.zero_strobe_beats;
    #0.1;
    rst = 1'b1;
    repeat (3) @(posedge clk);
    #0.1;
    rst = 1'b0;
    // An address presented before the reset is still owed to the bus and is
    // not a new burst.
    mem.marked_outstanding = -1;
    mem.mark_skip = awvalid ? 1 : 0;
    mem.mark_next_aw = 1'b1;
    cfg_ring_cons = '0;
    for (int r = 0; r < 4; r++) begin
      written[r] = 0;
      dropped[r] = 0;
    end
    host_reset();
    host_run[3] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      logic [255:0] value;
      value = make_record(`ATK_RK_REFUSED, 8'd0, 32'd0, 48'(200 + i));
      put_port(0, value);
      sent_q[3].push_back(value);
      repeat (3) tick();
    end
    wait_idle();
    check(mem.protocol_errors == 0, "reset: AXI protocol broken");
    check(mem.zero_strobe_beats > zero_before, "reset: open burst was not completed");
    check(mem.marked_outstanding == 0, $sformatf(
          "reset: new burst issued with %0d old bursts open", mem.marked_outstanding));
    check(prod(3) == 8, $sformatf(
          "reset: producer %0d, expected 8, dropped %0d, host read %0d",
          prod(
              3
          ),
          dropped[3],
          drained[3]
          ));
    check(written[3] == 8, $sformatf("reset: written %0d, expected 8", written[3]));
    check(sent_q[3].size() == 0, "reset: new records missing");
  endtask

  // BUS MONITOR
  // Records of every burst answered OKAY on the bus, by ring. The interconnect
  // reset removes the bursts still open.
  int bus_ok[4];
  int open_ring_q[$];
  int open_records_q[$];

  always @(posedge clk) begin
    if (axi_rst) begin
      open_ring_q.delete();
      open_records_q.delete();
    end else begin
      if (awvalid && awready) begin
        open_ring_q.push_back(int'(awaddr[27:24]));
        open_records_q.push_back((int'(awlen) + 1) / 2);
      end
      if (bvalid && bready && open_ring_q.size() > 0) begin
        if (bresp == 2'b00) bus_ok[open_ring_q[0]] += open_records_q[0];
        void'(open_ring_q.pop_front());
        void'(open_records_q.pop_front());
      end
    end
  end

  // TEST: AXI RESET ALONE
  // axi_rst alone while ring 2 has bursts on the bus. Those bursts fail as if
  // answered SLVERR, so ring 2 stops with its producer after the records
  // answered OKAY and every other record it took is dropped. Ring 1 has no
  // burst open and carries on. A restart brings ring 2 back. The second reset
  // lasts a single cycle.
  int axi_sent[4];

  task automatic send_gap_records(int count, int spacing, int first_id);
    tick();  // off the clock edge where wait_idle returns
    for (int i = 0; i < count; i++) begin
      logic [255:0] value;
      value = make_record(`ATK_RK_GAP, 8'd0, 32'd0, 48'(first_id + i));
      put_feed(1, `ATK_RING_GAP, value);
      sent_q[2].push_back(value);
      axi_sent[2]++;
      repeat (spacing) tick();
    end
  endtask

  // Starts at a burst with a beat sent and its last beat not, and no response
  // taken at the edge before, so every response taken is already seen by the
  // core. With_read also waits for a cycle in which the W reader fetches a
  // record from the queue.
  task automatic cut_burst(int cycles, bit with_read, int ring1_records, int first_id,
                           output int ok_at_reset);
    int beats;
    int open_bursts;
    bit b_taken;
    beats = 0;
    forever begin
      @(posedge clk);
      if (wvalid && wready) beats = wlast ? 0 : beats + 1;
      b_taken = bvalid && bready;
      #0.1;
      if (beats >= 1 && !b_taken && (!with_read || dma.read_issue)) break;
    end
    ok_at_reset = bus_ok[2];
    open_bursts = 0;
    foreach (open_ring_q[i]) if (open_ring_q[i] == 2) open_bursts++;
    check(open_bursts > 0, "axi reset: no burst of ring 2 open on the bus");
    axi_rst = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (i < ring1_records) begin
        logic [255:0] value;
        value = make_record(`ATK_RK_UNMATCHED, 8'd0, 32'd0, 48'(first_id + i));
        put_bank(1, `ATK_RING_AGED, value);
        sent_q[1].push_back(value);
        axi_sent[1]++;
      end
      #0.1;
      check(
          !awvalid && !wvalid && !bready, $sformatf(
          "axi reset: awvalid %b wvalid %b bready %b while axi_rst is high", awvalid, wvalid, bready
          ));
      tick();
    end
    axi_rst = 1'b0;
    #0.1;
    check(ring_error[2], "axi reset: ring 2 not stopped in the first cycle after axi_rst");
    check(!ring_error[1], "axi reset: ring 1 stopped");
  endtask

  task automatic check_stopped(int ok_before, int pulses, string name);
    check(bus_ok[2] == ok_before, $sformatf(
          "%s: ring 2 written on the bus after the reset, %0d records", name, bus_ok[2] - ok_before
          ));
    check(prod(2) == bus_ok[2], $sformatf(
          "%s: ring 2 producer %0d, %0d records answered OKAY", name, prod(2), bus_ok[2]));
    check(written[2] == bus_ok[2], $sformatf(
          "%s: ring 2 written %0d, expected %0d", name, written[2], bus_ok[2]));
    check(dropped[2] == axi_sent[2] - bus_ok[2], $sformatf(
          "%s: ring 2 dropped %0d, expected %0d", name, dropped[2], axi_sent[2] - bus_ok[2]));
    check(error_sets[2] == pulses, $sformatf("%s: %0d error pulses", name, error_sets[2]));
    check_accounting(2, axi_sent[2], name);
    $display("%s: ring 2 sent %0d, written %0d, dropped %0d", name, axi_sent[2], written[2],
             dropped[2]);
  endtask

  task automatic restart_ring2(int pulses, string name);
    int stop_prod;
    stop_prod = prod(2);
    cfg_ring_restart[2] = 1'b1;
    tick();
    cfg_ring_restart[2] = 1'b0;
    repeat (8) tick();
    check(!ring_error[2], $sformatf("%s: restart did not clear the error", name));

    // Records left in the host queue were dropped, and none may show up later.
    sent_q[2].delete();
    send_gap_records(10, 3, 1500 + 1000 * pulses);
    wait_idle();
    check(sent_q[2].size() == 0, $sformatf(
          "%s: %0d records after restart missing", name, sent_q[2].size()));
    check(prod(2) == stop_prod + 10, $sformatf(
          "%s: producer %0d after restart, expected %0d", name, prod(2), stop_prod + 10));
    check(error_sets[2] == pulses, $sformatf("%s: extra error pulse after restart", name));
    check_accounting(2, axi_sent[2], $sformatf("%s restart", name));
  endtask

  task automatic test_axi_reset_alone();
    int ok_before;
    reset_block(1);
    host_reset();
    mem.clear();
    mem.aw_ready_pct = 100;
    mem.w_ready_pct  = 50;
    mem.b_delay_min  = 30;
    mem.b_delay_max  = 60;
    set_ring(1, 64'h0000_0000_7100_0000, 6);
    set_ring(2, 64'h0000_0000_7200_0000, 6);
    host_run[1] = 1'b1;
    host_run[2] = 1'b1;
    bus_ok = '{default: 0};
    axi_sent = '{default: 0};

    send_gap_records(30, 3, 300);
    cut_burst(6, 1'b0, 3, 400, ok_before);
    wait_idle();
    check_stopped(ok_before, 1, "axi reset");
    check(prod(1) == 3 && written[1] == 3 && dropped[1] == 0, $sformatf(
          "axi reset: ring 1 producer %0d, written %0d, dropped %0d, expected 3, 3, 0",
          prod(
              1
          ),
          written[1],
          dropped[1]
          ));
    check_accounting(1, axi_sent[1], "axi reset");
    restart_ring2(1, "axi reset");

    send_gap_records(30, 3, 700);
    cut_burst(1, 1'b1, 0, 0, ok_before);
    wait_idle();
    check_stopped(ok_before, 2, "axi reset, one cycle");
    restart_ring2(2, "axi reset, one cycle");
    check(mem.protocol_errors == 0, "axi reset: AXI protocol broken");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    brec_valid = '0;
    frec_valid = '0;
    prec_valid = '0;
    brec_ring = '0;
    frec_ring = '0;
    brec_data = '0;
    frec_data = '0;
    prec_data = '0;
    cfg_domain = '0;
    cfg_ring_base = '0;
    cfg_ring_size_log2 = '0;
    cfg_ring_enable = '0;
    cfg_ring_restart = '0;
    cfg_ring_cons = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) set_domain(d, 1'b1, 5'd31, 32'd0);
    host_reset();

    $display("test wrap");
    test_wrap();
    $display("test full");
    test_full();
    $display("test burst");
    test_burst();
    $display("test filter");
    test_filter();
    $display("test error");
    test_error();
    $display("test reset in burst");
    test_reset_in_burst();
    $display("test axi reset alone");
    test_axi_reset_alone();

    check(mem.protocol_errors == 0, "AXI protocol errors seen");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
