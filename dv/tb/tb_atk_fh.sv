// Top-level testbench of atka-fh, driven by files that the scenario runner writes.
`timescale 1ns / 1ps

// MAC MODEL
module tb_mac #(
    parameter int PORT      = 0,
    parameter int DATA_W    = 128,
    parameter int MAX_BEATS = 131072
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                go,
    input  logic                init_seen,
    input  logic [         7:0] phase,
    output logic [  DATA_W-1:0] tdata,
    output logic [DATA_W/8-1:0] tkeep,
    output logic                tvalid,
    input  logic                tready,
    output logic                tlast,
    output logic [        63:0] tuser,
    output logic                done,
    output int                  stall_cycles,
    output int                  low_cycles
);
  localparam int KEEP_W = DATA_W / 8;

  // Beat word: [127:0] data, [143:128] keep, [144] last, [145] first,
  // [209:146] tuser, [241:210] cycle, [249:242] phase. Entry 0 holds the count.
  logic [255:0] beats[0:MAX_BEATS];
  string dir;
  int count;
  int index;
  int cycle;
  logic loaded;

  initial begin
    loaded = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    #0;
    $readmemh($sformatf("%s/port%0d.hex", dir, PORT), beats);
    count  = int'(beats[0][31:0]);
    loaded = 1'b1;
  end

  logic started;

  assign done = loaded && (index > count || beats[index][249:242] > phase);

  always @(posedge clk) begin
    if (rst) begin
      tvalid <= 1'b0;
      cycle  <= 0;
      // Reset abandons the rest of this phase, frame in flight included.
      if (started) begin
        while (index <= count && beats[index][249:242] <= phase) index = index + 1;
        started <= 1'b0;
      end
    end else begin
      if (go) begin
        cycle   <= cycle + 1;
        started <= 1'b1;
      end
      if (init_seen && !tready) low_cycles <= low_cycles + 1;
      if (tvalid && !tready && init_seen) stall_cycles <= stall_cycles + 1;
      if (!tvalid || tready) begin
        if (tvalid) index = index + 1;
        tvalid <= 1'b0;
        if (loaded && index <= count && go && beats[index][249:242] == phase &&
            cycle >= int'(beats[index][241:210])) begin
          tvalid <= 1'b1;
          tdata  <= beats[index][DATA_W-1:0];
          tkeep  <= beats[index][128+:KEEP_W];
          tlast  <= beats[index][144];
          tuser  <= beats[index][145] ? beats[index][209:146] : 64'd0;
        end
      end
    end
  end

  initial begin
    index = 1;
    started = 1'b0;
    stall_cycles = 0;
    low_cycles = 0;
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tuser = '0;
  end
endmodule

// FEED SINK AND SCOREBOARD
module tb_sink #(
    parameter int FEED     = 0,
    parameter int DATA_W   = 128,
    parameter int MAX_EXP  = 131072,
    parameter int STALL_PC = 20
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                go,
    input  int                  now,
    input  int                  log_fd,
    input  logic [         7:0] phase,
    input  logic [         7:0] final_phase,
    input  int                  stall_pct,
    input  logic [  DATA_W-1:0] tdata,
    input  logic [DATA_W/8-1:0] tkeep,
    input  logic                tvalid,
    output logic                tready,
    input  logic                tlast,
    input  logic [        63:0] tuser,
    output int                  errors,
    output int                  received,
    output int                  expected
);
  localparam int KEEP_W = DATA_W / 8;

  // Expected word: [127:0] data, [143:128] keep, [144] last, [145] first, [209:146] tuser.
  logic [255:0] exp_beats[0:MAX_EXP];
  string dir;
  logic in_packet;
  logic [DATA_W-1:0] mask;

  // Hold word: [63:56] feed, [55:28] first cycle after go, [27:0] length in cycles.
  logic [63:0] holds[0:64];
  int hold_count;
  int traffic_cycle;
  logic hold;
  logic hold_seen;
  logic offered;
  int packet_index;
  int start_cycle;
  int hold_blocked;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    #0;
    $readmemh($sformatf("%s/exp_feed%0d.hex", dir, FEED), exp_beats);
    expected = int'(exp_beats[0][31:0]);
    for (int i = 0; i <= 64; i++) holds[i] = '0;
    $readmemh($sformatf("%s/sinks.hex", dir), holds);
    hold_count = int'(holds[0][31:0]);
  end

  // HOLD WINDOWS
  always_comb begin
    hold = 1'b0;
    for (int i = 1; i <= hold_count && i <= 64; i++) begin
      if (int'(holds[i][63:56]) == FEED && go && traffic_cycle >= int'(holds[i][55:28]) &&
          traffic_cycle < int'(holds[i][55:28]) + int'(holds[i][27:0]))
        hold = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      traffic_cycle <= 0;
      hold_seen <= 1'b0;
    end else begin
      if (go) traffic_cycle <= traffic_cycle + 1;
      hold_seen <= hold;
      if (hold && !hold_seen) $fdisplay(log_fd, "H %0d %0d %0d start", phase, FEED, now);
      if (!hold && hold_seen)
        $fdisplay(log_fd, "H %0d %0d %0d end %0d", phase, FEED, now, hold_blocked);
      if (hold_seen && tvalid && !tready) hold_blocked <= hold_blocked + 1;
    end
  end

  // PACKET TIMING
  always @(posedge clk) begin
    if (rst) begin
      offered <= 1'b0;
      packet_index <= 0;
    end else if (tvalid) begin
      if (!offered) begin
        offered <= 1'b1;
        start_cycle <= now;
      end
      if (tready && tlast) begin
        $fdisplay(log_fd, "P %0d %0d %0d %0d %0d", phase, FEED, packet_index,
                  offered ? start_cycle : now, now);
        packet_index <= packet_index + 1;
        offered <= 1'b0;
      end
    end
  end

  initial begin
    errors = 0;
    received = 0;
    tready = 1'b0;
    in_packet = 1'b0;
    offered = 1'b0;
    hold_blocked = 0;
  end

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) mask[i*8+:8] = {8{tkeep[i]}};
  end

  always @(posedge clk) begin
    if (rst) begin
      tready <= 1'b1;
      received <= 0;
      in_packet <= 1'b0;
    end else begin
      tready <= ($urandom % 100) >= stall_pct && !hold;
      // Streams of a phase ended by reset are not scored.
      if (tvalid && tready && phase == final_phase) begin
        if (received >= expected) begin
          $error("feed %0d: beat %0d beyond the %0d expected, data %h", FEED, received,
                 expected, tdata);
          errors <= errors + 1;
        end else begin
          logic [255:0] want;
          want = exp_beats[received+1];
          if ((tdata & mask) !== (want[DATA_W-1:0] & mask) || tkeep !== want[128+:KEEP_W] ||
              tlast !== want[144]) begin
            $error("feed %0d beat %0d: data %h keep %h last %b, expected %h %h %b", FEED,
                   received, tdata, tkeep, tlast, want[DATA_W-1:0], want[128+:KEEP_W],
                   want[144]);
            errors <= errors + 1;
          end
          if (!in_packet && tuser[34:0] !== want[146+:35]) begin
            $error("feed %0d beat %0d: tuser %h, expected %h", FEED, received, tuser[34:0],
                   want[146+:35]);
            errors <= errors + 1;
          end
        end
        $fdisplay(log_fd, "B %0d %0d %0d %0d %h %h %h", phase, FEED, now, tlast, tkeep,
                  in_packet ? 35'd0 : tuser[34:0], tdata);
        received  <= received + 1;
        in_packet <= !tlast;
      end
    end
  end
endmodule

// HOST MEMORY, AXI4 WRITE SLAVE
module tb_host_mem #(
    parameter int MAX_ERR = 4096
) (
    input  logic         clk,
    input  logic         rst,
    input  logic         core_rst,
    input  logic         release_b,
    input  int           cycle,
    input  logic [  7:0] phase,
    input  int           ready_pct,
    input  int           resp_delay,
    input  logic         err_set,
    input  int           err_burst,
    input  int           log_fd,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    output int           errors,
    output int           bursts,
    output int           outstanding,
    output logic         mid_burst
);
  localparam int QUEUE = 64;

  logic err_map[0:MAX_ERR-1];
  logic [63:0] aw_addr_q[0:QUEUE-1];
  logic [7:0] aw_len_q[0:QUEUE-1];
  logic [7:0] aw_phase_q[0:QUEUE-1];
  int aw_head, aw_tail;
  int beat;
  int b_due[0:QUEUE-1];
  logic [1:0] b_resp_q[0:QUEUE-1];
  logic [7:0] b_phase_q[0:QUEUE-1];
  int b_serial_q[0:QUEUE-1];
  int b_head, b_tail;
  int now;
  logic [63:0] held_awaddr;
  logic held_aw;

  // Serial numbers run on across resets of the memory, so every burst keeps its own
  // number in the log. Bursts below old_end were issued before the last core reset.
  int serial_base;
  int answered;
  int old_end;
  logic core_rst_seen;
  logic rst_seen;
  logic held_w_old;
  int b_serial;
  logic [7:0] b_phase;
  logic [15:0] strobe_want;

  initial begin
    for (int i = 0; i < MAX_ERR; i++) err_map[i] = 1'b0;
    errors = 0;
    bursts = 0;
    now = 0;
    serial_base = 0;
    answered = 0;
    old_end = 0;
    core_rst_seen = 1'b0;
    rst_seen = 1'b0;
    held_w_old = 1'b0;
  end

  always @(posedge clk) begin
    if (err_set && err_burst < MAX_ERR) err_map[err_burst] <= 1'b1;
  end

  assign outstanding = aw_tail - b_head;
  assign mid_burst = beat != 0;

  always @(posedge clk) begin
    core_rst_seen <= core_rst;
    rst_seen <= rst;
    // An address still waiting for awready when the interconnect resets is logged with it.
    if (rst && !rst_seen)
      $fdisplay(log_fd, "A %0d %0d %0d %0d %0d %h", phase, cycle, serial_base + aw_tail, answered,
                int'(held_aw), held_awaddr);
    if (rst) begin
      awready <= 1'b1;
      wready <= 1'b1;
      bvalid <= 1'b0;
      serial_base = serial_base + aw_tail;
      answered = serial_base;
      old_end = 0;
      held_w_old <= 1'b0;
      aw_head = 0;
      aw_tail = 0;
      b_head = 0;
      b_tail = 0;
      beat = 0;
      held_aw <= 1'b0;
    end else begin
      now = now + 1;

      // CORE RESET ALONE
      // A beat held when rst rose keeps its strobes, later beats of old bursts carry none,
      // no new address may appear before the last old response, and responses wait
      // while rst is high, so that one is offered in the first cycle after it.
      if (core_rst && !core_rst_seen) begin
        old_end = serial_base + aw_tail + int'(awvalid && !awready);
        held_w_old <= wvalid && !wready;
        $fdisplay(log_fd, "R %0d %0d %0d %0d", phase, cycle, old_end, answered);
      end
      if (!core_rst && core_rst_seen)
        $fdisplay(log_fd, "F %0d %0d %0d", phase, cycle, int'(bvalid));

      // ADDRESS
      if (awvalid && serial_base + aw_tail >= old_end && answered < old_end) begin
        $error("m_axi: burst %0d presented before the %0d bursts issued ahead of reset were answered",
               serial_base + aw_tail, old_end);
        errors <= errors + 1;
      end
      if (awvalid && awready) begin
        if (awburst !== 2'b01 || awsize !== 3'd4 || awlen > 8'd15 || awid !== 4'd0) begin
          $error("m_axi: burst %0d has burst %0d size %0d len %0d id %0d", bursts, awburst,
                 awsize, awlen, awid);
          errors <= errors + 1;
        end
        if (int'(awaddr[11:0]) + (int'(awlen) + 1) * 16 > 4096 || awaddr[3:0] != 4'd0) begin
          $error("m_axi: burst at %h len %0d crosses 4 KB or is unaligned", awaddr, awlen);
          errors <= errors + 1;
        end
        $fdisplay(log_fd, "Q %0d %0d %h %0d %0d", phase, serial_base + aw_tail, awaddr, cycle, awlen);
        aw_addr_q[aw_tail%QUEUE] = awaddr;
        aw_len_q[aw_tail%QUEUE] = awlen;
        aw_phase_q[aw_tail%QUEUE] = phase;
        aw_tail = aw_tail + 1;
        bursts <= bursts + 1;
      end
      held_aw <= awvalid && !awready;
      held_awaddr <= awaddr;
      if (held_aw && (!awvalid || awaddr !== held_awaddr)) begin
        $error("m_axi: awvalid or awaddr changed before awready");
        errors <= errors + 1;
      end
      awready <= ($urandom % 100) < ready_pct && (aw_tail - b_head) < QUEUE - 2;

      // DATA
      if (wvalid && wready) begin
        if (aw_head == aw_tail) begin
          $error("m_axi: write data ahead of its address");
          errors <= errors + 1;
        end else begin
          strobe_want = 16'hFFFF;
          // A beat taken in the first cycle of the core reset was loaded before it.
          if (serial_base + aw_head < old_end && !held_w_old && !(core_rst && !core_rst_seen))
            strobe_want = 16'h0000;
          held_w_old <= 1'b0;
          if (wstrb !== strobe_want) begin
            $error("m_axi: burst %0d beat %0d has strobes %h, expected %h", serial_base + aw_head,
                   beat, wstrb, strobe_want);
            errors <= errors + 1;
          end
          $fdisplay(log_fd, "W %0d %0d %h %h %h %0d", aw_phase_q[aw_head%QUEUE],
                    serial_base + aw_head, aw_addr_q[aw_head%QUEUE] + 64'(beat * 16), wdata, wstrb,
                    cycle);
          if (wlast !== (beat == int'(aw_len_q[aw_head%QUEUE]))) begin
            $error("m_axi: wlast %b on beat %0d of len %0d", wlast, beat,
                   aw_len_q[aw_head%QUEUE]);
            errors <= errors + 1;
          end
          if (beat == int'(aw_len_q[aw_head%QUEUE])) begin
            b_due[b_tail%QUEUE] = now + (resp_delay > 0 ? ($urandom % resp_delay) : 0);
            b_resp_q[b_tail%QUEUE] = (aw_head < MAX_ERR && err_map[aw_head]) ? 2'b10 : 2'b00;
            b_phase_q[b_tail%QUEUE] = aw_phase_q[aw_head%QUEUE];
            b_serial_q[b_tail%QUEUE] = serial_base + aw_head;
            b_tail = b_tail + 1;
            aw_head = aw_head + 1;
            beat = 0;
          end else begin
            beat = beat + 1;
          end
        end
      end
      wready <= ($urandom % 100) < ready_pct;

      // RESPONSE
      // A response counts once it is taken.
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        answered = answered + 1;
        $fdisplay(log_fd, "B %0d %0d %0d %0d", b_phase, b_serial, bresp, cycle);
      end
      if ((!bvalid || bready) && b_head < b_tail && (!core_rst || release_b) &&
          (now >= b_due[b_head%QUEUE] || b_serial_q[b_head%QUEUE] < old_end)) begin
        bvalid <= 1'b1;
        bid <= 4'd0;
        bresp <= b_resp_q[b_head%QUEUE];
        b_phase <= b_phase_q[b_head%QUEUE];
        b_serial <= b_serial_q[b_head%QUEUE];
        b_head = b_head + 1;
      end
    end
  end
endmodule

// TOP
module tb;
`ifdef ATK_SMALL
  localparam int NUM_PORTS = 4;
  localparam int DATA_W = 64;
  localparam int NUM_FEEDS = 8;
  localparam int NUM_CELLS = 256;
  localparam int NUM_BANKS = 4;
