// Event counters of every unit, their shadows and the counter read window.
`include "atk_defs.vh"

module atk_csr_counters #(
    parameter NUM_PORTS = 8,
    parameter NUM_FEEDS = 32,
    parameter NUM_BANKS = 8
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [NUM_PORTS*`ATK_CP_W-1:0] cnt_port,
    input  wire [NUM_FEEDS*`ATK_CF_W-1:0] cnt_feed,
    input  wire [NUM_FEEDS*`ATK_CO_W-1:0] cnt_out,
    input  wire [NUM_BANKS*`ATK_CB_W-1:0] cnt_bank,
    input  wire [        4*`ATK_CR_W-1:0] cnt_ring,
    input  wire [          `ATK_CG_W-1:0] cnt_glob,
    input  wire                           snapshot,
    input  wire                           clear,
    input  wire [                   15:2] access_addr,
    output reg  [                   31:0] rd_data,
    output reg                            rd_hit
);

  localparam NUM_RINGS = 4;
  localparam CP_W = `ATK_CP_W;
  localparam CF_W = `ATK_CF_W;
  localparam CO_W = `ATK_CO_W;
  localparam CB_W = `ATK_CB_W;
  localparam CR_W = `ATK_CR_W;
  localparam CG_W = `ATK_CG_W;
  localparam FEED_COUNTERS = 13;  // ten sequencer counters, three output lane counters

  localparam GLOB_BASE = 0;
  localparam RING_BASE = GLOB_BASE + CG_W;
  localparam PORT_BASE = RING_BASE + NUM_RINGS * CR_W;
  localparam FEED_BASE = PORT_BASE + NUM_PORTS * CP_W;
  localparam BANK_BASE = FEED_BASE + NUM_FEEDS * FEED_COUNTERS;
  localparam NUM_COUNTERS = BANK_BASE + NUM_BANKS * CB_W;
  localparam INDEX_W = $clog2(NUM_COUNTERS);

  // INPUT PULSE REGISTERS
  reg [NUM_PORTS*CP_W-1:0] port_pulse_reg;
  reg [NUM_FEEDS*CF_W-1:0] feed_pulse_reg;
  reg [NUM_FEEDS*CO_W-1:0] out_pulse_reg;
  reg [NUM_BANKS*CB_W-1:0] bank_pulse_reg;
  reg [NUM_RINGS*CR_W-1:0] ring_pulse_reg;
  reg [          CG_W-1:0] glob_pulse_reg;

  always @(posedge clk) begin
    if (rst) begin
      port_pulse_reg <= {(NUM_PORTS * CP_W) {1'b0}};
      feed_pulse_reg <= {(NUM_FEEDS * CF_W) {1'b0}};
      out_pulse_reg  <= {(NUM_FEEDS * CO_W) {1'b0}};
      bank_pulse_reg <= {(NUM_BANKS * CB_W) {1'b0}};
      ring_pulse_reg <= {(NUM_RINGS * CR_W) {1'b0}};
      glob_pulse_reg <= {CG_W{1'b0}};
    end else begin
      port_pulse_reg <= cnt_port;
      feed_pulse_reg <= cnt_feed;
      out_pulse_reg  <= cnt_out;
      bank_pulse_reg <= cnt_bank;
      ring_pulse_reg <= cnt_ring;
      glob_pulse_reg <= cnt_glob;
    end
  end

  // INCREMENT PER COUNTER
  wire [2*NUM_COUNTERS-1:0] increment;

  genvar i, c;
  generate
    for (c = 0; c < CG_W; c = c + 1) begin : g_glob
      assign increment[2*(GLOB_BASE+c)+:2] = {1'b0, glob_pulse_reg[c]};
    end

    for (i = 0; i < NUM_RINGS; i = i + 1) begin : g_ring
      for (c = 0; c < CR_W; c = c + 1) begin : g_counter
        assign increment[2*(RING_BASE+i*CR_W+c)+:2] = {1'b0, ring_pulse_reg[i*CR_W+c]};
      end
    end

    for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_port
      for (c = 0; c < CP_W; c = c + 1) begin : g_counter
        assign increment[2*(PORT_BASE+i*CP_W+c)+:2] = {1'b0, port_pulse_reg[i*CP_W+c]};
      end
    end

    // Feed counters 0 and 1 take the two-bit message fields, 2 to 9 the single
    // sequencer pulses from bit 4 up, 10 to 12 the output lane pulses.
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin : g_feed
      assign increment[2*(FEED_BASE+i*FEED_COUNTERS)+:2]   = feed_pulse_reg[i*CF_W+1 : i*CF_W];
      assign increment[2*(FEED_BASE+i*FEED_COUNTERS+1)+:2] = feed_pulse_reg[i*CF_W+3 : i*CF_W+2];
      for (c = 2; c < 10; c = c + 1) begin : g_sequencer
        assign increment[2*(FEED_BASE+i*FEED_COUNTERS+c)+:2] = {1'b0, feed_pulse_reg[i*CF_W+c+2]};
      end
      for (c = 0; c < CO_W; c = c + 1) begin : g_lane
        assign increment[2*(FEED_BASE+i*FEED_COUNTERS+10+c)+:2] = {1'b0, out_pulse_reg[i*CO_W+c]};
      end
    end

    for (i = 0; i < NUM_BANKS; i = i + 1) begin : g_bank
      for (c = 0; c < CB_W; c = c + 1) begin : g_counter
        assign increment[2*(BANK_BASE+i*CB_W+c)+:2] = {1'b0, bank_pulse_reg[i*CB_W+c]};
      end
    end
  endgenerate

  // COUNTERS
  wire [48*NUM_COUNTERS-1:0] shadow;

  generate
    for (i = 0; i < NUM_COUNTERS; i = i + 1) begin : g_counter
      atk_csr_counter u_counter (
          .clk      (clk),
          .rst      (rst),
          .increment(increment[2*i+:2]),
          .snapshot (snapshot),
          .clear    (clear),
          .shadow   (shadow[48*i+:48])
      );
    end
  endgenerate

  // READ DECODE
  wire [15:2] addr = access_addr;
  wire [31:0] ring_index = {29'd0, addr[7:5]};
  wire [31:0] ring_counter = {30'd0, addr[4:3]};
  wire [31:0] port_index = {29'd0, addr[9:7]};
  wire [31:0] port_counter = {28'd0, addr[6:3]};
  wire [31:0] feed_index = {27'd0, addr[11:7]};
  wire [31:0] feed_counter = {28'd0, addr[6:3]};
  wire [31:0] bank_index = {29'd0, addr[8:6]};
  wire [31:0] bank_counter = {29'd0, addr[5:3]};
  wire [31:0] glob_counter = {27'd0, addr[7:3]};

  // verilator lint_off UNUSEDSIGNAL
  reg  [31:0] index_full;  // below NUM_COUNTERS, so the upper bits stay zero
  // verilator lint_on UNUSEDSIGNAL
  reg         hit;

  always @(*) begin
    hit        = 1'b0;
    index_full = 32'd0;
    if (addr[15:8] == 8'h80) begin
      if (glob_counter < CG_W) begin
        hit        = 1'b1;
        index_full = GLOB_BASE + glob_counter;
      end
    end else if (addr[15:8] == 8'h81) begin
      if (ring_index < NUM_RINGS && ring_counter < CR_W) begin
        hit        = 1'b1;
        index_full = RING_BASE + ring_index * CR_W + ring_counter;
      end
    end else if (addr[15:10] == 6'b100001) begin
      if (port_index < NUM_PORTS && port_counter < CP_W) begin
        hit        = 1'b1;
        index_full = PORT_BASE + port_index * CP_W + port_counter;
      end
    end else if (addr[15:12] == 4'h9) begin
      if (feed_index < NUM_FEEDS && feed_counter < FEED_COUNTERS) begin
        hit        = 1'b1;
        index_full = FEED_BASE + feed_index * FEED_COUNTERS + feed_counter;
      end
    end else if (addr[15:9] == 7'b1010000) begin
      if (bank_index < NUM_BANKS && bank_counter < CB_W) begin
        hit        = 1'b1;
        index_full = BANK_BASE + bank_index * CB_W + bank_counter;
      end
    end
  end

  // READ PIPELINE
  reg  [INDEX_W-1:0] index_reg;
  reg                hit_reg;
  reg                high_reg;
  wire [       47:0] selected = shadow[48*index_reg+:48];

  always @(posedge clk) begin
    if (rst) begin
      index_reg <= {INDEX_W{1'b0}};
      hit_reg   <= 1'b0;
      high_reg  <= 1'b0;
      rd_data   <= 32'd0;
      rd_hit    <= 1'b0;
    end else begin
      index_reg <= index_full[INDEX_W-1:0];
      hit_reg   <= hit;
      high_reg  <= addr[2];
      rd_hit    <= hit_reg;
      if (!hit_reg) rd_data <= 32'd0;
      else if (high_reg) rd_data <= {16'd0, selected[47:32]};
      else rd_data <= selected[31:0];
    end
  end

endmodule
