// One 48-bit saturating event counter with its snapshot shadow.
module atk_csr_counter (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 1:0] increment,
    input  wire        snapshot,
    input  wire        clear,
    output wire [47:0] shadow
);

  localparam COUNT_W = 48;

  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] shadow_reg;

  wire [  COUNT_W:0] sum = {1'b0, count_reg} + {{(COUNT_W - 1) {1'b0}}, increment};
  wire [COUNT_W-1:0] saturated = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];

  // The increment of the snapshot cycle goes to the new count, so a clear loses nothing.
  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      shadow_reg <= {COUNT_W{1'b0}};
    end else begin
      if (snapshot) shadow_reg <= count_reg;
      if (snapshot && clear) count_reg <= {{(COUNT_W - 2) {1'b0}}, increment};
      else count_reg <= saturated;
    end
  end

  assign shadow = shadow_reg;

endmodule
