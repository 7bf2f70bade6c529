// Window of the packet index: the lowest held entry and the window slots taken.
`include "atk_defs.vh"

module atk_seq_window #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 front_ctx,
    input  wire [    DEPTH-1:0] entry_used,
    input  wire [    DEPTH-1:0] entry_ctx,
    input  wire [    DEPTH-1:0] entry_ready,
    input  wire [    DEPTH-1:0] entry_ended,
    input  wire [ DEPTH*33-1:0] entry_key,
    input  wire [ DEPTH*33-1:0] entry_reach,
    input  wire [    DEPTH-1:0] entry_closing,   // END in this cycle
    input  wire [    DEPTH-1:0] entry_leaving,   // freed at its END in this cycle
    // lines
    input  wire [          2:0] line_free,       // the line's entry is freed at its END
    input  wire [          2:0] line_drop,       // the line's arriving entry leaves at a disable
    input  wire [3*ENTRY_W-1:0] line_entry,
    // removal by the release step
    input  wire                 remove_valid,
    input  wire [  ENTRY_W-1:0] remove_id,
    // starts of this cycle
    input  wire [          2:0] pkt_valid,
    input  wire [          2:0] pkt_ctx,
    input  wire [         98:0] pkt_key,
    input  wire [  3*DEPTH-1:0] mate_ids,        // entries with the start's first number
    input  wire [          2:0] insert,
    input  wire [          2:0] insert_counted,
    input  wire [3*ENTRY_W-1:0] insert_id,
    // before this cycle's starts, after its ends
    output reg  [          6:0] slots,
    output reg                  lowest_valid,
    output reg  [         32:0] lowest_key,
    output reg                  lowest_ended,
    output reg  [         32:0] lowest_reach,
    output wire [    DEPTH-1:0] lowest_hot,
    output reg  [    DEPTH-1:0] first_hot,       // held entry that started first
    // slots left by a loss that runs R over L's settled run
    input  wire [    DEPTH-1:0] entry_covered,   // the first number is settled
    output reg  [          6:0] slots_above
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;
  localparam [DEPTH-1:0] ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};

  `include "atk_seq_key.vh"

  // VIEWS
  reg [K_W-1:0] keys[0:DEPTH-1];
  reg [K_W-1:0] reach[0:DEPTH-1];
  reg [ENTRY_W-1:0] line_id[0:LINES-1];
  reg [ENTRY_W-1:0] new_id[0:LINES-1];
  reg [K_W-1:0] new_key[0:LINES-1];
  reg [DEPTH-1:0] mates_found[0:LINES-1];

  always @(*) begin : views
    integer id;
    integer line;
    for (id = 0; id < DEPTH; id = id + 1) begin
      keys[id]  = entry_key[id*K_W+:K_W];
      reach[id] = entry_reach[id*K_W+:K_W];
    end
    for (line = 0; line < LINES; line = line + 1) begin
      line_id[line] = line_entry[line*ENTRY_W+:ENTRY_W];
      new_id[line] = insert_id[line*ENTRY_W+:ENTRY_W];
      new_key[line] = pkt_key[line*K_W+:K_W];
      mates_found[line] = mate_ids[line*DEPTH+:DEPTH];
    end
  end

  // ORDER MATRICES
  // Each pair of entries keeps one bit of each order, at the pair's place in
  // a triangle: the lower entry sorts before the higher one by first number
  // and then start order, and the lower one started first. A new entry sorts
  // after every entry with a first number at or below its own and started
  // after every entry, so one compare a pair writes the key order.
  localparam integer PAIRS = DEPTH * (DEPTH - 1) / 2;

  reg [PAIRS-1:0] key_order_reg;
  reg [PAIRS-1:0] start_order_reg;
  reg [DEPTH-1:0] new_hot[0:LINES-1];
  reg [DEPTH-1:0] key_before[0:LINES-1];  // the entry sorts before the line's new entry
  reg [DEPTH-1:0] start_before[0:LINES-1];  // the entry started before it

  always @(*) begin : order_writes
    integer line;
    integer other;
    integer id;
    for (line = 0; line < LINES; line = line + 1) begin
      for (id = 0; id < DEPTH; id = id + 1) begin
        new_hot[line][id] = insert[line] && new_id[line] == id[ENTRY_W-1:0];
        key_before[line][id] = !below_key(new_key[line], keys[id]);
      end
      start_before[line] = {DEPTH{1'b1}};

      // inserts of the same cycle, in line order
      for (other = 0; other < LINES; other = other + 1) begin
        if (other < line && insert[other]) begin
          key_before[line][new_id[other]]   = !below_key(new_key[line], new_key[other]);
          start_before[line][new_id[other]] = 1'b1;
        end
        if (other > line && insert[other]) begin
          key_before[line][new_id[other]]   = below_key(new_key[other], new_key[line]);
          start_before[line][new_id[other]] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : order_matrices
    integer line;
    integer high;
    integer low;
    integer pair;
    reg high_new;
    reg low_new;
    reg key_value;
    reg start_value;
    if (|insert) begin
      pair = 0;
      for (high = 1; high < DEPTH; high = high + 1) begin
        for (low = 0; low < high; low = low + 1) begin
          high_new = 1'b0;
          low_new = 1'b0;
          key_value = 1'b0;
          start_value = 1'b0;
          for (line = 0; line < LINES; line = line + 1) begin
            if (new_hot[line][high]) begin
              high_new = 1'b1;
              key_value = key_value | key_before[line][low];
              start_value = start_value | start_before[line][low];
            end
          end
          if (!high_new) begin
            for (line = 0; line < LINES; line = line + 1) begin
              if (new_hot[line][low]) begin
                low_new = 1'b1;
                key_value = key_value | !key_before[line][high];
                start_value = start_value | !start_before[line][high];
              end
            end
          end
          if (high_new || low_new) begin
            key_order_reg[pair]   <= key_value;
            start_order_reg[pair] <= start_value;
          end
          pair = pair + 1;
        end
      end
    end
  end

  // Bit j of row i is set when entry j comes before entry i.
  reg [DEPTH-1:0] key_ahead  [0:DEPTH-1];
  reg [DEPTH-1:0] start_ahead[0:DEPTH-1];

  always @(*) begin : order_rows
    integer high;
    integer low;
    integer pair;
    pair = 0;
    for (high = 0; high < DEPTH; high = high + 1) begin
      key_ahead[high][high]   = 1'b0;
      start_ahead[high][high] = 1'b0;
    end
    for (high = 1; high < DEPTH; high = high + 1) begin
      for (low = 0; low < high; low = low + 1) begin
        key_ahead[high][low] = key_order_reg[pair];
        key_ahead[low][high] = !key_order_reg[pair];
        start_ahead[high][low] = start_order_reg[pair];
        start_ahead[low][high] = !start_order_reg[pair];
        pair = pair + 1;
      end
    end
  end

  // LOWEST AND FIRST HELD ENTRIES
  // Entries freed at their END in this cycle have left, because ends act
  // before starts.
  reg [DEPTH-1:0] candidate;
  reg [DEPTH-1:0] win;

  assign lowest_hot = win;

  always @(*) begin : lowest
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      candidate[id] = entry_used[id] && !entry_ready[id] && !entry_leaving[id] && entry_ctx[id] == front_ctx;
    end
    lowest_valid = |candidate;
    lowest_key = {K_W{1'b0}};
    lowest_ended = 1'b0;
    lowest_reach = {K_W{1'b0}};
    first_hot = {DEPTH{1'b0}};
    for (id = 0; id < DEPTH; id = id + 1) begin
      win[id] = candidate[id] && !(|(key_ahead[id] & candidate));
      first_hot[id] = candidate[id] && !(|(start_ahead[id] & candidate));
      if (win[id]) begin
        lowest_key   = lowest_key | keys[id];
        lowest_ended = lowest_ended | entry_ended[id] | entry_closing[id];
        lowest_reach = lowest_reach | reach[id];
      end
    end
  end

  // MATES OF THE OPEN ENTRIES
  // Each line keeps which entries share the first number and context of the
  // entry open on it, so a slot can be handed on when that entry is freed.
  reg [DEPTH-1:0] mates_reg[0:LINES-1];
  reg [K_W-1:0] line_key_reg[0:LINES-1];
  reg [LINES-1:0] line_ctx_reg;

  always @(posedge clk) begin : mates
    integer line;
    integer other;
    for (line = 0; line < LINES; line = line + 1) begin
      if (pkt_valid[line]) begin
        line_key_reg[line] <= new_key[line];
        line_ctx_reg[line] <= pkt_ctx[line];
        mates_reg[line] <= mates_found[line];
        for (other = 0; other < LINES; other = other + 1) begin
          if (other != line && insert[other] && pkt_ctx[other] == pkt_ctx[line] && new_key[other] == new_key[line])
            mates_reg[line][new_id[other]] <= 1'b1;
        end
      end else begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (other != line && insert[other])
            mates_reg[line][new_id[other]] <= pkt_ctx[other] == line_ctx_reg[line] &&
                new_key[other] == line_key_reg[line];
        end
      end
    end
  end

  // WINDOW SLOTS
  // A slot is a first number. An early entry that is not a copy takes it.
  // An entry leaves at its END, at a pass or release, or when a disable
  // drops it while it arrives. When the entry holding the slot leaves while
  // entries of its first number stay, the lowest-numbered of them carries
  // it on. When none stays, a copy that starts in the same cycle takes it,
  // because that copy saw the leaving entry and did not count itself.
  reg [DEPTH-1:0] counted_reg;
  reg [DEPTH-1:0] live;
  reg [DEPTH-1:0] heirs;
  reg [DEPTH-1:0] end_heirs;  // heirs of entries freed at their END
  reg [LINES-1:0] new_heirs;
  reg [DEPTH-1:0] removed_mates;

  always @(*) begin : slot_count
    integer line;
    integer id;
    reg [1:0] kept;
    live = entry_used & ~entry_ready & ~entry_leaving;
    kept = 2'd0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (line_free[line] && counted_reg[line_id[line]] && |(mates_reg[line] & live)) kept = kept + 1'b1;
    end
    slots = {5'd0, kept};
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (live[id] && counted_reg[id]) slots = slots + 1'b1;
    end
  end

  always @(*) begin : slot_heirs
    integer line;
    integer other;
    integer id;
    reg [DEPTH-1:0] held;
    reg [DEPTH-1:0] staying;
    reg [DEPTH-1:0] next;
    reg [K_W-1:0] removed_key;
    reg removed_ctx;
    reg handed;
    held = entry_used & ~entry_ready;
    staying = live;
    if (remove_valid) staying[remove_id] = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (line_drop[line]) staying[line_id[line]] = 1'b0;
    end

    // mates of the entry the release step removes
    removed_key = keys[remove_id];
    removed_ctx = entry_ctx[remove_id];
    for (id = 0; id < DEPTH; id = id + 1) begin
      removed_mates[id] = entry_ctx[id] == removed_ctx && keys[id] == removed_key;
    end

    heirs = {DEPTH{1'b0}};
    new_heirs = {LINES{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      next = mates_reg[line] & staying;
      handed = |next;
      if ((line_free[line] || line_drop[line]) && counted_reg[line_id[line]] && held[line_id[line]]) begin
        heirs = heirs | (next & (~next + ONE));
        for (other = 0; other < LINES; other = other + 1) begin
          if (!handed && insert[other] && pkt_ctx[other] == line_ctx_reg[line] &&
              new_key[other] == line_key_reg[line]) begin
            new_heirs[other] = 1'b1;
            handed = 1'b1;
          end
        end
      end
    end
    next = removed_mates & staying;
    handed = |next;
    if (remove_valid && counted_reg[remove_id] && held[remove_id]) begin
      heirs = heirs | (next & (~next + ONE));
      for (other = 0; other < LINES; other = other + 1) begin
        if (!handed && insert[other] && mates_found[other][remove_id]) begin
          new_heirs[other] = 1'b1;
          handed = 1'b1;
        end
      end
    end
  end

  // Heirs of entries freed at their END, apart from the copy search of this
  // cycle's starts, which depends on the slot count.
  always @(*) begin : slot_end_heirs
    integer line;
    reg [DEPTH-1:0] held;
    reg [DEPTH-1:0] staying;
    reg [DEPTH-1:0] next;
    held = entry_used & ~entry_ready;
    staying = live;
    if (remove_valid) staying[remove_id] = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (line_drop[line]) staying[line_id[line]] = 1'b0;
    end
    end_heirs = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      next = mates_reg[line] & staying;
      if (line_free[line] && counted_reg[line_id[line]] && held[line_id[line]])
        end_heirs = end_heirs | (next & (~next + ONE));
    end
  end

  always @(posedge clk) begin : slot_flags
    integer line;
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (heirs[id]) counted_reg[id] <= 1'b1;
      for (line = 0; line < LINES; line = line + 1) begin
        if (insert[line] && new_id[line] == id[ENTRY_W-1:0])
          counted_reg[id] <= insert_counted[line] || new_heirs[line];
      end
    end
    if (rst) counted_reg <= {DEPTH{1'b0}};
  end

  // SLOTS ABOVE L'S RUN
  // A loss that runs R to the end of L's settled run makes ready every entry
  // whose first number lies in that run or right after it, and the run of
  // each such entry ends where L's does. The count is used only for an L
  // whose first number is settled, and an END never takes the last entry of
  // a settled run away, so L's run is that of the lowest waiting entry with a
  // settled first number. It is found from registered flags, to keep the
  // count off the path through this cycle's ENDs and the lowest entry.
  reg [DEPTH-1:0] run_waiting;
  reg [DEPTH-1:0] run_low;
  reg [K_W-1:0] run_end;
  reg [DEPTH-1:0] run_inside;
  reg [6:0] above_sum[0:DEPTH-1];

  always @(*) begin : slots_above_run
    integer id;
    integer step;
    for (id = 0; id < DEPTH; id = id + 1) begin
      run_waiting[id] = entry_used[id] && !entry_ready[id] && entry_covered[id] && entry_ctx[id] == front_ctx;
    end
    run_end = {K_W{1'b0}};
    for (id = 0; id < DEPTH; id = id + 1) begin
      run_low[id] = run_waiting[id] && !(|(key_ahead[id] & run_waiting));
      if (run_low[id]) run_end = run_end | reach[id];
    end

    // balanced adder tree, since the count lies on the start decisions
    for (id = 0; id < DEPTH; id = id + 1) begin
      run_inside[id] = entry_ctx[id] == front_ctx && reach[id] == run_end;
      // An entry removed by a pass or dropped at a disable still counts in its
      // cycle, so only the heir of an entry freed at its END is added.
      above_sum[id] = {6'd0, (live[id] && counted_reg[id] || end_heirs[id]) && !run_inside[id]};
    end
    for (step = 1; step < DEPTH; step = step * 2) begin
      for (id = 0; id + step < DEPTH; id = id + 2 * step) above_sum[id] = above_sum[id] + above_sum[id+step];
    end
    slots_above = above_sum[0];
  end

endmodule
