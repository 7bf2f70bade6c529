// Join delay and A/B skew histograms with two update lanes, snapshot swap and merged host reads.
`include "atk_defs.vh"

module atk_delay_stats #(
    parameter integer NUM_BANKS   = 8,
    parameter integer NUM_FEEDS   = 32,
    parameter integer NUM_DOMAINS = 64,
    parameter integer NUM_HISTS   = 64
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [              NUM_BANKS-1:0] s_js_valid,
    output wire [              NUM_BANKS-1:0] s_js_ready,
    input  wire [    NUM_BANKS*`ATK_JS_W-1:0] s_js_data,
    input  wire [              NUM_FEEDS-1:0] s_sk_valid,
    input  wire [    NUM_FEEDS*`ATK_SK_W-1:0] s_sk_data,
    input  wire [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap,
    input  wire                               snapshot,
    output wire                               swap_ready,
    input  wire                               s_hrd_valid,
    output wire                               s_hrd_ready,
    input  wire [                        6:0] s_hrd_hist,
    input  wire [                        6:0] s_hrd_word,
    output reg                                m_hrd_valid,
    output reg  [                       63:0] m_hrd_data,
    output wire                               init_done
);

  localparam integer NUM_ROWS = NUM_HISTS + NUM_FEEDS;
  localparam integer ROW_W = $clog2(NUM_ROWS);
  localparam integer ADDR_W = ROW_W + 6;
  localparam integer DOMAIN_IW = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam integer BIN_W = 33;
  localparam integer SUM_W = 161;
  localparam integer BANKS_PER_LANE = NUM_BANKS / 2;
  localparam integer FEEDS_PER_LANE = NUM_FEEDS / 2;
  localparam integer JOIN_DEPTH = 4;
  localparam integer BIN_DEPTH = NUM_ROWS * 64;
  localparam [ADDR_W:0] BIN_END = BIN_DEPTH[ADDR_W:0];
  localparam [ADDR_W:0] ROW_END = NUM_ROWS[ADDR_W:0];
  localparam [2:0] DRAIN_CYCLES = 3'd4;
  localparam [7:0] DOMAIN_LIMIT = NUM_DOMAINS[7:0];
  localparam [6:0] HIST_LIMIT = NUM_HISTS[6:0];
  localparam [6:0] FEED_LIMIT = NUM_FEEDS[6:0];
  localparam [6:0] SKEW_BASE = 7'd64;
  localparam [6:0] WORD_COUNT = 7'd64;
  localparam [6:0] WORD_MIN = 7'd65;
  localparam [6:0] WORD_MAX = 7'd66;
  localparam [6:0] WORD_SUM = 7'd67;

  // BIN MAPPING
  // Join delays use two bins an octave (leading one and the bit below it).
  // Skews use one bin an octave, positive values in 1 to 31 and negative
  // values in 32 to 63.
  function [4:0] msb_index;
    input [31:0] value;
    integer i;
    begin
      msb_index = 5'd0;
      for (i = 0; i < 32; i = i + 1) begin
        if (value[i]) begin
          msb_index = i[4:0];
        end
      end
    end
  endfunction

  function [5:0] join_bin;
    input [31:0] value;
    reg [4:0] top;
    begin
      top = msb_index(value);
      if (value[31:1] == 31'd0) begin
        join_bin = {5'd0, value[0]};
      end else begin
        join_bin = {top, value[top-5'd1]};
      end
    end
  endfunction

  function [5:0] skew_bin;
    input [31:0] value;
    reg [31:0] magnitude;
    begin
      magnitude = value[31] ? (~value + 32'd1) : value;
      if (value == 32'd0) begin
        skew_bin = 6'd0;
      end else if (!value[31]) begin
        skew_bin = {1'b0, msb_index(magnitude)} + 6'd1;
      end else begin
        skew_bin = {1'b1, msb_index(magnitude)};
      end
    end
  endfunction

  // CONTROL STATE
  reg                            init_active_reg;
  reg  [               ADDR_W:0] init_addr_reg;
  reg                            init_done_reg;
  reg                            active_reg;
  reg  [                    1:0] epoch_reg;
  reg                            scrub_active_reg;
  reg  [               ADDR_W:0] scrub_addr_reg;
  reg                            scrub_check_reg;  // scrub read returns this cycle
  reg  [             ADDR_W-1:0] scrub_check_addr_reg;
  reg  [                    2:0] drain_reg;

  wire                           frozen = ~active_reg;
  wire                           frozen_epoch = epoch_reg[frozen];

  // INPUT FIFOS
  wire [          NUM_BANKS-1:0] join_valid;
  wire [          NUM_BANKS-1:0] join_pop;
  wire [NUM_BANKS*`ATK_JS_W-1:0] join_data;
  wire [          NUM_FEEDS-1:0] skew_valid;
  wire [          NUM_FEEDS-1:0] skew_pop;
  wire [NUM_FEEDS*`ATK_SK_W-1:0] skew_data;
  // verilator lint_off UNUSEDSIGNAL // read by the bound checker, a lost skew sample
  wire [          NUM_FEEDS-1:0] skew_drop;
  // verilator lint_on UNUSEDSIGNAL

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_join_fifo
      wire [$clog2(JOIN_DEPTH+1)-1:0] unused_count;

      atk_fifo #(
          .WIDTH(`ATK_JS_W),
          .DEPTH(JOIN_DEPTH)
      ) fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_js_valid[b]),
          .s_ready(s_js_ready[b]),
          .s_data (s_js_data[b*`ATK_JS_W+:`ATK_JS_W]),
          .m_valid(join_valid[b]),
          .m_ready(join_pop[b]),
          .m_data (join_data[b*`ATK_JS_W+:`ATK_JS_W]),
          .count  (unused_count)
      );
    end

    // Skew samples have no ready. This FIFO takes a sample from the first
    // cycle after reset and flags one that finds it full.
    for (b = 0; b < NUM_FEEDS; b = b + 1) begin : g_skew_fifo
      atk_rec_fifo #(
          .WIDTH(`ATK_SK_W)
      ) fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_sk_valid[b]),
          .s_data (s_sk_data[b*`ATK_SK_W+:`ATK_SK_W]),
          .s_drop (skew_drop[b]),
          .m_valid(skew_valid[b]),
          .m_ready(skew_pop[b]),
          .m_data (skew_data[b*`ATK_SK_W+:`ATK_SK_W])
      );
    end
  endgenerate

  // LANES
  wire [BIN_W-1:0] lane_bin_data[0:1];
  wire [SUM_W-1:0] lane_sum_data[0:1];

  wire host_accept;
  wire host_bin_read;
  wire host_sum_read;
  wire [ROW_W-1:0] host_row;
  wire scrub_issue = scrub_active_reg && !host_accept && (drain_reg == 3'd0);
  wire scrub_sum = scrub_issue && (scrub_addr_reg < ROW_END);

  wire f_bin_rd_en = (host_accept && host_bin_read) || scrub_issue;
  wire [ADDR_W-1:0] f_bin_addr = host_accept ? {host_row, s_hrd_word[5:0]} :
      scrub_addr_reg[ADDR_W-1:0];
  wire f_sum_rd_en = (host_accept && host_sum_read) || scrub_sum;
  wire [ROW_W-1:0] f_sum_addr = host_accept ? host_row : scrub_addr_reg[ROW_W-1:0];

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [BANKS_PER_LANE-1:0] join_req;
      wire [FEEDS_PER_LANE-1:0] skew_req;
      wire [BANKS_PER_LANE-1:0] join_grant;
      wire [FEEDS_PER_LANE-1:0] skew_grant;
      reg [FEEDS_PER_LANE-1:0] skew_grant_reg;
      wire join_waiting;
      wire skew_any;
      wire skew_waiting = |skew_grant_reg;
      genvar i;

      for (i = 0; i < BANKS_PER_LANE; i = i + 1) begin : g_banks
        assign join_req[i] = join_valid[2*i+l];
        assign join_pop[2*i+l] = join_grant[i] && !skew_waiting && init_done_reg;
      end

      // The skew grant is decided a cycle ahead and registered, which keeps the
      // 16-way arbiter out of the FIFO pop path. A FIFO popped in this cycle
      // does not ask again until the next, so it is never granted while empty.
      for (i = 0; i < FEEDS_PER_LANE; i = i + 1) begin : g_feeds
        assign skew_req[i] = skew_valid[2*i+l] && !skew_grant_reg[i];
        assign skew_pop[2*i+l] = skew_grant_reg[i];
      end

      atk_rr_arb #(
          .N(BANKS_PER_LANE)
      ) join_arbiter (
          .clk        (clk),
          .rst        (rst),
          .req        (join_req),
          .advance    (join_waiting && !skew_waiting && init_done_reg),
          .grant      (join_grant),
          .grant_valid(join_waiting)
      );

      // Skew samples have no ready and are rare, so they go first.
      atk_rr_arb #(
          .N(FEEDS_PER_LANE)
      ) skew_arbiter (
          .clk        (clk),
          .rst        (rst),
          .req        (skew_req),
          .advance    (skew_any && init_done_reg),
          .grant      (skew_grant),
          .grant_valid(skew_any)
      );

      always @(posedge clk) begin
        if (rst) begin
          skew_grant_reg <= {FEEDS_PER_LANE{1'b0}};
        end else begin
          skew_grant_reg <= (skew_any && init_done_reg) ? skew_grant : {FEEDS_PER_LANE{1'b0}};
        end
      end

      // PICK
      reg [`ATK_JS_W-1:0] join_pick;
      reg [`ATK_SK_W-1:0] skew_pick;
      integer k;

      always @* begin
        join_pick = {`ATK_JS_W{1'b0}};
        for (k = 0; k < BANKS_PER_LANE; k = k + 1) begin
          if (join_grant[k]) begin
            join_pick = join_pick | join_data[(2*k+l)*`ATK_JS_W+:`ATK_JS_W];
          end
        end
        skew_pick = {`ATK_SK_W{1'b0}};
        for (k = 0; k < FEEDS_PER_LANE; k = k + 1) begin
          if (skew_grant_reg[k]) begin
            skew_pick = skew_pick | skew_data[(2*k+l)*`ATK_SK_W+:`ATK_SK_W];
          end
        end
      end

      reg        a_valid_reg;
      reg        a_skew_reg;
      reg [ 7:0] a_domain_reg;
      reg [ 1:0] a_slot_reg;
      reg [ 4:0] a_feed_reg;
      reg [31:0] a_value_reg;

      always @(posedge clk) begin
        if (rst) begin
          a_valid_reg <= 1'b0;
        end else begin
          a_valid_reg <= init_done_reg && (skew_waiting || join_waiting);
        end
      end

      always @(posedge clk) begin
        a_skew_reg   <= skew_waiting;
        a_domain_reg <= {2'd0, join_pick[`ATK_JS_DOMAIN]};
        a_slot_reg   <= join_pick[`ATK_JS_SLOT];
        a_feed_reg   <= skew_pick[`ATK_SK_FEED];
        a_value_reg  <= skew_waiting ? skew_pick[`ATK_SK_SKEW] : join_pick[`ATK_JS_DELAY];
      end

      // MAP TO ROW AND BIN
      wire [DOMAIN_IW+1:0] pair_index = {a_domain_reg[DOMAIN_IW-1:0], a_slot_reg};
      wire [`ATK_PM_W-1:0] pair = cfg_pairmap[pair_index*`ATK_PM_W+:`ATK_PM_W];
      wire [6:0] pair_hist = {1'b0, pair[`ATK_PM_HIST]};
      wire join_ok = (a_domain_reg < DOMAIN_LIMIT) && pair[`ATK_PM_VALID] &&
          (pair_hist < HIST_LIMIT);
      // verilator lint_off UNUSEDSIGNAL // upper bits stay zero in the smaller builds
      wire [6:0] skew_row = HIST_LIMIT + {2'd0, a_feed_reg};
      // verilator lint_on UNUSEDSIGNAL

      reg m_valid_reg;
      reg [ROW_W-1:0] m_row_reg;
      reg [5:0] m_bin_reg;
      reg [31:0] m_value_reg;
      reg m_signed_reg;

      always @(posedge clk) begin
        if (rst) begin
          m_valid_reg <= 1'b0;
        end else begin
          m_valid_reg <= a_valid_reg && (a_skew_reg || join_ok);
        end
      end

      always @(posedge clk) begin
        m_row_reg    <= a_skew_reg ? skew_row[ROW_W-1:0] : pair_hist[ROW_W-1:0];
        m_bin_reg    <= a_skew_reg ? skew_bin(a_value_reg) : join_bin(a_value_reg);
        m_value_reg  <= a_value_reg;
        m_signed_reg <= a_skew_reg;
      end

      // SCRUB WRITES
      // Words of the frozen copy with an old tag read as zero already. They
      // are rewritten as zero with the current tag so that the copy is clean
      // when it next becomes active.
      wire bin_stale = (lane_bin_data[l][BIN_W-1] != frozen_epoch);
      wire sum_stale = (lane_sum_data[l][SUM_W-1] != frozen_epoch);
      wire scrub_sum_check = scrub_check_reg && (scrub_check_addr_reg < ROW_END[ADDR_W-1:0]);

      atk_stats_lane #(
          .NUM_ROWS(NUM_ROWS),
          .ROW_W   (ROW_W),
          .BIN_W   (BIN_W),
          .SUM_W   (SUM_W)
      ) lane (
          .clk(clk),
          .rst(rst),
          .s_valid(m_valid_reg),
          .s_row(m_row_reg),
          .s_bin(m_bin_reg),
          .s_value(m_value_reg),
          .s_signed(m_signed_reg),
          .active(active_reg),
          .epoch(epoch_reg),
          .f_copy(init_active_reg ? 1'b0 : frozen),
          .f_both(init_active_reg),
          .f_bin_rd_en(f_bin_rd_en),
          .f_bin_addr(f_bin_addr),
          .f_bin_data(lane_bin_data[l]),
          .f_bin_wr_en(init_active_reg || (scrub_check_reg && bin_stale)),
          .f_bin_wr_addr(init_active_reg ? init_addr_reg[ADDR_W-1:0] : scrub_check_addr_reg),
          .f_bin_wr_data({init_active_reg ? 1'b0 : frozen_epoch, 32'd0}),
          .f_sum_rd_en(f_sum_rd_en),
          .f_sum_addr(f_sum_addr),
          .f_sum_data(lane_sum_data[l]),
          .f_sum_wr_en  ((init_active_reg && (init_addr_reg < ROW_END)) ||
                         (scrub_sum_check && sum_stale)),
          .f_sum_wr_addr(init_active_reg ? init_addr_reg[ROW_W-1:0] :
                         scrub_check_addr_reg[ROW_W-1:0]),
          .f_sum_wr_data({init_active_reg ? 1'b0 : frozen_epoch, 160'd0})
      );
    end
  endgenerate

  // INITIALIZATION, SWAP AND SCRUB
  // The CSR holds a snapshot until swap_ready and sends it in the next cycle,
  // so every pulse swaps at once. A read accepted now would still be in
  // flight then, which is why it drops the ready.
  reg read_busy;
  wire swap_idle = init_done_reg && !scrub_active_reg && !scrub_check_reg && !read_busy &&
      (drain_reg == 3'd0);
  wire swap = snapshot;

  assign swap_ready = swap_idle && !host_accept && !swap;

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg      <= 1'b1;
      init_addr_reg        <= {(ADDR_W + 1) {1'b0}};
      init_done_reg        <= 1'b0;
      active_reg           <= 1'b0;
      epoch_reg            <= 2'b00;
      scrub_active_reg     <= 1'b0;
      scrub_addr_reg       <= {(ADDR_W + 1) {1'b0}};
      scrub_check_reg      <= 1'b0;
      scrub_check_addr_reg <= {ADDR_W{1'b0}};
      drain_reg            <= 3'd0;
    end else begin
      if (init_active_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == BIN_END - 1'b1) begin
          init_active_reg <= 1'b0;
          init_done_reg   <= 1'b1;
        end
      end

      if (swap) begin
        active_reg        <= ~active_reg;
        epoch_reg[frozen] <= ~epoch_reg[frozen];
        scrub_active_reg  <= 1'b1;
        scrub_addr_reg    <= {(ADDR_W + 1) {1'b0}};
        drain_reg         <= DRAIN_CYCLES;
      end else begin
        if (drain_reg != 3'd0) begin
          drain_reg <= drain_reg - 3'd1;
        end
        if (scrub_issue) begin
          scrub_addr_reg <= scrub_addr_reg + 1'b1;
          if (scrub_addr_reg == BIN_END - 1'b1) begin
            scrub_active_reg <= 1'b0;
          end
        end
      end

      scrub_check_reg      <= scrub_issue;
      scrub_check_addr_reg <= scrub_addr_reg[ADDR_W-1:0];
    end
  end

  assign init_done = init_done_reg;

  // HOST READ DECODE
  wire       hist_is_skew = (s_hrd_hist >= SKEW_BASE);
  wire [6:0] skew_feed = s_hrd_hist - SKEW_BASE;
  wire       hist_ok = hist_is_skew ? (skew_feed < FEED_LIMIT) : (s_hrd_hist < HIST_LIMIT);
  // verilator lint_off UNUSEDSIGNAL // upper bits stay zero in the smaller builds
  wire [6:0] row_full = hist_is_skew ? (HIST_LIMIT + skew_feed) : s_hrd_hist;
  // verilator lint_on UNUSEDSIGNAL

  assign host_row      = row_full[ROW_W-1:0];
  assign host_bin_read = hist_ok && (s_hrd_word < WORD_COUNT);
  assign host_sum_read = hist_ok && (s_hrd_word >= WORD_COUNT) && (s_hrd_word <= WORD_SUM);
  assign s_hrd_ready   = init_done_reg && !read_busy && (drain_reg == 3'd0) && !swap;
  assign host_accept   = s_hrd_valid && s_hrd_ready;

  // HOST READ MERGE
  reg        r1_valid_reg;
  reg        r1_ok_reg;
  reg [ 6:0] r1_word_reg;
  reg        r1_signed_reg;
  reg        r2_valid_reg;
  reg [32:0] r2_low_reg;
  reg [31:0] r2_hi0_reg;
  reg [31:0] r2_hi1_reg;
  reg        r2_carry_reg;
  reg [ 1:0] r2_kind_reg;  // 0 count or bin, 1 extreme, 2 sum, 3 zero
  reg [31:0] r2_extreme_reg;
  reg        r2_signed_reg;

  localparam [1:0] KIND_COUNT = 2'd0;
  localparam [1:0] KIND_EXTREME = 2'd1;
  localparam [1:0] KIND_SUM = 2'd2;
  localparam [1:0] KIND_ZERO = 2'd3;

  always @* begin
    read_busy = r1_valid_reg || r2_valid_reg;
  end

  wire             bin0_ok = (lane_bin_data[0][BIN_W-1] == frozen_epoch);
  wire             bin1_ok = (lane_bin_data[1][BIN_W-1] == frozen_epoch);
  wire             sum0_ok = (lane_sum_data[0][SUM_W-1] == frozen_epoch);
  wire             sum1_ok = (lane_sum_data[1][SUM_W-1] == frozen_epoch);
  wire [SUM_W-2:0] sum0 = sum0_ok ? lane_sum_data[0][SUM_W-2:0] : {(SUM_W - 1) {1'b0}};
  wire [SUM_W-2:0] sum1 = sum1_ok ? lane_sum_data[1][SUM_W-2:0] : {(SUM_W - 1) {1'b0}};
  wire [     31:0] bin0 = bin0_ok ? lane_bin_data[0][31:0] : 32'd0;
  wire [     31:0] bin1 = bin1_ok ? lane_bin_data[1][31:0] : 32'd0;

  wire             empty0 = (sum0[31:0] == 32'd0);
  wire             empty1 = (sum1[31:0] == 32'd0);
  wire [     31:0] min0 = sum0[63:32];
  wire [     31:0] min1 = sum1[63:32];
  wire [     31:0] max0 = sum0[95:64];
  wire [     31:0] max1 = sum1[95:64];
  wire             min1_lower = r1_signed_reg ? ($signed(min1) < $signed(min0)) : (min1 < min0);
  wire             max1_higher = r1_signed_reg ? ($signed(max1) > $signed(max0)) : (max1 > max0);

  reg  [     31:0] extreme;
  reg  [     32:0] low;
  reg  [      1:0] kind;

  always @* begin
    kind    = KIND_ZERO;
    low     = 33'd0;
    extreme = 32'd0;
    if (r1_ok_reg) begin
      if (r1_word_reg < WORD_COUNT) begin
        kind = KIND_COUNT;
        low  = {1'b0, bin0} + {1'b0, bin1};
      end else if (r1_word_reg == WORD_COUNT) begin
        kind = KIND_COUNT;
        low  = {1'b0, sum0[31:0]} + {1'b0, sum1[31:0]};
      end else if (r1_word_reg == WORD_SUM) begin
        kind = KIND_SUM;
        low  = {1'b0, sum0[127:96]} + {1'b0, sum1[127:96]};
      end else if ((r1_word_reg == WORD_MIN) || (r1_word_reg == WORD_MAX)) begin
        kind = KIND_EXTREME;
        if (r1_word_reg == WORD_MIN) begin
          extreme = empty0 ? min1 : (empty1 ? min0 : (min1_lower ? min1 : min0));
        end else begin
          extreme = empty0 ? max1 : (empty1 ? max0 : (max1_higher ? max1 : max0));
        end
        if (empty0 && empty1) begin
          extreme = 32'd0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      m_hrd_valid  <= 1'b0;
    end else begin
      r1_valid_reg <= host_accept;
      r2_valid_reg <= r1_valid_reg;
      m_hrd_valid  <= r2_valid_reg;
    end
  end

  always @(posedge clk) begin
    r1_ok_reg      <= hist_ok && (host_bin_read || host_sum_read);
    r1_word_reg    <= s_hrd_word;
    r1_signed_reg  <= hist_is_skew;
    r2_kind_reg    <= kind;
    r2_low_reg     <= low;
    r2_hi0_reg     <= sum0[159:128];
    r2_hi1_reg     <= sum1[159:128];
    r2_carry_reg   <= low[32];
    r2_extreme_reg <= extreme;
    r2_signed_reg  <= r1_signed_reg;

    case (r2_kind_reg)
      KIND_COUNT: m_hrd_data <= {31'd0, r2_low_reg};
      KIND_EXTREME: m_hrd_data <= {{32{r2_signed_reg && r2_extreme_reg[31]}}, r2_extreme_reg};
      KIND_SUM: m_hrd_data <= {r2_hi0_reg + r2_hi1_reg + {31'd0, r2_carry_reg}, r2_low_reg[31:0]};
      default: m_hrd_data <= 64'd0;
    endcase
  end

endmodule
