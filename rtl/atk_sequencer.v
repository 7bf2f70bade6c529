// Line arbiter and sequencer of one feed.
`include "atk_defs.vh"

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
    output wire [        `ATK_RING_W-1:0] m_rec_ring,
    output wire [         `ATK_REC_W-1:0] m_rec_data,
    output wire                           m_sk_valid,
    output wire [          `ATK_SK_W-1:0] m_sk_data,
    output wire [          `ATK_CF_W-1:0] cnt_feed
);

  // PARAMETERS
  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer REL_W = 20;  // line distances, saturated
  localparam integer WIDE_W = 24;
  localparam integer REFS = 9;  // expected, start, previous, other lines new and old, own, first
  localparam integer KEY_W = (SEQ_W < 32) ? SEQ_W : 32;
  localparam integer IDX_W = 32;  // index keys, numbers modulo 2^SEQ_W above the session base

  // how expected moved in a cycle, as atk_seq_decide encodes it
  localparam [2:0] CHG_ADVANCE = 3'd6;

  // FUNCTIONS
  `include "atk_seq_key.vh"

  // CONFIGURATION
  // The feed entry is registered here, so table writes reach the decision a
  // cycle later and the configuration inputs time from a flop.
  reg [`ATK_FT_W-1:0] cfg_reg;

  always @(posedge clk) begin
    if (rst) cfg_reg <= {`ATK_FT_W{1'b0}};
    else cfg_reg <= cfg_feed;
  end

  // The buffer and output fields of the feed entry are not used here.
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_FT_W-1:0] cfg_unused = cfg_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire feed_enable = cfg_reg[`ATK_FT_ENABLE];
  wire [2:0] line_enable = cfg_reg[`ATK_FT_LINE_EN];
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  wire [63:0] start_full = cfg_reg[`ATK_FT_START_SEQ];
  // verilator lint_on UNUSEDSIGNAL
  wire [SEQ_W-1:0] start_seq = start_full[SEQ_W-1:0];
  wire [31:0] silence_to = cfg_reg[`ATK_FT_SILENCE_TO];
  wire [6:0] window = cfg_reg[`ATK_FT_WINDOW];
  // With both timeouts zero the old rules hold whatever the window.
  wire reorder_on = window != 7'd0 &&
      (cfg_reg[`ATK_FT_REORDER_TO] != 32'd0 || cfg_reg[`ATK_FT_RECOVER_TO] != 32'd0);
  wire [3*`ATK_PORT_W-1:0] line_ports = {
    cfg_reg[`ATK_FT_PORT_R], cfg_reg[`ATK_FT_PORT_B], cfg_reg[`ATK_FT_PORT_A]
  };

  // STATE READ BY THE CHECKERS
  reg [SEQ_W-1:0] expected_reg;
  reg owner_valid_reg;
  reg [1:0] owner_line_reg;
  reg [LINES-1:0] pkt_open_reg;

  // LINE INPUT AND MEASURES
  wire [SEQ_W-1:0] prev_expected;
  wire [2:0] early_pkt;
  wire [LINES*SEQ_W-1:0] early_seq;
  wire [2:0] near_pkt;
  wire [2:0] dec_valid;
  wire [LINES*EV_W-1:0] dec_data;
  wire [LINES*REFS*REL_W-1:0] dec_rel;
  wire [LINES*SEQ_W-1:0] dec_seq;
  wire [LINES*SEQ_W-1:0] dec_seq_next;

  atk_seq_measure #(
      .FEED     (FEED),
      .NUM_PORTS(NUM_PORTS),
      .SEQ_W    (SEQ_W),
      .REFS     (REFS),
      .REL_W    (REL_W)
  ) u_measure (
      .clk          (clk),
      .rst          (rst),
      .s_ev_valid   (s_ev_valid),
      .s_ev_data    (s_ev_data),
      .feed_enable  (feed_enable),
      .line_enable  (line_enable),
      .line_ports   (line_ports),
      .expected     (expected_reg),
      .prev_expected(prev_expected),
      .start_seq    (start_seq),
      .early_pkt    (early_pkt),
      .early_seq    (early_seq),
      .near_pkt     (near_pkt),
      .dec_valid    (dec_valid),
      .dec_data     (dec_data),
      .dec_rel      (dec_rel),
      .dec_seq      (dec_seq),
      .dec_seq_next (dec_seq_next)
  );

  reg [ EV_W-1:0] in3_data_reg[0:LINES-1];
  reg [SEQ_W-1:0] ms2_seq_reg [0:LINES-1];
  reg [LINES-1:0] msg3;
  reg [LINES-1:0] pkt3;
  reg [LINES-1:0] end3;
  reg [LINES-1:0] trunc3;

  always @(*) begin : unpack_measures
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in3_data_reg[i] = dec_data[i*EV_W+:EV_W];
      ms2_seq_reg[i] = dec_seq[i*SEQ_W+:SEQ_W];
      msg3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_MSG;
      pkt3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      end3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_END;
      trunc3[i] = in3_data_reg[i][`ATK_EV_TRUNC];
    end
  end

  // DECISION AND FEED STATE
  wire [5:0] final_verdicts;
  wire win_valid;
  wire [1:0] win_line;
  wire [CNT_W-1:0] win_index;
  wire signed [WIDE_W-1:0] win_dist;
  wire win_hole;
  wire owner_open;
  wire live_at_expected;
  wire [REL_W-1:0] held_span;
  wire look_valid;
  wire [1:0] look_line;
  wire held_write;
  wire [1:0] held_write_line;
  wire [SEQ_W-1:0] expected_next;
  wire owner_valid_next;
  wire [1:0] owner_line_next;
  wire [LINES-1:0] pkt_open_next;
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] chg_kind;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire signed [REL_W-1:0] chg_step;
  wire session_change;
  wire [1:0] session_total;
  wire [1:0] stale_total;
  wire lost_take;
  wire hb_win_valid;
  wire [1:0] hb_win_line;
  wire quiet;
  wire [2:0] hold_request;
  // The window places a start against the head by its key, not by this distance.
  // verilator lint_off UNUSEDSIGNAL
  wire [LINES*REL_W-1:0] hold_base;
  // verilator lint_on UNUSEDSIGNAL
  wire [2:0] refused;
  wire [2:0] past_held;
  wire [2:0] ins_valid;
  wire [2:0] idx_end;
  wire [3*CNT_W-1:0] idx_end_count;
  wire [SEQ_W-1:0] key_base;
  wire fresh;
  wire next_ahead_valid;
  wire [2:0] chg1_kind;
  wire [2:0] chg2_kind;
  wire [LINES*SEQ_W-1:0] line_first;
  wire [LINES*CNT_W-1:0] line_count;
  wire [LINES*REL_W-1:0] line_base;
  wire [LINES*IDX_W-1:0] line_keys;
  wire [LINES*`ATK_CELL_W-1:0] line_cells;
  wire [LINES*TQ_W-1:0] line_times;
  wire [2:0] pkt_current;
  wire [2:0] indexed;
  wire [3*IDX_W-1:0] hold_keys;
  wire [3*TQ_W-1:0] hold_times;

  // hole timer
  wire timer_immediate;
  wire hole_open;
  wire signed [REL_W-1:0] hole_dist;
  wire lost_fire;
  wire [SEQ_W-1:0] lost_mark;
  wire signed [REL_W-1:0] lost_dist;

  // held index and release
  wire [2:0] cover_hit;
  wire [LINES*CNT_W-1:0] cover_extent;
  wire head_valid;
  wire head_old;
  wire [IDX_W-1:0] head_key;
  wire [CNT_W-1:0] head_count;
  wire [`ATK_CELL_W-1:0] head_cell;
  wire [TQ_W-1:0] head_tq;
  wire [1:0] head_line;
  wire head_arriving;
  wire head_trunc;
  wire stage_empty;
  wire [6:0] index_used;
  wire index_moved;
  wire [2:0] line_room;
  wire [2:0] line_ticketed;
  wire idx_pop;
  wire rel_valid;
  wire [`ATK_PO_W-1:0] rel_data;
  wire release_take;
  wire [CNT_W:0] release_step;
  wire release_unindex;
  wire [2:0] admit;
  wire [2:0] drop_mark;
  wire look_ahead;
  wire signed [IDX_W-1:0] look_ahead_dist;
  wire flush;
  wire flush_ready;
  wire flush_prev;
  wire [SEQ_W-1:0] flush_expected;
  wire flush_start;
  wire flush_takeback;
  wire [SEQ_W-1:0] flush_target;
  wire flush_end;
  wire restart;
  wire next_valid;
  wire next_old;
  wire [IDX_W-1:0] next_key;
  wire signed [IDX_W-1:0] head_ahead;
  wire signed [REL_W-1:0] held_dist;
  wire [SEQ_W-1:0] head_number;
  wire head_live;
  wire [3*IDX_W-1:0] head_rel;
  wire [2:0] head_before;
  wire claim_valid;
  wire [`ATK_CNT16_W-1:0] claim_count;
  wire [1:0] held_total;
  wire force_loss;
  wire [2:0] force_reason;

  atk_seq_feed #(
      .SEQ_W (SEQ_W),
      .REFS  (REFS),
      .REL_W (REL_W),
      .WIDE_W(WIDE_W),
      .IDX_W (IDX_W)
  ) u_feed (
      .clk             (clk),
      .rst             (rst),
      .now_ts          (now_ts),
      .feed_enable     (feed_enable),
      .reorder_on      (reorder_on),
      .start_seq       (start_seq),
      .silence_to      (silence_to),
      .window          (window),
      .expected        (expected_reg),
      .owner_valid     (owner_valid_reg),
      .owner_line      (owner_line_reg),
      .pkt_open        (pkt_open_reg),
      .early_pkt       (early_pkt),
      .early_seq       (early_seq),
      .near_pkt        (near_pkt),
      .dec_valid       (dec_valid),
      .dec_data        (dec_data),
      .dec_rel         (dec_rel),
      .dec_seq_next    (dec_seq_next),
      .head_ahead      (head_ahead),
      .head_valid      (head_valid),
      .head_old        (head_old),
      .head_count      (head_count),
      .head_line       (head_line),
      .head_arriving   (head_arriving),
      .index_used      (index_used),
      .index_moved     (index_moved),
      .claim_valid     (claim_valid),
      .claim_count     (claim_count),
      .head_rel        (head_rel),
      .head_before     (head_before),
      .cover_hit       (cover_hit),
      .cover_extent    (cover_extent),
      .timer_immediate (timer_immediate),
      .hole_open       (hole_open),
      .hole_dist       (hole_dist),
      .lost_fire       (lost_fire),
      .lost_mark       (lost_mark),
      .lost_dist       (lost_dist),
      .release_take    (release_take),
      .release_step    (release_step),
      .release_unindex (release_unindex),
      .idx_pop         (idx_pop),
      .look_ahead      (look_ahead),
      .flush           (flush),
      .flush_ready     (flush_ready),
      .flush_prev      (flush_prev),
      .flush_expected  (flush_expected),
      .admit           (admit),
      .drop_mark       (drop_mark),
      .flush_start     (flush_start),
      .flush_takeback  (flush_takeback),
      .flush_target    (flush_target),
      .flush_end       (flush_end),
      .restart         (restart),
      .final_verdicts  (final_verdicts),
      .win_valid       (win_valid),
      .win_line        (win_line),
      .win_index       (win_index),
      .win_dist        (win_dist),
      .win_hole        (win_hole),
      .owner_open      (owner_open),
      .live_at_expected(live_at_expected),
      .held_span       (held_span),
      .look_valid      (look_valid),
      .look_line       (look_line),
      .held_write      (held_write),
      .held_write_line (held_write_line),
      .expected_next   (expected_next),
      .owner_valid_next(owner_valid_next),
      .owner_line_next (owner_line_next),
      .pkt_open_next   (pkt_open_next),
      .chg_kind        (chg_kind),
      .chg_step        (chg_step),
      .session_change  (session_change),
      .session_total   (session_total),
      .stale_total     (stale_total),
      .lost_take       (lost_take),
      .hb_win_valid    (hb_win_valid),
      .hb_win_line     (hb_win_line),
      .quiet           (quiet),
      .hold_request    (hold_request),
      .hold_base       (hold_base),
      .refused         (refused),
      .past_held       (past_held),
      .ins_valid       (ins_valid),
      .idx_end         (idx_end),
      .idx_end_count   (idx_end_count),
      .prev_expected   (prev_expected),
      .key_base        (key_base),
      .fresh           (fresh),
      .next_ahead_valid(next_ahead_valid),
      .chg1_kind       (chg1_kind),
      .chg2_kind       (chg2_kind),
      .line_first      (line_first),
      .line_count      (line_count),
      .line_base       (line_base),
      .line_keys       (line_keys),
      .line_cells      (line_cells),
      .line_times      (line_times),
      .pkt_current     (pkt_current),
      .indexed         (indexed),
      .hold_keys       (hold_keys),
      .hold_times      (hold_times)
  );

  always @(posedge clk) begin : checked_state
    if (rst) begin
      expected_reg <= {SEQ_W{1'b0}};
      owner_valid_reg <= 1'b0;
      owner_line_reg <= 2'd0;
      pkt_open_reg <= {LINES{1'b0}};
    end else begin
      expected_reg <= expected_next;
      owner_valid_reg <= owner_valid_next;
      owner_line_reg <= owner_line_next;
      pkt_open_reg <= pkt_open_next;
    end
  end

  // RELEASE AND WINDOW
  atk_seq_release #(
      .SEQ_W(SEQ_W),
      .IDX_W(IDX_W)
  ) u_release (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (feed_enable),
      .reorder_on     (reorder_on),
      .window         (window),
      .head_valid     (head_valid),
      .head_old       (head_old),
      .head_key       (head_key),
      .head_ahead     (head_ahead),
      .head_count     (head_count),
      .head_cell      (head_cell),
      .head_line      (head_line),
      .head_arriving  (head_arriving),
      .head_trunc     (head_trunc),
      .next_valid     (next_valid),
      .next_old       (next_old),
      .next_key       (next_key),
      .stage_empty    (stage_empty),
      .index_used     (index_used),
      .ahead_known    (fresh || next_ahead_valid),
      .expected_key   (index_key(expected_reg - key_base)),
      .quiet          (quiet),
      .owner_open     (owner_open),
      .owner_line     (owner_line_reg),
      .end3           (end3),
      .line_room      (line_room),
      .line_ticketed  (line_ticketed),
      .hold_request   (hold_request),
      .start_keys     (hold_keys),
      .refused        (refused),
      .session_change (session_change),
      .hole_open      (hole_open),
      .flush_start    (flush_start),
      .flush_takeback (flush_takeback),
      .flush_target   (flush_target),
      .flush_end      (flush_end),
      .flush          (flush),
      .flush_ready    (flush_ready),
      .flush_prev     (flush_prev),
      .flush_expected (flush_expected),
      .idx_pop        (idx_pop),
      .rel_valid      (rel_valid),
      .rel_data       (rel_data),
      .release_take   (release_take),
      .release_step   (release_step),
      .release_unindex(release_unindex),
      .look_ahead     (look_ahead),
      .look_ahead_dist(look_ahead_dist),
      .admit          (admit),
      .drop_mark      (drop_mark),
      .held_total     (held_total),
      .force_loss     (force_loss),
      .force_reason   (force_reason)
  );

  // HELD PACKETS
  atk_seq_held #(
      .SEQ_W(SEQ_W),
      .REL_W(REL_W),
      .IDX_W(IDX_W)
  ) u_held (
      .clk            (clk),
      .rst            (rst),
      .reorder_on     (reorder_on),
      .flush          (flush),
      .session_change (session_change),
      .expected       (expected_reg),
      .key_base       (key_base),
      .early_pkt      (early_pkt),
      .early_seq      (early_seq),
      .new_valid      (ins_valid),
      .end_valid      (idx_end),
      .end_count      (idx_end_count),
      .end_trunc      ({trunc3[2], trunc3[1], trunc3[0]}),
      .pop            (idx_pop),
      .look_ahead     (look_ahead),
      .look_ahead_dist(look_ahead_dist),
      .line_keys      (line_keys),
      .line_counts    (line_count),
      .line_cells     (line_cells),
      .line_times     (line_times),
      .cover_hit      (cover_hit),
      .cover_extent   (cover_extent),
      .head_valid     (head_valid),
      .head_old       (head_old),
      .head_live      (head_live),
      .head_key       (head_key),
      .head_count     (head_count),
      .head_cell      (head_cell),
      .head_tq        (head_tq),
      .head_line      (head_line),
      .head_arriving  (head_arriving),
      .head_trunc     (head_trunc),
      .next_valid     (next_valid),
      .next_old       (next_old),
      .next_key       (next_key),
      .stage_empty    (stage_empty),
      .moved          (index_moved),
      .used           (index_used),
      .head_ahead     (head_ahead),
      .held_dist      (held_dist),
      .head_number    (head_number),
      .head_rel       (head_rel),
      .head_before    (head_before),
      .claim_valid    (claim_valid),
      .claim_count    (claim_count)
  );

  // LINE FIELDS
  reg [SEQ_W-1:0] pkt_first[0:LINES-1];
  reg [TQ_W-1:0] pkt_tq[0:LINES-1];
  reg signed [REL_W-1:0] base[0:LINES-1];

  always @(*) begin : unpack_lines
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      pkt_first[i] = line_first[i*SEQ_W+:SEQ_W];
      pkt_tq[i] = line_times[i*TQ_W+:TQ_W];
      base[i] = line_base[i*REL_W+:REL_W];
    end
  end

  // PACKET OUTCOMES
  wire late_recovery;
  wire win_first;
  atk_seq_outcome u_outcome (
      .clk(clk),
      .rst(rst),
      .win_valid(win_valid),
      .win_line(win_line),
      .win_index(win_index),
      .hole(win_hole),
      .lost_take(lost_take),
      .pkt_start(pkt3),
      .pkt_end(end3 & ~indexed),
      .pkt_trunc(trunc3),
      .line_open(pkt_open_reg),
      .pkt_cell(line_cells),
      .rel_valid(rel_valid),
      .rel_line(head_line),
      .rel_data(rel_data),
      .line_room(line_room),
      .line_ticketed(line_ticketed),
      .win_first(win_first),
      .late_recovery(late_recovery),
      .m_po_valid(m_po_valid),
      .m_po_ready(m_po_ready),
      .m_po_data(m_po_data)
  );

  // HOLES, TIMEOUTS AND RECORDS
  wire cnt_gap;
  wire cnt_lost;
  reg [3*SEQ_W-1:0] drop_first;
  reg [3*CNT_W-1:0] drop_count;
  reg [3*TQ_W-1:0] drop_tq;
  reg [2:0] drop_verdict;

  // A reorder drop is recorded at its first DROP verdict, where it is also
  // counted, with the number of that message and the rest of the count.
  always @(*) begin : drop_fields
    integer i;
    reg [CNT_W-1:0] index;
    for (i = 0; i < LINES; i = i + 1) begin
      index = in3_data_reg[i][`ATK_EV_INDEX];
      drop_verdict[i] = reorder_on && msg3[i] && pkt_current[i] && final_verdicts[i*2+:2] == `ATK_VD_DROP;
      drop_first[i*SEQ_W+:SEQ_W] = ms2_seq_reg[i];
      drop_count[i*CNT_W+:CNT_W] = line_count[i*CNT_W+:CNT_W] - index;
      drop_tq[i*TQ_W+:TQ_W] = pkt_tq[i];
    end
  end

  atk_seq_holes #(
      .FEED  (FEED),
      .SEQ_W (SEQ_W),
      .REL_W (REL_W),
      .WIDE_W(WIDE_W),
      .KEY_W (IDX_W)
  ) u_holes (
      .clk(clk),
      .rst(rst),
      .now_tq(now_ts[`ATK_TQ_LSB+:TQ_W]),
      .reorder_to(cfg_reg[`ATK_FT_REORDER_TO]),
      .window(cfg_reg[`ATK_FT_WINDOW]),
      .recover_to(cfg_reg[`ATK_FT_RECOVER_TO]),
      .expected(expected_reg),
      .live_at_expected(live_at_expected || held_span != {REL_W{1'b0}}),
      .win_valid(win_valid),
      .win_line(win_line),
      .win_dist(win_dist),
      .win_number(ms2_seq_reg[win_line]),
      .win_tq(pkt_tq[win_line]),
      .hb_valid(hb_win_valid),
      .hb_line(hb_win_line),
      .hb_dist(base[hb_win_line]),
      .hb_number(pkt_first[hb_win_line]),
      .hb_tq(pkt_tq[hb_win_line]),
      .held_valid(reorder_on && head_live && head_ahead > 0),
      .held_dist(held_dist),
      .held_number(head_number),
      .held_line(head_line),
      .held_tq(head_tq),
      .ins_valid(ins_valid),
      .ins_key(hold_keys),
      .ins_tq(hold_times),
      .expected_key(index_key(expected_reg - key_base)),
      .hold(reorder_on && (!fresh || chg1_kind == CHG_ADVANCE || chg2_kind == CHG_ADVANCE)),
      .force_loss(force_loss || flush),
      .force_reason(flush ? `ATK_LR_SESSION : force_reason),
      .advance_valid(release_take),
      .advance_step(chg_step),
      .drop(drop_verdict),
      .drop_start(pkt3),
      .drop_first(drop_first),
      .drop_count(drop_count),
      .drop_port(line_ports),
      .drop_tq(drop_tq),
      .restart(restart),
      .flushing(flush),
      .clear(!feed_enable),
      .immediate(timer_immediate),
      .hole_open(hole_open),
      .hole_dist(hole_dist),
      .lost_mark(lost_mark),
      .lost_dist(lost_dist),
      .lost_fire(lost_fire),
      .m_rec_valid(m_rec_valid),
      .m_rec_ring(m_rec_ring),
      .m_rec_data(m_rec_data),
      .cnt_gap(cnt_gap),
      .cnt_lost(cnt_lost)
  );

  // A/B SKEW
  wire skew_hit = m_sk_valid;
  wire win_write = win_first && win_line != `ATK_LINE_R && win_index == {CNT_W{1'b0}};
  wire hist_write = win_write || held_write;
  wire [1:0] hist_line = win_write ? win_line : held_write_line;

  atk_seq_skew #(
      .FEED (FEED),
      .KEY_W(KEY_W)
  ) u_skew (
      .clk       (clk),
      .rst       (rst),
      .look_valid(look_valid),
      .look_key  (pkt_first[look_line][KEY_W-1:0]),
      .look_tq   (pkt_tq[look_line]),
      .look_b    (look_line[0]),
      .write     (hist_write),
      .write_key (pkt_first[hist_line][KEY_W-1:0]),
      .write_tq  (pkt_tq[hist_line]),
      .write_b   (hist_line[0]),
      .clear     (session_change),
      .m_sk_valid(m_sk_valid),
      .m_sk_data (m_sk_data)
  );

  // VERDICTS AND COUNTERS
  // Held packets are counted a cycle after the decision, to keep the count off
  // its path. At most one packet a line is held in a cycle.
  reg [1:0] held_count_reg;

  always @(posedge clk) begin
    if (rst) held_count_reg <= 2'd0;
    else held_count_reg <= held_total + {1'b0, past_held[0]} + {1'b0, past_held[1]} + {1'b0, past_held[2]};
  end

  atk_seq_counters #(
      .REL_W(REL_W)
  ) u_counters (
      .clk(clk),
      .rst(rst),
      .msg(msg3),
      .pkt(pkt3),
      .current(pkt_current),
      .verdict(final_verdicts),
      .stale_total(stale_total),
      .session_total(session_total),
      .held_total(held_count_reg),
      .gap(cnt_gap),
      .lost(cnt_lost),
      .reorder_on(reorder_on),
      .late_at_end(late_recovery),
      .recovery_open(pkt_open_reg[`ATK_LINE_R]),
      .recovery_base(base[`ATK_LINE_R]),
      .recovery_count(line_count[`ATK_LINE_R*CNT_W+:CNT_W]),
      .skew(skew_hit),
      .m_vd_valid(m_vd_valid),
      .m_vd_data(m_vd_data),
      .cnt_feed(cnt_feed)
  );

endmodule
