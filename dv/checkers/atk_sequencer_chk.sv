`include "atk_defs.vh"

module atk_sequencer_chk #(
    parameter int SEQ_W = 64
) (
    input logic                 clk,
    input logic                 rst,
    input logic [          2:0] m_vd_valid,
    input logic [          5:0] m_vd_data,
    input logic                 m_po_valid,
    input logic                 m_po_ready,
    input logic [`ATK_PO_W-1:0] m_po_data,
    input logic                 m_rec_valid,
    input logic [          1:0] m_rec_ring,
    input logic [          2:0] in1_msg,
    input logic [          2:0] line_open,
    input logic                 owner_valid,
    input logic [          1:0] owner_line,
    input logic                 owner_open,
    input logic                 hole,
    input logic                 win_valid,
    input logic [    SEQ_W-1:0] win_number,
    input logic [    SEQ_W-1:0] expected,
    input logic [    SEQ_W-1:0] expected_next,
    input logic                 session_change,
    input logic                 rec_push,
    input logic                 rec_lost,
    input logic [    SEQ_W-1:0] rec_next,
    input logic                 more_push,
    input logic [    SEQ_W-1:0] more_first,
    input logic [    SEQ_W-1:0] more_next,
    input logic [          2:0] more_reason,
    input logic                 advance,
    input logic                 reorder_on,
    input logic                 released
);

  // VERDICTS
  // every message of the feed gets exactly one verdict, ATK_SEQ_LAT cycles on
  property p_verdict_latency;
    @(posedge clk) disable iff (rst) m_vd_valid == $past(
        in1_msg, `ATK_SEQ_LAT - 1
    );
  endproperty
  a_verdict_latency :
  assert property (p_verdict_latency)
  else $error("verdict not ATK_SEQ_LAT cycles after its message");

  logic [2:0] deliver_bits;
  always_comb begin
    for (int l = 0; l < 3; l++)
    deliver_bits[l] = m_vd_valid[l] && m_vd_data[l*2+:2] == `ATK_VD_DELIVER;
  end

  a_one_delivery :
  assert property (@(posedge clk) disable iff (rst) $onehot0(deliver_bits))
  else $error("two lines delivered in one cycle");

  a_no_held :
  assert property (@(posedge clk) disable iff (rst)
      !$past(reorder_on, `ATK_SEQ_LAT) |-> !(m_vd_valid[0] && m_vd_data[1:0] == `ATK_VD_HELD)
      && !(m_vd_valid[1] && m_vd_data[3:2] == `ATK_VD_HELD)
      && !(m_vd_valid[2] && m_vd_data[5:4] == `ATK_VD_HELD))
  else $error("held verdict, but the sequencer holds no packet");

  // OWNERSHIP
  a_owner_has_packet :
  assert property (@(posedge clk) disable iff (rst) owner_valid |-> line_open[owner_line])
  else $error("owner without an open packet");

  a_hole_without_owner :
  assert property (@(posedge clk) disable iff (rst) hole && win_valid |-> !owner_open)
  else $error("hole declared past an open owner");

  // NUMBERS
  // Lost records start at expected by construction. With these properties
  // every delivered number is at or above expected, expected only grows
  // within a session and moves past a lost range in the cycle the range is
  // recorded, so within a session each number is delivered at most once, in
  // increasing order, and is never both delivered and lost or lost twice.
  logic [SEQ_W-1:0] lost_end;  // one past the last number lost in this cycle
  logic declared;
  always_comb begin
    declared = rec_push && rec_lost;
    lost_end = (more_push && more_reason != `ATK_LR_SESSION) ? more_next : rec_next;
  end

  a_deliver_at_expected :
  assert property (@(posedge clk) disable iff (rst) win_valid |-> win_number >= expected)
  else $error("number delivered below expected");

  a_deliver_after_loss :
  assert property (@(posedge clk) disable iff (rst)
      win_valid && win_number != expected |-> declared && lost_end == win_number)
  else $error("numbers skipped by a delivery without one lost record");

  a_expected_moves :
  assert property (@(posedge clk) disable iff (rst)
      !session_change && expected_next != expected |->
      (win_valid && expected_next == win_number + 1'b1) || (!win_valid && declared && expected_next == lost_end)
      || (!win_valid && released && expected_next > expected))
  else $error("expected moved without a delivery or a lost record");

  a_loss_moves_expected :
  assert property (@(posedge clk) disable iff (rst)
      declared && !win_valid && !session_change |-> expected_next == lost_end && lost_end != expected)
  else $error("lost record left expected inside its range");

  a_second_record_follows :
  assert property (@(posedge clk) disable iff (rst)
      more_push && more_reason != `ATK_LR_SESSION |-> declared && more_first == rec_next)
  else $error("second lost record does not follow the first");

  a_expected_grows :
  assert property (@(posedge clk) disable iff (rst)
      !session_change |-> expected_next >= expected)
  else $error("expected went back within a session");

  // OUTCOME STREAM
  a_po_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_po_valid && !m_po_ready |=> m_po_valid && $stable(
      m_po_data
  ))
  else $error("outcome changed while not taken");

  // RECORDS
  a_record_ring :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid |-> m_rec_ring == `ATK_RING_GAP || m_rec_ring == `ATK_RING_OVERFLOW)
  else $error("sequencer record outside the gap and overflow rings");

