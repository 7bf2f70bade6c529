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
    input  wire [3*ENTRY_W-1:0] line_entry,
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
    output reg  [         32:0] lowest_reach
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

  // ORDER MATRIX
  // Bit j of ahead_reg[i] is set when entry j sorts before entry i by first
  // number and then start order. A new entry sorts after every entry with a
  // first number at or below its own, so one compare a pair sets its column
  // and its row.
  reg [DEPTH-1:0] ahead_reg [0:DEPTH-1];
  reg [DEPTH-1:0] new_below [0:LINES-1];  // the new entry's number is below the entry's
  reg [DEPTH-1:0] new_column[0:LINES-1];

  always @(*) begin : order_writes
    integer line;
    integer other;
    integer id;
    for (line = 0; line < LINES; line = line + 1) begin
      for (id = 0; id < DEPTH; id = id + 1) new_below[line][id] = below_key(new_key[line], keys[id]);
      new_column[line] = ~new_below[line];

      // inserts of the same cycle, in line order
      for (other = 0; other < LINES; other = other + 1) begin
        if (other < line && insert[other]) new_column[line][new_id[other]] = !below_key(new_key[line], new_key[other]);
        if (other > line && insert[other]) new_column[line][new_id[other]] = below_key(new_key[other], new_key[line]);
      end
      new_column[line][new_id[line]] = 1'b0;
    end
  end

  always @(posedge clk) begin : order_matrix
    integer line;
    integer id;
    reg fresh;
    for (id = 0; id < DEPTH; id = id + 1) begin
      fresh = 1'b0;
      for (line = 0; line < LINES; line = line + 1) begin
        if (insert[line] && new_id[line] == id[ENTRY_W-1:0]) begin
          ahead_reg[id] <= new_column[line];
          fresh = 1'b1;
        end
      end
      if (!fresh) begin
        for (line = 0; line < LINES; line = line + 1) begin
          if (insert[line]) ahead_reg[id][new_id[line]] <= new_below[line][id];
        end
      end
    end
  end

  // LOWEST HELD ENTRY
  // Entries freed at their END in this cycle have left, because ends act
  // before starts.
  reg [DEPTH-1:0] candidate;
  reg [DEPTH-1:0] win;

  always @(*) begin : lowest
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      candidate[id] = entry_used[id] && !entry_ready[id] && !entry_leaving[id] && entry_ctx[id] == front_ctx;
    end
    lowest_valid = |candidate;
    lowest_key   = {K_W{1'b0}};
    lowest_ended = 1'b0;
    lowest_reach = {K_W{1'b0}};
    for (id = 0; id < DEPTH; id = id + 1) begin
      win[id] = candidate[id] && !(|(ahead_reg[id] & candidate));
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
  // A slot is a first number. An early entry that is not a copy takes it,
  // and when that entry is freed at its END while copies wait, the lowest
  // numbered copy carries it on.
  reg [DEPTH-1:0] counted_reg;
  reg [DEPTH-1:0] live;
  reg [DEPTH-1:0] heirs;

  always @(*) begin : slot_count
    integer line;
    integer id;
    reg [DEPTH-1:0] waiting;
    reg [1:0] kept;
    live  = entry_used & ~entry_ready & ~entry_leaving;
    heirs = {DEPTH{1'b0}};
    kept  = 2'd0;
    for (line = 0; line < LINES; line = line + 1) begin
      waiting = mates_reg[line] & live;
      if (line_free[line] && counted_reg[line_id[line]]) begin
        heirs = heirs | (waiting & (~waiting + ONE));
        if (|waiting) kept = kept + 1'b1;
      end
    end
    slots = {5'd0, kept};
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (live[id] && counted_reg[id]) slots = slots + 1'b1;
    end
  end

  always @(posedge clk) begin : slot_flags
    integer line;
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (heirs[id]) counted_reg[id] <= 1'b1;
      for (line = 0; line < LINES; line = line + 1) begin
        if (insert[line] && new_id[line] == id[ENTRY_W-1:0]) counted_reg[id] <= insert_counted[line];
      end
    end
    if (rst) counted_reg <= {DEPTH{1'b0}};
  end

endmodule
