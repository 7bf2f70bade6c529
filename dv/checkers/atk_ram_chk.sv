// verilator lint_off DECLFILENAME  // both RAM wrapper checkers live in this one file
module atk_ram_1r1w_chk #(
    parameter integer DEPTH = 256
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // The wrapper has no reset, and its owner's pointers hold random values until the
  // first reset edge, so the range checks start on the second edge.
  logic [1:0] edges = 2'b00;
  always @(posedge clk) edges <= {edges[0], 1'b1};

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!edges[1]) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("atk_ram_1r1w_chk: write address %0d outside depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!edges[1]) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("atk_ram_1r1w_chk: read address %0d outside depth %0d", rd_addr, DEPTH);

endmodule

module atk_ram_1rw_chk #(
    parameter integer DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  logic [1:0] edges = 2'b00;
  always @(posedge clk) edges <= {edges[0], 1'b1};

  a_addr_range :
  assert property (@(posedge clk) disable iff (!edges[1]) en |-> 32'(addr) < DEPTH)
  else $error("atk_ram_1rw_chk: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind atk_ram_1r1w atk_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_atk_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind atk_ram_1rw atk_ram_1rw_chk #(
    .DEPTH(DEPTH)
) u_atk_ram_1rw_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
