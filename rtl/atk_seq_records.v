// Gap, lost and reorder-drop records of one feed.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_records #(
    parameter integer FEED = 0
) (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire [                   3*`ATK_PORT_W-1:0] line_ports,
    // expected number of each context, as a key and in full
    input  wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] expected_key,
    input  wire [    `ATK_SEQ_CONTEXTS*`ATK_SEQ_W-1:0] expected_full,
    // holes
    input  wire                                        hole_valid,
    input  wire [                     `ATK_SQLH_W-1:0] hole_data,
    output wire [                `ATK_SEQ_HOLES_W-1:0] hole_count,      // waiting, the one in format excluded
    // reorder drops from the decision bus
    input  wire                                        decision_valid,
    input  wire [                      `ATK_SQD_W-1:0] decision_data,
    input  wire [                      `ATK_SQS_W-1:0] decision_start,
    output reg                                         m_rec_valid,
    input  wire                                        m_rec_ready,
    output reg  [                     `ATK_RING_W-1:0] m_rec_ring,
    output reg  [                      `ATK_REC_W-1:0] m_rec_data,
    output reg                                         m_rec_drop,      // a reorder drop found its queue full
    output reg                                         cnt_gap,
    output reg                                         cnt_lost
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer SEQ_W = `ATK_SEQ_W;
  localparam integer HIGH_W = SEQ_W - K_W;
  localparam integer HOLES = `ATK_SEQ_HOLES;
  localparam integer HOLE_W = `ATK_SQLH_W;
  localparam integer DROPS = 8;
  localparam integer DROP_W = 2 + SEQ_W + CNT_W + TQ_W;  // line, first, count, packet time

  // FORMAT STEPS
  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] OFFSET = 3'd1;
  localparam [2:0] FIRST_LOW = 3'd2;
  localparam [2:0] FIRST_HIGH = 3'd3;
  localparam [2:0] LAST_HIGH = 3'd4;
  localparam [2:0] GAP = 3'd5;
  localparam [2:0] LOST = 3'd6;

  // OUTPUT
  // The output register holds its record until it is taken, and both
  // queues and the format steps wait behind it.
  wire out_free = !m_rec_valid || m_rec_ready;

  // HOLE QUEUE
  // Each hole keeps the key and full number of its context's E as it was
  // pushed. A record that waits for the output can outlive its context's
  // flush, and the context may then open a new session with another base.
  reg [HOLE_W-1:0] hole_reg[0:HOLES-1];
  reg [K_W-1:0] hole_key_reg[0:HOLES-1];
  reg [SEQ_W-1:0] hole_full_reg[0:HOLES-1];
  reg [1:0] hole_write_reg;
  reg [1:0] hole_read_reg;
  reg [`ATK_SEQ_HOLES_W-1:0] hole_count_reg;
  reg [2:0] step_reg;

  wire hole_pop = step_reg == IDLE && hole_count_reg != {`ATK_SEQ_HOLES_W{1'b0}};

  assign hole_count = hole_count_reg;

  always @(posedge clk) begin : hole_queue
    if (hole_valid) begin
      hole_reg[hole_write_reg] <= hole_data;
      hole_key_reg[hole_write_reg] <= expected_key[hole_data[`ATK_SQLH_CTX]*K_W+:K_W];
      hole_full_reg[hole_write_reg] <= expected_full[hole_data[`ATK_SQLH_CTX]*SEQ_W+:SEQ_W];
    end
    if (rst) begin
      hole_write_reg <= 2'd0;
      hole_read_reg  <= 2'd0;
      hole_count_reg <= {`ATK_SEQ_HOLES_W{1'b0}};
    end else begin
      hole_write_reg <= hole_write_reg + {1'b0, hole_valid};
      hole_read_reg <= hole_read_reg + {1'b0, hole_pop};
      hole_count_reg <= hole_count_reg + {{(`ATK_SEQ_HOLES_W - 1) {1'b0}}, hole_valid} -
          {{(`ATK_SEQ_HOLES_W - 1) {1'b0}}, hole_pop};
    end
  end

  // DROP QUEUE
  // A reorder drop cannot wait for its start, so one that finds the queue
  // full is not recorded and is reported on m_rec_drop instead.
  reg [DROP_W-1:0] drop_reg[0:DROPS-1];
  reg [2:0] drop_write_reg;
  reg [2:0] drop_read_reg;
  reg [3:0] drop_count_reg;

  wire hole_sends = step_reg == GAP || step_reg == LOST;
  wire drop_pop = out_free && !hole_sends && drop_count_reg != 4'd0;
  wire drop_made = decision_valid && decision_data[`ATK_SQD_REORDER];
  wire drop_push = drop_made && (drop_count_reg != DROPS[3:0] || drop_pop);

  always @(posedge clk) begin : drop_queue
    if (drop_push)
      drop_reg[drop_write_reg] <= {
        decision_data[`ATK_SQD_LINE],
        decision_start[`ATK_SQS_FIRST],
        decision_start[`ATK_SQS_COUNT],
        decision_start[`ATK_SQS_PACKET_TQ]
      };
    if (rst) begin
      drop_write_reg <= 3'd0;
      drop_read_reg  <= 3'd0;
      drop_count_reg <= 4'd0;
      m_rec_drop <= 1'b0;
    end else begin
      m_rec_drop <= drop_made && !drop_push;
      drop_write_reg <= drop_write_reg + {2'd0, drop_push};
      drop_read_reg  <= drop_read_reg + {2'd0, drop_pop};
      drop_count_reg <= drop_count_reg + {3'd0, drop_push} - {3'd0, drop_pop};
    end
  end

  // HOLE IN FORMAT
  // The full numbers come from the E saved with the hole in steps of
  // at most 34 bits: the offset and span, the low half of the first number,
  // its high half with the low half of the last number, and the last's
  // high half. The offset is signed, because E may have skipped the lost
  // range before its record is made.
  // verilator lint_off UNUSEDSIGNAL
  reg [HOLE_W-1:0] work_reg;  // its context was taken at the push
  // verilator lint_on UNUSEDSIGNAL
  reg [K_W-1:0] work_key_reg;
  reg [SEQ_W-1:0] work_full_reg;
  reg [K_W-1:0] offset_reg;
  reg [K_W-1:0] span_reg;
  reg [SEQ_W-1:0] base_reg;
  reg [K_W:0] first_low_reg;
  reg [SEQ_W-1:0] first_reg;
  reg [K_W:0] last_low_reg;
  reg [SEQ_W-1:0] last_reg;

  wire [K_W-1:0] work_from = work_reg[`ATK_SQLH_FROM];
  wire [K_W-1:0] work_to = work_reg[`ATK_SQLH_TO];

  function automatic [`ATK_REC_W-1:0] sequence_record;
    input [7:0] kind;
    input [2:0] reason;
    input [1:0] line;
    input [SEQ_W-1:0] first;
    input [SEQ_W-1:0] last;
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

  always @(posedge clk) begin : format
    reg [DROP_W-1:0] drop;
    reg [1:0] line;
    cnt_gap <= 1'b0;
    cnt_lost <= 1'b0;
    if (rst) begin
      step_reg <= IDLE;
      m_rec_valid <= 1'b0;
    end else begin
      if (out_free) m_rec_valid <= 1'b0;
      case (step_reg)
        IDLE: begin
          if (hole_pop) begin
            work_reg <= hole_reg[hole_read_reg];
            work_key_reg <= hole_key_reg[hole_read_reg];
            work_full_reg <= hole_full_reg[hole_read_reg];
            step_reg <= OFFSET;
          end
        end
        OFFSET: begin
          offset_reg <= work_from - work_key_reg;
          span_reg   <= work_to - work_from;
          base_reg   <= work_full_reg;
          step_reg   <= FIRST_LOW;
        end
        FIRST_LOW: begin
          first_low_reg <= {1'b0, base_reg[K_W-1:0]} + {1'b0, offset_reg};
          step_reg <= FIRST_HIGH;
        end
        FIRST_HIGH: begin
          first_reg <= {
            base_reg[SEQ_W-1:K_W] + {{(HIGH_W - 1) {1'b0}}, first_low_reg[K_W]} + {HIGH_W{offset_reg[K_W-1]}},
            first_low_reg[K_W-1:0]
          };
          last_low_reg <= {1'b0, first_low_reg[K_W-1:0]} + {1'b0, span_reg};
          step_reg <= LAST_HIGH;
        end
        LAST_HIGH: begin
          last_reg <= {first_reg[SEQ_W-1:K_W] + {{(HIGH_W - 1) {1'b0}}, last_low_reg[K_W]}, last_low_reg[K_W-1:0]};
          step_reg <= work_reg[`ATK_SQLH_GAP] ? GAP : LOST;
        end
        GAP: if (out_free) begin
          m_rec_valid <= 1'b1;
          m_rec_ring <= `ATK_RING_GAP;
          m_rec_data <= sequence_record(
              `ATK_RK_GAP, 3'd0, work_reg[`ATK_SQLH_LINE], first_reg, last_reg, work_reg[`ATK_SQLH_TQ]
          );
          cnt_gap <= 1'b1;
          step_reg <= work_reg[`ATK_SQLH_LOST] ? LOST : IDLE;
        end
        default: if (out_free) begin
          m_rec_valid <= 1'b1;
          m_rec_ring <= `ATK_RING_GAP;
          m_rec_data <= sequence_record(
              `ATK_RK_LOST,
              work_reg[`ATK_SQLH_REASON],
              work_reg[`ATK_SQLH_LINE],
              first_reg,
              last_reg,
              work_reg[`ATK_SQLH_TQ]
          );
          cnt_lost <= 1'b1;
          step_reg <= IDLE;
        end
      endcase

      if (drop_pop) begin
        drop = drop_reg[drop_read_reg];
        line = drop[DROP_W-1-:2];
        m_rec_valid <= 1'b1;
        m_rec_ring <= `ATK_RING_OVERFLOW;
        m_rec_data <= {`ATK_REC_W{1'b0}};
        m_rec_data[`ATK_REC_KIND] <= `ATK_RK_REORDER;
        m_rec_data[`ATK_REC_FEED] <= FEED[7:0];
        m_rec_data[`ATK_REC_FEED2] <= {6'd0, line};
        m_rec_data[`ATK_REC_PORT] <= {5'd0, line_ports[line*`ATK_PORT_W+:`ATK_PORT_W]};
        m_rec_data[`ATK_REC_SEQ_FIRST] <= drop[DROP_W-3-:SEQ_W];
        m_rec_data[`ATK_REC_SEQ_LAST] <= {{(SEQ_W - CNT_W) {1'b0}}, drop[CNT_W+TQ_W-1:TQ_W]};
        m_rec_data[`ATK_REC_TQ_EVENT] <= drop[TQ_W-1:0];
      end
    end
  end

endmodule
