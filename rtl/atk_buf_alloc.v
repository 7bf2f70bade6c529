// Packet buffer cell allocator: free list, admission and per-feed cell accounting.
`include "atk_defs.vh"

module atk_buf_alloc #(
    parameter integer NUM_PORTS = 8,
    parameter integer NUM_FEEDS = 32,
    parameter integer NUM_CELLS = 1024
) (
    input wire clk,
    input wire rst,

    // ADMISSION REQUESTS
    input  wire [             NUM_PORTS-1:0] s_adm_valid,
    output wire [             NUM_PORTS-1:0] s_adm_ready,
    input  wire [ NUM_PORTS*`ATK_FEED_W-1:0] s_adm_feed,
    input  wire [NUM_PORTS*`ATK_CNT16_W-1:0] s_adm_bytes,
    output reg  [             NUM_PORTS-1:0] m_admr_valid,
    output reg  [             NUM_PORTS-1:0] m_admr_ok,
    output reg  [             NUM_PORTS-1:0] m_admr_quota,
    output reg  [ NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell,

    // ADMITTED PACKETS TO THE WRITERS
    input  wire [        NUM_PORTS-1:0] writer_room,
    output reg  [        NUM_PORTS-1:0] writer_adm_valid,
    output reg  [$clog2(NUM_CELLS)-1:0] writer_adm_cell,
    output reg  [                  8:0] writer_adm_cells,
    output reg  [      `ATK_FEED_W-1:0] writer_adm_feed,
    output reg  [     `ATK_CNT16_W-1:0] writer_adm_bytes,

    // RESERVED CELLS OF EACH ADMITTED PACKET
    output reg                         size_wr_en,
    output reg [$clog2(NUM_CELLS)-1:0] size_wr_cell,
    output reg [                  8:0] size_wr_cells,

    // FOLLOW-ON CELLS FOR THE WRITERS
    input  wire [        NUM_PORTS-1:0] alloc_req,
    output wire [        NUM_PORTS-1:0] alloc_grant,
    output wire [$clog2(NUM_CELLS)-1:0] alloc_cell,

    // FREED CELLS FROM THE LANES
    input  wire [                  NUM_PORTS-1:0] free_valid,
    output wire [                  NUM_PORTS-1:0] free_ready,
    input  wire [NUM_PORTS*$clog2(NUM_CELLS)-1:0] free_cell,
    input  wire [      NUM_PORTS*`ATK_FEED_W-1:0] free_feed,

    // RESERVED CELLS RETURNED BY A TRUNCATED PACKET
    input wire                   ret_valid,
    input wire [`ATK_FEED_W-1:0] ret_feed,
    input wire [            8:0] ret_cells,

    input  wire [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output wire [       NUM_FEEDS*12-1:0] feed_used,
    output wire [                   11:0] free_count,
    output wire [                   11:0] avail_count,
    output wire                           init_done,

    // OCCUPANCY FOR THE REGISTERS
    input  wire                              snapshot,
    output wire [          `ATK_CELLS_W-1:0] free_cells,
    output wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    output wire [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak
);

  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer CNT_W = 12;  // accounting width, enough for every build
  localparam integer CELLS_W = `ATK_CELLS_W;
  localparam integer PORT_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer PF_DEPTH = 4;
  localparam [CELL_AW-1:0] LAST_CELL = NUM_CELLS[CELL_AW-1:0] - 1'b1;

  // FREE LIST STATE
  reg     [  CELL_AW-1:0] fl_wr_ptr_reg;
  reg     [  CELL_AW-1:0] fl_rd_ptr_reg;
  reg     [    CNT_W-1:0] fl_count_reg;  // cells in the RAM part
  reg                     init_busy_reg;
  reg     [  CELL_AW-1:0] init_cell_reg;
  reg                     init_done_reg;

  // Prefetch registers in front of the free list RAM, so a cell can be
  // handed out in the cycle it is asked for.
  reg     [  CELL_AW-1:0] pf_cell_reg                            [0:PF_DEPTH-1];
  reg     [          2:0] pf_count_reg;
  reg                     pf_pending_reg;
  wire    [  CELL_AW-1:0] fl_rd_data;

  // FREE PUSH ARBITRATION
  wire    [NUM_PORTS-1:0] free_grant;
  wire                    free_any;
  reg     [  PORT_IW-1:0] free_index;
  integer                 i;

  always @* begin
    free_index = {PORT_IW{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (free_grant[i]) begin
        free_index = i[PORT_IW-1:0];
      end
    end
  end

  atk_rr_arb #(
      .N(NUM_PORTS)
  ) free_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (free_valid & {NUM_PORTS{init_done_reg}}),
      .advance    (free_any),
      .grant      (free_grant),
      .grant_valid(free_any)
  );

  assign free_ready = free_grant & {NUM_PORTS{init_done_reg}};

  wire free_push = free_any & init_done_reg;
  wire [CELL_AW-1:0] free_push_cell = free_cell[free_index*CELL_AW+:CELL_AW];
  wire [`ATK_FEED_W-1:0] free_push_feed = free_feed[free_index*`ATK_FEED_W+:`ATK_FEED_W];

  wire fl_push = init_busy_reg | free_push;
  wire [CELL_AW-1:0] fl_push_cell = init_busy_reg ? init_cell_reg : free_push_cell;

  // FREE LIST RAM
  wire                   fl_issue = (fl_count_reg != {CNT_W{1'b0}}) &&
                                    (pf_count_reg + {2'b0, pf_pending_reg} < PF_DEPTH[2:0]);

  atk_ram_1r1w #(
      .WIDTH(CELL_AW),
      .DEPTH(NUM_CELLS)
  ) free_list_ram (
      .clk    (clk),
      .wr_en  (fl_push),
      .wr_addr(fl_wr_ptr_reg),
      .wr_data(fl_push_cell),
      .rd_en  (fl_issue),
      .rd_addr(fl_rd_ptr_reg),
      .rd_data(fl_rd_data)
  );

  // ADMISSION STAGE A
  wire [NUM_PORTS-1:0] adm_grant;
  wire                 adm_any;
  reg  [  PORT_IW-1:0] adm_index;

  always @* begin
    adm_index = {PORT_IW{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (adm_grant[i]) begin
        adm_index = i[PORT_IW-1:0];
      end
    end
  end

  reg                     dec_valid_reg;
  reg  [     PORT_IW-1:0] dec_port_reg;
  reg  [ `ATK_FEED_W-1:0] dec_feed_reg;
  reg  [   NUM_FEEDS-1:0] dec_hot_reg;  // dec_feed_reg decoded
  reg  [             8:0] dec_cells_reg;
  reg  [`ATK_CNT16_W-1:0] dec_bytes_reg;
  wire                    dec_hold;
  wire                    dec_take = ~dec_valid_reg | ~dec_hold;
  wire                    adm_accept = adm_any & init_done_reg & dec_take;

  atk_rr_arb #(
      .N(NUM_PORTS)
  ) adm_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (s_adm_valid & writer_room),
      .advance    (adm_accept),
      .grant      (adm_grant),
      .grant_valid(adm_any)
  );

  assign s_adm_ready = adm_grant & {NUM_PORTS{init_done_reg & dec_take}};

  wire [`ATK_CNT16_W-1:0] req_bytes = s_adm_bytes[adm_index*`ATK_CNT16_W+:`ATK_CNT16_W];
  wire [8:0] req_cells = (req_bytes == {`ATK_CNT16_W{1'b0}}) ? 9'd1 :
      {1'b0, req_bytes[15:8]} + {8'b0, req_bytes[7:0] != 8'd0};
  wire [`ATK_FEED_W-1:0] req_feed = s_adm_feed[adm_index*`ATK_FEED_W+:`ATK_FEED_W];
  wire [NUM_FEEDS-1:0] req_hot;

  genvar g;
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_req_hot
      assign req_hot[g] = (req_feed == g);
    end
  endgenerate

  // ADMISSION STAGE B
  // Each feed's count plus the requested cells is compared with its quota
  // beside the decision, and the registered one-hot feed only picks the result,
  // so that no select sits ahead of the add on the way to s_adm_ready.
  reg [CNT_W-1:0] used_reg[0:NUM_FEEDS-1];
  reg [CNT_W-1:0] avail_reg;
  wire [NUM_FEEDS*11-1:0] adm_quota;
  wire [NUM_FEEDS-1:0] feed_quota_ok;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_quota
      // verilator lint_off UNUSEDSIGNAL
      // Only the admission quota of the feed table is read here.
      wire [`ATK_FT_W-1:0] entry = cfg_feed[g*`ATK_FT_W+:`ATK_FT_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [CNT_W-1:0] need = used_reg[g] + {3'b0, dec_cells_reg};
      assign adm_quota[g*11+:11] = entry[`ATK_FT_ADM_QUOTA];
      assign feed_quota_ok[g] = (need <= {1'b0, adm_quota[g*11+:11]});
    end
  endgenerate

  // A request asks for one cell or more, so a feed outside the table fails
  // its quota here as it did against a zero count and quota.
  wire dec_quota_ok = |(dec_hot_reg & feed_quota_ok);
  wire dec_cells_ok = ({3'b0, dec_cells_reg} <= avail_reg);
  wire dec_ok = dec_quota_ok & dec_cells_ok;
  wire pf_empty = (pf_count_reg == 3'd0);

  assign dec_hold = dec_valid_reg & dec_ok & pf_empty;

  wire                 dec_fire = dec_valid_reg & ~dec_hold;
  wire                 dec_take_cell = dec_fire & dec_ok;

  // WRITER GRANTS
  wire [NUM_PORTS-1:0] wr_grant;
  wire                 wr_any;
  wire                 wr_take = wr_any & ~pf_empty & ~dec_take_cell;

  atk_rr_arb #(
      .N(NUM_PORTS)
  ) alloc_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (alloc_req),
      .advance    (wr_take),
      .grant      (wr_grant),
      .grant_valid(wr_any)
  );

  assign alloc_grant = wr_grant & {NUM_PORTS{wr_take}};
  assign alloc_cell  = pf_cell_reg[0];

  wire               pf_pop = dec_take_cell | wr_take;

  // PREFETCH QUEUE
  reg  [        2:0] pf_count_next;
  reg  [CELL_AW-1:0] pf_cell_next                     [0:PF_DEPTH-1];
  reg  [        1:0] pf_fill_slot;

  always @* begin
    for (i = 0; i < PF_DEPTH; i = i + 1) begin
      pf_cell_next[i] = pf_cell_reg[i];
    end
    pf_count_next = pf_count_reg - {2'b0, pf_pop};
    if (pf_pop) begin
      for (i = 0; i < PF_DEPTH - 1; i = i + 1) begin
        pf_cell_next[i] = pf_cell_reg[i+1];
      end
    end
    pf_fill_slot = pf_count_next[1:0];
    if (pf_pending_reg) begin
      pf_cell_next[pf_fill_slot] = fl_rd_data;
      pf_count_next = pf_count_next + 3'd1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PF_DEPTH; i = i + 1) begin
      pf_cell_reg[i] <= pf_cell_next[i];
    end
    if (rst) begin
      pf_count_reg   <= 3'd0;
      pf_pending_reg <= 1'b0;
    end else begin
      pf_count_reg   <= pf_count_next;
      pf_pending_reg <= fl_issue;
    end
  end

  // FREE LIST POINTERS AND INITIAL FILL
  always @(posedge clk) begin
    if (rst) begin
      fl_wr_ptr_reg <= {CELL_AW{1'b0}};
      fl_rd_ptr_reg <= {CELL_AW{1'b0}};
      fl_count_reg  <= {CNT_W{1'b0}};
      init_busy_reg <= 1'b1;
      init_cell_reg <= {CELL_AW{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      if (fl_push) begin
        fl_wr_ptr_reg <= (fl_wr_ptr_reg == LAST_CELL) ? {CELL_AW{1'b0}} : fl_wr_ptr_reg + 1'b1;
      end
      if (fl_issue) begin
        fl_rd_ptr_reg <= (fl_rd_ptr_reg == LAST_CELL) ? {CELL_AW{1'b0}} : fl_rd_ptr_reg + 1'b1;
      end
      fl_count_reg <= fl_count_reg + {{(CNT_W - 1) {1'b0}}, fl_push} -
          {{(CNT_W - 1) {1'b0}}, fl_issue};
      if (init_busy_reg) begin
        init_cell_reg <= init_cell_reg + 1'b1;
        if (init_cell_reg == LAST_CELL) begin
          init_busy_reg <= 1'b0;
          init_done_reg <= 1'b1;
        end
      end
    end
  end

  // ADMISSION PIPELINE
  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg    <= 1'b0;
      dec_port_reg     <= {PORT_IW{1'b0}};
      dec_feed_reg     <= {`ATK_FEED_W{1'b0}};
      dec_hot_reg      <= {NUM_FEEDS{1'b0}};
      dec_cells_reg    <= 9'd0;
      dec_bytes_reg    <= {`ATK_CNT16_W{1'b0}};
      m_admr_valid     <= {NUM_PORTS{1'b0}};
      m_admr_ok        <= {NUM_PORTS{1'b0}};
      m_admr_quota     <= {NUM_PORTS{1'b0}};
      m_admr_cell      <= {NUM_PORTS * `ATK_CELL_W{1'b0}};
      writer_adm_valid <= {NUM_PORTS{1'b0}};
      writer_adm_cell  <= {CELL_AW{1'b0}};
      writer_adm_cells <= 9'd0;
      writer_adm_feed  <= {`ATK_FEED_W{1'b0}};
      writer_adm_bytes <= {`ATK_CNT16_W{1'b0}};
      size_wr_en       <= 1'b0;
      size_wr_cell     <= {CELL_AW{1'b0}};
      size_wr_cells    <= 9'd0;
    end else begin
      size_wr_en    <= dec_take_cell;
      size_wr_cell  <= pf_cell_reg[0];
      size_wr_cells <= dec_cells_reg;
      if (dec_take) begin
        dec_valid_reg <= adm_accept;
        if (adm_accept) begin
          dec_port_reg  <= adm_index;
          dec_feed_reg  <= req_feed;
          dec_hot_reg   <= req_hot;
          dec_cells_reg <= req_cells;
          dec_bytes_reg <= req_bytes;
        end
      end

      m_admr_valid     <= {NUM_PORTS{1'b0}};
      writer_adm_valid <= {NUM_PORTS{1'b0}};
      if (dec_fire) begin
        m_admr_valid[dec_port_reg] <= 1'b1;
        m_admr_ok[dec_port_reg] <= dec_ok;
        m_admr_quota[dec_port_reg] <= ~dec_quota_ok;
        m_admr_cell[dec_port_reg*`ATK_CELL_W+:`ATK_CELL_W] <=
            dec_ok ? {{(`ATK_CELL_W - CELL_AW) {1'b0}}, pf_cell_reg[0]} : {`ATK_CELL_W{1'b0}};
        writer_adm_valid[dec_port_reg] <= dec_ok;
      end
      writer_adm_cell  <= pf_cell_reg[0];
      writer_adm_cells <= dec_cells_reg;
      writer_adm_feed  <= dec_feed_reg;
      writer_adm_bytes <= dec_bytes_reg;
    end
  end

  // CELL ACCOUNTING
  // The admitted cells are added last, so the decision only selects between
  // two counts that are ready before it.
  integer f;
  reg [CNT_W-1:0] used_next[0:NUM_FEEDS-1];

  always @* begin
    for (f = 0; f < NUM_FEEDS; f = f + 1) begin
      used_next[f] = used_reg[f];
      if (free_push && free_push_feed == f[`ATK_FEED_W-1:0]) begin
        used_next[f] = used_next[f] - 1'b1;
      end
      if (ret_valid && ret_feed == f[`ATK_FEED_W-1:0]) begin
        used_next[f] = used_next[f] - {3'b0, ret_cells};
      end
      if (dec_take_cell && dec_hot_reg[f]) begin
        used_next[f] = used_next[f] + {3'b0, dec_cells_reg};
      end
    end
  end

  wire [CNT_W-1:0] avail_kept = avail_reg + {{(CNT_W - 1) {1'b0}}, fl_push} +
      (ret_valid ? {3'b0, ret_cells} : {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      avail_reg <= {CNT_W{1'b0}};
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        used_reg[f] <= {CNT_W{1'b0}};
      end
    end else begin
      avail_reg <= dec_take_cell ? avail_kept - {3'b0, dec_cells_reg} : avail_kept;
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        used_reg[f] <= used_next[f];
      end
    end
  end

  // OCCUPANCY
  // The peak compares with the count the output register takes, not with the
  // next count, so it stays off the admission path and never reads below it.
  reg [CELLS_W-1:0] free_cells_reg;
  reg [CELLS_W-1:0] cells_reg[0:NUM_FEEDS-1];
  reg [CELLS_W-1:0] peak_reg[0:NUM_FEEDS-1];

  always @(posedge clk) begin
    if (rst) begin
      free_cells_reg <= {CELLS_W{1'b0}};
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        cells_reg[f] <= {CELLS_W{1'b0}};
        peak_reg[f]  <= {CELLS_W{1'b0}};
      end
    end else begin
      free_cells_reg <= avail_reg[CELLS_W-1:0];
      for (f = 0; f < NUM_FEEDS; f = f + 1) begin
        cells_reg[f] <= used_reg[f][CELLS_W-1:0];
        if (snapshot || used_reg[f][CELLS_W-1:0] > peak_reg[f]) begin
          peak_reg[f] <= used_reg[f][CELLS_W-1:0];
        end
      end
    end
  end

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_used
      assign feed_used[g*CNT_W+:CNT_W] = used_reg[g];
      assign feed_cells[g*CELLS_W+:CELLS_W] = cells_reg[g];
      assign feed_cells_peak[g*CELLS_W+:CELLS_W] = peak_reg[g];
    end
  endgenerate

  assign free_cells  = free_cells_reg;

  assign free_count  = fl_count_reg + {9'b0, pf_count_reg} + {{(CNT_W - 1) {1'b0}}, pf_pending_reg};
  assign avail_count = avail_reg;
  assign init_done   = init_done_reg;

endmodule
