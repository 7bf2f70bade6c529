// Gap, lost and reorder-drop records of one feed.
`include "atk_defs.vh"

module atk_seq_records #(
    parameter integer FEED = 0
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [ 3*`ATK_PORT_W-1:0] line_ports,
    // holes: a gap record, a lost record or both
    input  wire                      hole_valid,
    input  wire                      hole_gap,
    input  wire                      hole_lost,
    input  wire [               2:0] hole_reason,
    input  wire [              63:0] hole_first,
    input  wire [              32:0] hole_span,
    input  wire [               1:0] hole_line,
    input  wire [     `ATK_TQ_W-1:0] hole_tq,
    output wire [               2:0] hole_count,   // holes waiting, the one in format excluded
    // reorder drops
    input  wire [               2:0] drop_valid,
    input  wire [             191:0] drop_first,
    input  wire [3*`ATK_CNT16_W-1:0] drop_count,
    input  wire [   3*`ATK_TQ_W-1:0] drop_tq,
    output reg                       m_rec_valid,
    output reg  [   `ATK_RING_W-1:0] m_rec_ring,
    output reg  [    `ATK_REC_W-1:0] m_rec_data,
    output reg                       cnt_gap,
    output reg                       cnt_lost
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer K_W = 33;
  localparam integer HOLES = 4;
  localparam integer DROPS = 8;
  localparam integer HOLE_W = 2 + 3 + 64 + K_W + 2 + TQ_W;  // gap, lost, reason, first, span, line, tq
  localparam integer DROP_W = 2 + 64 + CNT_W + TQ_W;

  // HOLE QUEUE
  reg [HOLE_W-1:0] hole_reg[0:HOLES-1];
  reg [1:0] hole_wr_reg;
  reg [1:0] hole_rd_reg;
  reg [2:0] hole_count_reg;
  wire hole_push = hole_valid;
  wire [HOLE_W-1:0] hole_entry = {hole_gap, hole_lost, hole_reason, hole_first, hole_span, hole_line, hole_tq};

  assign hole_count = hole_count_reg;

  // DROP QUEUE
  reg [DROP_W-1:0] drop_reg[0:DROPS-1];
  reg [2:0] drop_wr_reg;
  reg [2:0] drop_rd_reg;
  reg [3:0] drop_count_reg;

  // FORMAT
  // A hole takes up to four cycles: the low half of its last number, then
  // the gap record, then the lost record, both with the high half.
  reg [1:0] step_reg;  // 0 idle, 1 sum, 2 gap, 3 lost
  reg [HOLE_W-1:0] work_reg;
  reg [K_W:0] low_reg;

  wire work_gap = work_reg[HOLE_W-1];
  wire work_lost = work_reg[HOLE_W-2];
  wire [2:0] work_reason = work_reg[HOLE_W-3-:3];
  wire [63:0] work_first = work_reg[HOLE_W-6-:64];
  wire [K_W-1:0] work_span = work_reg[HOLE_W-70-:K_W];
  wire [1:0] work_line = work_reg[TQ_W+1:TQ_W];
  wire [TQ_W-1:0] work_tq = work_reg[TQ_W-1:0];
  wire [63:0] work_last = {work_first[63:K_W] + {{(63 - K_W) {1'b0}}, low_reg[K_W]}, low_reg[K_W-1:0]};

  wire hole_pop = step_reg == 2'd0 && hole_count_reg != 3'd0;
  wire drop_pop = !(step_reg == 2'd2 && work_gap) && step_reg != 2'd3 && drop_count_reg != 4'd0;

  function automatic [`ATK_REC_W-1:0] sequence_record;
    input [7:0] kind;
    input [2:0] reason;
    input [1:0] line;
    input [63:0] first;
    input [63:0] last;
    input [TQ_W-1:0] tq;
    begin
      sequence_record = {`ATK_REC_W{1'b0}};
      sequence_record[`ATK_REC_KIND] = kind;
      sequence_record[`ATK_RF_LOST_REASON] = reason;
      sequence_record[`ATK_REC_FEED] = FEED[7:0];
      sequence_record[`ATK_REC_FEED2] = {6'd0, line};
      sequence_record[`ATK_REC_SEQ_FIRST] = first;
      sequence_record[`ATK_REC_SEQ_LAST] = last;
      sequence_record[`ATK_REC_TQ_EVENT] = tq;
    end
  endfunction

  always @(posedge clk) begin : queues
    integer line;
    reg [2:0] write;
    reg [3:0] count;
    if (hole_push) hole_reg[hole_wr_reg] <= hole_entry;
    if (rst) begin
      hole_wr_reg <= 2'd0;
      hole_rd_reg <= 2'd0;
      hole_count_reg <= 3'd0;
    end else begin
      hole_wr_reg <= hole_wr_reg + {1'b0, hole_push};
      hole_rd_reg <= hole_rd_reg + {1'b0, hole_pop};
      hole_count_reg <= hole_count_reg + {2'd0, hole_push} - {2'd0, hole_pop};
    end

    write = drop_wr_reg;
    count = drop_count_reg;
    for (line = 0; line < 3; line = line + 1) begin
      if (drop_valid[line] && count < DROPS[3:0]) begin
        drop_reg[write] <= {
          line[1:0],
          drop_first[line*64+:64],
          drop_count[line*CNT_W+:CNT_W],
          drop_tq[line*TQ_W+:TQ_W]
        };
        write = write + 1'b1;
        count = count + 1'b1;
      end
    end
    if (rst) begin
      drop_wr_reg <= 3'd0;
      drop_rd_reg <= 3'd0;
      drop_count_reg <= 4'd0;
    end else begin
      drop_wr_reg <= write;
      drop_rd_reg <= drop_rd_reg + {2'd0, drop_pop};
      drop_count_reg <= count - {3'd0, drop_pop};
    end
  end

  always @(posedge clk) begin : format
    reg [DROP_W-1:0] drop;
    reg [1:0] line;
    m_rec_valid <= 1'b0;
    cnt_gap <= 1'b0;
    cnt_lost <= 1'b0;
    if (rst) begin
      step_reg <= 2'd0;
    end else begin
      case (step_reg)
        2'd0: begin
          if (hole_pop) begin
            work_reg <= hole_reg[hole_rd_reg];
            step_reg <= 2'd1;
          end
        end
        2'd1: begin
          low_reg  <= {1'b0, work_first[K_W-1:0]} + {1'b0, work_span} - 1'b1;
          step_reg <= 2'd2;
        end
        2'd2: begin
          if (work_gap) begin
            m_rec_valid <= 1'b1;
            m_rec_ring <= `ATK_RING_GAP;
            m_rec_data <= sequence_record(`ATK_RK_GAP, 3'd0, work_line, work_first, work_last, work_tq);
            cnt_gap <= 1'b1;
          end
          step_reg <= work_lost ? 2'd3 : 2'd0;
        end
        default: begin
          m_rec_valid <= 1'b1;
          m_rec_ring <= `ATK_RING_GAP;
          m_rec_data <= sequence_record(`ATK_RK_LOST, work_reason, work_line, work_first, work_last, work_tq);
          cnt_lost <= 1'b1;
          step_reg <= 2'd0;
        end
      endcase
      if (drop_pop) begin
        drop = drop_reg[drop_rd_reg];
        line = drop[DROP_W-1-:2];
        m_rec_valid <= 1'b1;
        m_rec_ring <= `ATK_RING_OVERFLOW;
        m_rec_data <= {`ATK_REC_W{1'b0}};
        m_rec_data[`ATK_REC_KIND] <= `ATK_RK_REORDER;
        m_rec_data[`ATK_REC_FEED] <= FEED[7:0];
        m_rec_data[`ATK_REC_FEED2] <= {6'd0, line};
        m_rec_data[`ATK_REC_PORT] <= {5'd0, line_ports[line*`ATK_PORT_W+:`ATK_PORT_W]};
        m_rec_data[`ATK_REC_SEQ_FIRST] <= drop[DROP_W-3-:64];
        m_rec_data[143:128] <= drop[CNT_W+TQ_W-1:TQ_W];
        m_rec_data[`ATK_REC_TQ_EVENT] <= drop[TQ_W-1:0];
      end
    end
  end

endmodule
