// Gap, lost and reorder-drop records of one feed.
`include "atk_defs.vh"

module atk_seq_records #(
    parameter integer FEED  = 0,
    parameter integer SEQ_W = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    // up to two holes a cycle, the first queued first
    input  wire                      hole,
    input  wire                      hole_gap,
    input  wire                      hole_lost,
    input  wire [               2:0] hole_reason,
    input  wire [         SEQ_W-1:0] hole_first,
    input  wire [         SEQ_W-1:0] hole_next,
    input  wire [               1:0] hole_line,
    input  wire [     `ATK_TQ_W-1:0] hole_tq,
    input  wire                      more,
    input  wire                      more_gap,
    input  wire [               2:0] more_reason,
    input  wire [         SEQ_W-1:0] more_first,
    input  wire [         SEQ_W-1:0] more_next,
    input  wire [               1:0] more_line,
    input  wire [     `ATK_TQ_W-1:0] more_tq,
    // DROP verdicts of reorder drops, one per line, recorded at the first of a packet
    input  wire [               2:0] drop,
    input  wire [               2:0] drop_start,
    input  wire [       3*SEQ_W-1:0] drop_first,
    input  wire [3*`ATK_CNT16_W-1:0] drop_count,
    input  wire [3*`ATK_PORT_W-1:0]  drop_port,
    input  wire [   3*`ATK_TQ_W-1:0] drop_tq,
    output reg                       m_rec_valid,
    output reg  [   `ATK_RING_W-1:0] m_rec_ring,
    output reg  [    `ATK_REC_W-1:0] m_rec_data,
    output reg                       cnt_gap,
    output reg                       cnt_lost,
    output wire                      hole_busy   // no room for one more hole
);

  localparam integer LINES = 3;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer PORT_W = `ATK_PORT_W;
  localparam integer LO_W = SEQ_W / 2;
  localparam integer HI_W = SEQ_W - LO_W;
  localparam integer HQ_DEPTH = 4;
  localparam integer HQ_W = 5 + 2 * SEQ_W + 2 + TQ_W;
  localparam integer DQ_DEPTH = 8;
  localparam integer DQ_W = SEQ_W + CNT_W + 2 + PORT_W + TQ_W;

  // HOLE QUEUE
  // An entry becomes a gap record, a lost record or both. The last number is
  // one below the number that closed the hole, taken in two half-width steps.
  reg [HQ_W-1:0] hq_data_reg[0:HQ_DEPTH-1];
  reg [1:0] hq_wr_reg;
  reg [1:0] hq_rd_reg;
  reg [2:0] hq_count_reg;
  reg [1:0] fmt_step_reg;  // 0 idle, 1 low half, 2 gap record, 3 lost record
  reg fmt_gap_reg;
  reg fmt_lost_reg;
  reg [2:0] fmt_reason_reg;
  reg [SEQ_W-1:0] fmt_first_reg;
  reg [SEQ_W-1:0] fmt_next_reg;
  reg [1:0] fmt_line_reg;
  reg [TQ_W-1:0] fmt_tq_reg;
  reg [LO_W:0] fmt_lo_reg;

  wire [HQ_W-1:0] hole_entry = {
    hole_gap, hole_lost, hole_reason, hole_first, hole_next, hole_line, hole_tq
  };
  wire [HQ_W-1:0] more_entry = {
    more_gap, 1'b1, more_reason, more_first, more_next, more_line, more_tq
  };

  // The entries are registered before the queues, so the decision's path
  // ends at a flop and not at a queue's write mux.
  reg hole_push_reg;
  reg more_push_reg;
  reg [HQ_W-1:0] hole_entry_reg;
  reg [HQ_W-1:0] more_entry_reg;
  reg [2:0] drop_push_reg;
  reg [DQ_W-1:0] drop_entry_reg[0:LINES-1];
  reg [2:0] drop_seen_reg;  // the line's packet has its record

  always @(posedge clk) begin : entries
    integer l;
    hole_entry_reg <= hole_entry;
    more_entry_reg <= more_entry;
    for (l = 0; l < LINES; l = l + 1) begin
      drop_entry_reg[l] <= {
        drop_first[l*SEQ_W+:SEQ_W],
        drop_count[l*CNT_W+:CNT_W],
        l[1:0],
        drop_port[l*PORT_W+:PORT_W],
        drop_tq[l*TQ_W+:TQ_W]
      };
    end
    if (rst) begin
      hole_push_reg <= 1'b0;
      more_push_reg <= 1'b0;
      drop_push_reg <= 3'b000;
      drop_seen_reg <= 3'b000;
    end else begin
      hole_push_reg <= hole;
      more_push_reg <= more;
      drop_push_reg <= drop & ~drop_seen_reg;
      drop_seen_reg <= (drop_seen_reg | drop) & ~drop_start;
    end
  end

  wire hq_pop = fmt_step_reg == 2'd0 && hq_count_reg != 3'd0;
  wire [1:0] hq_pushes = {1'b0, hole_push_reg} + {1'b0, more_push_reg};

  assign hole_busy = hq_count_reg + {1'b0, hq_pushes} >= HQ_DEPTH[2:0];
  wire [SEQ_W-1:0] fmt_last = {
    fmt_next_reg[SEQ_W-1:LO_W] - {{(HI_W - 1) {1'b0}}, fmt_lo_reg[LO_W]}, fmt_lo_reg[LO_W-1:0]
  };
  wire [63:0] fmt_first_full = {{(64 - SEQ_W) {1'b0}}, fmt_first_reg};
  wire [63:0] fmt_last_full = {{(64 - SEQ_W) {1'b0}}, fmt_last};

  always @(posedge clk) begin : hole_queue
    if (hole_push_reg) hq_data_reg[hq_wr_reg] <= hole_entry_reg;
    if (more_push_reg) hq_data_reg[hole_push_reg?hq_wr_reg+1'b1 : hq_wr_reg] <= more_entry_reg;
    if (hq_pop) begin
      {fmt_gap_reg, fmt_lost_reg, fmt_reason_reg, fmt_first_reg, fmt_next_reg, fmt_line_reg,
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

  // DROP QUEUE
  // Up to three reorder drops a cycle, in line order. A drop record needs no
  // formatting and leaves in a cycle with no hole record, so drops never
  // wait behind the hole queue's formatting.
  reg [DQ_W-1:0] dq_data_reg[0:DQ_DEPTH-1];
  reg [2:0] dq_wr_reg;
  reg [2:0] dq_rd_reg;
  reg [3:0] dq_count_reg;
  reg [2:0] dq_slot[0:LINES-1];
  reg [1:0] dq_pushes;

  always @(*) begin : drop_slots
    integer l;
    dq_pushes = 2'd0;
    for (l = 0; l < LINES; l = l + 1) begin
      dq_slot[l] = dq_wr_reg + {1'b0, dq_pushes};
      if (drop_push_reg[l]) dq_pushes = dq_pushes + 1'b1;
    end
  end

  wire gap_out = fmt_step_reg == 2'd2 && fmt_gap_reg;
  wire lost_out = fmt_step_reg == 2'd3 && fmt_lost_reg;
  wire drop_out = !gap_out && !lost_out && dq_count_reg != 4'd0;

  wire [SEQ_W-1:0] dq_first;
  wire [CNT_W-1:0] dq_count;
  wire [1:0] dq_line;
  wire [PORT_W-1:0] dq_port;
  wire [TQ_W-1:0] dq_tq;
  assign {dq_first, dq_count, dq_line, dq_port, dq_tq} = dq_data_reg[dq_rd_reg];

  always @(posedge clk) begin : drop_queue
    integer l;
    for (l = 0; l < LINES; l = l + 1) begin
      if (drop_push_reg[l]) dq_data_reg[dq_slot[l]] <= drop_entry_reg[l];
    end
    if (rst) begin
      dq_wr_reg <= 3'd0;
      dq_rd_reg <= 3'd0;
      dq_count_reg <= 4'd0;
    end else begin
      dq_wr_reg <= dq_wr_reg + {1'b0, dq_pushes};
      if (drop_out) dq_rd_reg <= dq_rd_reg + 1'b1;
      dq_count_reg <= dq_count_reg + {2'd0, dq_pushes} - {3'd0, drop_out};
    end
  end

  // RECORDS
  always @(posedge clk) begin : record_out
    m_rec_data <= {`ATK_REC_W{1'b0}};
    m_rec_data[`ATK_REC_FEED] <= FEED[7:0];
    if (drop_out) begin
      m_rec_ring <= `ATK_RING_OVERFLOW;
      m_rec_data[`ATK_REC_KIND] <= `ATK_RK_REORDER;
      m_rec_data[`ATK_REC_FEED2] <= {6'd0, dq_line};
      m_rec_data[`ATK_REC_PORT] <= {{(8 - PORT_W) {1'b0}}, dq_port};
      m_rec_data[`ATK_REC_SEQ_FIRST] <= {{(64 - SEQ_W) {1'b0}}, dq_first};
      m_rec_data[`ATK_REC_SEQ_LAST] <= {48'd0, dq_count};
      m_rec_data[`ATK_REC_TQ_EVENT] <= dq_tq;
    end else begin
      m_rec_ring <= `ATK_RING_GAP;
      m_rec_data[`ATK_REC_KIND] <= (fmt_step_reg == 2'd2) ? `ATK_RK_GAP : `ATK_RK_LOST;
      if (fmt_step_reg == 2'd3) m_rec_data[`ATK_RF_LOST_REASON] <= fmt_reason_reg;
      m_rec_data[`ATK_REC_FEED2] <= {6'd0, fmt_line_reg};
      m_rec_data[`ATK_REC_SEQ_FIRST] <= fmt_first_full;
      m_rec_data[`ATK_REC_SEQ_LAST] <= fmt_last_full;
      m_rec_data[`ATK_REC_TQ_EVENT] <= fmt_tq_reg;
    end
    if (rst) begin
      m_rec_valid <= 1'b0;
      cnt_gap <= 1'b0;
      cnt_lost <= 1'b0;
    end else begin
      m_rec_valid <= gap_out || lost_out || drop_out;
      cnt_gap <= gap_out;
      cnt_lost <= lost_out;
    end
  end

endmodule
