module atk_fifo_chk #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) int'(count) <= DEPTH)
  else $error("atk_fifo_chk: count %0d above depth %0d", count, DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) int'(count) == DEPTH |-> !s_ready)
  else $error("atk_fifo_chk: s_ready high while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> count != 0)
  else $error("atk_fifo_chk: m_valid high while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("atk_fifo_chk: count moved by other than push minus pop");

  // OUTPUT HANDSHAKE
  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("atk_fifo_chk: m_data changed or m_valid dropped while stalled");

  // INPUT HANDSHAKE
  a_s_hold :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("atk_fifo_chk: upstream dropped s_valid or changed s_data while stalled");

endmodule

bind atk_fifo atk_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_atk_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