endmodule

bind atk_sequencer atk_sequencer_chk #(
    .SEQ_W(SEQ_W)
) u_atk_sequencer_chk (
    .clk(clk),
    .rst(rst),
    .m_vd_valid(m_vd_valid),
    .m_vd_data(m_vd_data),
    .m_po_valid(m_po_valid),
    .m_po_ready(m_po_ready),
    .m_po_data(m_po_data),
    .m_rec_valid(m_rec_valid),
    .m_rec_ring(m_rec_ring),
    .in1_msg({
      u_measure.in1_valid_reg[2] && u_measure.in1_data_reg[2][`ATK_EV_KIND] == `ATK_EV_MSG,
      u_measure.in1_valid_reg[1] && u_measure.in1_data_reg[1][`ATK_EV_KIND] == `ATK_EV_MSG,
      u_measure.in1_valid_reg[0] && u_measure.in1_data_reg[0][`ATK_EV_KIND] == `ATK_EV_MSG
    }),
    .line_open({pkt_open_reg[2], pkt_open_reg[1], pkt_open_reg[0]}),
    .owner_valid(owner_valid_reg),
    .owner_line(owner_line_reg),
    .owner_open(owner_open),
    .hole(win_hole),
    .win_valid(win_valid),
    .win_number(ms2_seq_reg[win_line]),
    .expected(expected_reg),
    .expected_next(expected_next),
    .session_change(restart || !feed_enable),
    .rec_push(u_holes.u_records.hole),
    .rec_lost(u_holes.u_records.hole_lost),
    .rec_next(u_holes.u_records.hole_next),
    .more_push(u_holes.u_records.more),
    .more_first(u_holes.u_records.more_first),
    .more_next(u_holes.u_records.more_next),
    .more_reason(u_holes.u_records.more_reason),
    .advance(chg_kind == CHG_ADVANCE),
    .reorder_on(reorder_on),
    .released(release_take)
);

module atk_seq_index_chk #(
    parameter int DEPTH = 64,
    parameter int KEY_W = 32
) (
    input logic             clk,
    input logic             rst,
    input logic [      2:0] ins_valid,
    input logic [      2:0] stage_valid,
    input logic             drain,
    input logic [      6:0] entry_total,
    input logic [DEPTH-1:0] entry_valid,
    input logic [DEPTH-1:0] entry_order  // entry sorts at or after the one before it
);

  a_stage_room :
  assert property (@(posedge clk) disable iff (rst)
      $countones(ins_valid) + $countones(stage_valid) - drain <= 3)
  else $error("insert stage overflow");

  a_entries_packed :
  assert property (@(posedge clk) disable iff (rst)
      entry_valid == (DEPTH'(1) << entry_total) - DEPTH'(1) || entry_total == 7'(DEPTH) && &entry_valid)
  else $error("index entries not packed from the head");

  a_entries_sorted :
  assert property (@(posedge clk) disable iff (rst) &entry_order)
  else $error("index out of order");

endmodule

bind atk_seq_index atk_seq_index_chk #(
    .DEPTH(DEPTH),
    .KEY_W(KEY_W)
) u_atk_seq_index_chk (
    .clk(clk),
    .rst(rst),
    .ins_valid(ins_valid),
    .stage_valid({stage_valid_reg[2], stage_valid_reg[1], stage_valid_reg[0]}),
    .drain(drain),
    .entry_total(entry_total_reg),
    .entry_valid(chk_valid),
    .entry_order(chk_order)
);

module atk_seq_outcome_chk (
    input logic       clk,
    input logic       rst,
    input logic [2:0] oq_count_0,
    input logic [2:0] oq_count_1,
    input logic [2:0] oq_count_2
);

  a_outcome_queues :
  assert property (@(posedge clk) disable iff (rst)
      oq_count_0 <= 3'd4 && oq_count_1 <= 3'd4 && oq_count_2 <= 3'd4)
  else $error("outcome queue overflow");

endmodule

bind atk_seq_outcome atk_seq_outcome_chk u_atk_seq_outcome_chk (
    .clk       (clk),
    .rst       (rst),
    .oq_count_0(oq_count_reg[0]),
    .oq_count_1(oq_count_reg[1]),
    .oq_count_2(oq_count_reg[2])
);

module atk_seq_records_chk (
    input logic       clk,
    input logic       rst,
    input logic       hole,
    input logic       more,
    input logic       pop,
    input logic [2:0] hq_count
);

  a_hole_queue :
  assert property (@(posedge clk) disable iff (rst) hq_count <= 3'd4)
  else $error("hole queue overflow");

  a_hole_full :
  assert property (@(posedge clk) disable iff (rst)
      {1'b0, hq_count} + hole + more <= 4'd4 + pop)
  else $error("hole pushed into a full queue");

endmodule

bind atk_seq_records atk_seq_records_chk u_atk_seq_records_chk (
    .clk     (clk),
    .rst     (rst),
    .hole    (hole_push_reg),
    .more    (more_push_reg),
    .pop     (hq_pop),
    .hq_count(hq_count_reg)
);
