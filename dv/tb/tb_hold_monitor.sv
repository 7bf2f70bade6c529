// STATS_HOLD pulse of every join bank, shown to the testbench's tready check.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb_hold_monitor #(
    parameter int BANK = 0
) (
    input logic clk,
    input logic stats_hold
);
  // The gate-level netlist binds no monitor, so there the testbench sees no hold.
  always @(posedge clk) tb.stats_hold[BANK] <= stats_hold;
endmodule

bind atk_join_bank tb_hold_monitor #(
    .BANK(BANK)
) hold_monitor (
    .clk       (clk),
    .stats_hold(cnt_bank[`ATK_CB_STATS_HOLD])
);
