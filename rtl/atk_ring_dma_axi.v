// AXI write-channel stage of the ring DMA that completes open bursts across a block reset.
module atk_ring_dma_axi #(
    parameter integer MAX_BURSTS = 4
) (
    input  wire         clk,
    input  wire         rst,            // block reset, starts a drain
    input  wire         axi_rst,        // reset of this stage, shared with the interconnect
    // bursts from the DMA core
    input  wire         s_aw_valid,
    output wire         s_aw_ready,
    input  wire [ 63:0] s_aw_addr,
    input  wire [  7:0] s_aw_len,
    input  wire         s_w_valid,
    output wire         s_w_ready,
    input  wire [127:0] s_w_data,
    output wire         m_b_valid,
    output wire [  1:0] m_b_resp,
    output wire         draining,
    // AXI4 master write channels
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready
);

  localparam integer LEN_DEPTH = MAX_BURSTS;
  localparam integer LEN_AW = (LEN_DEPTH > 1) ? $clog2(LEN_DEPTH) : 1;
  localparam integer LEN_CW = $clog2(LEN_DEPTH + 1);
  localparam integer PENDING_W = $clog2(2 * MAX_BURSTS + 1);
  localparam [PENDING_W-1:0] PENDING_LIMIT = MAX_BURSTS[PENDING_W-1:0];
  localparam [LEN_CW-1:0] LEN_FULL = LEN_DEPTH[LEN_CW-1:0];
  localparam integer LEN_LAST_INDEX = LEN_DEPTH - 1;
  localparam [LEN_AW-1:0] LEN_LAST = LEN_LAST_INDEX[LEN_AW-1:0];

  // The block reset and any drain still open after it keep the core away
  // from the bus. Beats the core can no longer supply go out with WSTRB zero
  // and their responses are absorbed here.
  reg                  draining_reg;
  wire                 drain = rst || draining_reg;

  // BUS OUTPUTS
  // The channel registers clear at the end of the first axi_rst cycle, so the
  // valids and bready are also gated here to keep that cycle quiet.
  reg                  aw_valid_reg;
  reg                  w_valid_reg;
  reg                  bready_reg;
  wire                 aw_valid_out = aw_valid_reg && !axi_rst;
  wire                 w_valid_out = w_valid_reg && !axi_rst;
  wire                 bready_out = bready_reg && !axi_rst;

  // ADDRESS CHANNEL
  reg  [         63:0] aw_addr_reg;
  reg  [          7:0] aw_len_reg;
  reg  [PENDING_W-1:0] pending_reg;  // bursts taken, response not yet seen

  reg  [   LEN_CW-1:0] len_count_reg;
  wire                 aw_fire = aw_valid_out && m_axi_awready;
  wire                 aw_take = s_aw_valid && s_aw_ready;

  assign s_aw_ready = !axi_rst && !drain && !aw_valid_reg && (pending_reg < PENDING_LIMIT) &&
      (len_count_reg < LEN_FULL);

  always @(posedge clk) begin
    if (axi_rst) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_take) begin
      aw_valid_reg <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_aw_addr;
      aw_len_reg  <= s_aw_len;
    end
  end

  // BURST LENGTHS OWED ON W
  reg  [       7:0] len_mem                                             [0:LEN_DEPTH-1];
  reg  [LEN_AW-1:0] len_head_reg;
  reg  [LEN_AW-1:0] len_tail_reg;
  reg  [       7:0] beat_reg;

  wire              w_owed = (len_count_reg != {LEN_CW{1'b0}});
  wire [       7:0] head_len = len_mem[len_head_reg];

  reg  [     127:0] w_data_reg;
  reg               w_strb_reg;
  reg               w_last_reg;

  wire              w_load = !w_valid_reg || m_axi_wready;
  wire              core_beat = !drain && w_owed && w_load && s_w_valid;
  wire              drain_beat = drain && w_owed && w_load;
  wire              beat_loaded = core_beat || drain_beat;
  wire              beat_last = (beat_reg == head_len);

  assign s_w_ready = !axi_rst && !drain && w_owed && w_load;

  function [LEN_AW-1:0] next_slot;
    input [LEN_AW-1:0] slot;
    begin
      if (slot == LEN_LAST) begin
        next_slot = {LEN_AW{1'b0}};
      end else begin
        next_slot = slot + 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (axi_rst) begin
      len_head_reg  <= {LEN_AW{1'b0}};
      len_tail_reg  <= {LEN_AW{1'b0}};
      len_count_reg <= {LEN_CW{1'b0}};
      beat_reg      <= 8'd0;
    end else begin
      if (aw_fire) begin
        len_tail_reg <= next_slot(len_tail_reg);
      end
      if (beat_loaded) begin
        if (beat_last) begin
          len_head_reg <= next_slot(len_head_reg);
          beat_reg     <= 8'd0;
        end else begin
          beat_reg <= beat_reg + 8'd1;
        end
      end
      len_count_reg <= len_count_reg + {{(LEN_CW - 1) {1'b0}}, aw_fire} -
          {{(LEN_CW - 1) {1'b0}}, beat_loaded && beat_last};
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      len_mem[len_tail_reg] <= aw_len_reg;
    end
  end

  // DATA CHANNEL
  always @(posedge clk) begin
    if (axi_rst) begin
      w_valid_reg <= 1'b0;
    end else if (w_load) begin
      w_valid_reg <= beat_loaded;
    end
  end

  always @(posedge clk) begin
    if (w_load && beat_loaded) begin
      w_data_reg <= core_beat ? s_w_data : 128'd0;
      w_strb_reg <= core_beat;
      w_last_reg <= beat_last;
    end
  end

  // RESPONSE CHANNEL
  wire b_fire = m_axi_bvalid && bready_out;

  // Responses reach the core a cycle late, registered. A response taken during
  // a drain belongs to a burst the core has forgotten and stops here. One still
  // in the register when axi_rst rises is withheld, and the core fails its
  // burst with the others the reset removed.
  reg b_valid_reg;
  reg [1:0] b_resp_reg;

  always @(posedge clk) begin
    if (axi_rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= b_fire && !drain;
    end
  end

  always @(posedge clk) begin
    b_resp_reg <= m_axi_bresp;
  end

  always @(posedge clk) begin
    if (axi_rst) begin
      bready_reg <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
    end
  end

  wire [PENDING_W-1:0] pending_next = pending_reg + {{(PENDING_W - 1) {1'b0}}, aw_take} -
      {{(PENDING_W - 1) {1'b0}}, b_fire};

  always @(posedge clk) begin
    if (axi_rst) begin
      pending_reg  <= {PENDING_W{1'b0}};
      draining_reg <= 1'b0;
    end else begin
      pending_reg  <= pending_next;
      draining_reg <= drain && (pending_next != {PENDING_W{1'b0}});
    end
  end

  assign m_b_valid     = b_valid_reg && !axi_rst;
  assign m_b_resp      = b_resp_reg;
  assign draining      = draining_reg;

  assign m_axi_awid    = 4'd0;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = aw_len_reg;
  assign m_axi_awsize  = 3'b100;  // 16 bytes a beat
  assign m_axi_awburst = 2'b01;  // INCR
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_out;
  assign m_axi_wdata   = w_data_reg;
  assign m_axi_wstrb   = {16{w_strb_reg}};
  assign m_axi_wlast   = w_last_reg;
  assign m_axi_wvalid  = w_valid_out;
  assign m_axi_bready  = bready_out;

  wire unused_bid = |m_axi_bid;

endmodule
