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
  localparam signed [REL_W-1:0] REL_MIN = -REL_MAX;
  localparam signed [WIDE_W-1:0] WIDE_MAX = {{(WIDE_W - REL_W) {1'b0}}, REL_MAX};
  localparam signed [WIDE_W-1:0] WIDE_MIN = {{(WIDE_W - REL_W) {1'b1}}, REL_MIN};

  // how expected moved in a cycle
  localparam [2:0] CHG_NONE = 3'd0;
  localparam [2:0] CHG_DELIVER = 3'd1;
  localparam [2:0] CHG_HEARTBEAT = 3'd2;
  localparam [2:0] CHG_START = 3'd3;
  localparam [2:0] CHG_PREV = 3'd4;
  localparam [2:0] CHG_FIRST = 3'd5;
  localparam [2:0] CHG_ADVANCE = 3'd6;  // expected moved past a hole by its timer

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

  function automatic signed [WIDE_W-1:0] widen;
    input signed [REL_W-1:0] value;
    begin
      widen = {{(WIDE_W - REL_W) {value[REL_W-1]}}, value};
    end
  endfunction

  function automatic signed [WIDE_W-1:0] widen_count;
    input [CNT_W:0] value;
    begin
      widen_count = {{(WIDE_W - CNT_W - 1) {1'b0}}, value};
    end
  endfunction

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
  reg signed [REL_W-1:0] chg2_step_reg;
  reg [SEQ_W-1:0] key_base_reg;  // index keys count from here
  reg fresh_reg;  // expected and the index did not move in the last cycle
  reg signed [IDX_W-1:0] head_ahead_reg;  // head first number minus expected
  reg [SEQ_W-1:0] head_number_reg;
  reg force_reg;  // holes below the head are declared lost one after the other
  reg [2:0] force_reason_reg;

  // LINE STATE
  reg [SEQ_W-1:0] pkt_first_reg[0:LINES-1];  // loaded at the decision, heartbeat number too
  reg [CNT_W-1:0] pkt_count_reg[0:LINES-1];
  reg [TQ_W-1:0] pkt_tq_reg[0:LINES-1];
  reg [`ATK_CELL_W-1:0] pkt_cell_reg[0:LINES-1];
  reg pkt_open_reg[0:LINES-1];
  reg pkt_current_reg[0:LINES-1];
  reg hb_pending_reg[0:LINES-1];
  reg signed [REL_W-1:0] base_reg[0:LINES-1];  // first number minus expected
  reg signed [REL_W-1:0] dist_reg[0:LINES*LINES-1];  // first number of a line minus another's
  reg held_reg[0:LINES-1];  // the line's packet takes HELD and DUP verdicts
  reg indexed_reg[0:LINES-1];  // its entry is still in the index
  reg dropped_reg[0:LINES-1];  // reorder drop
  reg [CNT_W-1:0] cover_reg[0:LINES-1];  // messages covered by an earlier packet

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

  reg in1_pkt[0:LINES-1];
  reg in2_pkt[0:LINES-1];
  reg in3_valid_reg[0:LINES-1];
  reg [EV_W-1:0] in3_data_reg[0:LINES-1];
  reg [SEQ_W-1:0] ms2_seq_reg[0:LINES-1];
  reg [SEQ_W-1:0] ms2_next_reg[0:LINES-1];
  reg signed [REL_W-1:0] pm2_rel_reg[0:LINES*REFS-1];

  always @(*) begin : unpack_measures
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in1_pkt[i] = early_pkt[i];
      in2_pkt[i] = near_pkt[i];
      in3_valid_reg[i] = dec_valid[i];
      in3_data_reg[i] = dec_data[i*EV_W+:EV_W];
      ms2_seq_reg[i] = dec_seq[i*SEQ_W+:SEQ_W];
      ms2_next_reg[i] = dec_seq_next[i*SEQ_W+:SEQ_W];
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

  reg [SEQ_W-1:0] in3_first[0:LINES-1];
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] in3_first_full;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin : stage_three_first
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in3_first_full = in3_data_reg[i][`ATK_EV_SEQ];
      in3_first[i]   = in3_first_full[SEQ_W-1:0];
    end
  end

  // DECISION
  wire [2:0] cover_hit;
  wire [LINES*CNT_W-1:0] cover_extent;
  reg [2:0] query_valid;
  reg [LINES*IDX_W-1:0] query_key;
  reg msg3[0:LINES-1];
  reg pkt3[0:LINES-1];
  reg end3[0:LINES-1];
  reg trunc3[0:LINES-1];
  reg [CNT_W-1:0] index3[0:LINES-1];
  reg signed [WIDE_W-1:0] seq_dist[0:LINES-1];  // message number minus expected
  reg [1:0] verdict[0:LINES-1];
  wire [5:0] verdict_bits;
  wire [LINES*WIDE_W-1:0] seq_dist_bits;
  wire owner_open;
  wire win_valid;
  wire [1:0] win_line;
  wire live_at_expected;
  reg hb_win_valid;
  reg [1:0] hb_win_line;
  reg win_hole;
  reg lost_take;
  reg hb_at_once;
  wire timer_immediate;
  wire hole_open;
  wire signed [REL_W-1:0] hole_dist;
  wire lost_fire;
  wire flush_lost;
  wire [SEQ_W-1:0] lost_mark;
  wire signed [REL_W-1:0] lost_dist;

  // held index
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
  reg [2:0] ins_valid;
  reg [3*IDX_W-1:0] ins_key;
  reg [3*CNT_W-1:0] ins_count;
  reg [3*`ATK_CELL_W-1:0] ins_cell;
  reg [3*TQ_W-1:0] ins_tq;
  reg [2:0] idx_end;
  reg [3*CNT_W-1:0] idx_end_count;
  reg idx_pop;
  reg rel_valid;
  reg release_take;
  reg [`ATK_PO_W-1:0] rel_data;
  reg [1:0] held_total;
  reg [SEQ_W-1:0] key_base_next;
  reg force_next;
  reg drop_valid;
  reg [1:0] drop_line;
  reg [2:0] force_reason_next;
  reg held_next[0:LINES-1];
  reg indexed_next[0:LINES-1];
  reg dropped_next[0:LINES-1];
  reg [CNT_W-1:0] cover_next[0:LINES-1];
  reg [REL_W-1:0] held_span;
  reg [2:0] verdict_current;
  reg [5:0] final_verdicts;

  reg [SEQ_W-1:0] expected_next;
  reg [SEQ_W-1:0] prev_expected_next;
  reg [SESS_W-1:0] cur_session_next;
  reg [SESS_W-1:0] prev_session_next;
  reg prev_valid_next;
  reg started_next;
  reg silent_next;
  reg owner_valid_next;
  reg [1:0] owner_line_next;
  reg pkt_open_next[0:LINES-1];
  reg pkt_current_next[0:LINES-1];
  reg hb_pending_next[0:LINES-1];
  reg signed [REL_W-1:0] base_next[0:LINES-1];
  reg [2:0] chg_kind;
  reg [1:0] chg_line;
  reg [CNT_W:0] chg_offset;
  reg signed [REL_W-1:0] chg_step;
  reg session_change;
  reg [1:0] session_total;
  reg [1:0] stale_total;
  reg refresh;

  // base of a packet under measure after one change of expected
  function automatic signed [REL_W-1:0] rebase;
    input integer line_index;
    input [2:0] kind;
    input [1:0] from_line;
    input [CNT_W:0] offset;
    reg signed [REL_W-1:0] fresh;
    begin
      fresh = pm2_rel_reg[line_index*REFS+line_ref(line_index, {30'd0, from_line}, 1)];
      case (kind)
        CHG_DELIVER: rebase = clamp_wide(widen(fresh) - widen_count(offset));
        CHG_HEARTBEAT: rebase = fresh;
        CHG_FIRST: rebase = pm2_rel_reg[line_index*REFS+REF_FIRST];
        CHG_START: rebase = pm2_rel_reg[line_index*REFS+REF_START];
        CHG_PREV: rebase = pm2_rel_reg[line_index*REFS+REF_PREV];
        default: rebase = pm2_rel_reg[line_index*REFS+REF_EXPECTED];
      endcase
    end
  endfunction

  // MESSAGE VERDICTS
  reg [LINES*CNT_W-1:0] index_bits;
  reg [LINES*REL_W-1:0] base_bits;
  reg [LINES*LINES*REL_W-1:0] dist_bits;
  reg [LINES*CNT_W-1:0] count_bits;

  // HELD VERDICTS
  // A held line is no candidate. Its messages are DUP up to the covered
  // number and HELD above it.
  always @(*) begin : held_verdicts
    integer i;
    reg signed [IDX_W-1:0] span;
    for (i = 0; i < LINES; i = i + 1) begin
      verdict_current[i] = pkt_current_reg[i] && !held_reg[i] && !dropped_reg[i];
      final_verdicts[i*2+:2] = verdict_bits[i*2+:2];
      if (msg3[i] && pkt_current_reg[i] && held_reg[i]) begin
        final_verdicts[i*2+:2] = (index3[i] < cover_reg[i]) ? `ATK_VD_DUP : `ATK_VD_HELD;
      end
    end
    span = $signed({16'd0, head_count}) + head_ahead_reg;
    held_span = {REL_W{1'b0}};
    if (reorder_on && head_valid && !head_old && head_ahead_reg <= 0 && span > 0)
      held_span = (span > $signed(
          {{(IDX_W - REL_W + 1) {1'b0}}, REL_MAX[REL_W-2:0]}
      )) ? REL_MAX : span[REL_W-1:0];
  end

  always @(*) begin : pack_state
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      msg3[i] = in3_valid_reg[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_MSG;
      pkt3[i] = in3_valid_reg[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      end3[i] = in3_valid_reg[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_END;
      trunc3[i] = in3_data_reg[i][`ATK_EV_TRUNC];
      index3[i] = in3_data_reg[i][`ATK_EV_INDEX];
      index_bits[i*CNT_W+:CNT_W] = in3_data_reg[i][`ATK_EV_INDEX];
      base_bits[i*REL_W+:REL_W] = base_reg[i];
      count_bits[i*CNT_W+:CNT_W] = pkt_count_reg[i];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) dist_bits[i*REL_W+:REL_W] = dist_reg[i];
  end

  atk_seq_verdicts #(
      .REL_W (REL_W),
      .WIDE_W(WIDE_W)
  ) u_verdicts (
      .msg             ({msg3[2], msg3[1], msg3[0]}),
      .index           (index_bits),
      .base            (base_bits),
      .distance        (dist_bits),
      .current         (verdict_current),
      .open            ({pkt_open_reg[2], pkt_open_reg[1], pkt_open_reg[0]}),
      .count           (count_bits),
      .owner_valid     (owner_valid_reg),
      .owner_line      (owner_line_reg),
      .held_span       (held_span),
      .verdict         (verdict_bits),
      .win_valid       (win_valid),
      .win_line        (win_line),
      .owner_open      (owner_open),
      .live_at_expected(live_at_expected),
      .seq_dist        (seq_dist_bits)
  );

  // packet start above the held head
  function automatic above_head;
    input signed [REL_W-1:0] base;
    begin
      above_head = $signed({{(IDX_W - REL_W) {base[REL_W-1]}}, base}) > head_ahead_reg;
    end
  endfunction

  always @(*) begin : decide
    integer i, j;
    reg hb_stop;
    reg takeback;
    reg [SESS_W-1:0] session;
    // verilator lint_off UNUSEDSIGNAL
    reg [63:0] first_full;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [REL_W-1:0] rebased;
    reg signed [REL_W-1:0] prior_step;
    reg signed [IDX_W-1:0] head_offset;
    reg [CNT_W:0] release_step;
    reg [6:0] room_used;
    reg [CNT_W:0] extent;
    reg [CNT_W:0] covered;
    reg signed [REL_W-1:0] line_gap;
    reg [CNT_W-1:0] other_count;
    reg other_open;

    takeback = 1'b0;
    session = {SESS_W{1'b0}};
    first_full = 64'd0;
    rebased = {REL_W{1'b0}};
    prior_step = {REL_W{1'b0}};

    for (i = 0; i < LINES; i = i + 1) begin
      verdict[i]  = final_verdicts[i*2+:2];
      seq_dist[i] = seq_dist_bits[i*WIDE_W+:WIDE_W];
    end

    expected_next = expected_reg;
    prev_expected_next = prev_expected_reg;
    cur_session_next = cur_session_reg;
    prev_session_next = prev_session_reg;
    prev_valid_next = prev_valid_reg;
    started_next = started_reg;
    silent_next = silent_reg;
    owner_valid_next = owner_valid_reg;
    owner_line_next = owner_line_reg;
    chg_kind = CHG_NONE;
    chg_line = 2'd0;
    chg_offset = {(CNT_W + 1) {1'b0}};
    chg_step = {REL_W{1'b0}};
    win_hole = 1'b0;
    lost_take = 1'b0;
    hb_at_once = 1'b0;
    hb_win_valid = 1'b0;
    hb_win_line = 2'd0;
    hb_stop = 1'b0;
    session_change = 1'b0;
    session_total = 2'd0;
    stale_total = 2'd0;
    refresh = 1'b0;
    head_offset = {IDX_W{1'b0}};
    release_step = {(CNT_W + 1) {1'b0}};
    room_used = index_used;
    extent = {(CNT_W + 1) {1'b0}};
    covered = {(CNT_W + 1) {1'b0}};
    line_gap = {REL_W{1'b0}};
    other_count = {CNT_W{1'b0}};
    other_open = 1'b0;
    key_base_next = key_base_reg;
    force_next = force_reg;
    drop_valid = 1'b0;
    drop_line = 2'd0;
    force_reason_next = force_reason_reg;
    if (fresh_reg && (!head_valid || head_old || head_ahead_reg <= 0)) force_next = 1'b0;
    ins_valid = 3'b000;
    ins_key = {(3 * IDX_W) {1'b0}};
    ins_count = {(3 * CNT_W) {1'b0}};
    ins_cell = {(3 * `ATK_CELL_W) {1'b0}};
    ins_tq = {(3 * TQ_W) {1'b0}};
    idx_end = 3'b000;
    idx_end_count = {(3 * CNT_W) {1'b0}};
    idx_pop = 1'b0;
    rel_valid = 1'b0;
    release_take = 1'b0;
    rel_data = {`ATK_PO_W{1'b0}};
    held_total = 2'd0;
    for (i = 0; i < LINES; i = i + 1) begin
      pkt_open_next[i] = pkt_open_reg[i];
      pkt_current_next[i] = pkt_current_reg[i];
      hb_pending_next[i] = hb_pending_reg[i];
      base_next[i] = base_reg[i];
      held_next[i] = held_reg[i];
      indexed_next[i] = indexed_reg[i];
      dropped_next[i] = dropped_reg[i];
      cover_next[i] = cover_reg[i];
    end

    // expected moves with the winner, or in a quiet cycle with a heartbeat or the hole timer
    if (win_valid) begin
      win_hole = seq_dist[win_line] > 0;
      expected_next = ms2_next_reg[win_line];
      owner_valid_next = 1'b1;
      owner_line_next = win_line;
      chg_kind = CHG_DELIVER;
      chg_line = win_line;
      chg_offset = {1'b0, index3[win_line]} + 1'b1;
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (hb_pending_reg[i] && !hb_stop) begin
          if (base_reg[i] <= 0 || (hole_open && base_reg[i] <= hole_dist)) begin
            hb_pending_next[i] = 1'b0;
          end else if (!owner_open) begin
            hb_stop = 1'b1;
            hb_win_valid = 1'b1;
            hb_win_line = i[1:0];
          end
        end
      end
      // A heartbeat too far above expected for the distance registers is
      // declared at once even with a timeout set, because its hole could not
      // be tracked.
      hb_at_once = hb_win_valid && (timer_immediate || base_reg[hb_win_line] == REL_MAX);
      if (hb_win_valid) hb_pending_next[hb_win_line] = 1'b0;
      if (hb_at_once) begin
        expected_next = pkt_first_reg[hb_win_line];
        owner_valid_next = 1'b0;
        lost_take = 1'b1;
        chg_kind = CHG_HEARTBEAT;
        chg_line = hb_win_line;
      end else if (!hb_win_valid && lost_fire) begin
        expected_next = lost_mark;
        owner_valid_next = 1'b0;
        lost_take = 1'b1;
        chg_kind = CHG_ADVANCE;
        chg_step = lost_dist;
      end
    end

    if (chg_kind == CHG_ADVANCE) begin
      for (i = 0; i < LINES; i = i + 1)
      base_next[i] = clamp_wide(widen(base_reg[i]) - widen(chg_step));
    end else if (chg_kind != CHG_NONE) begin
      for (i = 0; i < LINES; i = i + 1) begin
        if ({30'd0, chg_line} == i) begin
          base_next[i] = clamp_wide(-widen_count(chg_offset));
        end else begin
          base_next[i] =
              clamp_wide(widen(dist_reg[i*LINES+{30'd0, chg_line}]) - widen_count(chg_offset));
        end
      end
    end

    // packet ends
    for (i = 0; i < LINES; i = i + 1) begin
      if (end3[i]) begin
        pkt_open_next[i] = 1'b0;
        if (owner_valid_next && {30'd0, owner_line_next} == i) owner_valid_next = 1'b0;
        idx_end[i] = indexed_reg[i];
        idx_end_count[i*CNT_W+:CNT_W] = index3[i];
        held_next[i] = 1'b0;
        indexed_next[i] = 1'b0;
        dropped_next[i] = 1'b0;
      end
    end

    // RELEASE STEP
    // One head a cycle leaves the index in a quiet cycle, when the head and
    // expected have been still for a cycle, so the registered head distance
    // holds. Expected moves by an advance, which the line bases take at most
    // once in three cycles.
    if (head_valid && stage_empty && fresh_reg && !owner_open && !win_valid &&
        chg_kind == CHG_NONE && chg1_kind_reg != CHG_ADVANCE && chg2_kind_reg != CHG_ADVANCE &&
        line_room[head_line] && !end3[head_line] && !line_ticketed[head_line]) begin
      head_offset = -head_ahead_reg;
      rel_data[`ATK_PO_CELL] = head_cell;
      rel_data[`ATK_PO_RECOVERED] = head_line == `ATK_LINE_R;
      rel_data[`ATK_PO_LINE] = head_line;
      rel_data[`ATK_PO_TRUNC] = head_trunc;
      if (!feed_enable || !reorder_on || head_old || (head_ahead_reg <= 0 && head_offset >= $signed(
              {16'd0, head_count}
          ))) begin
        // passed, the outcome frees the packet now or at its end
        idx_pop   = 1'b1;
        rel_valid = !head_arriving;
        if (head_arriving) indexed_next[head_line] = 1'b0;
      end else if (head_ahead_reg <= 0 && !head_arriving) begin
        release_take = 1'b1;
        idx_pop = 1'b1;
        rel_valid = 1'b1;
        release_step = {1'b0, head_count} - {1'b0, head_offset[CNT_W-1:0]};
        rel_data[`ATK_PO_FIRST] = head_offset[CNT_W-1:0];
        rel_data[`ATK_PO_COUNT] = release_step[CNT_W-1:0];
        rel_data[`ATK_PO_HELD] = 1'b1;
        expected_next = expected_reg + step_number(release_step);
        chg_kind = CHG_ADVANCE;
        chg_step = clamp_wide(widen_count(release_step));
        for (j = 0; j < LINES; j = j + 1)
        base_next[j] = clamp_wide(widen(base_reg[j]) - widen_count(release_step));
      end
    end

    // packet starts and sessions, in line order
    for (i = 0; i < LINES; i = i + 1) begin
      if (pkt3[i]) begin
        held_next[i] = 1'b0;
        indexed_next[i] = 1'b0;
        dropped_next[i] = 1'b0;
        session = in3_data_reg[i][`ATK_EV_SESSION];
        first_full = in3_data_reg[i][`ATK_EV_SEQ];
        hb_pending_next[i] = 1'b0;
        if (!started_next || (session != cur_session_next
            && (!prev_valid_next || session != prev_session_next || silent_next))) begin
          takeback = started_next && prev_valid_next && session == prev_session_next;
          session_change = 1'b1;
          session_total = session_total + 1'b1;
          prev_session_next = cur_session_next;
          prev_valid_next = started_next;
          prev_expected_next = expected_next;
          cur_session_next = session;
          if (takeback) begin
            expected_next = prev_expected_reg;
            base_next[i] = pm2_rel_reg[i*REFS+REF_PREV];
            chg_kind = CHG_PREV;
          end else if (!started_next) begin
            expected_next = first_full[SEQ_W-1:0];
            base_next[i] = {REL_W{1'b0}};
            chg_kind = CHG_FIRST;
          end else begin
            expected_next = start_seq;
            base_next[i] = pm2_rel_reg[i*REFS+REF_START];
            chg_kind = CHG_START;
          end
          chg_line = i[1:0];
          key_base_next = expected_next;
          started_next = 1'b1;
          silent_next = 1'b0;
          refresh = 1'b1;
          owner_valid_next = 1'b0;
          for (j = 0; j < LINES; j = j + 1) begin
            hb_pending_next[j] = 1'b0;
            pkt_current_next[j] = 1'b0;
            held_next[j] = 1'b0;
            dropped_next[j] = 1'b0;
          end
          pkt_current_next[i] = 1'b1;
        end else if (session == cur_session_next) begin
          pkt_current_next[i] = 1'b1;
          silent_next = 1'b0;
          refresh = 1'b1;
          // The hole timer moves expected at most once in three cycles, so
          // its step is taken off once, after the last change that set
          // expected afresh, and the subtract stays off the serial chain.
          rebased = pm2_rel_reg[i*REFS+REF_EXPECTED];
          prior_step = {REL_W{1'b0}};
          if (chg2_kind_reg == CHG_ADVANCE) prior_step = chg2_step_reg;
          else if (chg2_kind_reg != CHG_NONE)
            rebased = rebase(i, chg2_kind_reg, chg2_line_reg, chg2_offset_reg);
          if (chg1_kind_reg == CHG_ADVANCE) begin
            prior_step = chg1_step_reg;
          end else if (chg1_kind_reg != CHG_NONE) begin
            rebased = rebase(i, chg1_kind_reg, chg1_line_reg, chg1_offset_reg);
            prior_step = {REL_W{1'b0}};
          end
          if (chg_kind == CHG_ADVANCE) base_next[i] = clamp_wide(widen(rebased) - widen(chg_step));
          else if (chg_kind != CHG_NONE) base_next[i] = rebase(i, chg_kind, chg_line, chg_offset);
          else base_next[i] = clamp_wide(widen(rebased) - widen(prior_step));

          // An early packet is held when the window has room. Its covered
          // prefix comes from the other lines' packets that carry its first
          // number, the owner among them.
          if (reorder_on && !in3_data_reg[i][`ATK_EV_HEARTBEAT] && base_next[i] > 0) begin
            covered = {(CNT_W + 1) {1'b0}};
            if (cover_hit[i] && !session_change) covered = {1'b0, cover_extent[i*CNT_W+:CNT_W]};
            for (j = 0; j < LINES; j = j + 1) begin
              if (j < i && pkt3[j]) begin
                other_open  = pkt_open_next[j] && pkt_current_next[j] && !dropped_next[j];
                other_count = in3_data_reg[j][`ATK_EV_COUNT];
              end else begin
                other_open  = pkt_open_reg[j] && pkt_current_reg[j] && !dropped_reg[j] && !pkt3[j];
                other_count = pkt_count_reg[j];
              end
              line_gap = pm2_rel_reg[i*REFS+line_ref(i, j, 0)];
              extent   = {1'b0, other_count} - line_gap[CNT_W:0];
              if (j != i && other_open && line_gap >= 0 && widen(
                      line_gap
                  ) < widen_count(
                      {1'b0, other_count}
                  ) && extent > covered)
                covered = extent;
            end
            if (room_used < window) begin
              room_used = room_used + 1'b1;
              held_total = held_total + 1'b1;
              held_next[i] = 1'b1;
              indexed_next[i] = 1'b1;
              cover_next[i] = covered[CNT_W-1:0];
              ins_valid[i] = 1'b1;
              ins_key[i*IDX_W+:IDX_W] = index_key(in3_first[i] - key_base_next);
              ins_count[i*CNT_W+:CNT_W] = in3_data_reg[i][`ATK_EV_COUNT];
              ins_cell[i*`ATK_CELL_W+:`ATK_CELL_W] = in3_data_reg[i][`ATK_EV_CELL];
              ins_tq[i*TQ_W+:TQ_W] = in3_data_reg[i][`ATK_EV_TQ];
            end else if (head_valid && !head_old && !head_arriving && !owner_open && above_head(
                    base_next[i]
                )) begin
              // Above an ended head the holes below the head are declared
              // lost and the head released, and the packet takes its slot.
              force_next = 1'b1;
              force_reason_next = `ATK_LR_WINDOW;
              held_total = held_total + 1'b1;
              held_next[i] = 1'b1;
              indexed_next[i] = 1'b1;
              cover_next[i] = covered[CNT_W-1:0];
              ins_valid[i] = 1'b1;
              ins_key[i*IDX_W+:IDX_W] = index_key(in3_first[i] - key_base_next);
              ins_count[i*CNT_W+:CNT_W] = in3_data_reg[i][`ATK_EV_COUNT];
              ins_cell[i*`ATK_CELL_W+:`ATK_CELL_W] = in3_data_reg[i][`ATK_EV_CELL];
              ins_tq[i*TQ_W+:TQ_W] = in3_data_reg[i][`ATK_EV_TQ];
            end else if (head_valid && !head_old && above_head(base_next[i])) begin
              dropped_next[i] = 1'b1;
              if (!drop_valid) begin
                drop_valid = 1'b1;
                drop_line  = i[1:0];
              end
            end
          end
        end else begin
          pkt_current_next[i] = 1'b0;
          stale_total = stale_total + 1'b1;
        end

        if (in3_data_reg[i][`ATK_EV_HEARTBEAT]) begin
          pkt_open_next[i]   = 1'b0;
          hb_pending_next[i] = pkt_current_next[i] && !in2_pkt[i];
        end else begin
          pkt_open_next[i] = 1'b1;
        end
      end
    end

    // A quota refusal of the session declares the holes below the head lost.
    for (i = 0; i < LINES; i = i + 1) begin
      if (in3_valid_reg[i] && in3_data_reg[i][`ATK_EV_KIND] == `ATK_EV_REFUSED &&
          started_next && in3_data_reg[i][`ATK_EV_SESSION] == cur_session_next && reorder_on &&
          head_valid && !head_old && !owner_open && head_ahead_reg > 0 && !force_next) begin
        force_next = 1'b1;
        force_reason_next = `ATK_LR_QUOTA;
      end
    end

    // A heartbeat waits only until the next packet of its line arrives, so the
    // distance it is taken with never belongs to a later packet of the line.
    for (i = 0; i < LINES; i = i + 1) begin
      if (in1_pkt[i]) hb_pending_next[i] = 1'b0;
    end

    // A disabled feed forgets its sessions. Packets still arriving get DROP
    // and their outcome at their END.
    if (!feed_enable || session_change) force_next = 1'b0;
    if (!feed_enable) begin
      started_next = 1'b0;
      prev_valid_next = 1'b0;
      owner_valid_next = 1'b0;
      session_change = 1'b0;
      session_total = 2'd0;
      stale_total = 2'd0;
      refresh = 1'b0;
      for (i = 0; i < LINES; i = i + 1) begin
        pkt_current_next[i] = 1'b0;
        hb_pending_next[i]  = 1'b0;
      end
    end

    if (holdoff_reg == 3'd0 && !refresh && started_reg && prev_valid_reg && silence_elapsed) begin
      silent_next = 1'b1;
    end
  end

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
      chg2_step_reg <= {REL_W{1'b0}};
      key_base_reg <= {SEQ_W{1'b0}};
      fresh_reg <= 1'b0;
      force_reg <= 1'b0;
      force_reason_reg <= `ATK_LR_WINDOW;
      last_live_reg <= {`ATK_TS_W{1'b0}};
      holdoff_reg <= 3'd0;
      for (i = 0; i < LINES; i = i + 1) begin
        pkt_open_reg[i] <= 1'b0;
        pkt_current_reg[i] <= 1'b0;
        hb_pending_reg[i] <= 1'b0;
        base_reg[i] <= {REL_W{1'b0}};
        held_reg[i] <= 1'b0;
        indexed_reg[i] <= 1'b0;
        dropped_reg[i] <= 1'b0;
        cover_reg[i] <= {CNT_W{1'b0}};
      end
      for (i = 0; i < LINES * LINES; i = i + 1) dist_reg[i] <= {REL_W{1'b0}};
    end else begin
      key_base_reg <= key_base_next;
      force_reg <= force_next;
      force_reason_reg <= force_reason_next;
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
      chg2_step_reg <= chg1_step_reg;
      if (refresh) begin
        last_live_reg <= now_ts;
        holdoff_reg   <= 3'd4;
      end else if (holdoff_reg != 3'd0) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
      for (i = 0; i < LINES; i = i + 1) begin
        pkt_open_reg[i] <= pkt_open_next[i];
        pkt_current_reg[i] <= pkt_current_next[i];
        hb_pending_reg[i] <= hb_pending_next[i];
        base_reg[i] <= base_next[i];
        held_reg[i] <= held_next[i];
        indexed_reg[i] <= indexed_next[i];
        dropped_reg[i] <= dropped_next[i];
        cover_reg[i] <= cover_next[i];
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
    head_number_reg <= key_base_reg + key_number(head_key);
  end

  // COVERAGE QUERY
  // Every line with a packet two stages before the decision asks the index,
  // so the answers come with the decisions. An answer is dropped when an
  // earlier line changes the session in the decision cycle.
  always @(*) begin : query_keys
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      query_valid[i] = early_pkt[i];
      query_key[i*IDX_W+:IDX_W] = index_key(early_seq[i*SEQ_W+:SEQ_W] - key_base_reg);
    end
  end

  atk_seq_index #(
      .DEPTH(64),
      .KEY_W(IDX_W)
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
      .query_key    (query_key),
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
      .stage_empty  (stage_empty),
      .moved        (index_moved),
      .used         (index_used)
  );

  // PACKET OUTCOMES
  reg late_recovery;
  reg win_first;
  reg [`ATK_CELL_W*LINES-1:0] pkt_cells;

  always @(*) begin : cells
    integer i;
    for (i = 0; i < LINES; i = i + 1) pkt_cells[i*`ATK_CELL_W+:`ATK_CELL_W] = pkt_cell_reg[i];
  end

  atk_seq_outcome u_outcome (
      .clk(clk),
      .rst(rst),
      .win_valid(win_valid),
      .win_line(win_line),
      .win_index(index3[win_line]),
      .hole(win_hole),
      .lost_take(lost_take || flush_lost),
      .pkt_start({pkt3[2], pkt3[1], pkt3[0]}),
      .pkt_end({
        end3[2] && !indexed_reg[2], end3[1] && !indexed_reg[1], end3[0] && !indexed_reg[0]
      }),
      .pkt_trunc({trunc3[2], trunc3[1], trunc3[0]}),
      .line_open({pkt_open_reg[2], pkt_open_reg[1], pkt_open_reg[0]}),
      .pkt_cell(pkt_cells),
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
  wire signed [REL_W-1:0] held_dist = (head_ahead_reg > $signed(
      {{(IDX_W - REL_W + 1) {1'b0}}, REL_MAX[REL_W-2:0]}
  )) ? REL_MAX : head_ahead_reg[REL_W-1:0];

  atk_seq_holes #(
      .FEED  (FEED),
      .SEQ_W (SEQ_W),
      .REL_W (REL_W),
      .WIDE_W(WIDE_W)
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
      .win_dist(seq_dist[win_line]),
      .win_number(ms2_seq_reg[win_line]),
      .win_next(ms2_next_reg[win_line]),
      .win_tq(pkt_tq_reg[win_line]),
      .hb_valid(hb_win_valid),
      .hb_line(hb_win_line),
      .hb_dist(base_reg[hb_win_line]),
      .hb_number(pkt_first_reg[hb_win_line]),
      .hb_tq(pkt_tq_reg[hb_win_line]),
      .held_valid(reorder_on && head_valid && !head_old && head_ahead_reg > 0),
      .held_dist(held_dist),
      .held_number(head_number_reg),
      .held_line(head_line),
      .held_tq(head_tq),
      .hold            (reorder_on && (!fresh_reg || chg1_kind_reg == CHG_ADVANCE ||
                        chg2_kind_reg == CHG_ADVANCE)),
      .force_loss(force_reg),
      .force_reason(force_reason_reg),
      .advance_valid(release_take),
      .advance_step(chg_step),
      .drop(drop_valid),
      .drop_first(in3_first[drop_line]),
      .drop_count(in3_data_reg[drop_line][`ATK_EV_COUNT]),
      .drop_line(drop_line),
      .drop_port(line_ports[{30'd0, drop_line}*`ATK_PORT_W+:`ATK_PORT_W]),
      .drop_tq(in3_data_reg[drop_line][`ATK_EV_TQ]),
      .flush(session_change),
      .clear(!feed_enable),
      .immediate(timer_immediate),
      .hole_open(hole_open),
      .hole_dist(hole_dist),
      .lost_mark(lost_mark),
      .lost_dist(lost_dist),
      .lost_fire(lost_fire),
      .flush_lost(flush_lost),
      .m_rec_valid(m_rec_valid),
      .m_rec_ring(m_rec_ring),
      .m_rec_data(m_rec_data),
      .cnt_gap(cnt_gap),
      .cnt_lost(cnt_lost)
  );

  // A/B SKEW
  reg look_valid;
  reg [1:0] look_line;
  wire skew_hit = m_sk_valid;
  wire win_write = win_first && win_line != `ATK_LINE_R && index3[win_line] == {CNT_W{1'b0}};
  reg held_write;
  reg [1:0] held_write_line;

  // a held first message enters the history like a delivered one
  always @(*) begin : held_history
    integer i;
    held_write = 1'b0;
    held_write_line = 2'd0;
    for (i = LINES - 2; i >= 0; i = i - 1) begin
      if (msg3[i] && pkt_current_reg[i] && held_reg[i] && verdict[i] == `ATK_VD_HELD &&
          index3[i] == {CNT_W{1'b0}}) begin
        held_write = 1'b1;
        held_write_line = i[1:0];
      end
    end
  end

  wire hist_write = win_write || held_write;
  wire [1:0] hist_line = win_write ? win_line : held_write_line;

  always @(*) begin : skew_lookup
    integer i;
    look_valid = 1'b0;
    look_line  = 2'd0;
    for (i = LINES - 2; i >= 0; i = i - 1) begin
      if (msg3[i] && pkt_current_reg[i] && verdict[i] == `ATK_VD_DUP && index3[i] == {CNT_W{1'b0}}) begin
        look_valid = 1'b1;
        look_line  = i[1:0];
      end
    end
  end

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
  atk_seq_counters u_counters (
      .clk          (clk),
      .rst          (rst),
      .msg          ({msg3[2], msg3[1], msg3[0]}),
      .pkt          ({pkt3[2], pkt3[1], pkt3[0]}),
      .current      ({pkt_current_reg[2], pkt_current_reg[1], pkt_current_reg[0]}),
      .verdict      (final_verdicts),
      .stale_total  (stale_total),
      .session_total(session_total),
      .held_total   (held_total),
      .gap          (cnt_gap),
      .lost         (cnt_lost),
      .late_recovery(late_recovery),
      .skew         (skew_hit),
      .m_vd_valid   (m_vd_valid),
      .m_vd_data    (m_vd_data),
      .cnt_feed     (cnt_feed)
  );

endmodule
