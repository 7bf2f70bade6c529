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
    input logic [NUM_FEEDS*`ATK_PO_W-1:0] s_po_data,
    input logic [NUM_PORTS-1:0] s_abandon_valid,
    input logic [NUM_PORTS*`ATK_CELL_W-1:0] s_abandon_cell,
    input logic [NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed,
    input logic [NUM_FEEDS-1:0] feed_abandoned,
    input logic [NUM_FEEDS*DATA_W-1:0] m_axis_tdata,
    input logic [NUM_FEEDS*DATA_W/8-1:0] m_axis_tkeep,
    input logic [NUM_FEEDS-1:0] m_axis_tvalid,
    input logic [NUM_FEEDS-1:0] m_axis_tready,
    input logic [NUM_FEEDS-1:0] m_axis_tlast,
    input logic [NUM_FEEDS*64-1:0] m_axis_tuser,
    input logic [NUM_PORTS-1:0] alloc_grant,
    input logic [$clog2(NUM_CELLS)-1:0] alloc_cell,
    input logic dr_valid_reg,
    input logic [$clog2(NUM_CELLS)-1:0] dr_cell,
    input logic dr_last,
    input logic [$clog2(NUM_CELLS)-1:0] dr_head,
    input logic [8:0] dr_cells,
    input logic [8:0] dr_unused,
    input logic [NUM_PORTS-1:0] free_valid,
    input logic [NUM_PORTS-1:0] free_ready,
    input logic [NUM_PORTS*$clog2(NUM_CELLS)-1:0] free_cell,
    input logic [11:0] free_count,
    input logic [11:0] avail_count,
    input logic [NUM_FEEDS-1:0] head_ready,
    input logic [NUM_PORTS-1:0] discard_ready,
    input logic [NUM_PORTS-1:0] pop_req,
    input logic [NUM_PORTS*`ATK_FEED_W-1:0] pop_feed,
    input logic [NUM_PORTS-1:0] pop_discard,
    input logic [NUM_PORTS-1:0] pop_grant,
    input logic [NUM_PORTS-1:0] pop_rsp_valid,
    input logic [`ATK_PO_W-1:0] pop_rsp_data,
    input logic snapshot,
    input logic [`ATK_CELLS_W-1:0] free_cells,
    input logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    input logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak
);

  localparam int CELL_AW = $clog2(NUM_CELLS);

  // CYCLES SINCE RESET
  // Properties that look a cycle back wait a cycle after rst.
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

  // CELL OWNERSHIP
  // Every cell goes free, written, stored, taken by a lane and free again. A
  // cell learns its packet from its link record, and a packet is stored when
  // its last record is drained. Only the lane that took a packet off a list
  // may free its cells, so a cell is never freed twice, while its writer
  // still owns it, or before its packet has been taken.
  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_WRITING,
    CELL_STORED,
    CELL_TAKEN
  } cell_state_t;

  cell_state_t state[NUM_CELLS];
  int head_of[NUM_CELLS];
  int taker[NUM_CELLS];
  bit abandoned[NUM_CELLS];  // head of a packet a port abandoned
  int abandoned_feed[NUM_CELLS];
  int abandoned_waiting[NUM_FEEDS];  // marked and not yet taken off a discard list
  bit discarded[NUM_CELLS];  // taken off a discard list, not yet on the free list
  int discarded_feed[NUM_CELLS];
  int discarded_cells[NUM_FEEDS];
  bit outcome_given[NUM_CELLS];  // head of a packet whose outcome was taken
  int owned_count;

  // The model is updated in place with blocking assignments. Only this block
  // writes it, and the assertions sample it before the clock edge.
  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        state[c] = CELL_FREE;
        head_of[c] = -1;
        taker[c] = -1;
        abandoned[c] = 1'b0;
        abandoned_feed[c] = 0;
        discarded[c] = 1'b0;
        discarded_feed[c] = 0;
        outcome_given[c] = 1'b0;
      end
      for (int f = 0; f < NUM_FEEDS; f++) begin
        abandoned_waiting[f] = 0;
        discarded_cells[f] = 0;
      end
    end else begin

      // link records and stored packets
      if (dr_valid_reg) begin
        a_link_writing :
        assert (state[dr_cell] == CELL_WRITING)
        else $error("link record of cell %0d, which no writer owns", dr_cell);
        head_of[dr_cell] = int'(dr_head);
        if (dr_last) begin
          automatic int stored = 0;
          for (int c = 0; c < NUM_CELLS; c++) begin
            if (state[c] == CELL_WRITING && head_of[c] == int'(dr_head)) begin
              state[c] = CELL_STORED;
              stored++;
            end
          end
          a_chain_length :
          assert (stored == int'(dr_cells) - int'(dr_unused))
          else
            $error(
                "packet at cell %0d stored %0d cells, %0d reserved and %0d returned",
                dr_head,
                stored,
                dr_cells,
                dr_unused
            );
        end
      end

      // packets taken off a list
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (pop_rsp_valid[q]) begin
          automatic int h = int'(pop_rsp_data[CELL_AW-1:0]);
          a_pop_stored :
          assert (state[h] == CELL_STORED && head_of[h] == h)
          else $error("lane %0d took the packet at cell %0d before it was stored", q, h);
          a_pop_discard :
          assert (pop_discard[q] == abandoned[h])
          else
            $error(
                "lane %0d took the packet at cell %0d from the %s list", q, h,
                pop_discard[q] ? "discard" : "delivery"
            );
          for (int c = 0; c < NUM_CELLS; c++) begin
            if (state[c] == CELL_STORED && head_of[c] == h) begin
              state[c] = CELL_TAKEN;
              taker[c] = q;
              if (abandoned[h]) begin
                discarded[c] = 1'b1;
                discarded_feed[c] = abandoned_feed[h];
                discarded_cells[abandoned_feed[h]]++;
              end
            end
          end
          if (abandoned[h]) begin
            abandoned_waiting[abandoned_feed[h]]--;
            abandoned[h] = 1'b0;
          end
        end
      end

      // frees
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (free_valid[q] && free_ready[q]) begin
          automatic int c = int'(free_cell[q*CELL_AW+:CELL_AW]);
          a_free_owned :
          assert (state[c] != CELL_FREE)
          else $error("cell %0d freed while not owned", c);
          a_free_taken :
          assert (state[c] == CELL_TAKEN && taker[c] == q)
          else
            $error(
                "lane %0d freed cell %0d, which %s", q, c,
                state[c] == CELL_WRITING ? "a writer still owns" :
                state[c] == CELL_STORED ? "no lane has taken" : "another lane took"
            );
          state[c] = CELL_FREE;
          head_of[c] = -1;
          taker[c] = -1;
          if (discarded[c]) begin
            discarded_cells[discarded_feed[c]]--;
            discarded[c] = 1'b0;
          end
          outcome_given[c] = 1'b0;
        end
      end

      // admissions and follow-on cells
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_admr_valid[p] && m_admr_ok[p]) begin
          automatic int c = int'(m_admr_cell[p*`ATK_CELL_W+:CELL_AW]);
          a_head_free :
          assert (state[c] == CELL_FREE)
          else $error("cell %0d admitted while owned", c);
          state[c] = CELL_WRITING;
          head_of[c] = c;
        end
        if (alloc_grant[p]) begin
          a_chain_free :
          assert (state[alloc_cell] == CELL_FREE)
          else $error("cell %0d chained while owned", alloc_cell);
          state[alloc_cell] = CELL_WRITING;
          head_of[alloc_cell] = -1;
        end
      end

      // outcomes
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (s_po_valid[f] && s_po_ready[f]) outcome_given[int'(s_po_data[f*`ATK_PO_W+:CELL_AW])] = 1'b1;
      end

      // abandoned packets
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_abandon_valid[p]) begin
          automatic int c = int'(s_abandon_cell[p*`ATK_CELL_W+:CELL_AW]);
          automatic int f = int'(s_abandon_feed[p*`ATK_FEED_W+:`ATK_FEED_W]);
          a_abandon_head :
          assert (state[c] != CELL_FREE && state[c] != CELL_TAKEN && head_of[c] == c &&
                  !abandoned[c] && f < NUM_FEEDS)
          else $error("port %0d abandoned cell %0d, which heads no packet waiting", p, c);
          abandoned[c] = 1'b1;
          abandoned_feed[c] = f;
          abandoned_waiting[f]++;
        end
      end

    end
  end

  // The outcome of an abandoned packet delivers nothing.
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_abandon_outcome
    logic [`ATK_PO_W-1:0] outcome;
    assign outcome = s_po_data[f*`ATK_PO_W+:`ATK_PO_W];

    a_abandon_zero :
    assert property (@(posedge clk) disable iff (rst)
        s_po_valid[f] && s_po_ready[f] && abandoned[outcome[CELL_AW-1:0]] |->
        outcome[`ATK_PO_COUNT] == 16'd0);

    // The feed shows abandoned packets from the second cycle after a port's
    // mark until the free list has taken the packet's last cell.
    a_abandon_shown :
    assert property (@(posedge clk) disable iff (rst)
        since_reset >= 1 && abandoned_waiting[f] + discarded_cells[f] != 0 && $past(
        abandoned_waiting[f]
    ) + $past(
        discarded_cells[f]
    ) != 0 |-> feed_abandoned[f]);
  end

  // NO LEAK AFTER A DRAIN
  // Once every owned cell belongs to a stored packet whose outcome was taken,
  // and no port, outcome or stream has moved for QUIET cycles, the lanes must
  // have freed everything, delivered and discarded packets alike. QUIET covers
  // the walk of the longest discard and the free path of 4 x NUM_PORTS cycles.
  localparam int QUIET = 4 * NUM_PORTS + 64;
  int quiet_count;
  logic settled;
  logic moving;

  always_comb begin
    settled = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (state[c] != CELL_FREE && !(head_of[c] >= 0 && outcome_given[head_of[c]])) settled = 1'b0;
    end
    moving = (s_adm_valid != '0) || (m_admr_valid != '0) || (s_pl_valid != '0) ||
        (s_po_valid != '0) || (m_axis_tvalid != '0) || (s_abandon_valid != '0);
  end

  always_ff @(posedge clk) begin
    if (rst || moving || !settled) quiet_count <= 0;
    else if (quiet_count < QUIET) quiet_count <= quiet_count + 1;
  end

  a_drained_no_leak :
  assert property (@(posedge clk) disable iff (rst) quiet_count == QUIET |-> owned_count == 0)
  else $error("%0d cells still owned after the buffer went quiet", owned_count);

  always_comb begin
    owned_count = 0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owned_count += int'(state[c] != CELL_FREE);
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
      since_reset >= 1 && init_done && $past(init_done) |-> cells_total == NUM_CELLS)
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
        pop_req[p] |-> (pop_discard[p] ? discard_ready[p] :
                        head_ready[pop_feed[p*`ATK_FEED_W+:`ATK_FEED_W]]));

    a_pop_hold :
    assert property (@(posedge clk) disable iff (rst)
        pop_req[p] && !pop_grant[p] |=> pop_req[p] && $stable(pop_discard[p]) &&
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
