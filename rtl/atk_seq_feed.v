// Message decision of one feed with the feed and line state it reads.
`include "atk_defs.vh"

module atk_seq_feed #(
    parameter integer SEQ_W  = 64,
    parameter integer REFS   = 9,
    parameter integer REL_W  = 20,
    parameter integer WIDE_W = 24,
    parameter integer IDX_W  = 32
) (
    input wire clk,
    input wire rst,
    input wire [`ATK_TS_W-1:0] now_ts,
    // configuration
    input wire feed_enable,
    input wire reorder_on,
    input wire [SEQ_W-1:0] start_seq,
    input wire [31:0] silence_to,
    input wire [6:0] window,
    // state kept in the sequencer
    input wire [SEQ_W-1:0] expected,
    input wire owner_valid,
    input wire [1:0] owner_line,
    input wire [2:0] pkt_open,
    // events and measures
    input wire [2:0] early_pkt,
    input wire [3*SEQ_W-1:0] early_seq,
    input wire [2:0] near_pkt,
    input wire [2:0] dec_valid,
    input wire [3*`ATK_EV_W-1:0] dec_data,
    input wire [3*REFS*REL_W-1:0] dec_rel,
    input wire [3*SEQ_W-1:0] dec_seq_next,
    // held packets
    input wire signed [IDX_W-1:0] head_ahead,
    input wire head_valid,
    input wire head_old,
    input wire [`ATK_CNT16_W-1:0] head_count,
    input wire [1:0] head_line,
    input wire head_arriving,
    input wire [6:0] index_used,
    input wire index_moved,
    input wire claim_valid,
    input wire [`ATK_CNT16_W-1:0] claim_count,
    input wire [3*IDX_W-1:0] head_rel,
    input wire [2:0] head_before,
    input wire [2:0] cover_hit,
    input wire [3*`ATK_CNT16_W-1:0] cover_extent,
    // hole timer
    input wire timer_immediate,
    input wire hole_open,
    input wire signed [REL_W-1:0] hole_dist,
    input wire lost_fire,
    input wire [SEQ_W-1:0] lost_mark,
    input wire signed [REL_W-1:0] lost_dist,
    // release step, window and session flush
    input wire release_take,
    input wire [`ATK_CNT16_W:0] release_step,
    input wire release_unindex,
    input wire idx_pop,
    input wire look_ahead,
    input wire flush,
    input wire flush_ready,
    input wire flush_prev,
    input wire [SEQ_W-1:0] flush_expected,
    input wire [2:0] admit,
    input wire [2:0] drop_mark,
    output wire flush_start,
    output wire flush_takeback,
    output wire [SEQ_W-1:0] flush_target,
    output wire flush_end,
    output wire restart,
    // verdicts and the next state of the sequencer's registers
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
    output wire [SEQ_W-1:0] expected_next,
    output wire owner_valid_next,
    output wire [1:0] owner_line_next,
    output wire [2:0] pkt_open_next,
    output wire [2:0] chg_kind,
    output wire signed [REL_W-1:0] chg_step,
    output wire session_change,
    output wire [1:0] session_total,
    output wire [1:0] stale_total,
    output wire lost_take,
    output wire hb_win_valid,
    output wire [1:0] hb_win_line,
    output wire quiet,
    output wire [2:0] hold_request,
    output wire [3*REL_W-1:0] hold_base,
    output wire [2:0] refused,
    output wire [2:0] past_held,
    output wire [2:0] ins_valid,
    output wire [2:0] idx_end,
    output wire [3*`ATK_CNT16_W-1:0] idx_end_count,
    // feed state
    output wire [SEQ_W-1:0] prev_expected,
    output wire [SEQ_W-1:0] key_base,
    output wire fresh,  // expected and the index did not move in the last cycle
    output wire next_ahead_valid,  // the head came up behind a release or a pass
    output wire [2:0] chg1_kind,
    output wire [2:0] chg2_kind,
    // line state
    output wire [3*SEQ_W-1:0] line_first,
    output wire [3*`ATK_CNT16_W-1:0] line_count,
    output wire [3*REL_W-1:0] line_base,
    output wire [3*IDX_W-1:0] line_keys,
    output wire [3*`ATK_CELL_W-1:0] line_cells,
    output wire [3*`ATK_TQ_W-1:0] line_times,
    output wire [2:0] pkt_current,
    output wire [2:0] indexed,
    // a held packet's key and time, for the hole timer
    output reg [3*IDX_W-1:0] hold_keys,
    output reg [3*`ATK_TQ_W-1:0] hold_times
);

  // PARAMETERS
  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer SESS_W = `ATK_SESSION_W;

  // how expected moved in a cycle, as atk_seq_decide encodes it
  localparam [2:0] CHG_NONE = 3'd0;

  localparam integer REF_LINE = 3;
  localparam integer REF_OLD = 5;
  localparam integer REF_SELF = 7;

  // Slot of the reference that measures line other_line from line
  // line_index. The new slot sees a packet start of the same cycle and serves
  // the line distances. The distance is taken modulo LINES by one conditional
  // subtract, because it never reaches 2 * LINES.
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

  // FEED STATE
  reg [SEQ_W-1:0] prev_expected_reg;
  reg [SESS_W-1:0] cur_session_reg;
  reg [SESS_W-1:0] prev_session_reg;
  reg prev_valid_reg;
  reg started_reg;
  reg silent_reg;
  reg [2:0] chg1_kind_reg;  // change one cycle back
  reg [1:0] chg1_line_reg;
  reg [CNT_W:0] chg1_offset_reg;
  reg [2:0] chg2_kind_reg;  // change two cycles back
  reg [1:0] chg2_line_reg;
  reg [CNT_W:0] chg2_offset_reg;
  reg signed [REL_W-1:0] chg1_step_reg;
  reg signed [WIDE_W-1:0] pair_step_reg;  // advances one and two cycles back
  reg [SEQ_W-1:0] key_base_reg;  // index keys count from here
  reg fresh_reg;
  reg next_ahead_valid_reg;
  reg [2:0] fault1_reg;  // session fault, one and two stages before the decision
  reg [2:0] fault2_reg;

  // LINE STATE
  reg [SEQ_W-1:0] pkt_first_reg[0:LINES-1];  // loaded at the decision, heartbeat number too
  reg [CNT_W-1:0] pkt_count_reg[0:LINES-1];
  reg [TQ_W-1:0] pkt_tq_reg[0:LINES-1];
  reg [`ATK_CELL_W-1:0] pkt_cell_reg[0:LINES-1];
  reg [IDX_W-1:0] line_key_reg[0:LINES-1];  // the line's first number as an index key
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

  // EVENTS
  reg [EV_W-1:0] in3_data[0:LINES-1];
  reg [SEQ_W-1:0] in3_first[0:LINES-1];
  reg signed [REL_W-1:0] pm2_rel[0:LINES*REFS-1];
  reg [LINES-1:0] msg3;
  reg [LINES-1:0] pkt3;
  reg [LINES-1:0] end3;
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] in3_first_full;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : unpack_events
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in3_data[i] = dec_data[i*EV_W+:EV_W];
      in3_first_full = in3_data[i][`ATK_EV_SEQ];
      in3_first[i] = in3_first_full[SEQ_W-1:0];
      msg3[i] = dec_valid[i] && in3_data[i][`ATK_EV_KIND] == `ATK_EV_MSG;
      pkt3[i] = dec_valid[i] && in3_data[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      end3[i] = dec_valid[i] && in3_data[i][`ATK_EV_KIND] == `ATK_EV_END;
    end
    for (i = 0; i < LINES * REFS; i = i + 1) pm2_rel[i] = dec_rel[i*REL_W+:REL_W];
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

  always @(posedge clk) begin : silence
    elapsed_lo_reg <= {1'b0, now_ts[31:0]} - {1'b0, last_live_reg[31:0]};
    elapsed_now_hi_reg <= now_ts[63:32];
    elapsed_last_hi_reg <= last_live_reg[63:32];
    elapsed_reg <= {
      elapsed_now_hi_reg - elapsed_last_hi_reg - {31'd0, elapsed_lo_reg[32]}, elapsed_lo_reg[31:0]
    };
  end

  wire silence_elapsed = elapsed_reg[63:48] != 16'd0 || elapsed_reg[47:16] >= silence_to;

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
      fault1_reg[i] <= early_pkt[i] && far_ahead(early_seq[i*SEQ_W+:SEQ_W] - expected);
      fault2_reg <= fault1_reg;
    end
  end

  // LINE BUSES
  reg [LINES*LINES*REL_W-1:0] line_dist;
  reg [LINES*CNT_W-1:0] line_cover;
  reg [3*SEQ_W-1:0] first_bus;
  reg [3*CNT_W-1:0] count_bus;
  reg [3*REL_W-1:0] base_bus;
  reg [3*IDX_W-1:0] key_bus;
  reg [3*`ATK_CELL_W-1:0] cell_bus;
  reg [3*TQ_W-1:0] time_bus;

  always @(*) begin : pack_lines
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      first_bus[i*SEQ_W+:SEQ_W] = pkt_first_reg[i];
      count_bus[i*CNT_W+:CNT_W] = pkt_count_reg[i];
      base_bus[i*REL_W+:REL_W] = base_reg[i];
      line_cover[i*CNT_W+:CNT_W] = cover_reg[i];
      key_bus[i*IDX_W+:IDX_W] = line_key_reg[i];
      cell_bus[i*`ATK_CELL_W+:`ATK_CELL_W] = pkt_cell_reg[i];
      time_bus[i*TQ_W+:TQ_W] = pkt_tq_reg[i];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) line_dist[i*REL_W+:REL_W] = dist_reg[i];
  end

  // DECISION
  wire [SEQ_W-1:0] prev_expected_next;
  wire [SESS_W-1:0] cur_session_next;
  wire [SESS_W-1:0] prev_session_next;
  wire prev_valid_next;
  wire started_next;
  wire silent_next;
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
  wire [1:0] chg_line;
  wire [CNT_W:0] chg_offset;
  wire refresh;
  wire [3*IDX_W-1:0] start_keys;
  // The index and the hole timer take a held packet's fields from the line
  // registers and the packet start, which carry the same values, so that only
  // the valid bits wait for the decision.
  // verilator lint_off UNUSEDSIGNAL
  wire [3*IDX_W-1:0] ins_key;
  wire [3*CNT_W-1:0] ins_count;
  wire [3*`ATK_CELL_W-1:0] ins_cell;
  wire [3*TQ_W-1:0] ins_tq;
  // verilator lint_on UNUSEDSIGNAL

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
      .expected          (expected),
      .prev_expected     (prev_expected_reg),
      .cur_session       (cur_session_reg),
      .prev_session      (prev_session_reg),
      .prev_valid        (prev_valid_reg),
      .started           (started_reg),
      .silent            (silent_reg),
      .owner_valid       (owner_valid),
      .owner_line        (owner_line),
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
      .claim_valid       (claim_valid),
      .claim_count       (claim_count),
      .head_rel          (head_rel),
      .head_before       (head_before),
      .pkt_open          (pkt_open),
      .pkt_current       (pkt_current_reg),
      .hb_pending        (hb_pending_reg),
      .held              (held_reg),
      .indexed           (indexed_reg),
      .dropped           (dropped_reg),
      .line_first        (first_bus),
      .line_count        (count_bus),
      .line_base         (base_bus),
      .line_dist         (line_dist),
      .line_cover        (line_cover),
      .coverer           (coverer_reg),
      .line_keys         (key_bus),
      .line_cells        (cell_bus),
      .line_times        (time_bus),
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

  // STATE UPDATE
  always @(posedge clk) begin : state_update
    integer i, j;
    if (rst) begin
      prev_expected_reg <= {SEQ_W{1'b0}};
      cur_session_reg <= {SESS_W{1'b0}};
      prev_session_reg <= {SESS_W{1'b0}};
      prev_valid_reg <= 1'b0;
      started_reg <= 1'b0;
      silent_reg <= 1'b0;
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
      prev_expected_reg <= prev_expected_next;
      cur_session_reg <= cur_session_next;
      prev_session_reg <= prev_session_next;
      prev_valid_reg <= prev_valid_next;
      started_reg <= started_next;
      silent_reg <= silent_next;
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
              dist_reg[i*LINES+j] <= pm2_rel[i*REFS+line_ref(i, j, 0)];
              dist_reg[j*LINES+i] <= -pm2_rel[i*REFS+line_ref(i, j, 0)];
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
        pkt_count_reg[i] <= in3_data[i][`ATK_EV_COUNT];
        pkt_tq_reg[i] <= in3_data[i][`ATK_EV_TQ];
        pkt_cell_reg[i] <= in3_data[i][`ATK_EV_CELL];
        line_key_reg[i] <= start_keys[i*IDX_W+:IDX_W];
      end
    end
  end

  // HELD PACKET FIELDS
  // A packet is held at its start or, past the carrier of expected, at a message.
  always @(*) begin : hold_fields
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      hold_keys[i*IDX_W+:IDX_W] = pkt3[i] ? start_keys[i*IDX_W+:IDX_W] : line_key_reg[i];
      hold_times[i*TQ_W+:TQ_W]  = pkt3[i] ? in3_data[i][`ATK_EV_TQ] : pkt_tq_reg[i];
    end
  end

  // OUTPUTS
  assign prev_expected = prev_expected_reg;
  assign key_base = key_base_reg;
  assign fresh = fresh_reg;
  assign next_ahead_valid = next_ahead_valid_reg;
  assign chg1_kind = chg1_kind_reg;
  assign chg2_kind = chg2_kind_reg;
  assign line_first = first_bus;
  assign line_count = count_bus;
  assign line_base = base_bus;
  assign line_keys = key_bus;
  assign line_cells = cell_bus;
  assign line_times = time_bus;
  assign pkt_current = pkt_current_reg;
  assign indexed = indexed_reg;

endmodule
