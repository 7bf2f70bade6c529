// Gap and lost records of one feed.
`include "atk_defs.vh"

module atk_seq_records #(
    parameter integer FEED  = 0,
    parameter integer SEQ_W = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    // up to two holes a cycle, the first queued first
    input  wire                    hole,
    input  wire                    hole_gap,
    input  wire                    hole_lost,
    input  wire [             2:0] hole_reason,
    input  wire [       SEQ_W-1:0] hole_first,
    input  wire [       SEQ_W-1:0] hole_next,
    input  wire [             1:0] hole_line,
    input  wire [   `ATK_TQ_W-1:0] hole_tq,
    input  wire                    more,
    input  wire                    more_gap,
    input  wire [             2:0] more_reason,
    input  wire [       SEQ_W-1:0] more_first,
    input  wire [       SEQ_W-1:0] more_next,
    input  wire [             1:0] more_line,
    input  wire [   `ATK_TQ_W-1:0] more_tq,
    // reorder drop, queued in the second slot when that is free
    input  wire                    drop,
    input  wire [       SEQ_W-1:0] drop_first,
    input  wire [`ATK_CNT16_W-1:0] drop_count,
    input  wire [             1:0] drop_line,
    input  wire [ `ATK_PORT_W-1:0] drop_port,
    input  wire [   `ATK_TQ_W-1:0] drop_tq,
    output reg                     m_rec_valid,
    output reg  [ `ATK_RING_W-1:0] m_rec_ring,
    output reg  [  `ATK_REC_W-1:0] m_rec_data,
    output reg                     cnt_gap,
    output reg                     cnt_lost
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer LO_W = SEQ_W / 2;
  localparam integer HI_W = SEQ_W - LO_W;
  localparam integer HQ_DEPTH = 4;
  localparam integer HQ_W = 6 + 2 * SEQ_W + 2 + TQ_W;

  // QUEUE
  // An entry becomes a gap record, a lost record or both. The last number is
  // one below the number that closed the hole, taken in two half-width steps.
  reg [HQ_W-1:0] hq_data_reg[0:HQ_DEPTH-1];
  reg [1:0] hq_wr_reg;
  reg [1:0] hq_rd_reg;
  reg [2:0] hq_count_reg;
  reg [1:0] fmt_step_reg;  // 0 idle, 1 low half, 2 gap record, 3 lost record
  reg fmt_gap_reg;
  reg fmt_drop_reg;
  reg fmt_lost_reg;
  reg [2:0] fmt_reason_reg;
  reg [SEQ_W-1:0] fmt_first_reg;
  reg [SEQ_W-1:0] fmt_next_reg;
  reg [1:0] fmt_line_reg;
  reg [TQ_W-1:0] fmt_tq_reg;
  reg [LO_W:0] fmt_lo_reg;

  wire [HQ_W-1:0] hole_entry = {
    1'b0, hole_gap, hole_lost, hole_reason, hole_first, hole_next, hole_line, hole_tq
  };
  // verilator lint_off UNUSEDSIGNAL
  wire [SEQ_W+`ATK_CNT16_W-1:0] drop_count_wide = {{SEQ_W{1'b0}}, drop_count};
  // verilator lint_on UNUSEDSIGNAL

  // A reorder drop goes out in the gap step. It carries its port in the
  // reason field and its message count in the next field.
  wire [HQ_W-1:0] drop_entry = {
    1'b1, 1'b1, 1'b0, drop_port, drop_first, drop_count_wide[SEQ_W-1:0], drop_line, drop_tq
  };
  wire [HQ_W-1:0] more_entry = more ? {
    1'b0,
    more_gap, 1'b1, more_reason, more_first, more_next, more_line, more_tq
  } : drop_entry;

  // The entries are registered before the queue, so the decision's path ends
  // at a flop and not at the queue's write mux.
  reg hole_push_reg;
  reg more_push_reg;
  reg [HQ_W-1:0] hole_entry_reg;
  reg [HQ_W-1:0] more_entry_reg;

  always @(posedge clk) begin : entries
    hole_entry_reg <= hole_entry;
    more_entry_reg <= more_entry;
    if (rst) begin
      hole_push_reg <= 1'b0;
      more_push_reg <= 1'b0;
    end else begin
      hole_push_reg <= hole;
      more_push_reg <= more || drop;
    end
  end

  wire hq_pop = fmt_step_reg == 2'd0 && hq_count_reg != 3'd0;
  wire [1:0] hq_pushes = {1'b0, hole_push_reg} + {1'b0, more_push_reg};
  wire [SEQ_W-1:0] fmt_last = {
    fmt_next_reg[SEQ_W-1:LO_W] - {{(HI_W - 1) {1'b0}}, fmt_lo_reg[LO_W]}, fmt_lo_reg[LO_W-1:0]
  };
  wire [63:0] fmt_first_full = {{(64 - SEQ_W) {1'b0}}, fmt_first_reg};
  wire [63:0] fmt_last_full = {{(64 - SEQ_W) {1'b0}}, fmt_last};

  always @(posedge clk) begin : hole_queue
    if (hole_push_reg) hq_data_reg[hq_wr_reg] <= hole_entry_reg;
    if (more_push_reg) hq_data_reg[hole_push_reg?hq_wr_reg+1'b1 : hq_wr_reg] <= more_entry_reg;
    if (hq_pop) begin
      {fmt_drop_reg, fmt_gap_reg, fmt_lost_reg, fmt_reason_reg, fmt_first_reg, fmt_next_reg, fmt_line_reg,
       fmt_tq_reg} <= hq_data_reg[hq_rd_reg];
    end
    fmt_lo_reg <= {1'b0, fmt_next_reg[LO_W-1:0]} - {{LO_W{1'b0}}, 1'b1};
    if (rst) begin
      hq_wr_reg <= 2'd0;
      hq_rd_reg <= 2'd0;
      hq_count_reg <= 3'd0;
      fmt_step_reg <= 2'd0;
    end else begin
      hq_wr_reg <= hq_wr_reg + hq_pushes;
      if (hq_pop) hq_rd_reg <= hq_rd_reg + 1'b1;
      hq_count_reg <= hq_count_reg + {1'b0, hq_pushes} - {2'd0, hq_pop};
      if (hq_pop || fmt_step_reg != 2'd0) fmt_step_reg <= fmt_step_reg + 1'b1;
    end
  end

  // RECORDS
  wire gap_out = fmt_step_reg == 2'd2 && fmt_gap_reg;
  wire lost_out = fmt_step_reg == 2'd3 && fmt_lost_reg;

  always @(posedge clk) begin : record_out
    m_rec_ring <= fmt_drop_reg ? `ATK_RING_OVERFLOW : `ATK_RING_GAP;
    m_rec_data <= {`ATK_REC_W{1'b0}};
    m_rec_data[`ATK_REC_KIND] <= fmt_drop_reg ? `ATK_RK_REORDER :
        (fmt_step_reg == 2'd2) ? `ATK_RK_GAP : `ATK_RK_LOST;
    if (fmt_step_reg == 2'd3) m_rec_data[`ATK_RF_LOST_REASON] <= fmt_reason_reg;
    m_rec_data[`ATK_REC_FEED] <= FEED[7:0];
    m_rec_data[`ATK_REC_FEED2] <= {6'd0, fmt_line_reg};
    m_rec_data[`ATK_REC_SEQ_FIRST] <= fmt_first_full;
    m_rec_data[`ATK_REC_SEQ_LAST] <= fmt_last_full;
    if (fmt_drop_reg) begin
      m_rec_data[`ATK_REC_PORT] <= {5'd0, fmt_reason_reg};
      m_rec_data[`ATK_REC_SEQ_LAST] <= {{(64 - SEQ_W) {1'b0}}, fmt_next_reg};
    end
    m_rec_data[`ATK_REC_TQ_EVENT] <= fmt_tq_reg;
    if (rst) begin
      m_rec_valid <= 1'b0;
      cnt_gap <= 1'b0;
      cnt_lost <= 1'b0;
    end else begin
      m_rec_valid <= gap_out || lost_out;
      cnt_gap <= gap_out && !fmt_drop_reg;
      cnt_lost <= lost_out;
    end
  end

endmodule
