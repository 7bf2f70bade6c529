// Event log of every port, read by the scenario runner for same-cycle coverage.
`timescale 1ns / 1ps
`include "atk_defs.vh"

module tb_event_monitor #(
    parameter int PORT = 0
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   m_ev_valid,
    input logic [`ATK_EV_W-1:0] m_ev_data
);
  string dir;
  int fd;
  int cycle = 0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen($sformatf("%s/events%0d.log", dir, PORT), "w");
  end

  // Cycles count every rising edge from time zero, as the testbench counter does.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && m_ev_valid)
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", cycle, m_ev_data[`ATK_EV_KIND],
                m_ev_data[`ATK_EV_FEED], m_ev_data[`ATK_EV_LINE], m_ev_data[`ATK_EV_INDEX],
                m_ev_data[`ATK_EV_HEARTBEAT], m_ev_data[`ATK_EV_SEQ]);
  end
endmodule

bind atk_port_ingress tb_event_monitor #(
    .PORT(PORT)
) event_monitor (
    .clk       (clk),
    .rst       (rst),
    .m_ev_valid(m_ev_valid),
    .m_ev_data (m_ev_data)
);
