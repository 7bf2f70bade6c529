`include "atk_defs.vh"

module atk_ingress_parser_chk #(
    parameter integer DATA_W = 128
) (
    input logic                clk,
    input logic                rst,
    input logic                enable,
    input logic                s_axis_tvalid,
    input logic                s_axis_tready,
    input logic                m_adm_valid,
    input logic                m_adm_ready,
    input logic [        22:0] adm_entry,
    input logic                m_pl_valid,
    input logic                m_pl_ready,
    input logic [  DATA_W-1:0] m_pl_data,
    input logic [DATA_W/8-1:0] m_pl_keep,
    input logic                m_pl_last,
    input logic                m_ev_valid,
    input logic [         1:0] m_ev_kind,
    input logic                m_ev_heartbeat,
    input logic [         4:0] beats_held_reg,
    input logic [         3:0] frames_held_reg
);

  // CYCLES SINCE RESET
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

  // INPUT
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !s_axis_tready)
  else $error("atk_ingress_parser_chk: tready high during rst");

  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 && !$past(enable) |-> !s_axis_tready)
  else $error("atk_ingress_parser_chk: tready high before enable");

  a_beats_bounded :
  assert property (@(posedge clk) disable iff (rst) beats_held_reg <= 5'd24)
  else $error("atk_ingress_parser_chk: beat FIFO overfilled");

  a_frames_bounded :
  assert property (@(posedge clk) disable iff (rst) frames_held_reg <= 4'd8)
  else $error("atk_ingress_parser_chk: descriptor FIFO overfilled");

  // OUTPUTS
  a_adm_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_adm_valid && !m_adm_ready |=> m_adm_valid && $stable(adm_entry))
  else $error("atk_ingress_parser_chk: admission request changed while stalled");

  a_pl_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_pl_valid && !m_pl_ready |=> m_pl_valid && $stable({m_pl_data, m_pl_keep, m_pl_last}))
  else $error("atk_ingress_parser_chk: payload beat changed while stalled");

  a_pl_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      m_pl_valid |-> m_pl_keep[0] && ((m_pl_keep & (m_pl_keep + 1'b1)) == '0))
  else $error("atk_ingress_parser_chk: payload keep not contiguous from byte 0");

  a_pl_keep_full :
  assert property (@(posedge clk) disable iff (rst) m_pl_valid && !m_pl_last |-> &m_pl_keep)
  else $error("atk_ingress_parser_chk: partial payload beat before the last");

  a_ev_refused :
  assert property (@(posedge clk) disable iff (rst)
      m_ev_valid && m_ev_kind == `ATK_EV_REFUSED |-> !m_ev_heartbeat)
  else $error("atk_ingress_parser_chk: heartbeat reported as refused");

endmodule

bind atk_ingress_parser atk_ingress_parser_chk #(
    .DATA_W(DATA_W)
) chk (
    .clk            (clk),
    .rst            (rst),
    .enable         (enable),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .m_adm_valid    (m_adm_valid),
    .m_adm_ready    (m_adm_ready),
    .adm_entry      (adm_entry),
    .m_pl_valid     (m_pl_valid),
    .m_pl_ready     (m_pl_ready),
    .m_pl_data      (m_pl_data),
    .m_pl_keep      (m_pl_keep),
    .m_pl_last      (m_pl_last),
    .m_ev_valid     (m_ev_valid),
    .m_ev_kind      (m_ev_data[1:0]),
    .m_ev_heartbeat (m_ev_data[`ATK_EV_HEARTBEAT]),
    .beats_held_reg (beats_held_reg),
    .frames_held_reg(frames_held_reg)
);
