// Order path of one feed: start stage, packet index, run ends, holes, releases and their records.
`include "atk_defs.vh"

module atk_seq_reorder #(
    parameter integer FEED        = 0,
    parameter integer INDEX_DEPTH = 80,
    parameter integer ENTRY_W     = 7,
    parameter integer SLOT_W      = 7
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      feed_enable,
    input  wire [               6:0] window,
    input  wire [              31:0] reorder_to,
    input  wire [              31:0] recover_to,
    input  wire [ 3*`ATK_PORT_W-1:0] line_ports,
    input  wire [     `ATK_TQ_W-1:0] now_tq,
    // sessions and keys
    input  wire                      init_valid,
    input  wire                      init_ctx,
    input  wire                      init_other,
    input  wire [              32:0] init_key,
    input  wire [              63:0] init_full,
    input  wire [              63:0] other_full,
    input  wire                      cur_ctx,
    input  wire                      old_open,
    input  wire                      old_flush,
    input  wire                      front_ctx,
    // packet starts, two cycles after the port
    input  wire [               2:0] pkt_valid,
    input  wire [               2:0] hb_valid,
    input  wire [               2:0] ref_valid,
    input  wire [               2:0] pkt_ctx,
    input  wire [               2:0] pkt_drop,
    input  wire [               2:0] pkt_far,
    input  wire [              98:0] pkt_key,
    input  wire [3*`ATK_CNT16_W-1:0] pkt_count,
    input  wire [ 3*`ATK_CELL_W-1:0] pkt_cell,
    input  wire [   3*`ATK_TQ_W-1:0] pkt_tq,
    input  wire [             191:0] pkt_first,
    // messages and packet ends
    input  wire [               2:0] msg_valid,
    input  wire [               2:0] msg_ctx,
    input  wire [               2:0] msg_drop,
    input  wire [              98:0] msg_key,
    input  wire [3*`ATK_CNT16_W-1:0] msg_index,
    input  wire [               2:0] end_trunc,
    input  wire [               2:0] end_cut,
    input  wire [               2:0] end_late,
    input  wire [3*`ATK_CNT16_W-1:0] end_count,
    input  wire [               2:0] close_valid,
    input  wire [               2:0] close_slot_valid,
    input  wire [      3*SLOT_W-1:0] close_slot,
    input  wire [               2:0] close_first,
    // expected numbers, starts and losses for the other units
    output wire [              65:0] expected_key,
    output wire [             127:0] expected_full,
    output wire                      old_done,
    output wire [               2:0] start_valid,
    output wire [               2:0] start_drop,
    output wire [               2:0] start_held,
    output wire [               2:0] reorder_drop,
    output wire [               2:0] late_recovery,
    output wire                      start_loss_valid,
    output wire [              32:0] start_loss_to,
    output wire [              65:0] run_key,
    output wire                      list_release,
    output wire [        SLOT_W-1:0] list_slot,
    output wire [              32:0] list_to,
    output wire                      loss_now,
    output wire                      loss_now_ctx,
    output wire [              32:0] loss_now_to,
    output wire [               6:0] held_count,
    output wire                      lost_valid,
    // feed outputs and counter pulses
    output wire                      m_po_valid,
    input  wire                      m_po_ready,
    output wire [     `ATK_PO_W-1:0] m_po_data,
    output wire                      passing,
    output wire                      m_rec_valid,
    output wire [   `ATK_RING_W-1:0] m_rec_ring,
    output wire [    `ATK_REC_W-1:0] m_rec_data,
    output wire                      m_sk_valid,
    output wire [     `ATK_SK_W-1:0] m_sk_data,
    output wire                      cnt_gap,
    output wire                      cnt_lost,
    output wire                      cnt_skew
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer K_W = 33;

  // INDEX
  // The recovery line takes no part in the skew.
  // verilator lint_off UNUSEDSIGNAL
  wire [LINES-1:0] start_settled;
  // verilator lint_on UNUSEDSIGNAL
  wire [LINES-1:0] trunc_valid;
  wire [LINES-1:0] trunc_ctx;
  wire [LINES*K_W-1:0] trunc_key;
  wire [LINES*2-1:0] trunc_line;
  wire [LINES*TQ_W-1:0] trunc_tq;
  wire [K_W-1:0] start_loss_from;
  wire [2:0] start_loss_reason;
  wire [1:0] start_loss_line;
  wire [TQ_W-1:0] start_loss_tq;
  wire loss_reveal_valid;
  wire [1:0] loss_reveal_line;
  wire [TQ_W-1:0] loss_reveal_tq;
  wire [TQ_W-1:0] loss_reveal_arrival;
  wire start_loss_room;
  wire skip_room;
  wire timer_loss_valid;
  wire [K_W-1:0] timer_loss_from;
  wire [K_W-1:0] timer_loss_to;
  wire [K_W-1:0] start_loss_run;
  wire [65:0] run_next_key;
  wire [1:0] run_steady;
  wire [INDEX_DEPTH-1:0] entry_used;
  wire [INDEX_DEPTH-1:0] entry_ctx;
  wire [INDEX_DEPTH*K_W-1:0] entry_key;
  wire [INDEX_DEPTH*K_W-1:0] entry_reach;
  wire [LINES-1:0] insert_valid;
  wire [LINES*ENTRY_W-1:0] insert_id;
  wire [LINES-1:0] insert_ctx;
  wire [LINES-1:0] insert_covered;
  wire [LINES*K_W-1:0] insert_reach;
  wire [LINES-1:0] msg_settle;
  wire [1:0] arriving;
  wire head_valid;
  wire [ENTRY_W-1:0] head_id;
  wire above_valid;
  wire [K_W-1:0] above_key;
  wire [ENTRY_W-1:0] reveal_id;
  wire pass_valid;
  wire [ENTRY_W-1:0] pass_id;
  wire front_empty;
  wire scan_busy;
  wire order_busy;
  wire head_arriving;
  wire read_young;
  wire [ENTRY_W-1:0] read_id;
  wire read_used;
  wire read_ended;
  wire read_held;
  wire read_trunc;
  wire [K_W-1:0] read_key;
  wire [K_W-1:0] read_last;
  wire read_slot_valid;
  wire [SLOT_W-1:0] read_slot;
  wire [`ATK_CELL_W-1:0] read_cell;
  wire [1:0] read_line;
  // verilator lint_off UNUSEDSIGNAL
  wire [TQ_W-1:0] read_tq;
  wire [TQ_W-1:0] read_arrival;
  wire [ENTRY_W-1:0] reveal_id_unused = reveal_id;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] reveal_line;
  wire [TQ_W-1:0] reveal_tq;
  wire [TQ_W-1:0] reveal_arrival;
  wire remove_valid;
  wire [ENTRY_W-1:0] remove_id;
  wire read_waiting;
  wire remove_owed;
  wire [LINES-1:0] free_valid;
  wire [LINES*`ATK_CELL_W-1:0] free_cell;
  wire [LINES-1:0] free_trunc;
  wire [LINES-1:0] free_held;
  wire moved;

  // START STAGE
  // Starts, heartbeats and refusals are decided four cycles after the port,
  // when the list has taken the messages of their own port cycle. A start's
  // first message can reach the verdicts in that same cycle.
  localparam integer STAGE_W = 6 * LINES + LINES * (K_W + CNT_W + `ATK_CELL_W + TQ_W + 64) + TQ_W;

  wire [STAGE_W-1:0] stage_in = {
    pkt_valid,
    hb_valid,
    ref_valid,
    pkt_ctx,
    pkt_drop,
    pkt_far,
    pkt_key,
    pkt_count,
    pkt_cell,
    pkt_tq,
    pkt_first,
    now_tq
  };
  reg [STAGE_W-1:0] stage_reg[0:1];

  always @(posedge clk) begin
    stage_reg[0] <= stage_in;
    stage_reg[1] <= stage_reg[0];
    if (rst) begin
      stage_reg[0][STAGE_W-1-:3*LINES] <= {3 * LINES{1'b0}};
      stage_reg[1][STAGE_W-1-:3*LINES] <= {3 * LINES{1'b0}};
    end
  end

  wire [LINES-1:0] st_pkt_valid;
  wire [LINES-1:0] st_hb_valid;
  wire [LINES-1:0] st_ref_valid;
  wire [LINES-1:0] st_ctx;
  wire [LINES-1:0] st_drop;
  wire [LINES-1:0] st_far;
  wire [LINES*K_W-1:0] st_key;
  wire [LINES*CNT_W-1:0] st_count;
  wire [LINES*`ATK_CELL_W-1:0] st_cell;
  wire [LINES*TQ_W-1:0] st_tq;
  wire [LINES*64-1:0] st_first;
  wire [TQ_W-1:0] st_now;  // block time of the session stage
  // context and first number of the starts a cycle ahead, for the index searches
  wire [LINES-1:0] ahead_ctx = stage_reg[0][STAGE_W-1-3*LINES-:LINES];
  wire [LINES*K_W-1:0] ahead_key = stage_reg[0][STAGE_W-1-6*LINES-:LINES*K_W];

  assign {
    st_pkt_valid, st_hb_valid, st_ref_valid, st_ctx, st_drop, st_far, st_key, st_count, st_cell, st_tq, st_first,
    st_now
  } = stage_reg[1];

  // The index ends a packet a cycle after the verdict stage, in step with
  // the starts of the END's own port cycle.
  reg [LINES-1:0] close_valid_reg;
  reg [LINES-1:0] close_slot_valid_reg;
  reg [LINES*SLOT_W-1:0] close_slot_reg;
  reg [LINES-1:0] close_first_reg;
  reg [LINES-1:0] end_trunc_reg[0:1];
  reg [LINES-1:0] end_cut_reg[0:1];
  reg [LINES-1:0] end_late_reg[0:1];
  reg [LINES*CNT_W-1:0] end_count_reg[0:1];

  always @(posedge clk) begin
    close_valid_reg      <= rst ? {LINES{1'b0}} : close_valid;
    close_slot_valid_reg <= close_slot_valid;
    close_slot_reg       <= close_slot;
    close_first_reg      <= close_first;
    end_trunc_reg[0]     <= end_trunc;
    end_cut_reg[0]       <= end_cut;
    end_count_reg[0]     <= end_count;
    end_trunc_reg[1]     <= end_trunc_reg[0];
    end_cut_reg[1]       <= end_cut_reg[0];
    end_count_reg[1]     <= end_count_reg[0];
    end_late_reg[0]      <= rst ? {LINES{1'b0}} : end_late;
    end_late_reg[1]      <= rst ? {LINES{1'b0}} : end_late_reg[0];
  end

  atk_seq_index #(
      .DEPTH  (INDEX_DEPTH),
      .ENTRY_W(ENTRY_W),
      .SLOT_W (SLOT_W)
  ) u_index (
      .clk                (clk),
      .rst                (rst),
      .feed_enable        (feed_enable),
      .window             (window),
      .expected_key       (expected_key),
      .front_ctx          (front_ctx),
      .draining           (old_open),
      .init_valid         (init_valid),
      .init_ctx           (init_ctx),
      .init_other         (init_other),
      .expected_moved     (moved),
      .now_tq             (st_now),
      .ahead_ctx          (ahead_ctx),
      .ahead_key          (ahead_key),
      .pkt_valid          (st_pkt_valid),
      .pkt_ctx            (st_ctx),
      .pkt_drop           (st_drop),
      .pkt_far            (st_far),
      .pkt_key            (st_key),
      .pkt_count          (st_count),
      .pkt_cell           (st_cell),
      .pkt_tq             (st_tq),
      .ref_valid          (st_ref_valid),
      .ref_ctx            (st_ctx),
      .ref_drop           (st_drop),
      .msg_valid          (msg_valid),
      .msg_drop           (msg_drop),
      .msg_index          (msg_index),
      .start_valid        (start_valid),
      .start_drop         (start_drop),
      .start_held         (start_held),
      .reorder_drop       (reorder_drop),
      .late_recovery      (late_recovery),
      .start_settled      (start_settled),
      .loss_valid         (start_loss_valid),
      .loss_from          (start_loss_from),
      .loss_to            (start_loss_to),
      .loss_reason        (start_loss_reason),
      .loss_line          (start_loss_line),
      .loss_tq            (start_loss_tq),
      .loss_reveal_valid  (loss_reveal_valid),
      .loss_reveal_line   (loss_reveal_line),
      .loss_reveal_tq     (loss_reveal_tq),
      .loss_reveal_arrival(loss_reveal_arrival),
      .loss_room          (start_loss_room),
      .loss_run           (start_loss_run),
      .run_key            (run_key),
      .run_next_key       (run_next_key),
      .entry_reach        (entry_reach),
      .entry_used         (entry_used),
      .entry_ctx          (entry_ctx),
      .entry_key          (entry_key),
      .insert_valid       (insert_valid),
      .insert_id          (insert_id),
      .insert_ctx         (insert_ctx),
      .insert_covered     (insert_covered),
      .insert_reach       (insert_reach),
      .msg_settle         (msg_settle),
      .arriving           (arriving),
      .close_valid        (close_valid_reg),
      .close_trunc        (end_trunc_reg[1]),
      .close_count        (end_count_reg[1]),
      .close_slot_valid   (close_slot_valid_reg),
      .close_slot         (close_slot_reg),
      .close_first        (close_first_reg),
      .close_cut          (end_cut_reg[1]),
      .close_late         (end_late_reg[1]),
      .trunc_valid        (trunc_valid),
      .trunc_ctx          (trunc_ctx),
      .trunc_key          (trunc_key),
      .trunc_line         (trunc_line),
      .trunc_tq           (trunc_tq),
      .head_valid         (head_valid),
      .head_id            (head_id),
      .above_valid        (above_valid),
      .above_key          (above_key),
      .reveal_id          (reveal_id),
      .pass_valid         (pass_valid),
      .pass_id            (pass_id),
      .front_empty        (front_empty),
      .scan_busy          (scan_busy),
      .order_busy         (order_busy),
      .head_arriving      (head_arriving),
      .read_id            (read_id),
      .read_used          (read_used),
      .read_young         (read_young),
      .read_ended         (read_ended),
      .read_held          (read_held),
      .read_trunc         (read_trunc),
      .read_key           (read_key),
      .read_last          (read_last),
      .read_slot_valid    (read_slot_valid),
      .read_slot          (read_slot),
      .read_cell          (read_cell),
      .read_line          (read_line),
      .read_waiting       (read_waiting),
      .read_tq            (read_tq),
      .read_arrival       (read_arrival),
      .reveal_line        (reveal_line),
      .reveal_tq          (reveal_tq),
      .reveal_arrival     (reveal_arrival),
      .remove_valid       (remove_valid),
      .remove_id          (remove_id),
      .remove_owed        (remove_owed),
      .free_valid         (free_valid),
      .free_cell          (free_cell),
      .free_trunc         (free_trunc),
      .free_held          (free_held),
      .held_count         (held_count)
  );

  // RUN ENDS
  atk_seq_run #(
      .DEPTH  (INDEX_DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_run (
      .clk             (clk),
      .rst             (rst),
      .feed_enable     (feed_enable),
      .expected_key    (expected_key),
      .front_ctx       (front_ctx),
      .init_valid      (init_valid),
      .init_ctx        (init_ctx),
      .init_other      (init_other),
      .init_key        (init_key),
      .entry_used      (entry_used),
      .entry_ctx       (entry_ctx),
      .entry_key       (entry_key),
      .entry_reach     (entry_reach),
      .insert_valid    (insert_valid),
      .insert_id       (insert_id),
      .insert_ctx      (insert_ctx),
      .insert_covered  (insert_covered),
      .insert_reach    (insert_reach),
      .msg_valid       (msg_valid & ~msg_drop),
      .msg_ctx         (msg_ctx),
      .msg_key         (msg_key),
      .msg_settle      (msg_settle),
      .loss_valid      (start_loss_valid),
      .loss_run        (start_loss_run),
      .timer_loss_valid(timer_loss_valid),
      .timer_loss_to   (timer_loss_to),
      .run_key         (run_key),
      .run_next_key    (run_next_key),
      .run_steady      (run_steady)
  );

  // HOLES
  wire hole_valid;
  wire hole_gap;
  wire hole_lost;
  wire [2:0] hole_reason;
  wire [63:0] hole_first;
  wire [K_W-1:0] hole_span;
  wire [1:0] hole_line;
  wire [TQ_W-1:0] hole_tq;

  assign lost_valid = hole_valid && hole_lost;

  wire [2:0] hole_count;
  wire events_now = |(st_pkt_valid | st_hb_valid | st_ref_valid | trunc_valid);

  // The flush waits until the old session's starts that were still in the
  // start stage at the drain end have their entries.
  localparam integer FLUSH_WAIT = 4;

  reg [FLUSH_WAIT-1:0] flush_wait_reg;

  always @(posedge clk) begin
    if (rst || !old_open) flush_wait_reg <= {FLUSH_WAIT{1'b0}};
    else flush_wait_reg <= {flush_wait_reg[FLUSH_WAIT-2:0], old_flush};
  end

  wire flush_go = old_open && flush_wait_reg[FLUSH_WAIT-1];

  atk_seq_holes u_holes (
      .clk              (clk),
      .rst              (rst),
      .feed_enable      (feed_enable),
      .reorder_to       (reorder_to),
      .recover_to       (recover_to),
      .now_tq           (now_tq),
      .event_now        (st_now),
      .front_ctx        (front_ctx),
      .flush            (flush_go),
      .flush_done       (old_done),
      .init_valid       (init_valid),
      .init_ctx         (init_ctx),
      .init_other       (init_other),
      .expected_key     (expected_key),
      .expected_full    (expected_full),
      .run_key          (run_key),
      .run_steady       (run_steady),
      .arriving         (arriving),
      .events_now       (events_now),
      .hb_valid         (st_hb_valid),
      .hb_ctx           (st_ctx),
      .hb_drop          (st_drop),
      .hb_key           (st_key),
      .hb_tq            (st_tq),
      .trunc_valid      (trunc_valid),
      .trunc_ctx        (trunc_ctx),
      .trunc_key        (trunc_key),
      .trunc_line       (trunc_line),
      .trunc_tq         (trunc_tq),
      .scan_busy        (scan_busy),
      .above_valid      (above_valid),
      .above_key        (above_key),
      .reveal_line      (reveal_line),
      .reveal_tq        (reveal_tq),
      .reveal_arrival   (reveal_arrival),
      .front_empty      (front_empty),
      .start_loss_valid (start_loss_valid),
      .start_loss_from  (start_loss_from),
      .start_loss_to    (start_loss_to),
      .start_loss_reason(start_loss_reason),
      .start_loss_line  (start_loss_line),
      .start_loss_tq    (start_loss_tq),
      .first_valid      (loss_reveal_valid),
      .first_line       (loss_reveal_line),
      .first_tq         (loss_reveal_tq),
      .first_arrival    (loss_reveal_arrival),
      .start_loss_room  (start_loss_room),
      .timer_loss_valid (timer_loss_valid),
      .timer_loss_from  (timer_loss_from),
      .timer_loss_to    (timer_loss_to),
      .skip_room        (skip_room),
      .hole_count       (hole_count),
      .rec_valid        (hole_valid),
      .rec_gap          (hole_gap),
      .rec_lost         (hole_lost),
      .rec_reason       (hole_reason),
      .rec_first        (hole_first),
      .rec_span         (hole_span),
      .rec_line         (hole_line),
      .rec_tq           (hole_tq)
  );

  // RELEASE STEP
  wire release_valid;
  wire release_room;
  wire [`ATK_PO_W-1:0] release_data;

  atk_seq_release #(
      .ENTRY_W(ENTRY_W),
      .SLOT_W (SLOT_W)
  ) u_release (
      .clk             (clk),
      .rst             (rst),
      .feed_enable     (feed_enable),
      .front_ctx       (front_ctx),
      .init_valid      (init_valid),
      .init_ctx        (init_ctx),
      .init_other      (init_other),
      .init_key        (init_key),
      .init_full       (init_full),
      .other_full      (other_full),
      .expected_key    (expected_key),
      .expected_full   (expected_full),
      .moved           (moved),
      .order_busy      (order_busy),
      .head_arriving   (head_arriving),
      .head_valid      (head_valid),
      .head_id         (head_id),
      .pass_valid      (pass_valid),
      .pass_id         (pass_id),
      .read_id         (read_id),
      .read_used       (read_used),
      .read_young      (read_young),
      .read_ended      (read_ended),
      .read_held       (read_held),
      .read_trunc      (read_trunc),
      .read_key        (read_key),
      .read_last       (read_last),
      .read_slot_valid (read_slot_valid),
      .read_slot       (read_slot),
      .read_cell       (read_cell),
      .read_line       (read_line),
      .read_waiting    (read_waiting),
      .remove_valid    (remove_valid),
      .remove_id       (remove_id),
      .remove_owed     (remove_owed),
      .list_release    (list_release),
      .list_slot       (list_slot),
      .list_to         (list_to),
      .start_loss_valid(start_loss_valid),
      .start_loss_from (start_loss_from),
      .start_loss_to   (start_loss_to),
      .timer_loss_valid(timer_loss_valid),
      .timer_loss_from (timer_loss_from),
      .timer_loss_to   (timer_loss_to),
      .skip_room       (skip_room),
      .loss_now        (loss_now),
      .loss_now_ctx    (loss_now_ctx),
      .loss_now_to     (loss_now_to),
      .out_valid       (release_valid),
      .out_room        (release_room),
      .out_data        (release_data)
  );

  // RECORDS

  atk_seq_records #(
      .FEED(FEED)
  ) u_records (
      .clk        (clk),
      .rst        (rst),
      .line_ports (line_ports),
      .hole_valid (hole_valid),
      .hole_gap   (hole_gap),
      .hole_lost  (hole_lost),
      .hole_reason(hole_reason),
      .hole_first (hole_first),
      .hole_span  (hole_span),
      .hole_line  (hole_line),
      .hole_tq    (hole_tq),
      .hole_count (hole_count),
      .drop_valid (reorder_drop),
      .drop_first (st_first),
      .drop_count (st_count),
      .drop_tq    (st_tq),
      .m_rec_valid(m_rec_valid),
      .m_rec_ring (m_rec_ring),
      .m_rec_data (m_rec_data),
      .cnt_gap    (cnt_gap),
      .cnt_lost   (cnt_lost)
  );

  // SKEW

  atk_seq_skew #(
      .FEED (FEED),
      .DEPTH(`ATK_SEQ_HISTORY)
  ) u_skew (
      .clk        (clk),
      .rst        (rst),
      .feed_enable(feed_enable),
      .pkt_valid  (st_pkt_valid[1:0]),
      .pkt_ctx    (st_ctx[1:0]),
      .pkt_drop   (st_drop[1:0]),
      .pkt_key    (st_key[2*K_W-1:0]),
      .pkt_tq     (st_tq[2*TQ_W-1:0]),
      .pkt_settled(start_settled[1:0]),
      .clear_valid(old_done),
      .clear_ctx  (!cur_ctx),
      .m_sk_valid (m_sk_valid),
      .m_sk_data  (m_sk_data),
      .cnt_skew   (cnt_skew)
  );

  // PASSES AFTER A DISABLE
  // Every index entry counts, so the flag is up in the first disabled cycle,
  // before the closing entries are marked ended.
  wire release_left;

  assign passing = !feed_enable && (|entry_used || release_left);

  // OUTCOMES
  atk_seq_outcomes u_outcomes (
      .clk          (clk),
      .rst          (rst),
      .release_valid(release_valid),
      .release_data (release_data),
      .release_room (release_room),
      .free_valid   (free_valid),
      .free_cell    (free_cell),
      .free_trunc   (free_trunc),
      .free_held    (free_held),
      .m_po_valid   (m_po_valid),
      .m_po_ready   (m_po_ready),
      .m_po_data    (m_po_data),
      .release_left (release_left)
  );
endmodule
