// Message verdicts and next feed and line state of one sequencer cycle.
`include "atk_defs.vh"

module atk_seq_decide #(
    parameter integer SEQ_W  = 64,
    parameter integer REFS   = 9,
    parameter integer REL_W  = 20,
    parameter integer WIDE_W = 24,
    parameter integer IDX_W  = 32
) (
    input wire feed_enable,
    input wire reorder_on,
    input wire [SEQ_W-1:0] start_seq,
    input wire silence_due,
    input wire [SEQ_W-1:0] expected,
    input wire [SEQ_W-1:0] prev_expected,
    input wire [`ATK_SESSION_W-1:0] cur_session,
    input wire [`ATK_SESSION_W-1:0] prev_session,
    input wire prev_valid,
    input wire started,
    input wire silent,
    input wire owner_valid,
    input wire [1:0] owner_line,
    input wire [2:0] chg1_kind,
    input wire [1:0] chg1_line,
    input wire [`ATK_CNT16_W:0] chg1_offset,
    input wire signed [REL_W-1:0] chg1_step,
    input wire [2:0] chg2_kind,
    input wire [1:0] chg2_line,
    input wire [`ATK_CNT16_W:0] chg2_offset,
    input wire signed [WIDE_W-1:0] pair_step,  // advances one and two cycles back
    input wire [SEQ_W-1:0] key_base,
    input wire signed [IDX_W-1:0] head_ahead,  // head first number minus expected
    input wire head_valid,
    input wire head_old,
    input wire [`ATK_CNT16_W-1:0] head_count,
    input wire [1:0] head_line,
    input wire head_arriving,
    input wire [6:0] index_used,
    input wire [6:0] window,
    input wire claim_valid,  // a held head of the session claims its range
    input wire [`ATK_CNT16_W-1:0] claim_count,
    input wire [3*IDX_W-1:0] head_rel,  // head first number minus each line's first number
    input wire [2:0] head_before,  // the head started before the line's packet
    // line state
    input wire [2:0] pkt_open,
    input wire [2:0] pkt_current,
    input wire [2:0] hb_pending,
    input wire [2:0] held,
    input wire [2:0] indexed,
    input wire [2:0] dropped,
    input wire [3*SEQ_W-1:0] line_first,
    input wire [3*`ATK_CNT16_W-1:0] line_count,
    input wire [3*REL_W-1:0] line_base,
    input wire [9*REL_W-1:0] line_dist,
    input wire [3*`ATK_CNT16_W-1:0] line_cover,
    input wire [3*IDX_W-1:0] line_keys,  // first numbers as index keys
    input wire [3*`ATK_CELL_W-1:0] line_cells,
    input wire [3*`ATK_TQ_W-1:0] line_times,
    input wire [5:0] coverer,  // line whose open packet set the cover
    input wire [2:0] coverer_valid,
    // events and measures
    input wire [2:0] early_pkt,
    input wire [2:0] near_pkt,
    input wire [2:0] dec_valid,
    input wire [3*`ATK_EV_W-1:0] dec_data,
    input wire [3*REFS*REL_W-1:0] dec_rel,
    input wire [3*SEQ_W-1:0] dec_seq_next,
    input wire [2:0] msg3,
    input wire [2:0] pkt3,
    input wire [2:0] end3,
    input wire [2:0] fault,  // first number 2^31 or more above expected
    // coverage answer of each line's query
    input wire [2:0] cover_hit,
    input wire [3*`ATK_CNT16_W-1:0] cover_extent,
    // hole timer
    input wire timer_immediate,
    input wire hole_open,
    input wire signed [REL_W-1:0] hole_dist,
    input wire lost_fire,
    input wire [SEQ_W-1:0] lost_mark,
    input wire signed [REL_W-1:0] lost_dist,
    // release step and window
    input wire release_take,
    input wire [`ATK_CNT16_W:0] release_step,
    input wire release_unindex,
    input wire idx_pop,
    // session flush
    input wire flush,
    input wire flush_ready,
    input wire flush_prev,
    input wire [SEQ_W-1:0] flush_expected,
    output reg flush_start,
    output reg flush_takeback,
    output reg [SEQ_W-1:0] flush_target,
    output reg flush_end,
    output reg restart,  // expected switches to a new session
    input wire [2:0] admit,
    input wire [2:0] drop_mark,
    // verdicts
    output wire [5:0] final_verdicts,
    output wire win_valid,
    output wire [1:0] win_line,
    output wire [`ATK_CNT16_W-1:0] win_index,
    output wire signed [WIDE_W-1:0] win_dist,
    output wire win_hole,
    output wire owner_open,
    output wire live_at_expected,
    output wire [REL_W-1:0] held_span,
    output wire look_valid,
    output wire [1:0] look_line,
    output wire held_write,
    output wire [1:0] held_write_line,
    // next state
    output reg [SEQ_W-1:0] expected_next,
    output reg [SEQ_W-1:0] prev_expected_next,
    output reg [`ATK_SESSION_W-1:0] cur_session_next,
    output reg [`ATK_SESSION_W-1:0] prev_session_next,
    output reg prev_valid_next,
    output reg started_next,
    output reg silent_next,
    output reg owner_valid_next,
    output reg [1:0] owner_line_next,
    output reg [2:0] pkt_open_next,
    output reg [2:0] pkt_current_next,
    output reg [2:0] hb_pending_next,
    output wire [2:0] held_next,
    output wire [2:0] indexed_next,
    output wire [2:0] dropped_next,
    output reg [3*REL_W-1:0] line_base_next,
    output wire [3*`ATK_CNT16_W-1:0] line_cover_next,
    output wire [5:0] coverer_next,
    output wire [2:0] coverer_valid_next,
    output reg [SEQ_W-1:0] key_base_next,
    output reg [2:0] chg_kind,
    output reg [1:0] chg_line,
    output reg [`ATK_CNT16_W:0] chg_offset,
    output reg signed [REL_W-1:0] chg_step,
    output reg session_change,
    output reg [1:0] session_total,
    output reg [1:0] stale_total,
    output reg refresh,
    output wire lost_take,
    output reg hb_win_valid,
    output reg [1:0] hb_win_line,
    output wire quiet,  // expected stays put before the release step
    output reg [2:0] hold_request,
    output reg [3*REL_W-1:0] hold_base,
    output reg [2:0] refused,
    output reg [3*IDX_W-1:0] start_keys,
    output wire [2:0] past_held,  // a live copy held from its message past E's carrier
    // index updates
    output wire [2:0] ins_valid,
    output wire [3*IDX_W-1:0] ins_key,
    output wire [3*`ATK_CNT16_W-1:0] ins_count,
    output wire [3*`ATK_CELL_W-1:0] ins_cell,
    output wire [3*`ATK_TQ_W-1:0] ins_tq,
    output reg [2:0] idx_end,
    output reg [3*`ATK_CNT16_W-1:0] idx_end_count
);

  // PARAMETERS
  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer SESS_W = `ATK_SESSION_W;

  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};
  localparam signed [REL_W-1:0] REL_MIN = -REL_MAX;
  localparam signed [WIDE_W-1:0] WIDE_MAX = {{(WIDE_W - REL_W) {1'b0}}, REL_MAX};
  localparam signed [WIDE_W-1:0] WIDE_MIN = {{(WIDE_W - REL_W) {1'b1}}, REL_MIN};

  // how expected moved in a cycle, shared with atk_sequencer
  localparam [2:0] CHG_NONE = 3'd0;
  localparam [2:0] CHG_DELIVER = 3'd1;
  localparam [2:0] CHG_HEARTBEAT = 3'd2;
  localparam [2:0] CHG_START = 3'd3;
  localparam [2:0] CHG_PREV = 3'd4;
  localparam [2:0] CHG_FIRST = 3'd5;
  localparam [2:0] CHG_ADVANCE = 3'd6;

  localparam integer REF_EXPECTED = 0;
  localparam integer REF_START = 1;
  localparam integer REF_PREV = 2;
  localparam integer REF_LINE = 3;
  localparam integer REF_OLD = 5;
  localparam integer REF_SELF = 7;
  localparam integer REF_FIRST = 8;

  // FUNCTIONS
  function automatic signed [REL_W-1:0] clamp_wide;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > WIDE_MAX) clamp_wide = REL_MAX;
      else if (value < WIDE_MIN) clamp_wide = REL_MIN;
      else clamp_wide = value[REL_W-1:0];
    end
  endfunction

  `include "atk_seq_widen.vh"
  `include "atk_seq_key.vh"

  function automatic [SEQ_W-1:0] step_number;
    input [CNT_W:0] step;
    integer b;
    begin
      for (b = 0; b < SEQ_W; b = b + 1) step_number[b] = (b <= CNT_W) ? step[b%(CNT_W+1)] : 1'b0;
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

  // LINE STATE AND MEASURES
  reg [SEQ_W-1:0] pkt_first[0:LINES-1];
  reg [CNT_W-1:0] pkt_count[0:LINES-1];
  reg signed [REL_W-1:0] base[0:LINES-1];
  reg signed [REL_W-1:0] line_distance[0:LINES*LINES-1];
  reg [EV_W-1:0] in3_data[0:LINES-1];
  reg [SEQ_W-1:0] in3_first[0:LINES-1];
  reg [SEQ_W-1:0] ms2_next[0:LINES-1];
  reg signed [REL_W-1:0] pm2_rel[0:LINES*REFS-1];
  reg [CNT_W-1:0] index3[0:LINES-1];
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] in3_first_full;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : unpack
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      pkt_first[i] = line_first[i*SEQ_W+:SEQ_W];
      pkt_count[i] = line_count[i*CNT_W+:CNT_W];
      base[i] = line_base[i*REL_W+:REL_W];
      in3_data[i] = dec_data[i*EV_W+:EV_W];
      in3_first_full = in3_data[i][`ATK_EV_SEQ];
      in3_first[i] = in3_first_full[SEQ_W-1:0];
      ms2_next[i] = dec_seq_next[i*SEQ_W+:SEQ_W];
      index3[i] = in3_data[i][`ATK_EV_INDEX];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) line_distance[i] = line_dist[i*REL_W+:REL_W];
    for (i = 0; i < LINES * REFS; i = i + 1) pm2_rel[i] = dec_rel[i*REL_W+:REL_W];
  end

  // base of a packet under measure after one change of expected
  function automatic signed [REL_W-1:0] rebase;
    input integer line_index;
    input [2:0] kind;
    input [1:0] from_line;
    input [CNT_W:0] offset;
    reg signed [REL_W-1:0] fresh;
    begin
      fresh = pm2_rel[line_index*REFS+line_ref(line_index, {30'd0, from_line}, 1)];
      case (kind)
        CHG_DELIVER: rebase = clamp_wide(widen(fresh) - widen_count(offset));
        CHG_HEARTBEAT: rebase = fresh;
        CHG_FIRST: rebase = pm2_rel[line_index*REFS+REF_FIRST];
        CHG_START: rebase = pm2_rel[line_index*REFS+REF_START];
        CHG_PREV: rebase = pm2_rel[line_index*REFS+REF_PREV];
        default: rebase = pm2_rel[line_index*REFS+REF_EXPECTED];
      endcase
    end
  endfunction

  // line distances as a packet start of the cycle sees them
  reg [LINES*LINES*REL_W-1:0] start_gap;

  always @(*) begin : start_gaps
    integer i, j;
    for (i = 0; i < LINES; i = i + 1)
    for (j = 0; j < LINES; j = j + 1)
    start_gap[(i*LINES+j)*REL_W+:REL_W] = pm2_rel[i*REFS+line_ref(i, j, 0)];
  end

  // MESSAGE VERDICTS
  wire [5:0] verdict_bits;
  wire [LINES*WIDE_W-1:0] seq_dist_bits;
  reg [2:0] verdict_current;
  reg [LINES*CNT_W-1:0] index_bits;
  wire [2:0] past;
  wire [2:0] claim;
  wire [2:0] entry_carried;

  // The inputs of the verdicts come from a block of their own, so no block
  // reads a signal that it feeds through the verdicts unit.
  always @(*) begin : verdict_terms
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      index_bits[i*CNT_W+:CNT_W] = index3[i];
      verdict_current[i] = pkt_current[i] && !held[i] && !dropped[i];
    end
  end

  atk_seq_verdicts #(
      .REL_W (REL_W),
      .WIDE_W(WIDE_W)
  ) u_verdicts (
      .msg             (msg3),
      .index           (index_bits),
      .base            (line_base),
      .distance        (line_dist),
      .current         (verdict_current),
      .open            (pkt_open),
      .count           (line_count),
      .owner_valid     (owner_valid),
      .owner_line      (owner_line),
      .held_span       (held_span),
      .claim           (claim),
      .carried         (entry_carried),
      .verdict         (verdict_bits),
      .win_valid       (win_valid),
      .win_line        (win_line),
      .owner_open      (owner_open),
      .live_at_expected(live_at_expected),
      .past            (past),
      .seq_dist        (seq_dist_bits)
  );

  assign win_index = index3[win_line];
  assign win_dist  = seq_dist_bits[{30'd0, win_line}*WIDE_W+:WIDE_W];

  // HEARTBEAT PICK
  // Without a winner the first pending heartbeat above expected and above an
  // open hole moves expected, unless the owner is still arriving.
  reg [2:0] hb_passed;
  reg hb_at_once;

  always @(*) begin : heartbeat_pick
    integer i;
    reg hb_stop;
    hb_stop = 1'b0;
    hb_passed = 3'b000;
    hb_win_valid = 1'b0;
    hb_win_line = 2'd0;
    if (!win_valid) begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (hb_pending[i] && !hb_stop) begin
          if (base[i] <= 0 || (hole_open && base[i] <= hole_dist)) begin
            hb_passed[i] = 1'b1;
          end else if (!owner_open) begin
            hb_stop = 1'b1;
            hb_win_valid = 1'b1;
            hb_win_line = i[1:0];
          end
        end
      end
    end
    // A heartbeat too far above expected for the distance registers is
    // declared at once even with a timeout set, because its hole could not
    // be tracked.
    hb_at_once = hb_win_valid && (timer_immediate || base[hb_win_line] == REL_MAX);
  end

  assign win_hole = win_valid && win_dist > 0;
  assign lost_take = !win_valid && (hb_at_once || !hb_win_valid && lost_fire);
  assign quiet = !win_valid && !hb_at_once && (hb_win_valid || !lost_fire);

  // DECISION
  reg signed [REL_W-1:0] base_next[0:LINES-1];
  reg [2:0] held_start;
  reg [2:0] indexed_start;
  reg [2:0] dropped_start;
  reg [2:0] change_at;  // line whose packet changed the session
  reg [LINES*LINES-1:0] open_seen;  // earlier line open when a line asked to hold
  reg [2:0] cover_skip;  // window full and the packet carried at its first number
  reg flush_cycle;  // packet starts of the cycle belong to a flush

  always @(*) begin : decide
    integer i, j;
    reg takeback;
    reg [SESS_W-1:0] session;
    // verilator lint_off UNUSEDSIGNAL
    reg [63:0] first_full;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [REL_W-1:0] rebased;
    reg signed [WIDE_W-1:0] prior_step;
    reg signed [7:0] room_left;
    reg carried;
    reg other_open;
    reg [CNT_W-1:0] other_count;
    reg signed [REL_W-1:0] line_gap;
    reg flush_hold;
    reg flush_class;

    takeback = 1'b0;
    flush_hold = flush;
    flush_class = 1'b0;
    session = {SESS_W{1'b0}};
    first_full = 64'd0;
    rebased = {REL_W{1'b0}};
    prior_step = {WIDE_W{1'b0}};
    flush_start = 1'b0;
    flush_takeback = 1'b0;
    flush_target = start_seq;
    flush_end = 1'b0;
    restart = 1'b0;

    expected_next = expected;
    prev_expected_next = prev_expected;
    cur_session_next = cur_session;
    prev_session_next = prev_session;
    prev_valid_next = prev_valid;
    started_next = started;
    silent_next = silent;
    owner_valid_next = owner_valid;
    owner_line_next = owner_line;
    chg_kind = CHG_NONE;
    chg_line = 2'd0;
    chg_offset = {(CNT_W + 1) {1'b0}};
    chg_step = {REL_W{1'b0}};
    session_change = 1'b0;
    session_total = 2'd0;
    stale_total = 2'd0;
    refresh = 1'b0;
    key_base_next = key_base;
    hold_request = 3'b000;
    hold_base = {(3 * REL_W) {1'b0}};
    refused = 3'b000;
    start_keys = {(3 * IDX_W) {1'b0}};
    change_at = 3'b000;
    cover_skip = 3'b000;
    carried = 1'b0;
    other_open = 1'b0;
    other_count = {CNT_W{1'b0}};
    line_gap = {REL_W{1'b0}};
    room_left = $signed({1'b0, window}) - $signed({1'b0, index_used});
    open_seen = {(LINES * LINES) {1'b0}};
    idx_end = 3'b000;
    idx_end_count = {(3 * CNT_W) {1'b0}};
    pkt_open_next = pkt_open;
    pkt_current_next = pkt_current;
    hb_pending_next = hb_pending;
    held_start = held;
    indexed_start = indexed;
    dropped_start = dropped;
    for (i = 0; i < LINES; i = i + 1) begin
      base_next[i] = base[i];
    end

    // expected moves with the winner, or in a quiet cycle with a heartbeat or the hole timer
    if (win_valid) begin
      expected_next = ms2_next[win_line];
      owner_valid_next = 1'b1;
      owner_line_next = win_line;
      chg_kind = CHG_DELIVER;
      chg_line = win_line;
      chg_offset = {1'b0, win_index} + 1'b1;
    end else begin
      hb_pending_next = hb_pending_next & ~hb_passed;
      if (hb_win_valid) hb_pending_next[hb_win_line] = 1'b0;
      if (hb_at_once) begin
        expected_next = pkt_first[hb_win_line];
        owner_valid_next = 1'b0;
        chg_kind = CHG_HEARTBEAT;
        chg_line = hb_win_line;
      end else if (!hb_win_valid && lost_fire) begin
        expected_next = lost_mark;
        owner_valid_next = 1'b0;
        chg_kind = CHG_ADVANCE;
        chg_step = lost_dist;
      end else if (!hb_win_valid && flush_ready) begin
        // The old session keeps its final expected number as the previous
        // one, and the new session starts from the number kept at the change.
        flush_end = 1'b1;
        restart = 1'b1;
        prev_expected_next = expected;
        expected_next = flush_expected;
        key_base_next = flush_expected;
        chg_kind = flush_prev ? CHG_PREV : CHG_START;
      end
    end

    // During a flush the lines carry only packets of the new session, whose
    // distances already count from its expected number.
    if (!flush && chg_kind == CHG_ADVANCE) begin
      for (i = 0; i < LINES; i = i + 1) base_next[i] = clamp_wide(widen(base[i]) - widen(chg_step));
    end else if (!flush && chg_kind != CHG_NONE) begin
      for (i = 0; i < LINES; i = i + 1) begin
        if ({30'd0, chg_line} == i) begin
          base_next[i] = clamp_wide(-widen_count(chg_offset));
        end else begin
          base_next[i] =
              clamp_wide(widen(line_distance[i*LINES+{30'd0, chg_line}]) - widen_count(chg_offset));
        end
      end
    end

    // packet ends
    for (i = 0; i < LINES; i = i + 1) begin
      if (end3[i]) begin
        pkt_open_next[i] = 1'b0;
        if (owner_valid_next && {30'd0, owner_line_next} == i) owner_valid_next = 1'b0;
        idx_end[i] = indexed[i];
        idx_end_count[i*CNT_W+:CNT_W] = index3[i];
        held_start[i] = 1'b0;
        indexed_start[i] = 1'b0;
        dropped_start[i] = 1'b0;
      end
    end

    // released head
    if (release_unindex) indexed_start[head_line] = 1'b0;
    if (release_take) begin
      expected_next = expected + step_number(release_step);
      chg_kind = CHG_ADVANCE;
      chg_step = clamp_wide(widen_count(release_step));
      if (!flush)
        for (j = 0; j < LINES; j = j + 1)
        base_next[j] = clamp_wide(widen(base[j]) - widen_count(release_step));
    end

    // packet starts and sessions, in line order
    for (i = 0; i < LINES; i = i + 1) begin
      if (pkt3[i]) begin
        held_start[i] = 1'b0;
        indexed_start[i] = 1'b0;
        dropped_start[i] = 1'b0;
        session = in3_data[i][`ATK_EV_SESSION];
        first_full = in3_data[i][`ATK_EV_SEQ];
        hb_pending_next[i] = 1'b0;
        flush_class = 1'b0;
        // A packet that starts while the feed is disabled starts no session
        // and is never current.
        if (!feed_enable) begin
          pkt_current_next[i] = 1'b0;
        end else if (!started_next || (session != cur_session_next && !flush_hold
            && (!prev_valid_next || session != prev_session_next || silent_next))) begin
          takeback = started_next && prev_valid_next && session == prev_session_next;
          session_change = 1'b1;
          session_total = session_total + 1'b1;
          change_at[i] = 1'b1;
          prev_session_next = cur_session_next;
          prev_valid_next = started_next;
          cur_session_next = session;
          // With held packets or a mark above expected, the old session keeps
          // expected until its flush ends, and the new number waits.
          flush_hold = reorder_on && started_next && (index_used > {6'd0, idx_pop} || hole_open);
          flush_start = flush_hold;
          flush_takeback = takeback;
          flush_target = takeback ? prev_expected : start_seq;
          restart = !flush_hold;
          if (!flush_hold) prev_expected_next = expected_next;
          if (flush_hold) begin
            base_next[i] = pm2_rel[i*REFS+(takeback?REF_PREV : REF_START)];
          end else if (takeback) begin
            expected_next = prev_expected;
            base_next[i] = pm2_rel[i*REFS+REF_PREV];
            chg_kind = CHG_PREV;
          end else if (!started_next) begin
            expected_next = first_full[SEQ_W-1:0];
            base_next[i] = {REL_W{1'b0}};
            chg_kind = CHG_FIRST;
          end else begin
            expected_next = start_seq;
            base_next[i] = pm2_rel[i*REFS+REF_START];
            chg_kind = CHG_START;
          end
          if (!flush_hold) begin
            chg_line = i[1:0];
            key_base_next = expected_next;
          end
          started_next = 1'b1;
          silent_next = 1'b0;
          refresh = 1'b1;
          owner_valid_next = 1'b0;
          hb_pending_next = 3'b000;
          pkt_current_next = 3'b000;
          held_start = 3'b000;
          dropped_start = 3'b000;
          pkt_current_next[i] = 1'b1;
          flush_class = flush_hold;
          // With nothing to flush the packet that started the session is
          // decided under the new expected number like any later one.
          if (!flush_hold && reorder_on && !in3_data[i][`ATK_EV_HEARTBEAT] && base_next[i] > 0) begin
            hold_request[i] = 1'b1;
            hold_base[i*REL_W+:REL_W] = base_next[i];
            if (room_left > 8'sd0) room_left = room_left - 8'sd1;
          end
        end else if (session == cur_session_next && !fault[i]) begin
          pkt_current_next[i] = 1'b1;
          silent_next = 1'b0;
          refresh = 1'b1;
          // Advances since the measure are taken off after the last change
          // that set expected afresh. The sum of the last two is registered,
          // so one three-input subtract stays on the serial chain.
          rebased = pm2_rel[i*REFS+REF_EXPECTED];
          prior_step = pair_step;
          if (chg1_kind != CHG_NONE && chg1_kind != CHG_ADVANCE) begin
            rebased = rebase(i, chg1_kind, chg1_line, chg1_offset);
            prior_step = {WIDE_W{1'b0}};
          end else if (chg2_kind != CHG_NONE && chg2_kind != CHG_ADVANCE) begin
            rebased = rebase(i, chg2_kind, chg2_line, chg2_offset);
            prior_step = widen(chg1_step);
          end
          if (chg_kind == CHG_ADVANCE)
            base_next[i] = clamp_wide(widen(rebased) - prior_step - widen(chg_step));
          else if (chg_kind != CHG_NONE) base_next[i] = rebase(i, chg_kind, chg_line, chg_offset);
          else base_next[i] = clamp_wide(widen(rebased) - prior_step);

          // An early packet asks the window for a slot. With the window full,
          // a packet that an earlier one carries at its first number is not
          // held, and asks for nothing, so it never forces a loss.
          if (flush_hold) begin
            base_next[i] = pm2_rel[i*REFS+(flush_prev?REF_PREV : REF_START)];
            flush_class  = 1'b1;
          end else if (reorder_on && !in3_data[i][`ATK_EV_HEARTBEAT] && base_next[i] > 0) begin
            carried = cover_hit[i] && !session_change;
            for (j = 0; j < LINES; j = j + 1) begin
              if (j < i && pkt3[j]) begin
                other_open  = pkt_open_next[j] && pkt_current_next[j];
                other_count = in3_data[j][`ATK_EV_COUNT];
              end else begin
                other_open  = pkt_open[j] && pkt_current[j] && !dropped[j] && !pkt3[j];
                other_count = pkt_count[j];
              end
              line_gap = pm2_rel[i*REFS+line_ref(i, j, 0)];
              if (j != i && other_open && line_gap >= 0 && widen(
                      line_gap
                  ) < widen_count(
                      {1'b0, other_count}
                  ))
                carried = 1'b1;
            end
            for (j = 0; j < i; j = j + 1)
            open_seen[i*LINES+j] = pkt3[j] && pkt_open_next[j] && pkt_current_next[j];
            if (room_left > 8'sd0 || !carried) begin
              hold_request[i] = 1'b1;
              hold_base[i*REL_W+:REL_W] = base_next[i];
              if (room_left > 8'sd0) room_left = room_left - 8'sd1;
            end else begin
              cover_skip[i] = 1'b1;
            end
          end
        end else begin
          pkt_current_next[i] = 1'b0;
          stale_total = stale_total + 1'b1;
        end

        start_keys[i*IDX_W+:IDX_W] = index_key(in3_first[i] - key_base_next);
        // During a flush a new-session packet asks for a slot unless it lies
        // wholly below the new session's expected number.
        if (flush_class && !in3_data[i][`ATK_EV_HEARTBEAT] && widen(
                base_next[i]
            ) + widen_count(
                {1'b0, in3_data[i][`ATK_EV_COUNT]}
            ) > 0) begin
          hold_request[i] = 1'b1;
          hold_base[i*REL_W+:REL_W] = base_next[i];
          start_keys[i*IDX_W+:IDX_W] =
              index_key(in3_first[i] - (flush ? flush_expected : flush_target));
          if (room_left > 8'sd0) room_left = room_left - 8'sd1;
          for (j = 0; j < i; j = j + 1)
          open_seen[i*LINES+j] = pkt3[j] && pkt_open_next[j] && pkt_current_next[j];
        end

        if (in3_data[i][`ATK_EV_HEARTBEAT]) begin
          pkt_open_next[i]   = 1'b0;
          hb_pending_next[i] = pkt_current_next[i] && !near_pkt[i] && !flush_hold;
        end else begin
          pkt_open_next[i] = 1'b1;
        end
      end
    end

    // quota refusals of the session
    for (i = 0; i < LINES; i = i + 1) begin
      refused[i] = dec_valid[i] && in3_data[i][`ATK_EV_KIND] == `ATK_EV_REFUSED && started_next &&
          in3_data[i][`ATK_EV_SESSION] == cur_session_next && !flush_hold;
    end

    // A heartbeat waits only until the next packet of its line arrives, so the
    // distance it is taken with never belongs to a later packet of the line.
    hb_pending_next = hb_pending_next & ~early_pkt;

    // A disabled feed forgets its sessions. Packets still arriving get DROP
    // and their outcome at their END.
    if (!feed_enable) begin
      flush_start = 1'b0;
      started_next = 1'b0;
      prev_valid_next = 1'b0;
      owner_valid_next = 1'b0;
      session_change = 1'b0;
      session_total = 2'd0;
      stale_total = 2'd0;
      refresh = 1'b0;
      pkt_current_next = 3'b000;
      hb_pending_next = 3'b000;
    end

    if (silence_due && !refresh && started && prev_valid) silent_next = 1'b1;

    for (i = 0; i < LINES; i = i + 1) line_base_next[i*REL_W+:REL_W] = base_next[i];
    flush_cycle = flush_hold;
  end

  // HELD PACKETS
  atk_seq_decide_held #(
      .REL_W (REL_W),
      .WIDE_W(WIDE_W),
      .IDX_W (IDX_W)
  ) u_held (
      .reorder_on        (reorder_on),
      .flush             (flush),
      .head_ahead        (head_ahead),
      .head_valid        (head_valid),
      .head_old          (head_old),
      .head_count        (head_count),
      .claim_valid       (claim_valid),
      .claim_count       (claim_count),
      .head_rel          (head_rel),
      .head_before       (head_before),
      .owner_valid       (owner_valid),
      .index_used        (index_used),
      .window            (window),
      .admit             (admit),
      .drop_mark         (drop_mark),
      .session_change    (session_change),
      .owner_open        (owner_open),
      .owner_line        (owner_line),
      .head_line         (head_line),
      .head_arriving     (head_arriving),
      .pkt_open          (pkt_open),
      .pkt_current       (pkt_current),
      .held              (held),
      .dropped           (dropped),
      .line_count        (line_count),
      .line_dist         (line_dist),
      .line_cover        (line_cover),
      .line_keys         (line_keys),
      .line_cells        (line_cells),
      .line_times        (line_times),
      .coverer           (coverer),
      .coverer_valid     (coverer_valid),
      .dec_data          (dec_data),
      .start_gap         (start_gap),
      .msg3              (msg3),
      .pkt3              (pkt3),
      .end3              (end3),
      .cover_hit         (cover_hit),
      .cover_extent      (cover_extent),
      .verdict_bits      (verdict_bits),
      .past              (past),
      .held_start        (held_start),
      .indexed_start     (indexed_start),
      .dropped_start     (dropped_start),
      .change_at         (change_at),
      .open_seen         (open_seen),
      .cover_skip        (cover_skip),
      .flush_cycle       (flush_cycle),
      .hold_base         (hold_base),
      .start_keys        (start_keys),
      .held_span         (held_span),
      .claim             (claim),
      .carried           (entry_carried),
      .final_verdicts    (final_verdicts),
      .past_held         (past_held),
      .look_valid        (look_valid),
      .look_line         (look_line),
      .held_write        (held_write),
      .held_write_line   (held_write_line),
      .held_next         (held_next),
      .indexed_next      (indexed_next),
      .dropped_next      (dropped_next),
      .line_cover_next   (line_cover_next),
      .coverer_next      (coverer_next),
      .coverer_valid_next(coverer_valid_next),
      .ins_valid         (ins_valid),
      .ins_key           (ins_key),
      .ins_count         (ins_count),
      .ins_cell          (ins_cell),
      .ins_tq            (ins_tq)
  );

endmodule
