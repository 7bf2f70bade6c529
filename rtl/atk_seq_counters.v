// Verdict output and counter pulses of one feed's sequencer.
`include "atk_defs.vh"

module atk_seq_counters #(
    parameter integer REL_W = 20
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire        [             2:0] msg,
    input  wire        [             2:0] pkt,
    input  wire        [             2:0] current,
    input  wire        [             5:0] verdict,
    input  wire        [             1:0] stale_total,
    input  wire        [             1:0] session_total,
    input  wire        [             1:0] held_total,
    input  wire                           gap,
    input  wire                           lost,
    input  wire                           reorder_on,
    input  wire                           late_at_end,     // a recovery packet ended with nothing delivered
    input  wire                           recovery_open,   // the recovery line's packet, after its decision
    input  wire signed [       REL_W-1:0] recovery_base,   // its first number minus expected
    input  wire        [`ATK_CNT16_W-1:0] recovery_count,
    input  wire                           skew,
    output reg         [             2:0] m_vd_valid,
    output reg         [             5:0] m_vd_data,
    output reg         [   `ATK_CF_W-1:0] cnt_feed
);

  localparam integer LINES = 3;

  // REORDER DROPS
  // A live packet counts once, at its first DROP verdict. The counts are
  // taken from the registered verdicts, a cycle after the decision, to keep
  // them off the decision's path.
  reg [2:0] pkt_reg;
  reg [2:0] current_reg;
  reg [2:0] dropped_reg;
  reg [2:0] drop;
  reg [1:0] delivered_total;
  reg [1:0] dup_total;
  reg [1:0] reorder_total;

  always @(*) begin : totals
    integer i;
    delivered_total = 2'd0;
    dup_total = 2'd0;
    reorder_total = 2'd0;
    for (i = 0; i < LINES; i = i + 1) begin
      drop[i] = m_vd_valid[i] && m_vd_data[i*2+:2] == `ATK_VD_DROP && current_reg[i];
      if (m_vd_valid[i] && (m_vd_data[i*2+:2] == `ATK_VD_DELIVER || m_vd_data[i*2+:2] == `ATK_VD_HELD))
        delivered_total = delivered_total + 1'b1;
      if (m_vd_valid[i] && m_vd_data[i*2+:2] == `ATK_VD_DUP) dup_total = dup_total + 1'b1;
      if (drop[i] && !dropped_reg[i]) reorder_total = reorder_total + 1'b1;
    end
  end

  always @(posedge clk) begin : reorder_seen
    integer i;
    current_reg <= current;
    if (rst) begin
      pkt_reg <= 3'b000;
      dropped_reg <= 3'b000;
    end else begin
      pkt_reg <= pkt;
      for (i = 0; i < LINES; i = i + 1) begin
        if (pkt_reg[i]) dropped_reg[i] <= 1'b0;
        else if (drop[i]) dropped_reg[i] <= 1'b1;
      end
    end
  end

  // LATE RECOVERY
  // With the reorder rules a recovery packet is late when every number it
  // announces is below expected at its decision. Its first number minus
  // expected is read in the cycle after the decision, before any later move
  // of expected reaches it. Holes declared at once keep the older rule, a
  // recovery packet that ends with nothing delivered.
  wire signed [REL_W+1:0] recovery_end = {{2{recovery_base[REL_W-1]}}, recovery_base} + $signed(
      {{(REL_W + 2 - `ATK_CNT16_W) {1'b0}}, recovery_count}
  );
  wire late_at_start = pkt_reg[LINES-1] && current[LINES-1] && recovery_open && recovery_end <= 0;
  wire late_recovery = reorder_on ? late_at_start : late_at_end;

  // BACKLOGS
  // Up to three packets a cycle can be stale, open a session or see a
  // reorder drop, and their counter bits pulse once a cycle, so the excess
  // waits in small backlogs.
  reg [2:0] stale_backlog_reg;
  reg [2:0] session_backlog_reg;
  reg [2:0] reorder_backlog_reg;
  reg [2:0] held_backlog_reg;
  wire [2:0] held_backlog_next = held_backlog_reg + {1'b0, held_total};
  wire [2:0] stale_backlog_next = stale_backlog_reg + {1'b0, stale_total};
  wire [2:0] session_backlog_next = session_backlog_reg + {1'b0, session_total};
  wire [2:0] reorder_backlog_next = reorder_backlog_reg + {1'b0, reorder_total};

  always @(posedge clk) begin : backlogs
    if (rst) begin
      stale_backlog_reg <= 3'd0;
      session_backlog_reg <= 3'd0;
      reorder_backlog_reg <= 3'd0;
      held_backlog_reg <= 3'd0;
    end else begin
      held_backlog_reg <= held_backlog_next - {2'd0, held_backlog_next != 3'd0};
      stale_backlog_reg <= stale_backlog_next - {2'd0, stale_backlog_next != 3'd0};
      session_backlog_reg <= session_backlog_next - {2'd0, session_backlog_next != 3'd0};
      reorder_backlog_reg <= reorder_backlog_next - {2'd0, reorder_backlog_next != 3'd0};
    end
  end

  // OUTPUTS
  always @(posedge clk) begin : outputs
    m_vd_data <= verdict;
    if (rst) begin
      m_vd_valid <= 3'b000;
      cnt_feed   <= {`ATK_CF_W{1'b0}};
    end else begin
      m_vd_valid <= msg;
      cnt_feed <= {`ATK_CF_W{1'b0}};
      cnt_feed[`ATK_CF_DELIVERED] <= delivered_total;
      cnt_feed[`ATK_CF_DUPLICATE] <= dup_total;
      cnt_feed[`ATK_CF_GAPS] <= gap;
      cnt_feed[`ATK_CF_LOST] <= lost;
      cnt_feed[`ATK_CF_STALE] <= stale_backlog_next != 3'd0;
      cnt_feed[`ATK_CF_SESSIONS] <= session_backlog_next != 3'd0;
      cnt_feed[`ATK_CF_REORDER] <= reorder_backlog_next != 3'd0;
      cnt_feed[`ATK_CF_HELD] <= held_backlog_next != 3'd0;
      cnt_feed[`ATK_CF_LATE_RECOV] <= late_recovery;
      cnt_feed[`ATK_CF_SKEW] <= skew;
    end
  end

endmodule
