// Held packets of one feed, sorted by session, first number and start order.
`include "atk_defs.vh"

module atk_seq_index #(
    parameter integer DEPTH    = 64,
    parameter integer KEY_W    = 32,
    parameter integer NUMBER_W = 32,  // numbers wrap at this width when it is below KEY_W
    parameter integer SLOT_W   = 6
) (
    input wire clk,
    input wire rst,
    input wire clear,  // feed disabled
    input wire age,  // session change, every entry becomes old
    // packets held in this cycle, up to one per line
    input wire [2:0] new_valid,
    // each line's packet, from the cycle after its start
    input wire [3*KEY_W-1:0] line_key,  // first number minus the session base
    input wire [3*`ATK_CNT16_W-1:0] line_count,
    input wire [3*`ATK_CELL_W-1:0] line_cell,
    input wire [3*`ATK_TQ_W-1:0] line_tq,
    // end of a line's held packet
    input wire [2:0] end_valid,
    input wire [3*`ATK_CNT16_W-1:0] end_count,  // valid messages
    input wire [2:0] end_trunc,
    // head leaves the index
    input wire pop,
    // coverage, one query per line, answered two cycles later
    input wire [2:0] query_valid,
    input wire [3*KEY_W-1:0] query_first,  // first numbers, low KEY_W bits
    input wire [KEY_W-1:0] key_base,  // session base of the keys, low KEY_W bits
    output wire [2:0] cover_hit,
    output wire [3*`ATK_CNT16_W-1:0] cover_extent,  // numbers carried from the query key on
    // head
    output wire head_valid,
    output wire head_old,
    output wire [KEY_W-1:0] head_key,
    output wire [`ATK_CNT16_W-1:0] head_count,
    output wire [`ATK_CELL_W-1:0] head_cell,
    output wire [`ATK_TQ_W-1:0] head_tq,
    output wire [1:0] head_line,
    output wire head_arriving,
    output wire head_trunc,
    // entry behind the head
    output wire next_valid,
    output wire next_old,
    output wire [KEY_W-1:0] next_key,
    // head of the next cycle, taken from the stage without and with a pop
    output wire [1:0] head_from_stage,
    output wire [KEY_W-1:0] stage_key,
    output wire stage_empty,
    output wire moved,  // the array changed in this cycle
    output wire [6:0] used  // entries in the index and the stage
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer CELL_W = `ATK_CELL_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer STAGE = 3;
  localparam integer GROUP = 8;  // entries per first-stage maximum, a power of two
  localparam integer LEAF_TOTAL = DEPTH + STAGE + LINES;  // entries, sorting stage, insert stage
  localparam integer GROUPS = (LEAF_TOTAL + GROUP - 1) / GROUP;
  localparam integer LEAVES = GROUPS + 1;  // groups and the head

  function automatic [CNT_W-1:0] larger;
    input [CNT_W-1:0] left;
    input [CNT_W-1:0] right;
    begin
      larger = (left > right) ? left : right;
    end
  endfunction

  localparam [KEY_W-1:0] NUMBER_MASK = (NUMBER_W >= KEY_W) ? {KEY_W{1'b1}} : ((1 << NUMBER_W) - 1);

  // A query number minus the base minus an entry key, as a flag that its
  // high part is zero and its low part. The base is taken in one carry-save
  // step with the key, and the high part is tested for zero without a carry
  // chain, so only the low part waits for carries.
  function automatic [CNT_W:0] offset_of;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] base;
    input [KEY_W-1:0] key;
    reg [KEY_W-1:0] sum;
    reg [KEY_W-2:0] carry;  // the top carry leaves the word
    reg [CNT_W:0] low;
    reg [KEY_W-CNT_W-1:0] high_sum;
    reg [KEY_W-CNT_W-1:0] high_carry;
    reg [KEY_W-CNT_W-1:0] high_in;  // carries that make the high part zero
    reg [KEY_W-1:0] offset;
    begin
      if (NUMBER_W >= KEY_W) begin
        sum = first ^ ~base ^ ~key;
        carry = (first[KEY_W-2:0] & ~base[KEY_W-2:0]) | (first[KEY_W-2:0] & ~key[KEY_W-2:0]) |
            (~base[KEY_W-2:0] & ~key[KEY_W-2:0]);
        low = {1'b0, sum[CNT_W-1:0]} + {1'b0, carry[CNT_W-2:0], 1'b1} + 1'b1;
        high_sum = sum[KEY_W-1:CNT_W];
        high_carry = carry[KEY_W-2:CNT_W-1];
        // a + b + c is zero exactly when every bit of a ^ b equals the carry
        // that a | b of the bit below (c at the bottom) would bring
        high_in = {high_sum[KEY_W-CNT_W-2:0] | high_carry[KEY_W-CNT_W-2:0], low[CNT_W]};
        offset_of = {(high_sum ^ high_carry) == high_in, low[CNT_W-1:0]};
      end else begin
        offset = ((first - base) & NUMBER_MASK) - key;
        offset_of = {offset[KEY_W-1:CNT_W] == 0, offset[CNT_W-1:0]};
      end
    end
  endfunction

  // numbers a packet carries from the query number on, zero when it does not carry it
  function automatic [CNT_W-1:0] carried;
    input in_use;
    input [CNT_W:0] offset;
    input [CNT_W-1:0] count;
    begin
      if (in_use && offset[CNT_W] && offset[CNT_W-1:0] < count) carried = count - offset[CNT_W-1:0];
      else carried = {CNT_W{1'b0}};
    end
  endfunction

  // SORTED KEYS
  reg entry_valid_reg[0:DEPTH-1];
  reg entry_old_reg[0:DEPTH-1];
  reg [KEY_W-1:0] entry_key_reg[0:DEPTH-1];
  reg [CNT_W-1:0] entry_count_reg[0:DEPTH-1];
  reg [SLOT_W-1:0] entry_slot_reg[0:DEPTH-1];
  reg [6:0] entry_total_reg;
  wire [SLOT_W-1:0] head_slot = entry_slot_reg[0];

  // SLOT TABLE
  reg [CELL_W-1:0] slot_cell_reg[0:DEPTH-1];
  reg [TQ_W-1:0] slot_tq_reg[0:DEPTH-1];
  reg [1:0] slot_line_reg[0:DEPTH-1];
  reg slot_arriving_reg[0:DEPTH-1];
  reg slot_trunc_reg[0:DEPTH-1];
  reg [DEPTH-1:0] slot_free_reg;
  reg [SLOT_W-1:0] free_slot_reg;  // lowest free slot

  // INSERT STAGE
  reg stage_valid_reg[0:STAGE-1];
  reg stage_old_reg[0:STAGE-1];
  reg [KEY_W-1:0] stage_key_reg[0:STAGE-1];
  reg [CNT_W-1:0] stage_count_reg[0:STAGE-1];
  reg [CELL_W-1:0] stage_cell_reg[0:STAGE-1];
  reg [TQ_W-1:0] stage_tq_reg[0:STAGE-1];
  reg [1:0] stage_line_reg[0:STAGE-1];
  reg stage_arriving_reg[0:STAGE-1];
  reg stage_trunc_reg[0:STAGE-1];

  // arriving packets that left the stage, by line
  reg line_held_reg[0:LINES-1];
  reg [SLOT_W-1:0] line_slot_reg[0:LINES-1];

  // INSERT STAGE IN LINE ORDER
  // The decision's packets wait here for a cycle, so that the decision does
  // not reach the sorting stage. They are searched by the coverage compare
  // and counted in the window.
  wire [LINES-1:0] close;  // an arriving head leaves as passed
  wire [2:0] ins_valid;
  wire [2:0] ins_old;
  wire [3*CNT_W-1:0] ins_count;
  wire [2:0] ins_arriving;
  wire [2:0] ins_trunc;
  wire [LINES-1:0] line_open;
  wire [LINES-1:0] line_old;

  atk_seq_insert u_insert (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear),
      .age         (age),
      .new_valid   (new_valid),
      .end_valid   (end_valid),
      .end_count   (end_count),
      .end_trunc   (end_trunc),
      .close       (close),
      .line_count  (line_count),
      .ins_valid   (ins_valid),
      .ins_old     (ins_old),
      .ins_count   (ins_count),
      .ins_arriving(ins_arriving),
      .ins_trunc   (ins_trunc),
      .line_open   (line_open),
      .line_old    (line_old)
  );

  // END OF A HELD PACKET
  // A packet that ends while in the stage is updated there, otherwise its
  // entry is found by comparing its slot with the line's.
  reg stage_end[0:STAGE-1];
  reg [CNT_W-1:0] stage_end_count[0:STAGE-1];
  reg stage_end_trunc[0:STAGE-1];
  reg entry_arriving[0:DEPTH-1];  // still arriving after this cycle
  reg [CNT_W-1:0] entry_end_count[0:DEPTH-1];
  reg slot_end[0:DEPTH-1];
  reg slot_end_trunc[0:DEPTH-1];

  always @(*) begin : ends
    integer i, l;
    for (i = 0; i < STAGE; i = i + 1) begin
      stage_end[i] = 1'b0;
      stage_end_count[i] = stage_count_reg[i];
      stage_end_trunc[i] = stage_trunc_reg[i];
      for (l = 0; l < LINES; l = l + 1) begin
        if (end_valid[l] && stage_valid_reg[i] && stage_arriving_reg[i] &&
            stage_line_reg[i] == l[1:0]) begin
          stage_end[i] = 1'b1;
          stage_end_count[i] = end_count[l*CNT_W+:CNT_W];
          stage_end_trunc[i] = end_trunc[l];
        end
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_arriving[i]  = 1'b0;
      entry_end_count[i] = entry_count_reg[i];
      for (l = 0; l < LINES; l = l + 1) begin
        if (line_held_reg[l] && line_slot_reg[l] == entry_slot_reg[i]) begin
          if (end_valid[l]) entry_end_count[i] = end_count[l*CNT_W+:CNT_W];
          else entry_arriving[i] = 1'b1;
        end
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      slot_end[i] = 1'b0;
      slot_end_trunc[i] = 1'b0;
      for (l = 0; l < LINES; l = l + 1) begin
        if (end_valid[l] && line_held_reg[l] && line_slot_reg[l] == i[SLOT_W-1:0]) begin
          slot_end[i] = 1'b1;
          slot_end_trunc[i] = end_trunc[l];
        end
      end
    end
  end

  // DRAIN AND SHIFT INSERT
  // A full index drains its stage in the cycle after a pop, so that the pop
  // stays off the stage and the shift selects.
  wire drain = stage_valid_reg[0] && entry_total_reg != DEPTH[6:0];
  reg ahead[0:DEPTH];  // entry sorts before the drained packet
  reg shift_ahead[0:DEPTH-1];
  reg shift_valid[0:DEPTH-1];
  reg shift_old[0:DEPTH-1];
  reg [KEY_W-1:0] shift_key[0:DEPTH-1];
  reg [CNT_W-1:0] shift_count[0:DEPTH-1];
  reg [SLOT_W-1:0] shift_slot[0:DEPTH-1];

  always @(*) begin : position
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      ahead[i] = entry_valid_reg[i] && (
          (entry_old_reg[i] && !stage_old_reg[0]) ||
          (entry_old_reg[i] == stage_old_reg[0] && entry_key_reg[i] <= stage_key_reg[0]));
    end
    ahead[DEPTH] = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (pop && i + 1 < DEPTH) begin
        shift_ahead[i] = ahead[i+1];
        shift_valid[i] = entry_valid_reg[i+1];
        shift_old[i]   = entry_old_reg[i+1];
        shift_key[i]   = entry_key_reg[i+1];
        shift_count[i] = entry_end_count[i+1];
        shift_slot[i]  = entry_slot_reg[i+1];
      end else if (pop) begin
        shift_ahead[i] = 1'b0;
        shift_valid[i] = 1'b0;
        shift_old[i]   = 1'b0;
        shift_key[i]   = {KEY_W{1'b0}};
        shift_count[i] = {CNT_W{1'b0}};
        shift_slot[i]  = {SLOT_W{1'b0}};
      end else begin
        shift_ahead[i] = ahead[i];
        shift_valid[i] = entry_valid_reg[i];
        shift_old[i]   = entry_old_reg[i];
        shift_key[i]   = entry_key_reg[i];
        shift_count[i] = entry_end_count[i];
        shift_slot[i]  = entry_slot_reg[i];
      end
    end
  end

  // STAGE PUSH AND DRAIN
  reg stage_valid_next[0:STAGE-1];
  reg stage_old_next[0:STAGE-1];
  reg [KEY_W-1:0] stage_key_next[0:STAGE-1];
  reg [CNT_W-1:0] stage_count_next[0:STAGE-1];
  reg [CELL_W-1:0] stage_cell_next[0:STAGE-1];
  reg [TQ_W-1:0] stage_tq_next[0:STAGE-1];
  reg [1:0] stage_line_next[0:STAGE-1];
  reg stage_arriving_next[0:STAGE-1];
  reg stage_trunc_next[0:STAGE-1];
  reg [2:0] stage_total;

  always @(*) begin : stage_update
    integer i, l;
    stage_total = 3'd0;
    for (i = 0; i < STAGE; i = i + 1) begin
      stage_valid_next[i] = 1'b0;
      stage_old_next[i] = 1'b0;
      stage_key_next[i] = {KEY_W{1'b0}};
      stage_count_next[i] = {CNT_W{1'b0}};
      stage_cell_next[i] = {CELL_W{1'b0}};
      stage_tq_next[i] = {TQ_W{1'b0}};
      stage_line_next[i] = 2'd0;
      stage_arriving_next[i] = 1'b0;
      stage_trunc_next[i] = 1'b0;
    end

    // what stays, moved down past the drained entry
    for (i = 0; i < STAGE; i = i + 1) begin
      if (stage_valid_reg[i] && !(drain && i == 0)) begin
        stage_valid_next[stage_total[1:0]] = 1'b1;
        stage_old_next[stage_total[1:0]] = stage_old_reg[i] || age;
        stage_key_next[stage_total[1:0]] = stage_key_reg[i];
        stage_count_next[stage_total[1:0]] = stage_end_count[i];
        stage_cell_next[stage_total[1:0]] = stage_cell_reg[i];
        stage_tq_next[stage_total[1:0]] = stage_tq_reg[i];
        stage_line_next[stage_total[1:0]] = stage_line_reg[i];
        stage_arriving_next[stage_total[1:0]] = stage_arriving_reg[i] && !stage_end[i];
        stage_trunc_next[stage_total[1:0]] = stage_end_trunc[i];
        stage_total = stage_total + 1'b1;
      end
    end

    // packets of the insert stage in line order
    for (l = 0; l < LINES; l = l + 1) begin
      if (ins_valid[l]) begin
        // a line starts at most one packet in three cycles, so the stage never overflows
        if (stage_total != STAGE[2:0]) begin
          stage_valid_next[stage_total[1:0]] = 1'b1;
          stage_old_next[stage_total[1:0]] = ins_old[l];
          stage_key_next[stage_total[1:0]] = line_key[l*KEY_W+:KEY_W];
          stage_count_next[stage_total[1:0]] = ins_count[l*CNT_W+:CNT_W];
          stage_cell_next[stage_total[1:0]] = line_cell[l*CELL_W+:CELL_W];
          stage_tq_next[stage_total[1:0]] = line_tq[l*TQ_W+:TQ_W];
          stage_line_next[stage_total[1:0]] = l[1:0];
          stage_arriving_next[stage_total[1:0]] = ins_arriving[l];
          stage_trunc_next[stage_total[1:0]] = ins_trunc[l];
          stage_total = stage_total + 1'b1;
        end
      end
    end
  end

  // LOWEST FREE SLOT
  reg [ DEPTH-1:0] slot_free_next;
  reg [SLOT_W-1:0] free_slot_next;

  always @(*) begin : free_slots
    integer i;
    slot_free_next = slot_free_reg;
    if (pop) slot_free_next[entry_slot_reg[0]] = 1'b1;
    if (drain) slot_free_next[free_slot_reg] = 1'b0;
    free_slot_next = {SLOT_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (slot_free_next[i]) free_slot_next = i[SLOT_W-1:0];
    end
  end

  // ARRAY UPDATE
  always @(posedge clk) begin : array_update
    integer i, l;
    if (rst || clear) begin
      entry_total_reg <= 7'd0;
      slot_free_reg   <= {DEPTH{1'b1}};
      free_slot_reg   <= {SLOT_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        entry_valid_reg[i] <= 1'b0;
        entry_old_reg[i] <= 1'b0;
        entry_key_reg[i] <= {KEY_W{1'b0}};
        entry_count_reg[i] <= {CNT_W{1'b0}};
        entry_slot_reg[i] <= {SLOT_W{1'b0}};
        slot_arriving_reg[i] <= 1'b0;
        slot_trunc_reg[i] <= 1'b0;
      end
      for (i = 0; i < STAGE; i = i + 1) stage_valid_reg[i] <= 1'b0;
      for (l = 0; l < LINES; l = l + 1) begin
        line_held_reg[l] <= 1'b0;
        line_slot_reg[l] <= {SLOT_W{1'b0}};
      end
    end else begin
      entry_total_reg <= entry_total_reg + {6'd0, drain} - {6'd0, pop};
      slot_free_reg   <= slot_free_next;
      free_slot_reg   <= free_slot_next;

      for (i = 0; i < DEPTH; i = i + 1) begin
        if (shift_ahead[i] || !drain) begin
          entry_valid_reg[i] <= shift_valid[i];
          entry_old_reg[i]   <= shift_old[i] || age;
          entry_key_reg[i]   <= shift_key[i];
          entry_count_reg[i] <= shift_count[i];
          entry_slot_reg[i]  <= shift_slot[i];
        end else if (i == 0 || shift_ahead[i-1]) begin
          entry_valid_reg[i] <= 1'b1;
          entry_old_reg[i]   <= stage_old_reg[0] || age;
          entry_key_reg[i]   <= stage_key_reg[0];
          entry_count_reg[i] <= stage_end_count[0];
          entry_slot_reg[i]  <= free_slot_reg;
        end else begin
          entry_valid_reg[i] <= shift_valid[i-1];
          entry_old_reg[i]   <= shift_old[i-1] || age;
          entry_key_reg[i]   <= shift_key[i-1];
          entry_count_reg[i] <= shift_count[i-1];
          entry_slot_reg[i]  <= shift_slot[i-1];
        end
      end

      for (i = 0; i < DEPTH; i = i + 1) begin
        if (slot_end[i]) begin
          slot_arriving_reg[i] <= 1'b0;
          slot_trunc_reg[i] <= slot_end_trunc[i];
        end
      end
      if (drain) begin
        slot_arriving_reg[free_slot_reg] <= stage_arriving_reg[0] && !stage_end[0];
        slot_trunc_reg[free_slot_reg] <= stage_end_trunc[0];
      end

      for (i = 0; i < STAGE; i = i + 1) stage_valid_reg[i] <= stage_valid_next[i];

      for (l = 0; l < LINES; l = l + 1) begin
        if (end_valid[l]) line_held_reg[l] <= 1'b0;
      end
      // a passed head can leave before its end
      if (pop && slot_arriving_reg[head_slot]) line_held_reg[slot_line_reg[head_slot]] <= 1'b0;
      if (drain && stage_arriving_reg[0] && !stage_end[0]) begin
        line_held_reg[stage_line_reg[0]] <= 1'b1;
        line_slot_reg[stage_line_reg[0]] <= free_slot_reg;
      end
    end
  end

  always @(posedge clk) begin : table_data
    integer i;
    for (i = 0; i < STAGE; i = i + 1) begin
      stage_old_reg[i] <= stage_old_next[i];
      stage_key_reg[i] <= stage_key_next[i];
      stage_count_reg[i] <= stage_count_next[i];
      stage_cell_reg[i] <= stage_cell_next[i];
      stage_tq_reg[i] <= stage_tq_next[i];
      stage_line_reg[i] <= stage_line_next[i];
      stage_arriving_reg[i] <= stage_arriving_next[i];
      stage_trunc_reg[i] <= stage_trunc_next[i];
    end
    if (drain) begin
      slot_cell_reg[free_slot_reg] <= stage_cell_reg[0];
      slot_tq_reg[free_slot_reg]   <= stage_tq_reg[0];
      slot_line_reg[free_slot_reg] <= stage_line_reg[0];
    end
  end

  genvar c;
  generate
    for (c = 0; c < LINES; c = c + 1) begin : g_close
      assign close[c] = pop && slot_arriving_reg[head_slot] && slot_line_reg[head_slot] == c;
    end
  endgenerate

  // HEAD
  assign head_valid = entry_valid_reg[0];
  assign head_old = entry_old_reg[0];
  assign head_key = entry_key_reg[0];
  assign head_count = entry_count_reg[0];
  assign head_cell = slot_cell_reg[head_slot];
  assign head_tq = slot_tq_reg[head_slot];
  assign head_line = slot_line_reg[head_slot];
  assign head_arriving = slot_arriving_reg[head_slot];
  assign head_trunc = slot_trunc_reg[head_slot];
  assign next_valid = entry_valid_reg[1];
  assign next_old = entry_old_reg[1];
  assign next_key = entry_key_reg[1];
  assign head_from_stage = {drain && !ahead[1], drain && !ahead[0]};
  assign stage_key = stage_key_reg[0];
  assign stage_empty = !stage_valid_reg[0] && ins_valid == 3'b000;
  assign moved = drain || pop || age || end_valid != 3'b000 || ins_valid != 3'b000;
  assign used = entry_total_reg + {6'd0, stage_valid_reg[0]} + {6'd0, stage_valid_reg[1]} +
      {6'd0, stage_valid_reg[2]} + {6'd0, ins_valid[0]} + {6'd0, ins_valid[1]} +
      {6'd0, ins_valid[2]};

  // ORDER FOR THE BOUND CHECKER
  // verilator lint_off UNUSEDSIGNAL
  reg [DEPTH-1:0] chk_valid;
  reg [DEPTH-1:0] chk_order;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : order_flags
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      chk_valid[i] = entry_valid_reg[i];
      chk_order[i] = 1'b1;
      if (i > 0 && entry_valid_reg[i])
        chk_order[i] = (entry_old_reg[i-1] && !entry_old_reg[i]) ||
            (entry_old_reg[i-1] == entry_old_reg[i] && entry_key_reg[i-1] <= entry_key_reg[i]);
    end
  end

  // COVERAGE COMPARE
  // An answer covers the packets held at the start of the query cycle, in
  // the index and both stages, less a head popped in it, with the ends of that
  // cycle and the next applied, so it still holds at the decision. Arriving
  // packets are therefore finished in the second cycle from the line
  // registers. Packets held in the query cycle or the next are still open on
  // their lines at the decision, which covers them there. A session change in
  // either cycle leaves nothing of the current session to report.
  reg [CNT_W-1:0] group_extent_reg[0:LINES*GROUPS-1];
  reg [CNT_W-1:0] head_extent_reg[0:LINES-1];
  reg query_valid_reg[0:LINES-1];
  reg lane_valid_reg[0:LINES*LINES-1];  // by query, then line
  reg [CNT_W-1:0] lane_offset_reg[0:LINES*LINES-1];
  reg [CNT_W-1:0] cover_extent_reg[0:LINES-1];

  reg [CNT_W-1:0] group_extent[0:LINES*GROUPS-1];
  reg [CNT_W-1:0] head_extent[0:LINES-1];
  reg lane_valid[0:LINES*LINES-1];
  reg [CNT_W-1:0] lane_offset[0:LINES*LINES-1];
  reg [CNT_W-1:0] best_extent[0:LINES-1];

  // arriving packets that stay open after this cycle
  always @(*) begin : lane_first
    integer p, l;
    reg open;
    reg [CNT_W:0] offset;
    for (p = 0; p < LINES; p = p + 1) begin
      for (l = 0; l < LINES; l = l + 1) begin
        // A line with an open packet holds no other, so its new insert needs no test.
        open = line_open[l] && !line_old[l] && !end_valid[l] && !close[l];
        offset = offset_of(query_first[p*KEY_W+:KEY_W], key_base, line_key[l*KEY_W+:KEY_W]);
        lane_valid[p*LINES+l] = query_valid[p] && open && offset[CNT_W];
        lane_offset[p*LINES+l] = offset[CNT_W-1:0];
      end
    end
  end

  always @(*) begin : cover_first
    integer p, g, k, n, w;
    reg [KEY_W-1:0] first;
    reg [CNT_W-1:0] leaf  [0:GROUP-1];
    for (p = 0; p < LINES; p = p + 1) begin
      first = query_first[p*KEY_W+:KEY_W];
      head_extent[p] = carried(
        entry_valid_reg[0] && !entry_old_reg[0] && !entry_arriving[0],
        offset_of(
          first, key_base, entry_key_reg[0]
        ),
        entry_end_count[0]
      );
      for (g = 0; g < GROUPS; g = g + 1) begin
        for (k = 0; k < GROUP; k = k + 1) begin
          n = g * GROUP + k;
          if (n > 0 && n < DEPTH) begin
            leaf[k] = carried(
              entry_valid_reg[n] && !entry_old_reg[n] && !entry_arriving[n],
              offset_of(
                first, key_base, entry_key_reg[n]
              ),
              entry_end_count[n]
            );
          end else if (n >= DEPTH && n < DEPTH + STAGE) begin
            leaf[k] = carried(
              stage_valid_reg[n-DEPTH] && !stage_old_reg[n-DEPTH] &&
                    !(stage_arriving_reg[n-DEPTH] && !stage_end[n-DEPTH]),
              offset_of(
                first, key_base, stage_key_reg[n-DEPTH]
              ),
              stage_end_count[n-DEPTH]
            );
          end else if (n >= DEPTH + STAGE && n < LEAF_TOTAL) begin
            leaf[k] = carried(
              ins_valid[n-DEPTH-STAGE] && !ins_old[n-DEPTH-STAGE] && !ins_arriving[n-DEPTH-STAGE],
              offset_of(
                first, key_base, line_key[(n-DEPTH-STAGE)*KEY_W+:KEY_W]
              ),
              ins_count[(n-DEPTH-STAGE)*CNT_W+:CNT_W]
            );
          end else begin
            leaf[k] = {CNT_W{1'b0}};
          end
        end
        for (w = GROUP / 2; w >= 1; w = w / 2) begin
          for (k = 0; k < w; k = k + 1) leaf[k] = larger(leaf[2*k], leaf[2*k+1]);
        end
        group_extent[p*GROUPS+g] = leaf[0];
      end
    end
  end

  // Across the groups every pair is compared at once and the one value that
  // beats all others is selected, because a tree of compares does not fit the
  // cycle.
  always @(*) begin : cover_second
    integer p, a, b, l;
    reg [CNT_W-1:0] leaf[0:LEAVES-1];
    reg beats[0:LEAVES*LEAVES-1];
    reg wins;
    reg [CNT_W-1:0] settled;
    reg [CNT_W-1:0] count;
    reg [CNT_W-1:0] lane[0:LINES-1];
    for (p = 0; p < LINES; p = p + 1) begin
      for (a = 0; a < GROUPS; a = a + 1) leaf[a] = group_extent_reg[p*GROUPS+a];
      leaf[GROUPS] = head_extent_reg[p];
      for (a = 0; a < LEAVES; a = a + 1) begin
        for (b = 0; b < LEAVES; b = b + 1) begin
          if (a < b) beats[a*LEAVES+b] = leaf[a] >= leaf[b];
          else if (a > b) beats[a*LEAVES+b] = !beats[b*LEAVES+a];
          else beats[a*LEAVES+b] = 1'b1;
        end
      end
      settled = {CNT_W{1'b0}};
      for (a = 0; a < LEAVES; a = a + 1) begin
        wins = 1'b1;
        for (b = 0; b < LEAVES; b = b + 1) wins = wins && beats[a*LEAVES+b];
        if (wins) settled = settled | leaf[a];
      end
      for (l = 0; l < LINES; l = l + 1) begin
        count   = end_valid[l] ? end_count[l*CNT_W+:CNT_W] : line_count[l*CNT_W+:CNT_W];
        lane[l] = {CNT_W{1'b0}};
        if (lane_valid_reg[p*LINES+l] && lane_offset_reg[p*LINES+l] < count)
          lane[l] = count - lane_offset_reg[p*LINES+l];
      end
      best_extent[p] = larger(settled, larger(larger(lane[0], lane[1]), lane[2]));
    end
  end

  always @(posedge clk) begin : cover_pipe
    integer p, g, l;
    if (rst) begin
      for (p = 0; p < LINES; p = p + 1) begin
        query_valid_reg[p] <= 1'b0;
        for (l = 0; l < LINES; l = l + 1) lane_valid_reg[p*LINES+l] <= 1'b0;
        head_extent_reg[p]  <= {CNT_W{1'b0}};
        cover_extent_reg[p] <= {CNT_W{1'b0}};
        for (g = 0; g < GROUPS; g = g + 1) group_extent_reg[p*GROUPS+g] <= {CNT_W{1'b0}};
      end
    end else begin
      for (p = 0; p < LINES; p = p + 1) begin
        query_valid_reg[p] <= query_valid[p] && !clear && !age;
        for (l = 0; l < LINES; l = l + 1) lane_valid_reg[p*LINES+l] <= lane_valid[p*LINES+l];
        head_extent_reg[p] <= (query_valid[p] && !pop) ? head_extent[p] : {CNT_W{1'b0}};
        for (g = 0; g < GROUPS; g = g + 1) begin
          group_extent_reg[p*GROUPS+g] <= query_valid[p] ? group_extent[p*GROUPS+g] : {CNT_W{1'b0}};
        end
        cover_extent_reg[p] <= (query_valid_reg[p] && !clear && !age) ? best_extent[p] :
            {CNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : lane_offsets
    integer n;
    for (n = 0; n < LINES * LINES; n = n + 1) lane_offset_reg[n] <= lane_offset[n];
  end

  genvar q;
  generate
    for (q = 0; q < LINES; q = q + 1) begin : g_cover
      assign cover_hit[q] = cover_extent_reg[q] != {CNT_W{1'b0}};
      assign cover_extent[q*CNT_W+:CNT_W] = cover_extent_reg[q];
    end
  endgenerate

endmodule
