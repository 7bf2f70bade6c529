// Small build from unknown state through reset: every control output must be known once reset ends.
`timescale 1ns / 1ps

module tb;
  localparam int NUM_PORTS = 4;
  localparam int DATA_W = 64;
  localparam int NUM_FEEDS = 8;
  localparam int KEEP_W = DATA_W / 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic axi_rst = 1'b1;
  always #1.3021 clk = ~clk;

  int reset_cycles;
  int check_cycles;
  int cycle = 0;
  int errors = 0;

  // INPUTS HELD IDLE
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
  logic                        s_axil_bready = 1'b1;
  logic [                15:0] s_axil_araddr = '0;
  logic [                 2:0] s_axil_arprot = '0;
  logic                        s_axil_arvalid = 1'b0;
  logic                        s_axil_rready = 1'b1;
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
  wire [NUM_PORTS+NUM_FEEDS+11:0] control = {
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
    irq,
    3'b000
  };

  task automatic report_unknown(input string when);
    if ($isunknown(s_axis_tready)) $display("  s_axis_tready %b", s_axis_tready);
    if ($isunknown(m_axis_tvalid)) $display("  m_axis_tvalid %b", m_axis_tvalid);
    if ($isunknown(s_axil_awready)) $display("  s_axil_awready %b", s_axil_awready);
    if ($isunknown(s_axil_wready)) $display("  s_axil_wready %b", s_axil_wready);
    if ($isunknown(s_axil_bvalid)) $display("  s_axil_bvalid %b", s_axil_bvalid);
    if ($isunknown(s_axil_arready)) $display("  s_axil_arready %b", s_axil_arready);
    if ($isunknown(s_axil_rvalid)) $display("  s_axil_rvalid %b", s_axil_rvalid);
    if ($isunknown(m_axi_awvalid)) $display("  m_axi_awvalid %b", m_axi_awvalid);
    if ($isunknown(m_axi_wvalid)) $display("  m_axi_wvalid %b", m_axi_wvalid);
    if ($isunknown(m_axi_bready)) $display("  m_axi_bready %b", m_axi_bready);
    if ($isunknown(irq)) $display("  irq %b", irq);
    $display("ERROR: unknown control output %s", when);
  endtask

  // RESET AND CHECK
  // Outputs are sampled just before each rising edge, once the netlist has settled.
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 400;
    repeat (reset_cycles) @(posedge clk);
    rst <= 1'b0;
    axi_rst <= 1'b0;
    while (cycle < check_cycles) begin
      #1.2;
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) report_unknown($sformatf("in cycle %0d after reset", cycle));
      end
      @(posedge clk);
      cycle++;
    end
    $display("control outputs checked in %0d cycles after reset, %0d with an unknown value", check_cycles,
             errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule
