// A/B skew samples of one feed from a history of packet starts.
`include "atk_defs.vh"

module atk_seq_skew #(
    parameter integer FEED  = 0,
    parameter integer DEPTH = 16
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    feed_enable,
    // packet starts of A and B, four cycles after the port
    input  wire [             1:0] pkt_valid,
    input  wire [             1:0] pkt_ctx,
    input  wire [             1:0] pkt_drop,         // stale or session fault
    input  wire [            65:0] pkt_key,
    input  wire [ 2*`ATK_TQ_W-1:0] pkt_tq,
    input  wire [             1:0] pkt_settled,      // the first number was settled at the start
    // a context whose flush ended
    input  wire                    clear_valid,
    input  wire                    clear_ctx,
    output reg                     m_sk_valid,
    output reg  [ `ATK_SK_W-1:0]   m_sk_data,
    output reg                     cnt_skew
);

  localparam integer K_W = 33;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer SKEW_W = 32;  // a sample keeps the low 32 bits of the difference

  // HISTORY
  // Entry 0 is the newest. A write shifts the entries down to the first free
  // one, so entries cleared by a flush make room as in a shorter list.
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] line_reg;  // 0 for A, 1 for B
  reg [DEPTH-1:0] ctx_reg;
  reg [K_W-1:0] key_reg[0:DEPTH-1];
  reg [SKEW_W-1:0] tq_reg[0:DEPTH-1];

  // LOOKUP AND WRITE
  // A looks up and is written first, so B of the same cycle finds A.
  reg [DEPTH-1:0] valid_next;
  reg [DEPTH-1:0] line_next;
  reg [DEPTH-1:0] ctx_next;
  reg [K_W-1:0] key_next[0:DEPTH-1];
  reg [SKEW_W-1:0] tq_next[0:DEPTH-1];
  reg [1:0] found;
  reg [SKEW_W-1:0] partner_tq[0:1];

  always @(*) begin : lookup
    integer line;
    integer slot;
    integer hole;
    reg take;
    reg [K_W-1:0] key;
    valid_next = valid_reg;
    line_next  = line_reg;
    ctx_next   = ctx_reg;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      key_next[slot] = key_reg[slot];
      tq_next[slot]  = tq_reg[slot];
    end
    for (line = 0; line < 2; line = line + 1) begin
      take = pkt_valid[line] && !pkt_drop[line];
      key = pkt_key[line*K_W+:K_W];
      found[line] = 1'b0;
      partner_tq[line] = {SKEW_W{1'b0}};
      for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
        if (take && valid_next[slot] && line_next[slot] != line[0] && ctx_next[slot] == pkt_ctx[line] &&
            key_next[slot] == key) begin
          found[line] = 1'b1;
          partner_tq[line] = tq_next[slot];
        end
      end
      hole = DEPTH - 1;
      for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
        if (!valid_next[slot]) hole = slot;
      end
      if (take) begin
        for (slot = DEPTH - 1; slot > 0; slot = slot - 1) begin
          if (slot <= hole) begin
            valid_next[slot] = valid_next[slot-1];
            line_next[slot]  = line_next[slot-1];
            ctx_next[slot]   = ctx_next[slot-1];
            key_next[slot]   = key_next[slot-1];
            tq_next[slot]    = tq_next[slot-1];
          end
        end
        valid_next[0] = 1'b1;
        line_next[0]  = line[0];
        ctx_next[0]   = pkt_ctx[line];
        key_next[0]   = key;
        tq_next[0]    = pkt_tq[line*TQ_W+:SKEW_W];
      end
    end
    if (clear_valid) valid_next = valid_next & ~(clear_ctx ? ctx_next : ~ctx_next);
  end

  always @(posedge clk) begin : history
    integer slot;
    if (rst || !feed_enable) valid_reg <= {DEPTH{1'b0}};
    else valid_reg <= valid_next;
    line_reg <= line_next;
    ctx_reg  <= ctx_next;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      key_reg[slot] <= key_next[slot];
      tq_reg[slot]  <= tq_next[slot];
    end
  end

  // LAGGING COPIES
  reg [1:0] lag_reg;  // counted
  reg [1:0] sample_reg;
  reg [SKEW_W-1:0] skew_reg[0:1];

  always @(posedge clk) begin : lagging
    integer line;
    for (line = 0; line < 2; line = line + 1) begin
      lag_reg[line] <= !rst && feed_enable && pkt_valid[line] && !pkt_drop[line] &&
          (found[line] || pkt_settled[line]);
      sample_reg[line] <= found[line];
      skew_reg[line] <= line == 0 ? partner_tq[line] - pkt_tq[line*TQ_W+:SKEW_W] :
          pkt_tq[line*TQ_W+:SKEW_W] - partner_tq[line];
    end
  end

  // SAMPLES
  // A start needs three cycles on its line, so B's result that waits for
  // A's leaves before the next pair comes.
  reg wait_reg;
  reg wait_sample_reg;
  reg [SKEW_W-1:0] wait_skew_reg;

  always @(posedge clk) begin : samples
    if (rst) begin
      wait_reg <= 1'b0;
      m_sk_valid <= 1'b0;
      cnt_skew <= 1'b0;
    end else if (wait_reg) begin
      wait_reg <= 1'b0;
      m_sk_valid <= wait_sample_reg;
      cnt_skew <= 1'b1;
      m_sk_data <= {wait_skew_reg, FEED[`ATK_FEED_W-1:0]};
    end else begin
      wait_reg <= lag_reg[0] && lag_reg[1];
      m_sk_valid <= lag_reg[0] ? sample_reg[0] : lag_reg[1] && sample_reg[1];
      cnt_skew <= lag_reg[0] || lag_reg[1];
      m_sk_data <= {lag_reg[0] ? skew_reg[0] : skew_reg[1], FEED[`ATK_FEED_W-1:0]};
    end
    wait_sample_reg <= sample_reg[1];
    wait_skew_reg   <= skew_reg[1];
  end

endmodule
