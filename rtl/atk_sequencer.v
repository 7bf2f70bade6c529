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
  localparam integer SESS_W = `ATK_SESSION_W;
  localparam integer REL_W = 20;  // line distances, saturated
  localparam integer WIDE_W = 24;
  localparam integer REFS = 9;  // expected, start, previous, other lines new and old, own, first
  localparam integer KEY_W = (SEQ_W < 32) ? SEQ_W : 32;
  localparam integer IDX_W = 32;  // index keys, numbers modulo 2^SEQ_W above the session base

  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};

  // how expected moved in a cycle, as atk_seq_decide encodes it
  localparam [2:0] CHG_NONE = 3'd0;
  localparam [2:0] CHG_ADVANCE = 3'd6;

  localparam integer REF_LINE = 3;
  localparam integer REF_OLD = 5;
  localparam integer REF_SELF = 7;

  // FUNCTIONS
  // number difference to index key and back, for any SEQ_W
  function automatic [IDX_W-1:0] index_key;
    input [SEQ_W-1:0] difference;
    integer b;
    begin
      for (b = 0; b < IDX_W; b = b + 1) index_key[b] = (b < SEQ_W) ? difference[b%SEQ_W] : 1'b0;
    end
  endfunction

  function automatic [SEQ_W-1:0] key_number;
    input [IDX_W-1:0] key;
    integer b;
    begin
      for (b = 0; b < SEQ_W; b = b + 1) key_number[b] = (b < IDX_W) ? key[b%IDX_W] : 1'b0;
    end
  endfunction

  // Slot of the reference that measures line other_line from line
  // line_index. The new slot sees a packet start of the same cycle and serves
  // the line distances. The old slot does not, and serves the rebase after a
  // delivery or heartbeat, which the other line made with its older packet.
  // The distance is taken modulo LINES by one conditional subtract, because it never reaches 2 * LINES.
  function automatic integer line_ref;
    input integer line_index;
    input integer other_line;
    input integer old;
    integer distance;
    begin
      distance = other_line + LINES - line_index - 1;
      if (distance >= LINES) distance = distance - LINES;
      if (other_line == line_index) line_ref = REF_SELF;
      else line_ref = ((old != 0) ? REF_OLD : REF_LINE) + distance;
    end
  endfunction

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

  // FEED STATE
  reg [SEQ_W-1:0] expected_reg;
  reg [SEQ_W-1:0] prev_expected_reg;
  reg [SESS_W-1:0] cur_session_reg;
  reg [SESS_W-1:0] prev_session_reg;
  reg prev_valid_reg;
  reg started_reg;
  reg silent_reg;
  reg owner_valid_reg;
  reg [1:0] owner_line_reg;
  reg [2:0] chg1_kind_reg;  // change one cycle back
  reg [1:0] chg1_line_reg;
  reg [CNT_W:0] chg1_offset_reg;
  reg [2:0] chg2_kind_reg;  // change two cycles back
  reg [1:0] chg2_line_reg;
  reg [CNT_W:0] chg2_offset_reg;
  reg signed [REL_W-1:0] chg1_step_reg;
  reg signed [WIDE_W-1:0] pair_step_reg;  // advances one and two cycles back
  reg [SEQ_W-1:0] key_base_reg;  // index keys count from here
  reg fresh_reg;  // expected and the index did not move in the last cycle
  reg signed [IDX_W-1:0] head_ahead_reg;  // head first number minus expected
  reg next_ahead_valid_reg;  // the head came up behind a release or a pass
  reg [2:0] fault1_reg;  // session fault, one and two stages before the decision
  reg [2:0] fault2_reg;
  reg signed [IDX_W-1:0] next_ahead_reg;
  reg [SEQ_W-1:0] head_number_reg;
  reg [IDX_W-1:0] line_key_reg[0:LINES-1];  // the line's first number as an index key
  reg [3*IDX_W-1:0] head_rel_reg;  // head first number minus each line's
  reg [LINES-1:0] head_before_reg;
  reg [`ATK_CNT16_W-1:0] claim_count_reg;
  reg claim_valid_reg;

  // LINE STATE
  reg [SEQ_W-1:0] pkt_first_reg[0:LINES-1];  // loaded at the decision, heartbeat number too
  reg [CNT_W-1:0] pkt_count_reg[0:LINES-1];
  reg [TQ_W-1:0] pkt_tq_reg[0:LINES-1];
  reg [`ATK_CELL_W-1:0] pkt_cell_reg[0:LINES-1];
  reg [LINES-1:0] pkt_open_reg;
  reg [LINES-1:0] pkt_current_reg;
  reg [LINES-1:0] hb_pending_reg;
  reg signed [REL_W-1:0] base_reg[0:LINES-1];  // first number minus expected
  reg signed [REL_W-1:0] dist_reg[0:LINES*LINES-1];  // first number of a line minus another's
  reg [LINES-1:0] held_reg;  // the line's packet takes HELD and DUP verdicts
  reg [LINES-1:0] indexed_reg;  // its entry is still in the index
  reg [LINES-1:0] dropped_reg;  // reorder drop
  reg [CNT_W-1:0] cover_reg[0:LINES-1];  // messages covered by an earlier packet
  reg [2*LINES-1:0] coverer_reg;  // line whose open packet set the cover
  reg [LINES-1:0] coverer_valid_reg;

  // LINE INPUT AND MEASURES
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
      .prev_expected(prev_expected_reg),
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

  reg [EV_W-1:0] in3_data_reg[0:LINES-1];
  reg [SEQ_W-1:0] ms2_seq_reg[0:LINES-1];
  reg signed [REL_W-1:0] pm2_rel_reg[0:LINES*REFS-1];
  reg [SEQ_W-1:0] in3_first[0:LINES-1];
  reg [LINES-1:0] msg3;
  reg [LINES-1:0] pkt3;
  reg [LINES-1:0] end3;
  reg [LINES-1:0] trunc3;
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] in3_first_full;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : unpack_measures
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in3_data_reg[i] = dec_data[i*EV_W+:EV_W];
      ms2_seq_reg[i] = dec_seq[i*SEQ_W+:SEQ_W];
      in3_first_full = in3_data_reg[i][`ATK_EV_SEQ];
      in3_first[i] = in3_first_full[SEQ_W-1:0];
      msg3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_MSG;
      pkt3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      end3[i] = dec_valid[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_END;
      trunc3[i] = in3_data_reg[i][`ATK_EV_TRUNC];
    end
    for (i = 0; i < LINES * REFS; i = i + 1) pm2_rel_reg[i] = dec_rel[i*REL_W+:REL_W];
  end

  // SILENCE OF THE CURRENT SESSION
  reg [`ATK_TS_W-1:0] last_live_reg;
  reg [32:0] elapsed_lo_reg;
  reg [31:0] elapsed_now_hi_reg;
  reg [31:0] elapsed_last_hi_reg;
  // verilator lint_off UNUSEDSIGNAL
  reg [`ATK_TS_W-1:0] elapsed_reg;  // fraction of a nanosecond not compared
  // verilator lint_on UNUSEDSIGNAL
  reg [2:0] holdoff_reg;

  always @(posedge clk) begin
    elapsed_lo_reg <= {1'b0, now_ts[31:0]} - {1'b0, last_live_reg[31:0]};
    elapsed_now_hi_reg <= now_ts[63:32];
    elapsed_last_hi_reg <= last_live_reg[63:32];
    elapsed_reg <= {
      elapsed_now_hi_reg - elapsed_last_hi_reg - {31'd0, elapsed_lo_reg[32]}, elapsed_lo_reg[31:0]
    };
  end

  wire silence_elapsed = elapsed_reg[63:48] != 16'd0 || elapsed_reg[47:16] >= silence_to;
  // DECISION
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
  wire [SEQ_W-1:0] prev_expected_next;
  wire [SESS_W-1:0] cur_session_next;
  wire [SESS_W-1:0] prev_session_next;
  wire prev_valid_next;
  wire started_next;
  wire silent_next;
  wire owner_valid_next;
  wire [1:0] owner_line_next;
  wire [LINES-1:0] pkt_open_next;
  wire [LINES-1:0] pkt_current_next;
  wire [LINES-1:0] hb_pending_next;
  wire [LINES-1:0] held_next;
  wire [LINES-1:0] indexed_next;
  wire [LINES-1:0] dropped_next;
  wire [LINES*REL_W-1:0] base_next;
  wire [LINES*CNT_W-1:0] cover_next;
  wire [2*LINES-1:0] coverer_next;
  wire [LINES-1:0] coverer_valid_next;
  wire [SEQ_W-1:0] key_base_next;
  wire [2:0] chg_kind;
  wire [1:0] chg_line;
  wire [CNT_W:0] chg_offset;
  wire signed [REL_W-1:0] chg_step;
  wire session_change;
  wire [1:0] session_total;
  wire [1:0] stale_total;
  wire refresh;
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
  wire [3*IDX_W-1:0] start_keys;
  wire [2:0] past_held;
  wire [2:0] ins_valid;
  wire [3*IDX_W-1:0] ins_key;
  wire [3*CNT_W-1:0] ins_count;
  wire [3*`ATK_CELL_W-1:0] ins_cell;
  wire [3*TQ_W-1:0] ins_tq;
  wire [2:0] idx_end;
  wire [3*CNT_W-1:0] idx_end_count;

  // hole timer
  wire timer_immediate;
  wire hole_open;
  wire signed [REL_W-1:0] hole_dist;
  wire lost_fire;
  wire [SEQ_W-1:0] lost_mark;
  wire signed [REL_W-1:0] lost_dist;

  // held index and release
  reg [2:0] query_valid;
  reg [LINES*IDX_W-1:0] query_first;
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
  wire signed [IDX_W-1:0] head_ahead = next_ahead_valid_reg ? next_ahead_reg : head_ahead_reg;
  wire head_live = head_valid && head_old == flush;  // the head's keys count from key_base_reg
  wire [1:0] held_total;
  wire force_loss;
  wire [2:0] force_reason;

  reg [LINES*SEQ_W-1:0] line_first;
  reg [LINES*CNT_W-1:0] line_count;
  reg [LINES*REL_W-1:0] line_base;
  reg [LINES*LINES*REL_W-1:0] line_dist;
  reg [LINES*CNT_W-1:0] line_cover;
  reg [LINES*IDX_W-1:0] line_keys;
  reg [LINES*`ATK_CELL_W-1:0] line_cells;
  reg [LINES*TQ_W-1:0] line_times;

  always @(*) begin : pack_lines
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      line_first[i*SEQ_W+:SEQ_W] = pkt_first_reg[i];
      line_count[i*CNT_W+:CNT_W] = pkt_count_reg[i];
      line_base[i*REL_W+:REL_W] = base_reg[i];
      line_cover[i*CNT_W+:CNT_W] = cover_reg[i];
      line_keys[i*IDX_W+:IDX_W] = line_key_reg[i];
      line_cells[i*`ATK_CELL_W+:`ATK_CELL_W] = pkt_cell_reg[i];
      line_times[i*TQ_W+:TQ_W] = pkt_tq_reg[i];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) line_dist[i*REL_W+:REL_W] = dist_reg[i];
  end

  atk_seq_decide #(
      .SEQ_W (SEQ_W),
      .REFS  (REFS),
      .REL_W (REL_W),
      .WIDE_W(WIDE_W),
      .IDX_W (IDX_W)
  ) u_decide (
      .feed_enable       (feed_enable),
      .reorder_on        (reorder_on),
      .start_seq         (start_seq),
      .silence_due       (holdoff_reg == 3'd0 && silence_elapsed),
      .expected          (expected_reg),
      .prev_expected     (prev_expected_reg),
      .cur_session       (cur_session_reg),
      .prev_session      (prev_session_reg),
      .prev_valid        (prev_valid_reg),
      .started           (started_reg),
      .silent            (silent_reg),
      .owner_valid       (owner_valid_reg),
      .owner_line        (owner_line_reg),
      .chg1_kind         (chg1_kind_reg),
      .chg1_line         (chg1_line_reg),
      .chg1_offset       (chg1_offset_reg),
      .chg1_step         (chg1_step_reg),
      .chg2_kind         (chg2_kind_reg),
      .chg2_line         (chg2_line_reg),
      .chg2_offset       (chg2_offset_reg),
      .pair_step         (pair_step_reg),
      .key_base          (key_base_reg),
      .head_ahead        (head_ahead),
      .head_valid        (head_valid),
      .head_old          (head_old),
      .head_count        (head_count),
      .head_line         (head_line),
      .head_arriving     (head_arriving),
      .index_used        (index_used),
      .window            (window),
      .claim_valid       (claim_valid_reg),
      .claim_count       (claim_count_reg),
      .head_rel          (head_rel_reg),
      .head_before       (head_before_reg),
      .pkt_open          (pkt_open_reg),
      .pkt_current       (pkt_current_reg),
      .hb_pending        (hb_pending_reg),
      .held              (held_reg),
      .indexed           (indexed_reg),
      .dropped           (dropped_reg),
      .line_first        (line_first),
      .line_count        (line_count),
      .line_base         (line_base),
      .line_dist         (line_dist),
      .line_cover        (line_cover),
      .coverer           (coverer_reg),
      .line_keys         (line_keys),
      .line_cells        (line_cells),
      .line_times        (line_times),
      .coverer_valid     (coverer_valid_reg),
      .early_pkt         (early_pkt),
      .near_pkt          (near_pkt),
      .dec_valid         (dec_valid),
      .dec_data          (dec_data),
      .dec_rel           (dec_rel),
      .dec_seq_next      (dec_seq_next),
      .msg3              (msg3),
      .pkt3              (pkt3),
      .end3              (end3),
      .fault             (fault2_reg),
      .cover_hit         (cover_hit),
      .cover_extent      (cover_extent),
      .timer_immediate   (timer_immediate),
      .hole_open         (hole_open),
      .hole_dist         (hole_dist),
      .lost_fire         (lost_fire),
      .lost_mark         (lost_mark),
      .lost_dist         (lost_dist),
      .release_take      (release_take),
      .release_step      (release_step),
      .release_unindex   (release_unindex),
      .idx_pop           (idx_pop),
      .flush             (flush),
      .flush_ready       (flush_ready),
      .flush_prev        (flush_prev),
      .flush_expected    (flush_expected),
      .flush_start       (flush_start),
      .flush_takeback    (flush_takeback),
      .flush_target      (flush_target),
      .flush_end         (flush_end),
      .restart           (restart),
      .admit             (admit),
      .drop_mark         (drop_mark),
      .final_verdicts    (final_verdicts),
      .win_valid         (win_valid),
      .win_line          (win_line),
      .win_index         (win_index),
      .win_dist          (win_dist),
      .win_hole          (win_hole),
      .owner_open        (owner_open),
      .live_at_expected  (live_at_expected),
      .held_span         (held_span),
      .look_valid        (look_valid),
      .look_line         (look_line),
      .held_write        (held_write),
      .held_write_line   (held_write_line),
      .expected_next     (expected_next),
      .prev_expected_next(prev_expected_next),
      .cur_session_next  (cur_session_next),
      .prev_session_next (prev_session_next),
      .prev_valid_next   (prev_valid_next),
      .started_next      (started_next),
      .silent_next       (silent_next),
      .owner_valid_next  (owner_valid_next),
      .owner_line_next   (owner_line_next),
      .pkt_open_next     (pkt_open_next),
      .pkt_current_next  (pkt_current_next),
      .hb_pending_next   (hb_pending_next),
      .held_next         (held_next),
      .indexed_next      (indexed_next),
      .dropped_next      (dropped_next),
      .line_base_next    (base_next),
      .line_cover_next   (cover_next),
      .coverer_next      (coverer_next),
      .coverer_valid_next(coverer_valid_next),
      .key_base_next     (key_base_next),
      .chg_kind          (chg_kind),
      .chg_line          (chg_line),
      .chg_offset        (chg_offset),
      .chg_step          (chg_step),
      .session_change    (session_change),
      .session_total     (session_total),
      .stale_total       (stale_total),
      .refresh           (refresh),
      .lost_take         (lost_take),
      .hb_win_valid      (hb_win_valid),
      .hb_win_line       (hb_win_line),
      .quiet             (quiet),
      .hold_request      (hold_request),
      .hold_base         (hold_base),
      .refused           (refused),
      .start_keys        (start_keys),
      .past_held         (past_held),
      .ins_valid         (ins_valid),
      .ins_key           (ins_key),
      .ins_count         (ins_count),
      .ins_cell          (ins_cell),
      .ins_tq            (ins_tq),
      .idx_end           (idx_end),
      .idx_end_count     (idx_end_count)
  );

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
      .ahead_known    (fresh_reg || next_ahead_valid_reg),
      .expected_key   (index_key(expected_reg - key_base_reg)),
      .quiet          (quiet),
      .owner_open     (owner_open),
      .owner_line     (owner_line_reg),
      .end3           (end3),
      .line_room      (line_room),
      .line_ticketed  (line_ticketed),
      .hold_request   (hold_request),
      .start_keys     (start_keys),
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

  // STATE UPDATE
  always @(posedge clk) begin : state_update
    integer i, j;
    if (rst) begin
      expected_reg <= {SEQ_W{1'b0}};
      prev_expected_reg <= {SEQ_W{1'b0}};
      cur_session_reg <= {SESS_W{1'b0}};
      prev_session_reg <= {SESS_W{1'b0}};
      prev_valid_reg <= 1'b0;
      started_reg <= 1'b0;
      silent_reg <= 1'b0;
      owner_valid_reg <= 1'b0;
      owner_line_reg <= 2'd0;
      chg1_kind_reg <= CHG_NONE;
      chg1_line_reg <= 2'd0;
      chg1_offset_reg <= {(CNT_W + 1) {1'b0}};
      chg2_kind_reg <= CHG_NONE;
      chg2_line_reg <= 2'd0;
      chg2_offset_reg <= {(CNT_W + 1) {1'b0}};
      chg1_step_reg <= {REL_W{1'b0}};
      pair_step_reg <= {WIDE_W{1'b0}};
      next_ahead_valid_reg <= 1'b0;
      key_base_reg <= {SEQ_W{1'b0}};
      fresh_reg <= 1'b0;
      last_live_reg <= {`ATK_TS_W{1'b0}};
      holdoff_reg <= 3'd0;
      pkt_open_reg <= {LINES{1'b0}};
      pkt_current_reg <= {LINES{1'b0}};
      hb_pending_reg <= {LINES{1'b0}};
      held_reg <= {LINES{1'b0}};
      indexed_reg <= {LINES{1'b0}};
      dropped_reg <= {LINES{1'b0}};
      coverer_reg <= {(2 * LINES) {1'b0}};
      coverer_valid_reg <= {LINES{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        base_reg[i]  <= {REL_W{1'b0}};
        cover_reg[i] <= {CNT_W{1'b0}};
      end
      for (i = 0; i < LINES * LINES; i = i + 1) dist_reg[i] <= {REL_W{1'b0}};
    end else begin
      key_base_reg <= key_base_next;
      fresh_reg <= chg_kind == CHG_NONE && !index_moved && !idx_pop && ins_valid == 3'b000 &&
          idx_end == 3'b000 && !session_change;
      expected_reg <= expected_next;
      prev_expected_reg <= prev_expected_next;
      cur_session_reg <= cur_session_next;
      prev_session_reg <= prev_session_next;
      prev_valid_reg <= prev_valid_next;
      started_reg <= started_next;
      silent_reg <= silent_next;
      owner_valid_reg <= owner_valid_next;
      owner_line_reg <= owner_line_next;
      chg1_kind_reg <= chg_kind;
      chg1_line_reg <= chg_line;
      chg1_offset_reg <= chg_offset;
      chg2_kind_reg <= chg1_kind_reg;
      chg2_line_reg <= chg1_line_reg;
      chg2_offset_reg <= chg1_offset_reg;
      chg1_step_reg <= chg_step;
      pair_step_reg <= {{(WIDE_W - REL_W) {chg_step[REL_W-1]}}, chg_step} +
          {{(WIDE_W - REL_W) {chg1_step_reg[REL_W-1]}}, chg1_step_reg};
      next_ahead_valid_reg <= look_ahead && !session_change;
      if (refresh) begin
        last_live_reg <= now_ts;
        holdoff_reg   <= 3'd4;
      end else if (holdoff_reg != 3'd0) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
      pkt_open_reg <= pkt_open_next;
      pkt_current_reg <= pkt_current_next;
      hb_pending_reg <= hb_pending_next;
      held_reg <= held_next;
      indexed_reg <= indexed_next;
      dropped_reg <= dropped_next;
      coverer_reg <= coverer_next;
      coverer_valid_reg <= coverer_valid_next;
      for (i = 0; i < LINES; i = i + 1) begin
        base_reg[i]  <= base_next[i*REL_W+:REL_W];
        cover_reg[i] <= cover_next[i*CNT_W+:CNT_W];
      end
      // line distances follow the packet that reaches the decision
      for (i = 0; i < LINES; i = i + 1) begin
        if (pkt3[i]) begin
          for (j = 0; j < LINES; j = j + 1) begin
            if (j != i) begin
              dist_reg[i*LINES+j] <= pm2_rel_reg[i*REFS+line_ref(i, j, 0)];
              dist_reg[j*LINES+i] <= -pm2_rel_reg[i*REFS+line_ref(i, j, 0)];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : packet_fields
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (pkt3[i]) begin
        pkt_first_reg[i] <= in3_first[i];
        pkt_count_reg[i] <= in3_data_reg[i][`ATK_EV_COUNT];
        pkt_tq_reg[i] <= in3_data_reg[i][`ATK_EV_TQ];
        pkt_cell_reg[i] <= in3_data_reg[i][`ATK_EV_CELL];
      end
    end
  end

  // HELD INDEX
  // The head's distance to expected and its full number are registered from
  // the state of the cycle, and used only after a cycle in which neither moved.
  always @(posedge clk) begin : head_distance
    head_ahead_reg  <= head_key - index_key(expected_reg - key_base_reg);
    next_ahead_reg  <= look_ahead_dist;
    head_number_reg <= key_base_reg + key_number(head_key);
  end

  // The head's first number is kept relative to each line's packet, which
  // holds while an owner delivers, so the owner finds the head's range by
  // message index. The terms are a cycle late after the head changes.
  reg [LINES*TQ_W-1:0] head_started;  // head packet time minus the line's, modulo 2^40

  always @(*) begin : head_age
    integer i;
    for (i = 0; i < LINES; i = i + 1) head_started[i*TQ_W+:TQ_W] = head_tq - pkt_tq_reg[i];
  end

  always @(posedge clk) begin : head_relative
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (pkt3[i]) line_key_reg[i] <= start_keys[i*IDX_W+:IDX_W];
      head_rel_reg[i*IDX_W+:IDX_W] <= head_key - line_key_reg[i];
      head_before_reg[i] <= head_started[i*TQ_W+TQ_W-1] || head_started[i*TQ_W+:TQ_W] == {TQ_W{1'b0}};
    end
    claim_count_reg <= head_count;
    if (rst) claim_valid_reg <= 1'b0;
    else claim_valid_reg <= reorder_on && head_valid && head_old == flush;
  end

  // COVERAGE QUERY
  // Every line with a packet two stages before the decision asks the index,
  // so the answers come with the decisions. The index takes the session base
  // off the number itself.
  always @(*) begin : query_numbers
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      query_valid[i] = early_pkt[i];
      query_first[i*IDX_W+:IDX_W] = index_key(early_seq[i*SEQ_W+:SEQ_W]);
    end
  end

  // SESSION FAULT
  // A packet whose first number is 2^31 or more above expected is dropped as
  // stale. It is measured against expected at the first stage, two cycles
  // before the decision, which moves expected by far less than 2^31.
  function automatic far_ahead;
    input [SEQ_W-1:0] ahead;
    integer b;
    begin
      far_ahead = 1'b0;
      for (b = 31; b < SEQ_W - 1; b = b + 1) if (ahead[b%SEQ_W]) far_ahead = 1'b1;
      if (ahead[SEQ_W-1]) far_ahead = 1'b0;
    end
  endfunction

  always @(posedge clk) begin : session_fault
    integer i;
    if (rst) begin
      fault1_reg <= 3'b000;
      fault2_reg <= 3'b000;
    end else begin
      for (i = 0; i < LINES; i = i + 1)
      fault1_reg[i] <= early_pkt[i] && far_ahead(early_seq[i*SEQ_W+:SEQ_W] - expected_reg);
      fault2_reg <= fault1_reg;
    end
  end

  atk_seq_index #(
      .DEPTH   (64),
      .KEY_W   (IDX_W),
      .NUMBER_W(KEY_W)
  ) u_index (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .age          (session_change),
      .ins_valid    (ins_valid),
      .ins_key      (ins_key),
      .ins_count    (ins_count),
      .ins_cell     (ins_cell),
      .ins_tq       (ins_tq),
      .end_valid    (idx_end),
      .end_count    (idx_end_count),
      .end_trunc    ({trunc3[2], trunc3[1], trunc3[0]}),
      .pop          (idx_pop),
      .query_valid  (query_valid),
      .query_first  (query_first),
      .key_base     (index_key(key_base_reg)),
      .cover_hit    (cover_hit),
      .cover_extent (cover_extent),
      .head_valid   (head_valid),
      .head_old     (head_old),
      .head_key     (head_key),
      .head_count   (head_count),
      .head_cell    (head_cell),
      .head_tq      (head_tq),
      .head_line    (head_line),
      .head_arriving(head_arriving),
      .head_trunc   (head_trunc),
      .next_valid   (next_valid),
      .next_old     (next_old),
      .next_key     (next_key),
      .stage_empty  (stage_empty),
      .moved        (index_moved),
      .used         (index_used)
  );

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
      .pkt_end(end3 & ~indexed_reg),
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
      drop_verdict[i] = reorder_on && msg3[i] && pkt_current_reg[i] &&
          final_verdicts[i*2+:2] == `ATK_VD_DROP;
      drop_first[i*SEQ_W+:SEQ_W] = ms2_seq_reg[i];
      drop_count[i*CNT_W+:CNT_W] = pkt_count_reg[i] - index;
      drop_tq[i*TQ_W+:TQ_W] = pkt_tq_reg[i];
    end
  end
  wire signed [REL_W-1:0] held_dist = (head_ahead > $signed(
      {{(IDX_W - REL_W + 1) {1'b0}}, REL_MAX[REL_W-2:0]}
  )) ? REL_MAX : head_ahead[REL_W-1:0];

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
      .win_tq(pkt_tq_reg[win_line]),
      .hb_valid(hb_win_valid),
      .hb_line(hb_win_line),
      .hb_dist(base_reg[hb_win_line]),
      .hb_number(pkt_first_reg[hb_win_line]),
      .hb_tq(pkt_tq_reg[hb_win_line]),
      .held_valid(reorder_on && head_live && head_ahead > 0),
      .held_dist(held_dist),
      .held_number(head_number_reg),
      .held_line(head_line),
      .held_tq(head_tq),
      .ins_valid(ins_valid),
      .ins_key(ins_key),
      .ins_tq(ins_tq),
      .expected_key(index_key(expected_reg - key_base_reg)),
      .hold(reorder_on && (!fresh_reg || chg1_kind_reg == CHG_ADVANCE || chg2_kind_reg == CHG_ADVANCE)),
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
      .look_key  (pkt_first_reg[look_line][KEY_W-1:0]),
      .look_tq   (pkt_tq_reg[look_line]),
      .look_b    (look_line[0]),
      .write     (hist_write),
      .write_key (pkt_first_reg[hist_line][KEY_W-1:0]),
      .write_tq  (pkt_tq_reg[hist_line]),
      .write_b   (hist_line[0]),
      .clear     (session_change),
      .m_sk_valid(m_sk_valid),
      .m_sk_data (m_sk_data)
  );

  // VERDICTS AND COUNTERS
  atk_seq_counters #(
      .REL_W(REL_W)
  ) u_counters (
      .clk(clk),
      .rst(rst),
      .msg(msg3),
      .pkt(pkt3),
      .current(pkt_current_reg),
      .verdict(final_verdicts),
      .stale_total(stale_total),
      .session_total(session_total),
      .held_total(held_total + {1'b0, past_held[0]} + {1'b0, past_held[1]} + {1'b0, past_held[2]}),
      .gap(cnt_gap),
      .lost(cnt_lost),
      .reorder_on(reorder_on),
      .late_at_end(late_recovery),
      .recovery_open(pkt_open_reg[`ATK_LINE_R]),
      .recovery_base(base_reg[`ATK_LINE_R]),
      .recovery_count(pkt_count_reg[`ATK_LINE_R]),
      .skew(skew_hit),
      .m_vd_valid(m_vd_valid),
      .m_vd_data(m_vd_data),
      .cnt_feed(cnt_feed)
  );

endmodule
