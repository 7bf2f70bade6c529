// Market-data line arbiter and cross-feed latency detector, top level.
`include "atk_defs.vh"

module atk_fh #(
    parameter NUM_PORTS     = 8,
    parameter DATA_W        = 128,
    parameter NUM_FEEDS     = 32,
    parameter NUM_BANKS     = 8,
    parameter NUM_BUCKETS   = 2048,
    parameter NUM_WAYS      = 4,
    parameter NUM_DOMAINS   = 64,
    parameter NUM_TEMPLATES = 64,
    parameter NUM_CELLS     = 1024,
    parameter NUM_BUF_BANKS = 16,
    parameter NUM_HISTS     = 64
) (
    input wire clk,
    input wire rst,

    // PORT STREAMS
    input  wire [  NUM_PORTS*DATA_W-1:0] s_axis_tdata,
    input  wire [NUM_PORTS*DATA_W/8-1:0] s_axis_tkeep,
    input  wire [         NUM_PORTS-1:0] s_axis_tvalid,
    output wire [         NUM_PORTS-1:0] s_axis_tready,
    input  wire [         NUM_PORTS-1:0] s_axis_tlast,
    input  wire [      NUM_PORTS*64-1:0] s_axis_tuser,

    // FEED STREAMS
    output wire [  NUM_FEEDS*DATA_W-1:0] m_axis_tdata,
    output wire [NUM_FEEDS*DATA_W/8-1:0] m_axis_tkeep,
    output wire [         NUM_FEEDS-1:0] m_axis_tvalid,
    input  wire [         NUM_FEEDS-1:0] m_axis_tready,
    output wire [         NUM_FEEDS-1:0] m_axis_tlast,
    output wire [      NUM_FEEDS*64-1:0] m_axis_tuser,

    // REGISTERS
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // RECORD RINGS
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,

    // Reset of the host interconnect, which may differ from rst.
    input wire axi_rst,

    output wire irq
);

  localparam KEEP_W = DATA_W / 8;

  // CONFIGURATION
  wire [           64*`ATK_GT_W-1:0] cfg_group;
  wire [    NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed;
  wire [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template;
  wire [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain;
  wire [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap;
  wire [    NUM_PORTS*`ATK_PT_W-1:0] cfg_port;
  wire [                       31:0] cfg_tick;
  wire [                       31:0] cfg_resync_step;
  wire [                       15:0] cfg_sweep_interval;
  wire [                       31:0] cfg_aging_guard;
  wire [                   4*64-1:0] cfg_ring_base;
  wire [                    4*5-1:0] cfg_ring_size_log2;
  wire [                        3:0] cfg_ring_enable;
  wire [                        3:0] cfg_ring_restart;
  wire [                   4*32-1:0] cfg_ring_cons;
  wire [                   4*32-1:0] ring_prod;
  wire [                        3:0] ring_error;
  wire [                        3:0] ring_error_set;
  wire                               snapshot;
  wire                               stats_swap_ready;

  // BUFFER OCCUPANCY
  wire [           `ATK_CELLS_W-1:0] free_cells;
  wire [ NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells;
  wire [ NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak;

  // INITIALIZATION
  wire [              NUM_BANKS-1:0] bank_init_done;
  wire                               buffer_init_done;
  wire                               stats_init_done;
  reg                                init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= (&bank_init_done) & buffer_init_done & stats_init_done;
    end
  end

  // TIME
  wire [            NUM_PORTS-1:0] sof_valid;
  wire [         NUM_PORTS*64-1:0] sof_ts;
  wire [                     63:0] now_ts;
  wire                             now_valid;

  // INGRESS TO SEQUENCERS, BUFFER AND CROSSBAR
  wire [            NUM_PORTS-1:0] ev_valid;
  wire [  NUM_PORTS*`ATK_EV_W-1:0] ev_data;
  wire [          NUM_FEEDS*3-1:0] vd_valid;
  wire [        NUM_FEEDS*3*2-1:0] vd_data;
  wire [            NUM_PORTS-1:0] adm_valid;
  wire [            NUM_PORTS-1:0] adm_ready;
  wire [NUM_PORTS*`ATK_FEED_W-1:0] adm_feed;
  wire [NUM_PORTS*`ATK_LINE_W-1:0] adm_line;
  wire [         NUM_PORTS*16-1:0] adm_bytes;
  wire [            NUM_PORTS-1:0] admr_valid;
  wire [            NUM_PORTS-1:0] admr_ok;
  wire [            NUM_PORTS-1:0] admr_quota;
  wire [NUM_PORTS*`ATK_CELL_W-1:0] admr_cell;
  wire [            NUM_PORTS-1:0] start_request;
  wire [            NUM_PORTS-1:0] start_pick;
  wire                             start_any;
  reg  [            NUM_PORTS-1:0] start_grant_reg;
  wire [            NUM_PORTS-1:0] pl_valid;
  wire [            NUM_PORTS-1:0] pl_ready;
  wire [     NUM_PORTS*DATA_W-1:0] pl_data;
  wire [     NUM_PORTS*KEEP_W-1:0] pl_keep;
  wire [            NUM_PORTS-1:0] pl_last;
  wire [            NUM_PORTS-1:0] jop_valid;
  wire [            NUM_PORTS-1:0] jop_ready;
  wire [ NUM_PORTS*`ATK_JOP_W-1:0] jop_data;
  wire [            NUM_PORTS-1:0] prec_valid;
  wire [ NUM_PORTS*`ATK_REC_W-1:0] prec_data;
  wire [            NUM_PORTS-1:0] abandon_valid;
  wire [NUM_PORTS*`ATK_CELL_W-1:0] abandon_cell;
  wire [NUM_PORTS*`ATK_FEED_W-1:0] abandon_feed;
  wire [  NUM_PORTS*NUM_FEEDS-1:0] port_abandoning;

  // SEQUENCERS TO BUFFER, RECORDS AND STATISTICS
  wire [            NUM_FEEDS-1:0] po_valid;
  wire [            NUM_FEEDS-1:0] po_ready;
  wire [  NUM_FEEDS*`ATK_PO_W-1:0] po_data;
  wire [            NUM_FEEDS-1:0] frec_valid;
  wire [NUM_FEEDS*`ATK_RING_W-1:0] frec_ring;
  wire [ NUM_FEEDS*`ATK_REC_W-1:0] frec_data;
  wire [            NUM_FEEDS-1:0] frec_ready;
  wire [            NUM_FEEDS-1:0] frec_drop;
  wire [            NUM_FEEDS-1:0] sk_valid;
  wire [  NUM_FEEDS*`ATK_SK_W-1:0] sk_data;
  wire [            NUM_FEEDS-1:0] seq_passing;

  // CROSSBAR TO BANKS, BANKS TO RECORDS AND STATISTICS
  wire [            NUM_BANKS-1:0] bop_valid;
  wire [            NUM_BANKS-1:0] bop_ready;
  wire [ NUM_BANKS*`ATK_JOP_W-1:0] bop_data;
  wire [            NUM_BANKS-1:0] brec_valid;
  wire [NUM_BANKS*`ATK_RING_W-1:0] brec_ring;
  wire [ NUM_BANKS*`ATK_REC_W-1:0] brec_data;
  wire [            NUM_BANKS-1:0] brec_wait;
  wire [            NUM_BANKS-1:0] brec_credit;
  wire [            NUM_BANKS-1:0] js_valid;
  wire [            NUM_BANKS-1:0] js_ready;
  wire [  NUM_BANKS*`ATK_JS_W-1:0] js_data;

  // HISTOGRAM READS
  wire                             hrd_valid;
  wire                             hrd_ready;
  wire [                      6:0] hrd_hist;
  wire [                      6:0] hrd_word;
  wire                             hrd_rsp_valid;
  wire [                     63:0] hrd_rsp_data;

  // COUNTER EVENTS
  wire [  NUM_PORTS*`ATK_CP_W-1:0] cnt_port;
  wire [  NUM_FEEDS*`ATK_CF_W-1:0] cnt_feed;
  wire [  NUM_FEEDS*`ATK_CO_W-1:0] cnt_out;
  wire [  NUM_BANKS*`ATK_CB_W-1:0] cnt_bank;
  wire [          4*`ATK_CR_W-1:0] cnt_ring;
  wire [            `ATK_CG_W-1:0] cnt_glob;

  genvar p;
  genvar f;
  genvar b;
  integer j;

  // TIMEBASE
  atk_timebase #(
      .NUM_PORTS(NUM_PORTS)
  ) u_timebase (
      .clk            (clk),
      .rst            (rst),
      .s_sof_valid    (sof_valid),
      .s_sof_ts       (sof_ts),
      .cfg_tick       (cfg_tick),
      .cfg_resync_step(cfg_resync_step),
      .now_ts         (now_ts),
      .now_valid      (now_valid),
      .cnt_time_step  (cnt_glob[`ATK_CG_TIME_STEP])
  );

  // START GRANT
  // One PKT, heartbeat or REFUSED event a cycle for the whole block, in turn
  // over the ports. The grant is registered so that no path runs from one
  // port through the arbiter into another. A request holds until its grant and
  // ends with it, so the port being granted is left out of the next pick.
  atk_rr_arb #(
      .N(NUM_PORTS)
  ) u_start_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (start_request & ~start_grant_reg),
      .advance    (start_any),
      .grant      (start_pick),
      .grant_valid(start_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      start_grant_reg <= {NUM_PORTS{1'b0}};
    end else begin
      start_grant_reg <= start_pick;
    end
  end

  // PORTS
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      atk_port_ingress #(
          .DATA_W       (DATA_W),
          .PORT         (p),
          .NUM_FEEDS    (NUM_FEEDS),
          .NUM_BANKS    (NUM_BANKS),
          .NUM_BUCKETS  (NUM_BUCKETS),
          .NUM_DOMAINS  (NUM_DOMAINS),
          .NUM_TEMPLATES(NUM_TEMPLATES)
      ) u_ingress (
          .clk            (clk),
          .rst            (rst),
          .enable         (init_done_reg),
          .s_axis_tdata   (s_axis_tdata[p*DATA_W+:DATA_W]),
          .s_axis_tkeep   (s_axis_tkeep[p*KEEP_W+:KEEP_W]),
          .s_axis_tvalid  (s_axis_tvalid[p]),
          .s_axis_tready  (s_axis_tready[p]),
          .s_axis_tlast   (s_axis_tlast[p]),
          .s_axis_tuser   (s_axis_tuser[p*64+:64]),
          .cfg_port       (cfg_port[p*`ATK_PT_W+:`ATK_PT_W]),
          .cfg_group      (cfg_group),
          .cfg_feed       (cfg_feed),
          .cfg_template   (cfg_template),
          .cfg_domain     (cfg_domain),
          .now_ts         (now_ts),
          .m_sof_valid    (sof_valid[p]),
          .m_sof_ts       (sof_ts[p*64+:64]),
          .m_ev_valid     (ev_valid[p]),
          .m_ev_data      (ev_data[p*`ATK_EV_W+:`ATK_EV_W]),
          .s_vd_valid     (vd_valid),
          .s_vd_data      (vd_data),
          .m_adm_valid    (adm_valid[p]),
          .m_adm_ready    (adm_ready[p]),
          .m_adm_feed     (adm_feed[p*`ATK_FEED_W+:`ATK_FEED_W]),
          .m_adm_line     (adm_line[p*`ATK_LINE_W+:`ATK_LINE_W]),
          .m_adm_bytes    (adm_bytes[p*16+:16]),
          .s_admr_valid   (admr_valid[p]),
          .s_admr_ok      (admr_ok[p]),
          .s_admr_quota   (admr_quota[p]),
          .s_admr_cell    (admr_cell[p*`ATK_CELL_W+:`ATK_CELL_W]),
          .start_request  (start_request[p]),
          .start_grant    (start_grant_reg[p]),
          .m_pl_valid     (pl_valid[p]),
          .m_pl_ready     (pl_ready[p]),
          .m_pl_data      (pl_data[p*DATA_W+:DATA_W]),
          .m_pl_keep      (pl_keep[p*KEEP_W+:KEEP_W]),
          .m_pl_last      (pl_last[p]),
          .m_jop_valid    (jop_valid[p]),
          .m_jop_ready    (jop_ready[p]),
          .m_jop_data     (jop_data[p*`ATK_JOP_W+:`ATK_JOP_W]),
          .m_rec_valid    (prec_valid[p]),
          .m_rec_data     (prec_data[p*`ATK_REC_W+:`ATK_REC_W]),
          .m_abandon_valid(abandon_valid[p]),
          .m_abandon_cell (abandon_cell[p*`ATK_CELL_W+:`ATK_CELL_W]),
          .m_abandon_feed (abandon_feed[p*`ATK_FEED_W+:`ATK_FEED_W]),
          .abandoning     (port_abandoning[p*NUM_FEEDS+:NUM_FEEDS]),
          .cnt_port       (cnt_port[p*`ATK_CP_W+:`ATK_CP_W])
      );
    end
  endgenerate

  // SEQUENCERS
  generate
    for (f = 0; f < NUM_FEEDS; f = f + 1) begin : g_feed
      // Each sequencer takes now from a register of its own at its input,
      // because the sequencer uses the value in the cycle it arrives and one
      // net from the timebase into every sequencer misses the clock. The
      // sequencers therefore see now one cycle after the timebase gives it. The
      // copies are kept apart, or synthesis joins them into one register.
      (* keep *) reg [63:0] now_reg;

      always @(posedge clk) begin
        if (rst) begin
          now_reg <= 64'd0;
        end else begin
          now_reg <= now_ts;
        end
      end

      atk_sequencer #(
          .FEED     (f),
          .NUM_PORTS(NUM_PORTS),
          .SEQ_W    (`ATK_SEQ_W)
      ) u_sequencer (
          .clk        (clk),
          .rst        (rst),
          .s_ev_valid (ev_valid),
          .s_ev_data  (ev_data),
          .cfg_feed   (cfg_feed[f*`ATK_FT_W+:`ATK_FT_W]),
          .now_ts     (now_reg),
          .m_vd_valid (vd_valid[f*3+:3]),
          .m_vd_data  (vd_data[f*6+:6]),
          .m_po_valid (po_valid[f]),
          .m_po_ready (po_ready[f]),
          .m_po_data  (po_data[f*`ATK_PO_W+:`ATK_PO_W]),
          .m_rec_valid(frec_valid[f]),
          .m_rec_ready(frec_ready[f]),
          .m_rec_ring (frec_ring[f*`ATK_RING_W+:`ATK_RING_W]),
          .m_rec_data (frec_data[f*`ATK_REC_W+:`ATK_REC_W]),
          .m_rec_drop (frec_drop[f]),
          .m_sk_valid (sk_valid[f]),
          .m_sk_data  (sk_data[f*`ATK_SK_W+:`ATK_SK_W]),
          .cnt_feed   (cnt_feed[f*`ATK_CF_W+:`ATK_CF_W]),
          .passing    (seq_passing[f])
      );
    end
  endgenerate

  // PACKET BUFFER AND OUTPUT LANES
  wire [NUM_FEEDS-1:0] buffer_abandoned;

  atk_pkt_buffer #(
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS)
  ) u_buffer (
      .clk            (clk),
      .rst            (rst),
      .s_adm_valid    (adm_valid),
      .s_adm_ready    (adm_ready),
      .s_adm_feed     (adm_feed),
      .s_adm_line     (adm_line),
      .s_adm_bytes    (adm_bytes),
      .m_admr_valid   (admr_valid),
      .m_admr_ok      (admr_ok),
      .m_admr_quota   (admr_quota),
      .m_admr_cell    (admr_cell),
      .s_pl_valid     (pl_valid),
      .s_pl_ready     (pl_ready),
      .s_pl_last      (pl_last),
      .s_pl_data      (pl_data),
      .s_pl_keep      (pl_keep),
      .s_po_valid     (po_valid),
      .s_po_ready     (po_ready),
      .s_po_data      (po_data),
      .s_abandon_valid(abandon_valid),
      .s_abandon_cell (abandon_cell),
      .s_abandon_feed (abandon_feed),
      .feed_abandoned (buffer_abandoned),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .cfg_feed       (cfg_feed),
      .init_done      (buffer_init_done),
      .cnt_out        (cnt_out),
      .snapshot       (snapshot),
      .free_cells     (free_cells),
      .feed_cells     (feed_cells),
      .feed_cells_peak(feed_cells_peak)
  );

  // JOIN CROSSBAR
  atk_join_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
      .clk        (clk),
      .rst        (rst),
      .s_jop_valid(jop_valid),
      .s_jop_ready(jop_ready),
      .s_jop_data (jop_data),
      .m_jop_valid(bop_valid),
      .m_jop_ready(bop_ready),
      .m_jop_data (bop_data)
  );

  // JOIN BANKS
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      atk_join_bank #(
          .BANK       (b),
          .NUM_BUCKETS(NUM_BUCKETS),
          .NUM_WAYS   (NUM_WAYS),
          .NUM_DOMAINS(NUM_DOMAINS)
      ) u_bank (
          .clk               (clk),
          .rst               (rst),
          .s_jop_valid       (bop_valid[b]),
          .s_jop_ready       (bop_ready[b]),
          .s_jop_data        (bop_data[b*`ATK_JOP_W+:`ATK_JOP_W]),
          .cfg_domain        (cfg_domain),
          .cfg_sweep_interval(cfg_sweep_interval),
          .cfg_aging_guard   (cfg_aging_guard),
          .now_ts            (now_ts),
          .m_rec_valid       (brec_valid[b]),
          .m_rec_ring        (brec_ring[b*`ATK_RING_W+:`ATK_RING_W]),
          .m_rec_data        (brec_data[b*`ATK_REC_W+:`ATK_REC_W]),
          .m_rec_wait        (brec_wait[b]),
          .m_rec_credit      (brec_credit[b]),
          .m_js_valid        (js_valid[b]),
          .m_js_ready        (js_ready[b]),
          .m_js_data         (js_data[b*`ATK_JS_W+:`ATK_JS_W]),
          .init_done         (bank_init_done[b]),
          .cnt_bank          (cnt_bank[b*`ATK_CB_W+:`ATK_CB_W])
      );
    end
  endgenerate

  // RECORD WRITER
  wire                   rec_valid;
  wire [`ATK_RING_W-1:0] rec_ring;
  wire [ `ATK_REC_W-1:0] rec_data;
  wire [            3:0] ring_open;
  wire [        4*4-1:0] dma_written;
  wire [        4*8-1:0] dma_dropped;
  wire [        4*8-1:0] dma_queued;

  atk_record_writer #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_BANKS  (NUM_BANKS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_record_writer (
      .clk         (clk),
      .rst         (rst),
      .s_brec_valid(brec_valid),
      .s_brec_ring (brec_ring),
      .s_brec_data (brec_data),
      .s_brec_wait (brec_wait),
      .m_brec_credit(brec_credit),
      .s_frec_valid(frec_valid),
      .s_frec_ready(frec_ready),
      .s_frec_ring (frec_ring),
      .s_frec_data (frec_data),
      .s_frec_drop (frec_drop),
      .s_prec_valid(prec_valid),
      .s_prec_data (prec_data),
      .cfg_domain  (cfg_domain),
      .cnt_ring    (cnt_ring),
      .m_rec_valid (rec_valid),
      .m_rec_ring  (rec_ring),
      .m_rec_data  (rec_data),
      .ring_open   (ring_open),
      .dma_written (dma_written),
      .dma_dropped (dma_dropped),
      .dma_queued  (dma_queued)
  );

  // RING DMA
  atk_ring_dma u_ring_dma (
      .clk               (clk),
      .rst               (rst),
      .axi_rst           (axi_rst),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(cfg_ring_size_log2),
      .cfg_ring_enable   (cfg_ring_enable),
      .cfg_ring_restart  (cfg_ring_restart),
      .cfg_ring_cons     (cfg_ring_cons),
      .ring_prod         (ring_prod),
      .ring_error        (ring_error),
      .ring_error_set    (ring_error_set),
      .s_rec_valid       (rec_valid),
      .s_rec_ring        (rec_ring),
      .s_rec_data        (rec_data),
      .ring_open         (ring_open),
      .dma_written       (dma_written),
      .dma_dropped       (dma_dropped),
      .dma_queued        (dma_queued)
  );

  // DELAY STATISTICS
  atk_delay_stats #(
      .NUM_BANKS  (NUM_BANKS),
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_HISTS  (NUM_HISTS)
  ) u_stats (
      .clk        (clk),
      .rst        (rst),
      .s_js_valid (js_valid),
      .s_js_ready (js_ready),
      .s_js_data  (js_data),
      .s_sk_valid (sk_valid),
      .s_sk_data  (sk_data),
      .cfg_pairmap(cfg_pairmap),
      .snapshot   (snapshot),
      .swap_ready (stats_swap_ready),
      .s_hrd_valid(hrd_valid),
      .s_hrd_ready(hrd_ready),
      .s_hrd_hist (hrd_hist),
      .s_hrd_word (hrd_word),
      .m_hrd_valid(hrd_rsp_valid),
      .m_hrd_data (hrd_rsp_data),
      .init_done  (stats_init_done)
  );

  // ABANDONED PACKETS PER FEED
  // The buffer shows a marked packet before its port stops showing it, so the
  // union has no gap. The sequencers add their ended entries until the buffer
  // has taken their passes.
  reg [NUM_FEEDS-1:0] port_abandoning_any;
  reg [NUM_FEEDS-1:0] feed_abandoning_reg;

  always @* begin
    port_abandoning_any = {NUM_FEEDS{1'b0}};
    for (j = 0; j < NUM_PORTS; j = j + 1) begin
      port_abandoning_any = port_abandoning_any | port_abandoning[j*NUM_FEEDS+:NUM_FEEDS];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      feed_abandoning_reg <= {NUM_FEEDS{1'b0}};
    end else begin
      feed_abandoning_reg <= port_abandoning_any | buffer_abandoned | seq_passing;
    end
  end

  // REGISTERS
  atk_csr #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_BANKS    (NUM_BANKS),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TEMPLATES(NUM_TEMPLATES),
      .NUM_CELLS    (NUM_CELLS)
  ) u_csr (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .cfg_group         (cfg_group),
      .cfg_feed          (cfg_feed),
      .cfg_template      (cfg_template),
      .cfg_domain        (cfg_domain),
      .cfg_pairmap       (cfg_pairmap),
      .cfg_port          (cfg_port),
      .cfg_tick          (cfg_tick),
      .cfg_resync_step   (cfg_resync_step),
      .cfg_sweep_interval(cfg_sweep_interval),
      .cfg_aging_guard   (cfg_aging_guard),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(cfg_ring_size_log2),
      .cfg_ring_enable   (cfg_ring_enable),
      .cfg_ring_restart  (cfg_ring_restart),
      .cfg_ring_cons     (cfg_ring_cons),
      .ring_prod         (ring_prod),
      .ring_error        (ring_error),
      .ring_error_set    (ring_error_set),
      .m_hrd_valid       (hrd_valid),
      .m_hrd_ready       (hrd_ready),
      .m_hrd_hist        (hrd_hist),
      .m_hrd_word        (hrd_word),
      .s_hrd_valid       (hrd_rsp_valid),
      .s_hrd_data        (hrd_rsp_data),
      .snapshot          (snapshot),
      .stats_swap_ready  (stats_swap_ready),
      .init_done         (init_done_reg),
      .cnt_port          (cnt_port),
      .cnt_feed          (cnt_feed),
      .cnt_out           (cnt_out),
      .cnt_bank          (cnt_bank),
      .cnt_ring          (cnt_ring),
      .cnt_glob          (cnt_glob),
      .feed_abandoning   (feed_abandoning_reg),
      .free_cells        (free_cells),
      .feed_cells        (feed_cells),
      .feed_cells_peak   (feed_cells_peak),
      .irq               (irq)
  );

endmodule