`else
  localparam int NUM_PORTS = 8;
  localparam int DATA_W = 128;
  localparam int NUM_FEEDS = 32;
  localparam int NUM_CELLS = 1024;
  localparam int NUM_BANKS = 8;
`endif
  localparam int KEEP_W = DATA_W / 8;
  localparam int MAX_CMDS = 65536;

  // COMMAND CODES
  localparam logic [7:0] OP_END = 8'h00;
  localparam logic [7:0] OP_WRITE = 8'h01;
  localparam logic [7:0] OP_READ_CHECK = 8'h02;
  localparam logic [7:0] OP_READ_LOG = 8'h03;
  localparam logic [7:0] OP_WAIT = 8'h04;
  localparam logic [7:0] OP_POLL = 8'h05;
  localparam logic [7:0] OP_GO = 8'h06;
  localparam logic [7:0] OP_DRAIN = 8'h07;
  localparam logic [7:0] OP_RESET = 8'h08;
  localparam logic [7:0] OP_AXI_ERROR = 8'h09;
  localparam logic [7:0] OP_RESET_PROBE = 8'h0A;
  localparam logic [7:0] OP_WRITE_ERROR = 8'h0B;
  localparam logic [7:0] OP_WAIT_DONE = 8'h0C;
  localparam logic [7:0] OP_INIT_SEEN = 8'h0D;
  localparam logic [7:0] OP_WAIT_UNTIL = 8'h20;
  localparam logic [7:0] OP_WRITE_MARK = 8'h21;
  localparam logic [7:0] OP_READ_EARLY = 8'h22;
  localparam logic [7:0] OP_CONSUME = 8'h23;
  localparam logic [7:0] OP_FIRST_ACCESS = 8'h24;
  localparam logic [7:0] OP_POLL_CLEAR = 8'h25;
  localparam logic [7:0] OP_READ_NOTE = 8'h26;
  localparam logic [7:0] OP_RESET_CORE = 8'h30;
  localparam logic [7:0] OP_RESET_AXI = 8'h31;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic axi_rst = 1'b1;  // host interconnect and memory
  logic mac_early = 1'b0;  // MACs leave reset ahead of the block
  logic mem_release = 1'b0;  // host memory offers held responses
  always #1.3021 clk = ~clk;

  string dir;
  int seed;
  int max_cycles;
  int sink_stall;
  int mem_ready;
  int mem_delay;
  int allow_stall_on_stats_hold;
  int final_phase_arg;
  int reset_levels;
  logic [7:0] final_phase;
  int cycle = 0;
  int errors = 0;
  int mem_fd;
  int csr_fd;
  int stream_fd;
  logic go = 1'b0;
  logic init_seen = 1'b0;
  logic [7:0] phase = 8'd0;
  logic err_set = 1'b0;
  int err_burst = 0;

  // DUT PORTS
  logic [NUM_PORTS*DATA_W-1:0] s_axis_tdata;
  logic [NUM_PORTS*KEEP_W-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS*64-1:0] s_axis_tuser;
  logic [NUM_FEEDS*DATA_W-1:0] m_axis_tdata;
  logic [NUM_FEEDS*KEEP_W-1:0] m_axis_tkeep;
  logic [NUM_FEEDS-1:0] m_axis_tvalid;
  logic [NUM_FEEDS-1:0] m_axis_tready;
  logic [NUM_FEEDS-1:0] m_axis_tlast;
  logic [NUM_FEEDS*64-1:0] m_axis_tuser;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic irq;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("sink_stall=%d", sink_stall)) sink_stall = 20;
    if (!$value$plusargs("mem_ready=%d", mem_ready)) mem_ready = 70;
    if (!$value$plusargs("mem_delay=%d", mem_delay)) mem_delay = 40;
    if (!$value$plusargs("allow_stall_on_stats_hold=%d", allow_stall_on_stats_hold))
      allow_stall_on_stats_hold = 0;
    if (!$value$plusargs("final_phase=%d", final_phase_arg)) final_phase_arg = 0;
    if (!$value$plusargs("reset_levels=%d", reset_levels)) reset_levels = 0;
    final_phase = 8'(final_phase_arg);
    void'($urandom(seed));
    mem_fd = $fopen($sformatf("%s/mem.log", dir), "w");
    csr_fd = $fopen($sformatf("%s/csr.log", dir), "w");
    stream_fd = $fopen($sformatf("%s/stream.log", dir), "w");
  end

  // CELL LEAK CHECK
  // After a full drain FREE_CELLS must read NUM_CELLS and every feed's CELLS must read 0.
  localparam logic [15:0] FREE_CELLS = 16'h0040;
  localparam logic [15:0] FEED_BASE = 16'h1000;
  localparam logic [15:0] FEED_STRIDE = 16'h0040;
  localparam logic [15:0] FEED_CELLS = 16'h0028;

  task automatic check_cells();
    logic [31:0] value;
    int free_cells;
    int held_cells;
    int held_feeds;
    axil_read(FREE_CELLS, value);
    free_cells = int'(value);
    held_cells = 0;
    held_feeds = 0;
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      axil_read(FEED_BASE + 16'(feed) * FEED_STRIDE + FEED_CELLS, value);
      if (value != 0) begin
        $display("feed %0d: CELLS %0d after the drain", feed, value);
        held_cells += int'(value);
        held_feeds++;
      end
    end
    $display("cells after drain: FREE_CELLS %0d of %0d, %0d cells held by %0d feeds", free_cells,
             NUM_CELLS, held_cells, held_feeds);
    if (free_cells != NUM_CELLS || held_feeds != 0) begin
      $error("cell leak: FREE_CELLS %0d of %0d and %0d cells held after the drain", free_cells,
             NUM_CELLS, held_cells);
      errors = errors + 1;
    end
  endtask

  // DUT
`ifdef ATK_SMALL
  atk_fh_small dut (
`else
  atk_fh_large dut (
`endif
      .clk           (clk),
      .rst           (rst),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .axi_rst       (axi_rst),
      .irq           (irq)
  );

  // PORT MODELS
  logic [NUM_PORTS-1:0] mac_done;
  int mac_stall[NUM_PORTS];
  int mac_low[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    tb_mac #(
        .PORT  (p),
        .DATA_W(DATA_W)
    ) mac (
        .clk         (clk),
        .rst         (rst && !mac_early),
        .go          (go),
        .init_seen   (init_seen),
        .phase       (phase),
        .tdata       (s_axis_tdata[p*DATA_W+:DATA_W]),
        .tkeep       (s_axis_tkeep[p*KEEP_W+:KEEP_W]),
        .tvalid      (s_axis_tvalid[p]),
        .tready      (s_axis_tready[p]),
        .tlast       (s_axis_tlast[p]),
        .tuser       (s_axis_tuser[p*64+:64]),
        .done        (mac_done[p]),
        .stall_cycles(mac_stall[p]),
        .low_cycles  (mac_low[p])
    );
  end

  // STALLS BEHIND A STATISTICS HOLD
  // More join samples than a statistics lane takes fill a bank's sample FIFO,
  // which holds the bank (a STATS_HOLD pulse), then the crossbar, then the
  // ports. Where a scenario allows it, a tready stall counts as explained only
  // within HOLD_WINDOW cycles of the last STATS_HOLD pulse of any bank. The
  // window covers the pulse's register, the crossbar and the walker's restart
  // before a port's input buffer frees a beat and tready rises again. Stalls
  // have been seen up to 4 cycles after a pulse, so 16 leaves margin without
  // excusing a stall of another cause. Every other stall fails.
  localparam int HOLD_WINDOW = 16;

  logic [NUM_BANKS-1:0] stats_hold = '0;  // written by the bound hold monitors
  int since_hold = HOLD_WINDOW + 1;
  int held_stall[NUM_PORTS];
  int longest_after_hold = 0;

  initial for (int p = 0; p < NUM_PORTS; p++) held_stall[p] = 0;

  always @(posedge clk) begin
    if (stats_hold != '0) since_hold <= 0;
    else if (since_hold <= HOLD_WINDOW) since_hold <= since_hold + 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!(rst && !mac_early) && init_seen && s_axis_tvalid[p] && !s_axis_tready[p] &&
          since_hold <= HOLD_WINDOW) begin
        held_stall[p]++;
        if (since_hold > longest_after_hold) longest_after_hold = since_hold;
      end
    end
  end

  // FEED SINKS
  int sink_errors[NUM_FEEDS];
  int sink_received[NUM_FEEDS];
  int sink_expected[NUM_FEEDS];

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_sink
    tb_sink #(
        .FEED  (f),
        .DATA_W(DATA_W)
    ) sink (
        .clk        (clk),
        .rst        (rst),
        .go         (go),
        .now        (cycle),
        .log_fd     (stream_fd),
        .phase      (phase),
        .final_phase(final_phase),
        .stall_pct  (sink_stall),
        .tdata      (m_axis_tdata[f*DATA_W+:DATA_W]),
        .tkeep      (m_axis_tkeep[f*KEEP_W+:KEEP_W]),
        .tvalid     (m_axis_tvalid[f]),
        .tready     (m_axis_tready[f]),
        .tlast      (m_axis_tlast[f]),
        .tuser      (m_axis_tuser[f*64+:64]),
        .errors     (sink_errors[f]),
        .received   (sink_received[f]),
        .expected   (sink_expected[f])
    );

    // Output data holds while the sink stalls.
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[f] && !m_axis_tready[f] |=> m_axis_tvalid[f] &&
        $stable(m_axis_tdata[f*DATA_W+:DATA_W]) && $stable(m_axis_tlast[f]))
    else $error("feed %0d: m_axis changed while stalled", f);
  end

  // HOST MEMORY
  int mem_errors;
  int mem_bursts;
  int mem_outstanding;

  logic mem_mid_burst;

  tb_host_mem host_mem (
      .clk        (clk),
      .rst        (axi_rst),
      .core_rst   (rst),
      .release_b  (mem_release),
      .cycle      (cycle),
      .phase      (phase),
      .ready_pct  (mem_ready),
      .resp_delay (mem_delay),
      .err_set    (err_set),
      .err_burst  (err_burst),
      .log_fd     (mem_fd),
      .awid       (m_axi_awid),
      .awaddr     (m_axi_awaddr),
      .awlen      (m_axi_awlen),
      .awsize     (m_axi_awsize),
      .awburst    (m_axi_awburst),
      .awvalid    (m_axi_awvalid),
      .awready    (m_axi_awready),
      .wdata      (m_axi_wdata),
      .wstrb      (m_axi_wstrb),
      .wlast      (m_axi_wlast),
      .wvalid     (m_axi_wvalid),
      .wready     (m_axi_wready),
      .bid        (m_axi_bid),
      .bresp      (m_axi_bresp),
      .bvalid     (m_axi_bvalid),
      .bready     (m_axi_bready),
      .errors     (mem_errors),
      .bursts     (mem_bursts),
      .outstanding(mem_outstanding),
      .mid_burst  (mem_mid_burst)
  );

  // INTERFACE CHECKS
  assert property (@(posedge clk) disable iff (axi_rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wlast) && $stable(m_axi_wstrb))
  else $error("m_axi: write data changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("s_axil: bvalid dropped before bready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("s_axil: read data changed while stalled");

  // No port takes a transfer while the logic behind it is in reset. The block's state is
  // random until the first reset edge.
  assert property (@(posedge clk) disable iff (cycle < 2)
      rst |-> (s_axis_tvalid & s_axis_tready) == '0 && (m_axis_tvalid & m_axis_tready) == '0)
  else $error("s_axis or m_axis transfer during rst");

  assert property (@(posedge clk) disable iff (cycle < 2)
      axi_rst |-> !(m_axi_awvalid && m_axi_awready) && !(m_axi_wvalid && m_axi_wready) &&
      !(m_axi_bvalid && m_axi_bready))
  else $error("m_axi: transfer during axi_rst");

  // The ready and valid levels themselves, in scenarios that ask for them
  assert property (@(posedge clk) disable iff (cycle < 2 || !reset_levels) rst |-> s_axis_tready == '0)
  else $error("s_axis: tready %b during rst, tvalid %b", $sampled(s_axis_tready),
              $sampled(s_axis_tvalid));

  assert property (@(posedge clk) disable iff (cycle < 2 || !reset_levels) rst |-> m_axis_tvalid == '0)
  else $error("m_axis: tvalid %b during rst", $sampled(m_axis_tvalid));

  assert property (@(posedge clk) disable iff (cycle < 2 || !reset_levels)
      axi_rst |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("m_axi: awvalid %b wvalid %b bready %b during axi_rst", $sampled(m_axi_awvalid),
              $sampled(m_axi_wvalid), $sampled(m_axi_bready));

  // Nothing leaves the block before the first traffic of a phase.
  logic reset_alone = 1'b0;

  always @(posedge clk) begin
    if (!rst && !go && (|m_axis_tvalid || (!reset_alone && (m_axi_awvalid || m_axi_wvalid)))) begin
      $error("output valid before traffic started");
      errors = errors + 1;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("watchdog: %0d cycles", cycle);
      $display("FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // REGISTER ACCESS
  // Requests change 100 ps after the falling edge and handshakes are sampled there, so
  // the testbench never races the block's own updates at the rising edge.
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [1:0] want);
    int waited;
    logic aw_fire, w_fire, b_fire;
    logic [1:0] resp;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    waited = 0;
    b_fire = 1'b0;
    while (!b_fire && waited < 10000) begin
      #0.1;
      aw_fire = s_axil_awvalid && s_axil_awready;
      w_fire  = s_axil_wvalid && s_axil_wready;
      b_fire  = s_axil_bvalid && s_axil_bready;
      resp    = s_axil_bresp;
      @(negedge clk);
      if (aw_fire) s_axil_awvalid = 1'b0;
      if (w_fire) s_axil_wvalid = 1'b0;
      waited++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    if (!b_fire || resp !== want) begin
      $error("s_axil: write %h = %h gave bresp %0d, expected %0d", addr, data, resp, want);
      errors = errors + 1;
    end
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    int waited;
    logic ar_fire, r_fire;
    logic [1:0] resp;
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    waited = 0;
    r_fire = 1'b0;
    while (!r_fire && waited < 10000) begin
      #0.1;
      ar_fire = s_axil_arvalid && s_axil_arready;
      r_fire  = s_axil_rvalid && s_axil_rready;
      resp    = s_axil_rresp;
      data    = s_axil_rdata;
      @(negedge clk);
      if (ar_fire) s_axil_arvalid = 1'b0;
      waited++;
    end
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    if (!r_fire || resp !== 2'b00) begin
      $error("s_axil: read %h gave rresp %0d", addr, resp);
      errors = errors + 1;
    end
  endtask

  // HOST ACCESS DURING TRAFFIC
  // Traffic cycles count as the MAC models count them, so scenario times line up with the schedule.
  int traffic_cycle = 0;

  always @(posedge clk) begin
    if (rst) traffic_cycle <= 0;
    else if (go) traffic_cycle <= traffic_cycle + 1;
  end

  // Polls until the masked bits read 0. The first value read and the cycles of the first and last
  // reads are logged, so the runner can tell whether the bits were ever seen set.
  task automatic poll_clear(input logic [15:0] addr, input logic [31:0] mask);
    logic [31:0] first_value;
    logic [31:0] value;
    int first_cycle;
    int reads;
    first_cycle = traffic_cycle;
    axil_read(addr, first_value);
    value = first_value;
    reads = 1;
    while ((value & mask) != 0 && reads < 100000) begin
      axil_read(addr, value);
      reads++;
    end
    if ((value & mask) != 0) begin
      $error("s_axil: poll of %h for %h clear timed out", addr, mask);
      errors = errors + 1;
    end
    $fdisplay(csr_fd, "S %0d %h %h %0d %0d %0d", phase, addr, first_value, reads, first_cycle,
              traffic_cycle);
  endtask

  // Consumer index writes go to the memory log, so their order against the write beats is kept.
  task automatic write_mark(input logic [15:0] addr, input logic [31:0] data);
    axil_write(addr, data, 2'b00);
    $fdisplay(mem_fd, "C %0d %h %h %0d", phase, addr, data, traffic_cycle);
  endtask

  // Follow one ring's producer with its consumer index until the given traffic cycle.
  task automatic consume(input logic [1:0] ring, input int last_cycle);
    logic [15:0] base;
    logic [31:0] producer;
    logic [31:0] consumer;
    base = 16'h0100 + 16'(ring) * 16'h0040;
    consumer = '0;
    while (traffic_cycle < last_cycle) begin
      axil_read(base + 16'h0014, producer);
      if (producer != consumer) begin
        consumer = producer;
        write_mark(base + 16'h0010, consumer);
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // Reset, then a write and a read of one register offered together in the first cycle after it.
  // The write must go first, so the read returns the new value.
  task automatic first_access(input logic [15:0] addr, input logic [31:0] data);
    int step;
    int aw_step, w_step, b_step, ar_step, r_step;
    logic [1:0] bresp, rresp;
    logic [31:0] rdata;
    @(negedge clk);
    rst = 1'b1;
    go = 1'b0;
    init_seen = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    {aw_step, w_step, b_step, ar_step, r_step} = {5{-1}};
    step = 0;
    while ((b_step < 0 || r_step < 0) && step < 1000) begin
      #0.1;
      if (s_axil_awvalid && s_axil_awready) aw_step = step;
      if (s_axil_wvalid && s_axil_wready) w_step = step;
      if (s_axil_arvalid && s_axil_arready) ar_step = step;
      if (s_axil_bvalid && s_axil_bready && b_step < 0) begin
        b_step = step;
        bresp  = s_axil_bresp;
      end
      if (s_axil_rvalid && s_axil_rready && r_step < 0) begin
        r_step = step;
        rresp  = s_axil_rresp;
        rdata  = s_axil_rdata;
      end
      @(negedge clk);
      if (aw_step >= 0) s_axil_awvalid = 1'b0;
      if (w_step >= 0) s_axil_wvalid = 1'b0;
      if (ar_step >= 0) s_axil_arvalid = 1'b0;
      if (b_step >= 0) s_axil_bready = 1'b0;
      if (r_step >= 0) s_axil_rready = 1'b0;
      step++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    $fdisplay(csr_fd, "F %0d %h %h %0d %0d %0d %0d %0d %0d %0d %h", phase, addr, data, aw_step,
              w_step, b_step, bresp, ar_step, r_step, rresp, rdata);
    if (b_step < 0 || r_step < 0) begin
      $error("s_axil: access in the first cycle after reset not answered");
      errors = errors + 1;
    end
  endtask

  // FIRST CYCLE AFTER A RESET
  // A write of SCRATCH and a read are offered together at the falling edge before the
  // first cycle after the reset. After rst the write goes first and both its address and
  // data are taken in that cycle, so the read returns the new value. After axi_rst alone
  // the register slave was not reset and the read is of ID.
  int probe_count = 0;

  task automatic first_cycle_access(input logic core);
    logic [31:0] value;
    logic [31:0] want;
    logic [1:0] bresp_seen;
    logic [1:0] rresp_seen;
    logic aw_fire, w_fire, b_fire, ar_fire, r_fire;
    logic b_done, r_done;
    int aw_cycle, w_cycle;
    int waited;
    logic [NUM_PORTS-1:0] offered;
    probe_count++;
    value = 32'h5C00_0000 | 32'(probe_count);
    s_axil_awaddr  = 16'h0024;
    s_axil_wdata   = value;
    s_axil_wstrb   = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = core ? 16'h0024 : 16'h0000;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    want = core ? value : 32'h41544B46;
    aw_cycle = -1;
    w_cycle = -1;
    b_done = 1'b0;
    r_done = 1'b0;
    waited = 0;
    while (!(b_done && r_done) && waited < 1000) begin
      #0.1;
      if (waited == 0) offered = s_axis_tvalid;
      aw_fire = s_axil_awvalid && s_axil_awready;
      w_fire  = s_axil_wvalid && s_axil_wready;
      b_fire  = s_axil_bvalid && s_axil_bready;
      ar_fire = s_axil_arvalid && s_axil_arready;
      r_fire  = s_axil_rvalid && s_axil_rready;
      if (b_fire) bresp_seen = s_axil_bresp;
      if (r_fire) begin
        rresp_seen = s_axil_rresp;
        value = s_axil_rdata;
      end
      @(negedge clk);
      if (aw_fire) begin
        s_axil_awvalid = 1'b0;
        aw_cycle = waited;
      end
      if (w_fire) begin
        s_axil_wvalid = 1'b0;
        w_cycle = waited;
      end
      if (ar_fire) s_axil_arvalid = 1'b0;
      if (b_fire) begin
        s_axil_bready = 1'b0;
        b_done = 1'b1;
      end
      if (r_fire) begin
        s_axil_rready = 1'b0;
        r_done = 1'b1;
      end
      waited++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    $display("first cycle after %s: write taken in cycles %0d and %0d, read %h, tvalid %b",
             core ? "rst" : "axi_rst", aw_cycle, w_cycle, value, offered);
    if (offered == '0) begin
      $error("s_axis: no frame offered in the first cycle after reset");
      errors = errors + 1;
    end
    if (!b_done || !r_done || bresp_seen !== 2'b00 || rresp_seen !== 2'b00) begin
      $error("s_axil: access in the first cycle after reset did not complete with OKAY");
      errors = errors + 1;
    end else if (value !== want) begin
      $error("s_axil: read in the first cycle after reset gave %h, expected %h", value, want);
      errors = errors + 1;
    end
    if (core && (aw_cycle != 0 || w_cycle != 0)) begin
      $error("s_axil: write offered in the first cycle after rst was not taken in that cycle");
      errors = errors + 1;
    end
  endtask

  // The reset of one domain alone is asserted inside a write burst.
  task automatic wait_mid_burst();
    int waited;
    waited = 0;
    while (!mem_mid_burst && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (!mem_mid_burst) begin
      $error("m_axi: no burst in progress to reset into");
      errors = errors + 1;
    end
  endtask

  // COMMAND SEQUENCER
  logic [63:0] cmds[0:MAX_CMDS];
  int cmd_count;

  initial begin : sequencer
    logic [7:0] op;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] value;
    int total_errors;
    int waited;
    #0;
    $readmemh($sformatf("%s/cmds.hex", dir), cmds);
    cmd_count = int'(cmds[0][31:0]);
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    axi_rst <= 1'b0;
    @(posedge clk);

    for (int i = 1; i <= cmd_count; i++) begin
      op   = cmds[i][63:56];
      addr = cmds[i][47:32];
      data = cmds[i][31:0];
      case (op)
        OP_WRITE: axil_write(addr, data, 2'b00);
        OP_WRITE_ERROR: axil_write(addr, data, 2'b10);
        OP_READ_CHECK: begin
          axil_read(addr, value);
          if (value !== data) begin
            $error("s_axil: read %h = %h, expected %h", addr, value, data);
            errors = errors + 1;
          end
        end
        OP_READ_LOG: begin
          axil_read(addr, value);
          $fdisplay(csr_fd, "R %0d %h %h", phase, addr, value);
        end
        OP_WAIT: repeat (data) @(posedge clk);
        OP_POLL: begin
          waited = 0;
          do begin
            axil_read(addr, value);
            waited++;
          end while ((value & data) == 0 && waited < 100000);
          if ((value & data) == 0) begin
            $error("s_axil: poll of %h for %h timed out", addr, data);
            errors = errors + 1;
          end
        end
        OP_INIT_SEEN: init_seen <= 1'b1;
        OP_GO: begin
          go <= 1'b1;
          $display("go at cycle %0d, phase %0d", cycle + 1, phase);
        end
        OP_WAIT_DONE: begin
          wait (&mac_done);
          repeat (data) @(posedge clk);
        end
        OP_DRAIN: begin
          waited = 0;
          while (waited < int'(data)) begin
            @(posedge clk);
            waited = (|m_axis_tvalid || m_axi_awvalid || m_axi_wvalid ||
                      mem_outstanding != 0) ? 0 : waited + 1;
          end
          check_cells();
        end
        OP_AXI_ERROR: begin
          err_burst <= int'(data);
          err_set   <= 1'b1;
          @(posedge clk);
          err_set <= 1'b0;
        end
        OP_RESET_CORE: begin
          wait_mid_burst();
          @(negedge clk);
          rst = 1'b1;
          reset_alone = 1'b1;
          go = 1'b0;
          init_seen = 1'b0;
          repeat (data - 4) @(negedge clk);

          // The MACs start four cycles early, so that a first beat waits on tready while rst
          // is still high and is offered again in the first cycle after it. The memory
          // offers its held responses in that cycle too.
          phase = phase + 8'd1;
          mac_early = 1'b1;
          go = 1'b1;
          $display("go at cycle %0d, phase %0d", cycle + 1, phase);
          repeat (3) @(negedge clk);
          mem_release = 1'b1;
          @(negedge clk);
          rst = 1'b0;
          mac_early = 1'b0;
          mem_release = 1'b0;
          first_cycle_access(1'b1);
        end
        OP_RESET_AXI: begin
          wait_mid_burst();
          @(negedge clk);
          axi_rst = 1'b1;
          repeat (data) @(negedge clk);

          // The reset ends where a port offers a beat, so that one is offered in the first
          // cycle after it.
          waited = 0;
          while (!(|s_axis_tvalid) && waited < 1000) begin
            @(negedge clk);
            waited++;
          end
          axi_rst = 1'b0;
          first_cycle_access(1'b0);
        end
        OP_RESET, OP_RESET_PROBE: begin
          @(negedge clk);
          rst = 1'b1;
          axi_rst = 1'b1;
          reset_alone = 1'b0;
          go = 1'b0;
          init_seen = 1'b0;
          repeat (data) @(negedge clk);
          phase = phase + 8'd1;
          rst = 1'b0;
          axi_rst = 1'b0;
          if (op == OP_RESET_PROBE) begin
            // The ID read is offered in the first cycle after reset.
            logic ar_fire, r_fire;
            s_axil_araddr  = 16'h0000;
            s_axil_arvalid = 1'b1;
            s_axil_rready  = 1'b1;
            waited = 0;
            r_fire = 1'b0;
            while (!r_fire && waited < 1000) begin
              #0.1;
              ar_fire = s_axil_arvalid && s_axil_arready;
              r_fire  = s_axil_rvalid && s_axil_rready;
              value   = s_axil_rdata;
              @(negedge clk);
              if (ar_fire) s_axil_arvalid = 1'b0;
              waited++;
            end
            s_axil_arvalid = 1'b0;
            s_axil_rready  = 1'b0;
            if (!r_fire || value !== 32'h41544B46) begin
              $error("s_axil: ID read in the first cycle after reset gave %h", value);
              errors = errors + 1;
            end
          end
        end
        OP_WAIT_UNTIL: wait (traffic_cycle >= int'(data));
        OP_WRITE_MARK: write_mark(addr, data);
        OP_READ_EARLY: begin
          axil_read(addr, value);
          $fdisplay(csr_fd, "E %0d %h %h %0d", phase, addr, value, traffic_cycle);
        end
        OP_CONSUME: consume(addr[1:0], int'(data));
        OP_FIRST_ACCESS: first_access(addr, data);
        OP_POLL_CLEAR: poll_clear(addr, data);
        OP_READ_NOTE: begin
          axil_read(addr, value);
          $fdisplay(csr_fd, "N %0d %h %h %0d", phase, addr, value, traffic_cycle);
        end
        default: i = cmd_count;
      endcase
    end

    // VERDICT
    total_errors = errors + mem_errors;
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d: tready stall cycles %0d, tready low cycles %0d, %0d within %0d cycles of a STATS_HOLD",
               p, mac_stall[p], mac_low[p], held_stall[p], HOLD_WINDOW);
      if (mac_stall[p] - (allow_stall_on_stats_hold != 0 ? held_stall[p] : 0) != 0) begin
        $error("port %0d: tready fell under traffic%s", p,
               allow_stall_on_stats_hold != 0 ? " away from a STATS_HOLD" : "");
        total_errors++;
      end
      if (!mac_done[p]) begin
        $error("port %0d: frames left unsent", p);
        total_errors++;
      end
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      total_errors += sink_errors[f];
      if (sink_received[f] != sink_expected[f]) begin
        $error("feed %0d: %0d beats received, %0d expected", f, sink_received[f],
               sink_expected[f]);
        total_errors++;
      end
    end
    if (allow_stall_on_stats_hold != 0)
      $display("port stalls: at most %0d cycles after a STATS_HOLD pulse", longest_after_hold);
    $display("cycles %0d, m_axi bursts %0d", cycle, mem_bursts);
    $fclose(mem_fd);
    $fclose(csr_fd);
    $fclose(stream_fd);
    if (total_errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", total_errors);
    $finish;
  end
endmodule
