// Packet outcomes of one feed: releases and passes in stream order, and packets ended without an entry.
`include "atk_seq_defs.vh"

module atk_seq_outcomes #(
    parameter integer RELEASE_DEPTH = 4,
    parameter integer LINE_DEPTH    = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    // releases and passes from the release step
    input  wire                     release_valid,
    input  wire [    `ATK_PO_W-1:0] release_data,
    input  wire [              1:0] release_pending,  // actions of the step whose outcomes are on their way
    output wire                     release_room,     // the step may act in this cycle
    // count-0 outcome at a packet's END, one a cycle
    input  wire                     free_valid,
    input  wire [   `ATK_SQF_W-1:0] free_data,
    output reg                      m_po_valid,
    input  wire                     m_po_ready,
    output reg  [    `ATK_PO_W-1:0] m_po_data,
    output wire                     release_left    // a release or pass not yet taken
);

  localparam integer LINES = 3;
  localparam integer PO_W = `ATK_PO_W;
  localparam integer RELEASE_CW = $clog2(RELEASE_DEPTH + 1);
  localparam [RELEASE_CW-1:0] RELEASE_LIMIT = RELEASE_DEPTH[RELEASE_CW-1:0];

  wire out_free = !m_po_valid || m_po_ready;

  // RELEASE QUEUE
  // The step decides two cycles before its outcome is pushed, so the
  // outcomes on their way count against the room.
  wire release_head_valid;
  wire [PO_W-1:0] release_head;
  wire [RELEASE_CW-1:0] release_count;
  wire release_pop;

  assign release_room = release_count + {{(RELEASE_CW - 1) {1'b0}}, release_pending[0]} +
      {{(RELEASE_CW - 1) {1'b0}}, release_pending[1]} < RELEASE_LIMIT;

  // verilator lint_off PINCONNECTEMPTY
  // The release step pushes only with room, so s_ready is not needed.
  atk_fifo #(
      .WIDTH(PO_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(release_valid),
      .s_ready(),
      .s_data (release_data),
      .m_valid(release_head_valid),
      .m_ready(release_pop),
      .m_data (release_head),
      .count  (release_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // LINE QUEUES
  // An END never waits. The engine decides one END a cycle and a line ends
  // at most one packet every eight cycles, and each queue is served at least
  // every fourth cycle while the buffer takes outcomes, so none fills.
  wire [LINES-1:0] line_head_valid;
  wire [LINES*PO_W-1:0] line_head;
  wire [LINES-1:0] line_pop;

  genvar gline;
  generate
    for (gline = 0; gline < LINES; gline = gline + 1) begin : g_line
      reg [PO_W-1:0] outcome;

      always @(*) begin
        outcome = {PO_W{1'b0}};
        outcome[`ATK_PO_CELL] = free_data[`ATK_SQF_CELL];
        outcome[`ATK_PO_RECOVERED] = gline == `ATK_LINE_R;
        outcome[`ATK_PO_HELD] = free_data[`ATK_SQF_HELD];
        outcome[`ATK_PO_LINE] = gline[`ATK_LINE_W-1:0];
        outcome[`ATK_PO_TRUNC] = free_data[`ATK_SQF_TRUNC];
      end

      // verilator lint_off PINCONNECTEMPTY
      // The queue never fills, which the bound checker tests.
      atk_fifo #(
          .WIDTH(PO_W),
          .DEPTH(LINE_DEPTH)
      ) u_line_queue (
          .clk    (clk),
          .rst    (rst),
          .s_valid(free_valid && free_data[`ATK_SQF_LINE] == gline),
          .s_ready(),
          .s_data (outcome),
          .m_valid(line_head_valid[gline]),
          .m_ready(line_pop[gline]),
          .m_data (line_head[gline*PO_W+:PO_W]),
          .count  ()
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  endgenerate

  // SELECT
  // The release queue and the lines in turn, one outcome a cycle.
  localparam integer QUEUES = LINES + 1;
  localparam integer QUEUE_W = $clog2(QUEUES);

  wire [QUEUES-1:0] head_valid = {line_head_valid, release_head_valid};
  reg [QUEUE_W-1:0] turn_reg;
  reg pick_valid;
  reg [QUEUE_W-1:0] pick;

  reg [PO_W-1:0] pick_data;

  always @(*) begin : select
    integer step;
    integer line;
    reg [QUEUE_W-1:0] queue;
    pick_valid = 1'b0;
    pick = {QUEUE_W{1'b0}};
    for (step = QUEUES - 1; step >= 0; step = step - 1) begin
      queue = turn_reg + step[QUEUE_W-1:0];
      if (head_valid[queue]) begin
        pick_valid = 1'b1;
        pick = queue;
      end
    end
    pick_data = release_head;
    for (line = 0; line < LINES; line = line + 1) begin
      if (pick == line[QUEUE_W-1:0] + 1'b1) pick_data = line_head[line*PO_W+:PO_W];
    end
  end

  assign release_pop = out_free && pick_valid && pick == {QUEUE_W{1'b0}};

  generate
    for (gline = 0; gline < LINES; gline = gline + 1) begin : g_pop
      assign line_pop[gline] = out_free && pick_valid && pick == gline[QUEUE_W-1:0] + 1'b1;
    end
  endgenerate

  // OUTPUT
  reg out_release_reg;  // m_po holds a release or pass

  always @(posedge clk) begin
    if (rst) begin
      m_po_valid <= 1'b0;
      out_release_reg <= 1'b0;
      turn_reg <= {QUEUE_W{1'b0}};
    end else if (out_free) begin
      m_po_valid <= pick_valid;
      out_release_reg <= pick_valid && pick == {QUEUE_W{1'b0}};
      if (pick_valid) turn_reg <= pick + 1'b1;
    end
    if (out_free) m_po_data <= pick_data;
  end

  assign release_left = release_head_valid || m_po_valid && out_release_reg;

endmodule
