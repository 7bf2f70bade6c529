// Queue manager beside its copy with rs_cell_reg reset to ones.
`include "atk_defs.vh"

module M12_miter #(
    parameter integer NUM_PORTS = 2,
    parameter integer NUM_FEEDS = 2,
    parameter integer NUM_CELLS = 16
) (
    input wire                                  clk,
    input wire                                  rst,
    input wire [                 NUM_FEEDS-1:0] s_po_valid,
    input wire [       NUM_FEEDS*`ATK_PO_W-1:0] s_po_data,
    input wire [                 NUM_PORTS-1:0] s_abandon_valid,
    input wire [NUM_PORTS*$clog2(NUM_CELLS)-1:0] s_abandon_cell,
    input wire [     NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed,
    input wire [       NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    input wire                                  done_valid,
    input wire [           $clog2(NUM_CELLS)-1:0] done_cell,
    input wire [               `ATK_FEED_W-1:0] done_feed,
    input wire                                  done_trunc,
    input wire [                           8:0] done_cells,
    input wire                                  size_wr_en,
    input wire [           $clog2(NUM_CELLS)-1:0] size_wr_cell,
    input wire [                           8:0] size_wr_cells,
    input wire [                 NUM_PORTS-1:0] pop_req,
    input wire [     NUM_PORTS*`ATK_FEED_W-1:0] pop_feed,
    input wire [                 NUM_PORTS-1:0] pop_discard
);

  // Outputs compared in every cycle, then the response compared while it is valid.
  localparam integer OUT_W = 2 * NUM_FEEDS + NUM_PORTS + NUM_FEEDS * 12 + NUM_FEEDS + NUM_PORTS +
      NUM_FEEDS + NUM_PORTS + `ATK_FEED_W;
  localparam integer RSP_W = `ATK_PO_W + 1;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] fault_out;
  wire [RSP_W-1:0] gold_rsp;
  wire [RSP_W-1:0] fault_rsp;
  wire [NUM_PORTS-1:0] gold_rsp_valid;
  wire [NUM_PORTS-1:0] fault_rsp_valid;

  localparam integer O_GRANT = NUM_FEEDS;
  localparam integer O_ZERO = O_GRANT + NUM_PORTS;
  localparam integer O_DISCARD = O_ZERO + NUM_FEEDS;
  localparam integer O_BACKLOG = O_DISCARD + NUM_PORTS;
  localparam integer O_ABANDONED = O_BACKLOG + NUM_FEEDS * 12;
  localparam integer O_HEAD = O_ABANDONED + NUM_FEEDS;
  localparam integer O_FEED = O_HEAD + NUM_FEEDS;

  atk_buf_queue #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_FEEDS(NUM_FEEDS),
      .NUM_CELLS(NUM_CELLS)
  ) gold (
      .clk            (clk),
      .rst            (rst),
      .s_po_valid     (s_po_valid),
      .s_po_ready     (gold_out[0+:NUM_FEEDS]),
      .s_po_data      (s_po_data),
      .s_abandon_valid(s_abandon_valid),
      .s_abandon_cell (s_abandon_cell),
      .s_abandon_feed (s_abandon_feed),
      .cfg_feed       (cfg_feed),
      .done_valid     (done_valid),
      .done_cell      (done_cell),
      .done_feed      (done_feed),
      .done_trunc     (done_trunc),
      .done_cells     (done_cells),
      .size_wr_en     (size_wr_en),
      .size_wr_cell   (size_wr_cell),
      .size_wr_cells  (size_wr_cells),
      .pop_req        (pop_req),
      .pop_feed       (pop_feed),
      .pop_discard    (pop_discard),
      .pop_grant      (gold_out[O_GRANT+:NUM_PORTS]),
      .pop_rsp_valid  (gold_rsp_valid),
      .pop_rsp_data   (gold_rsp[0+:`ATK_PO_W]),
      .pop_rsp_trunc  (gold_rsp[`ATK_PO_W]),
      .pop_rsp_feed   (gold_out[O_FEED+:`ATK_FEED_W]),
      .head_ready     (gold_out[O_HEAD+:NUM_FEEDS]),
      .head_zero      (gold_out[O_ZERO+:NUM_FEEDS]),
      .discard_ready  (gold_out[O_DISCARD+:NUM_PORTS]),
      .backlog        (gold_out[O_BACKLOG+:NUM_FEEDS*12]),
      .abandoned      (gold_out[O_ABANDONED+:NUM_FEEDS])
  );

  atk_buf_queue_fault #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_FEEDS(NUM_FEEDS),
      .NUM_CELLS(NUM_CELLS)
  ) fault (
      .clk            (clk),
      .rst            (rst),
      .s_po_valid     (s_po_valid),
      .s_po_ready     (fault_out[0+:NUM_FEEDS]),
      .s_po_data      (s_po_data),
      .s_abandon_valid(s_abandon_valid),
      .s_abandon_cell (s_abandon_cell),
      .s_abandon_feed (s_abandon_feed),
      .cfg_feed       (cfg_feed),
      .done_valid     (done_valid),
      .done_cell      (done_cell),
      .done_feed      (done_feed),
      .done_trunc     (done_trunc),
      .done_cells     (done_cells),
      .size_wr_en     (size_wr_en),
      .size_wr_cell   (size_wr_cell),
      .size_wr_cells  (size_wr_cells),
      .pop_req        (pop_req),
      .pop_feed       (pop_feed),
      .pop_discard    (pop_discard),
      .pop_grant      (fault_out[O_GRANT+:NUM_PORTS]),
      .pop_rsp_valid  (fault_rsp_valid),
      .pop_rsp_data   (fault_rsp[0+:`ATK_PO_W]),
      .pop_rsp_trunc  (fault_rsp[`ATK_PO_W]),
      .pop_rsp_feed   (fault_out[O_FEED+:`ATK_FEED_W]),
      .head_ready     (fault_out[O_HEAD+:NUM_FEEDS]),
      .head_zero      (fault_out[O_ZERO+:NUM_FEEDS]),
      .discard_ready  (fault_out[O_DISCARD+:NUM_PORTS]),
      .backlog        (fault_out[O_BACKLOG+:NUM_FEEDS*12]),
      .abandoned      (fault_out[O_ABANDONED+:NUM_FEEDS])
  );

  // RESET AND COMPARE
  // verilator lint_off PROCASSINIT
  reg started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
    if (started) begin
      assert (gold_out == fault_out);
      assert (gold_rsp_valid == fault_rsp_valid);
      if (gold_rsp_valid != {NUM_PORTS{1'b0}}) assert (gold_rsp == fault_rsp);
    end
  end

endmodule
