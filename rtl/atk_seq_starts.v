// Start decisions of the packet index: copies, received numbers, held starts and window losses.
`include "atk_defs.vh"

module atk_seq_starts #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [               6:0] window,
    input  wire [              65:0] expected_key,
    input  wire                      front_ctx,
    input  wire                      draining,
    input  wire                      loss_room,
    input  wire [              65:0] run_key,
    // packet starts, three cycles after the port for the searches
    input  wire [               2:0] ahead_ctx,
    input  wire [              98:0] ahead_key,
    // packet starts, four cycles after the port
    input  wire [               2:0] pkt_valid,
    input  wire [               2:0] pkt_ctx,
    input  wire [               2:0] pkt_drop,
    input  wire [               2:0] pkt_far,
    input  wire [              98:0] pkt_key,
    input  wire [3*`ATK_CNT16_W-1:0] pkt_count,
    input  wire [   3*`ATK_TQ_W-1:0] pkt_tq,
    input  wire [               2:0] ref_valid,
    input  wire [               2:0] ref_ctx,
    input  wire [               2:0] ref_drop,
    // messages of the message stage
    input  wire [               2:0] msg_valid,
    input  wire [3*`ATK_CNT16_W-1:0] msg_index,
    // entries
    input  wire [               2:0] line_open,
    input  wire [     3*ENTRY_W-1:0] line_entry,
    input  wire [         DEPTH-1:0] entry_used,
    input  wire [         DEPTH-1:0] entry_ctx,
    input  wire [         DEPTH-1:0] entry_leaving,   // freed at its END in this cycle
    input  wire [      DEPTH*33-1:0] entry_key,
    input  wire [      DEPTH*33-1:0] entry_settled,
    input  wire [      DEPTH*33-1:0] entry_reach,
    input  wire [               2:0] pick_valid,
    input  wire [     3*ENTRY_W-1:0] pick_ids,
    output reg  [     3*ENTRY_W-1:0] take_ids,        // entry each line's start takes
    output reg  [       3*DEPTH-1:0] mate_ids,        // entries with the start's first number
    input  wire [               1:0] ready_open,
    input  wire [               6:0] slots_next,
    // lowest held entry before this cycle's starts
    input  wire                      base_valid,
    input  wire [              32:0] base_key,
    input  wire                      base_ended,
    input  wire [              32:0] base_reach,
    output reg  [               2:0] insert,
    output reg  [               2:0] insert_held,
    output reg  [               2:0] insert_reached,
    output reg  [               2:0] insert_counted,
    output reg  [               2:0] insert_covered,
    output reg  [              98:0] insert_reach,
    output reg  [               2:0] msg_settle,
    output reg  [               2:0] start_valid,
    output reg  [               2:0] start_drop,
    output reg  [               2:0] start_held,
    output reg  [               2:0] reorder_drop,
    output reg  [               2:0] late_recovery,
    output reg  [               2:0] start_settled,
    output reg                       loss_valid,
    output reg  [              32:0] loss_from,
    output reg  [              32:0] loss_to,
    output reg  [               2:0] loss_reason,
    output reg  [               1:0] loss_line,
    output reg  [     `ATK_TQ_W-1:0] loss_tq,
    output reg  [              32:0] loss_run
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;

  `include "atk_seq_key.vh"

  // ENTRY AND LINE VIEW
  reg [K_W-1:0] keys[0:DEPTH-1];
  reg [K_W-1:0] settled[0:DEPTH-1];
  reg [K_W-1:0] reach[0:DEPTH-1];
  reg [ENTRY_W-1:0] pick_id[0:LINES-1];
  reg [ENTRY_W-1:0] line_id[0:LINES-1];
  reg [CNT_W-1:0] msg_count[0:LINES-1];

  always @(*) begin : entry_view
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      keys[id] = entry_key[id*K_W+:K_W];
      settled[id] = entry_settled[id*K_W+:K_W];
      reach[id] = entry_reach[id*K_W+:K_W];
    end
  end

  always @(*) begin : line_view
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      line_id[line]   = line_entry[line*ENTRY_W+:ENTRY_W];
      msg_count[line] = msg_index[line*CNT_W+:CNT_W];
    end
  end

  // SEARCH AHEAD
  // The copy and received searches of a start run a cycle ahead on the
  // table as it was then. The start cycle drops entries inserted since and
  // adds the inserts and messages of that cycle.
  reg [DEPTH-1:0] copy_hit_reg[0:LINES-1];
  reg [DEPTH-1:0] range_hit_reg[0:LINES-1];
  reg [DEPTH-1:0] inserted_reg;
  reg [LINES-1:0] last_insert_reg;
  reg [LINES-1:0] last_ctx_reg;
  reg [ENTRY_W-1:0] last_id_reg[0:LINES-1];
  reg [K_W-1:0] last_key_reg[0:LINES-1];
  reg [LINES-1:0] last_settle_reg;
  reg [LINES-1:0] last_msg_ctx_reg;
  reg [K_W-1:0] last_msg_key_reg[0:LINES-1];
  reg [ENTRY_W-1:0] last_msg_entry_reg[0:LINES-1];

  always @(posedge clk) begin : search_ahead
    integer line;
    integer id;
    reg ctx;
    reg [K_W-1:0] key;
    for (line = 0; line < LINES; line = line + 1) begin
      ctx = ahead_ctx[line];
      key = ahead_key[line*K_W+:K_W];
      for (id = 0; id < DEPTH; id = id + 1) begin
        copy_hit_reg[line][id] <= entry_used[id] && entry_ctx[id] == ctx && keys[id] == key;
        range_hit_reg[line][id] <= entry_used[id] && entry_ctx[id] == ctx && !below_key(
            key, keys[id]
        ) && !below_key(
            settled[id], key
        );
      end
    end
  end

  // START DECISIONS
  // Starts are taken in line order. A start at or below the expected number,
  // or at most one past the run received from it, is not held. A held start
  // whose first number equals a held entry's is a copy and takes no window
  // slot while it arrives. An entry freed at its END in this cycle has left.
  reg [LINES-1:0] duplicate;
  reg [2:0] counted_new;
  reg window_loss;
  reg [K_W-1:0] window_loss_to;
  reg [K_W-1:0] window_loss_run;  // R after the loss
  reg [1:0] window_loss_line;
  reg [TQ_W-1:0] window_loss_tq;
  reg quota_loss;
  reg [K_W-1:0] quota_loss_to;
  reg [K_W-1:0] quota_loss_run;
  reg [1:0] quota_loss_line;
  reg [TQ_W-1:0] quota_loss_tq;

  always @(*) begin : starts
    integer line;
    integer other;
    integer id;
    reg [1:0] taken;
    reg room;
    reg ctx;
    reg [K_W-1:0] key;
    reg [K_W-1:0] expected;
    reg [K_W-1:0] run_end;
    reg [K_W-1:0] last;
    reg [1:0] open_now;
    reg below;
    reg early;
    reg copy;
    reg received;
    reg full;
    reg [K_W-1:0] lowest;
    reg lowest_valid;
    reg lowest_ended;
    reg [K_W-1:0] found_reach;
    reg [K_W-1:0] lowest_reach;
    counted_new = 3'd0;
    taken = 2'd0;
    quota_loss = 1'b0;
    quota_loss_to = {K_W{1'b0}};
    quota_loss_run = {K_W{1'b0}};
    quota_loss_line = 2'd0;
    quota_loss_tq = {TQ_W{1'b0}};
    window_loss = 1'b0;
    window_loss_to = {K_W{1'b0}};
    window_loss_run = {K_W{1'b0}};
    window_loss_line = 2'd0;
    window_loss_tq = {TQ_W{1'b0}};
    open_now = ready_open;
    for (line = 0; line < LINES; line = line + 1) begin
      ctx = pkt_ctx[line];
      key = pkt_key[line*K_W+:K_W];
      expected = expected_key[ctx*K_W+:K_W];
      run_end = run_key[ctx*K_W+:K_W] - 1'b1;
      // a loss of an earlier line, which always ends above R + 1
      if (window_loss && ctx == front_ctx) run_end = window_loss_run;
      if (quota_loss && ctx == front_ctx) run_end = quota_loss_run;
      last = key + {{(K_W - CNT_W) {1'b0}}, pkt_count[line*CNT_W+:CNT_W]} - 1'b1;
      duplicate[line] = pkt_valid[line] && !pkt_drop[line] && (pkt_far[line] || !below_key(run_end, last));
      late_recovery[line] = duplicate[line] && line[1:0] == `ATK_LINE_R;
      below = pkt_far[line] || !below_key(expected, key);
      early = !below && below_key(run_end + 1'b1, key);
      mate_ids[line*DEPTH+:DEPTH] = copy_hit_reg[line] & entry_used & ~inserted_reg;
      received = 1'b0;
      found_reach = {K_W{1'b0}};
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (range_hit_reg[line][id] && entry_used[id] && !inserted_reg[id]) begin
          received = 1'b1;
          found_reach = found_reach | reach[id];
        end
      end
      for (other = 0; other < LINES; other = other + 1) begin
        for (id = 0; id < DEPTH; id = id + 1) begin
          if (last_insert_reg[other] && last_ctx_reg[other] == ctx && last_key_reg[other] == key &&
              last_id_reg[other] == id[ENTRY_W-1:0])
            mate_ids[line*DEPTH+id] = entry_used[id];
        end
        if (last_settle_reg[other] && last_msg_ctx_reg[other] == ctx && last_msg_key_reg[other] == key) begin
          received = 1'b1;
          found_reach = found_reach | reach[last_msg_entry_reg[other]];
        end
      end
      copy = |(mate_ids[line*DEPTH+:DEPTH] & ~entry_leaving);
      // Every entry holding the first number lies in one settled run.
      insert_covered[line] = received;
      insert_reach[line*K_W+:K_W] = received ? found_reach : key - 1'b1;
      start_settled[line] = pkt_far[line] || !below_key(run_end, key) || received;
      for (other = 0; other < line; other = other + 1) begin
        if (insert[other] && pkt_ctx[other] == ctx && pkt_key[other*K_W+:K_W] == key) copy = 1'b1;
      end
      lowest_valid = base_valid;
      lowest = base_key;
      lowest_ended = base_ended;
      lowest_reach = base_reach;
      for (other = 0; other < line; other = other + 1) begin
        if (insert[other] && insert_held[other] && pkt_ctx[other] == ctx && (!lowest_valid || below_key(
                pkt_key[other*K_W+:K_W], lowest
            ))) begin
          lowest_valid = 1'b1;
          lowest = pkt_key[other*K_W+:K_W];
          lowest_ended = 1'b0;
          lowest_reach = insert_reach[other*K_W+:K_W];
        end
      end
      full = {1'b0, slots_next} + {4'd0, counted_new} >= {1'b0, window};
      // a start takes the first free entry no earlier line of its cycle took
      room = pick_valid[taken];
      pick_id[line] = pick_ids[taken*ENTRY_W+:ENTRY_W];
      take_ids[line*ENTRY_W+:ENTRY_W] = pick_id[line];
      insert[line] = pkt_valid[line] && !pkt_drop[line] && !duplicate[line] && room;
      insert_held[line] = early;
      insert_reached[line] = below;
      insert_counted[line] = early && !copy;
      reorder_drop[line] = 1'b0;
      if (pkt_valid[line] && !pkt_drop[line] && !duplicate[line] && !room) reorder_drop[line] = 1'b1;
      if (insert[line] && early && !copy && full) begin
        // window full
        if (ctx != front_ctx || window_loss || quota_loss || !loss_room || open_now[ctx]) begin
          reorder_drop[line] = 1'b1;
        end else if (!lowest_valid || below_key(key, lowest)) begin
          // the numbers below this packet are lost and it starts at E
          window_loss = 1'b1;
          window_loss_to = key;
          window_loss_run = key - 1'b1;
          window_loss_line = line[1:0];
          window_loss_tq = pkt_tq[line*TQ_W+:TQ_W];
          insert_held[line] = 1'b0;
          insert_counted[line] = 1'b0;
        end else if (lowest_ended) begin
          // the lowest hole is lost, which frees the lowest held entry
          window_loss = 1'b1;
          window_loss_to = lowest;
          // R also runs over the settled run from the lowest held entry, and
          // the packet is at the run when that reaches it.
          window_loss_run = lowest_reach;
          if (!below_key(lowest_reach, key - 1'b1)) begin
            insert_held[line] = 1'b0;
            insert_counted[line] = 1'b0;
          end
          window_loss_line = line[1:0];
          window_loss_tq   = pkt_tq[line*TQ_W+:TQ_W];
        end else begin
          reorder_drop[line] = 1'b1;
        end
      end
      if (reorder_drop[line]) insert[line] = 1'b0;
      if (insert[line] && insert_counted[line]) counted_new = counted_new + 1'b1;
      if (insert[line]) taken = taken + 1'b1;
      if (insert[line] && !insert_held[line]) open_now[ctx] = 1'b1;
      start_valid[line] = pkt_valid[line];
      start_drop[line]  = pkt_drop[line] || reorder_drop[line];
      start_held[line]  = insert_held[line];

      // quota refusal
      if (ref_valid[line] && !ref_drop[line] && ref_ctx[line] == front_ctx && !draining && !window_loss && !quota_loss &&
          lowest_valid && loss_room && !open_now[ctx]) begin
        quota_loss = 1'b1;
        quota_loss_to = lowest;
        quota_loss_run = lowest_reach;
        quota_loss_line = line[1:0];
        quota_loss_tq = pkt_tq[line*TQ_W+:TQ_W];
      end
    end
  end

  // Messages settle numbers of the entry open on their line, or of the
  // entry that their packet's start takes in this cycle.
  always @(*) begin : settles
    integer line;
    for (line = 0; line < LINES; line = line + 1) msg_settle[line] = pkt_valid[line] ? insert[line] : line_open[line];
  end

  always @(posedge clk) begin : last_changes
    integer line;
    inserted_reg <= {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (insert[line]) inserted_reg[pick_id[line]] <= 1'b1;
      last_insert_reg[line] <= !rst && insert[line];
      last_ctx_reg[line] <= pkt_ctx[line];
      last_id_reg[line] <= pick_id[line];
      last_key_reg[line] <= pkt_key[line*K_W+:K_W];
      last_settle_reg[line] <= !rst && msg_valid[line] && msg_settle[line];
      last_msg_ctx_reg[line] <= pkt_valid[line] ? pkt_ctx[line] : entry_ctx[line_id[line]];
      last_msg_key_reg[line] <= (pkt_valid[line] ? pkt_key[line*K_W+:K_W] : keys[line_id[line]]) +
          {{(K_W - CNT_W) {1'b0}}, msg_count[line]};
      last_msg_entry_reg[line] <= pkt_valid[line] ? pick_id[line] : line_id[line];
    end
  end

  // LOSSES
  // A start at a full window and a quota refusal each declare the numbers
  // from R + 1, at most one of them a cycle.
  always @(*) begin : losses
    loss_valid = window_loss || quota_loss;
    loss_from = run_key[front_ctx*K_W+:K_W];
    loss_to = window_loss ? window_loss_to : quota_loss_to;
    loss_run = window_loss ? window_loss_run : quota_loss_run;
    loss_reason = window_loss ? `ATK_LR_WINDOW : `ATK_LR_QUOTA;
    loss_line = window_loss ? window_loss_line : quota_loss_line;
    loss_tq = window_loss ? window_loss_tq : quota_loss_tq;
  end
endmodule
