// Two header units side by side, the second with pending_reg reset to one.
`include "atk_defs.vh"
`include "atk_ingress_desc.vh"

module M26_miter #(
    parameter integer DATA_W    = 128,
    parameter integer NUM_FEEDS = 32
) (
    input wire                           clk,
    input wire                           rst,
    input wire                           beat_valid,
    input wire [             DATA_W-1:0] beat_data,
    input wire [           DATA_W/8-1:0] beat_keep,
    input wire                           beat_last,
    input wire [                   53:0] beat_sof,
    input wire                           cfg_enable,
    input wire [       64*`ATK_GT_W-1:0] cfg_group,
    input wire [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed
);

  localparam integer OUT_W = 2 + `ATK_ID_W + 23 + 5;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] fault_out;

  atk_ingress_header #(
      .DATA_W   (DATA_W),
      .NUM_FEEDS(NUM_FEEDS)
  ) gold (
      .clk           (clk),
      .rst           (rst),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_keep     (beat_keep),
      .beat_last     (beat_last),
      .beat_sof      (beat_sof),
      .cfg_enable    (cfg_enable),
      .cfg_group     (cfg_group),
      .cfg_feed      (cfg_feed),
      .desc_valid    (gold_out[0]),
      .desc_data     (gold_out[1+:`ATK_ID_W]),
      .adm_valid     (gold_out[1+`ATK_ID_W]),
      .adm_data      (gold_out[2+`ATK_ID_W+:23]),
      .cnt_frames    (gold_out[25+`ATK_ID_W]),
      .cnt_ignored   (gold_out[26+`ATK_ID_W]),
      .cnt_malformed (gold_out[27+`ATK_ID_W]),
      .cnt_group_miss(gold_out[28+`ATK_ID_W]),
      .cnt_misrouted (gold_out[29+`ATK_ID_W])
  );

  atk_ingress_header_fault #(
      .DATA_W   (DATA_W),
      .NUM_FEEDS(NUM_FEEDS)
  ) fault (
      .clk           (clk),
      .rst           (rst),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_keep     (beat_keep),
      .beat_last     (beat_last),
      .beat_sof      (beat_sof),
      .cfg_enable    (cfg_enable),
      .cfg_group     (cfg_group),
      .cfg_feed      (cfg_feed),
      .desc_valid    (fault_out[0]),
      .desc_data     (fault_out[1+:`ATK_ID_W]),
      .adm_valid     (fault_out[1+`ATK_ID_W]),
      .adm_data      (fault_out[2+`ATK_ID_W+:23]),
      .cnt_frames    (fault_out[25+`ATK_ID_W]),
      .cnt_ignored   (fault_out[26+`ATK_ID_W]),
      .cnt_malformed (fault_out[27+`ATK_ID_W]),
      .cnt_group_miss(fault_out[28+`ATK_ID_W]),
      .cnt_misrouted (fault_out[29+`ATK_ID_W])
  );

  // RESET AND COMPARE
  // The solver takes the first cycle from this start value.
  // verilator lint_off PROCASSINIT
  reg started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
    if (started) assert (gold_out == fault_out);
  end

endmodule
