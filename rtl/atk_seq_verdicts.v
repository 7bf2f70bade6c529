// First-arrival verdicts of one feed's messages against the lines' cursors.
`include "atk_defs.vh"

module atk_seq_verdicts #(
    parameter integer SLOT_W = 7
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                feed_enable,
    // messages and ends, two cycles after the port
    input  wire [         2:0] msg_valid,
    input  wire [         2:0] msg_ctx,
    input  wire [         2:0] msg_drop,
    input  wire [         2:0] msg_far,
    input  wire [        98:0] msg_key,
    input  wire [         2:0] end_valid,
    // packet starts as the index took them, four cycles after the port, in
    // the stage of the packet's first message at the earliest
    input  wire [         2:0] start_valid,
    input  wire [         2:0] start_drop,        // stale, fault or not admitted to the index
    input  wire [         2:0] start_held,
    // loss of a start or a refusal of this cycle, ahead of R + 1
    input  wire                front_ctx,
    input  wire                loss_valid,
    input  wire [        32:0] loss_to,
    // cursors found by the coverage search, three cycles after the port
    input  wire [         2:0] found_valid,
    input  wire [         2:0] found_head,
    input  wire [3*SLOT_W-1:0] found_slot,
    input  wire [        98:0] found_hi,
    input  wire [         2:0] found_next_valid,
    input  wire [3*SLOT_W-1:0] found_next_slot,
    input  wire [        98:0] found_next_lo,
    input  wire [        98:0] found_next_hi,
    input  wire [         2:0] found_ctx,
    input  wire [        98:0] found_key,
    // expected numbers, and R + 1 after the losses of earlier cycles
    input  wire [        65:0] expected_key,
    input  wire [        65:0] run_key,
    // first interval of each context
    input  wire [         1:0] first_valid,
    input  wire [2*SLOT_W-1:0] first_slot,
    input  wire [        65:0] first_lo,
    input  wire [        65:0] first_hi,
    // interval after each line's walk target
    output reg  [3*SLOT_W-1:0] walk_from,
    input  wire [         2:0] after_valid,
    input  wire [3*SLOT_W-1:0] after_slot,
    input  wire [        98:0] after_lo,
    input  wire [        98:0] after_hi,
    // free slots for new intervals, one a line
    input  wire [         2:0] spare_valid,
    input  wire [3*SLOT_W-1:0] spare_slot,
    // list changes of this cycle
    output reg  [         2:0] grow_valid,
    output reg  [3*SLOT_W-1:0] grow_slot,
    output reg  [        98:0] grow_hi,
    output reg  [         2:0] make_valid,
    output reg  [         2:0] make_ctx,
    output reg  [         2:0] make_after_head,
    output reg  [3*SLOT_W-1:0] make_after,
    output reg  [         2:0] make_next_valid,
    output reg  [3*SLOT_W-1:0] make_next,
    output reg  [        98:0] make_key,
    // intervals the cursors stand in
    output reg  [         2:0] held_valid,
    output reg  [3*SLOT_W-1:0] held_slot,
    // packet ends, at the verdict stage
    output reg  [         2:0] close_valid,
    output reg  [         2:0] close_slot_valid,
    output reg  [3*SLOT_W-1:0] close_slot,        // interval holding the last message
    output reg  [         2:0] close_first,       // a first copy was received
    // verdicts, ATK_SEQ_LAT cycles after the MSG event
    output reg  [         2:0] m_vd_valid,
    output reg  [         5:0] m_vd_data,
    output reg  [         1:0] cnt_delivered,
    output reg  [         1:0] cnt_duplicate
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;

  `include "atk_seq_key.vh"

  // VERDICT STAGE INPUTS
  reg [LINES-1:0] msg_valid_reg;
  reg [LINES-1:0] msg_ctx_reg;
  reg [LINES-1:0] msg_drop_reg;
  reg [LINES-1:0] msg_far_reg;
  reg [K_W-1:0] msg_key_reg[0:LINES-1];
  reg [LINES-1:0] end_valid_reg;

  always @(posedge clk) begin : stage
    integer line;
    msg_valid_reg <= rst ? {LINES{1'b0}} : msg_valid;
    end_valid_reg <= rst ? {LINES{1'b0}} : end_valid;
    msg_ctx_reg   <= msg_ctx;
    msg_drop_reg  <= msg_drop;
    msg_far_reg   <= msg_far;
    for (line = 0; line < LINES; line = line + 1) msg_key_reg[line] <= msg_key[line*K_W+:K_W];
  end

  // LINE STATE
  reg [LINES-1:0] drop_reg;  // packet takes DROP verdicts
  reg [LINES-1:0] held_reg;
  reg [LINES-1:0] got_first_reg;

  // CURSORS
  // A cursor is the interval that holds the line's last number and the
  // interval after it. A head cursor stands below the expected number and
  // reads the context's first interval.
  reg [LINES-1:0] head_reg;
  reg [SLOT_W-1:0] cur_slot_reg[0:LINES-1];
  reg [K_W-1:0] cur_hi_reg[0:LINES-1];
  reg [LINES-1:0] nxt_valid_reg;
  reg [SLOT_W-1:0] nxt_slot_reg[0:LINES-1];
  reg [K_W-1:0] nxt_lo_reg[0:LINES-1];
  reg [K_W-1:0] nxt_hi_reg[0:LINES-1];
  reg [LINES-1:0] cur_ctx_reg;
  reg [LINES-1:0] pending_reg;  // installed, first message not yet taken
  reg [K_W-1:0] pending_key_reg[0:LINES-1];

  // effective cursor, a head or a dead interval read as the head
  reg [LINES-1:0] eff_head;
  reg [K_W-1:0] eff_hi[0:LINES-1];
  reg [LINES-1:0] eff_nxt_valid;
  reg [SLOT_W-1:0] eff_nxt_slot[0:LINES-1];
  reg [K_W-1:0] eff_nxt_lo[0:LINES-1];
  reg [K_W-1:0] eff_nxt_hi[0:LINES-1];
  reg [K_W-1:0] expected_of[0:LINES-1];
  reg [K_W-1:0] run_of[0:LINES-1];

  always @(*) begin : effective
    integer line;
    reg ctx;
    reg [K_W-1:0] expected;
    reg dead;
    for (line = 0; line < LINES; line = line + 1) begin
      ctx = msg_valid_reg[line] ? msg_ctx_reg[line] : cur_ctx_reg[line];
      expected = expected_key[ctx*K_W+:K_W];
      expected_of[line] = expected;
      run_of[line] = run_key[ctx*K_W+:K_W];
      dead = below_key(cur_hi_reg[line] + 1'b1, expected);
      eff_head[line] = head_reg[line] || dead;
      if (eff_head[line]) begin
        eff_hi[line] = expected - 1'b1;
        eff_nxt_valid[line] = first_valid[ctx];
        eff_nxt_slot[line] = first_slot[ctx*SLOT_W+:SLOT_W];
        eff_nxt_lo[line] = first_lo[ctx*K_W+:K_W];
        eff_nxt_hi[line] = first_hi[ctx*K_W+:K_W];
      end else begin
        eff_hi[line] = cur_hi_reg[line];
        eff_nxt_valid[line] = nxt_valid_reg[line];
        eff_nxt_slot[line] = nxt_slot_reg[line];
        eff_nxt_lo[line] = nxt_lo_reg[line];
        eff_nxt_hi[line] = nxt_hi_reg[line];
      end
      walk_from[line*SLOT_W+:SLOT_W] = eff_nxt_slot[line];
    end
  end

  // A start decided in this cycle applies to the message of this stage.
  wire [LINES-1:0] drop_now = (start_valid & start_drop) | (~start_valid & drop_reg);
  wire [LINES-1:0] held_now = (start_valid & start_held) | (~start_valid & held_reg);

  // DECISION
  // Lines are taken in order A, B, R, so a number that an earlier line takes
  // as a first copy in this cycle is a duplicate for the later lines, and
  // those lines follow the earlier line's cursor. A number between the
  // cursor's intervals and below R + 1 was declared lost and not yet
  // skipped by E. It is a duplicate and the cursor stays. Starts are decided
  // a cycle behind the messages of their port cycle, so a loss declared by a
  // start in this cycle already counts.
  reg [LINES-1:0] is_first;
  reg [LINES-1:0] is_dup;
  reg [LINES-1:0] is_drop;
  reg [LINES-1:0] do_grow_cur;
  reg [LINES-1:0] do_grow_nxt;
  reg [LINES-1:0] do_make;
  reg [LINES-1:0] do_walk;
  reg [LINES-1:0] do_head;
  reg [1:0] follow[0:LINES-1];
  reg [LINES-1:0] follows;

  always @(*) begin : decide
    integer line;
    integer other;
    reg [K_W-1:0] key;
    reg below;
    reg in_cur;
    reg walk;
    reg walk_dup;
    reg taken;
    reg lost;
    for (line = 0; line < LINES; line = line + 1) begin
      key = msg_key_reg[line];
      below = msg_far_reg[line] || below_key(key, expected_of[line]);
      in_cur = !below_key(eff_hi[line], key);
      walk = eff_nxt_valid[line] && key == eff_nxt_lo[line];
      walk_dup = walk && !below_key(eff_nxt_hi[line], key);
      taken = 1'b0;
      follow[line] = 2'd0;
      for (other = 0; other < line; other = other + 1) begin
        if (is_first[other] && msg_ctx_reg[other] == msg_ctx_reg[line] && msg_key_reg[other] == key) begin
          taken = 1'b1;
          follow[line] = other[1:0];
        end
      end
      is_drop[line] = msg_valid_reg[line] && (msg_drop_reg[line] || drop_now[line]);
      lost = below_key(key, run_of[line]) ||
          (loss_valid && msg_ctx_reg[line] == front_ctx && below_key(key, loss_to));
      is_first[line] = msg_valid_reg[line] && !is_drop[line] && !below && !in_cur && !walk_dup && !taken && !lost;
      is_dup[line] = msg_valid_reg[line] && !is_drop[line] && !is_first[line];
      follows[line] = is_dup[line] && !below && !in_cur && !walk_dup && taken;
      do_walk[line] = msg_valid_reg[line] && !is_drop[line] && !below && !in_cur && walk && !taken;
      do_grow_nxt[line] = is_first[line] && walk;
      do_grow_cur[line] = is_first[line] && !walk && !eff_head[line] && key == cur_hi_reg[line] + 1'b1;
      do_make[line] = is_first[line] && !walk && !do_grow_cur[line];
      do_head[line] = msg_valid_reg[line] && !is_drop[line] && below && (eff_head[line] || !in_cur);
    end
  end

  // NEW INTERVALS
  // Intervals made after one predecessor in one cycle are chained in number
  // order.
  reg [LINES-1:0] pred_head;
  reg [SLOT_W-1:0] pred_slot[0:LINES-1];
  reg [LINES-1:0] link_after_make;
  reg [1:0] link_after_line[0:LINES-1];
  reg [LINES-1:0] next_is_make;
  reg [1:0] next_make_line[0:LINES-1];

  reg [LINES-1:0] key_above[0:LINES-1];  // key_above[a][b]: a's key above b's

  always @(*) begin : chain
    integer line;
    integer other;
    reg same;
    for (line = 0; line < LINES; line = line + 1) begin
      pred_head[line] = eff_head[line];
      pred_slot[line] = cur_slot_reg[line];
      for (other = 0; other < LINES; other = other + 1)
      key_above[line][other] = below_key(msg_key_reg[other], msg_key_reg[line]);
    end
    for (line = 0; line < LINES; line = line + 1) begin
      link_after_make[line] = 1'b0;
      link_after_line[line] = 2'd0;
      next_is_make[line] = 1'b0;
      next_make_line[line] = 2'd0;
      for (other = 0; other < LINES; other = other + 1) begin
        same = other != line && do_make[other] && msg_ctx_reg[other] == msg_ctx_reg[line] &&
            pred_head[other] == pred_head[line] &&
            (pred_head[line] || pred_slot[other] == pred_slot[line]);
        if (same && below_key(
                msg_key_reg[other], msg_key_reg[line]
            ) && (!link_after_make[line] || below_key(
                msg_key_reg[link_after_line[line]], msg_key_reg[other]
            ))) begin
          link_after_make[line] = 1'b1;
          link_after_line[line] = other[1:0];
        end
        if (same && below_key(
                msg_key_reg[line], msg_key_reg[other]
            ) && (!next_is_make[line] || below_key(
                msg_key_reg[other], msg_key_reg[next_make_line[line]]
            ))) begin
          next_is_make[line]   = 1'b1;
          next_make_line[line] = other[1:0];
        end
      end
    end
  end

  reg [LINES*K_W-1:0] make_next_lo;
  reg [K_W-1:0] make_next_hi[0:LINES-1];

  always @(*) begin : changes
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      make_next_hi[line] = next_is_make[line] ? msg_key_reg[next_make_line[line]] : eff_nxt_hi[line];
      grow_valid[line] = do_grow_cur[line] || do_grow_nxt[line];
      grow_slot[line*SLOT_W+:SLOT_W] = do_grow_nxt[line] ? eff_nxt_slot[line] : cur_slot_reg[line];
      grow_hi[line*K_W+:K_W] = msg_key_reg[line];
      make_valid[line] = do_make[line];
      make_ctx[line] = msg_ctx_reg[line];
      make_key[line*K_W+:K_W] = msg_key_reg[line];
      make_after_head[line] = pred_head[line] && !link_after_make[line];
      make_after[line*SLOT_W+:SLOT_W] = link_after_make[line] ?
          spare_slot[link_after_line[line]*SLOT_W+:SLOT_W] : pred_slot[line];
      if (next_is_make[line]) begin
        make_next_valid[line] = 1'b1;
        make_next[line*SLOT_W+:SLOT_W] = spare_slot[next_make_line[line]*SLOT_W+:SLOT_W];
        make_next_lo[line*K_W+:K_W] = msg_key_reg[next_make_line[line]];
      end else begin
        make_next_valid[line] = eff_nxt_valid[line];
        make_next[line*SLOT_W+:SLOT_W] = eff_nxt_slot[line];
        make_next_lo[line*K_W+:K_W] = eff_nxt_lo[line];
      end
    end
  end

  // CURSOR NEXT STATE
  // Each line's own step first, then the list changes of this cycle as every
  // cursor sees them.
  reg [LINES-1:0] own_head;
  reg [SLOT_W-1:0] own_cur[0:LINES-1];
  reg [K_W-1:0] own_hi[0:LINES-1];
  reg [LINES-1:0] own_nxt_valid;
  reg [SLOT_W-1:0] own_nxt[0:LINES-1];
  reg [K_W-1:0] own_nxt_lo[0:LINES-1];
  reg [K_W-1:0] own_nxt_hi[0:LINES-1];

  reg [LINES-1:0] new_head;
  reg [SLOT_W-1:0] new_cur[0:LINES-1];
  reg [K_W-1:0] new_hi[0:LINES-1];
  reg [LINES-1:0] new_nxt_valid;
  reg [SLOT_W-1:0] new_nxt[0:LINES-1];
  reg [K_W-1:0] new_nxt_lo[0:LINES-1];
  reg [K_W-1:0] new_nxt_hi[0:LINES-1];

  always @(*) begin : own_step
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      own_head[line] = head_reg[line];
      own_cur[line] = cur_slot_reg[line];
      own_hi[line] = cur_hi_reg[line];
      own_nxt_valid[line] = nxt_valid_reg[line];
      own_nxt[line] = nxt_slot_reg[line];
      own_nxt_lo[line] = nxt_lo_reg[line];
      own_nxt_hi[line] = nxt_hi_reg[line];
      if (do_walk[line]) begin
        own_head[line] = 1'b0;
        own_cur[line] = eff_nxt_slot[line];
        own_hi[line] = do_grow_nxt[line] ? msg_key_reg[line] : eff_nxt_hi[line];
        own_nxt_valid[line] = after_valid[line];
        own_nxt[line] = after_slot[line*SLOT_W+:SLOT_W];
        own_nxt_lo[line] = after_lo[line*K_W+:K_W];
        own_nxt_hi[line] = after_hi[line*K_W+:K_W];
      end else if (do_grow_cur[line]) begin
        own_hi[line] = msg_key_reg[line];
      end else if (do_make[line]) begin
        own_head[line] = 1'b0;
        own_cur[line] = spare_slot[line*SLOT_W+:SLOT_W];
        own_hi[line] = msg_key_reg[line];
        own_nxt_valid[line] = make_next_valid[line];
        own_nxt[line] = make_next[line*SLOT_W+:SLOT_W];
        own_nxt_lo[line] = make_next_lo[line*K_W+:K_W];
        own_nxt_hi[line] = make_next_hi[line];
      end else if (do_head[line]) begin
        own_head[line] = 1'b1;
      end else if (!head_reg[line] && eff_head[line]) begin
        own_head[line] = 1'b1;
      end
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (follows[line]) begin
        own_head[line] = own_head[follow[line]];
        own_cur[line] = own_cur[follow[line]];
        own_hi[line] = own_hi[follow[line]];
        own_nxt_valid[line] = own_nxt_valid[follow[line]];
        own_nxt[line] = own_nxt[follow[line]];
        own_nxt_lo[line] = own_nxt_lo[follow[line]];
        own_nxt_hi[line] = own_nxt_hi[follow[line]];
      end
    end
  end

  // a cursor as the list changes of this cycle leave it
  localparam integer CURSOR_W = K_W + 1 + SLOT_W + K_W + K_W;  // hi, next

  function automatic [CURSOR_W-1:0] apply_changes;
    input [SLOT_W-1:0] cur;
    input is_head;
    input [CURSOR_W-1:0] cursor;
    input [LINES-1:0] grows;
    input [LINES*SLOT_W-1:0] grow_slots;
    input [LINES*K_W-1:0] grow_his;
    input [LINES-1:0] makes;
    input [LINES-1:0] makes_after_head;
    input [LINES*SLOT_W-1:0] makes_after;
    input [LINES*SLOT_W-1:0] made_slots;
    input [LINES*K_W-1:0] made_keys;
    integer other;
    reg [K_W-1:0] hi;
    reg nxt_valid;
    reg [SLOT_W-1:0] nxt;
    reg [K_W-1:0] nxt_lo;
    reg [K_W-1:0] nxt_hi;
    begin
      {hi, nxt_valid, nxt, nxt_lo, nxt_hi} = cursor;
      for (other = 0; other < LINES; other = other + 1) begin
        if (grows[other] && !is_head && grow_slots[other*SLOT_W+:SLOT_W] == cur)
          hi = grow_his[other*K_W+:K_W];
        if (grows[other] && nxt_valid && grow_slots[other*SLOT_W+:SLOT_W] == nxt)
          nxt_hi = grow_his[other*K_W+:K_W];
      end
      for (other = 0; other < LINES; other = other + 1) begin
        if (makes[other] && !is_head && !makes_after_head[other] && makes_after[other*SLOT_W+:SLOT_W] == cur) begin
          nxt_valid = 1'b1;
          nxt = made_slots[other*SLOT_W+:SLOT_W];
          nxt_lo = made_keys[other*K_W+:K_W];
          nxt_hi = made_keys[other*K_W+:K_W];
        end
      end
      apply_changes = {hi, nxt_valid, nxt, nxt_lo, nxt_hi};
    end
  endfunction

  always @(*) begin : next_state
    integer line;
    integer made;
    integer other;
    reg [LINES-1:0] over;  // intervals made this cycle at or below the awaited number
    reg top;
    reg move_head;
    reg [SLOT_W-1:0] move_cur;
    reg [K_W-1:0] key;
    reg ctx;
    reg waiting;
    reg [K_W-1:0] hi;
    reg nxt_valid;
    reg [SLOT_W-1:0] nxt;
    reg [K_W-1:0] nxt_lo;
    reg [K_W-1:0] nxt_hi;
    for (line = 0; line < LINES; line = line + 1) begin
      if (found_valid[line]) begin
        new_head[line] = found_head[line];
        new_cur[line] = found_slot[line*SLOT_W+:SLOT_W];
        hi = found_hi[line*K_W+:K_W];
        nxt_valid = found_next_valid[line];
        nxt = found_next_slot[line*SLOT_W+:SLOT_W];
        nxt_lo = found_next_lo[line*K_W+:K_W];
        nxt_hi = found_next_hi[line*K_W+:K_W];
        key = found_key[line*K_W+:K_W];
        ctx = found_ctx[line];
        waiting = 1'b1;
      end else begin
        new_head[line] = own_head[line];
        new_cur[line] = own_cur[line];
        hi = own_hi[line];
        nxt_valid = own_nxt_valid[line];
        nxt = own_nxt[line];
        nxt_lo = own_nxt_lo[line];
        nxt_hi = own_nxt_hi[line];
        key = pending_key_reg[line];
        ctx = cur_ctx_reg[line];
        waiting = pending_reg[line] && !msg_valid_reg[line];
        if (waiting && eff_head[line]) new_head[line] = 1'b1;
      end

      // A cursor whose first message is still to come stands before the
      // interval of its first number. Intervals made this cycle at or below
      // that number take the cursor with them, or the message would open a
      // second interval over numbers already received.
      for (other = 0; other < LINES; other = other + 1) begin
        over[other] = waiting && make_valid[other] && make_ctx[other] == ctx &&
            (new_head[line] ? pred_head[other] : !pred_head[other] && pred_slot[other] == new_cur[line]) &&
            !below_key(key, msg_key_reg[other]);
      end
      move_head = new_head[line];
      move_cur  = new_cur[line];
      for (other = 0; other < LINES; other = other + 1) begin
        top = over[other];
        for (made = 0; made < LINES; made = made + 1) begin
          if (over[made] && key_above[made][other]) top = 1'b0;
        end
        if (top) begin
          move_head = 1'b0;
          move_cur = spare_slot[other*SLOT_W+:SLOT_W];
          hi = msg_key_reg[other];
          nxt_valid = make_next_valid[other];
          nxt = make_next[other*SLOT_W+:SLOT_W];
          nxt_lo = make_next_lo[other*K_W+:K_W];
          nxt_hi = make_next_hi[other];
        end
      end
      new_head[line] = move_head;
      new_cur[line] = move_cur;
      {hi, nxt_valid, nxt, nxt_lo, nxt_hi} = apply_changes(
        new_cur[line],
        new_head[line],
        {
          hi, nxt_valid, nxt, nxt_lo, nxt_hi
        },
        grow_valid,
        grow_slot,
        grow_hi,
        make_valid,
        make_after_head,
        make_after,
        spare_slot,
        make_key
      );
      new_hi[line] = hi;
      new_nxt_valid[line] = nxt_valid;
      new_nxt[line] = nxt;
      new_nxt_lo[line] = nxt_lo;
      new_nxt_hi[line] = nxt_hi;
    end
  end

  always @(posedge clk) begin : cursors
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      if (rst) head_reg[line] <= 1'b1;
      else head_reg[line] <= new_head[line] || end_valid_reg[line];
      cur_slot_reg[line] <= new_cur[line];
      cur_hi_reg[line] <= new_hi[line];
      nxt_valid_reg[line] <= new_nxt_valid[line];
      nxt_slot_reg[line] <= new_nxt[line];
      nxt_lo_reg[line] <= new_nxt_lo[line];
      nxt_hi_reg[line] <= new_nxt_hi[line];
      if (found_valid[line]) begin
        cur_ctx_reg[line] <= found_ctx[line];
        pending_key_reg[line] <= found_key[line*K_W+:K_W];
      end
      if (rst) pending_reg[line] <= 1'b0;
      else if (found_valid[line]) pending_reg[line] <= 1'b1;
      else if (msg_valid_reg[line]) pending_reg[line] <= 1'b0;
    end
  end

  // PACKET STATE
  always @(posedge clk) begin : packets
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      if (rst) begin
        drop_reg[line] <= 1'b1;
        held_reg[line] <= 1'b0;
        got_first_reg[line] <= 1'b0;
      end else if (start_valid[line]) begin
        drop_reg[line] <= start_drop[line];
        held_reg[line] <= start_held[line];
        got_first_reg[line] <= is_first[line];
      end else if (is_first[line]) begin
        got_first_reg[line] <= 1'b1;
      end
    end
  end

  // PACKET ENDS
  // An END in the cycle after its PKT meets the start in this stage, before
  // the received flag is cleared for the new packet.
  always @(*) begin : closes
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      held_valid[line] = !head_reg[line];
      held_slot[line*SLOT_W+:SLOT_W] = cur_slot_reg[line];
      close_valid[line] = end_valid_reg[line];
      close_slot_valid[line] = !own_head[line];
      close_slot[line*SLOT_W+:SLOT_W] = own_cur[line];
      close_first[line] = (got_first_reg[line] && !start_valid[line]) || is_first[line];
    end
  end

  // VERDICTS AND COUNTS
  always @(posedge clk) begin : verdicts
    integer line;
    reg [1:0] delivered;
    reg [1:0] duplicate;
    delivered = 2'd0;
    duplicate = 2'd0;
    for (line = 0; line < LINES; line = line + 1) begin
      m_vd_valid[line] <= !rst && msg_valid_reg[line];
      if (is_drop[line]) m_vd_data[line*2+:2] <= `ATK_VD_DROP;
      else if (is_dup[line]) m_vd_data[line*2+:2] <= `ATK_VD_DUP;
      else if (held_now[line]) m_vd_data[line*2+:2] <= `ATK_VD_HELD;
      else m_vd_data[line*2+:2] <= `ATK_VD_DELIVER;
      if (is_first[line]) delivered = delivered + 1'b1;
      if (is_dup[line]) duplicate = duplicate + 1'b1;
    end
    cnt_delivered <= rst ? 2'd0 : delivered;
    cnt_duplicate <= rst ? 2'd0 : duplicate;
  end

  // Feed disable is seen through the lines' events only.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_enable = feed_enable;
  // verilator lint_on UNUSEDSIGNAL

endmodule
