`include "atk_seq_list.vh"

module atk_seq_records_chk (
    input logic                        clk,
    input logic                        rst,
    input logic                        hole_valid,
    input logic                        hole_pop,
    input logic [`ATK_SEQ_HOLES_W-1:0] hole_count,
    input logic [                 3:0] drop_count,
    input logic                        drop_made,
    input logic                        m_rec_valid,
    input logic                        m_rec_ready,
    input logic [                 1:0] m_rec_ring,
    input logic [               255:0] m_rec_data,
    input logic                        m_rec_drop
);

  // QUEUES
  a_hole_room :
  assert property (@(posedge clk) disable iff (rst) hole_valid |-> int'(hole_count) < `ATK_SEQ_HOLES || hole_pop)
  else $error("atk_seq_records_chk: hole record pushed into a full queue");

  a_hole_count :
  assert property (@(posedge clk) disable iff (rst) int'(hole_count) <= `ATK_SEQ_HOLES)
  else $error("atk_seq_records_chk: hole queue count %0d", hole_count);

  a_drop_count :
  assert property (@(posedge clk) disable iff (rst) drop_count <= 4'd8)
  else $error("atk_seq_records_chk: drop queue count %0d", drop_count);

  // OUTPUT
  a_rec_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(m_rec_ring) && $stable(m_rec_data))
  else $error("atk_seq_records_chk: m_rec changed before it was taken");

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (rst) m_rec_drop |-> $past(drop_made && drop_count == 4'd8))
  else $error("atk_seq_records_chk: reorder-drop record dropped with room in its queue");

endmodule

bind atk_seq_records atk_seq_records_chk u_atk_seq_records_chk (
    .clk       (clk),
    .rst       (rst),
    .hole_valid(hole_valid),
    .hole_pop  (hole_pop),
    .hole_count(hole_count_reg),
    .drop_count(drop_count_reg),
    .drop_made  (drop_made),
    .m_rec_valid(m_rec_valid),
    .m_rec_ready(m_rec_ready),
    .m_rec_ring (m_rec_ring),
    .m_rec_data (m_rec_data),
    .m_rec_drop (m_rec_drop)
);
