// Buffer occupancy words of the register map, read live from the packet buffer.
`include "atk_defs.vh"

module atk_csr_occupancy #(
    parameter NUM_FEEDS = 32
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire [                      15:2] access_addr,
    output reg  [                      31:0] rd_data,
    output reg                               rd_hit,
    input  wire [          `ATK_CELLS_W-1:0] free_cells,
    input  wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    input  wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak
);

  localparam integer CELLS_W = `ATK_CELLS_W;
  localparam [5:0] WORD_FREE_CELLS = 6'd16;
  localparam [3:0] FEED_CELLS = 4'd10;
  localparam [3:0] FEED_CELLS_PEAK = 4'd11;

  // ADDRESS DECODE
  wire [15:2] addr = access_addr;
  wire [31:0] feed_index = {26'd0, addr[11:6]};
  wire [3:0] feed_word = addr[5:2];
  wire free_hit = addr[15:8] == 8'h00 && addr[7:2] == WORD_FREE_CELLS;
  wire feed_hit = addr[15:12] == 4'h1 && feed_index < NUM_FEEDS &&
      (feed_word == FEED_CELLS || feed_word == FEED_CELLS_PEAK);

  // The index is forced to zero off the feed table so the part selects stay in range.
  wire [31:0] feed_sel = feed_hit ? feed_index : 32'd0;
  wire [CELLS_W-1:0] cells = feed_cells[feed_sel*CELLS_W+:CELLS_W];
  wire [CELLS_W-1:0] peak = feed_cells_peak[feed_sel*CELLS_W+:CELLS_W];

  // READ PIPELINE
  reg [CELLS_W-1:0] value_reg;
  reg hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      value_reg <= {CELLS_W{1'b0}};
      hit_reg   <= 1'b0;
      rd_data   <= 32'd0;
      rd_hit    <= 1'b0;
    end else begin
      if (free_hit) value_reg <= free_cells;
      else if (feed_word == FEED_CELLS_PEAK) value_reg <= peak;
      else value_reg <= cells;
      hit_reg <= free_hit || feed_hit;
      rd_data <= hit_reg ? {{(32 - CELLS_W) {1'b0}}, value_reg} : 32'd0;
      rd_hit  <= hit_reg;
    end
  end

endmodule
