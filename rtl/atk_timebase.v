// Block time anchored to the newest start-of-frame timestamp and advanced by the tick between anchors.
module atk_timebase #(
    parameter integer NUM_PORTS = 8
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [   NUM_PORTS-1:0] s_sof_valid,
    input  wire [NUM_PORTS*64-1:0] s_sof_ts,
    input  wire [            31:0] cfg_tick,
    input  wire [            31:0] cfg_resync_step,
    output wire [            63:0] now_ts,
    output wire                    now_valid,
    output wire                    cnt_time_step
);

  // Inputs are padded to a power of two so the selection tree is regular.
  localparam integer LEVELS = (NUM_PORTS <= 1) ? 1 : $clog2(NUM_PORTS);
  localparam integer LEAVES = 1 << LEVELS;

  genvar level;
  genvar node;

  // INPUT REGISTERS
  reg [   LEAVES-1:0] in_valid_reg;
  reg [LEAVES*64-1:0] in_ts_reg;
  reg [         31:0] tick_reg;
  reg [         31:0] resync_step_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= {LEAVES{1'b0}};
    end else begin
      in_valid_reg <= {{(LEAVES - NUM_PORTS) {1'b0}}, s_sof_valid};
    end
  end

  // The tick and the step are registered, so a new tick shows in now_ts three
  // cycles after it is written.
  always @(posedge clk) begin
    in_ts_reg       <= {{((LEAVES - NUM_PORTS) * 64) {1'b0}}, s_sof_ts};
    tick_reg        <= cfg_tick;
    resync_step_reg <= cfg_resync_step;
  end

  // NEWEST SOF SELECTION
  // Each tree level takes two cycles: the low halves are subtracted first and
  // the borrow is registered, then the high halves give the sign. Level 0 is
  // the input registers, level LEVELS holds the single candidate.
  wire [(LEVELS+1)*LEAVES-1:0] tree_valid;
  // verilator lint_off UNUSEDSIGNAL
  // upper nodes of each level past the first are tied off and never read
  wire [(LEVELS+1)*LEAVES*64-1:0] tree_ts;
  // verilator lint_on UNUSEDSIGNAL

  assign tree_valid[0+:LEAVES] = in_valid_reg;
  assign tree_ts[0+:LEAVES*64] = in_ts_reg;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer WIDTH_IN = LEAVES >> level;
      localparam integer WIDTH_OUT = WIDTH_IN >> 1;
      for (node = 0; node < WIDTH_OUT; node = node + 1) begin : g_node
        wire        a_valid = tree_valid[level*LEAVES+2*node];
        wire        b_valid = tree_valid[level*LEAVES+2*node+1];
        wire [63:0] a_ts = tree_ts[(level*LEAVES+2*node)*64+:64];
        wire [63:0] b_ts = tree_ts[(level*LEAVES+2*node+1)*64+:64];

        // low half
        reg         stage_a_valid_reg;
        reg         stage_b_valid_reg;
        reg  [63:0] stage_a_ts_reg;
        reg  [63:0] stage_b_ts_reg;
        reg         stage_borrow_reg;
        wire        low_borrow = (b_ts[31:0] < a_ts[31:0]);

        always @(posedge clk) begin
          if (rst) begin
            stage_a_valid_reg <= 1'b0;
            stage_b_valid_reg <= 1'b0;
          end else begin
            stage_a_valid_reg <= a_valid;
            stage_b_valid_reg <= b_valid;
          end
        end

        always @(posedge clk) begin
          stage_a_ts_reg   <= a_ts;
          stage_b_ts_reg   <= b_ts;
          stage_borrow_reg <= low_borrow;
        end

        // high half and pick
        // verilator lint_off UNUSEDSIGNAL
        // only the sign of the difference is used
        wire [31:0] high_diff = stage_b_ts_reg[63:32] - stage_a_ts_reg[63:32] - {31'd0, stage_borrow_reg};
        // verilator lint_on UNUSEDSIGNAL
        wire b_newer = ~high_diff[31];
        wire pick_b = stage_b_valid_reg & (~stage_a_valid_reg | b_newer);
        reg pick_valid_reg;
        reg [63:0] pick_ts_reg;

        always @(posedge clk) begin
          if (rst) begin
            pick_valid_reg <= 1'b0;
          end else begin
            pick_valid_reg <= stage_a_valid_reg | stage_b_valid_reg;
          end
        end

        always @(posedge clk) begin
          pick_ts_reg <= pick_b ? stage_b_ts_reg : stage_a_ts_reg;
        end

        assign tree_valid[(level+1)*LEAVES+node] = pick_valid_reg;
        assign tree_ts[((level+1)*LEAVES+node)*64+:64] = pick_ts_reg;
      end
      for (node = WIDTH_OUT; node < LEAVES; node = node + 1) begin : g_unused
        assign tree_valid[(level+1)*LEAVES+node] = 1'b0;
        assign tree_ts[((level+1)*LEAVES+node)*64+:64] = 64'd0;
      end
    end
  endgenerate

  wire cand_valid = tree_valid[LEVELS*LEAVES];
  wire [63:0] cand_ts = tree_ts[LEVELS*LEAVES*64+:64];

  // ANCHOR COMPARE, LOW HALVES
  // The candidate is compared with the anchor and with the candidate one
  // stage ahead, which becomes the anchor if it loads. The decision stage
  // picks the right compare, so the loop carries only one bit.
  reg [63:0] anchor_reg;
  reg anchor_valid_reg;

  reg cmp_valid_reg;
  reg [63:0] cmp_ts_reg;
  reg [31:0] cmp_tick_lo_reg;  // candidate plus tick, low half
  reg cmp_tick_carry_reg;
  reg [31:0] cmp_anchor_hi_reg;
  reg [31:0] cmp_prev_hi_reg;
  reg [15:0] cmp_step_hi_reg;
  reg cmp_anchor_borrow_reg;
  reg cmp_prev_borrow_reg;
  reg [1:0] cmp_anchor_carry_reg;  // signed carry of the step sum
  reg [1:0] cmp_prev_carry_reg;
  reg cmp_anchor_low_zero_reg;
  reg cmp_prev_low_zero_reg;

  wire [47:0] step_q = {resync_step_reg, 16'd0};

  // verilator lint_off UNUSEDSIGNAL
  // only the carry out of the low step sums is used
  wire [33:0] anchor_step_low = {2'b00, cand_ts[31:0]} - {2'b00, anchor_reg[31:0]} + {2'b00, step_q[31:0]};
  wire [33:0] prev_step_low = {2'b00, cand_ts[31:0]} - {2'b00, cmp_ts_reg[31:0]} + {2'b00, step_q[31:0]};
  // verilator lint_on UNUSEDSIGNAL
  wire [32:0] tick_low = {1'b0, cand_ts[31:0]} + {1'b0, tick_reg};

  always @(posedge clk) begin
    if (rst) begin
      cmp_valid_reg <= 1'b0;
    end else begin
      cmp_valid_reg <= cand_valid;
    end
  end

  always @(posedge clk) begin
    cmp_ts_reg              <= cand_ts;
    cmp_tick_lo_reg         <= tick_low[31:0];
    cmp_tick_carry_reg      <= tick_low[32];
    cmp_anchor_hi_reg       <= anchor_reg[63:32];
    cmp_prev_hi_reg         <= cmp_ts_reg[63:32];
    cmp_step_hi_reg         <= step_q[47:32];
    cmp_anchor_borrow_reg   <= (cand_ts[31:0] < anchor_reg[31:0]);
    cmp_prev_borrow_reg     <= (cand_ts[31:0] < cmp_ts_reg[31:0]);
    cmp_anchor_carry_reg    <= anchor_step_low[33:32];
    cmp_prev_carry_reg      <= prev_step_low[33:32];
    cmp_anchor_low_zero_reg <= (cand_ts[31:0] == anchor_reg[31:0]);
    cmp_prev_low_zero_reg   <= (cand_ts[31:0] == cmp_ts_reg[31:0]);
  end

  // ANCHOR COMPARE, HIGH HALVES
  // The low half of cand - ref + step lies in (-2^32, 2^33), so its top two
  // bits are a signed carry of -1, 0 or +1 into the high half.
  function automatic [1:0] relation;  // {newer, older by more than the step}
    input [31:0] cand_hi;
    input [31:0] ref_hi;
    input [15:0] step_hi;
    input borrow;
    input [1:0] carry;
    input low_zero;
    reg [31:0] diff_hi;
    // verilator lint_off UNUSEDSIGNAL
    // only the sign is used
    reg [31:0] step_sum_hi;
    // verilator lint_on UNUSEDSIGNAL
    begin
      diff_hi     = cand_hi - ref_hi - {31'd0, borrow};
      step_sum_hi = cand_hi - ref_hi + {16'd0, step_hi} + {{30{carry[1]}}, carry};
      relation[1] = ~diff_hi[31] & ~((diff_hi == 32'd0) & low_zero);
      relation[0] = step_sum_hi[31];
    end
  endfunction

  reg [1:0] anchor_rel;
  reg [1:0] prev_rel;

  always @* begin
    anchor_rel = relation(
      cmp_ts_reg[63:32],
      cmp_anchor_hi_reg,
      cmp_step_hi_reg,
      cmp_anchor_borrow_reg,
      cmp_anchor_carry_reg,
      cmp_anchor_low_zero_reg
    );
    prev_rel = relation(
      cmp_ts_reg[63:32],
      cmp_prev_hi_reg,
      cmp_step_hi_reg,
      cmp_prev_borrow_reg,
      cmp_prev_carry_reg,
      cmp_prev_low_zero_reg
    );
  end

  // DECISION
  reg        load_reg;  // previous candidate loaded
  wire [1:0] rel = load_reg ? prev_rel : anchor_rel;
  wire       load = cmp_valid_reg & (~anchor_valid_reg | rel[1] | rel[0]);
  wire       time_step = cmp_valid_reg & anchor_valid_reg & ~rel[1] & rel[0];

  always @(posedge clk) begin
    if (rst) begin
      load_reg         <= 1'b0;
      anchor_valid_reg <= 1'b0;
    end else begin
      load_reg <= load;
      if (load) begin
        anchor_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      anchor_reg <= cmp_ts_reg;
    end
  end

  // TIME LOOP
  // The low half holds now + tick, the high half lags it by the registered
  // carry, and the output pairs the high half with the low half of the cycle
  // before so the two always agree.
  reg  [31:0] now_lo_reg;
  reg         now_carry_reg;
  reg  [31:0] now_hi_reg;
  reg  [31:0] out_lo_reg;
  reg         now_valid_reg;
  reg         time_step_reg;

  wire [32:0] now_lo_sum = {1'b0, now_lo_reg} + {1'b0, tick_reg};

  always @(posedge clk) begin
    if (rst) begin
      now_lo_reg    <= 32'd0;
      now_carry_reg <= 1'b0;
      now_hi_reg    <= 32'd0;
      out_lo_reg    <= 32'd0;
      now_valid_reg <= 1'b0;
      time_step_reg <= 1'b0;
    end else begin
      time_step_reg <= time_step;
      if (load) begin
        now_lo_reg    <= cmp_tick_lo_reg;
        now_carry_reg <= cmp_tick_carry_reg;
        now_hi_reg    <= cmp_ts_reg[63:32];
        out_lo_reg    <= cmp_ts_reg[31:0];
        now_valid_reg <= 1'b1;
      end else if (now_valid_reg) begin
        now_lo_reg    <= now_lo_sum[31:0];
        now_carry_reg <= now_lo_sum[32];
        now_hi_reg    <= now_hi_reg + {31'd0, now_carry_reg};
        out_lo_reg    <= now_lo_reg;
      end
    end
  end

  assign now_ts        = {now_hi_reg, out_lo_reg};
  assign now_valid     = now_valid_reg;
  assign cnt_time_step = time_step_reg;

endmodule
