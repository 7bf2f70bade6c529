// Received intervals above each context's run end, as one linked list shared by the two contexts.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_coverage (
    input wire clk,
    input wire rst,
    input wire feed_enable,
    input wire [`ATK_SEQ_CONTEXTS-1:0] clear,  // drop every interval of a context
    // search of a packet start
    input wire search_valid,
    input wire [`ATK_LINE_W-1:0] search_line,
    input wire search_ctx,
    input wire [`ATK_SEQ_KEY_W-1:0] search_key,
    // the cursor found, a cycle later
    output reg found_valid,
    output reg [`ATK_LINE_W-1:0] found_line,
    output reg found_ctx,
    output reg [`ATK_SEQ_KEY_W-1:0] found_key,
    output reg [`ATK_SQLC_W-1:0] found_cursor,
    // first interval of each context
    output reg [`ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] first,
    output reg [`ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] following,  // the interval after it, with this cycle's changes
    // interval after each line's walk target, and after each first interval
    input wire [`ATK_SEQ_LINES*`ATK_SEQ_INTERVAL_W-1:0] walk_slot,
    output reg [`ATK_SEQ_LINES*`ATK_SQLI_W-1:0] walk_next,
    output reg [`ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] first_walk,
    // free slots, one a line
    output reg [`ATK_SEQ_LINES-1:0] spare_valid,
    output reg [`ATK_SEQ_LINES*`ATK_SEQ_INTERVAL_W-1:0] spare_slot,
    // changes of the message path and crossings of the run end
    input wire [`ATK_SEQ_LINES*`ATK_SQLX_W-1:0] change,
    input wire [`ATK_SEQ_CONTEXTS-1:0] crossing,  // R + 1 passes the first interval
    input wire [`ATK_SEQ_CONTEXTS-1:0] trimmed,  // the first interval grew, R + 1 stops at its old end
    output wire full  // a line has no spare slot
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer CONTEXTS = `ATK_SEQ_CONTEXTS;
  localparam integer DEPTH = `ATK_SEQ_INTERVALS;
  localparam integer SLOT_W = `ATK_SEQ_INTERVAL_W;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer INTERVAL_W = `ATK_SQLI_W;
  localparam integer CHANGE_W = `ATK_SQLX_W;

  `include "atk_seq_key.vh"

  // SLOT TABLE
  reg [DEPTH-1:0] used_reg;  // listed or kept as a line's spare
  reg [DEPTH-1:0] listed_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [K_W-1:0] lo_reg[0:DEPTH-1];
  reg [K_W-1:0] end_reg[0:DEPTH-1];
  reg [DEPTH-1:0] link_valid_reg;
  reg [SLOT_W-1:0] link_reg[0:DEPTH-1];

  // CHANGE FIELDS
  reg [LINES-1:0] grow;
  reg [LINES-1:0] make;
  reg [LINES-1:0] at_head;
  reg [LINES-1:0] make_ctx;
  reg [SLOT_W-1:0] change_slot[0:LINES-1];
  reg [K_W-1:0] change_lo[0:LINES-1];
  reg [K_W-1:0] change_end[0:LINES-1];
  reg [SLOT_W-1:0] change_after[0:LINES-1];
  reg [LINES-1:0] absorb;
  reg [SLOT_W-1:0] gone[0:LINES-1];  // slot joined to a lower interval
  reg [SLOT_W-1:0] keep[0:LINES-1];
  reg [LINES-1:0] joined;
  reg [K_W-1:0] reach[0:LINES-1];  // end after the joins
  reg [LINES-1:0] final_link_valid;
  reg [SLOT_W-1:0] final_link[0:LINES-1];

  always @(*) begin : fields
    integer line;
    // The link of a make is taken from the joined fields.
    // verilator lint_off UNUSEDSIGNAL
    reg [CHANGE_W-1:0] one;
    // verilator lint_on UNUSEDSIGNAL
    for (line = 0; line < LINES; line = line + 1) begin
      one = change[line*CHANGE_W+:CHANGE_W];
      grow[line] = one[`ATK_SQLX_GROW] && !one[`ATK_SQLX_HEAD];
      make[line] = one[`ATK_SQLX_MAKE];
      at_head[line] = one[`ATK_SQLX_HEAD];
      make_ctx[line] = one[`ATK_SQLX_CTX];
      change_slot[line] = one[`ATK_SQLX_SLOT];
      change_lo[line] = one[`ATK_SQLX_LO];
      change_end[line] = one[`ATK_SQLX_END];
      change_after[line] = one[`ATK_SQLX_AFTER];
      absorb[line] = one[`ATK_SQLX_ABSORB];
      gone[line] = one[`ATK_SQLX_GONE];
      keep[line] = one[`ATK_SQLX_KEEP];
      joined[line] = one[`ATK_SQLX_JOINED];
      reach[line] = (one[`ATK_SQLX_GROW] && !one[`ATK_SQLX_HEAD]) || one[`ATK_SQLX_MAKE] ? one[`ATK_SQLX_REACH] : one[`ATK_SQLX_END];
      final_link_valid[line] = one[`ATK_SQLX_LINK_VALID];
      final_link[line] = one[`ATK_SQLX_LINK];
    end
  end

  // FIRST INTERVALS
  reg [INTERVAL_W-1:0] first_next[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] first_valid_reg;
  reg [SLOT_W-1:0] first_slot_reg[0:CONTEXTS-1];
  reg [K_W-1:0] first_lo_reg[0:CONTEXTS-1];
  reg [K_W-1:0] first_end_reg[0:CONTEXTS-1];

  always @(*) begin : first_out
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      first[ctx*INTERVAL_W+:INTERVAL_W] = {
        first_valid_reg[ctx], first_slot_reg[ctx], first_lo_reg[ctx], first_end_reg[ctx]
      };
    end
  end

  // WALK READS
  // The table is read in place, because a function's reads of the table
  // would not wake a combinational block.
  always @(*) begin : walk_reads
    integer line;
    integer ctx;
    reg [SLOT_W-1:0] from;
    reg [SLOT_W-1:0] to;
    for (line = 0; line < LINES; line = line + 1) begin
      from = walk_slot[line*SLOT_W+:SLOT_W];
      to = link_reg[from];
      walk_next[line*INTERVAL_W+:INTERVAL_W] = {link_valid_reg[from], to, lo_reg[to], end_reg[to]};
    end
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      from = first_slot_reg[ctx];
      to = link_reg[from];
      first_walk[ctx*INTERVAL_W+:INTERVAL_W] = {link_valid_reg[from], to, lo_reg[to], end_reg[to]};
    end
  end

  // MADE INTERVALS
  // Intervals made after one predecessor in one cycle are chained in number
  // order, so each is traced back to the predecessor in the table. A make
  // after a first interval that is crossed in this cycle counts as made
  // after the head.
  reg [ LINES-1:0] root_head;
  reg [SLOT_W-1:0] root_slot [0:LINES-1];
  reg [ LINES-1:0] made_above[0:LINES-1];  // made_above[a][b]: a's number above b's

  always @(*) begin : roots
    integer pass;
    integer made;
    integer other;
    reg [LINES-1:0] head_in;
    reg [SLOT_W-1:0] slot_in[0:LINES-1];
    for (made = 0; made < LINES; made = made + 1) begin
      root_head[made] = at_head[made];
      root_slot[made] = change_after[made];
    end
    for (pass = 0; pass < LINES - 1; pass = pass + 1) begin
      for (made = 0; made < LINES; made = made + 1) begin
        head_in[made] = root_head[made];
        slot_in[made] = root_slot[made];
      end
      for (made = 0; made < LINES; made = made + 1) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (other != made && make[other] && !head_in[made] && slot_in[made] == change_slot[other]) begin
            root_head[made] = head_in[other];
            root_slot[made] = slot_in[other];
          end
        end
      end
    end
    for (made = 0; made < LINES; made = made + 1) begin
      if (!root_head[made] && crossing[make_ctx[made]] && root_slot[made] == first_slot_reg[make_ctx[made]])
        root_head[made] = 1'b1;
      for (other = 0; other < LINES; other = other + 1) begin
        made_above[made][other] = below_key(change_lo[other], change_lo[made]);
      end
    end
  end

  // SEARCH
  // The interval with the highest lo at or below the start's number is the
  // one whose own lo is at or below it and whose next interval's lo is not.
  // Every slot's lo is compared once, and the compare of the next interval
  // is read back through the slot's link.
  reg search_reg;
  reg [`ATK_LINE_W-1:0] search_line_reg;
  reg search_ctx_reg;
  reg [K_W-1:0] search_key_reg;
  reg search_head_reg;
  reg [SLOT_W-1:0] search_slot_reg;

  reg search_head;
  reg [SLOT_W-1:0] search_slot;

  always @(*) begin : search
    integer slot;
    integer made;
    integer other;
    reg [DEPTH-1:0] at_or_above;
    reg [DEPTH-1:0] hit;
    reg [LINES-1:0] over;  // made in this cycle at or below the number
    reg top;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      at_or_above[slot] = !below_key(search_key, lo_reg[slot]);
    end
    search_slot = {SLOT_W{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      hit[slot] = listed_reg[slot] && ctx_reg[slot] == search_ctx && at_or_above[slot] &&
          !(link_valid_reg[slot] && at_or_above[link_reg[slot]]);
      if (hit[slot]) search_slot = search_slot | slot[SLOT_W-1:0];
    end
    search_head = hit == {DEPTH{1'b0}} || clear[search_ctx] ||
        (crossing[search_ctx] && search_slot == first_slot_reg[search_ctx]);

    for (made = 0; made < LINES; made = made + 1) begin
      over[made] = make[made] && make_ctx[made] == search_ctx && !clear[search_ctx] &&
          (search_head ? root_head[made] : !root_head[made] && root_slot[made] == search_slot) &&
          !below_key(search_key, change_lo[made]);
    end
    for (made = 0; made < LINES; made = made + 1) begin
      top = over[made];
      for (other = 0; other < LINES; other = other + 1) begin
        if (over[other] && made_above[other][made]) top = 1'b0;
      end
      if (top) begin
        search_head = 1'b0;
        search_slot = change_slot[made];
      end
    end
    for (made = 0; made < LINES; made = made + 1) begin
      if (absorb[made] && !search_head && search_slot == gone[made]) search_slot = keep[made];
    end
  end

  always @(posedge clk) begin
    search_reg <= !rst && feed_enable && search_valid;
    search_line_reg <= search_line;
    search_ctx_reg <= search_ctx;
    search_key_reg <= search_key;
    search_head_reg <= search_head;
    search_slot_reg <= search_slot;
  end

  // The found interval is read after the search cycle's changes are written.
  // Changes of the read cycle are applied by the cursor that installs it.
  always @(*) begin : found_read
    found_valid = search_reg;
    found_line = search_line_reg;
    found_ctx = search_ctx_reg;
    found_key = search_key_reg;
    found_cursor = {`ATK_SQLC_W{1'b0}};
    found_cursor[`ATK_SQLC_HEAD] = search_head_reg;
    found_cursor[`ATK_SQLC_SLOT] = search_slot_reg;
    found_cursor[`ATK_SQLC_END] = end_reg[search_slot_reg];
    found_cursor[`ATK_SQLC_NEXT] = {
      link_valid_reg[search_slot_reg],
      link_reg[search_slot_reg],
      lo_reg[link_reg[search_slot_reg]],
      end_reg[link_reg[search_slot_reg]]
    };
  end

  // SPARES
  // Each line keeps one free slot reserved, so a new interval never waits
  // for an allocation.
  wire [LINES-1:0] pick_valid;
  wire [LINES*SLOT_W-1:0] pick_slot;

  atk_seq_free_pick #(
      .DEPTH(DEPTH),
      .ID_W (SLOT_W),
      .PICKS(LINES)
  ) u_pick (
      .free      (~used_reg),
      .pick_valid(pick_valid),
      .pick_id   (pick_slot)
  );

  assign full = ~&spare_valid;

  // NEW FIRST INTERVALS
  // The interval after the first one is its link, or the lowest interval
  // made after it in this cycle, whose link is not written yet. A crossed
  // first interval hands over to it.
  always @(*) begin : after_first
    integer ctx;
    integer line;
    reg [SLOT_W-1:0] slot;
    reg [INTERVAL_W-1:0] after;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      slot = first_slot_reg[ctx];
      after = first_walk[ctx*INTERVAL_W+:INTERVAL_W];
      after[`ATK_SQLI_VALID] = first_valid_reg[ctx] && after[`ATK_SQLI_VALID];
      for (line = 0; line < LINES; line = line + 1) begin
        if (grow[line] && after[`ATK_SQLI_VALID] && change_slot[line] == after[`ATK_SQLI_SLOT])
          after[`ATK_SQLI_END] = absorb[line] ? reach[line] : change_end[line];
      end
      for (line = 0; line < LINES; line = line + 1) begin
        if (make[line] && !at_head[line] && make_ctx[line] == ctx[0] && first_valid_reg[ctx] &&
            change_after[line] == slot)
          after = {1'b1, change_slot[line], change_lo[line], reach[line]};
      end
      following[ctx*INTERVAL_W+:INTERVAL_W] = after;
    end
  end

  always @(*) begin : first_update
    integer ctx;
    integer line;
    reg [SLOT_W-1:0] slot;
    reg [INTERVAL_W-1:0] value;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      slot  = first_slot_reg[ctx];
      value = {first_valid_reg[ctx], slot, first_lo_reg[ctx], first_end_reg[ctx]};
      for (line = 0; line < LINES; line = line + 1) begin
        if (grow[line] && first_valid_reg[ctx] && change_slot[line] == slot)
          value[`ATK_SQLI_END] = absorb[line] ? reach[line] : change_end[line];
      end
      for (line = 0; line < LINES; line = line + 1) begin
        if (make[line] && at_head[line] && make_ctx[line] == ctx[0])
          value = {1'b1, change_slot[line], change_lo[line], reach[line]};
      end
      // A first interval that grew in this cycle stays from its old end.
      if (crossing[ctx]) value = following[ctx*INTERVAL_W+:INTERVAL_W];
      if (trimmed[ctx]) value[`ATK_SQLI_LO] = first_end_reg[ctx];
      first_next[ctx] = value;
    end
  end

  always @(posedge clk) begin : first_regs
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (rst || !feed_enable || clear[ctx]) first_valid_reg[ctx] <= 1'b0;
      else first_valid_reg[ctx] <= first_next[ctx][`ATK_SQLI_VALID];
      first_slot_reg[ctx] <= first_next[ctx][`ATK_SQLI_SLOT];
      first_lo_reg[ctx]   <= first_next[ctx][`ATK_SQLI_LO];
      first_end_reg[ctx]  <= first_next[ctx][`ATK_SQLI_END];
    end
  end

  // TABLE UPDATE
  // A joined make leaves its predecessor's link alone, and the lowest change
  // of a join writes the joined end and link last.
  always @(posedge clk) begin : table_update
    integer line;
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (trimmed[ctx]) lo_reg[first_next[ctx][`ATK_SQLI_SLOT]] <= first_next[ctx][`ATK_SQLI_LO];
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (grow[line]) end_reg[change_slot[line]] <= reach[line];
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (make[line]) begin
        lo_reg[change_slot[line]] <= change_lo[line];
        end_reg[change_slot[line]] <= reach[line];
        ctx_reg[change_slot[line]] <= make_ctx[line];
        link_valid_reg[change_slot[line]] <= final_link_valid[line];
        link_reg[change_slot[line]] <= final_link[line];
        if (!at_head[line] && !joined[line]) begin
          link_valid_reg[change_after[line]] <= 1'b1;
          link_reg[change_after[line]] <= change_slot[line];
        end
      end
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if ((grow[line] || make[line]) && absorb[line] && !joined[line]) begin
        end_reg[change_slot[line]] <= reach[line];
        link_valid_reg[change_slot[line]] <= final_link_valid[line];
        link_reg[change_slot[line]] <= final_link[line];
      end
    end
  end

  // SLOT OWNERSHIP
  // A crossed slot is free from the next cycle. No cursor or search refers
  // to it then, because they turn to the head in the crossing cycle.
  always @(posedge clk) begin : ownership
    integer slot;
    integer line;
    integer ctx;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (rst || !feed_enable) begin
        used_reg[slot]   <= 1'b0;
        listed_reg[slot] <= 1'b0;
      end else begin
        for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
          if ((crossing[ctx] && first_slot_reg[ctx] == slot[SLOT_W-1:0]) ||
              (clear[ctx] && listed_reg[slot] && ctx_reg[slot] == ctx[0])) begin
            used_reg[slot]   <= 1'b0;
            listed_reg[slot] <= 1'b0;
          end
        end
        for (line = 0; line < LINES; line = line + 1) begin
          if (make[line] && change_slot[line] == slot[SLOT_W-1:0]) listed_reg[slot] <= 1'b1;
          if ((!spare_valid[line] || make[line]) && pick_valid[line] &&
              pick_slot[line*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0])
            used_reg[slot] <= 1'b1;
        end
        for (line = 0; line < LINES; line = line + 1) begin
          if (absorb[line] && gone[line] == slot[SLOT_W-1:0]) begin
            used_reg[slot]   <= 1'b0;
            listed_reg[slot] <= 1'b0;
          end
        end
      end
    end

    for (line = 0; line < LINES; line = line + 1) begin
      if (rst || !feed_enable) spare_valid[line] <= 1'b0;
      else if (!spare_valid[line] || make[line]) spare_valid[line] <= pick_valid[line];
      if (!spare_valid[line] || make[line]) spare_slot[line*SLOT_W+:SLOT_W] <= pick_slot[line*SLOT_W+:SLOT_W];
    end
  end

endmodule
