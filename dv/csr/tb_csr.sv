// Unit testbench of the CSR block against a register model of the host map.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb;

  parameter int NUM_PORTS = 8;
  parameter int NUM_FEEDS = 32;
  parameter int NUM_BANKS = 8;
  parameter int NUM_DOMAINS = 64;
  parameter int NUM_TEMPLATES = 64;
  parameter int NUM_CELLS = 1024;

  localparam int NUM_GROUPS = 64;
  localparam int NUM_RINGS = 4;
  localparam int CP_W = `ATK_CP_W;
  localparam int CF_W = `ATK_CF_W;
  localparam int CO_W = `ATK_CO_W;
  localparam int CB_W = `ATK_CB_W;
  localparam int CR_W = `ATK_CR_W;
  localparam int CG_W = `ATK_CG_W;
  localparam int NUM_COUNTERS = CG_W + NUM_RINGS * CR_W + NUM_PORTS * CP_W + NUM_FEEDS * 13 +
      NUM_BANKS * CB_W;
  localparam longint unsigned COUNT_MAX = 64'h0000_FFFF_FFFF_FFFF;
  localparam int CYCLE_LIMIT = 400000;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  // register byte addresses from the host map
  localparam int A_ID = 'h000;
  localparam int A_VERSION = 'h004;
  localparam int A_BUILD0 = 'h008;
  localparam int A_BUILD1 = 'h00C;
  localparam int A_CONTROL = 'h010;
  localparam int A_STATUS = 'h014;
  localparam int A_IRQ_ENABLE = 'h018;
  localparam int A_IRQ_CAUSE = 'h01C;
  localparam int A_SNAPSHOT = 'h020;
  localparam int A_SCRATCH = 'h024;
  localparam int A_TICK = 'h030;
  localparam int A_RESYNC = 'h034;
  localparam int A_SWEEP = 'h038;
  localparam int A_AGING = 'h03C;
  localparam int A_FREE_CELLS = 'h040;
  localparam int FEED_CELLS = 'h28;
  localparam int FEED_CELLS_PEAK = 'h2C;
  localparam int CELLS_W = `ATK_CELLS_W;
  localparam int OCCUPANCY_LATENCY = 3;  // input cycle to the first rvalid cycle
  localparam int A_HIST_SELECT = 'h400;
  localparam int TIMING_REGISTERS[4] = '{A_TICK, A_RESYNC, A_SWEEP, A_AGING};
  localparam int A_HIST_LO = 'h408;
  localparam int A_HIST_HI = 'h40C;

  function automatic int ring_addr(int r, int offset);
    return 'h100 + r * 'h40 + offset;
  endfunction
  function automatic int port_addr(int p, int offset);
    return 'h200 + p * 'h10 + offset;
  endfunction
  function automatic int feed_addr(int f, int offset);
    return 'h1000 + f * 'h40 + offset;
  endfunction
  function automatic int group_addr(int g, int offset);
    return 'h2000 + g * 'h10 + offset;
  endfunction
  function automatic int template_addr(int t, int offset);
    return 'h3000 + t * 'h20 + offset;
  endfunction
  function automatic int domain_addr(int d, int offset);
    return 'h4000 + d * 'h20 + offset;
  endfunction
  function automatic int pair_addr(int d, int slot);
    return 'h5000 + (d * 4 + slot) * 4;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [15:0] awaddr = '0;
  logic [2:0] awprot = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic [2:0] arprot = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;

  logic [64*`ATK_GT_W-1:0] cfg_group;
  logic [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed;
  logic [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template;
  logic [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain;
  logic [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap;
  logic [NUM_PORTS*`ATK_PT_W-1:0] cfg_port;
  logic [31:0] cfg_tick;
  logic [31:0] cfg_resync_step;
  logic [15:0] cfg_sweep_interval;
  logic [31:0] cfg_aging_guard;
  logic [4*64-1:0] cfg_ring_base;
  logic [4*5-1:0] cfg_ring_size_log2;
  logic [3:0] cfg_ring_enable;
  logic [3:0] cfg_ring_restart;
  logic [4*32-1:0] cfg_ring_cons;
  logic [4*32-1:0] ring_prod = '0;
  logic [3:0] ring_error = '0;
  logic [3:0] ring_error_set = '0;
  logic m_hrd_valid;
  logic m_hrd_ready = 1'b0;
  logic [6:0] m_hrd_hist;
  logic [6:0] m_hrd_word;
  logic s_hrd_valid = 1'b0;
  logic [63:0] s_hrd_data = '0;
  logic snapshot;
  logic stats_swap_ready;
  logic init_done = 1'b0;
  logic [NUM_PORTS*CP_W-1:0] cnt_port = '0;
  logic [NUM_FEEDS*CF_W-1:0] cnt_feed = '0;
  logic [NUM_FEEDS*CO_W-1:0] cnt_out = '0;
  logic [NUM_BANKS*CB_W-1:0] cnt_bank = '0;
  logic [4*CR_W-1:0] cnt_ring = '0;
  logic [CG_W-1:0] cnt_glob = '0;
  logic [NUM_FEEDS-1:0] feed_abandoning = '0;
  bit [NUM_FEEDS-1:0] abandon_on_disable = '0;
  logic [CELLS_W-1:0] free_cells = '0;
  logic [NUM_FEEDS*CELLS_W-1:0] feed_cells = '0;
  logic [NUM_FEEDS*CELLS_W-1:0] feed_cells_peak = '0;
  logic irq;

  atk_csr #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_BANKS    (NUM_BANKS),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TEMPLATES(NUM_TEMPLATES),
      .NUM_CELLS    (NUM_CELLS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (awprot),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_bresp      (bresp),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (arprot),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .cfg_group         (cfg_group),
      .cfg_feed          (cfg_feed),
      .cfg_template      (cfg_template),
      .cfg_domain        (cfg_domain),
      .cfg_pairmap       (cfg_pairmap),
      .cfg_port          (cfg_port),
      .cfg_tick          (cfg_tick),
      .cfg_resync_step   (cfg_resync_step),
      .cfg_sweep_interval(cfg_sweep_interval),
      .cfg_aging_guard   (cfg_aging_guard),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(cfg_ring_size_log2),
      .cfg_ring_enable   (cfg_ring_enable),
      .cfg_ring_restart  (cfg_ring_restart),
      .cfg_ring_cons     (cfg_ring_cons),
      .ring_prod         (ring_prod),
      .ring_error        (ring_error),
      .ring_error_set    (ring_error_set),
      .m_hrd_valid       (m_hrd_valid),
      .m_hrd_ready       (m_hrd_ready),
      .m_hrd_hist        (m_hrd_hist),
      .m_hrd_word        (m_hrd_word),
      .s_hrd_valid       (s_hrd_valid),
      .s_hrd_data        (s_hrd_data),
      .snapshot          (snapshot),
      .stats_swap_ready  (stats_swap_ready),
      .init_done         (init_done),
      .cnt_port          (cnt_port),
      .cnt_feed          (cnt_feed),
      .cnt_out           (cnt_out),
      .cnt_bank          (cnt_bank),
      .cnt_ring          (cnt_ring),
      .cnt_glob          (cnt_glob),
      .feed_abandoning   (feed_abandoning),
      .free_cells        (free_cells),
      .feed_cells        (feed_cells),
      .feed_cells_peak   (feed_cells_peak),
      .irq               (irq)
  );

  // A feed marked here shows abandoned packets from the second cycle after its
  // ENABLE falls on cfg_feed, the earliest the ports and the buffer show them.
  logic [NUM_FEEDS-1:0] enable_seen = '0;
  logic [NUM_FEEDS-1:0] fell_once = '0;

  always @(posedge clk) begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      enable_seen[f] <= cfg_feed[f*`ATK_FT_W+`ATK_FT_ENABLE];
      fell_once[f] <= enable_seen[f] && !cfg_feed[f*`ATK_FT_W+`ATK_FT_ENABLE];
      if (abandon_on_disable[f] && fell_once[f]) feed_abandoning[f] <= 1'b1;
    end
  end

  // CLOCK AND CYCLE COUNT
  // Inputs change at the falling edge and are checked a quarter period later,
  // so every sample sees values that are stable up to the next rising edge.
  always #2 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_equal(input string what, input longint unsigned got,
                             input longint unsigned expected);
    checks++;
    if (got !== expected) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endtask

  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no finish after %0d cycles", CYCLE_LIMIT);
      $display("FAIL");
      $finish;
    end
  end

  // BACKPRESSURE
  int bready_percent = 50;
  int rready_percent = 50;
  int hrd_ready_percent = 50;
  int hrd_delay_max = 6;

  always @(negedge clk) begin
    bready <= ($urandom_range(99) < bready_percent);
    rready <= ($urandom_range(99) < rready_percent);
    m_hrd_ready <= ($urandom_range(99) < hrd_ready_percent);
  end

  // HOST DRIVER
  // Each task returns at a check point; an access is cut short when rst rises.
  longint last_b_cycle;
  longint last_r_valid_cycle;
  longint last_b_first_cycle;

  task automatic axi_write(input int address, input bit [31:0] data, input bit [3:0] strobe,
                           output bit [1:0] response, input int max_delay = 2);
    bit aw_done = 0;
    bit w_done = 0;
    int aw_wait = $urandom_range(max_delay);
    int w_wait = $urandom_range(max_delay);
    bit b_seen = 0;
    response = 2'bxx;
    while (!(aw_done && w_done)) begin
      if (rst) begin
        awvalid = 0;
        wvalid  = 0;
        return;
      end
      if (!aw_done && aw_wait == 0) begin
        awvalid = 1;
        awaddr  = address[15:0];
      end
      if (!w_done && w_wait == 0) begin
        wvalid = 1;
        wdata  = data;
        wstrb  = strobe;
      end
      #0.5;
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 0;
      if (w_done) wvalid = 0;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      #1;
    end
    forever begin
      if (rst) return;
      if (bvalid && !b_seen) begin
        b_seen = 1;
        last_b_first_cycle = cycle;
      end
      if (bvalid && bready) begin
        response = bresp;
        last_b_cycle = cycle;
        tick();
        return;
      end
      tick();
    end
  endtask

  task automatic axi_read(input int address, output bit [31:0] data, output bit [1:0] response,
                          input int max_delay = 2);
    int ar_wait = $urandom_range(max_delay);
    bit ar_done = 0;
    bit r_seen = 0;
    response = 2'bxx;
    data = 'x;
    while (!ar_done) begin
      if (rst) begin
        arvalid = 0;
        return;
      end
      if (ar_wait == 0) begin
        arvalid = 1;
        araddr  = address[15:0];
      end
      #0.5;
      if (arvalid && arready) ar_done = 1;
      @(negedge clk);
      if (ar_done) arvalid = 0;
      if (ar_wait > 0) ar_wait--;
      #1;
    end
    forever begin
      if (rst) return;
      if (rvalid && !r_seen) begin
        r_seen = 1;
        last_r_valid_cycle = cycle;
      end
      if (rvalid && rready) begin
        data = rdata;
        response = rresp;
        tick();
        return;
      end
      tick();
    end
  endtask

  // REGISTER MODEL
  bit [31:0] mreg[int];
  int map_list[$];
  bit init_model = 0;
  bit [4:0] cause_model = 0;
  bit [31:0] snapshot_count_model = 0;
  bit pending_model = 0;
  bit pending_clear_model = 0;
  bit write_take = 0;  // TAKE and CLEAR of the write in flight
  bit write_clear = 0;
  bit [63:0] hist_data_model = 0;
  int hist_requests_model = 0;
  bit hist_busy_known = 1;
  bit [3:0] restart_expected = 0;

  // counter model
  int cnt_addr[NUM_COUNTERS];
  int cnt_kind[NUM_COUNTERS];  // 0 glob, 1 ring, 2 port, 3 feed sequencer, 4 lane, 5 bank
  int cnt_bit[NUM_COUNTERS];
  bit cnt_two[NUM_COUNTERS];
  longint unsigned cnt_acc[NUM_COUNTERS];
  longint unsigned cnt_shadow[NUM_COUNTERS];
  int cnt_index_of[int];

  function automatic bit feed_enabled(int f);
    if (f >= NUM_FEEDS) return 0;
    return mreg[feed_addr(f, 0)][0];
  endfunction

  function automatic bit domain_enabled(int d);
    return mreg[domain_addr(d, 0)][0];
  endfunction

  function automatic bit [31:0] hist_function(int hist, int word, int request);
    return {hist[7:0], word[7:0], request[15:0]};
  endfunction

  // Classifies an address as the host map describes it.
  typedef enum {
    K_UNMAPPED,
    K_GLOBAL,
    K_RING,
    K_PORT,
    K_HIST,
    K_FEED,
    K_GROUP,
    K_TEMPLATE,
    K_DOMAIN,
    K_PAIR,
    K_COUNTER,
    K_OCCUPANCY
  } kind_t;

  function automatic kind_t classify(input int a, output int entry, output int word);
    entry = 0;
    word  = 0;
    if (a < 'h100) begin
      word = a / 4;
      if (word <= 9 || (word >= 12 && word <= 15)) return K_GLOBAL;
      if (a == A_FREE_CELLS) begin
        entry = NUM_FEEDS;
        return K_OCCUPANCY;
      end
    end else if (a < 'h200) begin
      entry = (a - 'h100) / 'h40;
      word  = (a % 'h40) / 4;
      if (word <= 6) return K_RING;
    end else if (a < 'h400) begin
      entry = (a - 'h200) / 'h10;
      word  = (a % 'h10) / 4;
      if (entry < NUM_PORTS && word <= 1) return K_PORT;
    end else if (a < 'h500) begin
      word = (a - 'h400) / 4;
      if (word == 0 || word == 2 || word == 3) return K_HIST;
    end else if (a >= 'h1000 && a < 'h2000) begin
      entry = (a - 'h1000) / 'h40;
      word  = (a % 'h40) / 4;
      if (entry < NUM_FEEDS && (word <= 9 || word == 12)) return K_FEED;
      if (entry < NUM_FEEDS && (word * 4 == FEED_CELLS || word * 4 == FEED_CELLS_PEAK))
        return K_OCCUPANCY;
    end else if (a >= 'h2000 && a < 'h3000) begin
      entry = (a - 'h2000) / 'h10;
      word  = (a % 'h10) / 4;
      if (entry < NUM_GROUPS && word <= 2) return K_GROUP;
    end else if (a >= 'h3000 && a < 'h4000) begin
      entry = (a - 'h3000) / 'h20;
      word  = (a % 'h20) / 4;
      if (entry < NUM_TEMPLATES && word <= 5) return K_TEMPLATE;
    end else if (a >= 'h4000 && a < 'h5000) begin
      entry = (a - 'h4000) / 'h20;
      word  = (a % 'h20) / 4;
      if (entry < NUM_DOMAINS && word <= 5) return K_DOMAIN;
    end else if (a >= 'h5000 && a < 'h6000) begin
      entry = (a - 'h5000) / 4;
      if (entry < NUM_DOMAINS * 4) return K_PAIR;
    end else if (a >= 'h8000) begin
      if (cnt_index_of.exists(a & ~7)) begin
        entry = cnt_index_of[a&~7];
        word  = (a / 4) % 2;
        return K_COUNTER;
      end
    end
    return K_UNMAPPED;
  endfunction

  // Bits that hold state in each stored register.
  function automatic bit [31:0] store_mask(kind_t kind, int word);
    case (kind)
      K_GLOBAL:
      case (word * 4)
        A_CONTROL: return 32'h1;
        A_IRQ_ENABLE: return 32'h1F;
        A_SCRATCH, A_TICK, A_RESYNC, A_AGING: return 32'hFFFF_FFFF;
        A_SWEEP: return 32'hFFFF;
        default: return 0;
      endcase
      K_RING:
      case (word)
        0: return 32'hFFFF_FFE0;
        1, 4: return 32'hFFFF_FFFF;
        2: return 32'h1F;
        3: return 32'h1;
        default: return 0;
      endcase
      K_PORT: return word == 0 ? 32'h1 : 32'hFF_FFFF;
      K_HIST: return word == 0 ? 32'h7F7F : 0;
      K_FEED:
      case (word)
        0: return 32'h3;
        1: return 32'h7_7777;
        2: return 32'h7F;
        3: return 32'h07FF_07FF;
        12: return 0;
        default: return 32'hFFFF_FFFF;
      endcase
      K_GROUP:
      case (word)
        0: return 32'h001F_0371;
        1: return 32'hFFFF;
        default: return 32'hFFFF_FFFF;
      endcase
      K_TEMPLATE:
      case (word)
        0: return 32'h00FF_1F01;
        1: return 32'h33F;
        default: return 32'h003F_00FF;
      endcase
      K_DOMAIN:
      case (word)
        0: return 32'h1;
        1: return 32'h1F0F;
        2: return 32'h7FFF_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
      K_PAIR: return 32'h3F01;
      default: return 0;
    endcase
  endfunction

  function automatic bit [31:0] reset_value(int a);
    int entry, word;
    kind_t kind = classify(a, entry, word);
    int share = NUM_CELLS / NUM_FEEDS;
    if (share > 2047) share = 2047;
    case (kind)
      K_GLOBAL:
      case (a)
        A_TICK:   return 32'h0002_9AAB;
        A_RESYNC: return 32'h000F_4240;
        A_SWEEP:  return 32'h10;
        A_AGING:  return 32'h1800;
        default:  return 0;
      endcase
      K_RING: return word == 2 ? 32'd10 : 32'd0;
      K_FEED:
      case (word)
        1: return (entry % NUM_PORTS) << 16;
        3: return share | (share << 16);
        4: return 1;
        default: return 0;
      endcase
      default: return 0;
    endcase
  endfunction

  task automatic model_reset();
    int entry, word;
    mreg.delete();
    foreach (map_list[i]) begin
      kind_t kind;
      kind = classify(map_list[i], entry, word);
      if (store_mask(kind, word) != 0) mreg[map_list[i]] = reset_value(map_list[i]);
    end
    cause_model = 0;
    snapshot_count_model = 0;
    pending_model = 0;
    pending_clear_model = 0;
    hist_data_model = 0;
    hist_requests_model = 0;
    foreach (cnt_acc[i]) begin
      cnt_acc[i] = 0;
      cnt_shadow[i] = 0;
    end
  endtask

  // Expected read value; dont_care marks bits whose timing the test does not pin down.
  function automatic bit [31:0] expect_read(input int a, output bit [1:0] response,
                                            output bit [31:0] dont_care);
    int entry, word;
    kind_t kind = classify(a, entry, word);
    dont_care = 0;
    response  = OKAY;
    case (kind)
      K_UNMAPPED: begin
        response = DECERR;
        return 0;
      end
      K_GLOBAL:
      case (a)
        A_ID: return 32'h4154_4B46;
        A_VERSION: return 32'h0001_0000;
        A_BUILD0: return {NUM_DOMAINS[7:0], NUM_BANKS[7:0], NUM_FEEDS[7:0], NUM_PORTS[7:0]};
        A_BUILD1: return {NUM_CELLS[15:0], 8'd64, NUM_TEMPLATES[7:0]};
        A_STATUS: begin
          if (!hist_busy_known) dont_care = 32'h2;
          return {29'd0, pending_model, 1'b0, init_model};
        end
        A_IRQ_CAUSE: return {27'd0, cause_model};
        A_SNAPSHOT: return snapshot_count_model;
        default: return mreg[a];
      endcase
      K_RING:
      case (word)
        5: return ring_prod[entry*32+:32];
        6: return {31'd0, ring_error[entry]};
        default: return mreg[a];
      endcase
      K_HIST:
      case (word)
        2: return hist_data_model[31:0];
        3: return hist_data_model[63:32];
        default: return mreg[a];
      endcase
      K_COUNTER: return word == 0 ? cnt_shadow[entry][31:0] : {16'd0, cnt_shadow[entry][47:32]};
      K_FEED: return word == 12 ? {31'd0, feed_abandoning[entry]} : mreg[a];
      K_OCCUPANCY: return occupancy_value(entry, word);
      default: return mreg[a];
    endcase
  endfunction

  // Expected write response; on OKAY the model takes the write and its side effects.
  function automatic bit [1:0] expect_write(int a, bit [31:0] data, bit [3:0] strobe);
    int entry, word;
    kind_t kind = classify(a, entry, word);
    bit [31:0] mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    bit [1:0] ignored;
    bit [31:0] dont_care;
    bit [31:0] old = expect_read(a, ignored, dont_care);
    bit [31:0] merged = (old & ~mask) | (data & mask);
    bit [31:0] ones = data & mask;
    bit allow;
    write_take  = 0;
    write_clear = 0;
    if (kind == K_UNMAPPED) return DECERR;
    case (kind)
      K_GLOBAL:
      allow = a == A_CONTROL || a == A_IRQ_ENABLE || a == A_IRQ_CAUSE || a == A_SNAPSHOT ||
          a == A_SCRATCH || a >= A_TICK;
      K_RING:
      case (word)
        3, 4: allow = 1;
        0, 1: allow = !mreg[ring_addr(entry, 'hC)][0];
        2: allow = !mreg[ring_addr(entry, 'hC)][0] && merged[4:0] >= 4 && merged[4:0] <= 20;
        default: allow = 0;
      endcase
      K_PORT: allow = word == 0 || !(mreg[port_addr(entry, 0)][0] && mreg[A_CONTROL][0]);
      K_HIST: allow = word == 0 && merged[6:0] <= 67 && merged[14:8] < 64 + NUM_FEEDS;
      K_FEED: begin
        allow = word == 0 || !feed_enabled(entry);
        // no enable and no new lines while abandoned packets remain, STATUS is RO
        if (word == 0) allow &= !(merged[0] && feed_abandoning[entry]);
        if (word == 1)
          allow &= merged[6:4] < NUM_PORTS && merged[10:8] < NUM_PORTS &&
              merged[14:12] < NUM_PORTS && merged[18:16] < NUM_PORTS && !feed_abandoning[entry];
        if (word == 2) allow &= merged[6:0] <= 64;
        if (word == 12) allow = 0;
      end
      K_GROUP: begin
        allow = !feed_enabled(mreg[group_addr(entry, 0)][20:16]);
        if (word == 0)
          allow &= merged[20:16] < NUM_FEEDS && !feed_enabled(
              merged[20:16]
          ) && merged[6:4] < NUM_PORTS && merged[9:8] != 3;
      end
      K_TEMPLATE: begin
        allow = !feed_enabled(mreg[template_addr(entry, 0)][12:8]);
        if (word == 0) allow &= merged[12:8] < NUM_FEEDS && !feed_enabled(merged[12:8]);
        if (word == 1) allow &= merged[5:0] < NUM_DOMAINS;
        if (word >= 2) begin
          int total = 0;
          for (int n = 0; n < 4; n++)
          total += (n + 2 == word) ? merged[21:16] : mreg[template_addr(entry, 8+4*n)][21:16];
          allow &= total <= 32;
        end
      end
      K_DOMAIN: allow = word == 0 || !domain_enabled(entry);
      K_PAIR: allow = !domain_enabled(entry / 4);
      default: allow = 0;
    endcase
    if (!allow) return SLVERR;

    if (kind == K_GLOBAL && a == A_IRQ_CAUSE) cause_model &= ~ones[4:0];
    else if (kind == K_GLOBAL && a == A_SNAPSHOT) begin
      write_take  = ones[0];
      write_clear = ones[0] && ones[1];
    end else if (kind == K_HIST) begin
      mreg[a] = merged & store_mask(kind, word);
      hist_data_model = {
        hist_function(merged[14:8], merged[6:0], hist_requests_model) ^ 32'h5A5A_0000,
        hist_function(merged[14:8], merged[6:0], hist_requests_model)
      };
      hist_requests_model++;
    end else begin
      if (kind == K_RING && word == 3 && ones[1]) restart_expected[entry] = 1;
      mreg[a] = merged & store_mask(kind, word);
    end
    return OKAY;
  endfunction

  task automatic build_map();
    int c;
    map_list.delete();
    for (int a = 0; a < 'h40; a += 4) if (a <= A_SCRATCH || a >= A_TICK) map_list.push_back(a);
    for (int r = 0; r < NUM_RINGS; r++)
      for (int w = 0; w <= 6; w++) map_list.push_back(ring_addr(r, 4 * w));
    for (int p = 0; p < NUM_PORTS; p++)
      for (int w = 0; w <= 1; w++) map_list.push_back(port_addr(p, 4 * w));
    map_list.push_back(A_HIST_SELECT);
    map_list.push_back(A_HIST_LO);
    map_list.push_back(A_HIST_HI);
    map_list.push_back(A_FREE_CELLS);
    for (int f = 0; f < NUM_FEEDS; f++) begin
      for (int w = 0; w <= 9; w++) map_list.push_back(feed_addr(f, 4 * w));
      map_list.push_back(feed_addr(f, FEED_CELLS));
      map_list.push_back(feed_addr(f, FEED_CELLS_PEAK));
      map_list.push_back(feed_addr(f, 'h30));
    end
    for (int g = 0; g < NUM_GROUPS; g++)
      for (int w = 0; w <= 2; w++) map_list.push_back(group_addr(g, 4 * w));
    for (int t = 0; t < NUM_TEMPLATES; t++)
      for (int w = 0; w <= 5; w++) map_list.push_back(template_addr(t, 4 * w));
    for (int d = 0; d < NUM_DOMAINS; d++)
      for (int w = 0; w <= 5; w++) map_list.push_back(domain_addr(d, 4 * w));
    for (int e = 0; e < NUM_DOMAINS * 4; e++) map_list.push_back('h5000 + 4 * e);

    // counter blocks
    c = 0;
    for (int n = 0; n < CG_W; n++) begin
      cnt_addr[c] = 'h8000 + n * 8;
      cnt_kind[c] = 0;
      cnt_bit[c]  = n;
      cnt_two[c]  = 0;
      c++;
    end
    for (int r = 0; r < NUM_RINGS; r++)
      for (int n = 0; n < CR_W; n++) begin
        cnt_addr[c] = 'h8100 + r * 'h20 + n * 8;
        cnt_kind[c] = 1;
        cnt_bit[c]  = r * CR_W + n;
        cnt_two[c]  = 0;
        c++;
      end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int n = 0; n < CP_W; n++) begin
        cnt_addr[c] = 'h8400 + p * 'h80 + n * 8;
        cnt_kind[c] = 2;
        cnt_bit[c]  = p * CP_W + n;
        cnt_two[c]  = 0;
        c++;
      end
    for (int f = 0; f < NUM_FEEDS; f++)
      for (int n = 0; n < 13; n++) begin
        cnt_addr[c] = 'h9000 + f * 'h80 + n * 8;
        if (n < 2) begin
          cnt_kind[c] = 3;
          cnt_bit[c]  = f * CF_W + 2 * n;
          cnt_two[c]  = 1;
        end else if (n < 10) begin
          cnt_kind[c] = 3;
          cnt_bit[c]  = f * CF_W + n + 2;
          cnt_two[c]  = 0;
        end else begin
          cnt_kind[c] = 4;
          cnt_bit[c]  = f * CO_W + n - 10;
          cnt_two[c]  = 0;
        end
        c++;
      end
    for (int b = 0; b < NUM_BANKS; b++)
      for (int n = 0; n < CB_W; n++) begin
        cnt_addr[c] = 'hA000 + b * 'h40 + n * 8;
        cnt_kind[c] = 5;
        cnt_bit[c]  = b * CB_W + n;
        cnt_two[c]  = 0;
        c++;
      end
    if (c != NUM_COUNTERS) $fatal(1, "counter list has %0d entries, expected %0d", c, NUM_COUNTERS);
    cnt_index_of.delete();
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      cnt_index_of[cnt_addr[i]] = i;
      map_list.push_back(cnt_addr[i]);
      map_list.push_back(cnt_addr[i] + 4);
    end
  endtask

  // COUNTER PULSES AND MODEL
  int pulse_percent = 0;
  bit pulse_all = 0;
  int snapshots_seen = 0;
  longint snapshot_cycle = -1;
  logic [NUM_PORTS*CP_W-1:0] port_prev = '0;
  logic [NUM_FEEDS*CF_W-1:0] feed_prev = '0;
  logic [NUM_FEEDS*CO_W-1:0] out_prev = '0;
  logic [NUM_BANKS*CB_W-1:0] bank_prev = '0;
  logic [4*CR_W-1:0] ring_prev = '0;
  logic [CG_W-1:0] glob_prev = '0;

  function automatic bit random_pulse();
    return pulse_all || ($urandom_range(99) < pulse_percent);
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < NUM_PORTS * CP_W; i++) cnt_port[i] <= random_pulse();
    for (int i = 0; i < NUM_FEEDS * CF_W; i++) cnt_feed[i] <= random_pulse();
    for (int i = 0; i < NUM_FEEDS * CO_W; i++) cnt_out[i] <= random_pulse();
    for (int i = 0; i < NUM_BANKS * CB_W; i++) cnt_bank[i] <= random_pulse();
    for (int i = 0; i < 4 * CR_W; i++) cnt_ring[i] <= random_pulse();
    for (int i = 0; i < CG_W; i++) cnt_glob[i] <= random_pulse();
  end

  function automatic int increment_of(int i);
    case (cnt_kind[i])
      0: return glob_prev[cnt_bit[i]];
      1: return ring_prev[cnt_bit[i]];
      2: return port_prev[cnt_bit[i]];
      3: return cnt_two[i] ? feed_prev[cnt_bit[i]+:2] : feed_prev[cnt_bit[i]];
      4: return out_prev[cnt_bit[i]];
      default: return bank_prev[cnt_bit[i]];
    endcase
  endfunction

  // STATISTICS UNIT READY
  // The unit cannot swap in the pulse cycle, for scrub_model_cycles after a
  // pulse, while ready_hold is set, and in random cycles below ready_percent.
  int ready_percent = 100;
  int scrub_model_cycles = 0;
  int scrub_left = 0;
  bit ready_hold = 0;
  logic ready_base = 1'b1;
  longint ready_rise_cycle = -1;

  assign stats_swap_ready = ready_base && !snapshot;

  always @(posedge clk) begin
    #0.5;
    if (rst) scrub_left = 0;
    else if (snapshot) scrub_left = scrub_model_cycles;
    else if (scrub_left > 0) scrub_left--;
    if (!ready_base && !ready_hold && scrub_left == 0) ready_rise_cycle = cycle;
    ready_base = !ready_hold && scrub_left == 0 && ($urandom_range(99) < ready_percent);
  end

  // SNAPSHOT HOLD MODEL
  // A TAKE commits in the cycle before its B response. The pulse follows the
  // first cycle from there on in which the unit was ready, and TAKEs that
  // commit while one is held join it.
  bit ready_prev = 0;
  bit bvalid_prev = 0;
  bit fire_prev = 0;
  bit clear_now = 0;

  task automatic step_snapshot_model();
    bit take;
    bit held;
    bit fire;
    take = bvalid && !bvalid_prev && write_take;
    held = pending_model && !fire_prev;
    fire = (held || take) && ready_prev;
    clear_now = fire && ((held && pending_clear_model) || (take && write_clear));
    checks++;
    if (snapshot !== fire) fail($sformatf("snapshot pulse %b, model %b", snapshot, fire));
    pending_clear_model = (held && pending_clear_model) || (take && write_clear);
    pending_model = held || (take && !ready_prev);
    checks++;
    if (dut.snapshot_pending_reg !== pending_model)
      fail($sformatf("SNAPSHOT_PENDING %b, model %b", dut.snapshot_pending_reg, pending_model));
    if (fire) snapshot_count_model++;
    fire_prev = fire;
  endtask

  // At the check point of cycle k the model holds every pulse up to cycle k - 2.
  always @(negedge clk) begin
    #1;
    if (rst) begin
      foreach (cnt_acc[i]) cnt_acc[i] = 0;
      pending_model = 0;
      pending_clear_model = 0;
      fire_prev = 0;
    end else begin
      step_snapshot_model();
      if (snapshot) begin
        snapshots_seen++;
        snapshot_cycle = cycle;
        foreach (cnt_acc[i]) begin
          cnt_shadow[i] = cnt_acc[i];
          if (clear_now) cnt_acc[i] = 0;
        end
      end
      foreach (cnt_acc[i]) begin
        longint unsigned sum;
        sum = cnt_acc[i] + increment_of(i);
        cnt_acc[i] = sum > COUNT_MAX ? COUNT_MAX : sum;
      end
    end
    ready_prev = stats_swap_ready;
    bvalid_prev = bvalid;
    // a pulse in a cycle that ends in reset is never counted
    port_prev = rst ? '0 : cnt_port;
    feed_prev = rst ? '0 : cnt_feed;
    out_prev = rst ? '0 : cnt_out;
    bank_prev = rst ? '0 : cnt_bank;
    ring_prev = rst ? '0 : cnt_ring;
    glob_prev = rst ? '0 : cnt_glob;
  end

  // STATISTICS RESPONDER
  int hist_requests_seen = 0;
  bit [6:0] last_request_hist;
  bit [6:0] last_request_word;

  initial begin
    forever begin
      tick();
      if (!rst && m_hrd_valid && m_hrd_ready) begin
        int delay;
        bit [31:0] value;
        delay = $urandom_range(hrd_delay_max);
        value = hist_function(m_hrd_hist, m_hrd_word, hist_requests_seen);
        last_request_hist = m_hrd_hist;
        last_request_word = m_hrd_word;
        hist_requests_seen++;
        @(negedge clk);
        repeat (delay) @(negedge clk);
        if (!rst) begin
          s_hrd_valid = 1;
          s_hrd_data  = {value ^ 32'h5A5A_0000, value};
          @(negedge clk);
          s_hrd_valid = 0;
          s_hrd_data  = 'x;
        end
        #1;
      end
    end
  end

  // RESTART PULSE WATCH
  bit [3:0] restart_seen = 0;
  always @(negedge clk) begin
    #1;
    if (!rst) restart_seen |= cfg_ring_restart;
  end

  // CONFIGURATION OUTPUTS AGAINST THE MODEL
  task automatic do_check_outputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [`ATK_PT_W-1:0] e = '0;
      e[`ATK_PT_ENABLE] = mreg[port_addr(p, 0)][0] & mreg[A_CONTROL][0];
      e[`ATK_PT_BYTE_TIME] = mreg[port_addr(p, 4)][23:0];
      check_equal($sformatf("cfg_port[%0d]", p), cfg_port[p*`ATK_PT_W+:`ATK_PT_W], e);
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      logic [`ATK_FT_W-1:0] e = '0;
      bit [31:0] w[10];
      for (int n = 0; n < 10; n++) w[n] = mreg[feed_addr(f, 4*n)];
      e[`ATK_FT_ENABLE] = w[0][0];
      e[`ATK_FT_OUT_EN] = w[0][1];
      e[`ATK_FT_LINE_EN] = w[1][2:0];
      e[`ATK_FT_PORT_A] = w[1][6:4];
      e[`ATK_FT_PORT_B] = w[1][10:8];
      e[`ATK_FT_PORT_R] = w[1][14:12];
      e[`ATK_FT_LANE] = w[1][18:16];
      e[`ATK_FT_WINDOW] = w[2][6:0];
      e[`ATK_FT_ADM_QUOTA] = w[3][10:0];
      e[`ATK_FT_OUT_QUOTA] = w[3][26:16];
      e[`ATK_FT_START_SEQ] = {w[5], w[4]};
      e[`ATK_FT_REORDER_TO] = w[6];
      e[`ATK_FT_RECOVER_TO] = w[7];
      e[`ATK_FT_SILENCE_TO] = w[8];
      e[`ATK_FT_DRAIN_TO] = w[9];
      checks++;
      if (cfg_feed[f*`ATK_FT_W+:`ATK_FT_W] !== e) fail($sformatf("cfg_feed[%0d] mismatch", f));
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [`ATK_GT_W-1:0] e = '0;
      bit [31:0] w0 = mreg[group_addr(g, 0)];
      e[`ATK_GT_VALID] = w0[0];
      e[`ATK_GT_PORT] = w0[6:4];
      e[`ATK_GT_LINE] = w0[9:8];
      e[`ATK_GT_FEED] = w0[20:16];
      e[`ATK_GT_UDP] = mreg[group_addr(g, 4)][15:0];
      e[`ATK_GT_IP] = mreg[group_addr(g, 8)];
      check_equal($sformatf("cfg_group[%0d]", g), cfg_group[g*`ATK_GT_W+:`ATK_GT_W], e);
    end
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      logic [`ATK_TT_W-1:0] e = '0;
      bit [31:0] w[6];
      for (int n = 0; n < 6; n++) w[n] = mreg[template_addr(t, 4*n)];
      e[`ATK_TT_VALID]  = w[0][0];
      e[`ATK_TT_FEED]   = w[0][12:8];
      e[`ATK_TT_TYPE]   = w[0][23:16];
      e[`ATK_TT_DOMAIN] = w[1][5:0];
      e[`ATK_TT_SLOT]   = w[1][9:8];
      e[`ATK_TT_OFF0]   = w[2][7:0];
      e[`ATK_TT_LEN0]   = w[2][21:16];
      e[`ATK_TT_OFF1]   = w[3][7:0];
      e[`ATK_TT_LEN1]   = w[3][21:16];
      e[`ATK_TT_OFF2]   = w[4][7:0];
      e[`ATK_TT_LEN2]   = w[4][21:16];
      e[`ATK_TT_OFF3]   = w[5][7:0];
      e[`ATK_TT_LEN3]   = w[5][21:16];
      checks++;
      if (cfg_template[t*`ATK_TT_W+:`ATK_TT_W] !== e)
        fail($sformatf("cfg_template[%0d] mismatch", t));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      logic [`ATK_DT_W-1:0] e = '0;
      bit [31:0] w[6];
      for (int n = 0; n < 6; n++) w[n] = mreg[domain_addr(d, 4*n)];
      e[`ATK_DT_ENABLE] = w[0][0];
      e[`ATK_DT_MEMBERS] = w[1][3:0];
      e[`ATK_DT_SAMPLE_K] = w[1][12:8];
      e[`ATK_DT_WINDOW] = w[2][30:0];
      e[`ATK_DT_THRESHOLD] = w[3];
      e[`ATK_DT_SEED] = {w[5], w[4]};
      checks++;
      if (cfg_domain[d*`ATK_DT_W+:`ATK_DT_W] !== e) fail($sformatf("cfg_domain[%0d] mismatch", d));
    end
    for (int n = 0; n < NUM_DOMAINS * 4; n++) begin
      logic [`ATK_PM_W-1:0] e = '0;
      e[`ATK_PM_VALID] = mreg['h5000+4*n][0];
      e[`ATK_PM_HIST]  = mreg['h5000+4*n][13:8];
      check_equal($sformatf("cfg_pairmap[%0d]", n), cfg_pairmap[n*`ATK_PM_W+:`ATK_PM_W], e);
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      check_equal($sformatf("cfg_ring_base[%0d]", r), cfg_ring_base[r*64+:64], {
                  mreg[ring_addr(r, 4)], mreg[ring_addr(r, 0)]});
      check_equal($sformatf("cfg_ring_size_log2[%0d]", r), cfg_ring_size_log2[r*5+:5],
                  mreg[ring_addr(r, 8)][4:0]);
      check_equal($sformatf("cfg_ring_enable[%0d]", r), cfg_ring_enable[r], mreg[ring_addr(r, 'hC
                  )][0]);
      check_equal($sformatf("cfg_ring_cons[%0d]", r), cfg_ring_cons[r*32+:32], mreg[ring_addr(
                  r, 'h10)]);
    end
    check_equal("cfg_tick", cfg_tick, mreg[A_TICK]);
    check_equal("cfg_resync_step", cfg_resync_step, mreg[A_RESYNC]);
    check_equal("cfg_sweep_interval", cfg_sweep_interval, mreg[A_SWEEP]);
    check_equal("cfg_aging_guard", cfg_aging_guard, mreg[A_AGING]);
    check_equal("irq", irq, |(cause_model & mreg[A_IRQ_ENABLE][4:0]));
  endtask

  // CHECKED ACCESSES
  task automatic do_write_check(input int a, input bit [31:0] data, input bit [3:0] strobe);
    bit [1:0] response;
    bit [1:0] expected;
    bit [3:0] restart_before = restart_expected;
    restart_seen = 0;
    expected = expect_write(a, data, strobe);
    axi_write(a, data, strobe, response);
    check_equal($sformatf("bresp of write 0x%0h to 0x%04h strobe %b", data, a, strobe), response,
                expected);
    if (restart_expected != restart_before || restart_seen != 0) begin
      check_equal($sformatf("restart pulses after write to 0x%04h", a), restart_seen,
                  restart_expected & ~restart_before);
      restart_expected = restart_before;
    end
  endtask

  task automatic do_poll_pending();
    bit [31:0] data;
    bit [1:0] response;
    int reads = 0;
    do begin
      axi_read(A_STATUS, data, response);
      reads++;
    end while (data[2] && reads < 10000);
    checks++;
    if (data[2]) fail("SNAPSHOT_PENDING still set after 10000 reads");
    check_equal("SNAPSHOT_PENDING model after the poll", pending_model, 0);
  endtask

  task automatic do_read_check(input int a);
    bit [31:0] data;
    bit [ 1:0] response;
    bit [ 1:0] expected_response;
    bit [31:0] dont_care;
    bit [31:0] expected;
    axi_read(a, data, response);
    expected = expect_read(a, expected_response, dont_care);
    check_equal($sformatf("rresp of 0x%04h", a), response, expected_response);
    check_equal($sformatf("rdata of 0x%04h", a), data & ~dont_care, expected & ~dont_care);
  endtask

  // ACCESS SERVER
  // Every checked access runs in one process, so the driver and the model are
  // elaborated once however many tests call them.
  typedef struct {
    bit outputs;
    bit poll;
    bit write;
    int address;
    bit [31:0] data;
    bit [3:0] strobe;
  } request_t;

  request_t request_queue[$];
  int requests_issued = 0;
  int requests_done = 0;

  initial begin
    forever begin
      request_t request;
      wait (request_queue.size() > 0);
      request = request_queue.pop_front();
      if (request.outputs) do_check_outputs();
      else if (request.poll) do_poll_pending();
      else if (request.write) do_write_check(request.address, request.data, request.strobe);
      else do_read_check(request.address);
      requests_done++;
    end
  end

  task automatic write_check(input int a, input bit [31:0] data, input bit [3:0] strobe = 4'hF);
    request_t request;
    int ticket;
    request.outputs = 0;
    request.poll = 0;
    request.write = 1;
    request.address = a;
    request.data = data;
    request.strobe = strobe;
    ticket = ++requests_issued;
    request_queue.push_back(request);
    wait (requests_done >= ticket);
  endtask

  // Software waits for SNAPSHOT_PENDING to clear before it reads shadows.
  task automatic poll_pending();
    request_t request;
    int ticket;
    request = '{outputs: 0, poll: 1, write: 0, address: A_STATUS, data: 0, strobe: 0};
    ticket  = ++requests_issued;
    request_queue.push_back(request);
    wait (requests_done >= ticket);
  endtask

  task automatic check_outputs();
    request_t request;
    int ticket;
    request = '{outputs: 1, poll: 0, write: 0, address: 0, data: 0, strobe: 0};
    ticket  = ++requests_issued;
    request_queue.push_back(request);
    wait (requests_done >= ticket);
  endtask

  task automatic read_check(input int a);
    request_t request;
    int ticket;
    request.outputs = 0;
    request.poll = 0;
    request.write = 0;
    request.address = a;
    request.data = 0;
    request.strobe = 0;
    ticket = ++requests_issued;
    request_queue.push_back(request);
    wait (requests_done >= ticket);
  endtask

  // BUFFER OCCUPANCY INPUTS
  // Between occupancy tests the inputs hold fixed values. In the live test
  // every input changes every cycle, so a read names the cycle it sampled.
  bit occupancy_live = 0;
  int occupancy_set = 0;

  function automatic bit [CELLS_W-1:0] occupancy_input(int entry, int word, longint at);
    longint mix = at * (3 + 2 * longint'(word)) + longint'(entry) * 101 + longint'(word) * 517;
    if (!occupancy_live) mix = longint'(occupancy_set) * 389 + longint'(entry) * 97 +
        longint'(word) * 53;
    return CELLS_W'(mix);
  endfunction

  always @(negedge clk) begin
    free_cells <= occupancy_input(NUM_FEEDS, A_FREE_CELLS / 4, cycle);
    for (int f = 0; f < NUM_FEEDS; f++) begin
      feed_cells[f*CELLS_W+:CELLS_W] <= occupancy_input(f, FEED_CELLS / 4, cycle);
      feed_cells_peak[f*CELLS_W+:CELLS_W] <= occupancy_input(f, FEED_CELLS_PEAK / 4, cycle);
    end
  end

  // Fixed inputs read as they are, and live ones as they were in the cycle
  // OCCUPANCY_LATENCY before rvalid rose.
  function automatic bit [31:0] occupancy_value(int entry, int word);
    return {
      {(32 - CELLS_W) {1'b0}}, occupancy_input(entry, word, last_r_valid_cycle - OCCUPANCY_LATENCY)
    };
  endfunction

  // Reads while every input moves each cycle, with writes refused in between.
  task automatic test_occupancy();
    occupancy_live = 1;
    repeat (2) tick();
    for (int n = 0; n < 3; n++) begin
      read_check(A_FREE_CELLS);
      for (int f = 0; f < NUM_FEEDS; f++) begin
        read_check(feed_addr(f, FEED_CELLS));
        read_check(feed_addr(f, FEED_CELLS_PEAK));
        if (f % 8 == n) write_check(feed_addr(f, FEED_CELLS + 4 * (n % 2)), $urandom);
      end
      write_check(A_FREE_CELLS, $urandom);
    end
    occupancy_live = 0;
    occupancy_set++;
    repeat (2) tick();
    read_check(A_FREE_CELLS);
    for (int f = 0; f < NUM_FEEDS; f++) read_check(feed_addr(f, FEED_CELLS_PEAK));
  endtask

  // TESTS
  task automatic test_first_cycle();
    bit [ 1:0] response;
    bit [31:0] data;
    // at the falling edge where rst drops: the first cycle after reset
    awvalid = 1;
    awaddr  = A_SCRATCH;
    wvalid  = 1;
    wdata   = 32'hC0DE_0001;
    wstrb   = 4'hF;
    arvalid = 1;
    araddr  = A_ID;
    #0.5;
    checks++;
    if (!(awready && wready && arready)) fail("slave not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    void'(expect_write(A_SCRATCH, 32'hC0DE_0001, 4'hF));
    #1;
    // the write went first after reset, so the read is answered second
    forever begin
      if (bvalid && bready) begin
        check_equal("first-cycle bresp", bresp, OKAY);
        break;
      end
      tick();
    end
    forever begin
      tick();
      if (rvalid && rready) begin
        check_equal("first-cycle rdata", rdata, 32'h4154_4B46);
        check_equal("first-cycle rresp", rresp, OKAY);
        break;
      end
    end
    tick();
    read_check(A_SCRATCH);
  endtask

  task automatic test_reset_values();
    foreach (map_list[i]) read_check(map_list[i]);
    check_outputs();
    // unmapped samples from every hole of the map
    read_check('h028);
    read_check('h044);
    read_check('h0FC);
    read_check(ring_addr(0, 'h1C));
    read_check(port_addr(0, 8));
    read_check(port_addr(NUM_PORTS, 0));
    read_check('h404);
    read_check('h410);
    read_check('h600);
    read_check(feed_addr(0, 'h38));
    read_check(feed_addr(NUM_FEEDS - 1, 'h38));
    read_check(feed_addr(0, 'h34));
    read_check(feed_addr(NUM_FEEDS - 1, 'h3C));
    read_check(group_addr(0, 'hC));
    read_check(template_addr(0, 'h18));
    read_check(template_addr(NUM_TEMPLATES - 1, 'h1C));
    read_check(domain_addr(0, 'h18));
    read_check('h5000 + 16 * NUM_DOMAINS);
    read_check('h6000);
    read_check('h7FFC);
    read_check('h8008);
    read_check('h8160);
    read_check('h8400 + 12 * 8);
    read_check('h9000 + 13 * 8);
    read_check('hA000 + NUM_BANKS * 'h40);
    read_check('hFFFC);
    write_check('h028, 32'hFFFF_FFFF);
    write_check('hFFFC, 32'h1);
    write_check(feed_addr(0, 'h38), 32'h1);
    write_check(feed_addr(0, 'h34), 32'h1);
  endtask

  task automatic test_refused();
    int f = NUM_FEEDS > 3 ? 3 : 1;
    int d = 1;
    // read-only registers
    write_check(A_ID, 32'h1);
    write_check(A_STATUS, 32'h1);
    write_check(ring_addr(1, 'h14), 32'h5);
    write_check(ring_addr(1, 'h18), 32'h1);
    write_check(A_HIST_LO, 32'h1);
    write_check('h8400, 32'h1);
    write_check('h9004, 32'h1);
    write_check(A_FREE_CELLS, 32'h0);
    write_check(feed_addr(f, FEED_CELLS), 32'h0);
    write_check(feed_addr(NUM_FEEDS - 1, FEED_CELLS_PEAK), 32'hFFFF_FFFF);
    read_check(A_FREE_CELLS);
    read_check(feed_addr(f, FEED_CELLS));
    read_check(feed_addr(NUM_FEEDS - 1, FEED_CELLS_PEAK));
    // feed enabled: only CTRL may change
    write_check(feed_addr(f, 0), 32'h3);
    write_check(feed_addr(f, 4), 32'h0000_0001);
    write_check(feed_addr(f, 8), 32'd8);
    write_check(feed_addr(f, 'h10), 32'd77);
    write_check(feed_addr(f, 'h24), 32'd300);
    write_check(feed_addr(f, 0), 32'h2, 4'h1);
    write_check(feed_addr(f, 8), 32'd65);
    write_check(feed_addr(f, 8), 32'd64);
    write_check(feed_addr(f, 4), 32'h0007_0000 | (NUM_PORTS << 4));
    write_check(feed_addr(f, 0), 32'h1);
    // groups and templates follow their old and new feed
    write_check(group_addr(5, 0), 32'h1 | (f << 16));
    write_check(group_addr(6, 0), 32'h1 | (1 << 8));
    write_check(group_addr(6, 0), 32'h1 | (3 << 8));
    write_check(group_addr(6, 4), 32'd4000);
    write_check(template_addr(2, 0), 32'h1 | (f << 8) | (8'h41 << 16));
    write_check(template_addr(2, 4), NUM_DOMAINS);
    write_check(template_addr(2, 8), 32'h0020_0004);
    write_check(template_addr(2, 'hC), 32'h0001_0000);
    write_check(feed_addr(f, 0), 32'h0);
    write_check(group_addr(5, 0), 32'h1 | (f << 16) | (2 << 8));
    write_check(group_addr(5, 4), 32'd5000);
    write_check(group_addr(7, 0), 32'h1 | (NUM_FEEDS << 16));
    write_check(template_addr(2, 0), 32'h1 | (f << 8) | (8'h41 << 16));
    write_check(template_addr(2, 8), 32'h0020_0004);
    write_check(template_addr(2, 'hC), 32'h0001_0000);
    write_check(template_addr(2, 'h10), 32'h0000_0010);
    write_check(template_addr(2, 4), 32'h0000_0200 | (NUM_DOMAINS - 1));
    write_check(feed_addr(f, 0), 32'h1);
    write_check(group_addr(5, 8), 32'hC0A8_0001);
    write_check(template_addr(2, 4), 32'h0);
    write_check(group_addr(8, 0), 32'h1 | (f << 16));
    write_check(feed_addr(f, 0), 32'h0);
    // drain time taken while the feed is disabled
    write_check(feed_addr(f, 'h24), 32'h8000_012C);
    read_check(feed_addr(f, 'h24));
    check_outputs();
    // domains and the pair map
    write_check(domain_addr(d, 0), 32'h1);
    write_check(domain_addr(d, 4), 32'h0000_0503);
    write_check(domain_addr(d, 'h10), 32'hDEAD_BEEF);
    write_check(pair_addr(d, 2), 32'h0000_0501);
    write_check(pair_addr(0, 2), 32'h0000_0501);
    write_check(domain_addr(d, 0), 32'h0);
    write_check(domain_addr(d, 4), 32'h0000_0503);
    write_check(pair_addr(d, 2), 32'h0000_3F01);
    // ports under the global enable
    write_check(port_addr(1, 0), 32'h1);
    write_check(port_addr(1, 4), 32'h0000_5200);
    write_check(A_CONTROL, 32'h1);
    write_check(port_addr(1, 4), 32'h0000_CCCC);
    write_check(port_addr(0, 4), 32'h0000_CCCC);
    write_check(port_addr(1, 0), 32'h0);
    write_check(port_addr(1, 4), 32'h0000_CCCC);
    // rings
    write_check(ring_addr(2, 'hC), 32'h1);
    write_check(ring_addr(2, 0), 32'h1234_5678);
    write_check(ring_addr(2, 8), 32'd12);
    write_check(ring_addr(2, 'h10), 32'd99);
    write_check(ring_addr(2, 'hC), 32'h0);
    write_check(ring_addr(2, 0), 32'h1234_567F);
    write_check(ring_addr(2, 8), 32'd3);
    write_check(ring_addr(2, 8), 32'd21);
    write_check(ring_addr(2, 8), 32'd20);
    write_check(ring_addr(2, 8), 32'd4);
    // histogram selection limits
    write_check(A_HIST_SELECT, 32'h0000_0044);
    write_check(A_HIST_SELECT, (64 + NUM_FEEDS) << 8);
    write_check(A_HIST_SELECT, ((63 + NUM_FEEDS) << 8) | 67);
    check_outputs();
    foreach (map_list[i])
      if (map_list[i] < 'h8000 && map_list[i] != A_STATUS) read_check(map_list[i]);
  endtask

  // A feed with abandoned packets left refuses an enable and new lines, and
  // shows the state in its STATUS. Other writes and other feeds go on.
  task automatic test_abandoning();
    int f = NUM_FEEDS > 5 ? 5 : 1;
    int g = f - 1;
    write_check(feed_addr(f, 0), 32'h3);
    write_check(feed_addr(g, 0), 32'h0);
    @(negedge clk);
    feed_abandoning[f] = 1'b1;
    read_check(feed_addr(f, 'h30));
    write_check(feed_addr(f, 0), 32'h0);
    read_check(feed_addr(f, 'h30));
    read_check(feed_addr(g, 'h30));
    write_check(feed_addr(f, 0), 32'h1);
    write_check(feed_addr(f, 0), 32'h3);
    write_check(feed_addr(f, 0), 32'h3, 4'h0);
    write_check(feed_addr(f, 0), 32'h2);
    write_check(feed_addr(f, 0), 32'h0);
    write_check(feed_addr(f, 4), 32'h0000_0001);
    write_check(feed_addr(f, 8), 32'd9);
    write_check(feed_addr(f, 'h30), 32'h0);
    write_check(feed_addr(f, 'h30), 32'h1);
    write_check(feed_addr(g, 0), 32'h1);
    write_check(feed_addr(g, 0), 32'h0);
    check_outputs();
    @(negedge clk);
    feed_abandoning[f] = 1'b0;
    read_check(feed_addr(f, 'h30));
    // A read waiting behind the disable starts in the cycle after its response
    // and must see the mark, and so must a later enable.
    write_check(feed_addr(f, 0), 32'h3);
    abandon_on_disable[f] = 1'b1;
    begin
      bit [31:0] data;
      bit [1:0] read_response;
      bit [1:0] write_response;
      check_equal("model of the disable", expect_write(feed_addr(f, 0), 32'h2, 4'hF), OKAY);
      fork
        axi_write(feed_addr(f, 0), 32'h2, 4'hF, write_response);
        begin
          repeat (2) @(negedge clk);
          axi_read(feed_addr(f, 'h30), data, read_response);
        end
      join
      check_equal("bresp of the disable", write_response, OKAY);
      check_equal("rresp of STATUS after the disable", read_response, OKAY);
      check_equal("STATUS right after the disable", data, 32'h1);
    end
    write_check(feed_addr(f, 0), 32'h3);
    abandon_on_disable[f] = 1'b0;
    @(negedge clk);
    feed_abandoning[f] = 1'b0;
    read_check(feed_addr(f, 'h30));
    write_check(feed_addr(f, 4), 32'h0000_0001);
    write_check(feed_addr(f, 0), 32'h1);
    write_check(feed_addr(f, 0), 32'h0);
    check_outputs();
  endtask

  task automatic test_strobes();
    foreach (TIMING_REGISTERS[i]) begin
      write_check(TIMING_REGISTERS[i], $urandom);
      write_check(TIMING_REGISTERS[i], $urandom, 4'($urandom));
      read_check(TIMING_REGISTERS[i]);
    end
    write_check(A_SCRATCH, 32'h1111_1111);
    write_check(A_SCRATCH, 32'hAABB_CCDD, 4'b0101);
    read_check(A_SCRATCH);
    write_check(A_SCRATCH, 32'h0000_0000, 4'b0000);
    read_check(A_SCRATCH);
    write_check(feed_addr(0, 'h14), 32'h8765_4321, 4'b1000);
    write_check(feed_addr(0, 'h10), 32'h8765_4321, 4'b0010);
    write_check(domain_addr(0, 8), 32'hFFFF_FFFF, 4'b1100);
    read_check(domain_addr(0, 8));
    check_outputs();
  endtask

  task automatic test_interrupts();
    write_check(A_IRQ_ENABLE, 32'h1F);
    check_equal("irq idle", irq, 0);
    @(negedge clk);
    ring_error_set = 4'b0100;
    cause_model[2] = 1;
    @(negedge clk);
    ring_error_set = 0;
    #1;
    check_equal("irq one cycle after the set pulse", irq, 0);
    tick();
    check_equal("irq two cycles after the set pulse", irq, 1);
    read_check(A_IRQ_CAUSE);
    write_check(A_IRQ_CAUSE, 32'h0000_0003);
    read_check(A_IRQ_CAUSE);
    write_check(A_IRQ_CAUSE, 32'h0000_0004, 4'h0);
    read_check(A_IRQ_CAUSE);
    write_check(A_IRQ_CAUSE, 32'h0000_0004);
    tick();
    tick();
    check_equal("irq after clear", irq, 0);
    // a set pulse in the commit cycle of a clear wins: the set is dropped in the first B cycle
    @(negedge clk);
    ring_error_set = 4'b0001;
    cause_model[0] = 1;
    fork
      write_check(A_IRQ_CAUSE, 32'h0000_0001);
      begin
        do @(negedge clk); while (!bvalid);
        ring_error_set = 0;
      end
    join
    cause_model[0] = 1;
    tick();
    read_check(A_IRQ_CAUSE);
    write_check(A_IRQ_ENABLE, 32'h10);
    tick();
    tick();
    check_equal("irq masked", irq, 0);
    // initialization done
    @(negedge clk);
    init_done = 1;
    @(negedge clk);
    init_model = 1;
    cause_model[4] = 1;
    #1;
    tick();
    check_equal("irq on init done", irq, 1);
    read_check(A_STATUS);
    read_check(A_IRQ_CAUSE);
    write_check(A_IRQ_CAUSE, 32'h1F);
    write_check(A_IRQ_ENABLE, 32'h0);
    tick();
    tick();
    check_outputs();
    // ring status inputs
    ring_error = 4'b1010;
    for (int r = 0; r < NUM_RINGS; r++) ring_prod[r*32+:32] = $urandom;
    for (int r = 0; r < NUM_RINGS; r++) begin
      read_check(ring_addr(r, 'h14));
      read_check(ring_addr(r, 'h18));
    end
    // restart pulses
    for (int r = 0; r < NUM_RINGS; r++) write_check(ring_addr(r, 'hC), 32'h2 | (r & 1));
    write_check(ring_addr(1, 'hC), 32'h2, 4'h0);
    write_check(ring_addr(1, 'hC), 32'h0);
    check_outputs();
  endtask

  task automatic test_histogram();
    bit [31:0] data;
    bit [ 1:0] response;
    hist_busy_known = 1;
    // a slow answer: STATUS shows busy and the data read waits for it
    hrd_delay_max = 0;
    hrd_ready_percent = 100;
    for (int n = 0; n < 3; n++) begin
      write_check(A_HIST_SELECT, ((64 + n) << 8) | (65 + n));
      read_check(A_HIST_LO);
      read_check(A_HIST_HI);
      read_check(A_HIST_SELECT);
    end
    hrd_ready_percent = 10;
    hrd_delay_max = 40;
    for (int n = 0; n < 30; n++) begin
      int hist = $urandom_range(63 + NUM_FEEDS);
      int word = $urandom_range(67);
      if (n % 3 == 0) hrd_ready_percent = 0;
      write_check(A_HIST_SELECT, (hist << 8) | word);
      axi_read(A_STATUS, data, response);
      check_equal("status read while busy", response, OKAY);
      if (n % 3 == 0) begin
        check_equal("HIST_BUSY while the request waits", data[1], 1);
        hrd_ready_percent = 10;
      end
      if (n % 2 == 0) read_check(A_HIST_HI);
      read_check(A_HIST_LO);
      read_check(A_HIST_HI);
      read_check(A_STATUS);
      check_equal("request hist", last_request_hist, hist);
      check_equal("request word", last_request_word, word);
    end
    check_equal("histogram requests", hist_requests_seen, hist_requests_model);
    hrd_ready_percent = 50;
    hrd_delay_max = 6;
  endtask

  task automatic read_all_counters();
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_check(cnt_addr[i]);
      read_check(cnt_addr[i] + 4);
    end
  endtask

  task automatic take_snapshot(input bit clear);
    int seen_before = snapshots_seen;
    write_check(A_SNAPSHOT, clear ? 32'h3 : 32'h1);
    check_equal("snapshot pulses", snapshots_seen - seen_before, 1);
    check_equal("snapshot in the first cycle of the B response", snapshot_cycle,
                last_b_first_cycle);
  endtask

  task automatic test_counters();
    pulse_percent = 30;
    repeat (50) tick();
    take_snapshot(0);
    read_all_counters();
    repeat (37) tick();
    take_snapshot(1);
    read_all_counters();
    repeat (20) tick();
    write_check(A_SNAPSHOT, 32'h2);
    take_snapshot(0);
    read_all_counters();
    read_check(A_SNAPSHOT);
    pulse_percent = 0;
    repeat (4) tick();
    take_snapshot(0);
    read_all_counters();
    take_snapshot(0);
    read_all_counters();
  endtask

  // Saturation and the carry between the halves need large counts, so every
  // live count is loaded directly. Counter g starts at preload_value - g % preload_spread.
  longint unsigned preload_value;
  int preload_spread = 1;
  event preload_event;

  function automatic longint unsigned preload_of(int g);
    return preload_value - longint'(g % preload_spread);
  endfunction

  for (genvar g = 0; g < NUM_COUNTERS; g++) begin : g_preload
    always @(preload_event) begin
      longint unsigned value;
      value = preload_of(g);
      dut.u_counters.g_counter[g].u_counter.low_reg = value[23:0];
      dut.u_counters.g_counter[g].u_counter.carry_reg = 1'b0;
      dut.u_counters.g_counter[g].u_counter.high_reg = value[47:24];
    end
  end

  // Counters cross from the low into the high half over some 60 cycles of
  // pulses, so every snapshot here falls on carries in flight.
  task automatic test_carry();
    pulse_percent = 0;
    pulse_all = 0;
    repeat (4) tick();
    preload_value  = (64'd5 << 24) | 64'hFF_FFFF;
    preload_spread = 61;
    ->preload_event;
    foreach (cnt_acc[i]) cnt_acc[i] = preload_of(i);
    tick();
    preload_spread = 1;
    for (int round = 0; round < 3; round++) begin
      pulse_all = 1;
      repeat (15) tick();
      take_snapshot(0);
      pulse_all = 0;
      read_all_counters();
    end
    repeat (4) tick();
    take_snapshot(1);
    read_all_counters();
  endtask

  task automatic test_saturation();
    pulse_percent = 0;
    pulse_all = 0;
    repeat (4) tick();
    preload_value = COUNT_MAX - 100;
    ->preload_event;
    foreach (cnt_acc[i]) cnt_acc[i] = preload_value;
    tick();
    pulse_all = 1;
    repeat (30) tick();
    take_snapshot(0);
    read_all_counters();
    repeat (100) tick();
    take_snapshot(0);
    pulse_all = 0;
    foreach (cnt_shadow[i])
      check_equal($sformatf("model counter %0d saturated", i), cnt_shadow[i], COUNT_MAX);
    read_all_counters();
    repeat (4) tick();
    take_snapshot(1);
    read_all_counters();
    take_snapshot(0);
    read_all_counters();
  endtask

  // A TAKE that finds the statistics unit busy is answered and held until
  // the unit is ready, and further TAKEs join it.
  task automatic wait_for_pulses(input int target);
    int waited = 0;
    while (snapshots_seen < target && waited < 20000) begin
      tick();
      waited++;
    end
    checks++;
    if (snapshots_seen < target) fail("held snapshot never taken");
  endtask

  task automatic test_snapshot_hold();
    int seen_before;
    pulse_percent = 30;
    ready_percent = 100;
    scrub_model_cycles = 0;

    // TAKE, then TAKE with CLEAR, during one hold
    ready_hold = 1;
    repeat (5) tick();
    seen_before = snapshots_seen;
    write_check(A_SNAPSHOT, 32'h1);
    check_equal("SNAPSHOT_PENDING model after a held TAKE", pending_model, 1);
    read_check(A_STATUS);
    read_check(A_SNAPSHOT);
    read_check(cnt_addr[0]);
    read_check(cnt_addr[NUM_COUNTERS-1] + 4);
    write_check(A_SNAPSHOT, 32'h3);
    read_check(A_STATUS);
    repeat (40) tick();
    check_equal("pulses while held", snapshots_seen - seen_before, 0);
    ready_hold = 0;
    wait_for_pulses(seen_before + 1);
    repeat (10) tick();
    check_equal("one pulse for two held TAKEs", snapshots_seen - seen_before, 1);
    check_equal("held snapshot in the cycle after the unit is ready", snapshot_cycle,
                ready_rise_cycle + 1);
    poll_pending();
    read_check(A_STATUS);
    read_check(A_SNAPSHOT);
    read_all_counters();
    take_snapshot(0);
    read_all_counters();

    // CLEAR on the first TAKE only
    ready_hold = 1;
    repeat (3) tick();
    seen_before = snapshots_seen;
    write_check(A_SNAPSHOT, 32'h3);
    write_check(A_SNAPSHOT, 32'h1);
    write_check(A_SNAPSHOT, 32'h2);
    read_check(A_STATUS);
    ready_hold = 0;
    wait_for_pulses(seen_before + 1);
    repeat (10) tick();
    check_equal("one pulse for two held TAKEs and a CLEAR alone", snapshots_seen - seen_before, 1);
    poll_pending();
    read_all_counters();
    take_snapshot(0);
    read_all_counters();

    // a TAKE right after a snapshot waits for the scrub
    scrub_model_cycles = 300;
    seen_before = snapshots_seen;
    take_snapshot(0);
    write_check(A_SNAPSHOT, 32'h3);
    read_check(A_STATUS);
    check_equal("pulses before the scrub ends", snapshots_seen - seen_before, 1);
    wait_for_pulses(seen_before + 2);
    check_equal("held snapshot in the cycle after the unit is ready", snapshot_cycle,
                ready_rise_cycle + 1);
    poll_pending();
    read_check(A_SNAPSHOT);
    read_all_counters();
    repeat (400) tick();
    take_snapshot(0);
    read_all_counters();
    scrub_model_cycles = 0;
    pulse_percent = 0;
  endtask

  // The unit gets ready in the CHECK or the COMMIT cycle of a second TAKE.
  // In COMMIT the two join in one pulse. In CHECK the held one goes out in
  // COMMIT, and the second TAKE is held again.
  localparam int ST_CHECK = 6;
  localparam int ST_COMMIT = 7;

  task automatic release_in_state(input int state);
    forever begin
      @(posedge clk);
      #0.2;
      if (dut.state_reg == state && dut.access_write_reg && dut.access_addr_reg == A_SNAPSHOT / 4)
        break;
    end
    ready_hold = 0;
  endtask

  task automatic test_snapshot_edges();
    int seen_before;
    longint first_b;
    pulse_percent = 30;
    ready_percent = 100;
    scrub_model_cycles = 0;

    ready_hold = 1;
    repeat (3) tick();
    seen_before = snapshots_seen;
    write_check(A_SNAPSHOT, 32'h1);
    fork
      release_in_state(ST_COMMIT);
      write_check(A_SNAPSHOT, 32'h3);
    join
    repeat (10) tick();
    check_equal("ready in COMMIT: one pulse", snapshots_seen - seen_before, 1);
    check_equal("ready in COMMIT: pulse in the first B cycle", snapshot_cycle, last_b_first_cycle);
    poll_pending();
    read_all_counters();

    scrub_model_cycles = 100;
    ready_hold = 1;
    repeat (3) tick();
    seen_before = snapshots_seen;
    write_check(A_SNAPSHOT, 32'h3);
    fork
      release_in_state(ST_CHECK);
      write_check(A_SNAPSHOT, 32'h1);
    join
    first_b = last_b_first_cycle;
    check_equal("ready in CHECK: first pulse in COMMIT", snapshot_cycle, first_b - 1);
    check_equal("ready in CHECK: second TAKE held", pending_model, 1);
    read_check(A_STATUS);
    wait_for_pulses(seen_before + 2);
    repeat (10) tick();
    check_equal("ready in CHECK: two pulses", snapshots_seen - seen_before, 2);
    poll_pending();
    read_check(A_SNAPSHOT);
    read_all_counters();
    scrub_model_cycles = 0;
    pulse_percent = 0;
  endtask

  // Random readiness, scrub lengths and TAKE bursts. The hold model checks
  // every pulse and SNAPSHOT_PENDING in every cycle.
  task automatic test_snapshot_random(input int rounds);
    pulse_percent = 20;
    for (int n = 0; n < rounds; n++) begin
      int burst = $urandom_range(1, 3);
      ready_percent = $urandom_range(5, 100);
      scrub_model_cycles = $urandom_range(3) == 0 ? 0 : $urandom_range(200);
      for (int b = 0; b < burst; b++) begin
        write_check(A_SNAPSHOT, $urandom_range(1) ? 32'h3 : 32'h1);
        repeat ($urandom_range(20)) tick();
      end
      ready_percent = 100;
      poll_pending();
      read_check(A_SNAPSHOT);
      for (int c = 0; c < 12; c++) begin
        int i = $urandom_range(NUM_COUNTERS - 1);
        read_check(cnt_addr[i]);
        read_check(cnt_addr[i] + 4);
      end
    end
    ready_percent = 100;
    scrub_model_cycles = 0;
    repeat (10) tick();
    pulse_percent = 0;
  endtask

  // A read and a write meet; the read must see the write exactly when its B came first.
  task automatic test_meet();
    int write_first = 0;
    int read_first = 0;
    for (int n = 0; n < 60; n++) begin
      int a;
      bit [31:0] value;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] data;
      bit [31:0] dont_care;
      bit [1:0] response;
      bit [1:0] ignored;
      bit [1:0] expected;
      if (n % 3 == 0) a = A_SCRATCH;
      else if (n % 3 == 1) a = feed_addr(n % NUM_FEEDS, 'h18);
      else a = template_addr(n % NUM_TEMPLATES, 4);
      value = $urandom;
      if (n % 3 == 2) value &= 32'h0000_0300;
      old_value = expect_read(a, ignored, dont_care);
      expected  = expect_write(a, value, 4'hF);
      new_value = expect_read(a, ignored, dont_care);
      fork
        begin
          bit [1:0] write_response;
          axi_write(a, value, 4'hF, write_response, 1);
          check_equal("bresp in meet", write_response, expected);
        end
        axi_read(a, data, response, 1);
      join
      check_equal("rresp in meet", response, OKAY);
      if (last_b_cycle < last_r_valid_cycle) begin
        write_first++;
        check_equal("read after write", data, new_value);
      end else begin
        read_first++;
        check_equal("read before write", data, old_value);
      end
    end
    $display("meet: write first %0d, read first %0d", write_first, read_first);
    checks++;
    if (write_first == 0 || read_first == 0) fail("meet test did not see both orders");
  endtask

  function automatic bit [31:0] random_data(kind_t kind, int word);
    bit [31:0] value = $urandom;
    case (kind)
      K_FEED: if (word == 2) value = $urandom_range(80);
      K_TEMPLATE: if (word >= 2) value = value & 32'h000F_00FF;
      K_RING: if (word == 2) value = $urandom_range(24);
      K_HIST: value = ($urandom_range(63 + NUM_FEEDS + 2) << 8) | $urandom_range(69);
      default: ;
    endcase
    if ($urandom_range(3) == 0) value = value & 32'h0000_0001;
    return value;
  endfunction

  task automatic test_random(input int count);
    int entry, word;
    hist_busy_known = 0;
    for (int n = 0; n < count; n++) begin
      int a;
      int pick = $urandom_range(99);
      kind_t kind;
      if (pick < 10) a = $urandom_range(16'hFFFF) & ~3;
      else if (pick < 25) begin
        case ($urandom_range(
            5
        ))
          0: a = feed_addr($urandom_range(NUM_FEEDS - 1), 0);
          1: a = domain_addr($urandom_range(NUM_DOMAINS - 1), 0);
          2: a = port_addr($urandom_range(NUM_PORTS - 1), 0);
          3: a = ring_addr($urandom_range(3), 'hC);
          4: a = A_CONTROL;
          default: a = A_IRQ_ENABLE;
        endcase
      end else a = map_list[$urandom_range(map_list.size()-1)];
      kind = classify(a, entry, word);
      if (kind == K_GLOBAL && a == A_SNAPSHOT) continue;
      if ($urandom_range(2) == 0) read_check(a);
      else begin
        write_check(a, random_data(kind, word), $urandom_range(3) == 0 ? 4'($urandom) : 4'hF);
        if ($urandom_range(3) == 0) read_check(a);
      end
      if (n % 50 == 0) check_outputs();
    end
    check_outputs();
    hist_busy_known = 1;
  endtask

  // Reset while accesses, pulses and a histogram request are in flight.
  task automatic test_reset_under_traffic();
    pulse_percent = 40;
    hrd_delay_max = 20;
    fork
      begin
        bit [1:0] response;
        axi_write(A_HIST_SELECT, 32'h0000_0102, 4'hF, response);
        axi_write(A_SCRATCH, 32'h1234_5678, 4'hF, response);
      end
      begin
        repeat ($urandom_range(3, 9)) @(negedge clk);
        rst = 1;
      end
    join
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    repeat (3) @(negedge clk);
    pulse_percent = 0;
    repeat (3) @(negedge clk);
    model_reset();
    init_model = 0;
    init_done = 0;
    rst = 0;
    test_first_cycle();
    hrd_delay_max = 6;
    hist_requests_seen = 0;
    read_check(A_HIST_LO);
    check_outputs();
    for (int i = 0; i < 40; i++) read_check(map_list[$urandom_range(map_list.size()-1)]);
  endtask

  // MAIN
  initial begin
    int seed;
    int random_count;
    seed = 1;
    random_count = 3000;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    if ($value$plusargs("count=%d", random_count)) $display("random accesses %0d", random_count);
    build_map();
    model_reset();
    $display("map: %0d registers, %0d counters", map_list.size(), NUM_COUNTERS);
    repeat (5) @(negedge clk);
    rst = 0;
    test_first_cycle();
    test_reset_values();
    test_strobes();
    test_refused();
    test_abandoning();
    test_interrupts();
    test_histogram();
    test_counters();
    test_saturation();
    test_carry();
    test_snapshot_hold();
    test_snapshot_edges();
    test_snapshot_random(40);
    test_meet();
    test_occupancy();
    test_random(random_count);
    test_reset_under_traffic();
    test_counters();
    repeat (10) tick();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
