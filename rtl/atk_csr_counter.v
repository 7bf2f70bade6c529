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
  localparam HALF_W = COUNT_W / 2;

  // SPLIT COUNT
  // The carry out of the low half reaches the high half one cycle later. The
  // count is high_reg + carry_reg above low_reg, and the shadow takes that
  // sum, so a snapshot still sees every increment up to the cycle before.
  reg  [ HALF_W-1:0] low_reg;
  reg                carry_reg;
  reg  [ HALF_W-1:0] high_reg;
  reg  [COUNT_W-1:0] shadow_reg;

  wire [   HALF_W:0] low_sum = {1'b0, low_reg} + {{(HALF_W - 1) {1'b0}}, increment};
  wire [   HALF_W:0] high_sum = {1'b0, high_reg} + {{HALF_W{1'b0}}, carry_reg};

  // A high half that passes its top means the count passed 2^48 - 1. The
  // halves then hold still, so this stays set until a clear.
  wire               saturated = high_sum[HALF_W];
  wire [COUNT_W-1:0] count = saturated ? {COUNT_W{1'b1}} : {high_sum[HALF_W-1:0], low_reg};

  // The increment of the snapshot cycle goes to the new count, so a clear loses nothing.
  always @(posedge clk) begin
    if (rst) begin
      low_reg    <= {HALF_W{1'b0}};
      carry_reg  <= 1'b0;
      high_reg   <= {HALF_W{1'b0}};
      shadow_reg <= {COUNT_W{1'b0}};
    end else begin
      if (snapshot) shadow_reg <= count;
      if (snapshot && clear) begin
        low_reg   <= {{(HALF_W - 2) {1'b0}}, increment};
        carry_reg <= 1'b0;
        high_reg  <= {HALF_W{1'b0}};
      end else if (!saturated) begin
        low_reg   <= low_sum[HALF_W-1:0];
        carry_reg <= low_sum[HALF_W];
        high_reg  <= high_sum[HALF_W-1:0];
      end
    end
  end

  assign shadow = shadow_reg;

endmodule
