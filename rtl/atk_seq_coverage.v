// Received intervals above the expected number of one feed, as a linked list.
`include "atk_defs.vh"

module atk_seq_coverage #(
    parameter integer DEPTH  = 96,
    parameter integer SLOT_W = 7
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                feed_enable,
    input  wire [        65:0] expected_key,
    // context set-up clears its list
    input  wire                init_valid,
    input  wire                init_ctx,
    input  wire                init_other,        // the other context too
    // packet starts, two cycles after the port
    input  wire [         2:0] search_valid,
    input  wire [         2:0] search_ctx,
    input  wire [        98:0] search_key,
    // cursors found, a cycle later
    output reg  [         2:0] found_valid,
    output reg  [         2:0] found_head,
    output reg  [3*SLOT_W-1:0] found_slot,
    output reg  [        98:0] found_hi,
    output reg  [         2:0] found_next_valid,
    output reg  [3*SLOT_W-1:0] found_next_slot,
    output reg  [        98:0] found_next_lo,
    output reg  [        98:0] found_next_hi,
    output reg  [         2:0] found_ctx,
    output reg  [        98:0] found_key,
    // first interval of each context
    output reg  [         1:0] first_valid,
    output reg  [2*SLOT_W-1:0] first_slot,
    output reg  [        65:0] first_lo,
    output reg  [        65:0] first_hi,
    output wire [         1:0] covered,           // the expected number was received
    // interval after each line's walk target
    input  wire [3*SLOT_W-1:0] walk_from,
    output reg  [         2:0] after_valid,
    output reg  [3*SLOT_W-1:0] after_slot,
    output reg  [        98:0] after_lo,
    output reg  [        98:0] after_hi,
    // free slots, one a line
    output reg  [         2:0] spare_valid,
    output reg  [3*SLOT_W-1:0] spare_slot,
    // changes from the verdicts
    input  wire [         2:0] grow_valid,
    input  wire [3*SLOT_W-1:0] grow_slot,
    input  wire [        98:0] grow_hi,
    input  wire [         2:0] make_valid,
    input  wire [         2:0] make_ctx,
    input  wire [         2:0] make_after_head,
    input  wire [3*SLOT_W-1:0] make_after,
    input  wire [         2:0] make_next_valid,
    input  wire [3*SLOT_W-1:0] make_next,
    input  wire [        98:0] make_key,
    // intervals still read by the lines' cursors
    input  wire [         2:0] held_valid,
    input  wire [3*SLOT_W-1:0] held_slot,
    // expected number moved by a release or a loss
    input  wire                release_valid,
    input  wire                release_ctx,
    input  wire [  SLOT_W-1:0] release_slot,      // interval holding the released run's end
    input  wire [        32:0] release_to,        // new expected number
    input  wire                loss_valid,
    input  wire                loss_ctx,
    input  wire [        32:0] loss_to,
    output wire                full               // no free slot for a line
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;

  `include "atk_seq_key.vh"

  // SLOT TABLE
  reg [DEPTH-1:0] used_reg;  // listed or held as a line's spare
  reg [DEPTH-1:0] listed_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH-1:0] dead_reg;
  reg [K_W-1:0] lo_reg[0:DEPTH-1];
  reg [K_W-1:0] hi_reg[0:DEPTH-1];
  reg [DEPTH-1:0] link_valid_reg;
  reg [SLOT_W-1:0] link_reg[0:DEPTH-1];

  assign covered[0] = first_valid[0] && !below_key(
      expected_key[32:0], first_lo[32:0]
  ) && !below_key(
      first_hi[32:0], expected_key[32:0]
  );
  assign covered[1] = first_valid[1] && !below_key(
      expected_key[65:33], first_lo[65:33]
  ) && !below_key(
      first_hi[65:33], expected_key[65:33]
  );

  wire [65:0] expected_less = {expected_key[65:33] - 1'b1, expected_key[32:0] - 1'b1};  // E - 1

  // READS
  always @(*) begin : walk_reads
    integer line;
    reg [SLOT_W-1:0] from;
    reg [SLOT_W-1:0] to;
    for (line = 0; line < LINES; line = line + 1) begin
      from = walk_from[line*SLOT_W+:SLOT_W];
      to = link_reg[from];
      after_valid[line] = link_valid_reg[from];
      after_slot[line*SLOT_W+:SLOT_W] = to;
      after_lo[line*K_W+:K_W] = lo_reg[to];
      after_hi[line*K_W+:K_W] = hi_reg[to];
    end
  end

  // SEARCH
  // Each line's start finds the interval with the highest lo at or below its
  // first number: the one whose own lo is at or below it and whose next
  // interval's lo is not. Every slot's lo is compared once, and the compare
  // of the next interval is read back through the slot's link.
  reg [LINES-1:0] search_reg;
  reg [LINES-1:0] search_head_reg;
  reg [LINES-1:0] search_ctx_reg;
  reg [SLOT_W-1:0] search_slot_reg[0:LINES-1];
  reg [K_W-1:0] search_key_reg[0:LINES-1];

  // MADE INTERVALS
  // Intervals made after one predecessor in one cycle are chained in number
  // order. Each is traced back to that predecessor, so a search moves onto
  // the highest of them at or below its number in one step.
  reg [LINES-1:0] root_head;
  reg [SLOT_W-1:0] root_slot[0:LINES-1];
  reg [LINES-1:0] made_above[0:LINES-1];  // made_above[a][b]: a's key above b's

  always @(*) begin : roots
    integer pass;
    integer made;
    integer other;
    reg [LINES-1:0] head_in;
    reg [SLOT_W-1:0] slot_in[0:LINES-1];
    for (made = 0; made < LINES; made = made + 1) begin
      root_head[made] = make_after_head[made];
      root_slot[made] = make_after[made*SLOT_W+:SLOT_W];
    end
    for (pass = 0; pass < LINES - 1; pass = pass + 1) begin
      for (made = 0; made < LINES; made = made + 1) begin
        head_in[made] = root_head[made];
        slot_in[made] = root_slot[made];
      end
      for (made = 0; made < LINES; made = made + 1) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (other != made && make_valid[other] && !head_in[made] &&
              slot_in[made] == spare_slot[other*SLOT_W+:SLOT_W]) begin
            root_head[made] = head_in[other];
            root_slot[made] = slot_in[other];
          end
        end
      end
    end
    for (made = 0; made < LINES; made = made + 1) begin
      for (other = 0; other < LINES; other = other + 1) begin
        made_above[made][other] = below_key(make_key[other*K_W+:K_W], make_key[made*K_W+:K_W]);
      end
    end
  end

  always @(posedge clk) begin : search
    integer line;
    integer slot;
    integer made;
    integer other;
    reg ctx;
    reg [K_W-1:0] key;
    reg [DEPTH-1:0] hit;
    reg [DEPTH-1:0] at_or_above;
    reg [SLOT_W-1:0] pick;
    reg [LINES-1:0] over;  // made intervals the start lies in or above
    reg top;
    reg head;
    reg below;
    for (line = 0; line < LINES; line = line + 1) begin
      ctx   = search_ctx[line];
      key   = search_key[line*K_W+:K_W];
      below = !below_key(expected_key[ctx*K_W+:K_W], key);
      pick  = {SLOT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        at_or_above[slot] = !below_key(key, lo_reg[slot]);
      end
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        hit[slot] = listed_reg[slot] && !dead_reg[slot] && ctx_reg[slot] == ctx && at_or_above[slot] &&
            !(link_valid_reg[slot] && at_or_above[link_reg[slot]]);
        if (hit[slot]) pick = pick | slot[SLOT_W-1:0];
      end
      head = below || hit == {DEPTH{1'b0}};

      // made in this cycle after the found interval
      for (made = 0; made < LINES; made = made + 1) begin
        over[made] = !below && make_valid[made] && make_ctx[made] == ctx &&
            (head ? root_head[made] : !root_head[made] && root_slot[made] == pick) &&
            !below_key(key, make_key[made*K_W+:K_W]);
      end
      for (made = 0; made < LINES; made = made + 1) begin
        top = over[made];
        for (other = 0; other < LINES; other = other + 1) begin
          if (over[other] && made_above[other][made]) top = 1'b0;
        end
        if (top) begin
          head = 1'b0;
          pick = spare_slot[made*SLOT_W+:SLOT_W];
        end
      end
      search_reg[line] <= !rst && search_valid[line];
      search_head_reg[line] <= head;
      search_ctx_reg[line] <= ctx;
      search_slot_reg[line] <= pick;
      search_key_reg[line] <= key;
    end
  end

  always @(*) begin : install
    integer line;
    reg head;
    reg [SLOT_W-1:0] slot;
    reg [SLOT_W-1:0] to;
    // Intervals made in this cycle are followed by the verdicts, as their
    // slots are not yet written.
    for (line = 0; line < LINES; line = line + 1) begin
      head = search_head_reg[line];
      slot = search_slot_reg[line];
      to = link_reg[slot];
      found_ctx[line] = search_ctx_reg[line];
      found_key[line*K_W+:K_W] = search_key_reg[line];
      found_valid[line] = search_reg[line];
      found_head[line] = head;
      found_slot[line*SLOT_W+:SLOT_W] = slot;
      found_hi[line*K_W+:K_W] = hi_reg[slot];
      found_next_valid[line] = link_valid_reg[slot];
      found_next_slot[line*SLOT_W+:SLOT_W] = to;
      found_next_lo[line*K_W+:K_W] = lo_reg[to];
      found_next_hi[line*K_W+:K_W] = hi_reg[to];
    end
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

  // REFERENCES
  reg [DEPTH-1:0] referenced;

  always @(*) begin : references
    integer line;
    referenced = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (held_valid[line]) referenced[held_slot[line*SLOT_W+:SLOT_W]] = 1'b1;
      if (search_reg[line] && !search_head_reg[line]) referenced[search_slot_reg[line]] = 1'b1;
    end
    if (first_valid[0]) referenced[first_slot[SLOT_W-1:0]] = 1'b1;
    if (first_valid[1]) referenced[first_slot[2*SLOT_W-1:SLOT_W]] = 1'b1;
  end

  // RELEASE AND LOSS READS
  // A release or a loss moves the first interval of one context a cycle, so
  // both contexts share these reads.
  reg [SLOT_W-1:0] release_next;
  reg [K_W-1:0] release_hi;
  reg [K_W-1:0] release_next_lo;
  reg [K_W-1:0] release_next_hi;
  reg release_grown;
  reg [SLOT_W-1:0] loss_first;
  reg [K_W-1:0] loss_first_end;  // first interval's end plus one
  reg loss_next_valid;
  reg [SLOT_W-1:0] loss_next;
  reg [K_W-1:0] loss_next_lo;
  reg [K_W-1:0] loss_next_hi;

  always @(*) begin : moves
    integer line;
    release_next = link_reg[release_slot];
    release_hi = hi_reg[release_slot];
    release_next_lo = lo_reg[release_next];
    release_next_hi = hi_reg[release_next];
    release_grown = 1'b0;
    loss_first = first_slot[loss_ctx*SLOT_W+:SLOT_W];
    loss_first_end = first_hi[loss_ctx*K_W+:K_W] + 1'b1;
    loss_next_valid = link_valid_reg[loss_first];
    loss_next = link_reg[loss_first];
    loss_next_lo = lo_reg[loss_next];
    loss_next_hi = hi_reg[loss_next];
    for (line = 0; line < LINES; line = line + 1) begin
      if (grow_valid[line] && grow_slot[line*SLOT_W+:SLOT_W] == release_slot) begin
        release_grown = 1'b1;
        release_hi = grow_hi[line*K_W+:K_W];
      end
      if (grow_valid[line] && grow_slot[line*SLOT_W+:SLOT_W] == release_next)
        release_next_hi = grow_hi[line*K_W+:K_W];
      if (grow_valid[line] && grow_slot[line*SLOT_W+:SLOT_W] == loss_next)
        loss_next_hi = grow_hi[line*K_W+:K_W];
    end

    // An interval made after the first one in this cycle is not linked yet
    // and follows it, or it would drop out of the list.
    for (line = 0; line < LINES; line = line + 1) begin
      if (make_valid[line] && make_ctx[line] == loss_ctx && !make_after_head[line] &&
          make_after[line*SLOT_W+:SLOT_W] == loss_first) begin
        loss_next_valid = 1'b1;
        loss_next = spare_slot[line*SLOT_W+:SLOT_W];
        loss_next_lo = make_key[line*K_W+:K_W];
        loss_next_hi = make_key[line*K_W+:K_W];
      end
    end
  end

  wire release_touch = link_valid_reg[release_slot] && !release_grown &&
      release_next_lo == release_to && release_hi + 1'b1 == release_to;
  wire loss_empties = loss_valid && first_valid[loss_ctx] && below_key(loss_first_end, loss_to);

  // TABLE UPDATE
  always @(posedge clk) begin : table_update
    integer line;
    integer slot;
    reg [SLOT_W-1:0] target;
    reg [SLOT_W-1:0] made;
    reg ctx;

    // growth of an interval's end
    for (line = 0; line < LINES; line = line + 1) begin
      if (grow_valid[line]) hi_reg[grow_slot[line*SLOT_W+:SLOT_W]] <= grow_hi[line*K_W+:K_W];
    end

    // new intervals and their links
    for (line = 0; line < LINES; line = line + 1) begin
      if (make_valid[line]) begin
        made = spare_slot[line*SLOT_W+:SLOT_W];
        lo_reg[made] <= make_key[line*K_W+:K_W];
        hi_reg[made] <= make_key[line*K_W+:K_W];
        ctx_reg[made] <= make_ctx[line];
        link_valid_reg[made] <= make_next_valid[line];
        link_reg[made] <= make_next[line*SLOT_W+:SLOT_W];
        if (!make_after_head[line]) begin
          target = make_after[line*SLOT_W+:SLOT_W];
          link_valid_reg[target] <= 1'b1;
          link_reg[target] <= made;
        end
      end
    end

    // a release trims its interval to the new expected number
    if (release_valid) lo_reg[release_slot] <= release_to;

    // dead intervals
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      ctx = ctx_reg[slot];
      dead_reg[slot] <= listed_reg[slot] && below_key(hi_reg[slot], expected_less[ctx*K_W+:K_W]);
    end

    // slot ownership
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (rst || !feed_enable) begin
        used_reg[slot]   <= 1'b0;
        listed_reg[slot] <= 1'b0;
      end else begin
        if ((dead_reg[slot] && !referenced[slot]) || (init_valid && (ctx_reg[slot] == init_ctx || init_other) &&
                                                      listed_reg[slot])) begin
          used_reg[slot]   <= 1'b0;
          listed_reg[slot] <= 1'b0;
        end
        for (line = 0; line < LINES; line = line + 1) begin
          if (make_valid[line] && spare_slot[line*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0])
            listed_reg[slot] <= 1'b1;
          if ((!spare_valid[line] || make_valid[line]) && pick_valid[line] && pick_slot[line*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0])
            used_reg[slot] <= 1'b1;
        end
      end
    end

    // spares
    for (line = 0; line < LINES; line = line + 1) begin
      if (rst || !feed_enable) spare_valid[line] <= 1'b0;
      else if (!spare_valid[line] || make_valid[line]) spare_valid[line] <= pick_valid[line];
      if (!spare_valid[line] || make_valid[line])
        spare_slot[line*SLOT_W+:SLOT_W] <= pick_slot[line*SLOT_W+:SLOT_W];
    end

    // first intervals
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (rst || !feed_enable || (init_valid && (init_ctx == slot[0] || init_other))) begin
        first_valid[slot] <= 1'b0;
      end else if (release_valid && release_ctx == slot[0] && release_touch) begin
        // The released interval ends just below the next one, which then
        // leads. Left as an empty first interval, it would take a message at
        // the new expected number as a first copy.
        first_valid[slot] <= 1'b1;
        first_slot[slot*SLOT_W+:SLOT_W] <= release_next;
        first_lo[slot*K_W+:K_W] <= release_next_lo;
        first_hi[slot*K_W+:K_W] <= release_next_hi;
      end else if (release_valid && release_ctx == slot[0]) begin
        first_valid[slot] <= 1'b1;
        first_slot[slot*SLOT_W+:SLOT_W] <= release_slot;
        first_lo[slot*K_W+:K_W] <= release_to;
        first_hi[slot*K_W+:K_W] <= release_hi;
      end else begin
        if (loss_empties && loss_ctx == slot[0]) begin
          // the emptied first interval falls below the loss
          first_valid[slot] <= loss_next_valid;
          first_slot[slot*SLOT_W+:SLOT_W] <= loss_next;
          first_lo[slot*K_W+:K_W] <= loss_next_lo;
          first_hi[slot*K_W+:K_W] <= loss_next_hi;
        end
        for (line = 0; line < LINES; line = line + 1) begin
          if (grow_valid[line] && first_valid[slot] &&
              grow_slot[line*SLOT_W+:SLOT_W] == first_slot[slot*SLOT_W+:SLOT_W])
            first_hi[slot*K_W+:K_W] <= grow_hi[line*K_W+:K_W];
        end
        for (line = 0; line < LINES; line = line + 1) begin
          if (make_valid[line] && make_ctx[line] == slot[0] && make_after_head[line]) begin
            first_valid[slot] <= 1'b1;
            first_slot[slot*SLOT_W+:SLOT_W] <= spare_slot[line*SLOT_W+:SLOT_W];
            first_lo[slot*K_W+:K_W] <= make_key[line*K_W+:K_W];
            first_hi[slot*K_W+:K_W] <= make_key[line*K_W+:K_W];
          end
        end
      end
    end
  end

endmodule
