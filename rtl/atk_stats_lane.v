// Statistics update lane with two histogram copies and a forwarding read-modify-write pipeline.
module atk_stats_lane #(
    parameter integer NUM_ROWS = 96,
    parameter integer ROW_W    = 7,    // clog2(NUM_ROWS)
    parameter integer BIN_W    = 33,   // tag, count
    parameter integer SUM_W    = 161   // tag, hi, lo, max, min, count
) (
    input  wire             clk,
    input  wire             rst,
    // mapped samples
    input  wire             s_valid,
    input  wire [ROW_W-1:0] s_row,
    input  wire [      5:0] s_bin,
    input  wire [     31:0] s_value,
    input  wire             s_signed,
    input  wire             active,         // copy that takes samples
    input  wire [      1:0] epoch,          // tag bit of each copy
    // frozen side: host reads, scrub and initialization
    input  wire             f_copy,
    input  wire             f_both,         // writes go to both copies
    input  wire             f_bin_rd_en,
    input  wire [ROW_W+5:0] f_bin_addr,
    output wire [BIN_W-1:0] f_bin_data,
    input  wire             f_bin_wr_en,
    input  wire [ROW_W+5:0] f_bin_wr_addr,
    input  wire [BIN_W-1:0] f_bin_wr_data,
    input  wire             f_sum_rd_en,
    input  wire [ROW_W-1:0] f_sum_addr,
    output wire [SUM_W-1:0] f_sum_data,
    input  wire             f_sum_wr_en,
    input  wire [ROW_W-1:0] f_sum_wr_addr,
    input  wire [SUM_W-1:0] f_sum_wr_data
);

  localparam integer BIN_DEPTH = NUM_ROWS * 64;

  // ISSUE
  reg             c_valid_reg;
  reg             c_copy_reg;
  reg [ROW_W-1:0] c_row_reg;
  reg [      5:0] c_bin_reg;
  reg [     31:0] c_value_reg;
  reg             c_signed_reg;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    c_copy_reg   <= active;
    c_row_reg    <= s_row;
    c_bin_reg    <= s_bin;
    c_value_reg  <= s_value;
    c_signed_reg <= s_signed;
  end

  // WRITE STAGE REGISTERS
  reg w_valid_reg;
  reg w_copy_reg;
  reg [ROW_W-1:0] w_row_reg;
  reg [5:0] w_bin_reg;
  reg [31:0] w_bin_count_reg;
  reg [31:0] w_count_reg;
  reg [31:0] w_min_reg;
  reg [31:0] w_max_reg;
  reg [31:0] w_lo_reg;
  reg w_carry_reg;
  reg [31:0] w_hi_in_reg;
  reg [31:0] w_hi_add_reg;

  wire [31:0] w_hi = w_hi_in_reg + w_hi_add_reg + {31'd0, w_carry_reg};

  // Last written sample, for the read that raced its write.
  reg h_valid_reg;
  reg h_copy_reg;
  reg [ROW_W-1:0] h_row_reg;
  reg [5:0] h_bin_reg;
  reg [31:0] h_bin_count_reg;
  reg [31:0] h_count_reg;
  reg [31:0] h_min_reg;
  reg [31:0] h_max_reg;
  reg [31:0] h_lo_reg;
  reg [31:0] h_hi_reg;

  // STORAGE
  wire [BIN_W-1:0] bin_rd_data[0:1];
  wire [SUM_W-1:0] sum_rd_data[0:1];

  wire [BIN_W-1:0] pipe_bin_word = {epoch[w_copy_reg], w_bin_count_reg};
  wire [SUM_W-1:0] pipe_sum_word = {
    epoch[w_copy_reg], w_hi, w_lo_reg, w_max_reg, w_min_reg, w_count_reg
  };

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      wire pipe_read = s_valid && (active == c);
      wire frozen_read_bin = f_bin_rd_en && (f_copy == c);
      wire frozen_read_sum = f_sum_rd_en && (f_copy == c);
      wire pipe_write = w_valid_reg && (w_copy_reg == c);
      wire frozen_write_bin = f_bin_wr_en && (f_both || (f_copy == c));
      wire frozen_write_sum = f_sum_wr_en && (f_both || (f_copy == c));

      atk_ram_1r1w #(
          .WIDTH(BIN_W),
          .DEPTH(BIN_DEPTH)
      ) bin_ram (
          .clk    (clk),
          .wr_en  (pipe_write || frozen_write_bin),
          .wr_addr(pipe_write ? {w_row_reg, w_bin_reg} : f_bin_wr_addr),
          .wr_data(pipe_write ? pipe_bin_word : f_bin_wr_data),
          .rd_en  (pipe_read || frozen_read_bin),
          .rd_addr(pipe_read ? {s_row, s_bin} : f_bin_addr),
          .rd_data(bin_rd_data[c])
      );

      atk_ram_1r1w #(
          .WIDTH(SUM_W),
          .DEPTH(NUM_ROWS)
      ) summary_ram (
          .clk    (clk),
          .wr_en  (pipe_write || frozen_write_sum),
          .wr_addr(pipe_write ? w_row_reg : f_sum_wr_addr),
          .wr_data(pipe_write ? pipe_sum_word : f_sum_wr_data),
          .rd_en  (pipe_read || frozen_read_sum),
          .rd_addr(pipe_read ? s_row : f_sum_addr),
          .rd_data(sum_rd_data[c])
      );
    end
  endgenerate

  assign f_bin_data = bin_rd_data[f_copy];
  assign f_sum_data = sum_rd_data[f_copy];

  // COMPUTE
  wire [BIN_W-1:0] ram_bin = bin_rd_data[c_copy_reg];
  wire [SUM_W-1:0] ram_sum = sum_rd_data[c_copy_reg];
  wire ram_current = (ram_sum[SUM_W-1] == epoch[c_copy_reg]);
  wire ram_bin_current = (ram_bin[BIN_W-1] == epoch[c_copy_reg]);

  wire same_row_w = w_valid_reg && (w_copy_reg == c_copy_reg) && (w_row_reg == c_row_reg);
  wire same_row_h = h_valid_reg && (h_copy_reg == c_copy_reg) && (h_row_reg == c_row_reg);
  wire same_bin_w = same_row_w && (w_bin_reg == c_bin_reg);
  wire same_bin_h = same_row_h && (h_bin_reg == c_bin_reg);

  reg [31:0] old_bin;
  reg [31:0] old_count;
  reg [31:0] old_min;
  reg [31:0] old_max;
  reg [31:0] old_lo;
  reg [31:0] old_hi;

  always @* begin
    if (same_bin_w) begin
      old_bin = w_bin_count_reg;
    end else if (same_bin_h) begin
      old_bin = h_bin_count_reg;
    end else if (ram_bin_current) begin
      old_bin = ram_bin[31:0];
    end else begin
      old_bin = 32'd0;
    end

    if (same_row_w) begin
      old_count = w_count_reg;
      old_min   = w_min_reg;
      old_max   = w_max_reg;
      old_lo    = w_lo_reg;
      old_hi    = w_hi;
    end else if (same_row_h) begin
      old_count = h_count_reg;
      old_min   = h_min_reg;
      old_max   = h_max_reg;
      old_lo    = h_lo_reg;
      old_hi    = h_hi_reg;
    end else if (ram_current) begin
      old_count = ram_sum[31:0];
      old_min   = ram_sum[63:32];
      old_max   = ram_sum[95:64];
      old_lo    = ram_sum[127:96];
      old_hi    = ram_sum[159:128];
    end else begin
      old_count = 32'd0;
      old_min   = 32'd0;
      old_max   = 32'd0;
      old_lo    = 32'd0;
      old_hi    = 32'd0;
    end
  end

  // Counts stick at all ones instead of wrapping.
  wire [32:0] bin_inc = {1'b0, old_bin} + 33'd1;
  wire [32:0] count_inc = {1'b0, old_count} + 33'd1;
  wire empty = (old_count == 32'd0);
  wire below_min = c_signed_reg ? ($signed(
      c_value_reg
  ) < $signed(
      old_min
  )) : (c_value_reg < old_min);
  wire above_max = c_signed_reg ? ($signed(
      c_value_reg
  ) > $signed(
      old_max
  )) : (c_value_reg > old_max);
  wire [32:0] lo_sum = {1'b0, old_lo} + {1'b0, c_value_reg};

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      h_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= c_valid_reg;
      h_valid_reg <= w_valid_reg;
    end
  end

  always @(posedge clk) begin
    w_copy_reg      <= c_copy_reg;
    w_row_reg       <= c_row_reg;
    w_bin_reg       <= c_bin_reg;
    w_bin_count_reg <= bin_inc[32] ? 32'hFFFF_FFFF : bin_inc[31:0];
    w_count_reg     <= count_inc[32] ? 32'hFFFF_FFFF : count_inc[31:0];
    w_min_reg       <= (empty || below_min) ? c_value_reg : old_min;
    w_max_reg       <= (empty || above_max) ? c_value_reg : old_max;
    w_lo_reg        <= lo_sum[31:0];
    w_carry_reg     <= lo_sum[32];
    w_hi_in_reg     <= old_hi;
    w_hi_add_reg    <= {32{c_signed_reg && c_value_reg[31]}};

    h_copy_reg      <= w_copy_reg;
    h_row_reg       <= w_row_reg;
    h_bin_reg       <= w_bin_reg;
    h_bin_count_reg <= w_bin_count_reg;
    h_count_reg     <= w_count_reg;
    h_min_reg       <= w_min_reg;
    h_max_reg       <= w_max_reg;
    h_lo_reg        <= w_lo_reg;
    h_hi_reg        <= w_hi;
  end

endmodule
