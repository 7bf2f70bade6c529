// Open hole, heartbeat mark, timeouts and gap and lost records of one feed.
`include "atk_defs.vh"

module atk_seq_holes #(
    parameter integer FEED   = 0,
    parameter integer SEQ_W  = 64,
    parameter integer REL_W  = 20,
    parameter integer WIDE_W = 24,
    parameter integer KEY_W  = 32
) (
    input wire clk,
    input wire rst,
    input wire [`ATK_TQ_W-1:0] now_tq,
    input wire [31:0] reorder_to,
    input wire [31:0] recover_to,
    input wire [6:0] window,
    input wire [SEQ_W-1:0] expected,
    input wire live_at_expected,
    // the delivering message of the cycle
    input wire win_valid,
    input wire [1:0] win_line,
    input wire signed [WIDE_W-1:0] win_dist,  // number minus expected
    input wire [SEQ_W-1:0] win_number,
    input wire [`ATK_TQ_W-1:0] win_tq,
    // the heartbeat taken in a cycle with no delivery
    input wire hb_valid,
    input wire [1:0] hb_line,
    input wire signed [REL_W-1:0] hb_dist,  // number minus expected
    input wire [SEQ_W-1:0] hb_number,
    input wire [`ATK_TQ_W-1:0] hb_tq,
    // head of the held index, registered from the state a cycle back
    input wire held_valid,  // head above expected
    input wire signed [REL_W-1:0] held_dist,  // head first number minus expected
    input wire [SEQ_W-1:0] held_number,
    input wire [1:0] held_line,
    input wire [`ATK_TQ_W-1:0] held_tq,
    input wire [2:0] ins_valid,  // packets entering the held index
    input wire [3*KEY_W-1:0] ins_key,
    input wire [3*`ATK_TQ_W-1:0] ins_tq,
    input wire [KEY_W-1:0] expected_key,  // expected in index keys
    input wire hold,  // no timeout step this cycle
    input wire force_loss,  // declare the hole lost now
    input wire [2:0] force_reason,
    input wire advance_valid,  // a release moved expected
    input wire signed [REL_W-1:0] advance_step,
    input wire [2:0] drop,  // DROP verdicts of reorder drops, by line
    input wire [2:0] drop_start,  // packet starts, by line
    input wire [3*SEQ_W-1:0] drop_first,
    input wire [3*`ATK_CNT16_W-1:0] drop_count,
    input wire [3*`ATK_PORT_W-1:0] drop_port,
    input wire [3*`ATK_TQ_W-1:0] drop_tq,
    input wire restart,  // a session starts
    input wire flushing,  // the old session is flushed, with the session reason
    input wire clear,  // feed disabled
    output wire immediate,
    output reg hole_open,
    output reg signed [REL_W-1:0] hole_dist,  // heartbeat mark minus expected
    output wire [SEQ_W-1:0] lost_mark,  // end of the hole plus one
    output wire signed [REL_W-1:0] lost_dist,  // lost_mark minus expected
    output wire lost_fire,  // expected moves to lost_mark unless busy
    output wire m_rec_valid,
    output wire [`ATK_RING_W-1:0] m_rec_ring,
    output wire [`ATK_REC_W-1:0] m_rec_data,
    output wire cnt_gap,
    output wire cnt_lost
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};
  localparam signed [WIDE_W-1:0] WIDE_MAX = {{(WIDE_W - REL_W) {1'b0}}, REL_MAX};
  localparam signed [WIDE_W-1:0] WIDE_MIN = {{(WIDE_W - REL_W) {1'b1}}, -REL_MAX};

  function automatic signed [REL_W-1:0] clamp_wide;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > WIDE_MAX) clamp_wide = REL_MAX;
      else if (value < WIDE_MIN) clamp_wide = -REL_MAX;
      else clamp_wide = value[REL_W-1:0];
    end
  endfunction

  function automatic signed [WIDE_W-1:0] widen;
    input signed [REL_W-1:0] value;
    begin
      widen = {{(WIDE_W - REL_W) {value[REL_W-1]}}, value};
    end
  endfunction

  // STATE
  reg [SEQ_W-1:0] mark;  // heartbeat mark
  reg reported_reg;  // a gap record covers expected
  reg signed [REL_W-1:0] reported_dist_reg;  // end of that gap record plus one minus expected
  wire reveal_valid;  // the timer holds the revealing time of the open hole
  wire [TQ_W-1:0] reveal_tq;
  wire [1:0] reveal_line;
  wire gap_due;
  wire lost_due;
  reg mark_load;
  reg mark_raise;
  reg hb_at_once;
  wire zero_timeouts;
  wire [2:0] loss_reason = zero_timeouts ? `ATK_LR_IMMEDIATE : `ATK_LR_WINDOW;

  // HOLE END
  // The hole ends below the lower of the heartbeat mark and the held head.
  wire head_below = held_valid && (!hole_open || held_dist < hole_dist);
  wire eff_open = hole_open || held_valid;
  wire signed [REL_W-1:0] eff_dist = head_below ? held_dist : hole_dist;
  wire [SEQ_W-1:0] eff_mark = head_below ? held_number : mark;

  // Timeouts do not act during a flush. A timeout or flush step waits for
  // room in the hole queue, and a window or quota loss does not.
  wire hole_busy;
  wire timed_loss = (lost_due && !flushing) || (force_loss && flushing);
  assign lost_fire = eff_open && reveal_valid && (timed_loss || force_loss) &&
      !live_at_expected && !hold && !(timed_loss && hole_busy);
  assign lost_mark = eff_mark;
  assign lost_dist = eff_dist;

  // EVENTS
  // A delivery goes first, then a heartbeat, then the timeouts.
  reg rec_push;
  reg rec_gap;
  reg rec_lost;
  reg [2:0] rec_reason;
  reg [SEQ_W-1:0] rec_next;
  reg [1:0] rec_line;
  reg [TQ_W-1:0] rec_tq;
  reg split_push;
  reg open_mid;
  reg reported_mid;
  reg signed [REL_W-1:0] dist_mid;
  reg signed [REL_W-1:0] reported_dist_mid;
  reg [SEQ_W-1:0] mark_mid;

  always @(*) begin : events
    rec_push = 1'b0;
    rec_gap = 1'b0;
    rec_lost = 1'b1;
    rec_reason = `ATK_LR_IMMEDIATE;
    rec_next = expected;
    rec_line = 2'd0;
    rec_tq = {TQ_W{1'b0}};
    split_push = 1'b0;
    open_mid = hole_open;
    reported_mid = reported_reg;
    dist_mid = hole_dist;
    reported_dist_mid = reported_dist_reg;
    mark_mid = mark;
    mark_load = 1'b0;
    mark_raise = 1'b0;
    hb_at_once = hb_valid && (immediate || hb_dist == REL_MAX);

    if (win_valid) begin
      // With the mark below the winner, the hole up to the mark and the rest
      // up to the winner are declared one after the other.
      if (win_dist > 0) begin
        rec_push = 1'b1;
        rec_gap = !reported_reg;
        rec_reason = loss_reason;
        rec_next = win_number;
        rec_line = win_line;
        rec_tq = win_tq;
        if (eff_open && reveal_valid) begin
          rec_line = reveal_line;
          rec_tq   = reveal_tq;
          if (win_dist >= widen(eff_dist)) rec_next = eff_mark;
          split_push = win_dist > widen(eff_dist);
        end
      end
      // a fill shrinks the hole and keeps its age
      dist_mid = clamp_wide(widen(hole_dist) - win_dist - 1);
      reported_dist_mid = clamp_wide(widen(reported_dist_reg) - win_dist - 1);
      if (dist_mid <= 0) open_mid = 1'b0;
      if (reported_dist_mid <= 0) reported_mid = 1'b0;
    end else if (advance_valid) begin
      dist_mid = clamp_wide(widen(hole_dist) - widen(advance_step));
      reported_dist_mid = clamp_wide(widen(reported_dist_reg) - widen(advance_step));
      if (dist_mid <= 0) open_mid = 1'b0;
      if (reported_dist_mid <= 0) reported_mid = 1'b0;
    end else if (hb_at_once) begin
      // A heartbeat too far above expected for the distance registers is
      // declared at once even with a timeout set, because its hole could not
      // be tracked.
      rec_push = 1'b1;
      rec_gap = !reported_reg;
      rec_reason = loss_reason;
      rec_next = hb_number;
      rec_line = hb_line;
      rec_tq = hb_tq;
      open_mid = 1'b0;
      reported_mid = 1'b0;
    end else if (hb_valid) begin
      mark_load = !hole_open;
      mark_raise = hole_open;
      open_mid = 1'b1;
      dist_mid = hb_dist;
      mark_mid = hb_number;
    end else if (lost_fire) begin
      rec_push = 1'b1;
      rec_gap = !reported_reg;
      rec_reason = (lost_due && !flushing) ? `ATK_LR_TIMEOUT : force_reason;
      rec_next = eff_mark;
      rec_line = reveal_line;
      rec_tq = reveal_tq;
      dist_mid = clamp_wide(widen(hole_dist) - widen(eff_dist));
      open_mid = hole_open && dist_mid > 0;
      // A gap record that ran past the head keeps its rest reported.
      reported_dist_mid = clamp_wide(widen(reported_dist_reg) - widen(eff_dist));
      reported_mid = reported_reg && reported_dist_mid > 0;
    end else if (eff_open && reveal_valid && gap_due && !reported_reg && !live_at_expected && !hold &&
                 !flushing && !hole_busy) begin
      rec_push = 1'b1;
      rec_gap = 1'b1;
      rec_lost = 1'b0;
      rec_next = eff_mark;
      rec_line = reveal_line;
      rec_tq = reveal_tq;
      reported_mid = 1'b1;
      reported_dist_mid = eff_dist;
    end
  end

  always @(posedge clk) begin : state
    if (rst) begin
      hole_open <= 1'b0;
      reported_reg <= 1'b0;
      hole_dist <= {REL_W{1'b0}};
      reported_dist_reg <= {REL_W{1'b0}};
      mark <= {SEQ_W{1'b0}};
    end else begin
      hole_open <= open_mid && !restart && !clear;
      reported_reg <= reported_mid && !restart && !clear;
      hole_dist <= dist_mid;
      reported_dist_reg <= reported_dist_mid;
      mark <= mark_mid;
    end
  end

  atk_seq_hole_timer #(
      .KEY_W(KEY_W)
  ) u_timer (
      .clk          (clk),
      .rst          (rst),
      .now_tq       (now_tq),
      .reorder_to   (reorder_to),
      .recover_to   (recover_to),
      .window       (window),
      .mark_load    (mark_load),
      .mark_raise   (mark_raise),
      .mark_tq      (hb_tq),
      .mark_line    (hb_line),
      .mark_open    (hole_open),
      .ins_valid    (ins_valid),
      .ins_key      (ins_key),
      .ins_tq       (ins_tq),
      .expected_key (expected_key),
      .head_above   (held_valid),
      .head_tq      (held_tq),
      .head_line    (held_line),
      .restart      (restart),
      .flushing     (flushing),
      .clear        (clear),
      .immediate    (immediate),
      .zero_timeouts(zero_timeouts),
      .reveal_valid (reveal_valid),
      .reveal_tq    (reveal_tq),
      .reveal_line  (reveal_line),
      .gap_due      (gap_due),
      .lost_due     (lost_due)
  );

  // RECORDS
  atk_seq_records #(
      .FEED (FEED),
      .SEQ_W(SEQ_W)
  ) u_records (
      .clk        (clk),
      .rst        (rst),
      .hole       (rec_push),
      .hole_gap   (rec_gap),
      .hole_lost  (rec_lost),
      .hole_reason(rec_reason),
      .hole_first (expected),
      .hole_next  (rec_next),
      .hole_line  (rec_line),
      .hole_tq    (rec_tq),
      .more       (split_push),
      .more_gap   (1'b1),
      .more_reason(`ATK_LR_WINDOW),
      .more_first (eff_mark),
      .more_next  (win_number),
      .more_line  (win_line),
      .more_tq    (win_tq),
      .drop       (drop),
      .drop_start (drop_start),
      .drop_first (drop_first),
      .drop_count (drop_count),
      .drop_port  (drop_port),
      .drop_tq    (drop_tq),
      .m_rec_valid(m_rec_valid),
      .m_rec_ring (m_rec_ring),
      .m_rec_data (m_rec_data),
      .cnt_gap    (cnt_gap),
      .cnt_lost   (cnt_lost),
      .hole_busy  (hole_busy)
  );

endmodule
