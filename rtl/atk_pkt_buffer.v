// Shared packet buffer with its writers, queue manager and reader lanes.
`include "atk_defs.vh"

module atk_pkt_buffer #(
    parameter integer NUM_PORTS     = 8,
    parameter integer DATA_W        = 128,
    parameter integer NUM_FEEDS     = 32,
    parameter integer NUM_CELLS     = 1024,
    parameter integer NUM_BUF_BANKS = 16
) (
    input wire clk,
    input wire rst,

    // ADMISSION
    input  wire [             NUM_PORTS-1:0] s_adm_valid,
    output wire [             NUM_PORTS-1:0] s_adm_ready,
    input  wire [ NUM_PORTS*`ATK_FEED_W-1:0] s_adm_feed,
    // verilator lint_off UNUSEDSIGNAL
    // The buffer keeps nothing per line, so the request's line is not read.
    input  wire [ NUM_PORTS*`ATK_LINE_W-1:0] s_adm_line,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [NUM_PORTS*`ATK_CNT16_W-1:0] s_adm_bytes,
    output wire [             NUM_PORTS-1:0] m_admr_valid,
    output wire [             NUM_PORTS-1:0] m_admr_ok,
    output wire [             NUM_PORTS-1:0] m_admr_quota,
    output wire [ NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell,

    // PAYLOAD
    input  wire [         NUM_PORTS-1:0] s_pl_valid,
    output wire [         NUM_PORTS-1:0] s_pl_ready,
    input  wire [         NUM_PORTS-1:0] s_pl_last,
    input  wire [  NUM_PORTS*DATA_W-1:0] s_pl_data,
    input  wire [NUM_PORTS*DATA_W/8-1:0] s_pl_keep,

    // PACKET OUTCOMES
    input  wire [          NUM_FEEDS-1:0] s_po_valid,
    output wire [          NUM_FEEDS-1:0] s_po_ready,
    input  wire [NUM_FEEDS*`ATK_PO_W-1:0] s_po_data,

    // ABANDONED PACKETS
    input  wire [            NUM_PORTS-1:0] s_abandon_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Upper cell bits are zero in the smaller builds.
    input  wire [NUM_PORTS*`ATK_CELL_W-1:0] s_abandon_cell,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed,
    output wire [            NUM_FEEDS-1:0] feed_abandoned,

    // OUTPUT STREAMS
    output wire [  NUM_FEEDS*DATA_W-1:0] m_axis_tdata,
    output wire [NUM_FEEDS*DATA_W/8-1:0] m_axis_tkeep,
    output wire [         NUM_FEEDS-1:0] m_axis_tvalid,
    input  wire [         NUM_FEEDS-1:0] m_axis_tready,
    output wire [         NUM_FEEDS-1:0] m_axis_tlast,
    output wire [      NUM_FEEDS*64-1:0] m_axis_tuser,

    input  wire [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output wire                           init_done,
    output wire [NUM_FEEDS*`ATK_CO_W-1:0] cnt_out,

    // OCCUPANCY
    input  wire                              snapshot,
    output wire [          `ATK_CELLS_W-1:0] free_cells,
    output wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    output wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer NB = NUM_BUF_BANKS;
  localparam integer ROT_W = $clog2(NB);
  localparam integer CELL_STRIPES = CELL_BEATS / NB;
  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer BANK_DEPTH = NUM_CELLS * CELL_STRIPES;
  localparam integer BANK_AW = $clog2(BANK_DEPTH);
  localparam integer ROTS_W = CELL_STRIPES * ROT_W;
  localparam integer LINK_W = CELL_AW + 9 + ROTS_W;
  localparam integer REC_W = 3 * CELL_AW + ROTS_W + 33;
  localparam integer PORT_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer LANE_IW = PORT_IW;
  localparam integer SKID_W = DATA_W + DATA_W / 8 + 1 + 64;

  // Link record fields, low bits first.
  localparam integer REC_NEXT = CELL_AW;
  localparam integer REC_LAST = 2 * CELL_AW;
  localparam integer REC_HEAD = 2 * CELL_AW + 9 + ROTS_W;
  localparam integer REC_TRUNC = 3 * CELL_AW + 9 + ROTS_W;
  localparam integer REC_UNUSED = 3 * CELL_AW + 10 + ROTS_W;
  localparam integer REC_FEED = 3 * CELL_AW + 19 + ROTS_W;
  localparam integer REC_CELLS = 3 * CELL_AW + 24 + ROTS_W;

  genvar g;
  integer i;

  // BANK SLOT COUNTER
  reg [ROT_W-1:0] tslot_reg;

  always @(posedge clk) begin
    if (rst) begin
      tslot_reg <= {ROT_W{1'b0}};
    end else begin
      tslot_reg <= tslot_reg + 1'b1;
    end
  end

  // ALLOCATOR
  wire [            NUM_PORTS-1:0] writer_room;
  wire [            NUM_PORTS-1:0] writer_adm_valid;
  wire [              CELL_AW-1:0] writer_adm_cell;
  wire [                      8:0] writer_adm_cells;
  wire [          `ATK_FEED_W-1:0] writer_adm_feed;
  wire [         `ATK_CNT16_W-1:0] writer_adm_bytes;
  wire [            NUM_PORTS-1:0] alloc_req;
  wire [            NUM_PORTS-1:0] alloc_grant;
  wire [              CELL_AW-1:0] alloc_cell;
  wire [            NUM_PORTS-1:0] free_valid;
  wire [            NUM_PORTS-1:0] free_ready;
  wire [    NUM_PORTS*CELL_AW-1:0] free_cell;
  wire [NUM_PORTS*`ATK_FEED_W-1:0] free_feed;
  wire [            NUM_PORTS-1:0] free_discard;
  wire                             ret_valid;
  wire [          `ATK_FEED_W-1:0] ret_feed;
  wire [                      8:0] ret_cells;
  wire [         NUM_FEEDS*12-1:0] feed_backlog;
  wire                             size_wr_en;
  wire [              CELL_AW-1:0] size_wr_cell;
  wire [                      8:0] size_wr_cells;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker and the testbench only.
  wire [         NUM_FEEDS*12-1:0] feed_used;
  wire [                     11:0] free_count;
  wire [                     11:0] avail_count;
  // verilator lint_on UNUSEDSIGNAL

  atk_buf_alloc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_FEEDS(NUM_FEEDS),
      .NUM_CELLS(NUM_CELLS)
  ) u_alloc (
      .clk             (clk),
      .rst             (rst),
      .s_adm_valid     (s_adm_valid),
      .s_adm_ready     (s_adm_ready),
      .s_adm_feed      (s_adm_feed),
      .s_adm_bytes     (s_adm_bytes),
      .m_admr_valid    (m_admr_valid),
      .m_admr_ok       (m_admr_ok),
      .m_admr_quota    (m_admr_quota),
      .m_admr_cell     (m_admr_cell),
      .writer_room     (writer_room),
      .writer_adm_valid(writer_adm_valid),
      .writer_adm_cell (writer_adm_cell),
      .writer_adm_cells(writer_adm_cells),
      .writer_adm_feed (writer_adm_feed),
      .writer_adm_bytes(writer_adm_bytes),
      .size_wr_en      (size_wr_en),
      .size_wr_cell    (size_wr_cell),
      .size_wr_cells   (size_wr_cells),
      .alloc_req       (alloc_req),
      .alloc_grant     (alloc_grant),
      .alloc_cell      (alloc_cell),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_cell       (free_cell),
      .free_feed       (free_feed),
      .ret_valid       (ret_valid),
      .ret_feed        (ret_feed),
      .ret_cells       (ret_cells),
      .cfg_feed        (cfg_feed),
      .feed_used       (feed_used),
      .free_count      (free_count),
      .avail_count     (avail_count),
      .init_done       (init_done),
      .snapshot        (snapshot),
      .free_cells      (free_cells),
      .feed_cells      (feed_cells),
      .feed_cells_peak (feed_cells_peak)
  );

  // WRITERS
  wire [        NUM_PORTS-1:0] wr_bank_en;
  wire [NUM_PORTS*BANK_AW-1:0] wr_bank_addr;
  wire [ NUM_PORTS*DATA_W-1:0] wr_bank_data;
  wire [        NUM_PORTS-1:0] link_valid;
  wire [        NUM_PORTS-1:0] link_ready;
  wire [  NUM_PORTS*REC_W-1:0] link_data;

  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_writer
      atk_buf_writer #(
          .PORT         (g),
          .DATA_W       (DATA_W),
          .NUM_CELLS    (NUM_CELLS),
          .NUM_BUF_BANKS(NUM_BUF_BANKS)
      ) u_writer (
          .clk         (clk),
          .rst         (rst),
          .tslot       (tslot_reg),
          .adm_valid   (writer_adm_valid[g]),
          .adm_cell    (writer_adm_cell),
          .adm_cells   (writer_adm_cells),
          .adm_feed    (writer_adm_feed),
          .adm_bytes   (writer_adm_bytes),
          .adm_room    (writer_room[g]),
          .s_pl_valid  (s_pl_valid[g]),
          .s_pl_ready  (s_pl_ready[g]),
          .s_pl_data   (s_pl_data[g*DATA_W+:DATA_W]),
          .s_pl_keep   (s_pl_keep[g*DATA_W/8+:DATA_W/8]),
          .s_pl_last   (s_pl_last[g]),
          .alloc_req   (alloc_req[g]),
          .alloc_grant (alloc_grant[g]),
          .alloc_cell  (alloc_cell),
          .bank_en     (wr_bank_en[g]),
          .bank_addr   (wr_bank_addr[g*BANK_AW+:BANK_AW]),
          .bank_data   (wr_bank_data[g*DATA_W+:DATA_W]),
          .m_link_valid(link_valid[g]),
          .m_link_ready(link_ready[g]),
          .m_link_data (link_data[g*REC_W+:REC_W])
      );
    end
  endgenerate

  // LINK RECORD DRAIN
  wire [NUM_PORTS-1:0] drain_grant;
  wire                 drain_any;
  reg  [  PORT_IW-1:0] drain_index;

  always @* begin
    drain_index = {PORT_IW{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (drain_grant[i]) begin
        drain_index = i[PORT_IW-1:0];
      end
    end
  end

  atk_rr_arb #(
      .N(NUM_PORTS)
  ) drain_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (link_valid),
      .advance    (drain_any),
      .grant      (drain_grant),
      .grant_valid(drain_any)
  );

  assign link_ready = drain_grant;

  reg             dr_valid_reg;
  reg [REC_W-1:0] dr_rec_reg;

  always @(posedge clk) begin
    if (rst) begin
      dr_valid_reg <= 1'b0;
      dr_rec_reg   <= {REC_W{1'b0}};
    end else begin
      dr_valid_reg <= drain_any;
      if (drain_any) begin
        dr_rec_reg <= link_data[drain_index*REC_W+:REC_W];
      end
    end
  end

  wire [    CELL_AW-1:0] dr_cell = dr_rec_reg[CELL_AW-1:0];
  wire [     LINK_W-1:0] dr_link = dr_rec_reg[REC_NEXT+:LINK_W];
  wire                   dr_last = dr_rec_reg[REC_LAST];
  wire [    CELL_AW-1:0] dr_head = dr_rec_reg[REC_HEAD+:CELL_AW];
  wire                   dr_trunc = dr_rec_reg[REC_TRUNC];
  wire [            8:0] dr_unused = dr_rec_reg[REC_UNUSED+:9];
  wire [`ATK_FEED_W-1:0] dr_feed = dr_rec_reg[REC_FEED+:`ATK_FEED_W];
  wire [            8:0] dr_cells = dr_rec_reg[REC_CELLS+:9];

  wire                   done_valid = dr_valid_reg & dr_last;

  assign ret_valid = done_valid & (dr_unused != 9'd0);
  assign ret_feed  = dr_feed;
  assign ret_cells = dr_unused;

  // QUEUE MANAGER
  wire [            NUM_FEEDS-1:0] head_ready;
  wire [            NUM_FEEDS-1:0] head_zero;
  wire [            NUM_PORTS-1:0] discard_ready;
  wire [            NUM_PORTS-1:0] pop_req;
  wire [NUM_PORTS*`ATK_FEED_W-1:0] pop_feed;
  wire [            NUM_PORTS-1:0] pop_discard;
  wire [            NUM_PORTS-1:0] pop_grant;
  wire [            NUM_PORTS-1:0] pop_rsp_valid;
  wire [            `ATK_PO_W-1:0] pop_rsp_data;
  wire                             pop_rsp_trunc;
  wire [          `ATK_FEED_W-1:0] pop_rsp_feed;
  wire [            NUM_FEEDS-1:0] queue_abandoned;
  wire [    NUM_PORTS*CELL_AW-1:0] abandon_cell;

  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_abandon_cell
      assign abandon_cell[g*CELL_AW+:CELL_AW] = s_abandon_cell[g*`ATK_CELL_W+:CELL_AW];
    end
  endgenerate

  atk_buf_queue #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_FEEDS(NUM_FEEDS),
      .NUM_CELLS(NUM_CELLS)
  ) u_queue (
      .clk            (clk),
      .rst            (rst),
      .s_po_valid     (s_po_valid),
      .s_po_ready     (s_po_ready),
      .s_po_data      (s_po_data),
      .s_abandon_valid(s_abandon_valid),
      .s_abandon_cell (abandon_cell),
      .s_abandon_feed (s_abandon_feed),
      .cfg_feed       (cfg_feed),
      .done_valid     (done_valid),
      .done_cell      (dr_head),
      .done_feed      (dr_feed),
      .done_trunc     (dr_trunc),
      .done_cells     (dr_cells),
      .size_wr_en     (size_wr_en),
      .size_wr_cell   (size_wr_cell),
      .size_wr_cells  (size_wr_cells),
      .pop_req        (pop_req),
      .pop_feed       (pop_feed),
      .pop_discard    (pop_discard),
      .pop_grant      (pop_grant),
      .pop_rsp_valid  (pop_rsp_valid),
      .pop_rsp_data   (pop_rsp_data),
      .pop_rsp_trunc  (pop_rsp_trunc),
      .pop_rsp_feed   (pop_rsp_feed),
      .head_ready     (head_ready),
      .head_zero      (head_zero),
      .discard_ready  (discard_ready),
      .backlog        (feed_backlog),
      .abandoned      (queue_abandoned)
  );

  // READER LANES
  wire [                    NUM_PORTS-1:0] rd_bank_en;
  wire [            NUM_PORTS*BANK_AW-1:0] rd_bank_addr;
  wire [             NUM_PORTS*DATA_W-1:0] rd_bank_data;
  wire [                    NUM_PORTS-1:0] lane_valid;
  wire [        NUM_PORTS*`ATK_FEED_W-1:0] lane_feed;
  wire [             NUM_PORTS*DATA_W-1:0] lane_data;
  wire [           NUM_PORTS*DATA_W/8-1:0] lane_keep;
  wire [                    NUM_PORTS-1:0] lane_last;
  wire [                 NUM_PORTS*64-1:0] lane_user;
  wire [                  NUM_FEEDS*3-1:0] skid_count;
  wire [NUM_PORTS*NUM_FEEDS*`ATK_CO_W-1:0] lane_cnt;
  wire [                    NUM_PORTS-1:0] walk_abandoned;
  wire [                    NUM_PORTS-1:0] walk_freed;
  wire [        NUM_PORTS*`ATK_FEED_W-1:0] walk_feed;

  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_lane
      atk_out_lane #(
          .LANE         (g),
          .NUM_PORTS    (NUM_PORTS),
          .DATA_W       (DATA_W),
          .NUM_FEEDS    (NUM_FEEDS),
          .NUM_CELLS    (NUM_CELLS),
          .NUM_BUF_BANKS(NUM_BUF_BANKS)
      ) u_lane (
          .clk           (clk),
          .rst           (rst),
          .tslot         (tslot_reg),
          .cfg_feed      (cfg_feed),
          .feed_backlog  (feed_backlog),
          .head_ready    (head_ready),
          .head_zero     (head_zero),
          .discard_ready (discard_ready[g]),
          .pop_req       (pop_req[g]),
          .pop_feed      (pop_feed[g*`ATK_FEED_W+:`ATK_FEED_W]),
          .pop_discard   (pop_discard[g]),
          .pop_grant     (pop_grant[g]),
          .pop_rsp_valid (pop_rsp_valid[g]),
          .pop_rsp_data  (pop_rsp_data),
          .pop_rsp_trunc (pop_rsp_trunc),
          .pop_rsp_feed  (pop_rsp_feed),
          .link_wr_en    (dr_valid_reg),
          .link_wr_addr  (dr_cell),
          .link_wr_data  (dr_link),
          .bank_rd_en    (rd_bank_en[g]),
          .bank_rd_addr  (rd_bank_addr[g*BANK_AW+:BANK_AW]),
          .bank_rd_data  (rd_bank_data[g*DATA_W+:DATA_W]),
          .free_valid    (free_valid[g]),
          .free_ready    (free_ready[g]),
          .free_cell     (free_cell[g*CELL_AW+:CELL_AW]),
          .free_feed     (free_feed[g*`ATK_FEED_W+:`ATK_FEED_W]),
          .free_discard  (free_discard[g]),
          .out_valid     (lane_valid[g]),
          .out_feed      (lane_feed[g*`ATK_FEED_W+:`ATK_FEED_W]),
          .out_data      (lane_data[g*DATA_W+:DATA_W]),
          .out_keep      (lane_keep[g*DATA_W/8+:DATA_W/8]),
          .out_last      (lane_last[g]),
          .out_user      (lane_user[g*64+:64]),
          .skid_count    (skid_count),
          .walk_abandoned(walk_abandoned[g]),
          .walk_freed    (walk_freed[g]),
          .walk_feed     (walk_feed[g*`ATK_FEED_W+:`ATK_FEED_W]),
          .cnt_out       (lane_cnt[g*NUM_FEEDS*`ATK_CO_W+:NUM_FEEDS*`ATK_CO_W])
      );
    end
  endgenerate

  // BANKS
  // Writer p owns bank (t + p) mod NB and lane q owns bank (t + NUM_PORTS + q)
  // mod NB, so each bank sees at most one access a cycle.
  reg [ROT_W-1:0] tslot_prev_reg;
  wire [NB*DATA_W-1:0] bank_rd_data;

  always @(posedge clk) begin
    if (rst) begin
      tslot_prev_reg <= {ROT_W{1'b0}};
    end else begin
      tslot_prev_reg <= tslot_reg;
    end
  end

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_bank
      wire [  ROT_W-1:0] owner = g[ROT_W-1:0] - tslot_reg;
      reg                bank_en;
      reg                bank_we;
      reg  [BANK_AW-1:0] bank_addr;
      reg  [ DATA_W-1:0] bank_wdata;

      always @* begin
        bank_en    = 1'b0;
        bank_we    = 1'b0;
        bank_addr  = {BANK_AW{1'b0}};
        bank_wdata = wr_bank_data[0+:DATA_W];
        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          if (owner == i[ROT_W-1:0]) begin
            bank_en    = wr_bank_en[i];
            bank_we    = 1'b1;
            bank_addr  = wr_bank_addr[i*BANK_AW+:BANK_AW];
            bank_wdata = wr_bank_data[i*DATA_W+:DATA_W];
          end
          if (owner == i[ROT_W-1:0] + NUM_PORTS[ROT_W-1:0]) begin
            bank_en   = rd_bank_en[i];
            bank_we   = 1'b0;
            bank_addr = rd_bank_addr[i*BANK_AW+:BANK_AW];
          end
        end
      end

      atk_ram_1rw #(
          .WIDTH(DATA_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk    (clk),
          .en     (bank_en),
          .we     (bank_we),
          .addr   (bank_addr),
          .wr_data(bank_wdata),
          .rd_data(bank_rd_data[g*DATA_W+:DATA_W])
      );
    end
  endgenerate

  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_lane_data
      wire [ROT_W-1:0] source = tslot_prev_reg + NUM_PORTS[ROT_W-1:0] + g[ROT_W-1:0];
      assign rd_bank_data[g*DATA_W+:DATA_W] = bank_rd_data[source*DATA_W+:DATA_W];
    end
  endgenerate

  // OUTPUT SKIDS
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_skid
      // verilator lint_off UNUSEDSIGNAL
      // Only the lane field selects the source of this skid.
      wire [`ATK_FT_W-1:0] entry = cfg_feed[g*`ATK_FT_W+:`ATK_FT_W];
      wire [`ATK_LANE_W-1:0] lane_field = entry[`ATK_FT_LANE];
      // verilator lint_on UNUSEDSIGNAL
      wire [LANE_IW-1:0] lane = lane_field[LANE_IW-1:0];
      wire push = lane_valid[lane] & (lane_feed[lane*`ATK_FEED_W+:`ATK_FEED_W] == g);
      wire [SKID_W-1:0] beat = {
        lane_user[lane*64+:64],
        lane_last[lane],
        lane_keep[lane*DATA_W/8+:DATA_W/8],
        lane_data[lane*DATA_W+:DATA_W]
      };
      wire [SKID_W-1:0] head;
      wire skid_valid;

      // verilator lint_off PINCONNECTEMPTY
      // The lane never pushes without credit, so s_ready is not needed.
      atk_fifo #(
          .WIDTH(SKID_W),
          .DEPTH(4)
      ) u_skid (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push),
          .s_ready(),
          .s_data (beat),
          .m_valid(skid_valid),
          .m_ready(m_axis_tready[g] && !rst),
          .m_data (head),
          .count  (skid_count[g*3+:3])
      );
      // verilator lint_on PINCONNECTEMPTY

      // The skid register clears a cycle after rst rises.
      assign m_axis_tvalid[g]                   = skid_valid && !rst;
      assign m_axis_tdata[g*DATA_W+:DATA_W]     = head[0+:DATA_W];
      assign m_axis_tkeep[g*DATA_W/8+:DATA_W/8] = head[DATA_W+:DATA_W/8];
      assign m_axis_tlast[g]                    = head[DATA_W+DATA_W/8];
      assign m_axis_tuser[g*64+:64]             = head[DATA_W+DATA_W/8+1+:64];
    end
  endgenerate

  // ABANDONED PACKETS PER FEED
  // Set from a port's mark until the last cell of the packet is on the free
  // list. A cell that the walker has freed waits in its lane's free queue for
  // the allocator, and is counted for its feed until the allocator takes it.
  localparam integer FREEING_W = $clog2(4 * NUM_PORTS + 1);

  reg [NUM_FEEDS-1:0] walk_any;
  reg [NUM_FEEDS-1:0] freeing_any;
  reg [NUM_FEEDS-1:0] abandoned_reg;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_freeing
      reg [FREEING_W-1:0] freeing_reg;
      reg [FREEING_W-1:0] freeing_up;
      reg [FREEING_W-1:0] freeing_down;

      always @* begin : freeing_steps
        integer lane;
        freeing_up   = {FREEING_W{1'b0}};
        freeing_down = {FREEING_W{1'b0}};
        for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
          if (walk_freed[lane] && walk_feed[lane*`ATK_FEED_W+:FEED_IW] == g) begin
            freeing_up = freeing_up + 1'b1;
          end
          if (free_valid[lane] && free_ready[lane] && free_discard[lane] &&
              free_feed[lane*`ATK_FEED_W+:FEED_IW] == g) begin
            freeing_down = freeing_down + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          freeing_reg <= {FREEING_W{1'b0}};
        end else begin
          freeing_reg <= freeing_reg + freeing_up - freeing_down;
        end
      end

      always @* begin
        freeing_any[g] = freeing_reg != {FREEING_W{1'b0}};
      end
    end
  endgenerate

  always @* begin
    walk_any = {NUM_FEEDS{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (walk_abandoned[i]) begin
        walk_any[walk_feed[i*`ATK_FEED_W+:FEED_IW]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      abandoned_reg <= {NUM_FEEDS{1'b0}};
    end else begin
      abandoned_reg <= queue_abandoned | walk_any | freeing_any;
    end
  end

  assign feed_abandoned = abandoned_reg;

  // COUNTERS
  reg [NUM_FEEDS*`ATK_CO_W-1:0] cnt_any;

  always @* begin
    cnt_any = {NUM_FEEDS * `ATK_CO_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      cnt_any = cnt_any | lane_cnt[i*NUM_FEEDS*`ATK_CO_W+:NUM_FEEDS*`ATK_CO_W];
    end
  end

  assign cnt_out = cnt_any;

endmodule
