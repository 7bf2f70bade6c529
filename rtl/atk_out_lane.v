// Reader lane: gathers cells of its feeds from the banks and streams them per feed.
`include "atk_defs.vh"

module atk_out_lane #(
    parameter integer LANE          = 0,
    parameter integer NUM_PORTS     = 8,
    parameter integer DATA_W        = 128,
    parameter integer NUM_FEEDS     = 32,
    parameter integer NUM_CELLS     = 1024,
    parameter integer NUM_BUF_BANKS = 16,
    parameter integer LANE_SLOTS    = 8,
    parameter integer FEED_SLOTS    = 4,
    parameter integer READ_WINDOW   = 4
) (
    input wire clk,
    input wire rst,

    input wire [$clog2(NUM_BUF_BANKS)-1:0] tslot,
    input wire [  NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    input wire [         NUM_FEEDS*12-1:0] feed_backlog,

    // DELIVERY LISTS
    input  wire [  NUM_FEEDS-1:0] head_ready,
    input  wire [  NUM_FEEDS-1:0] head_zero,
    output wire                   pop_req,
    output wire [`ATK_FEED_W-1:0] pop_feed,
    input  wire                   pop_grant,
    input  wire                   pop_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Held and line bits belong to the held lists, not to streaming.
    input  wire [  `ATK_PO_W-1:0] pop_rsp_data,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   pop_rsp_trunc,

    // LINK RAM WRITES FROM THE WRITERS
    input wire link_wr_en,
    input wire [$clog2(NUM_CELLS)-1:0] link_wr_addr,
    input wire [$clog2(
NUM_CELLS
)+9+(256/(DATA_W/8)/NUM_BUF_BANKS)*$clog2(
NUM_BUF_BANKS
)-1:0] link_wr_data,

    // BANK READ ON THIS LANE'S SLOT
    output wire                                                        bank_rd_en,
    output wire [$clog2(NUM_CELLS*(256/(DATA_W/8))/NUM_BUF_BANKS)-1:0] bank_rd_addr,
    input  wire [                                          DATA_W-1:0] bank_rd_data,

    // FREED CELLS
    output wire                         free_valid,
    input  wire                         free_ready,
    output wire [$clog2(NUM_CELLS)-1:0] free_cell,
    output wire [      `ATK_FEED_W-1:0] free_feed,

    // OUTPUT BEATS TO THE FEED SKIDS
    output reg                    out_valid,
    output reg  [`ATK_FEED_W-1:0] out_feed,
    output wire [     DATA_W-1:0] out_data,
    output reg  [   DATA_W/8-1:0] out_keep,
    output reg                    out_last,
    output reg  [           63:0] out_user,
    input  wire [NUM_FEEDS*3-1:0] skid_count,

    output reg [NUM_FEEDS*`ATK_CO_W-1:0] cnt_out
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BB_W = $clog2(BEAT_BYTES);
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer BEAT_W = $clog2(CELL_BEATS);
  localparam integer NB = NUM_BUF_BANKS;
  localparam integer ROT_W = $clog2(NB);
  localparam integer CELL_STRIPES = CELL_BEATS / NB;
  localparam integer STRIPE_W = (CELL_STRIPES > 1) ? $clog2(CELL_STRIPES) : 1;
  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer BANK_AW = $clog2(NUM_CELLS * CELL_STRIPES);
  localparam integer ROTS_W = CELL_STRIPES * ROT_W;
  localparam integer LINK_W = CELL_AW + 9 + ROTS_W;
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer LANE_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer SLOT_W = $clog2(LANE_SLOTS);
  localparam integer FS_W = $clog2(FEED_SLOTS + 1);
  localparam integer WIN_W = $clog2(READ_WINDOW + 1);
  localparam integer OUT_AW = SLOT_W + BEAT_W;
  localparam integer USER_W = 35;

  localparam integer WI_W = (READ_WINDOW > 1) ? $clog2(READ_WINDOW) : 1;
  localparam integer LANE_OFFSET = NUM_PORTS + LANE;

  localparam [ROT_W-1:0] LANE_SLOT = LANE_OFFSET[ROT_W-1:0];
  localparam [LANE_IW-1:0] LANE_ID = LANE[LANE_IW-1:0];
  localparam [FS_W-1:0] FEED_SLOT_LIMIT = FEED_SLOTS[FS_W-1:0];
  localparam [WIN_W-1:0] WIN_LIMIT = READ_WINDOW[WIN_W-1:0];

  integer i;
  genvar g;

  // FEED CONFIGURATION
  wire [NUM_FEEDS-1:0] mine;
  wire [NUM_FEEDS-1:0] out_en;
  wire [NUM_FEEDS-1:0] over_quota;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_cfg
      // verilator lint_off UNUSEDSIGNAL
      // Lane, output enable and output quota are the only fields read here.
      wire [`ATK_FT_W-1:0] entry = cfg_feed[g*`ATK_FT_W+:`ATK_FT_W];
      wire [`ATK_LANE_W-1:0] lane_field = entry[`ATK_FT_LANE];
      // verilator lint_on UNUSEDSIGNAL
      wire [10:0] quota = entry[`ATK_FT_OUT_QUOTA];
      assign mine[g]       = (lane_field[LANE_IW-1:0] == LANE_ID);
      assign out_en[g]     = entry[`ATK_FT_OUT_EN];
      assign over_quota[g] = (feed_backlog[g*12+:12] > {1'b0, quota});
    end
  endgenerate

  // PER-FEED STATE
  reg                    cur_active_reg [ 0:NUM_FEEDS-1];
  reg                    cur_wait_reg   [ 0:NUM_FEEDS-1];
  reg                    cur_first_reg  [ 0:NUM_FEEDS-1];
  reg  [    CELL_AW-1:0] cur_cell_reg   [ 0:NUM_FEEDS-1];
  reg  [     USER_W-1:0] cur_user_reg   [ 0:NUM_FEEDS-1];
  reg                    gap_pend_reg   [ 0:NUM_FEEDS-1];
  reg  [     SLOT_W-1:0] sl_head_reg    [ 0:NUM_FEEDS-1];
  reg  [     SLOT_W-1:0] sl_tail_reg    [ 0:NUM_FEEDS-1];
  reg  [       FS_W-1:0] sl_count_reg   [ 0:NUM_FEEDS-1];
  reg  [     BEAT_W-1:0] st_beat_reg    [ 0:NUM_FEEDS-1];

  // SLOT STATE
  reg  [ LANE_SLOTS-1:0] slot_busy_reg;
  reg  [ LANE_SLOTS-1:0] slot_ready_reg;
  reg  [     SLOT_W-1:0] slot_next_reg  [0:LANE_SLOTS-1];
  reg                    slot_first_reg [0:LANE_SLOTS-1];
  reg                    slot_last_reg  [0:LANE_SLOTS-1];
  reg  [     BEAT_W-1:0] slot_end_reg   [0:LANE_SLOTS-1];  // index of the final beat
  reg  [       BB_W-1:0] slot_tail_reg  [0:LANE_SLOTS-1];  // bytes in the final beat, minus one
  reg  [     USER_W-1:0] slot_user_reg  [0:LANE_SLOTS-1];

  // DROP WALKER
  reg                    wk_active_reg;
  reg                    wk_rd_reg;
  reg  [    CELL_AW-1:0] wk_cell_reg;
  reg  [`ATK_FEED_W-1:0] wk_feed_reg;

  // LIST POP
  reg                    pop_wait_reg;
  reg  [    FEED_IW-1:0] pop_feed_reg;
  wire [  NUM_FEEDS-1:0] pop_elig;
  wire [  NUM_FEEDS-1:0] pop_pick;
  wire                   pop_any;
  reg  [    FEED_IW-1:0] pop_index;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_pop_elig
      assign pop_elig[g] = mine[g] & head_ready[g] & ~pop_wait_reg & ~wk_active_reg &
          (~cur_active_reg[g] | head_zero[g] | over_quota[g] | ~out_en[g]);
    end
  endgenerate

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) pop_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (pop_elig),
      .advance    (pop_grant),
      .grant      (pop_pick),
      .grant_valid(pop_any)
  );

  always @* begin
    pop_index = {FEED_IW{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      if (pop_pick[i]) begin
        pop_index = i[FEED_IW-1:0];
      end
    end
  end

  assign pop_req  = pop_any;
  assign pop_feed = {{(`ATK_FEED_W - FEED_IW) {1'b0}}, pop_index};

  wire [CELL_AW-1:0] rsp_cell = pop_rsp_data[CELL_AW-1:0];
  wire rsp_zero = (pop_rsp_data[`ATK_PO_COUNT] == 16'd0);
  wire rsp_disabled = ~out_en[pop_feed_reg];
  wire rsp_drop = rsp_zero | rsp_disabled | over_quota[pop_feed_reg] | cur_active_reg[pop_feed_reg];
  wire rsp_stream = pop_rsp_valid & ~rsp_drop;
  wire rsp_walk = pop_rsp_valid & rsp_drop;
  wire [USER_W-1:0] rsp_user = {
    pop_rsp_trunc | pop_rsp_data[`ATK_PO_TRUNC],
    pop_rsp_data[`ATK_PO_RECOVERED],
    pop_rsp_data[`ATK_PO_GAP] | gap_pend_reg[pop_feed_reg],
    pop_rsp_data[`ATK_PO_COUNT],
    pop_rsp_data[`ATK_PO_FIRST]
  };

  // CELL FETCH
  reg f1_valid_reg;
  reg [FEED_IW-1:0] f1_feed_reg;
  reg [SLOT_W-1:0] f1_slot_reg;
  reg [CELL_AW-1:0] f1_cell_reg;
  reg exp_busy_reg;
  wire [NUM_FEEDS-1:0] fetch_elig;
  wire [NUM_FEEDS-1:0] fetch_pick;
  wire fetch_any;
  reg [FEED_IW-1:0] fetch_index;
  reg [SLOT_W-1:0] free_slot;
  reg free_slot_any;

  always @* begin
    free_slot     = {SLOT_W{1'b0}};
    free_slot_any = 1'b0;
    for (i = LANE_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy_reg[i]) begin
        free_slot     = i[SLOT_W-1:0];
        free_slot_any = 1'b1;
      end
    end
  end

  wire fetch_gate = free_slot_any & ~f1_valid_reg & ~exp_busy_reg & ~wk_active_reg;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_fetch_elig
      assign fetch_elig[g] = mine[g] & cur_active_reg[g] & ~cur_wait_reg[g] &
          (sl_count_reg[g] != FEED_SLOT_LIMIT);
    end
  endgenerate

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) fetch_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (fetch_elig & {NUM_FEEDS{fetch_gate}}),
      .advance    (1'b1),
      .grant      (fetch_pick),
      .grant_valid(fetch_any)
  );

  always @* begin
    fetch_index = {FEED_IW{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      if (fetch_pick[i]) begin
        fetch_index = i[FEED_IW-1:0];
      end
    end
  end

  wire              f0_fire = fetch_any;

  // LINK RAM COPY
  wire              wk_read = wk_active_reg & ~wk_rd_reg;
  wire [LINK_W-1:0] link_rd_data;

  atk_ram_1r1w #(
      .WIDTH(LINK_W),
      .DEPTH(NUM_CELLS)
  ) link_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (f0_fire | wk_read),
      .rd_addr(wk_read ? wk_cell_reg : cur_cell_reg[fetch_index]),
      .rd_data(link_rd_data)
  );

  wire [ CELL_AW-1:0] link_next = link_rd_data[CELL_AW-1:0];
  wire                link_last = link_rd_data[CELL_AW];
  wire [         7:0] link_bytes_m1 = link_rd_data[CELL_AW+1+:8];
  wire [  ROTS_W-1:0] link_rots = link_rd_data[CELL_AW+9+:ROTS_W];
  wire [  BEAT_W-1:0] link_end_beat = link_bytes_m1[7:BB_W];

  // STRIPE EXPANDER
  reg  [ CELL_AW-1:0] exp_cell_reg;
  reg  [  SLOT_W-1:0] exp_slot_reg;
  reg  [ FEED_IW-1:0] exp_feed_reg;
  reg  [  BEAT_W-1:0] exp_end_reg;
  reg  [  ROTS_W-1:0] exp_rots_reg;
  reg  [STRIPE_W-1:0] exp_stripe_reg;
  reg  [   WIN_W-1:0] win_count_reg;

  wire                exp_push = exp_busy_reg & (win_count_reg != WIN_LIMIT);

  reg  [STRIPE_W-1:0] exp_end_stripe;
  reg  [   ROT_W-1:0] exp_end_lane;
  reg                 exp_final;
  reg  [      NB-1:0] exp_mask;
  reg  [   ROT_W-1:0] exp_rot;
  reg  [ BANK_AW-1:0] exp_addr;

  always @* begin
    exp_end_stripe = {STRIPE_W{1'b0}};
    if (CELL_STRIPES > 1) begin
      exp_end_stripe = exp_end_reg[BEAT_W-1-:STRIPE_W];
    end
    exp_end_lane = exp_end_reg[ROT_W-1:0];
    exp_final    = (exp_stripe_reg == exp_end_stripe);
    for (i = 0; i < NB; i = i + 1) begin
      exp_mask[i] = ~exp_final | (i[ROT_W-1:0] <= exp_end_lane);
    end
    exp_rot = exp_rots_reg[exp_stripe_reg*ROT_W+:ROT_W];
  end

  generate
    if (CELL_STRIPES > 1) begin : g_exp_striped
      always @* exp_addr = {exp_cell_reg, exp_stripe_reg};
    end else begin : g_exp_whole
      always @* exp_addr = exp_cell_reg;
    end
  endgenerate

  // READ WINDOW
  reg                 win_valid_reg                 [0:READ_WINDOW-1];
  reg  [      NB-1:0] win_pend_reg                  [0:READ_WINDOW-1];
  reg  [   ROT_W-1:0] win_rot_reg                   [0:READ_WINDOW-1];
  reg  [ BANK_AW-1:0] win_addr_reg                  [0:READ_WINDOW-1];
  reg  [  SLOT_W-1:0] win_slot_reg                  [0:READ_WINDOW-1];
  reg  [STRIPE_W-1:0] win_stripe_reg                [0:READ_WINDOW-1];
  reg                 win_final_reg                 [0:READ_WINDOW-1];
  reg  [ CELL_AW-1:0] win_cell_reg                  [0:READ_WINDOW-1];
  reg  [ FEED_IW-1:0] win_feed_reg                  [0:READ_WINDOW-1];

  wire [   ROT_W-1:0] read_bank = tslot + LANE_SLOT;
  reg                 rd_hit;
  reg  [   ROT_W-1:0] rd_lane;
  reg  [    WI_W-1:0] rd_entry;
  reg  [   ROT_W-1:0] entry_lane;

  // Oldest stripe with a beat on this cycle's bank wins the slot.
  always @* begin
    rd_hit   = 1'b0;
    rd_lane  = {ROT_W{1'b0}};
    rd_entry = {WI_W{1'b0}};
    for (i = READ_WINDOW - 1; i >= 0; i = i - 1) begin
      entry_lane = read_bank - win_rot_reg[i];
      if (win_valid_reg[i] && win_pend_reg[i][entry_lane]) begin
        rd_hit   = 1'b1;
        rd_lane  = entry_lane;
        rd_entry = i[WI_W-1:0];
      end
    end
  end

  assign bank_rd_en   = rd_hit;
  assign bank_rd_addr = win_addr_reg[rd_entry];

  reg                rdw_valid_reg;
  reg [  SLOT_W-1:0] rdw_slot_reg;
  // verilator lint_off UNUSEDSIGNAL
  // A build with one stripe a cell addresses the output RAM without it.
  reg [STRIPE_W-1:0] rdw_stripe_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [   ROT_W-1:0] rdw_lane_reg;

  always @(posedge clk) begin
    if (rst) begin
      rdw_valid_reg <= 1'b0;
    end else begin
      rdw_valid_reg <= rd_hit;
    end
    rdw_slot_reg   <= win_slot_reg[rd_entry];
    rdw_stripe_reg <= win_stripe_reg[rd_entry];
    rdw_lane_reg   <= rd_lane;
  end

  // RETIRE AND FREE
  wire free_room;
  wire retire = win_valid_reg[0] & (win_pend_reg[0] == {NB{1'b0}}) &
      (~win_final_reg[0] | free_room);
  wire retire_free = retire & win_final_reg[0];
  wire wk_free = wk_active_reg & wk_rd_reg & ~retire_free & free_room;

  // verilator lint_off PINCONNECTEMPTY
  // The free queue is throttled by s_ready alone.
  atk_fifo #(
      .WIDTH(CELL_AW + `ATK_FEED_W),
      .DEPTH(4)
  ) free_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(retire_free | wk_free),
      .s_ready(free_room),
      .s_data (retire_free ? {{(`ATK_FEED_W - FEED_IW) {1'b0}}, win_feed_reg[0], win_cell_reg[0]} :
                            {wk_feed_reg, wk_cell_reg}),
      .m_valid(free_valid),
      .m_ready(free_ready),
      .m_data({free_feed, free_cell}),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // WINDOW UPDATE
  reg                wn_valid      [0:READ_WINDOW-1];
  reg [      NB-1:0] wn_pend       [0:READ_WINDOW-1];
  reg [   ROT_W-1:0] wn_rot        [0:READ_WINDOW-1];
  reg [ BANK_AW-1:0] wn_addr       [0:READ_WINDOW-1];
  reg [  SLOT_W-1:0] wn_slot       [0:READ_WINDOW-1];
  reg [STRIPE_W-1:0] wn_stripe     [0:READ_WINDOW-1];
  reg                wn_final      [0:READ_WINDOW-1];
  reg [ CELL_AW-1:0] wn_cell       [0:READ_WINDOW-1];
  reg [ FEED_IW-1:0] wn_feed       [0:READ_WINDOW-1];
  reg [   WIN_W-1:0] wn_count;
  reg [    WI_W-1:0] wn_slot_index;

  always @* begin
    for (i = 0; i < READ_WINDOW; i = i + 1) begin
      wn_valid[i]  = win_valid_reg[i];
      wn_pend[i]   = win_pend_reg[i];
      wn_rot[i]    = win_rot_reg[i];
      wn_addr[i]   = win_addr_reg[i];
      wn_slot[i]   = win_slot_reg[i];
      wn_stripe[i] = win_stripe_reg[i];
      wn_final[i]  = win_final_reg[i];
      wn_cell[i]   = win_cell_reg[i];
      wn_feed[i]   = win_feed_reg[i];
    end
    if (rd_hit) begin
      wn_pend[rd_entry][rd_lane] = 1'b0;
    end
    wn_count = win_count_reg;
    if (retire) begin
      for (i = 0; i < READ_WINDOW - 1; i = i + 1) begin
        wn_valid[i]  = wn_valid[i+1];
        wn_pend[i]   = wn_pend[i+1];
        wn_rot[i]    = wn_rot[i+1];
        wn_addr[i]   = wn_addr[i+1];
        wn_slot[i]   = wn_slot[i+1];
        wn_stripe[i] = wn_stripe[i+1];
        wn_final[i]  = wn_final[i+1];
        wn_cell[i]   = wn_cell[i+1];
        wn_feed[i]   = wn_feed[i+1];
      end
      wn_valid[READ_WINDOW-1] = 1'b0;
      wn_count = wn_count - 1'b1;
    end
    wn_slot_index = wn_count[WI_W-1:0];
    if (exp_push) begin
      wn_valid[wn_slot_index]  = 1'b1;
      wn_pend[wn_slot_index]   = exp_mask;
      wn_rot[wn_slot_index]    = exp_rot;
      wn_addr[wn_slot_index]   = exp_addr;
      wn_slot[wn_slot_index]   = exp_slot_reg;
      wn_stripe[wn_slot_index] = exp_stripe_reg;
      wn_final[wn_slot_index]  = exp_final;
      wn_cell[wn_slot_index]   = exp_cell_reg;
      wn_feed[wn_slot_index]   = exp_feed_reg;
      wn_count = wn_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < READ_WINDOW; i = i + 1) begin
      win_pend_reg[i]   <= wn_pend[i];
      win_rot_reg[i]    <= wn_rot[i];
      win_addr_reg[i]   <= wn_addr[i];
      win_slot_reg[i]   <= wn_slot[i];
      win_stripe_reg[i] <= wn_stripe[i];
      win_final_reg[i]  <= wn_final[i];
      win_cell_reg[i]   <= wn_cell[i];
      win_feed_reg[i]   <= wn_feed[i];
    end
    if (rst) begin
      win_count_reg <= {WIN_W{1'b0}};
      for (i = 0; i < READ_WINDOW; i = i + 1) begin
        win_valid_reg[i] <= 1'b0;
      end
    end else begin
      win_count_reg <= wn_count;
      for (i = 0; i < READ_WINDOW; i = i + 1) begin
        win_valid_reg[i] <= wn_valid[i];
      end
    end
  end

  // OUTPUT RAM
  wire [OUT_AW-1:0] out_wr_addr;
  wire [OUT_AW-1:0] out_rd_addr;

  generate
    if (CELL_STRIPES > 1) begin : g_out_striped
      assign out_wr_addr = {rdw_slot_reg, rdw_stripe_reg, rdw_lane_reg};
    end else begin : g_out_whole
      assign out_wr_addr = {rdw_slot_reg, rdw_lane_reg};
    end
  endgenerate

  // STREAM SCHEDULER
  wire [NUM_FEEDS-1:0] st_elig;
  wire [NUM_FEEDS-1:0] st_pick;
  wire                 st_any;
  reg  [  FEED_IW-1:0] st_index;
  reg                  st_prev_reg;
  reg  [  FEED_IW-1:0] st_prev_feed_reg;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_st_elig
      wire [2:0] held = skid_count[g*3+:3];
      wire inflight = st_prev_reg & (st_prev_feed_reg == g);
      assign st_elig[g] = (sl_count_reg[g] != {FS_W{1'b0}}) & slot_ready_reg[sl_head_reg[g]] &
          ({1'b0, held} + {3'b0, inflight} < 4'd4);
    end
  endgenerate

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) st_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (st_elig),
      .advance    (1'b1),
      .grant      (st_pick),
      .grant_valid(st_any)
  );

  always @* begin
    st_index = {FEED_IW{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      if (st_pick[i]) begin
        st_index = i[FEED_IW-1:0];
      end
    end
  end

  wire [  SLOT_W-1:0] st_slot = sl_head_reg[st_index];
  wire [  BEAT_W-1:0] st_beat = st_beat_reg[st_index];
  wire                st_slot_done = st_any & (st_beat == slot_end_reg[st_slot]);
  wire                st_first = slot_first_reg[st_slot] & (st_beat == {BEAT_W{1'b0}});
  wire                st_last = slot_last_reg[st_slot] & (st_beat == slot_end_reg[st_slot]);
  reg  [DATA_W/8-1:0] st_keep;

  always @* begin
    st_keep = {(DATA_W / 8) {1'b1}};
    if (st_last) begin
      for (i = 0; i < BEAT_BYTES; i = i + 1) begin
        st_keep[i] = (i[BB_W-1:0] <= slot_tail_reg[st_slot]);
      end
    end
  end

  assign out_rd_addr = {st_slot, st_beat};

  atk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LANE_SLOTS * CELL_BEATS)
  ) out_ram (
      .clk    (clk),
      .wr_en  (rdw_valid_reg),
      .wr_addr(out_wr_addr),
      .wr_data(bank_rd_data),
      .rd_en  (st_any),
      .rd_addr(out_rd_addr),
      .rd_data(out_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      st_prev_reg      <= 1'b0;
      st_prev_feed_reg <= {FEED_IW{1'b0}};
      out_valid        <= 1'b0;
      out_feed         <= {`ATK_FEED_W{1'b0}};
      out_keep         <= {(DATA_W / 8) {1'b0}};
      out_last         <= 1'b0;
      out_user         <= 64'd0;
    end else begin
      st_prev_reg      <= st_any;
      st_prev_feed_reg <= st_index;
      out_valid        <= st_any;
      out_feed         <= {{(`ATK_FEED_W - FEED_IW) {1'b0}}, st_index};
      out_keep         <= st_keep;
      out_last         <= st_last;
      out_user         <= st_first ? {{(64 - USER_W) {1'b0}}, slot_user_reg[st_slot]} : 64'd0;
    end
  end

  // SLOT TABLE
  always @(posedge clk) begin
    if (rst) begin
      slot_busy_reg  <= {LANE_SLOTS{1'b0}};
      slot_ready_reg <= {LANE_SLOTS{1'b0}};
    end else begin
      if (f0_fire) begin
        slot_busy_reg[free_slot]  <= 1'b1;
        slot_ready_reg[free_slot] <= 1'b0;
      end
      if (retire && win_final_reg[0]) begin
        slot_ready_reg[win_slot_reg[0]] <= 1'b1;
      end
      if (st_slot_done) begin
        slot_busy_reg[st_slot]  <= 1'b0;
        slot_ready_reg[st_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (f0_fire) begin
      slot_first_reg[free_slot] <= cur_first_reg[fetch_index];
      slot_user_reg[free_slot]  <= cur_user_reg[fetch_index];
    end
    if (f1_valid_reg) begin
      slot_last_reg[f1_slot_reg] <= link_last;
      slot_end_reg[f1_slot_reg]  <= link_end_beat;
      slot_tail_reg[f1_slot_reg] <= link_bytes_m1[BB_W-1:0];
    end
    if (f0_fire && sl_count_reg[fetch_index] != {FS_W{1'b0}}) begin
      slot_next_reg[sl_tail_reg[fetch_index]] <= free_slot;
    end
  end

  // FETCH PIPELINE AND EXPANDER
  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg   <= 1'b0;
      f1_feed_reg    <= {FEED_IW{1'b0}};
      f1_slot_reg    <= {SLOT_W{1'b0}};
      f1_cell_reg    <= {CELL_AW{1'b0}};
      exp_busy_reg   <= 1'b0;
      exp_cell_reg   <= {CELL_AW{1'b0}};
      exp_slot_reg   <= {SLOT_W{1'b0}};
      exp_feed_reg   <= {FEED_IW{1'b0}};
      exp_end_reg    <= {BEAT_W{1'b0}};
      exp_rots_reg   <= {ROTS_W{1'b0}};
      exp_stripe_reg <= {STRIPE_W{1'b0}};
    end else begin
      f1_valid_reg <= f0_fire;
      if (f0_fire) begin
        f1_feed_reg <= fetch_index;
        f1_slot_reg <= free_slot;
        f1_cell_reg <= cur_cell_reg[fetch_index];
      end
      if (f1_valid_reg) begin
        exp_busy_reg   <= 1'b1;
        exp_cell_reg   <= f1_cell_reg;
        exp_slot_reg   <= f1_slot_reg;
        exp_feed_reg   <= f1_feed_reg;
        exp_end_reg    <= link_end_beat;
        exp_rots_reg   <= link_rots;
        exp_stripe_reg <= {STRIPE_W{1'b0}};
      end else if (exp_push) begin
        exp_stripe_reg <= exp_stripe_reg + 1'b1;
        if (exp_final) begin
          exp_busy_reg <= 1'b0;
        end
      end
    end
  end

  // DROP WALKER AND LIST POP
  always @(posedge clk) begin
    if (rst) begin
      wk_active_reg <= 1'b0;
      wk_rd_reg     <= 1'b0;
      wk_cell_reg   <= {CELL_AW{1'b0}};
      wk_feed_reg   <= {`ATK_FEED_W{1'b0}};
      pop_wait_reg  <= 1'b0;
      pop_feed_reg  <= {FEED_IW{1'b0}};
    end else begin
      if (pop_grant) begin
        pop_wait_reg <= 1'b1;
        pop_feed_reg <= pop_index;
      end else if (pop_rsp_valid) begin
        pop_wait_reg <= 1'b0;
      end

      if (rsp_walk) begin
        wk_active_reg <= 1'b1;
        wk_rd_reg     <= 1'b0;
        wk_cell_reg   <= rsp_cell;
        wk_feed_reg   <= {{(`ATK_FEED_W - FEED_IW) {1'b0}}, pop_feed_reg};
      end else if (wk_read) begin
        wk_rd_reg <= 1'b1;
      end else if (wk_free) begin
        wk_rd_reg   <= 1'b0;
        wk_cell_reg <= link_next;
        if (link_last) begin
          wk_active_reg <= 1'b0;
        end
      end
    end
  end

  // PER-FEED UPDATE
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_feed
      wire rsp_here = pop_rsp_valid & (pop_feed_reg == g);
      wire f0_here = f0_fire & (fetch_index == g);
      wire f1_here = f1_valid_reg & (f1_feed_reg == g);
      wire st_here = st_any & (st_index == g);
      wire sl_pop = st_slot_done & (st_index == g);

      always @(posedge clk) begin
        if (rst) begin
          cur_active_reg[g] <= 1'b0;
          cur_wait_reg[g]   <= 1'b0;
          cur_first_reg[g]  <= 1'b0;
          cur_cell_reg[g]   <= {CELL_AW{1'b0}};
          cur_user_reg[g]   <= {USER_W{1'b0}};
          gap_pend_reg[g]   <= 1'b0;
          sl_head_reg[g]    <= {SLOT_W{1'b0}};
          sl_tail_reg[g]    <= {SLOT_W{1'b0}};
          sl_count_reg[g]   <= {FS_W{1'b0}};
          st_beat_reg[g]    <= {BEAT_W{1'b0}};
          cnt_out[g*`ATK_CO_W+:`ATK_CO_W] <= {`ATK_CO_W{1'b0}};
        end else begin
          cnt_out[g*`ATK_CO_W+`ATK_CO_PACKETS]  <= rsp_here & rsp_stream;
          cnt_out[g*`ATK_CO_W+`ATK_CO_OUT_DROP] <= rsp_here & rsp_walk & ~rsp_zero & ~rsp_disabled;
          cnt_out[g*`ATK_CO_W+`ATK_CO_DISCARD]  <= rsp_here & rsp_walk & ~rsp_zero & rsp_disabled;

          if (rsp_here && rsp_stream) begin
            cur_active_reg[g] <= 1'b1;
            cur_wait_reg[g]   <= 1'b0;
            cur_first_reg[g]  <= 1'b1;
            cur_cell_reg[g]   <= rsp_cell;
            cur_user_reg[g]   <= rsp_user;
            gap_pend_reg[g]   <= 1'b0;
          end else if (rsp_here && rsp_walk && !rsp_zero && !rsp_disabled) begin
            gap_pend_reg[g] <= 1'b1;
          end

          if (f0_here) begin
            cur_wait_reg[g] <= 1'b1;
          end
          if (f1_here) begin
            cur_wait_reg[g]  <= 1'b0;
            cur_first_reg[g] <= 1'b0;
            cur_cell_reg[g]  <= link_next;
            if (link_last) begin
              cur_active_reg[g] <= 1'b0;
            end
          end

          if (st_here) begin
            st_beat_reg[g] <= sl_pop ? {BEAT_W{1'b0}} : st_beat_reg[g] + 1'b1;
          end

          sl_count_reg[g] <= sl_count_reg[g] + {{(FS_W - 1) {1'b0}}, f0_here} -
              {{(FS_W - 1) {1'b0}}, sl_pop};
          if (f0_here) begin
            sl_tail_reg[g] <= free_slot;
          end
          if (sl_pop) begin
            if (sl_count_reg[g] == {{(FS_W - 1) {1'b0}}, 1'b1}) begin
              sl_head_reg[g] <= free_slot;
            end else begin
              sl_head_reg[g] <= slot_next_reg[sl_head_reg[g]];
            end
          end else if (f0_here && sl_count_reg[g] == {FS_W{1'b0}}) begin
            sl_head_reg[g] <= free_slot;
          end
        end
      end
    end
  endgenerate

endmodule
