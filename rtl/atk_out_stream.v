// Reader lane stream scheduler: output slots, per-feed slot lists and one beat a cycle to the feed skids.
`include "atk_defs.vh"

module atk_out_stream #(
    parameter integer DATA_W     = 128,
    parameter integer NUM_FEEDS  = 32,
    parameter integer LANE_SLOTS = 8,
    parameter integer FEED_SLOTS = 4,
    parameter integer USER_W     = 35
) (
    input wire clk,
    input wire rst,

    // SLOT TAKEN BY A CELL FETCH
    output reg                                                  free_slot_any,
    output reg  [                       $clog2(LANE_SLOTS)-1:0] free_slot,
    input  wire                                                 take_valid,
    input  wire [((NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1)-1:0] take_feed,
    input  wire                                                 take_first,
    input  wire [                                   USER_W-1:0] take_user,
    output wire [                                NUM_FEEDS-1:0] feed_full,

    // CELL SHAPE FROM ITS LINK ENTRY
    input wire                              shape_valid,
    input wire [    $clog2(LANE_SLOTS)-1:0] shape_slot,
    input wire                              shape_last,
    input wire [$clog2(256/(DATA_W/8))-1:0] shape_end,    // index of the final beat
    input wire [      $clog2(DATA_W/8)-1:0] shape_tail,   // bytes in the final beat, minus one

    // BEATS FROM THE BANKS
    input wire                                                 beat_wr_en,
    input wire [$clog2(LANE_SLOTS)+$clog2(256/(DATA_W/8))-1:0] beat_wr_addr,
    input wire [                                   DATA_W-1:0] beat_wr_data,
    input wire                                                 ready_valid,
    input wire [                       $clog2(LANE_SLOTS)-1:0] ready_slot,

    // OUTPUT BEATS TO THE FEED SKIDS
    output reg                    out_valid,
    output reg  [`ATK_FEED_W-1:0] out_feed,
    output wire [     DATA_W-1:0] out_data,
    output reg  [   DATA_W/8-1:0] out_keep,
    output reg                    out_last,
    output reg  [           63:0] out_user,
    input  wire [NUM_FEEDS*3-1:0] skid_count
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BB_W = $clog2(BEAT_BYTES);
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer BEAT_W = $clog2(CELL_BEATS);
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer SLOT_W = $clog2(LANE_SLOTS);
  localparam integer FS_W = $clog2(FEED_SLOTS + 1);

  localparam [FS_W-1:0] FEED_SLOT_LIMIT = FEED_SLOTS[FS_W-1:0];

  integer i;
  genvar g;
  genvar s;

  // PER-FEED SLOT LISTS
  reg [    SLOT_W-1:0] sl_head_reg                                            [ 0:NUM_FEEDS-1];
  reg [    SLOT_W-1:0] sl_tail_reg                                            [ 0:NUM_FEEDS-1];
  reg [      FS_W-1:0] sl_count_reg                                           [ 0:NUM_FEEDS-1];
  reg [    BEAT_W-1:0] st_beat_reg                                            [ 0:NUM_FEEDS-1];
  reg [ NUM_FEEDS-1:0] st_end_reg;  // the feed's next beat ends its head slot

  // SLOT STATE
  reg [LANE_SLOTS-1:0] slot_busy_reg;
  reg [LANE_SLOTS-1:0] slot_ready_reg;
  reg [    SLOT_W-1:0] slot_next_reg                                          [0:LANE_SLOTS-1];
  reg                  slot_first_reg                                         [0:LANE_SLOTS-1];
  reg                  slot_last_reg                                          [0:LANE_SLOTS-1];
  reg [    BEAT_W-1:0] slot_end_reg                                           [0:LANE_SLOTS-1];
  reg [      BB_W-1:0] slot_tail_reg                                          [0:LANE_SLOTS-1];
  reg [    USER_W-1:0] slot_user_reg                                          [0:LANE_SLOTS-1];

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

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_full
      assign feed_full[g] = (sl_count_reg[g] == FEED_SLOT_LIMIT);
    end
  endgenerate

  // STREAM SCHEDULER
  // Whether a feed's beat ends its slot is kept per feed, so that the pick
  // only selects among registered values and the slot lists update from it.
  wire [NUM_FEEDS-1:0] st_elig;
  wire [NUM_FEEDS-1:0] st_pick;
  wire                 st_any;
  reg  [NUM_FEEDS-1:0] st_prev_reg;  // fed a beat to its skid last cycle
  reg  [  FEED_IW-1:0] st_index;
  reg  [   SLOT_W-1:0] st_slot;
  reg  [   BEAT_W-1:0] st_beat;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_st_elig
      wire [2:0] held = skid_count[g*3+:3];
      assign st_elig[g] = (sl_count_reg[g] != {FS_W{1'b0}}) & slot_ready_reg[sl_head_reg[g]] &
          ({1'b0, held} + {3'b0, st_prev_reg[g]} < 4'd4);
    end
  endgenerate

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) st_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (st_elig),
      .advance    (st_any),
      .grant      (st_pick),
      .grant_valid(st_any)
  );

  // PICKED FEED
  // The output fields are formed per feed and per slot ahead of the one-hot
  // grant, which then only drives AND-OR selects. With no grant they read
  // slot 0 and beat 0, as an encoded select would.
  wire [  NUM_FEEDS-1:0] feed_first;
  wire [  NUM_FEEDS-1:0] feed_last;
  wire [LANE_SLOTS*NUM_FEEDS-1:0] head_column;  // bit s * NUM_FEEDS + g: feed g's head is slot s
  reg  [ LANE_SLOTS-1:0] st_slot_hot;
  reg  [     USER_W-1:0] st_user;
  reg  [       BB_W-1:0] st_tail;

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_pick_fields
      wire [SLOT_W-1:0] head = sl_head_reg[g];
      assign feed_first[g] = slot_first_reg[head] & (st_beat_reg[g] == {BEAT_W{1'b0}});
      assign feed_last[g]  = slot_last_reg[head] & st_end_reg[g];
    end
  endgenerate

  generate
    for (s = 0; s < LANE_SLOTS; s = s + 1) begin : g_head_column
      for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_feed
        assign head_column[s*NUM_FEEDS+g] = (sl_head_reg[g] == s);
      end
    end
  endgenerate

  always @* begin
    st_index = {FEED_IW{1'b0}};
    st_slot  = {SLOT_W{1'b0}};
    st_beat  = {BEAT_W{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      st_index = st_index | ({FEED_IW{st_pick[i]}} & i[FEED_IW-1:0]);
      st_slot  = st_slot | ({SLOT_W{st_pick[i]}} & sl_head_reg[i]);
      st_beat  = st_beat | ({BEAT_W{st_pick[i]}} & st_beat_reg[i]);
    end
  end

  always @* begin
    for (i = 0; i < LANE_SLOTS; i = i + 1) begin
      st_slot_hot[i] = |(st_pick & head_column[i*NUM_FEEDS+:NUM_FEEDS]);
    end
    st_slot_hot[0] = st_slot_hot[0] | ~st_any;
  end

  always @* begin
    st_user = {USER_W{1'b0}};
    st_tail = {BB_W{1'b0}};
    for (i = 0; i < LANE_SLOTS; i = i + 1) begin
      st_user = st_user | ({USER_W{st_slot_hot[i]}} & slot_user_reg[i]);
      st_tail = st_tail | ({BB_W{st_slot_hot[i]}} & slot_tail_reg[i]);
    end
  end

  wire                st_slot_done = |(st_pick & st_end_reg);
  wire                st_first = |(st_pick & feed_first) | (~st_any & slot_first_reg[0]);
  wire                st_last = |(st_pick & feed_last);
  reg  [DATA_W/8-1:0] st_keep;

  always @* begin
    st_keep = {(DATA_W / 8) {1'b1}};
    if (st_last) begin
      for (i = 0; i < BEAT_BYTES; i = i + 1) begin
        st_keep[i] = (i[BB_W-1:0] <= st_tail);
      end
    end
  end

  // OUTPUT RAM
  atk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LANE_SLOTS * CELL_BEATS)
  ) out_ram (
      .clk    (clk),
      .wr_en  (beat_wr_en),
      .wr_addr(beat_wr_addr),
      .wr_data(beat_wr_data),
      .rd_en  (st_any),
      .rd_addr({st_slot, st_beat}),
      .rd_data(out_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      st_prev_reg <= {NUM_FEEDS{1'b0}};
      out_valid   <= 1'b0;
      out_feed    <= {`ATK_FEED_W{1'b0}};
      out_keep    <= {(DATA_W / 8) {1'b0}};
      out_last    <= 1'b0;
      out_user    <= 64'd0;
    end else begin
      st_prev_reg <= st_pick;
      out_valid   <= st_any;
      out_feed    <= {{(`ATK_FEED_W - FEED_IW) {1'b0}}, st_index};
      out_keep    <= st_keep;
      out_last    <= st_last;
      out_user    <= st_first ? {{(64 - USER_W) {1'b0}}, st_user} : 64'd0;
    end
  end

  // SLOT TABLE
  always @(posedge clk) begin
    if (rst) begin
      slot_busy_reg  <= {LANE_SLOTS{1'b0}};
      slot_ready_reg <= {LANE_SLOTS{1'b0}};
    end else begin
      if (take_valid) begin
        slot_busy_reg[free_slot]  <= 1'b1;
        slot_ready_reg[free_slot] <= 1'b0;
      end
      if (ready_valid) begin
        slot_ready_reg[ready_slot] <= 1'b1;
      end
      if (st_slot_done) begin
        slot_busy_reg[st_slot]  <= 1'b0;
        slot_ready_reg[st_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      slot_first_reg[free_slot] <= take_first;
      slot_user_reg[free_slot]  <= take_user;
    end
    if (shape_valid) begin
      slot_last_reg[shape_slot] <= shape_last;
      slot_end_reg[shape_slot]  <= shape_end;
      slot_tail_reg[shape_slot] <= shape_tail;
    end
    if (take_valid && sl_count_reg[take_feed] != {FS_W{1'b0}}) begin
      slot_next_reg[sl_tail_reg[take_feed]] <= free_slot;
    end
  end

  // PER-FEED UPDATE
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_feed
      wire take_here = take_valid & (take_feed == g);
      wire st_here = st_pick[g];
      wire sl_pop = st_pick[g] & st_end_reg[g];

      // A slot is ready only cycles after its link entry gave its end, so the
      // compare may lag a cycle behind a new head until the head can be picked.
      wire [SLOT_W-1:0] head = sl_head_reg[g];
      wire end_stay = (st_beat_reg[g] == slot_end_reg[head]);
      wire end_step = (st_beat_reg[g] + 1'b1 == slot_end_reg[head]);
      wire end_next_slot = (slot_end_reg[slot_next_reg[head]] == {BEAT_W{1'b0}});

      always @(posedge clk) begin
        if (rst) begin
          sl_head_reg[g]  <= {SLOT_W{1'b0}};
          sl_tail_reg[g]  <= {SLOT_W{1'b0}};
          sl_count_reg[g] <= {FS_W{1'b0}};
          st_beat_reg[g]  <= {BEAT_W{1'b0}};
          st_end_reg[g]   <= 1'b0;
        end else begin
          if (st_here) begin
            st_beat_reg[g] <= sl_pop ? {BEAT_W{1'b0}} : st_beat_reg[g] + 1'b1;
          end
          st_end_reg[g] <= st_here ? (sl_pop ? end_next_slot : end_step) : end_stay;

          sl_count_reg[g] <= sl_count_reg[g] + {{(FS_W - 1) {1'b0}}, take_here} -
              {{(FS_W - 1) {1'b0}}, sl_pop};
          if (take_here) begin
            sl_tail_reg[g] <= free_slot;
          end
          if (sl_pop) begin
            if (sl_count_reg[g] == {{(FS_W - 1) {1'b0}}, 1'b1}) begin
              sl_head_reg[g] <= free_slot;
            end else begin
              sl_head_reg[g] <= slot_next_reg[sl_head_reg[g]];
            end
          end else if (take_here && sl_count_reg[g] == {FS_W{1'b0}}) begin
            sl_head_reg[g] <= free_slot;
          end
        end
      end
    end
  endgenerate

endmodule
