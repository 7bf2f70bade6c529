// Simple dual-port RAM with one write port and one registered read port.
module atk_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer AW = $clog2(DEPTH);

`ifdef ATK_SYNTH_MACROS
  // Arrays up to this size stay in flops even when macros are selected.
  localparam integer FLOP_LIMIT_BITS = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT_BITS) ? 1 : 0;
`ifdef ATK_RAM_1R1W_COPIES
  // Deeper than the largest register file, use two single-port copies.
  localparam integer USE_COPIES = (USE_MACRO != 0 && DEPTH > 128) ? 1 : 0;
`else
  localparam integer USE_COPIES = 0;
`endif
`else
  localparam integer USE_MACRO = 0;
  localparam integer USE_COPIES = 0;
`endif

  // REGISTER FILE MACRO CATALOGUE
  // Area is the LEF outline grown by the 2 um placement halo on every side,
  // in units of 0.01 um2, so that many small macros are not favoured over
  // one large one.
  localparam integer NUM_MACROS = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 20966;
        1: macro_area = 39552;
        default: macro_area = 46474;
      endcase
    end
  endfunction

  `include "atk_ram_pick.vh"

  generate
    if (USE_COPIES != 0) begin : g_copies

      // TWO SINGLE-PORT COPIES
      // A read and a write in one cycle always go to different copies. The
      // table holds, for every address, the copy with the latest word. A
      // write goes to the copy that is not being read, so a read in the
      // cycle of a write to its address still returns the old word.
      localparam integer SLOTS = 1 << AW;

      reg [SLOTS-1:0] latest_reg;  // set where copy 1 holds the word
      reg             rd_copy_reg;

      // The table has no reset because any start value is consistent. It
      // starts at zero in simulation only, so that a read of a word never
      // written does not turn the copy select unknown and drop a write.
      // synthesis translate_off
      initial latest_reg = {SLOTS{1'b0}};
      // synthesis translate_on

      wire             rd_copy = latest_reg[rd_addr];
      wire             wr_copy = rd_en & ~rd_copy;

      wire [      1:0] copy_we = wr_en ? {wr_copy, ~wr_copy} : 2'b00;
      wire [      1:0] copy_re = rd_en ? {rd_copy, ~rd_copy} : 2'b00;

      wire [WIDTH-1:0] copy_rd_data                                  [0:1];

      genvar copy;
      for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
        atk_ram_1rw #(
            .WIDTH(WIDTH),
            .DEPTH(DEPTH)
        ) ram (
            .clk    (clk),
            .en     (copy_we[copy] | copy_re[copy]),
            .we     (copy_we[copy]),
            .addr   (copy_we[copy] ? wr_addr : rd_addr),
            .wr_data(wr_data),
            .rd_data(copy_rd_data[copy])
        );
      end

      always @(posedge clk) begin
        if (wr_en) begin
          latest_reg[wr_addr] <= wr_copy;
        end
        if (rd_en) begin
          rd_copy_reg <= rd_copy;
        end
      end

      assign rd_data = copy_rd_data[rd_copy_reg];

    end else if (USE_MACRO != 0) begin : g_macro

      // TILING
      // Deep arrays are banked in depth. Every bank has its own read and
      // write port, so the two ports never conflict.
      localparam integer MACRO = pick_macro(DEPTH, WIDTH);
      localparam integer MD = macro_depth(MACRO);
      localparam integer MW = macro_width(MACRO);
      localparam integer MAW = $clog2(MD);
      localparam integer ROWS = (DEPTH + MD - 1) / MD;
      localparam integer COLS = (WIDTH + MW - 1) / MW;
      localparam integer RAW = (AW > MAW) ? AW - MAW : 1;
      localparam integer FULL_AW = MAW + RAW;

      reg [FULL_AW-1:0] wr_addr_full;
      reg [FULL_AW-1:0] rd_addr_full;
      reg [COLS*MW-1:0] wr_data_full;

      always @* begin
        wr_addr_full            = {FULL_AW{1'b0}};
        wr_addr_full[AW-1:0]    = wr_addr;
        rd_addr_full            = {FULL_AW{1'b0}};
        rd_addr_full[AW-1:0]    = rd_addr;
        wr_data_full            = {(COLS * MW) {1'b0}};
        wr_data_full[WIDTH-1:0] = wr_data;
      end

      wire [RAW-1:0] wr_row = wr_addr_full[MAW+:RAW];
      wire [MAW-1:0] wr_local = wr_addr_full[MAW-1:0];
      wire [RAW-1:0] rd_row = rd_addr_full[MAW+:RAW];
      wire [MAW-1:0] rd_local = rd_addr_full[MAW-1:0];

      // The row array is padded to a power of two so that the read select
      // never indexes past its end.
      localparam integer ROW_SLOTS = 1 << RAW;

      wire [COLS*MW-1:0] row_rd_data[0:ROW_SLOTS-1];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_wen = wr_en & (wr_row == row);
        wire tile_ren = rd_en & (rd_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MW-1:0] tile_wd = wr_data_full[col*MW+:MW];
          wire [MW-1:0] tile_rd;

          case (MACRO)
            0: begin : g_m
              fakeregfile_32x46 macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_local),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_local),
                  .wdata_in (tile_wd),
                  .wmask_in ({MW{1'b1}})
              );
            end
            1: begin : g_m
              fakeregfile_64x64 macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_local),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_local),
                  .wdata_in (tile_wd),
                  .wmask_in ({MW{1'b1}})
              );
            end
            default:
            begin : g_m
              fakeregfile_128x64 macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_local),
                  .rdata_out(tile_rd),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_local),
                  .wdata_in (tile_wd),
                  .wmask_in ({MW{1'b1}})
              );
            end
          endcase

          assign row_rd_data[row][col*MW+:MW] = tile_rd;
        end
      end

      for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_pad
        assign row_rd_data[row] = {(COLS * MW) {1'b0}};
      end

      // READ SELECT AND HOLD
      // The macro output is only trusted the cycle after a read. A hold
      // register keeps the last read value so the port behaves like the flop
      // array when rd_en is low.
      reg                rd_valid_reg;
      reg  [    RAW-1:0] rd_row_reg;
      reg  [  WIDTH-1:0] hold_reg;

      // verilator lint_off UNUSEDSIGNAL  // macro columns past WIDTH are padding
      wire [COLS*MW-1:0] selected_row = row_rd_data[rd_row_reg];
      // verilator lint_on UNUSEDSIGNAL

      wire [  WIDTH-1:0] rd_value = rd_valid_reg ? selected_row[WIDTH-1:0] : hold_reg;

      always @(posedge clk) begin
        rd_valid_reg <= rd_en;
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
        hold_reg <= rd_value;
      end

      assign rd_data = rd_value;

    end else begin : g_array

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr[AW-1:0]] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr[AW-1:0]];
        end
      end

      assign rd_data = rd_data_reg;

    end
  endgenerate

endmodule
