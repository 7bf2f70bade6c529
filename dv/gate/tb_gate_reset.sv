// Small build from unknown state through reset, initialization and configuration with every control output known.
`timescale 1ns / 1ps

module tb;
  localparam int NUM_PORTS = 4;
  localparam int DATA_W = 64;
  localparam int NUM_FEEDS = 8;
  localparam int NUM_CELLS = 256;
  localparam int KEEP_W = DATA_W / 8;

  // REGISTERS
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] CONTROL = 16'h0010;
  localparam logic [15:0] STATUS = 16'h0014;
  localparam logic [15:0] IRQ_ENABLE = 16'h0018;
  localparam logic [15:0] IRQ_CAUSE = 16'h001C;
  localparam logic [15:0] FREE_CELLS = 16'h0040;
  localparam logic [15:0] RING_BASE = 16'h0100;
  localparam logic [15:0] PORT_BASE = 16'h0200;
  localparam logic [15:0] FEED_BASE = 16'h1000;
  localparam logic [15:0] DOMAIN_BASE = 16'h4000;
  localparam logic [31:0] ID_VALUE = 32'h41544B46;
  localparam logic [31:0] BYTE_TIME = 32'h0000CCCD;  // 0.8 ns, Q8.16
  localparam logic [4:0] CAUSE_INIT_DONE = 5'b10000;

  localparam logic [1:0] OKAY = 2'b00;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic axi_rst = 1'b1;
  always #1.3021 clk = ~clk;

  int reset_cycles;
  int check_cycles;
  int init_limit;
  int errors = 0;
  int unknown_cycles = 0;

  // Cycles count from the first cycle after reset and are negative while a reset is held.
  int cycle;
  int init_cycle = -1;
  int irq_cycle = -1;
  int ready_cycle = -1;
  int config_cycle = -1;
  int quiet_start = -1;
  int checked = 0;
  int writes = 0;
  int reads = 0;
  logic quiet = 1'b0;  // configured and idle

  // INPUTS
  logic [NUM_PORTS*DATA_W-1:0] s_axis_tdata = '0;
  logic [NUM_PORTS*KEEP_W-1:0] s_axis_tkeep = '0;
  logic [       NUM_PORTS-1:0] s_axis_tvalid = '0;
  logic [       NUM_PORTS-1:0] s_axis_tlast = '0;
  logic [     NUM_PORTS*64-1:0] s_axis_tuser = '0;
  logic [       NUM_FEEDS-1:0] m_axis_tready = '1;
  logic [                15:0] s_axil_awaddr = '0;
  logic [                 2:0] s_axil_awprot = '0;
  logic                        s_axil_awvalid = 1'b0;
  logic [                31:0] s_axil_wdata = '0;
  logic [                 3:0] s_axil_wstrb = '0;
  logic                        s_axil_wvalid = 1'b0;
  logic                        s_axil_bready = 1'b0;
  logic [                15:0] s_axil_araddr = '0;
  logic [                 2:0] s_axil_arprot = '0;
  logic                        s_axil_arvalid = 1'b0;
  logic                        s_axil_rready = 1'b0;
  logic                        m_axi_awready = 1'b1;
  logic                        m_axi_wready = 1'b1;
  logic [                 3:0] m_axi_bid = '0;
  logic [                 1:0] m_axi_bresp = '0;
  logic                        m_axi_bvalid = 1'b0;

  // OUTPUTS
  logic [       NUM_PORTS-1:0] s_axis_tready;
  logic [  NUM_FEEDS*DATA_W-1:0] m_axis_tdata;
  logic [  NUM_FEEDS*KEEP_W-1:0] m_axis_tkeep;
  logic [       NUM_FEEDS-1:0] m_axis_tvalid;
  logic [       NUM_FEEDS-1:0] m_axis_tlast;
  logic [     NUM_FEEDS*64-1:0] m_axis_tuser;
  logic                        s_axil_awready;
  logic                        s_axil_wready;
  logic [                 1:0] s_axil_bresp;
  logic                        s_axil_bvalid;
  logic                        s_axil_arready;
  logic [                31:0] s_axil_rdata;
  logic [                 1:0] s_axil_rresp;
  logic                        s_axil_rvalid;
  logic [                 3:0] m_axi_awid;
  logic [                63:0] m_axi_awaddr;
  logic [                 7:0] m_axi_awlen;
  logic [                 2:0] m_axi_awsize;
  logic [                 1:0] m_axi_awburst;
  logic [                 3:0] m_axi_awcache;
  logic [                 2:0] m_axi_awprot;
  logic                        m_axi_awvalid;
  logic [               127:0] m_axi_wdata;
  logic [                15:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_bready;
  logic                        irq;

  atk_fh_small dut (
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

  // CONTROL OUTPUTS
  wire [NUM_PORTS+NUM_FEEDS+9:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  function automatic string phase_name();
    if (cycle < 0) return "in reset";
    if (init_cycle < 0) return "before INIT_DONE";
    if (quiet_start < 0) return "while configuring";
    return "after configuration";
  endfunction

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
  endtask

  task automatic report_unknown();
    string names = "";
    if ($isunknown(s_axis_tready)) names = {names, $sformatf(" s_axis_tready=%b", s_axis_tready)};
    if ($isunknown(m_axis_tvalid)) names = {names, $sformatf(" m_axis_tvalid=%b", m_axis_tvalid)};
    if ($isunknown(s_axil_awready)) names = {names, $sformatf(" s_axil_awready=%b", s_axil_awready)};
    if ($isunknown(s_axil_wready)) names = {names, $sformatf(" s_axil_wready=%b", s_axil_wready)};
    if ($isunknown(s_axil_bvalid)) names = {names, $sformatf(" s_axil_bvalid=%b", s_axil_bvalid)};
    if ($isunknown(s_axil_arready)) names = {names, $sformatf(" s_axil_arready=%b", s_axil_arready)};
    if ($isunknown(s_axil_rvalid)) names = {names, $sformatf(" s_axil_rvalid=%b", s_axil_rvalid)};
    if ($isunknown(m_axi_awvalid)) names = {names, $sformatf(" m_axi_awvalid=%b", m_axi_awvalid)};
    if ($isunknown(m_axi_wvalid)) names = {names, $sformatf(" m_axi_wvalid=%b", m_axi_wvalid)};
    if ($isunknown(m_axi_bready)) names = {names, $sformatf(" m_axi_bready=%b", m_axi_bready)};
    if ($isunknown(irq)) names = {names, $sformatf(" irq=%b", irq)};
    error($sformatf("unknown control output %s:%s", phase_name(), names));
  endtask

  // OUTPUT CHECK
  // Requests change on the falling edge, so the outputs are sampled 0.3 ns ahead of the rising
  // edge, once the netlist has settled on both. The first sample follows the first rising edge
  // with both resets high.
  always @(negedge clk) begin
    #1.0;
    checked++;
    if ($isunknown(control)) begin
      unknown_cycles++;
      report_unknown();
    end

    if (cycle < 0) begin
      if (s_axis_tready !== '0 || m_axis_tvalid !== '0 || s_axil_awready !== 1'b0 ||
          s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 || s_axil_bvalid !== 1'b0 ||
          s_axil_rvalid !== 1'b0)
        error("a port offers or accepts a transfer during rst");
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_bready !== 1'b0)
        error("m_axi is active during axi_rst");
      if (irq !== 1'b0) error($sformatf("irq %b during rst", irq));
    end

    if (cycle >= 0 && irq === 1'b1 && irq_cycle < 0) irq_cycle = cycle;
    if (cycle >= 0 && s_axis_tready !== '0 && ready_cycle < 0) ready_cycle = cycle;

    if (quiet) begin
      if (s_axis_tready !== '1) error($sformatf("s_axis_tready %b with no traffic", s_axis_tready));
      if (m_axis_tvalid !== '0) error($sformatf("m_axis_tvalid %b with no traffic", m_axis_tvalid));
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
        error("m_axi starts a burst with no records");
      if (irq !== 1'b0) error($sformatf("irq %b after IRQ_CAUSE was cleared", irq));
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // REGISTER ACCESS
  // Requests change on the falling edge and handshakes are sampled 0.1 ns later, when the
  // levels are those that the next rising edge will take.
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data);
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
    while (b_fire !== 1'b1 && waited < 1000) begin
      #0.1;
      aw_fire = s_axil_awvalid && s_axil_awready;
      w_fire  = s_axil_wvalid && s_axil_wready;
      b_fire  = s_axil_bvalid && s_axil_bready;
      resp    = s_axil_bresp;
      @(negedge clk);
      if (aw_fire === 1'b1) s_axil_awvalid = 1'b0;
      if (w_fire === 1'b1) s_axil_wvalid = 1'b0;
      waited++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    writes++;
    if (b_fire !== 1'b1) error($sformatf("write %h = %h got no response in %0d cycles", addr, data, waited));
    else if (resp !== OKAY) error($sformatf("write %h = %h gave bresp %b", addr, data, resp));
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
    while (r_fire !== 1'b1 && waited < 1000) begin
      #0.1;
      ar_fire = s_axil_arvalid && s_axil_arready;
      r_fire  = s_axil_rvalid && s_axil_rready;
      resp    = s_axil_rresp;
      data    = s_axil_rdata;
      @(negedge clk);
      if (ar_fire === 1'b1) s_axil_arvalid = 1'b0;
      waited++;
    end
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    reads++;
    if (r_fire !== 1'b1) error($sformatf("read %h got no response in %0d cycles", addr, waited));
    else if (resp !== OKAY) error($sformatf("read %h gave rresp %b", addr, resp));
    else if ($isunknown(data)) error($sformatf("read %h gave rdata %h", addr, data));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] want);
    logic [31:0] value;
    axil_read(addr, value);
    if ((value & mask) !== want) error($sformatf("read %h gave %h, expected %h under mask %h", addr, value, want, mask));
  endtask

  // CONFIGURATION
  // Every feed takes A and B on two neighbouring ports, and every ring gets its own 128 KiB region.
  task automatic configure();
    for (int ring = 0; ring < 4; ring++) begin
      axil_write(RING_BASE + 16'(ring) * 16'h0040 + 16'h0000, 32'h1000_0000 + 32'(ring) * 32'h0100_0000);
      axil_write(RING_BASE + 16'(ring) * 16'h0040 + 16'h0004, 32'h0000_0000);
      axil_write(RING_BASE + 16'(ring) * 16'h0040 + 16'h0008, 32'd12);
      axil_write(RING_BASE + 16'(ring) * 16'h0040 + 16'h000C, 32'h1);
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      axil_write(PORT_BASE + 16'(port) * 16'h0010 + 16'h0004, BYTE_TIME);
      axil_write(PORT_BASE + 16'(port) * 16'h0010 + 16'h0000, 32'h1);
    end

    axil_write(DOMAIN_BASE + 16'h0004, 32'h0000_1F03);
    axil_write(DOMAIN_BASE + 16'h0008, 32'd16000);
    axil_write(DOMAIN_BASE + 16'h0000, 32'h1);

    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      logic [31:0] lines;
      lines = 32'h3 | 32'(feed % NUM_PORTS) << 4 | 32'((feed + 1) % NUM_PORTS) << 8 |
              32'(feed % NUM_PORTS) << 16;
      axil_write(FEED_BASE + 16'(feed) * 16'h0040 + 16'h0004, lines);
      axil_write(FEED_BASE + 16'(feed) * 16'h0040 + 16'h0008, 32'd64);
      axil_write(FEED_BASE + 16'(feed) * 16'h0040 + 16'h0018, 32'd20000);
      axil_write(FEED_BASE + 16'(feed) * 16'h0040 + 16'h001C, 32'd100000);
      axil_write(FEED_BASE + 16'(feed) * 16'h0040 + 16'h0000, 32'h3);
    end

    axil_write(CONTROL, 32'h1);
  endtask

  // RESET, INITIALIZATION AND CHECK
  initial begin
    logic [31:0] status;
    int polls;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 400;
    if (!$value$plusargs("init_limit=%d", init_limit)) init_limit = 20000;
    cycle = -reset_cycles;
    if (reset_cycles == 0) begin
      rst = 1'b0;
      axi_rst = 1'b0;
    end

    wait (cycle == 0);
    @(negedge clk);
    rst = 1'b0;
    axi_rst = 1'b0;

    // Set during initialization, so the rise of INIT_DONE shows on irq two cycles later.
    axil_write(IRQ_ENABLE, {27'd0, CAUSE_INIT_DONE});
    read_expect(ID, 32'hFFFF_FFFF, ID_VALUE);

    // Poll STATUS until INIT_DONE, within the watchdog.
    status = '0;
    polls = 0;
    while (status[0] !== 1'b1 && cycle < init_limit) begin
      axil_read(STATUS, status);
      polls++;
    end
    if (status[0] !== 1'b1) begin
      error($sformatf("STATUS.INIT_DONE not set after %0d cycles and %0d reads", cycle, polls));
      close_run();
    end
    init_cycle = cycle;
    @(negedge clk);
    $display("STATUS.INIT_DONE read set in cycle %0d after reset with %0d reads", init_cycle, polls);

    // irq rises two cycles after init_done, and no port may take a beat before init_done.
    if (irq_cycle < 0) begin
      error("irq did not rise for IRQ_CAUSE.INIT_DONE");
    end else begin
      $display("init_done in cycle %0d (irq in cycle %0d), s_axis_tready first high in cycle %0d",
               irq_cycle - 2, irq_cycle, ready_cycle);
      if (ready_cycle >= 0 && ready_cycle < irq_cycle - 2)
        error($sformatf("s_axis_tready high in cycle %0d before init_done", ready_cycle));
    end

    configure();
    read_expect(CONTROL, 32'h1, 32'h1);
    read_expect(IRQ_CAUSE, 32'h1F, {27'd0, CAUSE_INIT_DONE});
    axil_write(IRQ_CAUSE, {27'd0, CAUSE_INIT_DONE});
    config_cycle = cycle;

    // irq is registered on the cause, so it falls within two cycles of the clear.
    repeat (3) @(negedge clk);
    quiet_start = cycle;
    quiet = 1'b1;
    $display("configured in cycle %0d with %0d writes and %0d reads", config_cycle, writes, reads);

    // Idle with the ports, feeds and rings enabled
    while (cycle < quiet_start + check_cycles) begin
      if (cycle % 100 == 0) read_expect(STATUS, 32'h1, 32'h1);
      else @(negedge clk);
    end
    read_expect(FREE_CELLS, 32'hFFFF, 32'(NUM_CELLS));
    close_run();
  end

  // WATCHDOG
  initial begin
    wait (cycle >= init_limit + 10 * check_cycles + 10000);
    error("watchdog: the run did not finish");
    close_run();
  end

  task automatic close_run();
    int to_init, configuring, after;
    quiet = 1'b0;
    to_init = init_cycle >= 0 ? init_cycle : cycle;
    configuring = init_cycle < 0 ? 0 : config_cycle >= 0 ? config_cycle - init_cycle : cycle - init_cycle;
    after = quiet_start >= 0 ? cycle - quiet_start : 0;
    $display("control outputs checked in %0d cycles (%0d in reset, %0d to INIT_DONE, %0d configuring, %0d after), %0d with an unknown value",
             checked, reset_cycles, to_init, configuring, after, unknown_cycles);
    $display("%0d register writes and %0d reads, %0d errors", writes, reads, errors);
    if (errors == 0 && quiet_start >= 0) $display("PASS");
    else $display("FAIL");
    $finish;
  endtask
endmodule
