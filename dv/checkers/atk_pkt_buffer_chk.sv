// Bound checker of the packet buffer: cell ownership, handshakes and counts.
`include "atk_defs.vh"

module atk_pkt_buffer_chk #(
    parameter int NUM_PORTS = 8,
    parameter int DATA_W = 128,
    parameter int NUM_FEEDS = 32,
    parameter int NUM_CELLS = 1024
) (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic [NUM_PORTS-1:0] s_adm_valid,
    input logic [NUM_PORTS-1:0] s_adm_ready,
    input logic [NUM_PORTS*`ATK_FEED_W-1:0] s_adm_feed,
    input logic [NUM_PORTS*`ATK_CNT16_W-1:0] s_adm_bytes,
    input logic [NUM_PORTS-1:0] m_admr_valid,
    input logic [NUM_PORTS-1:0] m_admr_ok,
    input logic [NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell,
    input logic [NUM_PORTS-1:0] s_pl_valid,
    input logic [NUM_PORTS-1:0] s_pl_ready,
    input logic [NUM_PORTS-1:0] s_pl_last,
    input logic [NUM_PORTS*DATA_W-1:0] s_pl_data,
    input logic [NUM_FEEDS-1:0] s_po_valid,
    input logic [NUM_FEEDS-1:0] s_po_ready,
    input logic [NUM_FEEDS*DATA_W-1:0] m_axis_tdata,
    input logic [NUM_FEEDS*DATA_W/8-1:0] m_axis_tkeep,
    input logic [NUM_FEEDS-1:0] m_axis_tvalid,
    input logic [NUM_FEEDS-1:0] m_axis_tready,
    input logic [NUM_FEEDS-1:0] m_axis_tlast,
    input logic [NUM_FEEDS*64-1:0] m_axis_tuser,
    input logic [NUM_PORTS-1:0] alloc_grant,
    input logic [$clog2(NUM_CELLS)-1:0] alloc_cell,
    input logic [NUM_PORTS-1:0] free_valid,
    input logic [NUM_PORTS-1:0] free_ready,
    input logic [NUM_PORTS*$clog2(NUM_CELLS)-1:0] free_cell,
    input logic [11:0] free_count,
    input logic [11:0] avail_count,
    input logic [NUM_FEEDS-1:0] head_ready,
    input logic [NUM_PORTS-1:0] pop_req,
    input logic [NUM_PORTS*`ATK_FEED_W-1:0] pop_feed,
    input logic [NUM_PORTS-1:0] pop_grant,
    input logic snapshot,
    input logic [`ATK_CELLS_W-1:0] free_cells,
    input logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    input logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak
);

  localparam int CELL_AW = $clog2(NUM_CELLS);

  // CELL OWNERSHIP
  // Every cell handed out must be free, and every cell returned must be owned.
  logic [NUM_CELLS-1:0] owned;
  int owned_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= '0;
    end else begin
      automatic logic [NUM_CELLS-1:0] next = owned;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_admr_valid[p] && m_admr_ok[p]) begin
          automatic int c = int'(m_admr_cell[p*`ATK_CELL_W+:CELL_AW]);
          a_head_free :
          assert (!next[c])
          else $error("cell %0d admitted while owned", c);
          next[c] = 1'b1;
        end
        if (alloc_grant[p]) begin
          a_chain_free :
          assert (!next[alloc_cell])
          else $error("cell %0d chained while owned", alloc_cell);
          next[alloc_cell] = 1'b1;
        end
      end
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (free_valid[q] && free_ready[q]) begin
          automatic int c = int'(free_cell[q*CELL_AW+:CELL_AW]);
          a_free_owned :
          assert (next[c])
          else $error("cell %0d freed while not owned", c);
          next[c] = 1'b0;
        end
      end
      owned <= next;
    end
  end

  always_comb begin
    owned_count = 0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owned_count += int'(owned[c]);
    end
  end

  // Free cells and owned cells account for the whole buffer once the fill is
  // done. A head cell leaves the free list one cycle before its response, so
  // responses on the way are counted as owned.
  int answering;

  always_comb begin
    answering = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      answering += int'(m_admr_valid[p] & m_admr_ok[p]);
    end
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (rst)
      init_done |-> (int'(free_count) + owned_count + answering == NUM_CELLS));

  a_avail_bound :
  assert property (@(posedge clk) disable iff (rst) avail_count <= free_count);

  a_free_bound :
  assert property (@(posedge clk) disable iff (rst) free_count <= NUM_CELLS);

  // OCCUPANCY OUTPUTS
  // Every cell is either unreserved or counted by exactly one feed, from the
  // cycle after the fill on, because the outputs are registered once.
  localparam int CELLS_W = `ATK_CELLS_W;
  int cells_total;

  always_comb begin
    cells_total = int'(free_cells);
    for (int f = 0; f < NUM_FEEDS; f++) begin
      cells_total += int'(feed_cells[f*CELLS_W+:CELLS_W]);
    end
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst)
      init_done && $past(init_done) |-> cells_total == NUM_CELLS)
  else $error("free cells %0d and feed cells add up to %0d", free_cells, cells_total);

  a_free_cells_bound :
  assert property (@(posedge clk) disable iff (rst) int'(free_cells) <= NUM_CELLS);

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_peak
    logic [CELLS_W-1:0] cells;
    logic [CELLS_W-1:0] peak;
    assign cells = feed_cells[f*CELLS_W+:CELLS_W];
    assign peak = feed_cells_peak[f*CELLS_W+:CELLS_W];

    a_peak_floor :
    assert property (@(posedge clk) disable iff (rst) peak >= cells)
    else $error("feed %0d peak %0d below its %0d cells", f, peak, cells);

    a_peak_restart :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && $past(snapshot) |-> peak == cells)
    else $error("feed %0d peak %0d after a snapshot, %0d cells", f, peak, cells);

    a_peak_follows :
    assert property (@(posedge clk) disable iff (rst)
        !$past(rst) && !$past(snapshot) |->
        peak == (cells > $past(peak) ? cells : $past(peak)))
    else $error("feed %0d peak %0d, was %0d, %0d cells", f, peak, $past(peak), cells);

    a_reset_zero :
    assert property (@(posedge clk) $past(rst) && !rst |-> peak == '0 && cells == '0);
  end

  // ADMISSION
  a_adm_after_init :
  assert property (@(posedge clk) disable iff (rst) (s_adm_ready != '0) |-> init_done);

  // PER-PORT AND PER-FEED HANDSHAKES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_adm_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_adm_valid[p] && !s_adm_ready[p] |=> s_adm_valid[p]);

    // The queue manager grants a lane's pop without checking the head, so
    // the lane must only ask for a ready head and hold the request.
    a_pop_ready :
    assert property (@(posedge clk) disable iff (rst)
        pop_req[p] |-> head_ready[pop_feed[p*`ATK_FEED_W+:`ATK_FEED_W]]);

    a_pop_hold :
    assert property (@(posedge clk) disable iff (rst)
        pop_req[p] && !pop_grant[p] |=> pop_req[p] &&
        $stable(pop_feed[p*`ATK_FEED_W+:`ATK_FEED_W]));
  end

  a_axis_idle_in_reset :
  assert property (@(posedge clk) rst |-> m_axis_tvalid == '0);

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    a_axis_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[f] && !m_axis_tready[f] |=> m_axis_tvalid[f] &&
        $stable(m_axis_tdata[f*DATA_W+:DATA_W]) && $stable(m_axis_tkeep[f*DATA_W/8+:DATA_W/8]) &&
        $stable(m_axis_tlast[f]) && $stable(m_axis_tuser[f*64+:64]));

    a_axis_keep :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[f] && !m_axis_tlast[f] |-> (&m_axis_tkeep[f*DATA_W/8+:DATA_W/8]));

    a_user_zero :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[f] |-> (m_axis_tuser[f*64+35+:29] == '0));
  end

endmodule

bind atk_pkt_buffer atk_pkt_buffer_chk #(
    .NUM_PORTS(NUM_PORTS),
    .DATA_W(DATA_W),
    .NUM_FEEDS(NUM_FEEDS),
    .NUM_CELLS(NUM_CELLS)
) u_atk_pkt_buffer_chk (
    .*
);
