module atk_verdict_delay_chk #(
    parameter integer QUEUE_DEPTH = 16
) (
    input logic         clk,
    input logic         rst,
    input logic         msg_due,
    input logic         key_strobe,
    input logic [  5:0] pending_reg,
    input logic         m_jop_valid,
    input logic         m_jop_ready,
    input logic [126:0] m_jop_data
);

  a_hash_aligned :
  assert property (@(posedge clk) disable iff (rst) key_strobe == msg_due)
  else $error("atk_verdict_delay_chk: hash result not aligned with its message");

  a_pending :
  assert property (@(posedge clk) disable iff (rst) int'(pending_reg) <= QUEUE_DEPTH)
  else $error("atk_verdict_delay_chk: more messages in flight than queue slots");

  a_jop_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_jop_valid && !m_jop_ready |=> m_jop_valid && $stable(m_jop_data))
  else $error("atk_verdict_delay_chk: join operation changed while stalled");

  a_jop_live :
  assert property (@(posedge clk) disable iff (rst) m_jop_valid |-> !m_jop_data[126])
  else $error("atk_verdict_delay_chk: live join marked as replay");

endmodule

bind atk_verdict_delay atk_verdict_delay_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) chk (
    .clk        (clk),
    .rst        (rst),
    .msg_due    (msg_due),
    .key_strobe (key_strobe),
    .pending_reg(6'(pending_reg)),
    .m_jop_valid(m_jop_valid),
    .m_jop_ready(m_jop_ready),
    .m_jop_data (m_jop_data)
);
