// A/B skew samples of one feed from a history of the last packet starts on A and B.
`include "atk_seq_defs.vh"

module atk_seq_skew #(
    parameter integer FEED  = 0,
    parameter integer DEPTH = `ATK_SEQ_HISTORY
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  feed_enable,
    // a start with its decision
    input  wire                  decision_valid,
    input  wire [`ATK_SQD_W-1:0] decision_data,
    input  wire [`ATK_SQS_W-1:0] decision_start,
    // a context whose flush ended
    input  wire                  clear_valid,
    input  wire                  clear_ctx,
    output reg                   m_sk_valid,
    output reg  [ `ATK_SK_W-1:0] m_sk_data,
    output reg                   cnt_skew
);

  localparam integer KEY_W = `ATK_SEQ_KEY_W;
  localparam integer SKEW_W = 32;  // a sample keeps the low 32 bits of the difference

  // STARTS OF A AND B
  // Every packet start of a sequenced session is written, whatever its
  // decision. Heartbeats and REFUSED events are not packet starts.
  wire [`ATK_LINE_W-1:0] start_line = decision_start[`ATK_SQS_LINE];
  wire start_line_b = start_line == `ATK_LINE_B;
  wire start_ctx = decision_start[`ATK_SQS_CTX];
  wire [KEY_W-1:0] start_key = decision_start[`ATK_SQS_KEY];
  wire [`ATK_TQ_W-1:0] packet_tq = decision_start[`ATK_SQS_PACKET_TQ];
  wire [SKEW_W-1:0] start_tq = packet_tq[SKEW_W-1:0];
  wire take = decision_valid && feed_enable && decision_start[`ATK_SQS_KIND] == `ATK_EV_PKT &&
      !decision_start[`ATK_SQS_HEARTBEAT] && decision_start[`ATK_SQS_CLASS] == `ATK_SQC_SEQUENCED &&
      start_line != `ATK_LINE_R;

  // HISTORY
  // Slot 0 is the newest. A write moves the slots down as far as the first
  // free one, so slots cleared by a flush make room as in a shorter list.
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] line_reg;  // 0 for A, 1 for B
  reg [DEPTH-1:0] ctx_reg;
  reg [KEY_W-1:0] key_reg[0:DEPTH-1];
  reg [SKEW_W-1:0] tq_reg[0:DEPTH-1];

  // LOOKUP
  // The newest slot of the other line with the same context and first number.
  reg [DEPTH-1:0] match;
  reg found;
  reg [SKEW_W-1:0] partner_tq;

  always @(*) begin : lookup
    integer slot;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      match[slot] = valid_reg[slot] && line_reg[slot] != start_line_b && ctx_reg[slot] == start_ctx &&
          key_reg[slot] == start_key;
    end
    found = |match;
    partner_tq = {SKEW_W{1'b0}};
    for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (match[slot]) partner_tq = tq_reg[slot];
    end
  end

  // WRITE
  // A slot takes the one above it when every slot above it is in use.
  reg [DEPTH-1:0] shift;
  reg [DEPTH-1:0] valid_next;
  reg [DEPTH-1:0] ctx_next;

  always @(*) begin : moves
    integer slot;
    shift[0] = take;
    for (slot = 1; slot < DEPTH; slot = slot + 1) begin
      shift[slot] = shift[slot-1] && valid_reg[slot-1];
    end
    valid_next = valid_reg | shift;
    if (clear_valid) valid_next = valid_next & ~(clear_ctx ? ctx_next : ~ctx_next);
  end

  always @(*) begin : contexts
    integer slot;
    ctx_next = ctx_reg;
    if (shift[0]) ctx_next[0] = start_ctx;
    for (slot = 1; slot < DEPTH; slot = slot + 1) begin
      if (shift[slot]) ctx_next[slot] = ctx_reg[slot-1];
    end
  end

  always @(posedge clk) begin : history
    integer slot;
    if (rst || !feed_enable) valid_reg <= {DEPTH{1'b0}};
    else valid_reg <= valid_next;
    ctx_reg <= ctx_next;
    if (shift[0]) begin
      line_reg[0] <= start_line_b;
      key_reg[0]  <= start_key;
      tq_reg[0]   <= start_tq;
    end
    for (slot = 1; slot < DEPTH; slot = slot + 1) begin
      if (shift[slot]) begin
        line_reg[slot] <= line_reg[slot-1];
        key_reg[slot]  <= key_reg[slot-1];
        tq_reg[slot]   <= tq_reg[slot-1];
      end
    end
  end

  // SAMPLES
  // B minus A, so A leading is positive. A lagging copy without a partner
  // is known from its decision, which says whether its first number was
  // settled.
  wire [SKEW_W-1:0] skew = start_line_b ? start_tq - partner_tq : partner_tq - start_tq;

  always @(posedge clk) begin : samples
    if (rst) begin
      m_sk_valid <= 1'b0;
      cnt_skew   <= 1'b0;
    end else begin
      m_sk_valid <= take && found;
      cnt_skew   <= take && (found || decision_data[`ATK_SQD_SETTLED]);
    end
    m_sk_data <= {`ATK_SK_W{1'b0}};
    m_sk_data[`ATK_SK_SKEW] <= skew;
    m_sk_data[`ATK_SK_FEED] <= FEED[`ATK_FEED_W-1:0];
  end

endmodule
