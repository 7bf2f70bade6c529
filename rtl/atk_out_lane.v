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

    // DELIVERY AND DISCARD LISTS
    input  wire [  NUM_FEEDS-1:0] head_ready,
    input  wire [  NUM_FEEDS-1:0] head_zero,
    input  wire                   discard_ready,
    output wire                   pop_req,
    output wire [`ATK_FEED_W-1:0] pop_feed,
    output wire                   pop_discard,
    input  wire                   pop_grant,
    input  wire                   pop_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The response has the outcome layout, and only the stream fields are read.
    input  wire [  `ATK_PO_W-1:0] pop_rsp_data,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   pop_rsp_trunc,
    input  wire [`ATK_FEED_W-1:0] pop_rsp_feed,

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
    output wire                         free_discard,   // a cell of an abandoned packet

    // OUTPUT BEATS TO THE FEED SKIDS
    output wire                   out_valid,
    output wire [`ATK_FEED_W-1:0] out_feed,
    output wire [     DATA_W-1:0] out_data,
    output wire [   DATA_W/8-1:0] out_keep,
    output wire                   out_last,
    output wire [           63:0] out_user,
    input  wire [NUM_FEEDS*3-1:0] skid_count,

    // ABANDONED PACKET BEING FREED
    output wire                   walk_abandoned,
    output wire                   walk_freed,      // the walker hands a cell of it to the free queue
    output wire [`ATK_FEED_W-1:0] walk_feed,

    output reg [NUM_FEEDS*`ATK_CO_W-1:0] cnt_out
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BB_W = $clog2(BEAT_BYTES);
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer BEAT_W = $clog2(CELL_BEATS);
  localparam integer NB = NUM_BUF_BANKS;
  localparam integer ROT_W = $clog2(NB);
  localparam integer CELL_STRIPES = CELL_BEATS / NB;
  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer ROTS_W = CELL_STRIPES * ROT_W;
  localparam integer LINK_W = CELL_AW + 9 + ROTS_W;
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer LANE_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer SLOT_W = $clog2(LANE_SLOTS);
  localparam integer USER_W = 35;

  localparam [LANE_IW-1:0] LANE_ID = LANE[LANE_IW-1:0];

  integer i;
  genvar g;

  // FEED CONFIGURATION
  // The lane field only changes while the feed is idle, so it is registered
  // here to take the table's fan-out off the fetch arbiter.
  reg  [NUM_FEEDS-1:0] mine_reg;
  wire [NUM_FEEDS-1:0] mine_next;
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
      assign mine_next[g]  = (lane_field[LANE_IW-1:0] == LANE_ID);
      assign out_en[g]     = entry[`ATK_FT_OUT_EN];
      assign over_quota[g] = (feed_backlog[g*12+:12] > {1'b0, quota});
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      mine_reg <= {NUM_FEEDS{1'b0}};
    end else begin
      mine_reg <= mine_next;
    end
  end

  // PER-FEED STATE
  reg                    cur_active_reg                         [0:NUM_FEEDS-1];
  reg                    cur_wait_reg                           [0:NUM_FEEDS-1];
  reg                    cur_first_reg                          [0:NUM_FEEDS-1];
  reg  [    CELL_AW-1:0] cur_cell_reg                           [0:NUM_FEEDS-1];
  reg  [     USER_W-1:0] cur_user_reg                           [0:NUM_FEEDS-1];
  reg                    gap_pend_reg                           [0:NUM_FEEDS-1];

  // DROP WALKER
  reg                    wk_active_reg;
  reg                    wk_rd_reg;
  reg                    wk_discard_reg;
  reg  [    CELL_AW-1:0] wk_cell_reg;
  reg  [`ATK_FEED_W-1:0] wk_feed_reg;

  // LIST POP
  // Eligibility is registered, and so is the request to the queue manager. A
  // feed stays out of the eligibility while its request or response is on the
  // way, so a stale bit never names a head that is already being taken.
  reg                    pop_req_reg;
  reg  [    FEED_IW-1:0] pop_feed_reg;
  reg                    pop_discard_reg;
  reg                    discard_elig_reg;
  reg  [  NUM_FEEDS-1:0] pop_elig_reg;
  reg  [  NUM_FEEDS-1:0] over_quota_reg;
  wire [  NUM_FEEDS-1:0] pop_elig;
  wire [  NUM_FEEDS-1:0] pop_pick;
  wire                   pop_any;
  reg  [    FEED_IW-1:0] pop_index;
  wire                   pop_busy = pop_req_reg | pop_rsp_valid;
  wire                   pop_fire;
  wire                   discard_fire;
  wire                   rsp_walk;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_pop_elig
      assign pop_elig[g] = mine_reg[g] & head_ready[g] & ~(pop_busy & (pop_feed_reg == g)) &
          (~cur_active_reg[g] | head_zero[g] | over_quota[g] | ~out_en[g]);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pop_elig_reg     <= {NUM_FEEDS{1'b0}};
      discard_elig_reg <= 1'b0;
      over_quota_reg   <= {NUM_FEEDS{1'b0}};
    end else begin
      pop_elig_reg     <= pop_elig;
      discard_elig_reg <= discard_ready & ~(pop_busy & pop_discard_reg);
      over_quota_reg   <= over_quota;
    end
  end

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) pop_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (pop_elig_reg),
      .advance    (pop_fire),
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

  // A new request may go out in the cycle of a response that needs no walk.
  // The discard list goes first, since its packets only wait for their payload.
  wire pop_gate = ~pop_req_reg & ~wk_active_reg & ~rsp_walk;

  assign discard_fire = discard_elig_reg & pop_gate;
  assign pop_fire = pop_any & ~discard_elig_reg & pop_gate;

  always @(posedge clk) begin
    if (rst) begin
      pop_req_reg     <= 1'b0;
      pop_feed_reg    <= {FEED_IW{1'b0}};
      pop_discard_reg <= 1'b0;
    end else begin
      if (pop_fire || discard_fire) begin
        pop_req_reg     <= 1'b1;
        pop_discard_reg <= discard_fire;
      end else if (pop_grant) begin
        pop_req_reg <= 1'b0;
      end
      if (pop_fire) begin
        pop_feed_reg <= pop_index;
      end
    end
  end

  assign pop_req     = pop_req_reg;
  assign pop_feed    = {{(`ATK_FEED_W - FEED_IW) {1'b0}}, pop_feed_reg};
  assign pop_discard = pop_discard_reg;

  wire [CELL_AW-1:0] rsp_cell = pop_rsp_data[CELL_AW-1:0];
  wire rsp_zero = (pop_rsp_data[`ATK_PO_COUNT] == 16'd0);
  wire rsp_disabled = ~out_en[pop_feed_reg];
  wire rsp_drop = pop_discard_reg | rsp_zero | rsp_disabled | over_quota_reg[pop_feed_reg] |
      cur_active_reg[pop_feed_reg];
  wire rsp_stream = pop_rsp_valid & ~rsp_drop;
  wire rsp_list = pop_rsp_valid & ~pop_discard_reg;
  assign rsp_walk = pop_rsp_valid & rsp_drop;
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
  wire exp_busy;
  wire [NUM_FEEDS-1:0] feed_full;
  wire [NUM_FEEDS-1:0] fetch_elig;
  wire [NUM_FEEDS-1:0] fetch_pick;
  wire fetch_any;
  wire f0_fire;
  reg [FEED_IW-1:0] fetch_index;
  reg [CELL_AW-1:0] fetch_cell;
  wire [SLOT_W-1:0] free_slot;
  wire free_slot_any;

  // The gate only enables the fetch and the arbiter's step, so the free-slot
  // search stays off the pick and the link RAM address.
  wire fetch_gate = free_slot_any & ~f1_valid_reg & ~exp_busy & ~wk_active_reg;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_fetch_elig
      assign fetch_elig[g] = mine_reg[g] & cur_active_reg[g] & ~cur_wait_reg[g] & ~feed_full[g];
    end
  endgenerate

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) fetch_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (fetch_elig),
      .advance    (f0_fire),
      .grant      (fetch_pick),
      .grant_valid(fetch_any)
  );

  always @* begin
    fetch_index = {FEED_IW{1'b0}};
    fetch_cell  = {CELL_AW{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      if (fetch_pick[i]) begin
        fetch_index = i[FEED_IW-1:0];
        fetch_cell  = fetch_cell | cur_cell_reg[i];
      end
    end
  end

  assign f0_fire = fetch_any & fetch_gate;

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
      .rd_addr(wk_read ? wk_cell_reg : fetch_cell),
      .rd_data(link_rd_data)
  );

  wire [CELL_AW-1:0] link_next = link_rd_data[CELL_AW-1:0];
  wire               link_last = link_rd_data[CELL_AW];
  wire [        7:0] link_bytes_m1 = link_rd_data[CELL_AW+1+:8];
  wire [ ROTS_W-1:0] link_rots = link_rd_data[CELL_AW+9+:ROTS_W];
  wire [ BEAT_W-1:0] link_end_beat = link_bytes_m1[7:BB_W];

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f1_feed_reg  <= {FEED_IW{1'b0}};
      f1_slot_reg  <= {SLOT_W{1'b0}};
      f1_cell_reg  <= {CELL_AW{1'b0}};
    end else begin
      f1_valid_reg <= f0_fire;
      if (f0_fire) begin
        f1_feed_reg <= fetch_index;
        f1_slot_reg <= free_slot;
        f1_cell_reg <= fetch_cell;
      end
    end
  end

  // READ WINDOW
  wire                     done_valid;
  wire [      CELL_AW-1:0] done_cell;
  wire [      FEED_IW-1:0] done_feed;
  wire [       SLOT_W-1:0] done_slot;
  wire                     beat_wr_en;
  wire [SLOT_W+BEAT_W-1:0] beat_wr_addr;
  wire                     free_room;

  atk_out_window #(
      .LANE         (LANE),
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS),
      .LANE_SLOTS   (LANE_SLOTS),
      .READ_WINDOW  (READ_WINDOW)
  ) u_window (
      .clk         (clk),
      .rst         (rst),
      .tslot       (tslot),
      .load_valid  (f1_valid_reg),
      .load_cell   (f1_cell_reg),
      .load_slot   (f1_slot_reg),
      .load_feed   (f1_feed_reg),
      .load_end    (link_end_beat),
      .load_rots   (link_rots),
      .busy        (exp_busy),
      .bank_rd_en  (bank_rd_en),
      .bank_rd_addr(bank_rd_addr),
      .beat_wr_en  (beat_wr_en),
      .beat_wr_addr(beat_wr_addr),
      .free_room   (free_room),
      .done_valid  (done_valid),
      .done_cell   (done_cell),
      .done_feed   (done_feed),
      .done_slot   (done_slot)
  );

  // FREE QUEUE
  // A cell read completely goes first, and the walker waits for a free cycle.
  wire wk_free = wk_active_reg & wk_rd_reg & ~done_valid & free_room;

  // verilator lint_off PINCONNECTEMPTY
  // The free queue is throttled by s_ready alone.
  atk_fifo #(
      .WIDTH(1 + CELL_AW + `ATK_FEED_W),
      .DEPTH(4)
  ) free_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(done_valid | wk_free),
      .s_ready(free_room),
      .s_data (done_valid ? {1'b0, {(`ATK_FEED_W - FEED_IW) {1'b0}}, done_feed, done_cell} :
                            {wk_discard_reg, wk_feed_reg, wk_cell_reg}),
      .m_valid(free_valid),
      .m_ready(free_ready),
      .m_data({free_discard, free_feed, free_cell}),
      .count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // STREAM
  atk_out_stream #(
      .DATA_W    (DATA_W),
      .NUM_FEEDS (NUM_FEEDS),
      .LANE_SLOTS(LANE_SLOTS),
      .FEED_SLOTS(FEED_SLOTS),
      .USER_W    (USER_W)
  ) u_stream (
      .clk          (clk),
      .rst          (rst),
      .free_slot_any(free_slot_any),
      .free_slot    (free_slot),
      .take_valid   (f0_fire),
      .take_feed    (fetch_index),
      .take_first   (cur_first_reg[fetch_index]),
      .take_user    (cur_user_reg[fetch_index]),
      .feed_full    (feed_full),
      .shape_valid  (f1_valid_reg),
      .shape_slot   (f1_slot_reg),
      .shape_last   (link_last),
      .shape_end    (link_end_beat),
      .shape_tail   (link_bytes_m1[BB_W-1:0]),
      .beat_wr_en   (beat_wr_en),
      .beat_wr_addr (beat_wr_addr),
      .beat_wr_data (bank_rd_data),
      .ready_valid  (done_valid),
      .ready_slot   (done_slot),
      .out_valid    (out_valid),
      .out_feed     (out_feed),
      .out_data     (out_data),
      .out_keep     (out_keep),
      .out_last     (out_last),
      .out_user     (out_user),
      .skid_count   (skid_count)
  );

  // DROP WALKER
  always @(posedge clk) begin
    if (rst) begin
      wk_active_reg  <= 1'b0;
      wk_rd_reg      <= 1'b0;
      wk_discard_reg <= 1'b0;
      wk_cell_reg    <= {CELL_AW{1'b0}};
      wk_feed_reg    <= {`ATK_FEED_W{1'b0}};
    end else begin
      if (rsp_walk) begin
        wk_active_reg <= 1'b1;
        wk_rd_reg <= 1'b0;
        wk_discard_reg <= pop_discard_reg;
        wk_cell_reg <= rsp_cell;
        wk_feed_reg    <= pop_discard_reg ? pop_rsp_feed :
            {{(`ATK_FEED_W - FEED_IW) {1'b0}}, pop_feed_reg};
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

  assign walk_abandoned = wk_active_reg & wk_discard_reg;
  assign walk_freed     = wk_free & wk_discard_reg;
  assign walk_feed      = wk_feed_reg;

  // PER-FEED UPDATE
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_feed
      wire rsp_here = rsp_list & (pop_feed_reg == g);
      wire f0_here = f0_fire & (fetch_index == g);
      wire f1_here = f1_valid_reg & (f1_feed_reg == g);

      always @(posedge clk) begin
        if (rst) begin
          cur_active_reg[g] <= 1'b0;
          cur_wait_reg[g] <= 1'b0;
          cur_first_reg[g] <= 1'b0;
          cur_cell_reg[g] <= {CELL_AW{1'b0}};
          cur_user_reg[g] <= {USER_W{1'b0}};
          gap_pend_reg[g] <= 1'b0;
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
        end
      end
    end
  endgenerate

endmodule
