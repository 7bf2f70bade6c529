// Release of the held head, window admission, forced losses and session flush of one feed.
`include "atk_defs.vh"

module atk_seq_release #(
    parameter integer SEQ_W = 64,
    parameter integer IDX_W = 32
) (
    input wire clk,
    input wire rst,
    input wire feed_enable,
    input wire reorder_on,
    input wire [6:0] window,
    // held head and the entry behind it
    input wire head_valid,
    input wire head_old,
    input wire [IDX_W-1:0] head_key,
    input wire signed [IDX_W-1:0] head_ahead,  // head first number minus expected
    input wire [`ATK_CNT16_W-1:0] head_count,
    input wire [`ATK_CELL_W-1:0] head_cell,
    input wire [1:0] head_line,
    input wire head_arriving,
    input wire head_trunc,
    input wire next_valid,
    input wire next_old,
    input wire [IDX_W-1:0] next_key,
    input wire stage_empty,
    input wire [6:0] index_used,
    // decision
    input wire ahead_known,  // head_ahead holds for the head of this cycle
    input wire [IDX_W-1:0] expected_key,  // expected as an index key
    input wire quiet,
    input wire owner_open,
    input wire [1:0] owner_line,
    input wire [2:0] end3,
    input wire [2:0] line_room,
    input wire [2:0] line_ticketed,
    input wire [2:0] hold_request,
    input wire [3*IDX_W-1:0] start_keys,  // first numbers of the packet starts as index keys
    input wire [2:0] refused,
    input wire session_change,
    input wire hole_open,
    // session flush
    input wire flush_start,  // a session change with old entries or a mark above expected
    input wire flush_takeback,  // the new session is the previous one taken back
    input wire [SEQ_W-1:0] flush_target,  // expected number of the new session
    input wire flush_end,  // the decision ends the flush in this cycle
    output reg flush,
    output wire flush_ready,  // nothing of the old session is left
    output reg flush_prev,  // the flush ends by taking the previous session back
    output reg [SEQ_W-1:0] flush_expected,
    // release
    output reg idx_pop,
    output reg rel_valid,
    output reg [`ATK_PO_W-1:0] rel_data,
    output reg release_take,
    output reg [`ATK_CNT16_W:0] release_step,
    output reg release_unindex,
    output reg look_ahead,  // the next head's distance is look_ahead_dist
    output reg signed [IDX_W-1:0] look_ahead_dist,
    // window
    output reg [2:0] admit,
    output reg [2:0] drop_mark,
    output reg [1:0] held_total,
    output reg force_loss,
    output reg [2:0] force_reason
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;

  // During a flush the old session's entries are released against the old
  // expected number, and the new session's entries behind them wait.
  wire head_live = head_valid && head_old == flush;
  wire flush_now = flush || flush_start;  // packet starts of this cycle are new-session packets

  // A packet start is placed against the head by its key, which does not
  // move with expected, so a head distance that lags a delivery or a release
  // cannot put it on the wrong side.
  function automatic above_head;
    input [IDX_W-1:0] key;
    input [IDX_W-1:0] low_key;
    begin
      above_head = key > low_key;
    end
  endfunction

  // RELEASE STEP
  // One head a cycle leaves the index. The head distance is registered from
  // a cycle in which nothing moved, or is the look-ahead of the release or
  // pass just before, which the entry behind the head gives. The head waits
  // for the insert stage to drain, except past the window, where the stage
  // holds a packet admitted above the head that can drain only once a full
  // index has let the head go.
  wire stage_clear = stage_empty || index_used > window;

  // A head whose last number is below expected is passed. The test is made
  // on keys, but waits like a release for the registered head distance, which
  // the decision reads, to belong to the head. Beside an open owner only a
  // head still arriving is passed, because an ended one sends its outcome at
  // once, and outcomes queued behind the owner's can fill a line queue.
  wire [IDX_W:0] head_end_key = {1'b0, head_key} + {{(IDX_W - CNT_W + 1) {1'b0}}, head_count};
  wire head_passed = head_end_key <= {1'b0, expected_key};

  always @(*) begin : release_head
    reg [CNT_W-1:0] head_offset;
    reg step_free;
    reg live;
    head_offset = -head_ahead[CNT_W-1:0];
    idx_pop = 1'b0;
    rel_valid = 1'b0;
    rel_data = {`ATK_PO_W{1'b0}};
    release_take = 1'b0;
    release_step = {(CNT_W + 1) {1'b0}};
    release_unindex = 1'b0;
    look_ahead = 1'b0;
    look_ahead_dist = $signed(next_key - expected_key);
    live = feed_enable && reorder_on && head_live;
    step_free = head_valid && stage_clear && !(flush && !head_old) && line_room[head_line] &&
        !end3[head_line] && !line_ticketed[head_line];
    rel_data[`ATK_PO_CELL] = head_cell;
    rel_data[`ATK_PO_RECOVERED] = head_line == `ATK_LINE_R;
    rel_data[`ATK_PO_LINE] = head_line;
    rel_data[`ATK_PO_TRUNC] = head_trunc;
    if (step_free && (!live || head_passed && ahead_known) &&
        (quiet && !owner_open || live && owner_open && head_arriving)) begin
      // passed, the outcome frees the packet now or at its end
      idx_pop = 1'b1;
      rel_valid = !head_arriving;
      release_unindex = head_arriving;
    end else if (step_free && live && ahead_known && !owner_open && quiet && head_ahead <= 0 &&
                 !head_arriving) begin
      release_take = 1'b1;
      idx_pop = 1'b1;
      rel_valid = 1'b1;
      release_step = {1'b0, head_count} - {1'b0, head_offset};
      rel_data[`ATK_PO_FIRST] = head_offset;
      rel_data[`ATK_PO_COUNT] = release_step[CNT_W-1:0];
      rel_data[`ATK_PO_HELD] = 1'b1;
      look_ahead_dist = $signed(next_key - head_key) - $signed({16'd0, head_count});
    end
    // Expected moves only with a release here, so the entry behind gives the
    // next head distance. A pass beside a delivery leaves it to the register.
    look_ahead = idx_pop && quiet && stage_empty && live && next_valid && next_old == head_old;
  end

  // WINDOW
  // An early packet is held when the window has room. Above an ended head
  // the holes below the head are declared lost and the head released, and
  // the packet takes its slot. Above a head still arriving it is a reorder
  // drop. During a flush a packet that finds no room is a reorder drop.
  //
  // The head here is the lowest of the index head, the packets still in the
  // insert stage and the starts admitted earlier in the cycle. The stage is
  // not visible, so the lowest key admitted since the stage was last empty
  // stands for it. That packet is still arriving until its line's END, which
  // can come in the cycle after its start.
  reg force_window;
  reg [1:0] force_count;
  reg [1:0] force_owed_reg;  // starts admitted past the window whose head is not yet released
  reg [2:0] force_owed_next;
  wire owner_stays = owner_open && !end3[owner_line];  // ends of the cycle come before its starts
  reg stage_low_valid_reg;
  reg [IDX_W-1:0] stage_low_key_reg;
  reg [1:0] stage_low_line_reg;
  reg stage_low_ended_reg;
  reg stage_low_valid_next;
  reg [IDX_W-1:0] stage_low_key_next;
  reg [1:0] stage_low_line_next;
  reg stage_low_ended_next;

  always @(*) begin : admission
    integer i;
    reg [6:0] room_used;
    reg [IDX_W-1:0] start_key;
    reg low_valid;
    reg [IDX_W-1:0] low_key;
    reg low_arriving;
    reg owed_room;
    room_used = index_used;
    admit = 3'b000;
    drop_mark = 3'b000;
    held_total = 2'd0;
    force_window = 1'b0;
    force_count = 2'd0;
    low_valid = head_live;
    low_key = head_key;
    low_arriving = head_arriving && !end3[head_line];
    if (stage_low_valid_reg && !stage_empty && !flush_now &&
        (!low_valid || stage_low_key_reg < low_key)) begin
      low_valid = 1'b1;
      low_key = stage_low_key_reg;
      low_arriving = !stage_low_ended_reg && !end3[stage_low_line_reg];
    end
    stage_low_valid_next = stage_low_valid_reg && !stage_empty;
    stage_low_key_next   = stage_low_key_reg;
    stage_low_line_next  = stage_low_line_reg;
    stage_low_ended_next = stage_low_ended_reg || end3[stage_low_line_reg];
    for (i = 0; i < LINES; i = i + 1) begin
      start_key = start_keys[i*IDX_W+:IDX_W];
      owed_room = {1'b0, force_owed_reg} + {1'b0, force_count} < 3'd3;
      if (hold_request[i]) begin
        if (room_used < window) begin
          room_used  = room_used + 1'b1;
          held_total = held_total + 1'b1;
          admit[i]   = 1'b1;
        end else if (flush_now) begin
          drop_mark[i] = 1'b1;
        end else if (low_valid && !low_arriving && !owner_stays && owed_room &&
                     above_head(start_key, low_key)) begin
          force_window = 1'b1;
          force_count = force_count + 1'b1;
          held_total = held_total + 1'b1;
          admit[i] = 1'b1;
        end else if (owner_stays || low_valid && above_head(start_key, low_key)) begin
          drop_mark[i] = 1'b1;
        end
      end
      if (admit[i] && !flush_now) begin
        if (!low_valid || start_key < low_key) begin
          low_valid = 1'b1;
          low_key = start_key;
          low_arriving = 1'b1;
        end
        if (!stage_low_valid_next || start_key < stage_low_key_next) begin
          stage_low_valid_next = 1'b1;
          stage_low_key_next   = start_key;
          stage_low_line_next  = i[1:0];
          stage_low_ended_next = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    stage_low_key_reg  <= stage_low_key_next;
    stage_low_line_reg <= stage_low_line_next;
    if (rst || !feed_enable || session_change || flush_now) begin
      stage_low_valid_reg <= 1'b0;
      stage_low_ended_reg <= 1'b0;
    end else begin
      stage_low_valid_reg <= stage_low_valid_next;
      stage_low_ended_reg <= stage_low_ended_next;
    end
  end

  // Every start admitted past the window is owed one head, and any head that
  // leaves pays for one. The stage holds the owed starts, so at most three
  // can wait. A flush or a disable pops every old entry, which settles the
  // count, and an empty index owes nothing.
  always @(*) begin
    force_owed_next = {1'b0, force_owed_reg} + {1'b0, force_count};
    if (idx_pop && force_owed_next != 3'd0) force_owed_next = force_owed_next - 1'b1;
    if (index_used == 7'd0 && force_count == 2'd0) force_owed_next = 3'd0;
  end

  always @(posedge clk) begin
    if (rst) force_owed_reg <= 2'd0;
    else force_owed_reg <= force_owed_next[1:0];
  end

  // FORCED LOSSES
  // Holes below the head are declared lost one after the other. A quota
  // refusal of the session does the same.
  reg force_next;
  reg [2:0] force_reason_next;

  always @(*) begin : force_step
    force_next = force_loss;
    force_reason_next = force_reason;
    // Stop once the head carries expected, tested on keys because an empty
    // head can be passed before the registered distance has caught up, and
    // the next head must not be taken for it.
    if (!head_live || head_key <= expected_key) force_next = 1'b0;
    if (force_window && head_key > expected_key) begin
      force_next = 1'b1;
      force_reason_next = `ATK_LR_WINDOW;
    end
    // Starts admitted above the head in consecutive cycles can each count on
    // the same ended head, so the losses go on, head by head, until every
    // such start has had a head released for it.
    if (force_owed_reg != 2'd0 && head_live && head_key > expected_key && !force_loss && !flush_now) begin
      force_next = 1'b1;
      force_reason_next = `ATK_LR_WINDOW;
    end
    if (refused != 3'b000 && reorder_on && !flush_now && head_live && !owner_open &&
        head_key > expected_key && !force_next) begin
      force_next = 1'b1;
      force_reason_next = `ATK_LR_QUOTA;
    end
    if (!feed_enable || session_change) force_next = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      force_loss   <= 1'b0;
      force_reason <= `ATK_LR_WINDOW;
    end else begin
      force_loss   <= force_next;
      force_reason <= force_reason_next;
    end
  end

  // SESSION FLUSH
  // The old session keeps expected while its holes are declared lost with
  // the session reason and its entries are released, one step a cycle. Old
  // entries still in the insert stage at the change reach the index within
  // three cycles, so the flush lasts at least that long.
  reg [1:0] flush_wait_reg;

  assign flush_ready = flush && flush_wait_reg == 2'd0 && !(head_valid && head_old) && !hole_open;

  always @(posedge clk) begin
    if (rst) begin
      flush <= 1'b0;
      flush_wait_reg <= 2'd0;
      flush_prev <= 1'b0;
      flush_expected <= {SEQ_W{1'b0}};
    end else begin
      if (flush_start) begin
        flush_prev <= flush_takeback;
        flush_expected <= flush_target;
      end
      flush <= feed_enable && (flush_start || (flush && !flush_end));
      if (flush_start) flush_wait_reg <= 2'd3;
      else if (flush_wait_reg != 2'd0) flush_wait_reg <= flush_wait_reg - 1'b1;
    end
  end

endmodule
