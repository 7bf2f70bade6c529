// Formal environment and properties of the packet buffer at proof size.
`include "atk_defs.vh"

module buffer_fv #(
    parameter integer STOP_CYCLE  = 40,  // no new traffic from here on
    parameter integer PROBE_CYCLE = 90,  // then a request for every cell
    parameter integer SHORT       = 0,   // two-cell packets always truncated
    parameter integer ABANDON     = 0    // ports may abandon admitted packets
) (
    input wire clk,

    // Free choices of the environment
    input wire [1:0] any_adm,
    input wire [1:0] any_size,
    input wire [1:0] any_trunc,
    input wire [1:0] any_pl,
    input wire [1:0] any_po,
    input wire [1:0] any_zero,
    input wire [1:0] any_ready,
    input wire [1:0] any_abandon
);

  localparam integer NUM_PORTS = 2;
  localparam integer DATA_W = 64;
  localparam integer NUM_FEEDS = 2;
  localparam integer NUM_CELLS = 16;
  localparam integer NUM_BUF_BANKS = 4;
  localparam integer CELL_AW = 4;

  // RESET AND PHASES
  reg [7:0] cycle = 8'd0;
  wire rst = (cycle < 8'd2);
  wire stopped = (cycle >= STOP_CYCLE);
  wire probing = (cycle >= PROBE_CYCLE);

  always @(posedge clk) begin
    if (cycle != 8'hff) cycle <= cycle + 8'd1;
  end

  // DUT
  reg  [           NUM_PORTS-1:0] s_adm_valid;
  wire [           NUM_PORTS-1:0] s_adm_ready;
  reg  [NUM_PORTS*`ATK_FEED_W-1:0] s_adm_feed;
  reg  [NUM_PORTS*`ATK_CNT16_W-1:0] s_adm_bytes;
  wire [           NUM_PORTS-1:0] m_admr_valid;
  wire [           NUM_PORTS-1:0] m_admr_ok;
  wire [           NUM_PORTS-1:0] m_admr_quota;
  wire [NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell;
  reg  [           NUM_PORTS-1:0] s_pl_valid;
  wire [           NUM_PORTS-1:0] s_pl_ready;
  reg  [           NUM_PORTS-1:0] s_pl_last;
  reg  [    NUM_PORTS*DATA_W/8-1:0] s_pl_keep;
  reg  [           NUM_FEEDS-1:0] s_po_valid;
  reg  [           NUM_PORTS-1:0] s_abandon_valid;
  reg  [NUM_PORTS*`ATK_CELL_W-1:0] s_abandon_cell;
  wire [NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed = {5'd1, 5'd0};
  wire [           NUM_FEEDS-1:0] s_po_ready;
  reg  [NUM_FEEDS*`ATK_PO_W-1:0] s_po_data;
  wire [    NUM_FEEDS*DATA_W-1:0] m_axis_tdata;
  wire [  NUM_FEEDS*DATA_W/8-1:0] m_axis_tkeep;
  wire [           NUM_FEEDS-1:0] m_axis_tvalid;
  wire [           NUM_FEEDS-1:0] m_axis_tready = stopped ? 2'b11 : any_ready;
  wire [           NUM_FEEDS-1:0] m_axis_tlast;
  wire [        NUM_FEEDS*64-1:0] m_axis_tuser;
  wire                            init_done;
  wire [NUM_FEEDS*`ATK_CO_W-1:0]  cnt_out;
  wire [       `ATK_CELLS_W-1:0]  free_cells;
  wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells;
  wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak;
  reg  [ NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed;

  integer f;

  // Feed f on lane f, output enabled, an output quota of two cells.
  always @* begin
    cfg_feed = {NUM_FEEDS * `ATK_FT_W{1'b0}};
    for (f = 0; f < NUM_FEEDS; f = f + 1) begin
      cfg_feed[f*`ATK_FT_W+`ATK_FT_ENABLE] = 1'b1;
      cfg_feed[f*`ATK_FT_W+13] = f[0];
      cfg_feed[f*`ATK_FT_W+`ATK_FT_OUT_EN] = 1'b1;
      cfg_feed[f*`ATK_FT_W+24+:11] = 11'd16;
      cfg_feed[f*`ATK_FT_W+35+:11] = 11'd2;
    end
  end

  atk_pkt_buffer #(
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_adm_valid  (s_adm_valid),
      .s_adm_ready  (s_adm_ready),
      .s_adm_feed   (s_adm_feed),
      .s_adm_line   ({NUM_PORTS * `ATK_LINE_W{1'b0}}),
      .s_adm_bytes  (s_adm_bytes),
      .m_admr_valid (m_admr_valid),
      .m_admr_ok    (m_admr_ok),
      .m_admr_quota (m_admr_quota),
      .m_admr_cell  (m_admr_cell),
      .s_pl_valid   (s_pl_valid),
      .s_pl_ready   (s_pl_ready),
      .s_pl_last    (s_pl_last),
      .s_pl_data    ({NUM_PORTS * DATA_W{1'b0}}),
      .s_pl_keep    (s_pl_keep),
      .s_po_valid   (s_po_valid),
      .s_po_ready   (s_po_ready),
      .s_po_data    (s_po_data),
      .s_abandon_valid(s_abandon_valid),
      .s_abandon_cell (s_abandon_cell),
      .s_abandon_feed (s_abandon_feed),
      .feed_abandoned (),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .cfg_feed     (cfg_feed),
      .init_done    (init_done),
      .cnt_out      (cnt_out),
      .snapshot     (1'b0),
      .free_cells   (free_cells),
      .feed_cells   (feed_cells),
      .feed_cells_peak(feed_cells_peak)
  );

  // PORT ENVIRONMENT
  // Port p carries feed p. A port has one request in flight and at most one
  // packet waiting for its payload. Packets take one to three cells and may be
  // truncated to their first beat.
  reg               waiting_resp   [0:NUM_PORTS-1];
  reg  [       1:0] req_cells      [0:NUM_PORTS-1];
  reg               req_trunc      [0:NUM_PORTS-1];
  reg               probe_sent;
  reg               probe_answered;
  reg               pl_busy        [0:NUM_PORTS-1];
  reg  [       6:0] pl_beats_left  [0:NUM_PORTS-1];
  reg               pend_valid     [0:NUM_PORTS-1];
  reg  [       6:0] pend_beats     [0:NUM_PORTS-1];

  // Outcome queues, one a feed, in response order.
  reg  [CELL_AW-1:0] oq_cell        [0:NUM_FEEDS-1][0:3];
  reg  [       2:0] oq_count       [0:NUM_FEEDS-1];
  reg               po_zero        [0:NUM_FEEDS-1];
  reg               oq_drop        [0:NUM_FEEDS-1][0:3];  // abandoned, outcome of count 0
  wire [1:0]        drop_now = (ABANDON != 0) ? any_abandon : 2'b00;

  integer p;
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      s_adm_valid    <= 2'b00;
      s_adm_feed     <= {NUM_PORTS * `ATK_FEED_W{1'b0}};
      s_adm_bytes    <= {NUM_PORTS * `ATK_CNT16_W{1'b0}};
      s_pl_valid     <= 2'b00;
      s_pl_last      <= 2'b00;
      s_pl_keep      <= {NUM_PORTS * DATA_W / 8{1'b0}};
      s_po_valid     <= 2'b00;
      s_po_data      <= {NUM_FEEDS * `ATK_PO_W{1'b0}};
      probe_sent     <= 1'b0;
      s_abandon_valid <= 2'b00;
      s_abandon_cell <= {NUM_PORTS * `ATK_CELL_W{1'b0}};
      probe_answered <= 1'b0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        waiting_resp[p]  <= 1'b0;
        req_cells[p]     <= 2'd0;
        req_trunc[p]     <= 1'b0;
        pl_busy[p]       <= 1'b0;
        pl_beats_left[p] <= 7'd0;
        pend_valid[p]    <= 1'b0;
        pend_beats[p]    <= 7'd0;
        oq_count[p]      <= 3'd0;
        po_zero[p]       <= 1'b0;
      end
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        // Admission request, held until taken.
        if (s_adm_valid[p] && s_adm_ready[p]) begin
          s_adm_valid[p]  <= 1'b0;
          waiting_resp[p] <= 1'b1;
        end else if (!s_adm_valid[p] && !waiting_resp[p] && !pend_valid[p] && any_adm[p] &&
                     !stopped && oq_count[p] < 3'd3) begin
          s_adm_valid[p] <= 1'b1;
          s_adm_feed[p*`ATK_FEED_W+:`ATK_FEED_W] <= p[4:0];
          s_adm_bytes[p*16+:16] <= any_size[p] ? 16'd260 : 16'd40;
          req_cells[p] <= any_size[p] ? 2'd2 : 2'd1;
          req_trunc[p] <= any_trunc[p] || (SHORT != 0 && any_size[p]);
        end else if (p == 0 && !s_adm_valid[0] && !waiting_resp[0] && probing && !probe_sent) begin
          s_adm_valid[0] <= 1'b1;
          s_adm_feed[0+:`ATK_FEED_W] <= 5'd0;
          s_adm_bytes[0+:16] <= 16'd4096;
          probe_sent <= 1'b1;
        end

        // Response: queue the payload and the outcome.
        if (m_admr_valid[p]) begin
          waiting_resp[p] <= 1'b0;
          if (probe_sent && p == 0) begin
            probe_answered <= 1'b1;
          end else if (m_admr_ok[p]) begin
            pend_valid[p] <= 1'b1;
            // 40 bytes are 5 beats and 260 bytes 33; a truncated packet ends
            // after its first beat.
            pend_beats[p] <= req_trunc[p] ? 7'd1 : (req_cells[p] == 2'd1) ? 7'd5 : 7'd33;
          end
        end

        // Payload beats, held until taken.
        if (s_pl_valid[p] && s_pl_ready[p]) begin
          s_pl_valid[p] <= 1'b0;
          pl_beats_left[p] <= pl_beats_left[p] - 7'd1;
          if (s_pl_last[p]) begin
            pl_busy[p] <= 1'b0;
          end
        end else if (!s_pl_valid[p] && (pl_busy[p] || pend_valid[p]) && (any_pl[p] || stopped)) begin
          s_pl_valid[p] <= 1'b1;
          s_pl_last[p]  <= pl_busy[p] ? (pl_beats_left[p] == 7'd1) : (pend_beats[p] == 7'd1);
          s_pl_keep[p*8+:8] <= 8'hff;
          if (!pl_busy[p]) begin
            pl_busy[p]       <= 1'b1;
            pl_beats_left[p] <= pend_beats[p];
            pend_valid[p]    <= 1'b0;
          end
        end
      end

      // Abandon marks, in the cycle after the response. The outcome cannot
      // be offered before the cycle after that, so it always follows the mark.
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        s_abandon_valid[p] <= m_admr_valid[p] && m_admr_ok[p] && !(probe_sent && p == 0) && drop_now[p];
        s_abandon_cell[p*`ATK_CELL_W+:`ATK_CELL_W] <= m_admr_cell[p*`ATK_CELL_W+:`ATK_CELL_W];
      end

      // Outcomes, one queue a feed, held until taken.
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        if (s_po_valid[f] && s_po_ready[f]) begin
          s_po_valid[f] <= 1'b0;
          for (k = 0; k < 3; k = k + 1) begin
            oq_cell[f][k] <= oq_cell[f][k+1];
            oq_drop[f][k] <= oq_drop[f][k+1];
          end
        end else if (!s_po_valid[f] && oq_count[f] != 3'd0 && (any_po[f] || stopped)) begin
          s_po_valid[f] <= 1'b1;
          s_po_data[f*`ATK_PO_W+:`ATK_PO_W] <= {
            5'd0, 15'd0, ~any_zero[f] && !oq_drop[f][0], 16'd0, 6'd0, oq_cell[f][0]
          };
        end
      end

      // Queue the head cell after the shift above, so that it wins.
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        if (m_admr_valid[f] && m_admr_ok[f] && !(probe_sent && f == 0)) begin
          oq_cell[f][oq_count[f][1:0]-((s_po_valid[f] && s_po_ready[f]) ? 2'd1 : 2'd0)] <=
              m_admr_cell[f*`ATK_CELL_W+:CELL_AW];
          oq_drop[f][oq_count[f][1:0]-((s_po_valid[f] && s_po_ready[f]) ? 2'd1 : 2'd0)] <= drop_now[f];
        end
      end

      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        oq_count[f] <= oq_count[f] + ((m_admr_valid[f] && m_admr_ok[f] && !(probe_sent && f == 0)) ? 3'd1 : 3'd0) -
            ((s_po_valid[f] && s_po_ready[f]) ? 3'd1 : 3'd0);
      end
    end
  end

  // PROPERTIES
  // Every cell comes back: once the traffic has stopped and drained, a request
  // for all sixteen cells is admitted.
  always @(posedge clk) begin
    if (!rst && probe_sent && m_admr_valid[0]) begin
      a_no_leak : assert (m_admr_ok[0]);
    end
  end

  // The probe is answered within the bound.
  always @(posedge clk) begin
    if (cycle == PROBE_CYCLE + 6) begin
      a_probe_done : assert (probe_answered);
    end
  end

endmodule
