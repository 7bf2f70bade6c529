// Packet index of one feed: keys, flags and start order of every entry in flops.
`include "atk_seq_defs.vh"

module atk_seq_index #(
    parameter integer DEPTH   = `ATK_SEQ_ENTRIES,
    parameter integer ENTRY_W = `ATK_SEQ_ENTRY_W
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [       2*`ATK_SEQ_KEY_W-1:0]   run_key_next,    // R of each context at the next edge
    input  wire [       2*`ATK_SEQ_KEY_W-1:0]   expected_key,    // E of each context
    input  wire                                 insert_valid,
    input  wire [             `ATK_SQI_W-1:0]   insert_data,
    input  wire                                 close_valid,
    input  wire [             `ATK_SQW_W-1:0]   close_data,
    input  wire                                 remove_valid,
    input  wire [                ENTRY_W-1:0]   remove_entry,
    input  wire [         `ATK_SEQ_KEY_W-1:0]   compare_key,
    input  wire                                 compare_ctx,
    output reg  [                  DEPTH-1:0]   compare_match,   // same first key
    output reg  [                  DEPTH-1:0]   compare_above,   // first key above
    output wire [                  DEPTH-1:0]   entry_used,
    output wire [                  DEPTH-1:0]   entry_ctx,
    output wire [                  DEPTH-1:0]   entry_ended,
    output wire [                  DEPTH-1:0]   entry_slot,
    output wire [                  DEPTH-1:0]   entry_trunc,
    output wire [                  DEPTH-1:0]   entry_waiting,   // cut, its END still to come
    output wire [                  DEPTH-1:0]   entry_ready,
    output reg  [                  DEPTH-1:0]   entry_ready_now, // from R and the keys of this cycle
    output wire [                  DEPTH-1:0]   entry_reached,
    output wire [                  DEPTH-1:0]   entry_passed,
    output reg  [            DEPTH*DEPTH-1:0]   entry_older,     // bit i*DEPTH+j: i started before j
    output wire [   DEPTH*`ATK_SEQ_KEY_W-1:0]   entry_first,
    output wire [   DEPTH*`ATK_SEQ_KEY_W-1:0]   entry_last,
    output reg  [                        1:0]   free_valid,
    output reg  [              2*ENTRY_W-1:0]   free_entry,      // lowest and highest free entries
    output reg  [       `ATK_SEQ_COUNT_W-1:0]   count
);

  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer PAIRS = DEPTH * (DEPTH - 1) / 2;

  `include "atk_seq_key.vh"

  // ENTRY STATE
  reg [DEPTH-1:0] used_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH-1:0] ended_reg;
  reg [DEPTH-1:0] slot_reg;
  reg [DEPTH-1:0] trunc_reg;
  reg [DEPTH-1:0] held_reg;
  reg [DEPTH-1:0] waiting_reg;
  reg [DEPTH*K_W-1:0] first_reg;
  reg [DEPTH*K_W-1:0] last_reg;
  reg [PAIRS-1:0] order_reg;  // pair (i, j) with i < j: i started before j
  reg [DEPTH-1:0] ready_reg;
  reg [DEPTH-1:0] reached_reg;
  reg [DEPTH-1:0] passed_reg;

  assign entry_used    = used_reg;
  assign entry_ctx     = ctx_reg;
  assign entry_ended   = ended_reg;
  assign entry_slot    = slot_reg;
  assign entry_trunc   = trunc_reg;
  assign entry_waiting = waiting_reg;
  assign entry_first   = first_reg;
  assign entry_last    = last_reg;
  assign entry_ready   = ready_reg;
  assign entry_reached = reached_reg;
  assign entry_passed  = passed_reg;

  function integer pair_index;
    input integer low;
    input integer high;
    begin
      pair_index = low * DEPTH - (low * (low + 1)) / 2 + (high - low - 1);
    end
  endfunction

  // DECODED WRITES
  wire [ENTRY_W-1:0] insert_entry = insert_data[`ATK_SQI_ENTRY];
  wire [ENTRY_W-1:0] close_entry = close_data[`ATK_SQW_ENTRY];
  wire [ENTRY_W-1:0] heir_entry = close_data[`ATK_SQW_HEIR_ENTRY];
  wire close_free = close_data[`ATK_SQW_FREE];
  wire close_late = close_data[`ATK_SQW_LATE];
  wire heir_valid = close_valid && close_data[`ATK_SQW_HEIR_VALID];

  reg [DEPTH-1:0] insert_hit;
  reg [DEPTH-1:0] close_hit;
  reg [DEPTH-1:0] heir_hit;
  reg [DEPTH-1:0] remove_hit;

  always @(*) begin : decode
    integer entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      insert_hit[entry] = insert_valid && insert_entry == entry[ENTRY_W-1:0];
      close_hit[entry]  = close_valid && close_entry == entry[ENTRY_W-1:0];
      heir_hit[entry]   = heir_valid && heir_entry == entry[ENTRY_W-1:0];
      remove_hit[entry] = remove_valid && remove_entry == entry[ENTRY_W-1:0];
    end
  end

  // ENTRIES
  always @(posedge clk) begin : entries
    integer entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (rst) begin
        used_reg[entry] <= 1'b0;
        slot_reg[entry] <= 1'b0;
        ended_reg[entry] <= 1'b0;
        waiting_reg[entry] <= 1'b0;
      end else if (insert_hit[entry]) begin
        used_reg[entry] <= 1'b1;
        slot_reg[entry] <= insert_data[`ATK_SQI_SLOT];
        ended_reg[entry] <= 1'b0;
        waiting_reg[entry] <= 1'b0;
      end else if (remove_hit[entry] || close_hit[entry] && close_free && !close_late) begin
        used_reg[entry] <= 1'b0;
        slot_reg[entry] <= 1'b0;
        waiting_reg[entry] <= 1'b0;
      end else if (close_hit[entry] && close_late) begin
        waiting_reg[entry] <= 1'b0;
      end else if (close_hit[entry]) begin
        ended_reg[entry] <= 1'b1;
        waiting_reg[entry] <= close_data[`ATK_SQW_CUT];
      end else if (heir_hit[entry]) begin
        slot_reg[entry] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : fields
    integer entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (insert_hit[entry]) begin
        ctx_reg[entry] <= insert_data[`ATK_SQI_CTX];
        held_reg[entry] <= insert_data[`ATK_SQI_HELD];
        trunc_reg[entry] <= 1'b0;
        first_reg[entry*K_W+:K_W] <= insert_data[`ATK_SQI_FIRST];
        last_reg[entry*K_W+:K_W] <= insert_data[`ATK_SQI_LAST];
      end else if (close_hit[entry] && !close_late) begin
        trunc_reg[entry] <= close_data[`ATK_SQW_TRUNC];
        last_reg[entry*K_W+:K_W] <= close_data[`ATK_SQW_LAST];
      end
    end
  end

  // START ORDER
  // An insert is younger than every entry, so its row and column are set
  // against all of them; bits of free entries are never read.
  always @(posedge clk) begin : order
    integer low;
    integer high;
    for (low = 0; low < DEPTH; low = low + 1) begin
      for (high = low + 1; high < DEPTH; high = high + 1) begin
        if (insert_hit[high]) order_reg[pair_index(low, high)] <= 1'b1;
        else if (insert_hit[low]) order_reg[pair_index(low, high)] <= 1'b0;
      end
    end
  end

  always @(*) begin : older
    integer row;
    integer column;
    entry_older = {DEPTH * DEPTH{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (column = 0; column < DEPTH; column = column + 1) begin
        if (row < column) entry_older[row*DEPTH+column] = order_reg[pair_index(row, column)];
        else if (row > column) entry_older[row*DEPTH+column] = !order_reg[pair_index(column, row)];
      end
    end
  end

  // FLAGS
  // Ready is first <= R + 1, taken as first - R at most 1, so no increment
  // stands in front of the compare. The registered flags read as clear in
  // the cycle after an insert, because they still hold the previous owner's.
  reg [2*K_W-1:0] run_key_reg;  // R, loaded as the R stage loads it

  always @(posedge clk) run_key_reg <= run_key_next;

  always @(*) begin : ready_now
    integer entry;
    reg [K_W-1:0] distance;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      distance = first_reg[entry*K_W+:K_W] - run_key_reg[ctx_reg[entry]*K_W+:K_W];
      entry_ready_now[entry] = distance[K_W-1] || distance[K_W-1:1] == {(K_W - 1) {1'b0}};
    end
  end

  always @(posedge clk) begin : flags
    integer entry;
    reg [K_W-1:0] expected;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      expected = expected_key[ctx_reg[entry]*K_W+:K_W];
      if (insert_hit[entry]) begin
        ready_reg[entry]   <= 1'b0;
        reached_reg[entry] <= 1'b0;
        passed_reg[entry]  <= 1'b0;
      end else begin
        ready_reg[entry]   <= entry_ready_now[entry];
        reached_reg[entry] <= !below_key(expected, first_reg[entry*K_W+:K_W]);
        passed_reg[entry]  <= below_key(last_reg[entry*K_W+:K_W], expected);
      end
    end
  end

  // COMPARE PORT
  always @(*) begin : compare
    integer entry;
    reg [K_W-1:0] first;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      first = first_reg[entry*K_W+:K_W];
      compare_match[entry] = used_reg[entry] && ctx_reg[entry] == compare_ctx && first == compare_key;
      compare_above[entry] = used_reg[entry] && held_reg[entry] && ctx_reg[entry] == compare_ctx &&
          below_key(compare_key, first);
    end
  end

  // FREE ENTRIES AND COUNT
  // The lowest and the highest free entry are picked apart, so the second
  // pick does not wait for the first.
  wire lowest_free_valid;
  wire [ENTRY_W-1:0] lowest_free;
  wire highest_free_valid;
  wire [ENTRY_W-1:0] highest_free_reversed;
  reg [DEPTH-1:0] free_reversed;

  always @(*) begin : reverse
    integer entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) free_reversed[entry] = !used_reg[DEPTH-1-entry];
  end

  atk_seq_free_pick #(
      .DEPTH(DEPTH),
      .ID_W (ENTRY_W),
      .PICKS(1)
  ) u_lowest_free (
      .free      (~used_reg),
      .pick_valid(lowest_free_valid),
      .pick_id   (lowest_free)
  );

  atk_seq_free_pick #(
      .DEPTH(DEPTH),
      .ID_W (ENTRY_W),
      .PICKS(1)
  ) u_highest_free (
      .free      (free_reversed),
      .pick_valid(highest_free_valid),
      .pick_id   (highest_free_reversed)
  );

  wire [ENTRY_W-1:0] highest_free = DEPTH[ENTRY_W-1:0] - 1'b1 - highest_free_reversed;
  wire two_free = lowest_free_valid && highest_free_valid && lowest_free != highest_free;
  wire close_leaves = close_valid && close_free && !close_late && |(close_hit & used_reg);
  wire remove_leaves = remove_valid && |(remove_hit & used_reg) && !(close_leaves && close_entry == remove_entry);

  always @(posedge clk) begin
    if (rst) begin
      free_valid <= 2'b00;
      free_entry <= {2 * ENTRY_W{1'b0}};
      count <= {`ATK_SEQ_COUNT_W{1'b0}};
    end else begin
      free_valid <= {two_free, lowest_free_valid};
      free_entry <= {highest_free, lowest_free};
      count <= count + {{(`ATK_SEQ_COUNT_W - 1) {1'b0}}, insert_valid} -
          {{(`ATK_SEQ_COUNT_W - 1) {1'b0}}, close_leaves} -
          {{(`ATK_SEQ_COUNT_W - 1) {1'b0}}, remove_leaves};
    end
  end

endmodule
