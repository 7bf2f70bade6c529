// A/B skew history and samples of one feed.
`include "atk_defs.vh"

module atk_seq_skew #(
    parameter integer FEED  = 0,
    parameter integer KEY_W = 32
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 look_valid,
    input  wire [    KEY_W-1:0] look_key,
    input  wire [`ATK_TQ_W-1:0] look_tq,
    input  wire                 look_b,
    input  wire                 write,
    input  wire [    KEY_W-1:0] write_key,
    input  wire [`ATK_TQ_W-1:0] write_tq,
    input  wire                 write_b,
    input  wire                 clear,
    output reg                  m_sk_valid,
    output reg  [`ATK_SK_W-1:0] m_sk_data
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer DEPTH = 4;

  reg [KEY_W-1:0] hist_key_reg[0:DEPTH-1];
  reg [TQ_W-1:0] hist_tq_reg[0:DEPTH-1];
  reg hist_b_reg[0:DEPTH-1];
  reg hist_valid_reg[0:DEPTH-1];
  reg [1:0] hist_ptr_reg;
  reg look_valid_reg;
  reg [KEY_W-1:0] look_key_reg;
  reg [TQ_W-1:0] look_tq_reg;
  reg look_b_reg;
  reg skew_hit;
  // verilator lint_off UNUSEDSIGNAL
  reg [TQ_W-1:0] skew_value;  // samples carry the low 32 bits
  // verilator lint_on UNUSEDSIGNAL

  // SEARCH
  always @(*) begin : search
    integer i;
    skew_hit   = 1'b0;
    skew_value = {TQ_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (look_valid_reg && hist_valid_reg[i] && hist_key_reg[i] == look_key_reg
          && hist_b_reg[i] != look_b_reg) begin
        skew_hit   = 1'b1;
        skew_value = look_b_reg ? look_tq_reg - hist_tq_reg[i] : hist_tq_reg[i] - look_tq_reg;
      end
    end
  end

  // HISTORY
  always @(posedge clk) begin : history
    integer i;
    look_key_reg <= look_key;
    look_tq_reg <= look_tq;
    look_b_reg <= look_b;
    m_sk_data <= {`ATK_SK_W{1'b0}};
    m_sk_data[`ATK_SK_FEED] <= FEED[`ATK_FEED_W-1:0];
    m_sk_data[`ATK_SK_SKEW] <= skew_value[31:0];
    if (write) begin
      hist_key_reg[hist_ptr_reg] <= write_key;
      hist_tq_reg[hist_ptr_reg]  <= write_tq;
      hist_b_reg[hist_ptr_reg]   <= write_b;
    end
    if (rst) begin
      look_valid_reg <= 1'b0;
      m_sk_valid <= 1'b0;
      hist_ptr_reg <= 2'd0;
      for (i = 0; i < DEPTH; i = i + 1) hist_valid_reg[i] <= 1'b0;
    end else begin
      look_valid_reg <= look_valid;
      m_sk_valid <= skew_hit;
      if (clear) begin
        for (i = 0; i < DEPTH; i = i + 1) hist_valid_reg[i] <= 1'b0;
      end else if (write) begin
        hist_valid_reg[hist_ptr_reg] <= 1'b1;
        hist_ptr_reg <= hist_ptr_reg + 1'b1;
      end
    end
  end

endmodule
