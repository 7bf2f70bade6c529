// Decision log of every join bank, read by the latency measurement.
`timescale 1ns / 1ps

module tb_bank_monitor #(
    parameter int BANK = 0
) (
    input logic         clk,
    input logic         rst,
    input logic         m_rec_valid,
    input logic [  1:0] m_rec_ring,
    input logic [255:0] m_rec_data
);
  string dir;
  int fd;
  int cycle = 0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen($sformatf("%s/bank%0d.log", dir, BANK), "w");
  end

  // Cycles count every rising edge from time zero, as the testbench counter does.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && m_rec_valid && m_rec_ring == 2'd0) $fdisplay(fd, "%0d %h", cycle, m_rec_data);
  end
endmodule

bind atk_join_bank tb_bank_monitor #(
    .BANK(BANK)
) bank_monitor (
    .clk        (clk),
    .rst        (rst),
    .m_rec_valid(m_rec_valid),
    .m_rec_ring (m_rec_ring),
    .m_rec_data (m_rec_data)
);
