// Cell ownership properties of the packet buffer, in the form the prover takes.
`include "atk_defs.vh"

module atk_pkt_buffer_props #(
    parameter integer NUM_PORTS = 2,
    parameter integer NUM_CELLS = 16
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 init_done,
    input wire [                NUM_PORTS-1:0] m_admr_valid,
    input wire [                NUM_PORTS-1:0] m_admr_ok,
    input wire [    NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell,
    input wire [                NUM_PORTS-1:0] alloc_grant,
    input wire [        $clog2(NUM_CELLS)-1:0] alloc_cell,
    input wire [                NUM_PORTS-1:0] free_valid,
    input wire [                NUM_PORTS-1:0] free_ready,
    input wire [NUM_PORTS*$clog2(NUM_CELLS)-1:0] free_cell,
    input wire [                         11:0] free_count
);

  localparam integer CELL_AW = $clog2(NUM_CELLS);

  reg [NUM_CELLS-1:0] owned;
  reg [NUM_CELLS-1:0] owned_next;
  reg                 twice;
  reg                 unowned;
  reg [         11:0] held;
  integer p;
  integer c;

  // OWNERSHIP
  always @* begin
    owned_next = owned;
    twice      = 1'b0;
    unowned    = 1'b0;
    held       = 12'd0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (m_admr_valid[p] && m_admr_ok[p]) begin
        twice = twice | owned_next[m_admr_cell[p*`ATK_CELL_W+:CELL_AW]];
        owned_next[m_admr_cell[p*`ATK_CELL_W+:CELL_AW]] = 1'b1;
        held = held + 12'd1;
      end
      if (alloc_grant[p]) begin
        twice = twice | owned_next[alloc_cell];
        owned_next[alloc_cell] = 1'b1;
      end
    end
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (free_valid[p] && free_ready[p]) begin
        unowned = unowned | ~owned_next[free_cell[p*CELL_AW+:CELL_AW]];
        owned_next[free_cell[p*CELL_AW+:CELL_AW]] = 1'b0;
      end
    end
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      held = held + {11'd0, owned[c]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owned <= {NUM_CELLS{1'b0}};
    end else begin
      owned <= owned_next;
    end
  end

  // A cell is never handed out while owned and never returned unless owned, and
  // free and owned cells always add up to the whole buffer.
  always @(posedge clk) begin
    if (!rst) begin
      a_never_twice : assert (!twice);
      a_never_unowned : assert (!unowned);
      a_conserved : assert (!init_done || free_count + held == NUM_CELLS);
    end
  end

endmodule

bind atk_pkt_buffer atk_pkt_buffer_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_props (
    .*
);
