// Line arbiter and sequencer of one feed.
`include "atk_defs.vh"

module atk_sequencer #(
    parameter integer FEED        = 0,
    parameter integer NUM_PORTS   = 8,
    parameter integer SEQ_W       = 64,
    parameter integer INDEX_DEPTH = 80,
    parameter integer LIST_DEPTH  = 96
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
    output wire [        `ATK_RING_W-1:0] m_rec_ring,
    output wire [         `ATK_REC_W-1:0] m_rec_data,
    output wire                           m_sk_valid,
    output wire [          `ATK_SK_W-1:0] m_sk_data,
    output wire [          `ATK_CF_W-1:0] cnt_feed,
    output wire                           passing
);

  localparam integer LINES = 3;
  localparam integer ENTRY_W = $clog2(INDEX_DEPTH);
  localparam integer SLOT_W = $clog2(LIST_DEPTH);
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer K_W = 33;

  // CONFIGURATION
  // The feed entry is registered here, so table writes reach the sequencer
  // a cycle later.
  reg [`ATK_FT_W-1:0] cfg_reg;
  reg [TQ_W-1:0] now_tq_reg;
  wire [TQ_W-1:0] now_tq_next = now_ts[`ATK_TQ_LSB+TQ_W-1:`ATK_TQ_LSB];

  always @(posedge clk) begin
    if (rst) cfg_reg <= {`ATK_FT_W{1'b0}};
    else cfg_reg <= cfg_feed;
    now_tq_reg <= now_ts[`ATK_TQ_LSB+TQ_W-1:`ATK_TQ_LSB];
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

  // SESSIONS AND KEYS
  wire [65:0] expected_key;
  wire [127:0] expected_full;
  wire old_done;
  wire init_valid;
  wire init_ctx;
  wire [K_W-1:0] init_key;
  wire [63:0] init_full;
  wire init_other;
  wire [63:0] other_full;
  wire cur_ctx;
  wire old_open;
  wire old_flush;
  wire [LINES-1:0] pkt_valid;
  wire [LINES-1:0] hb_valid;
  wire [LINES-1:0] ref_valid;
  wire [LINES-1:0] pkt_ctx;
  wire [LINES-1:0] pkt_drop;
  wire [LINES-1:0] pkt_far;
  wire [LINES*K_W-1:0] pkt_key;
  wire [LINES*CNT_W-1:0] pkt_count;
  wire [LINES*`ATK_CELL_W-1:0] pkt_cell;
  wire [LINES*TQ_W-1:0] pkt_tq;
  wire [LINES*64-1:0] pkt_first;
  wire [LINES-1:0] msg_valid;
  wire [LINES-1:0] msg_ctx;
  wire [LINES-1:0] msg_drop;
  wire [LINES-1:0] msg_far;
  wire [LINES*K_W-1:0] msg_key;
  wire [LINES*CNT_W-1:0] msg_index;
  wire [LINES-1:0] end_valid;
  wire [LINES-1:0] end_trunc;
  wire [LINES-1:0] end_cut;
  wire [LINES-1:0] end_late;
  wire [LINES*CNT_W-1:0] end_count;
  wire cnt_stale;
  wire cnt_session;

  atk_seq_session #(
      .SEQ_W(SEQ_W)
  ) u_session (
      .clk          (clk),
      .rst          (rst),
      .feed_enable  (feed_enable),
      .start_seq    (start_full[SEQ_W-1:0]),
      .silence_to   (cfg_reg[`ATK_FT_SILENCE_TO]),
      .drain_to     (cfg_reg[`ATK_FT_DRAIN_TO]),
      .now_tq       (now_tq_reg),
      .now_tq_next  (now_tq_next),
      .ev_valid     (ev_valid),
      .ev_data      (ev_data),
      .ev_abandon   (ev_abandon),
      .expected_key (expected_key),
      .expected_full(expected_full),
      .old_done     (old_done),
      .init_valid   (init_valid),
      .init_ctx     (init_ctx),
      .init_key     (init_key),
      .init_full    (init_full),
      .init_other   (init_other),
      .other_full   (other_full),
      .cur_ctx      (cur_ctx),
      .old_open     (old_open),
      .old_flush    (old_flush),
      .pkt_valid    (pkt_valid),
      .hb_valid     (hb_valid),
      .ref_valid    (ref_valid),
      .pkt_ctx      (pkt_ctx),
      .pkt_drop     (pkt_drop),
      .pkt_far      (pkt_far),
      .pkt_key      (pkt_key),
      .pkt_count    (pkt_count),
      .pkt_cell     (pkt_cell),
      .pkt_tq       (pkt_tq),
      .pkt_first    (pkt_first),
      .msg_valid    (msg_valid),
      .msg_ctx      (msg_ctx),
      .msg_drop     (msg_drop),
      .msg_far      (msg_far),
      .msg_key      (msg_key),
      .msg_index    (msg_index),
      .end_valid    (end_valid),
      .end_trunc    (end_trunc),
      .end_cut      (end_cut),
      .end_late     (end_late),
      .end_count    (end_count),
      .cnt_stale    (cnt_stale),
      .cnt_session  (cnt_session)
  );

  wire front_ctx = old_open ? !cur_ctx : cur_ctx;

  // COVERAGE LIST
  wire [LINES-1:0] found_valid;
  wire [LINES-1:0] found_head;
  wire [LINES*SLOT_W-1:0] found_slot;
  wire [LINES*K_W-1:0] found_hi;
  wire [LINES-1:0] found_next_valid;
  wire [LINES*SLOT_W-1:0] found_next_slot;
  wire [LINES*K_W-1:0] found_next_lo;
  wire [LINES*K_W-1:0] found_next_hi;
  wire [LINES-1:0] found_ctx;
  wire [LINES*K_W-1:0] found_key;
  wire [1:0] first_valid;
  wire [2*SLOT_W-1:0] first_slot;
  wire [65:0] first_lo;
  wire [65:0] first_hi;
  // The run ends are kept by the run unit from the messages themselves.
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] covered;
  // verilator lint_on UNUSEDSIGNAL
  wire [LINES*SLOT_W-1:0] walk_from;
  wire [LINES-1:0] after_valid;
  wire [LINES*SLOT_W-1:0] after_slot;
  wire [LINES*K_W-1:0] after_lo;
  wire [LINES*K_W-1:0] after_hi;
  wire [LINES-1:0] spare_valid;
  wire [LINES*SLOT_W-1:0] spare_slot;
  wire [LINES-1:0] grow_valid;
  wire [LINES*SLOT_W-1:0] grow_slot;
  wire [LINES*K_W-1:0] grow_hi;
  wire [LINES-1:0] make_valid;
  wire [LINES-1:0] make_ctx;
  wire [LINES-1:0] make_after_head;
  wire [LINES*SLOT_W-1:0] make_after;
  wire [LINES-1:0] make_next_valid;
  wire [LINES*SLOT_W-1:0] make_next;
  wire [LINES*K_W-1:0] make_key;
  wire [LINES-1:0] held_valid;
  wire [LINES*SLOT_W-1:0] held_slot;
  wire list_release;
  wire [SLOT_W-1:0] list_slot;
  wire [K_W-1:0] list_to;
  wire loss_now;
  wire loss_now_ctx;
  wire [K_W-1:0] loss_now_to;
  // verilator lint_off UNUSEDSIGNAL
  wire list_full;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  atk_seq_coverage #(
      .DEPTH (LIST_DEPTH),
      .SLOT_W(SLOT_W)
  ) u_coverage (
      .clk             (clk),
      .rst             (rst),
      .feed_enable     (feed_enable),
      .expected_key    (expected_key),
      .init_valid      (init_valid),
      .init_ctx        (init_ctx),
      .init_other      (init_other),
      .search_valid    (pkt_valid & ~pkt_drop),
      .search_ctx      (pkt_ctx),
      .search_key      (pkt_key),
      .found_valid     (found_valid),
      .found_head      (found_head),
      .found_slot      (found_slot),
      .found_hi        (found_hi),
      .found_next_valid(found_next_valid),
      .found_next_slot (found_next_slot),
      .found_next_lo   (found_next_lo),
      .found_next_hi   (found_next_hi),
      .found_ctx       (found_ctx),
      .found_key       (found_key),
      .first_valid     (first_valid),
      .first_slot      (first_slot),
      .first_lo        (first_lo),
      .first_hi        (first_hi),
      .covered         (covered),
      .walk_from       (walk_from),
      .after_valid     (after_valid),
      .after_slot      (after_slot),
      .after_lo        (after_lo),
      .after_hi        (after_hi),
      .spare_valid     (spare_valid),
      .spare_slot      (spare_slot),
      .grow_valid      (grow_valid),
      .grow_slot       (grow_slot),
      .grow_hi         (grow_hi),
      .make_valid      (make_valid),
      .make_ctx        (make_ctx),
      .make_after_head (make_after_head),
      .make_after      (make_after),
      .make_next_valid (make_next_valid),
      .make_next       (make_next),
      .make_key        (make_key),
      .held_valid      (held_valid),
      .held_slot       (held_slot),
      .release_valid   (list_release),
      .release_ctx     (front_ctx),
      .release_slot    (list_slot),
      .release_to      (list_to),
      .loss_valid      (loss_now),
      .loss_ctx        (loss_now_ctx),
      .loss_to         (loss_now_to),
      .full            (list_full)
  );

  // ORDER PATH
  wire [LINES-1:0] start_valid;
  wire [LINES-1:0] start_drop;
  wire [LINES-1:0] start_held;
  wire [LINES-1:0] reorder_drop;
  wire [LINES-1:0] late_recovery;
  wire start_loss_valid;
  wire [K_W-1:0] start_loss_to;
  wire [65:0] run_key;
  wire [LINES-1:0] close_valid;
  wire [LINES-1:0] close_slot_valid;
  wire [LINES*SLOT_W-1:0] close_slot;
  wire [LINES-1:0] close_first;
  // verilator lint_off UNUSEDSIGNAL
  wire [6:0] held_count;  // read by the bound checker
  wire lost_valid;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire cnt_gap;
  wire cnt_lost;
  wire cnt_skew;

  atk_seq_reorder #(
      .FEED       (FEED),
      .INDEX_DEPTH(INDEX_DEPTH),
      .ENTRY_W    (ENTRY_W),
      .SLOT_W     (SLOT_W)
  ) u_reorder (
      .clk             (clk),
      .rst             (rst),
      .feed_enable     (feed_enable),
      .window          (cfg_reg[`ATK_FT_WINDOW]),
      .reorder_to      (cfg_reg[`ATK_FT_REORDER_TO]),
      .recover_to      (cfg_reg[`ATK_FT_RECOVER_TO]),
      .line_ports      (line_ports),
      .now_tq          (now_tq_reg),
      .expected_key    (expected_key),
      .expected_full   (expected_full),
      .old_done        (old_done),
      .init_valid      (init_valid),
      .init_ctx        (init_ctx),
      .init_other      (init_other),
      .init_key        (init_key),
      .init_full       (init_full),
      .other_full      (other_full),
      .cur_ctx         (cur_ctx),
      .old_open        (old_open),
      .old_flush       (old_flush),
      .front_ctx       (front_ctx),
      .pkt_valid       (pkt_valid),
      .hb_valid        (hb_valid),
      .ref_valid       (ref_valid),
      .pkt_ctx         (pkt_ctx),
      .pkt_drop        (pkt_drop),
      .pkt_far         (pkt_far),
      .pkt_key         (pkt_key),
      .pkt_count       (pkt_count),
      .pkt_cell        (pkt_cell),
      .pkt_tq          (pkt_tq),
      .pkt_first       (pkt_first),
      .msg_valid       (msg_valid),
      .msg_ctx         (msg_ctx),
      .msg_drop        (msg_drop),
      .msg_key         (msg_key),
      .msg_index       (msg_index),
      .end_trunc       (end_trunc),
      .end_cut         (end_cut),
      .end_late        (end_late),
      .end_count       (end_count),
      .close_valid     (close_valid),
      .close_slot_valid(close_slot_valid),
      .close_slot      (close_slot),
      .close_first     (close_first),
      .start_valid     (start_valid),
      .start_drop      (start_drop),
      .start_held      (start_held),
      .reorder_drop    (reorder_drop),
      .late_recovery   (late_recovery),
      .start_loss_valid(start_loss_valid),
      .start_loss_to   (start_loss_to),
      .run_key         (run_key),
      .list_release    (list_release),
      .list_slot       (list_slot),
      .list_to         (list_to),
      .loss_now        (loss_now),
      .loss_now_ctx    (loss_now_ctx),
      .loss_now_to     (loss_now_to),
      .held_count      (held_count),
      .lost_valid      (lost_valid),
      .m_po_valid      (m_po_valid),
      .m_po_ready      (m_po_ready),
      .m_po_data       (m_po_data),
      .passing         (passing),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ring      (m_rec_ring),
      .m_rec_data      (m_rec_data),
      .m_sk_valid      (m_sk_valid),
      .m_sk_data       (m_sk_data),
      .cnt_gap         (cnt_gap),
      .cnt_lost        (cnt_lost),
      .cnt_skew        (cnt_skew)
  );

  // VERDICTS
  wire [1:0] cnt_delivered;
  wire [1:0] cnt_duplicate;

  atk_seq_verdicts #(
      .SLOT_W(SLOT_W)
  ) u_verdicts (
      .clk             (clk),
      .rst             (rst),
      .feed_enable     (feed_enable),
      .msg_valid       (msg_valid),
      .msg_ctx         (msg_ctx),
      .msg_drop        (msg_drop),
      .msg_far         (msg_far),
      .msg_key         (msg_key),
      .end_valid       (end_valid),
      .start_valid     (start_valid),
      .start_drop      (start_drop),
      .start_held      (start_held),
      .front_ctx       (front_ctx),
      .loss_valid      (start_loss_valid),
      .loss_to         (start_loss_to),
      .found_valid     (found_valid),
      .found_head      (found_head),
      .found_slot      (found_slot),
      .found_hi        (found_hi),
      .found_next_valid(found_next_valid),
      .found_next_slot (found_next_slot),
      .found_next_lo   (found_next_lo),
      .found_next_hi   (found_next_hi),
      .found_ctx       (found_ctx),
      .found_key       (found_key),
      .expected_key    (expected_key),
      .run_key         (run_key),
      .first_valid     (first_valid),
      .first_slot      (first_slot),
      .first_lo        (first_lo),
      .first_hi        (first_hi),
      .walk_from       (walk_from),
      .after_valid     (after_valid),
      .after_slot      (after_slot),
      .after_lo        (after_lo),
      .after_hi        (after_hi),
      .spare_valid     (spare_valid),
      .spare_slot      (spare_slot),
      .grow_valid      (grow_valid),
      .grow_slot       (grow_slot),
      .grow_hi         (grow_hi),
      .make_valid      (make_valid),
      .make_ctx        (make_ctx),
      .make_after_head (make_after_head),
      .make_after      (make_after),
      .make_next_valid (make_next_valid),
      .make_next       (make_next),
      .make_key        (make_key),
      .held_valid      (held_valid),
      .held_slot       (held_slot),
      .close_valid     (close_valid),
      .close_slot_valid(close_slot_valid),
      .close_slot      (close_slot),
      .close_first     (close_first),
      .m_vd_valid      (m_vd_valid),
      .m_vd_data       (m_vd_data),
      .cnt_delivered   (cnt_delivered),
      .cnt_duplicate   (cnt_duplicate)
  );

  // COUNTERS
  // Held starts and reorder drops of one cycle are spread over the
  // following cycles.
  reg [3:0] held_owed_reg;
  reg [3:0] reorder_owed_reg;
  reg [3:0] late_owed_reg;
  reg [1:0] late_now;
  reg [`ATK_CF_W-1:0] cnt_reg;
  reg [1:0] held_now;
  reg [1:0] reorder_now;

  always @(*) begin : pulses
    integer line;
    held_now = 2'd0;
    reorder_now = 2'd0;
    late_now = 2'd0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (start_valid[line] && !start_drop[line] && start_held[line]) held_now = held_now + 1'b1;
      if (reorder_drop[line]) reorder_now = reorder_now + 1'b1;
      if (late_recovery[line]) late_now = late_now + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_owed_reg <= 4'd0;
      reorder_owed_reg <= 4'd0;
      late_owed_reg <= 4'd0;
      cnt_reg <= {`ATK_CF_W{1'b0}};
    end else begin
      held_owed_reg <= held_owed_reg + {2'd0, held_now} - {3'd0, held_owed_reg != 4'd0};
      reorder_owed_reg <= reorder_owed_reg + {2'd0, reorder_now} - {3'd0, reorder_owed_reg != 4'd0};
      late_owed_reg <= late_owed_reg + {2'd0, late_now} - {3'd0, late_owed_reg != 4'd0};
      cnt_reg <= {`ATK_CF_W{1'b0}};
      cnt_reg[`ATK_CF_DELIVERED] <= cnt_delivered;
      cnt_reg[`ATK_CF_DUPLICATE] <= cnt_duplicate;
      cnt_reg[`ATK_CF_HELD] <= held_owed_reg != 4'd0;
      cnt_reg[`ATK_CF_GAPS] <= cnt_gap;
      cnt_reg[`ATK_CF_LOST] <= cnt_lost;
      cnt_reg[`ATK_CF_STALE] <= cnt_stale;
      cnt_reg[`ATK_CF_SESSIONS] <= cnt_session;
      cnt_reg[`ATK_CF_REORDER] <= reorder_owed_reg != 4'd0;
      cnt_reg[`ATK_CF_SKEW] <= cnt_skew;
      cnt_reg[`ATK_CF_LATE_RECOV] <= late_owed_reg != 4'd0;
    end
  end

  assign cnt_feed = cnt_reg;


endmodule
