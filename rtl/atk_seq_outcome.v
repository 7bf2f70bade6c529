// Packet outcomes of one feed, in the order their packets first delivered.
`include "atk_defs.vh"

module atk_seq_outcome (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     win_valid,
    input  wire [              1:0] win_line,
    input  wire [ `ATK_CNT16_W-1:0] win_index,
    input  wire                     hole,
    input  wire                     lost_take,
    input  wire [              2:0] pkt_start,
    input  wire [              2:0] pkt_end,
    input  wire [              2:0] pkt_trunc,
    input  wire [              2:0] line_open,
    input  wire [3*`ATK_CELL_W-1:0] pkt_cell,
    // release or pass of the held head
    input  wire                     rel_valid,
    // Releases share one queue, so their line is not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [              1:0] rel_line,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [    `ATK_PO_W-1:0] rel_data,
    output reg  [              2:0] line_room,      // the release queue can take a release
    output reg  [              2:0] line_ticketed,  // low, a release no longer waits for the line
    output reg                      win_first,
    output reg                      late_recovery,
    output wire                     m_po_valid,
    input  wire                     m_po_ready,
    output wire [    `ATK_PO_W-1:0] m_po_data
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TICKET_W = 5;
  localparam integer OQ_DEPTH = 4;
  localparam integer OQ_W = TICKET_W + `ATK_PO_W;

  // Outcomes leave in the order their packets first delivered. A packet takes
  // a ticket at its first delivery, or at its end when it delivered nothing,
  // and the line queues hand out tickets in turn. Releases and passes of the
  // held head take a ticket when they are made and wait in a queue of their
  // own, so a release never stands in a line queue ahead of the outcome of
  // that line's open packet, whose ticket is older.
  reg [CNT_W-1:0] po_first_reg[0:LINES-1];
  reg [CNT_W-1:0] po_count_reg[0:LINES-1];
  reg po_gap_reg[0:LINES-1];
  reg po_ticketed_reg[0:LINES-1];
  reg [TICKET_W-1:0] po_ticket_reg[0:LINES-1];
  reg gap_pending_reg;
  reg [TICKET_W-1:0] next_ticket_reg;
  reg [TICKET_W-1:0] emit_ticket_reg;
  reg [OQ_W-1:0] oq_data_reg[0:LINES*OQ_DEPTH-1];
  reg [1:0] oq_wr_reg[0:LINES-1];
  reg [1:0] oq_rd_reg[0:LINES-1];
  reg [2:0] oq_count_reg[0:LINES-1];
  reg [OQ_W-1:0] rq_data_reg[0:OQ_DEPTH-1];
  reg [1:0] rq_wr_reg;
  reg [1:0] rq_rd_reg;
  reg [2:0] rq_count_reg;
  reg po_valid_reg;
  reg [`ATK_PO_W-1:0] po_data_reg;

  reg [TICKET_W-1:0] ticket_next;
  reg oq_push[0:LINES-1];
  reg [OQ_W-1:0] oq_push_data[0:LINES-1];
  reg oq_pop[0:LINES-1];
  reg rq_push;
  reg [OQ_W-1:0] rq_push_data;
  reg rq_pop;
  reg emit_release;
  reg emit_valid;
  reg [1:0] emit_line;
  reg gap_pending_next;
  reg po_load;

  // The release step reads these, so they come from a block of their own.
  always @(*) begin : room
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      line_room[i] = rq_count_reg < OQ_DEPTH[2:0];
      line_ticketed[i] = 1'b0;
    end
  end

  always @(*) begin : outcomes
    integer i;
    reg [`ATK_PO_W-1:0] outcome;
    reg [TICKET_W-1:0] ticket;
    outcome = {`ATK_PO_W{1'b0}};
    ticket = {TICKET_W{1'b0}};
    po_load = !po_valid_reg || m_po_ready;
    ticket_next = next_ticket_reg;
    gap_pending_next = gap_pending_reg;
    late_recovery = 1'b0;
    win_first = win_valid && !po_ticketed_reg[win_line];
    if (lost_take) gap_pending_next = 1'b1;
    if (win_valid) gap_pending_next = 1'b0;
    if (win_valid && !po_ticketed_reg[win_line]) ticket_next = ticket_next + 1'b1;

    // a line never ends a packet in the cycle it delivers
    for (i = 0; i < LINES; i = i + 1) begin
      oq_push[i] = 1'b0;
      oq_push_data[i] = {OQ_W{1'b0}};
      if (pkt_end[i] && line_open[i]) begin
        outcome = {`ATK_PO_W{1'b0}};
        outcome[`ATK_PO_CELL] = pkt_cell[i*`ATK_CELL_W+:`ATK_CELL_W];
        outcome[`ATK_PO_FIRST] = po_first_reg[i];
        outcome[`ATK_PO_COUNT] = po_count_reg[i];
        outcome[`ATK_PO_GAP] = po_gap_reg[i];
        outcome[`ATK_PO_RECOVERED] = (i == LINES - 1);
        outcome[`ATK_PO_LINE] = i[1:0];
        outcome[`ATK_PO_TRUNC] = pkt_trunc[i];
        ticket = po_ticket_reg[i];
        if (!po_ticketed_reg[i]) begin
          ticket = ticket_next;
          ticket_next = ticket_next + 1'b1;
        end
        if (i == LINES - 1 && po_count_reg[i] == 0) late_recovery = 1'b1;
        oq_push[i] = 1'b1;
        oq_push_data[i] = {ticket, outcome};
      end
    end

    // the release step comes after the ends of the cycle
    rq_push = 1'b0;
    rq_push_data = {OQ_W{1'b0}};
    if (rel_valid) begin
      outcome = rel_data;
      outcome[`ATK_PO_GAP] = gap_pending_reg || lost_take;
      if (rel_data[`ATK_PO_COUNT] != {CNT_W{1'b0}}) gap_pending_next = 1'b0;
      rq_push = 1'b1;
      rq_push_data = {ticket_next, outcome};
      ticket_next = ticket_next + 1'b1;
    end

    emit_valid = 1'b0;
    emit_line = 2'd0;
    emit_release = 1'b0;
    rq_pop = 1'b0;
    if (rq_count_reg != 3'd0 && rq_data_reg[rq_rd_reg][OQ_W-1:`ATK_PO_W] == emit_ticket_reg) begin
      emit_valid   = 1'b1;
      emit_release = 1'b1;
    end
    for (i = 0; i < LINES; i = i + 1) begin
      oq_pop[i] = 1'b0;
      if (!emit_valid && oq_count_reg[i] != 3'd0
          && oq_data_reg[i*OQ_DEPTH+{30'd0, oq_rd_reg[i]}][OQ_W-1:`ATK_PO_W] == emit_ticket_reg) begin
        emit_valid = 1'b1;
        emit_line  = i[1:0];
      end
    end
    if (emit_valid && po_load && emit_release) rq_pop = 1'b1;
    else if (emit_valid && po_load) oq_pop[emit_line] = 1'b1;
  end

  always @(posedge clk) begin : outcome_state
    integer i;
    if (rst) begin
      next_ticket_reg <= {TICKET_W{1'b0}};
      emit_ticket_reg <= {TICKET_W{1'b0}};
      gap_pending_reg <= 1'b0;
      po_valid_reg <= 1'b0;
      rq_wr_reg <= 2'd0;
      rq_rd_reg <= 2'd0;
      rq_count_reg <= 3'd0;
      for (i = 0; i < LINES; i = i + 1) begin
        po_ticketed_reg[i] <= 1'b0;
        po_count_reg[i] <= {CNT_W{1'b0}};
        po_first_reg[i] <= {CNT_W{1'b0}};
        po_gap_reg[i] <= 1'b0;
        po_ticket_reg[i] <= {TICKET_W{1'b0}};
        oq_wr_reg[i] <= 2'd0;
        oq_rd_reg[i] <= 2'd0;
        oq_count_reg[i] <= 3'd0;
      end
    end else begin
      next_ticket_reg <= ticket_next;
      gap_pending_reg <= gap_pending_next;
      for (i = 0; i < LINES; i = i + 1) begin
        if (pkt_start[i] || pkt_end[i]) begin
          po_ticketed_reg[i] <= 1'b0;
          po_count_reg[i] <= {CNT_W{1'b0}};
          po_first_reg[i] <= {CNT_W{1'b0}};
          po_gap_reg[i] <= 1'b0;
        end else if (win_valid && {30'd0, win_line} == i) begin
          if (!po_ticketed_reg[i]) begin
            po_ticketed_reg[i] <= 1'b1;
            po_ticket_reg[i] <= next_ticket_reg;
            po_first_reg[i] <= win_index;
          end
          po_count_reg[i] <= po_count_reg[i] + 1'b1;
          if (hole || gap_pending_reg) po_gap_reg[i] <= 1'b1;
        end
        if (oq_push[i]) oq_wr_reg[i] <= oq_wr_reg[i] + 1'b1;
        if (oq_pop[i]) oq_rd_reg[i] <= oq_rd_reg[i] + 1'b1;
        oq_count_reg[i] <= oq_count_reg[i] + {2'd0, oq_push[i]} - {2'd0, oq_pop[i]};
      end
      if (rq_push) rq_wr_reg <= rq_wr_reg + 1'b1;
      if (rq_pop) rq_rd_reg <= rq_rd_reg + 1'b1;
      rq_count_reg <= rq_count_reg + {2'd0, rq_push} - {2'd0, rq_pop};
      if (po_load) begin
        po_valid_reg <= emit_valid;
        if (emit_valid) emit_ticket_reg <= emit_ticket_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : outcome_data
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (oq_push[i]) oq_data_reg[i*OQ_DEPTH+{30'd0, oq_wr_reg[i]}] <= oq_push_data[i];
    end
    if (rq_push) rq_data_reg[rq_wr_reg] <= rq_push_data;
    if (po_load && emit_release) begin
      po_data_reg <= rq_data_reg[rq_rd_reg][`ATK_PO_W-1:0];
    end else if (po_load && emit_valid) begin
      po_data_reg <= oq_data_reg[{30'd0, emit_line}*OQ_DEPTH+{30'd0, oq_rd_reg[emit_line]}][`ATK_PO_W-1:0];
    end
  end

  assign m_po_valid = po_valid_reg;
  assign m_po_data  = po_data_reg;

endmodule
