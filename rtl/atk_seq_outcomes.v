// Packet outcomes of one feed: releases in stream order and packets freed without a run.
`include "atk_defs.vh"

module atk_seq_outcomes (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     release_valid,
    input  wire [    `ATK_PO_W-1:0] release_data,
    output wire                     release_room,
    input  wire [              2:0] free_valid,
    input  wire [3*`ATK_CELL_W-1:0] free_cell,
    input  wire [              2:0] free_trunc,
    input  wire [              2:0] free_held,
    output reg                      m_po_valid,
    input  wire                     m_po_ready,
    output reg  [    `ATK_PO_W-1:0] m_po_data,
    output wire                     release_left    // a release or pass not yet taken
);

  localparam integer LINES = 3;
  localparam integer DEPTH = 4;
  localparam integer CELL_W = `ATK_CELL_W;

  // QUEUES
  // Queue 0 takes the releases, queues 1 to 3 the lines' freed packets. The
  // release step asks for room a cycle ahead, so it keeps one place spare.
  reg [`ATK_PO_W-1:0] data_reg[0:(LINES+1)*DEPTH-1];
  reg [1:0] wr_reg[0:LINES];
  reg [1:0] rd_reg[0:LINES];
  reg [2:0] count_reg[0:LINES];

  assign release_room = count_reg[0] <= 3'd1;

  reg [LINES:0] push;
  reg [`ATK_PO_W-1:0] push_data[0:LINES];

  always @(*) begin : pushes
    integer line;
    push[0] = release_valid;
    push_data[0] = release_data;
    for (line = 0; line < LINES; line = line + 1) begin
      push[line+1] = free_valid[line];
      push_data[line+1] = {`ATK_PO_W{1'b0}};
      push_data[line+1][`ATK_PO_CELL] = free_cell[line*CELL_W+:CELL_W];
      push_data[line+1][`ATK_PO_RECOVERED] = line == LINES - 1;
      push_data[line+1][`ATK_PO_HELD] = free_held[line];
      push_data[line+1][`ATK_PO_LINE] = line[1:0];
      push_data[line+1][`ATK_PO_TRUNC] = free_trunc[line];
    end
  end

  // SELECT
  // Releases go first, then the lines in turn.
  wire out_free = !m_po_valid || m_po_ready;
  reg [1:0] turn_reg;
  reg pop_valid;
  reg [1:0] pop_queue;

  always @(*) begin : select
    integer step;
    reg [2:0] turn;
    reg [1:0] queue;
    pop_valid = 1'b0;
    pop_queue = 2'd0;
    queue = 2'd0;
    turn = 3'd0;
    if (out_free) begin
      if (count_reg[0] != 3'd0) begin
        pop_valid = 1'b1;
      end else begin
        for (step = LINES - 1; step >= 0; step = step - 1) begin
          // Sum in three bits, because a two-bit sum wraps past line B's queue.
          turn = {1'b0, turn_reg} + step[2:0];
          if (turn >= 3'd3) turn = turn - 3'd3;
          queue = turn[1:0] + 2'd1;
          if (count_reg[queue] != 3'd0) begin
            pop_valid = 1'b1;
            pop_queue = queue;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : queues
    integer queue;
    for (queue = 0; queue <= LINES; queue = queue + 1) begin
      if (push[queue]) data_reg[queue*DEPTH+{30'd0, wr_reg[queue]}] <= push_data[queue];
      if (rst) begin
        wr_reg[queue] <= 2'd0;
        rd_reg[queue] <= 2'd0;
        count_reg[queue] <= 3'd0;
      end else begin
        wr_reg[queue] <= wr_reg[queue] + {1'b0, push[queue]};
        rd_reg[queue] <= rd_reg[queue] + {1'b0, pop_valid && pop_queue == queue[1:0]};
        count_reg[queue] <= count_reg[queue] + {2'd0, push[queue]} - {2'd0, pop_valid && pop_queue == queue[1:0]};
      end
    end
    if (rst) begin
      m_po_valid <= 1'b0;
      turn_reg   <= 2'd0;
    end else if (out_free) begin
      m_po_valid <= pop_valid;
      if (pop_valid && pop_queue != 2'd0) turn_reg <= (turn_reg == 2'd2) ? 2'd0 : turn_reg + 1'b1;
    end
    if (pop_valid) m_po_data <= data_reg[{30'd0, pop_queue}*DEPTH+{30'd0, rd_reg[pop_queue]}];
  end

  // RELEASES NOT YET TAKEN
  reg out_release_reg;  // m_po holds a release or pass

  always @(posedge clk) begin
    if (rst) out_release_reg <= 1'b0;
    else if (out_free) out_release_reg <= pop_valid && pop_queue == 2'd0;
  end

  assign release_left = count_reg[0] != 3'd0 || m_po_valid && out_release_reg;

endmodule
