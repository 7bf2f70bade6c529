// Single-port RAM with registered read data.
module atk_ram_1rw #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wr_data,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer AW = $clog2(DEPTH);

`ifdef ATK_SYNTH_MACROS
  // Arrays up to this size stay in flops even when macros are selected.
  localparam integer FLOP_LIMIT_BITS = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // SINGLE-PORT MACRO CATALOGUE
  // Area is the LEF outline grown by the 2 um placement halo on every side,
  // in units of 0.01 um2, so that many small macros are not favoured over
  // one large one.
  localparam integer NUM_MACROS = 15;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0, 1, 2, 3, 10, 11: macro_depth = 64;
        4: macro_depth = 128;
        5, 6, 7, 12, 13: macro_depth = 256;
        8: macro_depth = 2048;
        9: macro_depth = 32;
        default: macro_depth = 512;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        8: macro_width = 39;
        9: macro_width = 46;
        10: macro_width = 20;
        11: macro_width = 22;
        12: macro_width = 64;
        13: macro_width = 128;
        default: macro_width = 8;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 14455;
        1: macro_area = 17110;
        2: macro_area = 18630;
        3: macro_area = 189230;
        4: macro_area = 53043;
        5: macro_area = 56856;
        6: macro_area = 59478;
        7: macro_area = 327800;
        8: macro_area = 415070;
        9: macro_area = 15322;
        10: macro_area = 14166;
        11: macro_area = 15033;
        12: macro_area = 95312;
        13: macro_area = 182336;
        default: macro_area = 37628;
      endcase
    end
  endfunction

  `include "atk_ram_pick.vh"

  generate
    if (USE_MACRO != 0) begin : g_macro

      // TILING
      localparam integer MACRO = pick_macro(DEPTH, WIDTH);
      localparam integer MD = macro_depth(MACRO);
      localparam integer MW = macro_width(MACRO);
      localparam integer MAW = $clog2(MD);
      localparam integer ROWS = (DEPTH + MD - 1) / MD;
      localparam integer COLS = (WIDTH + MW - 1) / MW;
      localparam integer RAW = (AW > MAW) ? AW - MAW : 1;
      localparam integer FULL_AW = MAW + RAW;

      reg [FULL_AW-1:0] addr_full;
      reg [COLS*MW-1:0] wr_data_full;

      always @* begin
        addr_full               = {FULL_AW{1'b0}};
        addr_full[AW-1:0]       = addr;
        wr_data_full            = {(COLS * MW) {1'b0}};
        wr_data_full[WIDTH-1:0] = wr_data;
      end

      wire [RAW-1:0] addr_row = addr_full[MAW+:RAW];
      wire [MAW-1:0] addr_local = addr_full[MAW-1:0];

      // The row array is padded to a power of two so that the read select
      // never indexes past its end.
      localparam integer ROW_SLOTS = 1 << RAW;

      wire [COLS*MW-1:0] row_rd_data[0:ROW_SLOTS-1];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ce = en & (addr_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MW-1:0] tile_wd = wr_data_full[col*MW+:MW];
          wire [MW-1:0] tile_rd;

          case (MACRO)
            0: begin : g_m
              fakeram7_64x21 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            1: begin : g_m
              fakeram7_64x25 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            2: begin : g_m
              fakeram7_64x28 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            3: begin : g_m
              fakeram7_64x256 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            4: begin : g_m
              fakeram7_128x64 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            5: begin : g_m
              fakeram7_256x32 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            6: begin : g_m
              fakeram7_256x34 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            7: begin : g_m
              fakeram7_256x256 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            8: begin : g_m
              fakeram7_2048x39 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            9: begin : g_m
              fakeram_32x46 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            10: begin : g_m
              fakeram_64x20 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            11: begin : g_m
              fakeram_64x22 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            12: begin : g_m
              fakeram_256x64 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            13: begin : g_m
              fakeram_256x128 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            default:
            begin : g_m
              fakeram_512x8 macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(addr_local),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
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
      // The macro output is only trusted the cycle after a read, because a
      // write or an idle cycle may change it. A hold register keeps the last
      // read value so the port behaves like the flop array.
      reg                rd_valid_reg;
      reg  [    RAW-1:0] rd_row_reg;
      reg  [  WIDTH-1:0] hold_reg;

      // verilator lint_off UNUSEDSIGNAL  // macro columns past WIDTH are padding
      wire [COLS*MW-1:0] selected_row = row_rd_data[rd_row_reg];
      // verilator lint_on UNUSEDSIGNAL

      wire [  WIDTH-1:0] rd_value = rd_valid_reg ? selected_row[WIDTH-1:0] : hold_reg;

      always @(posedge clk) begin
        rd_valid_reg <= en & ~we;
        if (en && !we) begin
          rd_row_reg <= addr_row;
        end
        hold_reg <= rd_value;
      end

      assign rd_data = rd_value;

    end else begin : g_array

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr[AW-1:0]] <= wr_data;
          end else begin
            rd_data_reg <= mem[addr[AW-1:0]];
          end
        end
      end

      assign rd_data = rd_data_reg;

    end
  endgenerate

endmodule
