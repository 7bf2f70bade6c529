// First-arrival verdicts of one feed's messages against the lines' cursors.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_cursors (
    input  wire                                          clk,
    input  wire                                          rst,
    // messages and ends of the session stage
    input  wire [                    `ATK_SEQ_LINES-1:0] msg_valid,
    input  wire [                    `ATK_SEQ_LINES-1:0] msg_ctx,
    input  wire [                    `ATK_SEQ_LINES-1:0] msg_drop,         // stale, cut or abandoned
    input  wire [                    `ATK_SEQ_LINES-1:0] msg_far,          // far below E, a duplicate
    input  wire [     `ATK_SEQ_LINES*`ATK_SEQ_KEY_W-1:0] msg_key,
    input  wire [                    `ATK_SEQ_LINES-1:0] end_valid,
    // start decisions, in the verdict stage of the packet's first message at the latest
    input  wire                                          decision_valid,
    input  wire [                        `ATK_SQD_W-1:0] decision_data,
    // cursor found by the search of a start
    input  wire                                          found_valid,
    input  wire [                       `ATK_LINE_W-1:0] found_line,
    input  wire                                          found_ctx,
    input  wire [                    `ATK_SEQ_KEY_W-1:0] found_key,
    input  wire [                       `ATK_SQLC_W-1:0] found_cursor,
    // context state: R + 1, the first interval, crossings and clears of this cycle
    input  wire [  `ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_end,
    input  wire [     `ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] first,
    input  wire [                 `ATK_SEQ_CONTEXTS-1:0] crossing,
    input  wire [                 `ATK_SEQ_CONTEXTS-1:0] clear,
    // interval after each line's walk target, read for the line's own next
    // interval and for the first interval of each context
    output reg  [`ATK_SEQ_LINES*`ATK_SEQ_INTERVAL_W-1:0] walk_slot,
    input  wire [        `ATK_SEQ_LINES*`ATK_SQLI_W-1:0] walk_next,
    input  wire [     `ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] first_walk,
    input  wire [                    `ATK_SEQ_LINES-1:0] spare_valid,
    input  wire [`ATK_SEQ_LINES*`ATK_SEQ_INTERVAL_W-1:0] spare_slot,
    // list changes of the verdict stage
    output reg  [        `ATK_SEQ_LINES*`ATK_SQLX_W-1:0] change,
    // packet ends, in the verdict stage
    output reg  [                    `ATK_SEQ_LINES-1:0] closed_valid,
    output reg  [                    `ATK_SEQ_LINES-1:0] closed_received,  // a message of the packet was received
    // verdicts, a cycle after the verdict stage
    output reg  [                    `ATK_SEQ_LINES-1:0] m_vd_valid,
    output reg  [                  2*`ATK_SEQ_LINES-1:0] m_vd_data,
    output reg  [                                   1:0] cnt_delivered,
    output reg  [                                   1:0] cnt_duplicate
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer SLOT_W = `ATK_SEQ_INTERVAL_W;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer INTERVAL_W = `ATK_SQLI_W;
  localparam integer CURSOR_W = `ATK_SQLC_W;
  localparam integer CHANGE_W = `ATK_SQLX_W;
  localparam integer FIRST_SLOT_LSB = 2 * K_W;  // slot field of an interval
  localparam integer LO_LSB = K_W;

  `include "atk_seq_key.vh"

  // CURSOR STAGE
  // Messages wait here for the decision of their packet's start, which the
  // verdict stage reads in the cycle after the decide stage.
  reg [LINES-1:0] wait_valid_reg;
  reg [LINES-1:0] wait_ctx_reg;
  reg [LINES-1:0] wait_drop_reg;
  reg [K_W-1:0] wait_key_reg[0:LINES-1];
  reg [K_W-1:0] wait_plus_reg[0:LINES-1];
  reg [LINES-1:0] wait_far_reg;
  reg [LINES-1:0] wait_end_reg;

  always @(posedge clk) begin : cursor_stage
    integer line;
    wait_valid_reg <= rst ? {LINES{1'b0}} : msg_valid;
    wait_end_reg   <= rst ? {LINES{1'b0}} : end_valid;
    wait_ctx_reg   <= msg_ctx;
    wait_drop_reg  <= msg_drop;
    wait_far_reg   <= msg_far;
    for (line = 0; line < LINES; line = line + 1) begin
      wait_key_reg[line]  <= msg_key[line*K_W+:K_W];
      wait_plus_reg[line] <= msg_key[line*K_W+:K_W] + 1'b1;
    end
  end

  // VERDICT STAGE
  reg [LINES-1:0] msg_valid_reg;
  reg [LINES-1:0] msg_ctx_reg;
  reg [LINES-1:0] msg_drop_reg;
  reg [K_W-1:0] msg_key_reg[0:LINES-1];
  reg [K_W-1:0] msg_plus_reg[0:LINES-1];  // the number plus one
  reg [LINES-1:0] msg_far_reg;
  reg [LINES-1:0] end_valid_reg;

  // The numbers of the lines are compared with each other a stage ahead,
  // because they stay put for the verdict stage.
  reg [LINES-1:0] key_above[0:LINES-1];  // key_above[a][b]: a's number above b's
  reg [LINES-1:0] key_same[0:LINES-1];   // key_same[a][b]: a's number is b's
  reg [LINES-1:0] plus_hit[0:LINES-1];   // plus_hit[a][b]: a's number plus one is b's

  always @(posedge clk) begin : verdict_stage
    integer line;
    integer other;
    msg_valid_reg <= rst ? {LINES{1'b0}} : wait_valid_reg;
    end_valid_reg <= rst ? {LINES{1'b0}} : wait_end_reg;
    msg_ctx_reg   <= wait_ctx_reg;
    msg_drop_reg  <= wait_drop_reg;
    msg_far_reg   <= wait_far_reg;
    for (line = 0; line < LINES; line = line + 1) begin
      msg_key_reg[line]  <= wait_key_reg[line];
      msg_plus_reg[line] <= wait_plus_reg[line];
      for (other = 0; other < LINES; other = other + 1) begin
        key_above[line][other] <= below_key(wait_key_reg[other], wait_key_reg[line]);
        key_same[line][other]  <= wait_key_reg[line] == wait_key_reg[other];
        plus_hit[line][other]  <= wait_plus_reg[line] == wait_key_reg[other];
      end
    end
  end

  // PACKET CLASS
  // A decision in the verdict stage of the packet's first message applies to
  // it. Heartbeats and refusals leave the lines alone.
  reg [1:0] class_reg[0:LINES-1];
  reg [LINES-1:0] received_reg;
  reg [1:0] class_now[0:LINES-1];

  wire decided = decision_valid && decision_data[`ATK_SQD_KIND] == `ATK_EV_PKT && !decision_data[`ATK_SQD_HEARTBEAT];
  wire [1:0] decided_class = decision_data[`ATK_SQD_DROP] || decision_data[`ATK_SQD_REORDER] ? `ATK_VD_DROP :
      decision_data[`ATK_SQD_DUPLICATE] ? `ATK_VD_DUP : decision_data[`ATK_SQD_HELD] ? `ATK_VD_HELD : `ATK_VD_DELIVER;

  always @(*) begin : classes
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      class_now[line] = decided && decision_data[`ATK_SQD_LINE] == line[1:0] ? decided_class : class_reg[line];
    end
  end

  // CURSORS
  reg [LINES-1:0] head_reg;
  reg [SLOT_W-1:0] slot_reg[0:LINES-1];
  reg [K_W-1:0] end_reg[0:LINES-1];
  reg [INTERVAL_W-1:0] next_reg[0:LINES-1];
  reg [LINES-1:0] ctx_reg;
  reg [LINES-1:0] waiting_reg;  // installed, first message not yet taken
  reg [K_W-1:0] waiting_key_reg[0:LINES-1];

  // A head cursor reads R + 1 and the first interval of its context. The
  // list is read after the line's own next interval and after each first
  // interval, and the cursor then picks one read, so the lookup does not wait
  // for the pick.
  reg [SLOT_W-1:0] first_slot[0:`ATK_SEQ_CONTEXTS-1];
  reg [INTERVAL_W-1:0] cursor_next[0:LINES-1];
  reg [INTERVAL_W-1:0] walk_after[0:LINES-1];

  always @(*) begin : effective
    integer line;
    integer ctx_index;
    reg ctx;
    for (ctx_index = 0; ctx_index < `ATK_SEQ_CONTEXTS; ctx_index = ctx_index + 1) begin
      first_slot[ctx_index] = first[ctx_index*INTERVAL_W+FIRST_SLOT_LSB+:SLOT_W];
    end
    for (line = 0; line < LINES; line = line + 1) begin
      ctx = ctx_reg[line];
      if (head_reg[line]) begin
        cursor_next[line] = first[ctx*INTERVAL_W+:INTERVAL_W];
        walk_after[line]  = first_walk[ctx*INTERVAL_W+:INTERVAL_W];
      end else begin
        cursor_next[line] = next_reg[line];
        walk_after[line]  = walk_next[line*INTERVAL_W+:INTERVAL_W];
      end
      walk_slot[line*SLOT_W+:SLOT_W] = next_reg[line][`ATK_SQLI_SLOT];
    end
  end

  // CURSOR COMPARES
  // Each number is compared with the own cursor and with both contexts' head
  // values, and the cursor picks the result.
  reg [LINES-1:0] key_settled;  // below the cursor's end
  reg [LINES-1:0] key_walks;    // starts the next interval
  reg [LINES-1:0] key_at_end;   // at the cursor's end
  reg [LINES-1:0] plus_at_next; // plus one starts the next interval

  always @(*) begin : compares
    integer line;
    integer ctx_index;
    reg [K_W-1:0] key;
    reg [K_W-1:0] plus;
    reg [`ATK_SEQ_CONTEXTS-1:0] head_settled;
    reg [`ATK_SEQ_CONTEXTS-1:0] head_walks;
    reg [`ATK_SEQ_CONTEXTS-1:0] head_at_end;
    reg [`ATK_SEQ_CONTEXTS-1:0] head_plus;
    reg head_listed;
    reg [K_W-1:0] head_lo;
    for (line = 0; line < LINES; line = line + 1) begin
      key  = msg_key_reg[line];
      plus = msg_plus_reg[line];
      for (ctx_index = 0; ctx_index < `ATK_SEQ_CONTEXTS; ctx_index = ctx_index + 1) begin
        head_listed = first[ctx_index*INTERVAL_W+`ATK_SQLI_VALID];
        head_lo = first[ctx_index*INTERVAL_W+LO_LSB+:K_W];
        head_settled[ctx_index] = below_key(key, run_end[ctx_index*K_W+:K_W]);
        head_walks[ctx_index] = head_listed && key == head_lo;
        head_at_end[ctx_index] = key == run_end[ctx_index*K_W+:K_W];
        head_plus[ctx_index] = head_listed && plus == head_lo;
      end
      if (head_reg[line]) begin
        key_settled[line]  = head_settled[ctx_reg[line]];
        key_walks[line]    = head_walks[ctx_reg[line]];
        key_at_end[line]   = head_at_end[ctx_reg[line]];
        plus_at_next[line] = head_plus[ctx_reg[line]];
      end else begin
        key_settled[line]  = below_key(key, end_reg[line]);
        key_walks[line]    = next_reg[line][`ATK_SQLI_VALID] && key == next_reg[line][`ATK_SQLI_LO];
        key_at_end[line]   = key == end_reg[line];
        plus_at_next[line] = next_reg[line][`ATK_SQLI_VALID] && plus == next_reg[line][`ATK_SQLI_LO];
      end
    end
  end

  // DECISION
  // Lines are taken in order A, B, R, so a number that an earlier line
  // takes as a first copy in this cycle is a duplicate for the later lines,
  // and those lines follow the earlier line's cursor. A message is settled
  // when it lies below the cursor's end or starts the next interval.
  reg [LINES-1:0] is_first;
  reg [LINES-1:0] is_dup;
  reg [LINES-1:0] is_drop;
  reg [LINES-1:0] do_grow;
  reg [LINES-1:0] do_make;
  reg [LINES-1:0] do_walk;
  reg [LINES-1:0] follows;
  reg [1:0] leader[0:LINES-1];

  always @(*) begin : decide
    integer line;
    integer other;
    reg judged;
    reg settled;
    reg walk;
    reg taken;
    for (line = 0; line < LINES; line = line + 1) begin
      is_drop[line] = msg_valid_reg[line] && (msg_drop_reg[line] || class_now[line] == `ATK_VD_DROP);
      judged = msg_valid_reg[line] && !is_drop[line] && !msg_far_reg[line] && class_now[line] != `ATK_VD_DUP;
      settled = key_settled[line];
      walk = key_walks[line];
      taken = 1'b0;
      leader[line] = 2'd0;
      for (other = 0; other < line; other = other + 1) begin
        if (is_first[other] && msg_ctx_reg[other] == msg_ctx_reg[line] && key_same[other][line]) begin
          taken = 1'b1;
          leader[line] = other[1:0];
        end
      end
      is_first[line] = judged && !settled && !walk && !taken;
      is_dup[line]   = msg_valid_reg[line] && !is_drop[line] && !is_first[line];
      follows[line]  = judged && !settled && !walk && taken;
      do_walk[line]  = judged && !settled && walk;
      // A number right above an earlier line's head grow is at R + 1 by
      // then, so it grows the head too.
      do_grow[line]  = is_first[line] && key_at_end[line];
      for (other = 0; other < line; other = other + 1) begin
        if (is_first[line] && head_reg[line] && do_grow[other] && head_reg[other] &&
            msg_ctx_reg[other] == msg_ctx_reg[line] && plus_hit[other][line])
          do_grow[line] = 1'b1;
      end
      do_make[line]  = is_first[line] && !do_grow[line];
    end
  end

  // NEW INTERVALS
  // Intervals made after one predecessor in one cycle are chained in number
  // order.
  reg [LINES-1:0] link_after_make;
  reg [1:0] link_after_line[0:LINES-1];
  reg [LINES-1:0] next_is_make;
  reg [1:0] next_make_line[0:LINES-1];

  always @(*) begin : chain
    integer line;
    integer other;
    reg same;
    for (line = 0; line < LINES; line = line + 1) begin
      link_after_make[line] = 1'b0;
      link_after_line[line] = 2'd0;
      next_is_make[line] = 1'b0;
      next_make_line[line] = 2'd0;
      for (other = 0; other < LINES; other = other + 1) begin
        same = other != line && do_make[other] && msg_ctx_reg[other] == msg_ctx_reg[line] &&
            head_reg[other] == head_reg[line] && (head_reg[line] || slot_reg[other] == slot_reg[line]);
        if (same && key_above[line][other] && (!link_after_make[line] || key_above[other][link_after_line[line]])) begin
          link_after_make[line] = 1'b1;
          link_after_line[line] = other[1:0];
        end
        if (same && key_above[other][line] && (!next_is_make[line] || key_above[next_make_line[line]][other])) begin
          next_is_make[line]   = 1'b1;
          next_make_line[line] = other[1:0];
        end
      end
    end
  end

  reg [INTERVAL_W-1:0] made_next[0:LINES-1];  // link of each new interval
  reg [LINES-1:0] made_at_head;
  reg [SLOT_W-1:0] made_after[0:LINES-1];

  always @(*) begin : placement
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      made_at_head[line] = head_reg[line] && !link_after_make[line];
      made_after[line] = link_after_make[line] ? spare_slot[link_after_line[line]*SLOT_W+:SLOT_W] : slot_reg[line];
    end
  end

  // ABSORBS
  // A grow or make whose new end reaches the next interval, an existing one
  // or one made in this cycle, joins it, so the list never holds touching
  // intervals. Joins chain through the cycle's changes in number order, and
  // the lowest change of a chain keeps its slot with the chain's end and link.
  reg [LINES-1:0] changed;
  reg [LINES-1:0] next_made;  // the next interval is made in this cycle
  reg [1:0] next_line[0:LINES-1];
  reg [INTERVAL_W-1:0] next_old[0:LINES-1];  // otherwise, the listed one
  reg [LINES-1:0] touch;
  reg [LINES-1:0] step;  // the joined interval is a change of this cycle
  reg [1:0] step_line[0:LINES-1];
  reg [LINES-1:0] joined;
  reg [SLOT_W-1:0] gone_slot[0:LINES-1];
  reg [SLOT_W-1:0] own_slot[0:LINES-1];
  reg [SLOT_W-1:0] keep_slot[0:LINES-1];
  reg [K_W-1:0] final_end[0:LINES-1];
  reg [INTERVAL_W-1:0] final_next[0:LINES-1];

  always @(*) begin : absorbs
    integer line;
    integer other;
    integer pass;
    reg [INTERVAL_W-1:0] after;
    after = {INTERVAL_W{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      changed[line] = (do_grow[line] && !head_reg[line]) || do_make[line];
      own_slot[line] = do_make[line] ? spare_slot[line*SLOT_W+:SLOT_W] : slot_reg[line];
      next_made[line] = do_make[line] && next_is_make[line];
      next_line[line] = next_make_line[line];
      next_old[line] = cursor_next[line];
      if (do_grow[line]) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (do_make[other] && !made_at_head[other] && made_after[other] == slot_reg[line]) begin
            next_made[line] = 1'b1;
            next_line[line] = other[1:0];
          end
        end
      end
    end

    for (line = 0; line < LINES; line = line + 1) begin
      touch[line] = changed[line] && (next_made[line] ? plus_hit[line][next_line[line]] : plus_at_next[line]);
      step[line] = touch[line] && next_made[line];
      step_line[line] = next_line[line];
      gone_slot[line] = next_made[line] ? spare_slot[next_line[line]*SLOT_W+:SLOT_W] : next_old[line][`ATK_SQLI_SLOT];
      if (touch[line] && !next_made[line]) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (do_grow[other] && !head_reg[other] && slot_reg[other] == next_old[line][`ATK_SQLI_SLOT]) begin
            step[line] = 1'b1;
            step_line[line] = other[1:0];
          end
        end
      end
    end
    for (line = 0; line < LINES; line = line + 1) begin
      joined[line] = 1'b0;
      for (other = 0; other < LINES; other = other + 1) begin
        if (step[other] && step_line[other] == line[1:0]) joined[line] = 1'b1;
      end
    end

    // ends and links, from the top of each chain down
    for (line = 0; line < LINES; line = line + 1) begin
      final_end[line] = msg_plus_reg[line];
      final_next[line] = next_old[line];
      keep_slot[line] = own_slot[line];
    end
    for (pass = 0; pass < LINES; pass = pass + 1) begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (touch[line] && step[line]) begin
          final_end[line]  = final_end[step_line[line]];
          final_next[line] = final_next[step_line[line]];
        end else if (touch[line]) begin
          final_end[line] = next_old[line][`ATK_SQLI_END];
          after = walk_after[line];
          for (other = 0; other < LINES; other = other + 1) begin
            if (after[`ATK_SQLI_VALID] && do_grow[other] && !head_reg[other] && slot_reg[other] == after[`ATK_SQLI_SLOT])
              after[`ATK_SQLI_END] = final_end[other];
          end
          for (other = 0; other < LINES; other = other + 1) begin
            if (do_make[other] && !made_at_head[other] && made_after[other] == next_old[line][`ATK_SQLI_SLOT])
              after = {1'b1, spare_slot[other*SLOT_W+:SLOT_W], msg_key_reg[other], final_end[other]};
          end
          final_next[line] = after;
        end else if (next_made[line]) begin
          final_next[line] = {
            1'b1, spare_slot[next_line[line]*SLOT_W+:SLOT_W], msg_key_reg[next_line[line]], final_end[next_line[line]]
          };
        end else begin
          after = next_old[line];
          for (other = 0; other < LINES; other = other + 1) begin
            if (after[`ATK_SQLI_VALID] && do_grow[other] && !head_reg[other] && slot_reg[other] == after[`ATK_SQLI_SLOT])
              after[`ATK_SQLI_END] = final_end[other];
          end
          final_next[line] = after;
        end
      end
    end
    for (pass = 0; pass < LINES; pass = pass + 1) begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (step[line]) keep_slot[step_line[line]] = keep_slot[line];
      end
    end
  end

  always @(*) begin : changes
    integer line;
    reg [CHANGE_W-1:0] one;
    reg [1:0] above;
    for (line = 0; line < LINES; line = line + 1) begin
      above = next_make_line[line];
      if (next_is_make[line])
        made_next[line] = {1'b1, spare_slot[above*SLOT_W+:SLOT_W], msg_key_reg[above], msg_plus_reg[above]};
      else made_next[line] = cursor_next[line];

      one = {CHANGE_W{1'b0}};
      one[`ATK_SQLX_GROW] = do_grow[line];
      one[`ATK_SQLX_MAKE] = do_make[line];
      one[`ATK_SQLX_HEAD] = do_grow[line] ? head_reg[line] : made_at_head[line];
      one[`ATK_SQLX_CTX] = msg_ctx_reg[line];
      one[`ATK_SQLX_SLOT] = do_make[line] ? spare_slot[line*SLOT_W+:SLOT_W] : slot_reg[line];
      one[`ATK_SQLX_LO] = msg_key_reg[line];
      one[`ATK_SQLX_END] = msg_plus_reg[line];
      one[`ATK_SQLX_AFTER] = made_after[line];
      one[`ATK_SQLX_NEXT_VALID] = made_next[line][`ATK_SQLI_VALID];
      one[`ATK_SQLX_NEXT] = made_next[line][`ATK_SQLI_SLOT];
      one[`ATK_SQLX_ABSORB] = touch[line];
      one[`ATK_SQLX_GONE] = gone_slot[line];
      one[`ATK_SQLX_KEEP] = keep_slot[line];
      one[`ATK_SQLX_JOINED] = joined[line];
      one[`ATK_SQLX_REACH] = final_end[line];
      one[`ATK_SQLX_LINK_VALID] = final_next[line][`ATK_SQLI_VALID];
      one[`ATK_SQLX_LINK] = final_next[line][`ATK_SQLI_SLOT];
      change[line*CHANGE_W+:CHANGE_W] = one;
    end
  end

  // CURSOR NEXT STATE
  // Each line's own step comes first, then the install of a search, the
  // intervals made at or below a waiting cursor's first number, the list
  // changes of the cycle as every cursor sees them, and last the crossings
  // and clears, which turn a cursor to the head.
  reg [CURSOR_W-1:0] own[0:LINES-1];

  always @(*) begin : own_step
    integer line;
    reg [CURSOR_W-1:0] value;
    for (line = 0; line < LINES; line = line + 1) begin
      value = {head_reg[line], slot_reg[line], end_reg[line], next_reg[line]};
      if (do_walk[line]) begin
        value = {
          1'b0,
          cursor_next[line][`ATK_SQLI_SLOT],
          cursor_next[line][`ATK_SQLI_END],
          walk_after[line]
        };
      end else if (do_grow[line] && !head_reg[line]) begin
        value[`ATK_SQLC_END] = msg_plus_reg[line];
      end else if (do_make[line]) begin
        value = {1'b0, spare_slot[line*SLOT_W+:SLOT_W], msg_plus_reg[line], made_next[line]};
      end
      own[line] = value;
    end
    for (line = 1; line < LINES; line = line + 1) begin
      if (follows[line]) own[line] = own[leader[line]];
    end
  end

  reg [CURSOR_W-1:0] new_cursor[0:LINES-1];
  reg [LINES-1:0] new_ctx;
  reg [LINES-1:0] new_waiting;
  reg [K_W-1:0] new_waiting_key[0:LINES-1];

  always @(*) begin : next_state
    integer line;
    integer other;
    integer made;
    reg [CURSOR_W-1:0] value;
    reg [INTERVAL_W-1:0] next;
    reg [LINES-1:0] over;
    reg top;
    reg ctx;
    reg waiting;
    reg [K_W-1:0] key;
    for (line = 0; line < LINES; line = line + 1) begin
      if (found_valid && found_line == line[1:0]) begin
        value = found_cursor;
        ctx = found_ctx;
        key = found_key;
        waiting = 1'b1;
      end else begin
        value = own[line];
        ctx = ctx_reg[line];
        key = waiting_key_reg[line];
        waiting = waiting_reg[line] && !msg_valid_reg[line];
      end

      // A waiting cursor stands before the interval of its first number.
      // Intervals made at or below that number take the cursor with them,
      // or the message would open a second interval over received numbers.
      for (other = 0; other < LINES; other = other + 1) begin
        over[other] = waiting && do_make[other] && msg_ctx_reg[other] == ctx &&
            (value[`ATK_SQLC_HEAD] ? head_reg[other] : !head_reg[other] && slot_reg[other] == value[`ATK_SQLC_SLOT]) &&
            !below_key(key, msg_key_reg[other]);
      end
      for (other = 0; other < LINES; other = other + 1) begin
        top = over[other];
        for (made = 0; made < LINES; made = made + 1) begin
          if (over[made] && key_above[made][other]) top = 1'b0;
        end
        if (top) value = {1'b0, spare_slot[other*SLOT_W+:SLOT_W], final_end[other], final_next[other]};
      end

      // grows and makes of the cycle
      next = value[`ATK_SQLC_NEXT];
      if (!value[`ATK_SQLC_HEAD]) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (do_grow[other] && !head_reg[other]) begin
            if (slot_reg[other] == value[`ATK_SQLC_SLOT]) value[`ATK_SQLC_END] = final_end[other];
            if (next[`ATK_SQLI_VALID] && slot_reg[other] == next[`ATK_SQLI_SLOT])
              next[`ATK_SQLI_END] = final_end[other];
          end
        end
        for (other = 0; other < LINES; other = other + 1) begin
          if (do_make[other] && !made_at_head[other] && made_after[other] == value[`ATK_SQLC_SLOT])
            next = {1'b1, spare_slot[other*SLOT_W+:SLOT_W], msg_key_reg[other], final_end[other]};
        end
        value[`ATK_SQLC_NEXT] = next;

        // joins of the cycle
        for (other = 0; other < LINES; other = other + 1) begin
          if (touch[other] && gone_slot[other] == value[`ATK_SQLC_SLOT]) value[`ATK_SQLC_SLOT] = keep_slot[other];
        end
        for (other = 0; other < LINES; other = other + 1) begin
          if (changed[other] && !joined[other] && own_slot[other] == value[`ATK_SQLC_SLOT]) begin
            value[`ATK_SQLC_END]  = final_end[other];
            value[`ATK_SQLC_NEXT] = final_next[other];
          end
        end
      end

      // crossings and clears
      if (clear[ctx] || (crossing[ctx] && value[`ATK_SQLC_SLOT] == first_slot[ctx])) value[`ATK_SQLC_HEAD] = 1'b1;

      new_cursor[line] = value;
      new_ctx[line] = ctx;
      new_waiting[line] = waiting;
      new_waiting_key[line] = key;
    end
  end

  always @(posedge clk) begin : cursors
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      if (rst) head_reg[line] <= 1'b1;
      else head_reg[line] <= new_cursor[line][`ATK_SQLC_HEAD];
      slot_reg[line] <= new_cursor[line][`ATK_SQLC_SLOT];
      end_reg[line] <= new_cursor[line][`ATK_SQLC_END];
      next_reg[line] <= new_cursor[line][`ATK_SQLC_NEXT];
      ctx_reg[line] <= new_ctx[line];
      waiting_key_reg[line] <= new_waiting_key[line];
      if (rst) waiting_reg[line] <= 1'b0;
      else waiting_reg[line] <= new_waiting[line];
    end
  end

  // PACKET STATE
  always @(posedge clk) begin : packets
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      if (rst) class_reg[line] <= `ATK_VD_DROP;
      else class_reg[line] <= class_now[line];
      if (rst || (found_valid && found_line == line[1:0])) received_reg[line] <= 1'b0;
      else if (is_first[line]) received_reg[line] <= 1'b1;
    end
  end

  // PACKET ENDS
  // No message of a packet shares the verdict stage with its END, so the
  // received flag is complete here.
  always @(*) begin : closes
    closed_valid = end_valid_reg;
    closed_received = received_reg;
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
      else if (class_now[line] == `ATK_VD_HELD) m_vd_data[line*2+:2] <= `ATK_VD_HELD;
      else m_vd_data[line*2+:2] <= `ATK_VD_DELIVER;
      if (is_first[line]) delivered = delivered + 1'b1;
      if (is_dup[line]) duplicate = duplicate + 1'b1;
    end
    cnt_delivered <= rst ? 2'd0 : delivered;
    cnt_duplicate <= rst ? 2'd0 : duplicate;
  end

endmodule
