// Reader lane read window: expands fetched cells into stripes and reads their beats on the lane's bank slot.
module atk_out_window #(
    parameter integer LANE          = 0,
    parameter integer NUM_PORTS     = 8,
    parameter integer DATA_W        = 128,
    parameter integer NUM_FEEDS     = 32,
    parameter integer NUM_CELLS     = 1024,
    parameter integer NUM_BUF_BANKS = 16,
    parameter integer LANE_SLOTS    = 8,
    parameter integer READ_WINDOW   = 4
) (
    input wire clk,
    input wire rst,

    input wire [$clog2(NUM_BUF_BANKS)-1:0] tslot,

    // CELL FROM THE FETCH PIPELINE
    input wire load_valid,
    input wire [$clog2(NUM_CELLS)-1:0] load_cell,
    input wire [$clog2(LANE_SLOTS)-1:0] load_slot,
    input wire [((NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1)-1:0] load_feed,
    input wire [$clog2(256/(DATA_W/8))-1:0] load_end,  // index of the final beat
    input wire [(256/(DATA_W/8)/NUM_BUF_BANKS)*$clog2(NUM_BUF_BANKS)-1:0] load_rots,
    output reg busy,

    // BANK READ ON THIS LANE'S SLOT
    output wire                                                        bank_rd_en,
    output wire [$clog2(NUM_CELLS*(256/(DATA_W/8))/NUM_BUF_BANKS)-1:0] bank_rd_addr,

    // BEAT WRITE INTO THE OUTPUT RAM
    output reg                                                  beat_wr_en,
    output wire [$clog2(LANE_SLOTS)+$clog2(256/(DATA_W/8))-1:0] beat_wr_addr,

    // CELL READ COMPLETELY
    input  wire                                                 free_room,
    output wire                                                 done_valid,
    output wire [                        $clog2(NUM_CELLS)-1:0] done_cell,
    output wire [((NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1)-1:0] done_feed,
    output wire [                       $clog2(LANE_SLOTS)-1:0] done_slot
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer BEAT_W = $clog2(CELL_BEATS);
  localparam integer NB = NUM_BUF_BANKS;
  localparam integer ROT_W = $clog2(NB);
  localparam integer CELL_STRIPES = CELL_BEATS / NB;
  localparam integer STRIPE_W = (CELL_STRIPES > 1) ? $clog2(CELL_STRIPES) : 1;
  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer BANK_AW = $clog2(NUM_CELLS * CELL_STRIPES);
  localparam integer ROTS_W = CELL_STRIPES * ROT_W;
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer SLOT_W = $clog2(LANE_SLOTS);
  localparam integer WIN_W = $clog2(READ_WINDOW + 1);
  localparam integer WI_W = (READ_WINDOW > 1) ? $clog2(READ_WINDOW) : 1;
  localparam integer LANE_OFFSET = NUM_PORTS + LANE;

  localparam [ROT_W-1:0] LANE_SLOT = LANE_OFFSET[ROT_W-1:0];
  localparam [WIN_W-1:0] WIN_LIMIT = READ_WINDOW[WIN_W-1:0];

  integer                i;

  // STRIPE EXPANDER
  reg     [ CELL_AW-1:0] exp_cell_reg;
  reg     [  SLOT_W-1:0] exp_slot_reg;
  reg     [ FEED_IW-1:0] exp_feed_reg;
  reg     [  BEAT_W-1:0] exp_end_reg;
  reg     [  ROTS_W-1:0] exp_rots_reg;
  reg     [STRIPE_W-1:0] exp_stripe_reg;
  reg     [   WIN_W-1:0] win_count_reg;

  wire                   exp_push = busy & (win_count_reg != WIN_LIMIT);

  reg     [STRIPE_W-1:0] exp_end_stripe;
  reg     [   ROT_W-1:0] exp_end_lane;
  reg                    exp_final;
  reg     [      NB-1:0] exp_mask;
  reg     [   ROT_W-1:0] exp_rot;
  reg     [ BANK_AW-1:0] exp_addr;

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

  always @(posedge clk) begin
    if (rst) begin
      busy           <= 1'b0;
      exp_cell_reg   <= {CELL_AW{1'b0}};
      exp_slot_reg   <= {SLOT_W{1'b0}};
      exp_feed_reg   <= {FEED_IW{1'b0}};
      exp_end_reg    <= {BEAT_W{1'b0}};
      exp_rots_reg   <= {ROTS_W{1'b0}};
      exp_stripe_reg <= {STRIPE_W{1'b0}};
    end else if (load_valid) begin
      busy           <= 1'b1;
      exp_cell_reg   <= load_cell;
      exp_slot_reg   <= load_slot;
      exp_feed_reg   <= load_feed;
      exp_end_reg    <= load_end;
      exp_rots_reg   <= load_rots;
      exp_stripe_reg <= {STRIPE_W{1'b0}};
    end else if (exp_push) begin
      exp_stripe_reg <= exp_stripe_reg + 1'b1;
      if (exp_final) begin
        busy <= 1'b0;
      end
    end
  end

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

  reg [  SLOT_W-1:0] rdw_slot_reg;
  // verilator lint_off UNUSEDSIGNAL
  // A build with one stripe a cell addresses the output RAM without it.
  reg [STRIPE_W-1:0] rdw_stripe_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [   ROT_W-1:0] rdw_lane_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_wr_en <= 1'b0;
    end else begin
      beat_wr_en <= rd_hit;
    end
    rdw_slot_reg   <= win_slot_reg[rd_entry];
    rdw_stripe_reg <= win_stripe_reg[rd_entry];
    rdw_lane_reg   <= rd_lane;
  end

  generate
    if (CELL_STRIPES > 1) begin : g_out_striped
      assign beat_wr_addr = {rdw_slot_reg, rdw_stripe_reg, rdw_lane_reg};
    end else begin : g_out_whole
      assign beat_wr_addr = {rdw_slot_reg, rdw_lane_reg};
    end
  endgenerate

  // RETIRE
  // A final stripe retires only when the free queue can take its cell.
  wire retire = win_valid_reg[0] & (win_pend_reg[0] == {NB{1'b0}}) &
      (~win_final_reg[0] | free_room);

  assign done_valid = retire & win_final_reg[0];
  assign done_cell  = win_cell_reg[0];
  assign done_feed  = win_feed_reg[0];
  assign done_slot  = win_slot_reg[0];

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

endmodule
