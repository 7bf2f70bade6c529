module atk_skid_chk #(
    parameter integer WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic       push;
  logic       pop;
  logic [1:0] held;  // entries inside the slice
  logic       after_reset;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // OCCUPANCY MODEL
  always_ff @(posedge clk) begin
    if (rst) begin
      held        <= 2'd0;
      after_reset <= 1'b1;
    end else begin
      held        <= held + 2'(push) - 2'(pop);
      after_reset <= 1'b0;
    end
  end

  a_held_range :
  assert property (@(posedge clk) disable iff (rst) held <= 2'd2)
  else $error("atk_skid_chk: more than two entries held");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) held == 2'd2 |-> !s_ready)
  else $error("atk_skid_chk: s_ready high with both registers full");

  a_full_rate :
  assert property (@(posedge clk) disable iff (rst) !after_reset && held < 2'd2 |-> s_ready)
  else $error("atk_skid_chk: s_ready low with a free register");

  a_valid_tracks :
  assert property (@(posedge clk) disable iff (rst) m_valid == (held != 2'd0))
  else $error("atk_skid_chk: m_valid does not match occupancy");

  // HANDSHAKES
  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("atk_skid_chk: m_data changed or m_valid dropped while stalled");

  a_s_hold :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("atk_skid_chk: upstream dropped s_valid or changed s_data while stalled");

endmodule

bind atk_skid atk_skid_chk #(
    .WIDTH(WIDTH)
) u_atk_skid_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
