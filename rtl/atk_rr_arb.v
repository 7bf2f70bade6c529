// Round-robin arbiter with a registered priority mask.
module atk_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         grant_valid
);

  localparam [N-1:0] ONE = 1;

  // Bits at and above the requester that has priority now.
  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked_req = req & mask_reg;
  wire         use_masked = |masked_req;
  wire [N-1:0] pick_from = use_masked ? masked_req : req;

  // LOWEST SET BIT
  wire [N-1:0] grant_onehot = pick_from & (~pick_from + ONE);

  // Everything strictly above the granted bit. An empty mask after the top
  // requester wraps priority back to bit 0.
  wire [N-1:0] above_grant = ~((grant_onehot - ONE) | grant_onehot);

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= above_grant;
    end
  end

  assign grant       = grant_onehot;
  assign grant_valid = |req;

endmodule
