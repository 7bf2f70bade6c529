// Read window of a small-build lane beside its copy with exp_rots_reg reset to ones.
module M14_miter #(
    parameter integer LANE          = 1,
    parameter integer NUM_PORTS     = 4,
    parameter integer DATA_W        = 64,
    parameter integer NUM_FEEDS     = 8,
    parameter integer NUM_CELLS     = 256,
    parameter integer NUM_BUF_BANKS = 8,
    parameter integer LANE_SLOTS    = 8,
    parameter integer READ_WINDOW   = 4
) (
    input wire                                                   clk,
    input wire                                                   rst,
    input wire [                       $clog2(NUM_BUF_BANKS)-1:0] tslot,
    input wire                                                   load_valid,
    input wire [                           $clog2(NUM_CELLS)-1:0] load_cell,
    input wire [                          $clog2(LANE_SLOTS)-1:0] load_slot,
    input wire [                           $clog2(NUM_FEEDS)-1:0] load_feed,
    input wire [                      $clog2(256/(DATA_W/8))-1:0] load_end,
    input wire [(256/(DATA_W/8)/NUM_BUF_BANKS)*$clog2(NUM_BUF_BANKS)-1:0] load_rots,
    input wire                                                   free_room
);

  localparam integer BANK_AW = $clog2(NUM_CELLS * (256 / (DATA_W / 8)) / NUM_BUF_BANKS);
  localparam integer BEAT_AW = $clog2(LANE_SLOTS) + $clog2(256 / (DATA_W / 8));
  localparam integer OUT_W = 4 + BANK_AW + BEAT_AW + $clog2(NUM_CELLS) + $clog2(NUM_FEEDS) +
      $clog2(LANE_SLOTS);

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] fault_out;

  atk_out_window #(
      .LANE         (LANE),
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS),
      .LANE_SLOTS   (LANE_SLOTS),
      .READ_WINDOW  (READ_WINDOW)
  ) gold (
      .clk         (clk),
      .rst         (rst),
      .tslot       (tslot),
      .load_valid  (load_valid),
      .load_cell   (load_cell),
      .load_slot   (load_slot),
      .load_feed   (load_feed),
      .load_end    (load_end),
      .load_rots   (load_rots),
      .busy        (gold_out[0]),
      .bank_rd_en  (gold_out[1]),
      .bank_rd_addr(gold_out[4+:BANK_AW]),
      .beat_wr_en  (gold_out[2]),
      .beat_wr_addr(gold_out[4+BANK_AW+:BEAT_AW]),
      .free_room   (free_room),
      .done_valid  (gold_out[3]),
      .done_cell   (gold_out[4+BANK_AW+BEAT_AW+:$clog2(NUM_CELLS)]),
      .done_feed   (gold_out[4+BANK_AW+BEAT_AW+$clog2(NUM_CELLS)+:$clog2(NUM_FEEDS)]),
      .done_slot   (gold_out[OUT_W-1-:$clog2(LANE_SLOTS)])
  );

  atk_out_window_fault #(
      .LANE         (LANE),
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS),
      .LANE_SLOTS   (LANE_SLOTS),
      .READ_WINDOW  (READ_WINDOW)
  ) fault (
      .clk         (clk),
      .rst         (rst),
      .tslot       (tslot),
      .load_valid  (load_valid),
      .load_cell   (load_cell),
      .load_slot   (load_slot),
      .load_feed   (load_feed),
      .load_end    (load_end),
      .load_rots   (load_rots),
      .busy        (fault_out[0]),
      .bank_rd_en  (fault_out[1]),
      .bank_rd_addr(fault_out[4+:BANK_AW]),
      .beat_wr_en  (fault_out[2]),
      .beat_wr_addr(fault_out[4+BANK_AW+:BEAT_AW]),
      .free_room   (free_room),
      .done_valid  (fault_out[3]),
      .done_cell   (fault_out[4+BANK_AW+BEAT_AW+:$clog2(NUM_CELLS)]),
      .done_feed   (fault_out[4+BANK_AW+BEAT_AW+$clog2(NUM_CELLS)+:$clog2(NUM_FEEDS)]),
      .done_slot   (fault_out[OUT_W-1-:$clog2(LANE_SLOTS)])
  );

  // RESET AND COMPARE
  // verilator lint_off PROCASSINIT
  reg started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
    if (started) assert (gold_out == fault_out);
  end

endmodule
