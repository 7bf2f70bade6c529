// Packet index of one feed: every admitted packet from its start to its release or pass.
`include "atk_defs.vh"

module atk_seq_index #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7,
    parameter integer SLOT_W  = 7
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      feed_enable,
    input  wire [               6:0] window,
    input  wire [              65:0] expected_key,
    input  wire                      front_ctx,            // context served by the release step
    input  wire                      draining,             // an old session is open
    input  wire                      init_valid,
    input  wire                      init_ctx,
    input  wire                      init_other,           // the other context too
    input  wire                      expected_moved,
    input  wire [     `ATK_TQ_W-1:0] now_tq,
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
    input  wire [ 3*`ATK_CELL_W-1:0] pkt_cell,
    input  wire [   3*`ATK_TQ_W-1:0] pkt_tq,
    input  wire [               2:0] ref_valid,
    input  wire [               2:0] ref_ctx,
    input  wire [               2:0] ref_drop,
    // messages, two cycles after the port
    input  wire [               2:0] msg_valid,
    input  wire [               2:0] msg_drop,
    input  wire [3*`ATK_CNT16_W-1:0] msg_index,
    output reg  [               2:0] start_valid,
    output reg  [               2:0] start_drop,
    output reg  [               2:0] start_held,
    output reg  [               2:0] reorder_drop,         // dropped for a full window or index
    output reg  [               2:0] late_recovery,
    output reg  [               2:0] start_settled,        // the first number was settled, for the skew
    // a loss that a start or a refusal needs at once
    output reg                       loss_valid,
    output reg  [              32:0] loss_from,            // R + 1 before the loss
    output reg  [              32:0] loss_to,
    output reg  [               2:0] loss_reason,
    output reg  [               1:0] loss_line,
    output reg  [     `ATK_TQ_W-1:0] loss_tq,
    output reg                       loss_reveal_valid,    // a held insert the scan does not show yet
    output reg  [               1:0] loss_reveal_line,
    output reg  [     `ATK_TQ_W-1:0] loss_reveal_tq,
    output reg  [     `ATK_TQ_W-1:0] loss_reveal_arrival,
    input  wire                      loss_room,            // the records can take two holes
    output reg  [              32:0] loss_run,             // R after the loss
    // run ends
    input  wire [              65:0] run_key,              // R + 1 of each context after the start stage's messages
    input  wire [              65:0] run_next_key,         // R + 1 of the next cycle
    input  wire [      DEPTH*33-1:0] entry_reach,          // end of the settled run from each first number
    output wire [         DEPTH-1:0] entry_used,
    output wire [         DEPTH-1:0] entry_ctx,
    output reg  [      DEPTH*33-1:0] entry_key,
    output wire [               2:0] insert_valid,
    output wire [     3*ENTRY_W-1:0] insert_id,
    output wire [               2:0] insert_ctx,
    output reg  [               2:0] insert_covered,
    output reg  [              98:0] insert_reach,
    output reg  [               2:0] msg_settle,           // the message stage's message belongs to an entry
    output reg  [               1:0] arriving,             // a ready entry is still arriving
    // packet ends, four cycles after the port
    input  wire [               2:0] close_valid,
    input  wire [               2:0] close_trunc,
    input  wire [3*`ATK_CNT16_W-1:0] close_count,
    input  wire [               2:0] close_slot_valid,
    input  wire [      3*SLOT_W-1:0] close_slot,
    input  wire [               2:0] close_first,
    input  wire [               2:0] close_cut,
    input  wire [               2:0] close_late,           // END of a packet cut before it
    // a truncated packet's announced end raises the mark
    output reg  [               2:0] trunc_valid,
    output reg  [               2:0] trunc_ctx,
    output reg  [              98:0] trunc_key,
    output reg  [               5:0] trunc_line,
    output reg  [   3*`ATK_TQ_W-1:0] trunc_tq,
    // scan results, a few cycles behind the entries
    output wire                      head_valid,
    output wire [       ENTRY_W-1:0] head_id,
    output wire                      above_valid,          // an entry above the expected number
    output wire [              32:0] above_key,            // lowest first number above it
    output wire [       ENTRY_W-1:0] reveal_id,            // earliest arrival above it
    output wire                      pass_valid,
    output wire [       ENTRY_W-1:0] pass_id,
    output wire                      front_empty,          // no entry of the front context
    output wire                      scan_busy,            // entries changed since the scan
    // entry read port
    input  wire [       ENTRY_W-1:0] read_id,
    output wire                      read_used,
    output wire                      read_ended,
    output wire                      read_held,
    output wire                      read_trunc,
    output wire [              32:0] read_key,
    output wire [              32:0] read_last,
    output wire                      read_slot_valid,
    output wire [        SLOT_W-1:0] read_slot,
    output wire [   `ATK_CELL_W-1:0] read_cell,
    output wire [               1:0] read_line,
    output wire [     `ATK_TQ_W-1:0] read_tq,
    output wire [     `ATK_TQ_W-1:0] read_arrival,
    output wire [               1:0] reveal_line,
    output wire [     `ATK_TQ_W-1:0] reveal_tq,
    output wire [     `ATK_TQ_W-1:0] reveal_arrival,
    output reg                       read_waiting,         // a cut packet before its END
    // removal by the release step
    input  wire                      remove_valid,
    input  wire [       ENTRY_W-1:0] remove_id,
    input  wire                      remove_owed,          // a pass left the outcome to the END
    // packets freed at their end, outcome of count zero
    output reg  [               2:0] free_valid,
    output reg  [ 3*`ATK_CELL_W-1:0] free_cell,
    output reg  [               2:0] free_trunc,
    output reg  [               2:0] free_held,
    output wire [               6:0] held_count
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer CELL_W = `ATK_CELL_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer STAMP_W = 24;

  function automatic below_key;
    input [K_W-1:0] left;
    input [K_W-1:0] right;
    reg [K_W-1:0] difference;
    begin
      difference = left - right;
      below_key  = difference[K_W-1];
    end
  endfunction


  // ENTRIES
  reg [DEPTH-1:0] used_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH-1:0] ended_reg;
  reg [DEPTH-1:0] held_reg;
  reg [DEPTH-1:0] counted_reg;
  reg [DEPTH-1:0] trunc_reg;
  reg [DEPTH-1:0] reached_reg;  // first number at or below the expected number
  reg [DEPTH-1:0] ready_reg;  // first number at or below the run end plus one
  reg [DEPTH-1:0] passed_reg;  // every number below it
  reg [DEPTH-1:0] slot_valid_reg;
  reg [STAMP_W-1:0] stamp_reg[0:DEPTH-1];
  reg [K_W-1:0] key_reg[0:DEPTH-1];
  reg [K_W-1:0] last_reg[0:DEPTH-1];
  reg [K_W-1:0] settled_reg[0:DEPTH-1];  // last number its messages have reached
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [CELL_W-1:0] cell_reg[0:DEPTH-1];
  reg [1:0] line_reg[0:DEPTH-1];
  reg [TQ_W-1:0] tq_reg[0:DEPTH-1];
  reg [TQ_W-1:0] arrival_reg[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp_next_reg;
  reg [6:0] held_count_reg;
  reg [LINES-1:0] line_open_reg;
  reg [ENTRY_W-1:0] line_entry_reg[0:LINES-1];
  reg [LINES-1:0] line_started_reg;  // an admitted packet is open on the line
  reg [LINES-1:0] line_held_reg;
  reg [CELL_W-1:0] line_cell_reg[0:LINES-1];

  assign held_count = held_count_reg;

  assign read_used = used_reg[read_id];
  assign read_ended = ended_reg[read_id];
  assign read_held = held_reg[read_id];
  assign read_trunc = trunc_reg[read_id];
  assign read_key = key_reg[read_id];
  assign read_last = last_reg[read_id];
  assign read_slot_valid = slot_valid_reg[read_id];
  assign read_slot = slot_reg[read_id];
  assign read_cell = cell_reg[read_id];
  assign read_line = line_reg[read_id];
  assign read_tq = tq_reg[read_id];
  assign read_arrival = arrival_reg[read_id];
  assign reveal_line = line_reg[reveal_id];
  assign reveal_tq = tq_reg[reveal_id];
  assign reveal_arrival = arrival_reg[reveal_id];

  wire [ENTRY_W-1:0] above_id_reg;


  reg [6:0] slots_next;

  // FREE ENTRIES
  // A start takes the first free entry that no earlier line of its cycle
  // took, so a line is never refused while one entry is left.
  reg [ENTRY_W-1:0] pick_id[0:LINES-1];
  reg [LINES*ENTRY_W-1:0] pick_ids;
  wire [LINES-1:0] free_valid_list;
  wire [LINES*ENTRY_W-1:0] free_id_list;

  atk_seq_free_pick #(
      .DEPTH(DEPTH),
      .ID_W (ENTRY_W),
      .PICKS(LINES)
  ) u_pick (
      .free      (~used_reg),
      .pick_valid(free_valid_list),
      .pick_id   (free_id_list)
  );

  // MESSAGE STAGE
  // Messages reach the entries' settled ends in the verdict stage, so a
  // start sees those of its own port cycle and no later one.
  reg [LINES-1:0] msg_valid_reg;
  reg [CNT_W-1:0] msg_index_reg [0:LINES-1];

  always @(posedge clk) begin : message_stage
    integer line;
    msg_valid_reg <= rst ? {LINES{1'b0}} : msg_valid & ~msg_drop;
    for (line = 0; line < LINES; line = line + 1) msg_index_reg[line] <= msg_index[line*CNT_W+:CNT_W];
  end

  // ENTRY VIEW
  reg [K_W-1:0] reach[0:DEPTH-1];

  assign entry_used = used_reg;
  assign entry_ctx  = ctx_reg;

  always @(*) begin : entry_view
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      entry_key[id*K_W+:K_W] = key_reg[id];
      reach[id] = entry_reach[id*K_W+:K_W];
    end
  end

  // The sticky flag is set from R + 1 of the next cycle, so it is exact in
  // the start cycle without a compare there.
  wire [DEPTH-1:0] ready_now = ready_reg;

  // READY ENTRIES STILL ARRIVING
  // Ends of this cycle act before its starts.
  reg [LINES-1:0] closing;
  reg [DEPTH-1:0] closing_ids;
  reg [1:0] ready_open;

  always @(*) begin : ready_arriving
    integer line;
    integer id;
    closing_ids = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      closing[line] = close_valid[line] && line_open_reg[line];
      if (closing[line]) closing_ids[line_entry_reg[line]] = 1'b1;
    end
    ready_open = 2'b00;
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (used_reg[id] && ready_now[id] && !ended_reg[id] && !closing_ids[id]) ready_open[ctx_reg[id]] = 1'b1;
    end
    arriving = ready_open;
  end

  // RECENT HELD INSERTS
  // The scan shows an entry three cycles after its insert, so the lowest
  // held entry is also taken from the held inserts of those cycles and of
  // the earlier lines of this cycle.
  localparam integer RECENT = 3;

  localparam integer CANDIDATES = 1 + RECENT * LINES;

  reg [LINES-1:0] recent_valid_reg[0:RECENT-1];
  reg [ENTRY_W-1:0] recent_id_reg[0:RECENT-1][0:LINES-1];
  reg [K_W-1:0] recent_key_reg[0:RECENT-1][0:LINES-1];

  // Candidates in start order: the scan's entry, then the recent inserts
  // from the oldest. All keys are registers, so the pairwise compares run in
  // parallel and the lowest is picked by a one-hot vote.
  reg base_valid;
  reg base_unknown;
  reg [K_W-1:0] base_key;
  reg base_ended;
  reg [K_W-1:0] base_reach;
  reg [K_W-1:0] base_next;

  wire above_fresh = used_reg[above_id_reg] && key_reg[above_id_reg] == above_key && !ready_now[above_id_reg];

  always @(*) begin : lowest_held
    integer age;
    integer line;
    integer cand;
    integer other;
    reg [CANDIDATES-1:0] valid;
    reg [CANDIDATES-1:0] win;
    reg [K_W-1:0] keys[0:CANDIDATES-1];
    reg [ENTRY_W-1:0] ids[0:CANDIDATES-1];
    reg beaten;
    valid[0] = above_valid;
    keys[0]  = above_key;
    ids[0]   = above_id_reg;
    for (age = RECENT - 1; age >= 0; age = age - 1) begin
      for (line = 0; line < LINES; line = line + 1) begin
        cand = 1 + (RECENT - 1 - age) * LINES + line;
        ids[cand] = recent_id_reg[age][line];
        keys[cand] = recent_key_reg[age][line];
        valid[cand] = recent_valid_reg[age][line] && used_reg[ids[cand]] && ctx_reg[ids[cand]] == front_ctx &&
            !ready_now[ids[cand]];
      end
    end
    for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin
      beaten = 1'b0;
      for (other = 0; other < CANDIDATES; other = other + 1) begin
        if (other != cand && valid[other] && (below_key(
                keys[other], keys[cand]
            ) || other < cand && keys[other] == keys[cand]))
          beaten = 1'b1;
      end
      win[cand] = valid[cand] && !beaten;
    end
    base_valid = |valid;
    // The scan trails the entries, so its lowest entry may have become
    // ready or left since. The lowest held entry is then not known.
    base_unknown = win[0] && !above_fresh;
    base_key = {K_W{1'b0}};
    base_ended = 1'b0;
    base_reach = {K_W{1'b0}};
    base_next = {K_W{1'b0}};
    for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin
      if (win[cand]) begin
        base_key   = base_key | keys[cand];
        base_ended = base_ended | ((ended_reg[ids[cand]] || closing_ids[ids[cand]]) && used_reg[ids[cand]]);
        base_reach = base_reach | reach[ids[cand]];
        base_next  = base_next | (reach[ids[cand]] + 1'b1);
      end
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
        copy_hit_reg[line][id] <= used_reg[id] && ctx_reg[id] == ctx && key_reg[id] == key;
        range_hit_reg[line][id] <= used_reg[id] && ctx_reg[id] == ctx && !below_key(
            key, key_reg[id]
        ) && !below_key(
            settled_reg[id], key
        );
      end
    end
  end

  // START DECISIONS
  // Starts are taken in line order. A start at or below the expected number,
  // or at most one past the run received from it, is not held. A held start
  // whose first number equals a held entry's is a copy and takes no window
  // slot while it arrives.
  reg [LINES-1:0] insert;
  reg [LINES-1:0] insert_held;
  reg [LINES-1:0] insert_reached;
  reg [LINES-1:0] insert_counted;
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
    reg lowest_unknown;
    reg [K_W-1:0] found_reach;
    reg [K_W-1:0] lowest_reach;
    reg [K_W-1:0] lowest_next;
    reg [1:0] taken;
    reg room;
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
      copy = |(copy_hit_reg[line] & used_reg & ~inserted_reg);
      received = 1'b0;
      found_reach = {K_W{1'b0}};
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (range_hit_reg[line][id] && used_reg[id] && !inserted_reg[id]) begin
          received = 1'b1;
          found_reach = found_reach | reach[id];
        end
      end
      for (other = 0; other < LINES; other = other + 1) begin
        if (last_insert_reg[other] && last_ctx_reg[other] == ctx && last_key_reg[other] == key) copy = 1'b1;
        if (last_settle_reg[other] && last_msg_ctx_reg[other] == ctx && last_msg_key_reg[other] == key) begin
          received = 1'b1;
          found_reach = found_reach | reach[last_msg_entry_reg[other]];
        end
      end
      // Every entry holding the first number lies in one settled run.
      insert_covered[line] = received;
      insert_reach[line*K_W+:K_W] = received ? found_reach : key - 1'b1;
      start_settled[line] = pkt_far[line] || !below_key(run_end, key) || received;
      for (other = 0; other < line; other = other + 1) begin
        if (insert[other] && pkt_ctx[other] == ctx && pkt_key[other*K_W+:K_W] == key) copy = 1'b1;
      end
      lowest_valid = base_valid;
      lowest_unknown = base_unknown;
      lowest = base_key;
      lowest_ended = base_ended;
      lowest_reach = base_reach;
      lowest_next = base_next;
      for (other = 0; other < line; other = other + 1) begin
        if (insert[other] && insert_held[other] && pkt_ctx[other] == ctx && (!lowest_valid || below_key(
                pkt_key[other*K_W+:K_W], lowest
            ))) begin
          lowest_valid = 1'b1;
          lowest_unknown = 1'b0;
          lowest = pkt_key[other*K_W+:K_W];
          lowest_ended = 1'b0;
          lowest_reach = insert_reach[other*K_W+:K_W];
          lowest_next = insert_reach[other*K_W+:K_W] + 1'b1;
        end
      end
      full = {1'b0, slots_next} + {4'd0, counted_new} >= {1'b0, window};
      room = free_valid_list[taken];
      pick_id[line] = free_id_list[taken*ENTRY_W+:ENTRY_W];
      pick_ids[line*ENTRY_W+:ENTRY_W] = pick_id[line];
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
        end else if (lowest_unknown) begin
          reorder_drop[line] = 1'b1;
        end else if (lowest_ended) begin
          // the lowest hole is lost, which frees the lowest held entry
          window_loss = 1'b1;
          window_loss_to = lowest;
          // R also runs over the settled run from the lowest held entry, and
          // the packet is at the run when that reaches it.
          window_loss_run = lowest_reach;
          if (!below_key(lowest_next, key)) begin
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
          lowest_valid && !lowest_unknown && loss_room && !open_now[ctx]) begin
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
    for (line = 0; line < LINES; line = line + 1)
    msg_settle[line] = pkt_valid[line] ? insert[line] : line_open_reg[line];
  end

  always @(posedge clk) begin : last_changes
    integer line;
    inserted_reg <= {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (insert[line]) inserted_reg[pick_id[line]] <= 1'b1;
      last_insert_reg[line] <= !rst && insert[line];
      last_ctx_reg[line] <= pkt_ctx[line];
      last_key_reg[line] <= pkt_key[line*K_W+:K_W];
      last_settle_reg[line] <= !rst && msg_valid_reg[line] && msg_settle[line];
      last_msg_ctx_reg[line] <= pkt_valid[line] ? pkt_ctx[line] : ctx_reg[line_entry_reg[line]];
      last_msg_key_reg[line] <= (pkt_valid[line] ? pkt_key[line*K_W+:K_W] : key_reg[line_entry_reg[line]]) +
          {{(K_W - CNT_W) {1'b0}}, msg_index_reg[line]};
      last_msg_entry_reg[line] <= pkt_valid[line] ? pick_id[line] : line_entry_reg[line];
    end
  end

  always @(posedge clk) begin : recent_inserts  // held inserts of the last three cycles
    integer age;
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      recent_valid_reg[0][line] <= !rst && insert[line] && insert_held[line];
      recent_id_reg[0][line] <= pick_id[line];
      recent_key_reg[0][line] <= pkt_key[line*K_W+:K_W];
      for (age = 1; age < RECENT; age = age + 1) begin
        recent_valid_reg[age][line] <= !rst && recent_valid_reg[age-1][line];
        recent_id_reg[age][line] <= recent_id_reg[age-1][line];
        recent_key_reg[age][line] <= recent_key_reg[age-1][line];
      end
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

  // REVEALING ENTRY OF A LOSS
  // The scan does not show the held inserts of the last three cycles, nor
  // those of the lines before the loss in this cycle. The oldest of them
  // reveals the hole when the scan shows no waiting entry.
  always @(*) begin : loss_reveal
    integer age;
    integer line;
    reg [ENTRY_W-1:0] recent;
    loss_reveal_valid = 1'b0;
    loss_reveal_line = 2'd0;
    loss_reveal_tq = {TQ_W{1'b0}};
    loss_reveal_arrival = {TQ_W{1'b0}};
    for (age = RECENT - 1; age >= 0; age = age - 1) begin
      for (line = 0; line < LINES; line = line + 1) begin
        recent = recent_id_reg[age][line];
        if (!loss_reveal_valid && recent_valid_reg[age][line] && used_reg[recent] && ctx_reg[recent] == front_ctx &&
            !ready_now[recent]) begin
          loss_reveal_valid = 1'b1;
          loss_reveal_line = line_reg[recent];
          loss_reveal_tq = tq_reg[recent];
          loss_reveal_arrival = arrival_reg[recent];
        end
      end
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (!loss_reveal_valid && line[1:0] < loss_line && insert[line] && insert_held[line] &&
          pkt_ctx[line] == front_ctx) begin
        loss_reveal_valid = 1'b1;
        loss_reveal_line = line[1:0];
        loss_reveal_tq = pkt_tq[line*TQ_W+:TQ_W];
        loss_reveal_arrival = now_tq;
      end
    end
  end

  // CUT PACKETS
  // A cut entry that is passed before its packet's END sends its outcome at
  // that END, because the port's writer owns the cells until then. An END
  // in the pass cycle is taken first, and the pass then sends it.
  reg [LINES-1:0] cut_wait_reg;  // a cut entry in the index, END not yet seen
  reg [LINES-1:0] cut_owed_reg;  // passed, outcome due at the END
  reg [LINES-1:0] cut_owed_now;

  always @(*) begin : cut_waiting
    integer line;
    read_waiting = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (cut_wait_reg[line] && !close_late[line] && line_entry_reg[line] == read_id) read_waiting = 1'b1;
      cut_owed_now[line] = cut_owed_reg[line] ||
          (remove_valid && remove_owed && cut_wait_reg[line] && line_entry_reg[line] == remove_id);
    end
  end

  // ENDS
  reg [LINES-1:0] end_free;
  reg [ENTRY_W-1:0] end_id[0:LINES-1];

  always @(*) begin : ends
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      end_id[line] = line_entry_reg[line];
      end_free[line] = close_valid[line] && line_open_reg[line] && !close_first[line];
      // A cut packet that received nothing leaves the index at the cut and
      // gets its outcome at its END, because the port's writer owns its
      // cells until then.
      free_valid[line] = (end_free[line] && !close_cut[line]) ||
          ((close_valid[line] || close_late[line]) && line_started_reg[line] && !line_open_reg[line]) ||
          (close_late[line] && cut_owed_now[line]);
      free_cell[line*CELL_W+:CELL_W] = line_cell_reg[line];
      free_trunc[line] = close_trunc[line];
      free_held[line] = line_held_reg[line];
      trunc_valid[line] = close_valid[line] && line_open_reg[line] && close_trunc[line] && !close_cut[line];
      trunc_ctx[line] = ctx_reg[end_id[line]];
      trunc_key[line*K_W+:K_W] = last_reg[end_id[line]] + 1'b1;
      trunc_line[line*2+:2] = line_reg[end_id[line]];
      trunc_tq[line*TQ_W+:TQ_W] = tq_reg[end_id[line]];
    end
  end

  // ENTRY UPDATE
  assign insert_valid = insert;
  assign insert_ctx   = pkt_ctx;
  assign insert_id    = pick_ids;

  reg enabled_reg;

  always @(posedge clk) enabled_reg <= !rst && feed_enable;

  wire changed = |(close_valid & line_open_reg) || remove_valid || |insert || (enabled_reg && !feed_enable);

  always @(posedge clk) begin : entries
    integer line;
    integer id;
    reg [ENTRY_W-1:0] entry;
    reg [STAMP_W-1:0] stamp;
    reg ctx;
    stamp = stamp_next_reg;

    // sticky position against the expected number
    for (id = 0; id < DEPTH; id = id + 1) begin
      ctx = ctx_reg[id];
      if (!below_key(expected_key[ctx*K_W+:K_W], key_reg[id])) reached_reg[id] <= 1'b1;
      if (!below_key(run_next_key[ctx*K_W+:K_W], key_reg[id])) ready_reg[id] <= 1'b1;
      if (below_key(last_reg[id], expected_key[ctx*K_W+:K_W])) passed_reg[id] <= 1'b1;
    end

    // ends
    for (line = 0; line < LINES; line = line + 1) begin
      entry = end_id[line];
      if (close_valid[line] && line_open_reg[line]) begin
        ended_reg[entry] <= 1'b1;
        trunc_reg[entry] <= close_trunc[line];
        last_reg[entry] <= key_reg[entry] + {{(K_W - CNT_W) {1'b0}}, close_count[line*CNT_W+:CNT_W]} - 1'b1;
        slot_valid_reg[entry] <= close_slot_valid[line];
        slot_reg[entry] <= close_slot[line*SLOT_W+:SLOT_W];
        if (end_free[line]) begin
          used_reg[entry] <= 1'b0;
        end
      end
    end

    // messages
    for (line = 0; line < LINES; line = line + 1) begin
      entry = line_entry_reg[line];
      if (msg_valid_reg[line] && line_open_reg[line] && !insert[line])
        settled_reg[entry] <= key_reg[entry] + {{(K_W - CNT_W) {1'b0}}, msg_index_reg[line]};
    end

    // removal by the release step
    if (remove_valid) begin
      used_reg[remove_id] <= 1'b0;
    end

    // inserts
    for (line = 0; line < LINES; line = line + 1) begin
      entry = pick_id[line];
      if (insert[line]) begin
        used_reg[entry] <= 1'b1;
        ctx_reg[entry] <= pkt_ctx[line];
        ended_reg[entry] <= 1'b0;
        held_reg[entry] <= insert_held[line];
        counted_reg[entry] <= insert_counted[line];
        trunc_reg[entry] <= 1'b0;
        reached_reg[entry] <= insert_reached[line];
        ready_reg[entry] <= !insert_held[line] || !below_key(
            run_next_key[pkt_ctx[line]*K_W+:K_W], pkt_key[line*K_W+:K_W]
        );
        passed_reg[entry] <= 1'b0;
        slot_valid_reg[entry] <= 1'b0;
        stamp_reg[entry] <= stamp;
        stamp = stamp + 1'b1;
        key_reg[entry] <= pkt_key[line*K_W+:K_W];
        last_reg[entry] <= pkt_key[line*K_W+:K_W] + {{(K_W - CNT_W) {1'b0}}, pkt_count[line*CNT_W+:CNT_W]} - 1'b1;
        settled_reg[entry] <= pkt_key[line*K_W+:K_W] - 1'b1;
        if (msg_valid_reg[line])
          settled_reg[entry] <= pkt_key[line*K_W+:K_W] + {{(K_W - CNT_W) {1'b0}}, msg_index_reg[line]};
        cell_reg[entry] <= pkt_cell[line*CELL_W+:CELL_W];
        line_reg[entry] <= line[1:0];
        tq_reg[entry] <= pkt_tq[line*TQ_W+:TQ_W];
        arrival_reg[entry] <= now_tq;
      end
    end

    // a context set up afresh starts empty
    if (init_valid) begin
      for (id = 0; id < DEPTH; id = id + 1) begin
        if ((ctx_reg[id] == init_ctx || init_other) && used_reg[id]) begin
          used_reg[id] <= 1'b0;
        end
      end
    end

    for (line = 0; line < LINES; line = line + 1) begin
      if (rst || !feed_enable) line_open_reg[line] <= 1'b0;
      else if (pkt_valid[line]) line_open_reg[line] <= insert[line];
      else if (close_valid[line]) line_open_reg[line] <= 1'b0;
      if (pkt_valid[line]) line_entry_reg[line] <= pick_id[line];
      // A packet still arriving at a disable is freed at its END.
      if (rst) line_started_reg[line] <= 1'b0;
      else if (pkt_valid[line]) line_started_reg[line] <= 1'b1;
      else if (close_late[line] || close_valid[line] && !(close_cut[line] && end_free[line]))
        line_started_reg[line] <= 1'b0;
      if (pkt_valid[line]) line_cell_reg[line] <= pkt_cell[line*CELL_W+:CELL_W];
      if (rst) cut_wait_reg[line] <= 1'b0;
      else if (close_valid[line] && close_cut[line] && line_open_reg[line] && !end_free[line])
        cut_wait_reg[line] <= 1'b1;
      else if (close_late[line] || (remove_valid && line_entry_reg[line] == remove_id)) cut_wait_reg[line] <= 1'b0;
      if (rst || close_late[line]) cut_owed_reg[line] <= 1'b0;
      else cut_owed_reg[line] <= cut_owed_now[line];
      if (pkt_valid[line]) line_held_reg[line] <= insert[line] && insert_held[line];
    end

    // feed disable
    // Ended entries stay until the release step passes them with a count of
    // zero, so the buffer frees their cells. Arriving ones leave at once and
    // get their outcome at their END.
    if (!feed_enable) begin
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (ended_reg[id] || closing_ids[id]) passed_reg[id] <= 1'b1;
        else used_reg[id] <= 1'b0;
      end
    end

    if (rst) used_reg <= {DEPTH{1'b0}};
    if (rst || !feed_enable) stamp_next_reg <= {STAMP_W{1'b0}};
    else stamp_next_reg <= stamp;
  end

  // WINDOW SLOTS
  // A slot is taken by an early entry that is not a copy until E reaches
  // its first number. The count trails the entries by a cycle, and the
  // starts of that cycle are added to it.

  always @(*) begin : slots
    integer id;
    slots_next = 7'd0;
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (used_reg[id] && counted_reg[id] && !ready_now[id]) slots_next = slots_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || !feed_enable) held_count_reg <= 7'd0;
    else held_count_reg <= slots_next;
  end

  // SCAN
  reg [DEPTH*STAMP_W-1:0] stamp_flat;

  always @(*) begin : stamps
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) stamp_flat[id*STAMP_W+:STAMP_W] = stamp_reg[id];
  end

  atk_seq_scan #(
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_scan (
      .clk        (clk),
      .rst        (rst),
      .front_ctx  (front_ctx),
      .changed    (changed || init_valid || expected_moved),
      .used       (used_reg),
      .ctx        (ctx_reg),
      .reached    (reached_reg),
      .passed     (passed_reg),
      .ended      (ended_reg),
      .ready      (ready_reg),
      .keys       (entry_key),
      .stamps     (stamp_flat),
      .head_valid (head_valid),
      .head_id    (head_id),
      .above_valid(above_valid),
      .above_key  (above_key),
      .above_id   (above_id_reg),
      .reveal_id  (reveal_id),
      .pass_valid (pass_valid),
      .pass_id    (pass_id),
      .front_empty(front_empty),
      .scan_busy  (scan_busy)
  );

endmodule
