// Line arbiter and sequencer of one feed.
`include "atk_seq_defs.vh"
`include "atk_seq_list.vh"

module atk_sequencer #(
    parameter integer FEED      = 0,
    parameter integer NUM_PORTS = 8,
    parameter integer SEQ_W     = 64
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [          NUM_PORTS-1:0] s_ev_valid,
    input  wire [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data,
    input  wire [          `ATK_FT_W-1:0] cfg_feed,
    input  wire [          `ATK_TS_W-1:0] now_ts,
    output wire [                    2:0] m_vd_valid,
    output wire [                    5:0] m_vd_data,
    output wire                           m_po_valid,
    input  wire                           m_po_ready,
    output wire [          `ATK_PO_W-1:0] m_po_data,
    output wire                           m_rec_valid,
    input  wire                           m_rec_ready,
    output wire [        `ATK_RING_W-1:0] m_rec_ring,
    output wire [         `ATK_REC_W-1:0] m_rec_data,
    output wire                           m_rec_drop,
    output wire                           m_sk_valid,
    output wire [          `ATK_SK_W-1:0] m_sk_data,
    output wire [          `ATK_CF_W-1:0] cnt_feed,
    output wire                           passing
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer N = `ATK_SEQ_ENTRIES;
  localparam integer E_W = `ATK_SEQ_ENTRY_W;
  localparam integer TQ_W = `ATK_TQ_W;

  // CONFIGURATION
  // The feed entry is registered here, so table writes reach the sequencer
  // a cycle later.
  reg [`ATK_FT_W-1:0] cfg_reg;
  reg [TQ_W-1:0] now_tq_reg;
  wire [TQ_W-1:0] now_tq_next = now_ts[`ATK_TQ_LSB+TQ_W-1:`ATK_TQ_LSB];

  always @(posedge clk) begin
    if (rst) cfg_reg <= {`ATK_FT_W{1'b0}};
    else cfg_reg <= cfg_feed;
    now_tq_reg <= now_tq_next;
  end

  // The buffer and output fields of the feed entry are not used here.
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_FT_W-1:0] cfg_unused = cfg_reg;
  wire [`ATK_TS_W-1:0] now_unused = now_ts;
  wire [63:0] start_full = cfg_reg[`ATK_FT_START_SEQ];
  // verilator lint_on UNUSEDSIGNAL
  wire feed_enable = cfg_reg[`ATK_FT_ENABLE];
  wire [2:0] line_enable = cfg_reg[`ATK_FT_LINE_EN];
  wire [3*`ATK_PORT_W-1:0] line_ports = {
    cfg_reg[`ATK_FT_PORT_R], cfg_reg[`ATK_FT_PORT_B], cfg_reg[`ATK_FT_PORT_A]
  };

  // LINES
  wire [LINES-1:0] ev_valid;
  wire [LINES*`ATK_EV_W-1:0] ev_data;
  wire [LINES-1:0] ev_abandon;

  atk_seq_lines #(
      .FEED     (FEED),
      .NUM_PORTS(NUM_PORTS)
  ) u_lines (
      .clk        (clk),
      .rst        (rst),
      .s_ev_valid (s_ev_valid),
      .s_ev_data  (s_ev_data),
      .feed_enable(feed_enable),
      .line_enable(line_enable),
      .line_ports (line_ports),
      .ev_valid   (ev_valid),
      .ev_data    (ev_data),
      .ev_abandon (ev_abandon)
  );

  // SESSIONS
  wire [2*K_W-1:0] expected_key;
  wire [2*`ATK_SEQ_W-1:0] expected_full;
  wire [`ATK_SEQ_COUNT_W-1:0] count;
  wire [1:0] empty;
  wire [1:0] mark_valid;
  wire release_settled;
  wire flush_settled;
  wire start_valid;
  wire [`ATK_SQS_W-1:0] start_data;
  wire class_ctx;
  wire class_drop;
  wire class_far;
  wire [K_W-1:0] class_key;
  wire init_valid;
  wire init_ctx;
  wire [K_W-1:0] init_key;
  wire [`ATK_SEQ_W-1:0] init_full;
  wire cur_ctx;
  wire old_open;
  wire old_flush;
  wire flush_end;
  wire cnt_stale;
  wire cnt_session;

  atk_seq_session #(
      .SEQ_W(SEQ_W)
  ) u_session (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (feed_enable),
      .start_seq      (start_full[SEQ_W-1:0]),
      .silence_to     (cfg_reg[`ATK_FT_SILENCE_TO]),
      .drain_to       (cfg_reg[`ATK_FT_DRAIN_TO]),
      .now_tq         (now_tq_reg),
      .now_tq_next    (now_tq_next),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .ev_abandon     (ev_abandon),
      .expected_key   (expected_key),
      .expected_full  (expected_full),
      .count          (count),
      .empty          (empty),
      .mark_valid     (mark_valid),
      .release_settled(flush_settled),
      .start_valid    (start_valid),
      .start_data     (start_data),
      .class_ctx      (class_ctx),
      .class_drop     (class_drop),
      .class_far      (class_far),
      .class_key      (class_key),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .init_key       (init_key),
      .init_full      (init_full),
      .cur_ctx        (cur_ctx),
      .old_open       (old_open),
      .old_flush      (old_flush),
      .flush_end      (flush_end),
      .cnt_stale      (cnt_stale),
      .cnt_session    (cnt_session)
  );

  // The old session's entries are released first while it is open.
  wire release_ctx = old_open ? !cur_ctx : cur_ctx;
  wire [1:0] clear = {flush_end && cur_ctx == 1'b0, flush_end && cur_ctx == 1'b1};

  // OPEN PACKETS
  wire [LINES-1:0] msg_valid;
  wire [LINES-1:0] msg_ctx;
  wire [LINES-1:0] msg_drop;
  wire [LINES-1:0] msg_far;
  wire [LINES*K_W-1:0] msg_key;
  wire [LINES-1:0] end_valid;
  wire [LINES-1:0] close_valid;
  wire [LINES*`ATK_SQE_W-1:0] open_close;
  wire [LINES-1:0] closed_received;
  wire [LINES*`ATK_SQE_W-1:0] close_data;

  genvar gline;
  generate
    for (gline = 0; gline < LINES; gline = gline + 1) begin : g_open
      atk_seq_open u_open (
          .clk        (clk),
          .rst        (rst),
          .feed_enable(feed_enable),
          .now_tq     (now_tq_next),
          .cur_ctx    (cur_ctx),
          .old_flush  (old_flush),
          .ev_valid   (ev_valid[gline]),
          .ev_data    (ev_data[gline*`ATK_EV_W+:`ATK_EV_W]),
          .ev_abandon (ev_abandon[gline]),
          .class_ctx  (class_ctx),
          .class_drop (class_drop),
          .class_far  (class_far),
          .class_key  (class_key),
          .msg_valid  (msg_valid[gline]),
          .msg_ctx    (msg_ctx[gline]),
          .msg_drop   (msg_drop[gline]),
          .msg_far    (msg_far[gline]),
          .msg_key    (msg_key[gline*K_W+:K_W]),
          .end_valid  (end_valid[gline]),
          .close_valid(close_valid[gline]),
          .close_data (open_close[gline*`ATK_SQE_W+:`ATK_SQE_W])
      );

      // The verdict stage tells whether the packet received a message.
      reg [`ATK_SQE_W-1:0] close_line;

      always @(*) begin
        close_line = open_close[gline*`ATK_SQE_W+:`ATK_SQE_W];
        close_line[`ATK_SQE_RECEIVED] = closed_received[gline];
      end

      assign close_data[gline*`ATK_SQE_W+:`ATK_SQE_W] = close_line;
    end
  endgenerate

  // EVENT QUEUE
  wire [LINES*`ATK_SQP_W-1:0] line_data;
  wire [`ATK_SQS_W-1:0] lane_data;
  wire [LINES*`ATK_SQO_W-1:0] open_data;
  wire step_valid;
  wire [`ATK_SQT_W-1:0] step_data;
  wire step_ready;
  // verilator lint_off UNUSEDSIGNAL
  wire search_valid;  // the message path searches from the start bus
  // verilator lint_on UNUSEDSIGNAL
  wire [K_W-1:0] compare_key;
  wire compare_ctx;
  wire [N-1:0] compare_match;
  wire [N-1:0] compare_above;
  wire issue_valid;
  wire [1:0] issue_kind;
  wire [`ATK_SQX_W-1:0] issue_event;
  wire [N-1:0] issue_match;
  wire [N-1:0] issue_above;
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_SEQ_QUEUE_W-1:0] queue_count;  // read by the bound checker
  wire queue_overflow;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  atk_seq_events u_events (
      .clk             (clk),
      .rst             (rst),
      .start_valid     (start_valid),
      .start_data      (start_data),
      .lane_data       (lane_data),
      .close_valid     (close_valid),
      .close_data      (close_data),
      .line_data       (line_data),
      .step_valid      (step_valid),
      .step_data       (step_data),
      .step_ready      (step_ready),
      .search_valid    (search_valid),
      .compare_key     (compare_key),
      .compare_ctx     (compare_ctx),
      .compare_match   (compare_match),
      .compare_above   (compare_above),
      .issue_valid     (issue_valid),
      .issue_kind      (issue_kind),
      .issue_event     (issue_event),
      .issue_match     (issue_match),
      .issue_above     (issue_above),
      .queue_count     (queue_count),
      .queue_overflow  (queue_overflow)
  );

  // ENGINE
  wire [2*K_W-1:0] run_key;
  wire [2*K_W-1:0] run_key_next;
  // verilator lint_off UNUSEDSIGNAL
  wire [2*K_W-1:0] mark_key;  // the holes unit acts on the marks itself
  // verilator lint_on UNUSEDSIGNAL
  wire loss_room;
  wire skip_room;
  wire [`ATK_SQM_W-1:0] lowest_data;
  wire [2*`ATK_SEQ_SLOTS_W-1:0] slots_taken;
  wire [1:0] arriving;
  wire [N-1:0] entry_used;
  wire [N-1:0] entry_ctx;
  wire [N-1:0] entry_ended;
  wire [N-1:0] entry_slot;
  wire [N-1:0] entry_trunc;
  wire [N-1:0] entry_waiting;
  wire [N-1:0] entry_ready_now;
  wire [N-1:0] arriving_front;
  wire [N-1:0] entry_ready;
  wire [N-1:0] entry_reached;
  wire [N-1:0] entry_passed;
  wire [N*N-1:0] entry_older;
  wire [N*K_W-1:0] entry_first;
  wire [N*K_W-1:0] entry_last;
  wire [1:0] free_entry_valid;
  wire [2*E_W-1:0] free_entry;
  wire insert_valid;
  wire [`ATK_SQI_W-1:0] insert_data;
  wire close_write_valid;
  wire [`ATK_SQW_W-1:0] close_write_data;
  wire decision_valid;
  wire [`ATK_SQD_W-1:0] decision_data;
  wire [`ATK_SQS_W-1:0] decision_start;
  wire loss_valid;
  wire [`ATK_SQL_W-1:0] loss_data;
  wire trunc_valid;
  wire [`ATK_SQU_W-1:0] trunc_data;
  wire free_valid;
  wire [`ATK_SQF_W-1:0] free_data;
  wire remove_valid;
  wire [E_W-1:0] remove_entry;

  atk_seq_engine u_engine (
      .clk           (clk),
      .rst           (rst),
      .feed_enable   (feed_enable),
      .window        (cfg_reg[`ATK_FT_WINDOW]),
      .draining      (old_open),
      .current_ctx   (cur_ctx),
      .start_data    (lane_data),
      .issue_valid   (issue_valid),
      .issue_kind    (issue_kind),
      .issue_event   (issue_event),
      .issue_match   (issue_match),
      .issue_above   (issue_above),
      .run_key       (run_key),
      .loss_room     (loss_room && skip_room),
      .lowest_data   (lowest_data),
      .slots_taken   (slots_taken),
      .arriving_front(arriving_front),
      .entry_ready   (entry_ready),
      .entry_slot    (entry_slot),
      .entry_older   (entry_older),
      .free_valid    (free_entry_valid),
      .free_entry    (free_entry),
      .count         (count),
      .remove_valid  (remove_valid),
      .remove_entry  (remove_entry),
      .insert_valid  (insert_valid),
      .insert_data   (insert_data),
      .close_valid   (close_write_valid),
      .close_data    (close_write_data),
      .line_data     (line_data),
      .decision_valid(decision_valid),
      .decision_data (decision_data),
      .decision_start(decision_start),
      .loss_valid    (loss_valid),
      .loss_data     (loss_data),
      .trunc_valid   (trunc_valid),
      .trunc_data    (trunc_data),
      .outcome_valid (free_valid),
      .outcome_data  (free_data),
      .open_data     (open_data)
  );

  // INDEX
  atk_seq_index u_index (
      .clk          (clk),
      .rst          (rst),
      .run_key_next (run_key_next),
      .expected_key (expected_key),
      .insert_valid (insert_valid),
      .insert_data  (insert_data),
      .close_valid  (close_write_valid),
      .close_data   (close_write_data),
      .remove_valid (remove_valid),
      .remove_entry (remove_entry),
      .compare_key  (compare_key),
      .compare_ctx  (compare_ctx),
      .compare_match(compare_match),
      .compare_above(compare_above),
      .entry_used   (entry_used),
      .entry_ctx    (entry_ctx),
      .entry_ended  (entry_ended),
      .entry_slot   (entry_slot),
      .entry_trunc    (entry_trunc),
      .entry_waiting  (entry_waiting),
      .entry_ready    (entry_ready),
      .entry_ready_now(entry_ready_now),
      .entry_reached(entry_reached),
      .entry_passed (entry_passed),
      .entry_older  (entry_older),
      .entry_first  (entry_first),
      .entry_last   (entry_last),
      .free_valid   (free_entry_valid),
      .free_entry   (free_entry),
      .count        (count)
  );

  // SUMMARIES
  wire [N-1:0] release_mask;
  wire head_valid;
  wire [E_W-1:0] head_entry;
  wire head_ended;
  wire [K_W-1:0] head_first;
  wire [K_W-1:0] head_last;
  wire pass_valid;
  wire [E_W-1:0] pass_entry;

  // L moves to the current context while the flushed one is empty and
  // unmarked, so the current context's holes start with L known.
  wire lowest_ctx = old_flush && empty[!cur_ctx] && !mark_valid[!cur_ctx] ? cur_ctx : release_ctx;

  atk_seq_summary u_summary (
      .clk          (clk),
      .rst          (rst),
      .feed_enable  (feed_enable),
      .release_ctx  (release_ctx),
      .lowest_ctx   (lowest_ctx),
      .release_mask (release_mask),
      .entry_used   (entry_used),
      .entry_ctx    (entry_ctx),
      .entry_ended  (entry_ended),
      .entry_slot     (entry_slot),
      .entry_waiting  (entry_waiting),
      .entry_ready    (entry_ready),
      .entry_ready_now(entry_ready_now),
      .entry_reached(entry_reached),
      .entry_passed (entry_passed),
      .entry_older  (entry_older),
      .entry_first  (entry_first),
      .entry_last   (entry_last),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .head_ended   (head_ended),
      .head_first   (head_first),
      .head_last    (head_last),
      .pass_valid   (pass_valid),
      .pass_entry   (pass_entry),
      .lowest_data  (lowest_data),
      .slots_taken  (slots_taken),
      .arriving      (arriving),
      .arriving_front(arriving_front),
      .empty         (empty)
  );

  // SLOT TABLE
  wire release_read_valid;
  wire [E_W-1:0] release_read_entry;
  wire release_read_ready;
  wire hole_read_valid;
  wire [E_W-1:0] hole_read_entry;
  wire hole_read_ready;
  wire slot_read_valid;
  wire slot_read_owner;
  wire [`ATK_SQR_W-1:0] slot_read_data;
  wire slot_write_valid;
  wire [E_W-1:0] slot_write_entry;
  wire [2*`ATK_TQ_W+1:0] slot_write_reveal;

  atk_seq_slots u_slots (
      .clk               (clk),
      .rst               (rst),
      .decision_valid    (decision_valid),
      .decision_data     (decision_data),
      .decision_start    (decision_start),
      .release_read_valid(release_read_valid),
      .release_read_entry(release_read_entry),
      .release_read_ready(release_read_ready),
      .hole_read_valid   (hole_read_valid),
      .hole_read_entry   (hole_read_entry),
      .hole_read_ready   (hole_read_ready),
      .read_valid        (slot_read_valid),
      .read_owner        (slot_read_owner),
      .read_data         (slot_read_data),
      .write_valid       (slot_write_valid),
      .write_entry       (slot_write_entry),
      .write_reveal      (slot_write_reveal)
  );

  // MESSAGE PATH
  wire hole_room;
  wire lost_valid;
  wire lost_ctx;
  wire [K_W-1:0] lost_from;
  wire [K_W-1:0] lost_to;
  wire [`ATK_SQL_W-1:0] lost_tag;
  // verilator lint_off UNUSEDSIGNAL
  wire list_full;  // read by the bound checker
  wire [LINES-1:0] closed_valid;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] cnt_delivered;
  wire [1:0] cnt_duplicate;

  atk_seq_messages u_messages (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (feed_enable),
      .msg_valid      (msg_valid),
      .msg_ctx        (msg_ctx),
      .msg_drop       (msg_drop),
      .msg_far        (msg_far),
      .msg_key        (msg_key),
      .end_valid      (end_valid),
      .start_valid    (start_valid),
      .start_data     (start_data),
      .decision_valid (decision_valid),
      .decision_data  (decision_data),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .init_key       (init_key),
      .clear          (clear),
      .loss_valid     (loss_valid),
      .loss_data      (loss_data),
      .open_data      (open_data),
      .hole_room      (hole_room),
      .loss_room      (loss_room),
      .lost_valid     (lost_valid),
      .lost_ctx       (lost_ctx),
      .lost_from      (lost_from),
      .lost_to        (lost_to),
      .lost_tag       (lost_tag),
      .run_key        (run_key),
      .run_key_next   (run_key_next),
      .list_full      (list_full),
      .closed_valid   (closed_valid),
      .closed_received(closed_received),
      .m_vd_valid     (m_vd_valid),
      .m_vd_data      (m_vd_data),
      .cnt_delivered  (cnt_delivered),
      .cnt_duplicate  (cnt_duplicate)
  );

  // HOLES AND RECORDS
  wire hole_valid;
  wire [`ATK_SQLH_W-1:0] hole_data;
  wire [`ATK_SEQ_HOLES_W-1:0] hole_count;
  wire cnt_gap;
  wire cnt_lost;

  atk_seq_holes u_holes (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (feed_enable),
      .reorder_to     (cfg_reg[`ATK_FT_REORDER_TO]),
      .recover_to     (cfg_reg[`ATK_FT_RECOVER_TO]),
      .now_tq         (now_tq_reg),
      .front_ctx      (release_ctx),
      .flush          (old_flush),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .clear          (clear),
      .run_key        (run_key),
      .arriving       (arriving),
      .lowest         (lowest_data),
      .lowest_ctx     (lowest_ctx),
      .hole_read_valid(hole_read_valid),
      .hole_read_entry(hole_read_entry),
      .hole_read_ready(hole_read_ready),
      .read_valid     (slot_read_valid && slot_read_owner),
      .read_data      (slot_read_data),
      .write_valid    (slot_write_valid),
      .write_entry    (slot_write_entry),
      .write_reveal   (slot_write_reveal),
      .decision_valid (decision_valid),
      .decision_data  (decision_data),
      .decision_start (decision_start),
      .trunc_valid    (trunc_valid),
      .trunc_data     (trunc_data),
      .lost_valid     (lost_valid),
      .lost_ctx       (lost_ctx),
      .lost_from      (lost_from),
      .lost_to        (lost_to),
      .lost_tag       (lost_tag),
      .mark_valid     (mark_valid),
      .mark_key       (mark_key),
      .step_valid     (step_valid),
      .step_data      (step_data),
      .step_ready     (step_ready),
      .hole_room      (hole_room),
      .hole_valid     (hole_valid),
      .hole_data      (hole_data),
      .hole_count     (hole_count)
  );

  // A loss step that waits for the engine carries its context, so the flush
  // does not end under it. Decided after the context had opened for another
  // session, it would declare that session's numbers lost.
  assign flush_settled = release_settled && !step_valid;

  atk_seq_records #(
      .FEED(FEED)
  ) u_records (
      .clk           (clk),
      .rst           (rst),
      .line_ports    (line_ports),
      .expected_key  (expected_key),
      .expected_full (expected_full),
      .hole_valid    (hole_valid),
      .hole_data     (hole_data),
      .hole_count    (hole_count),
      .decision_valid(decision_valid),
      .decision_data (decision_data),
      .decision_start(decision_start),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_ring    (m_rec_ring),
      .m_rec_data    (m_rec_data),
      .m_rec_drop    (m_rec_drop),
      .cnt_gap       (cnt_gap),
      .cnt_lost      (cnt_lost)
  );

  // RELEASE STEP
  wire release_out_valid;
  wire [`ATK_PO_W-1:0] release_out_data;
  wire [1:0] release_pending;
  wire release_room;

  atk_seq_release u_release (
      .clk          (clk),
      .rst          (rst),
      .feed_enable  (feed_enable),
      .front_ctx    (release_ctx),
      .init_valid   (init_valid),
      .init_ctx     (init_ctx),
      .init_key     (init_key),
      .init_full    (init_full),
      .expected_key (expected_key),
      .expected_full(expected_full),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .head_ended   (head_ended),
      .head_first   (head_first),
      .head_last    (head_last),
      .pass_valid   (pass_valid),
      .pass_entry   (pass_entry),
      .release_mask (release_mask),
      .entry_trunc  (entry_trunc),
      .read_valid   (release_read_valid),
      .read_entry   (release_read_entry),
      .read_ready   (release_read_ready),
      .read_data    (slot_read_data),
      .remove_valid (remove_valid),
      .remove_entry (remove_entry),
      .applied_valid(lost_valid),
      .applied_ctx  (lost_ctx),
      .applied_from (lost_from),
      .applied_to   (lost_to),
      .skip_room    (skip_room),
      .settled      (release_settled),
      .out_valid    (release_out_valid),
      .out_data     (release_out_data),
      .out_pending  (release_pending),
      .out_room     (release_room)
  );

  // OUTCOMES
  wire release_left;

  atk_seq_outcomes u_outcomes (
      .clk            (clk),
      .rst            (rst),
      .release_valid  (release_out_valid),
      .release_data   (release_out_data),
      .release_pending(release_pending),
      .release_room   (release_room),
      .free_valid     (free_valid),
      .free_data      (free_data),
      .m_po_valid     (m_po_valid),
      .m_po_ready     (m_po_ready),
      .m_po_data      (m_po_data),
      .release_left   (release_left)
  );

  // SKEW
  wire cnt_skew;

  atk_seq_skew #(
      .FEED (FEED),
      .DEPTH(`ATK_SEQ_HISTORY)
  ) u_skew (
      .clk           (clk),
      .rst           (rst),
      .feed_enable   (feed_enable),
      .decision_valid(decision_valid),
      .decision_data (decision_data),
      .decision_start(decision_start),
      .clear_valid   (flush_end),
      .clear_ctx     (!cur_ctx),
      .m_sk_valid    (m_sk_valid),
      .m_sk_data     (m_sk_data),
      .cnt_skew      (cnt_skew)
  );

  // PASSES AFTER A DISABLE
  // The flag is up from the first disabled cycle while an entry is in the
  // index or an outcome of a release or pass is not yet taken.
  assign passing = !feed_enable && (count != {`ATK_SEQ_COUNT_W{1'b0}} || release_left || release_pending != 2'b00);

  // COUNTERS
  // One start is decided a cycle, so its pulses need no spreading.
  reg [`ATK_CF_W-1:0] cnt_reg;
  wire decided = decision_valid && feed_enable;

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg <= {`ATK_CF_W{1'b0}};
    end else begin
      cnt_reg <= {`ATK_CF_W{1'b0}};
      cnt_reg[`ATK_CF_DELIVERED] <= cnt_delivered;
      cnt_reg[`ATK_CF_DUPLICATE] <= cnt_duplicate;
      cnt_reg[`ATK_CF_HELD] <= decided && decision_data[`ATK_SQD_HELD] && decision_data[`ATK_SQD_ENTRY_VALID];
      cnt_reg[`ATK_CF_GAPS] <= cnt_gap;
      cnt_reg[`ATK_CF_LOST] <= cnt_lost;
      cnt_reg[`ATK_CF_STALE] <= cnt_stale;
      cnt_reg[`ATK_CF_SESSIONS] <= cnt_session;
      cnt_reg[`ATK_CF_REORDER] <= decided && decision_data[`ATK_SQD_REORDER];
      cnt_reg[`ATK_CF_SKEW] <= cnt_skew;
      cnt_reg[`ATK_CF_LATE_RECOV] <= decided && decision_data[`ATK_SQD_LATE_RECOVERY];
    end
  end

  assign cnt_feed = cnt_reg;

endmodule
