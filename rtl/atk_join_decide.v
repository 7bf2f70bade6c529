// Decide and write stages of the join bank: outcome, new rows, stash and record fields.
`include "atk_defs.vh"

// The sizes after NUM_WAYS are derived and must not be overridden. They sit
// in the parameter list because the port widths need them.
module atk_join_decide #(
    parameter integer NUM_BUCKETS = 2048,
    parameter integer NUM_WAYS = 4,
    parameter integer BKT_W = (NUM_BUCKETS > 1) ? $clog2(NUM_BUCKETS) : 1,
    parameter integer SLOTS = 2 * NUM_WAYS,  // both rows, table 0 first
    parameter integer SLOT_W = $clog2(SLOTS),  // table in the top bit
    parameter integer STASH = SLOTS,
    parameter integer ALL = SLOTS + STASH,  // rows, then stash
    parameter integer AUX_W = 2 * SLOT_W,  // stash entry and way tried
    parameter integer ENTRY_W = 3 + `ATK_FP_W + `ATK_DOMAIN_W + `ATK_TQ_W + `ATK_FEED_W +
        `ATK_MASK_W + BKT_W,  // valid, slot and the other bucket
    parameter integer ROW_W = NUM_WAYS * ENTRY_W + NUM_WAYS * (NUM_WAYS - 1) / 2
) (
    input wire clk,
    input wire rst,
    input wire dec_valid,
    input wire [1:0] dec_kind,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ATK_JOP_W-1:0] dec_op,  // buckets travel separately
    // verilator lint_on UNUSEDSIGNAL
    input wire [AUX_W-1:0] dec_aux,
    input wire [2*BKT_W-1:0] dec_bkt_flat,
    input wire [2*ROW_W-1:0] dec_row_flat,
    input wire [`ATK_MASK_W-1:0] dec_members,
    input wire [1:0] dec_fwd_flat,
    input wire [ALL-1:0] dec_eq,
    input wire [ALL-1:0] dec_within,
    input wire [ALL-1:0] dec_expired,
    input wire [ALL*`ATK_TQ_W-1:0] dec_delay_flat,
    input wire [NUM_WAYS*NUM_WAYS-1:0] dec_older,
    input wire dec_eq_b,
    input wire dec_within_b,
    input wire dec_expired_b,
    input wire [`ATK_TQ_W-1:0] dec_delay_b,
    input wire [NUM_WAYS-1:0] dec_older_b0,
    input wire [NUM_WAYS-1:0] dec_older_b1,
    output reg wr_valid,
    output wire [2*BKT_W-1:0] wr_bkt_flat,
    output wire [2*ROW_W-1:0] wr_row_flat,
    output wire [STASH*ENTRY_W-1:0] stash_entry_flat,
    output wire [2*STASH*BKT_W-1:0] stash_home_flat,
    output wire [STASH*SLOTS*BKT_W-1:0] stash_alt_flat,
    output wire [STASH*SLOT_W-1:0] stash_try_flat,
    output reg [STASH-1:0] busy_clear,
    output reg revisit_next,
    output reg out_valid,
    output reg [1:0] out_ring,
    output reg [7:0] out_kind,
    output reg out_shift,
    output reg out_complete,
    output reg out_inline,
    output reg [ENTRY_W-1:0] out_entry,
    output reg [`ATK_FEED_W-1:0] out_feed2,
    output reg [31:0] out_delay,
    output reg out_negate,
    output reg out_js_valid,
    output reg [1:0] out_js_slot,
    output reg [`ATK_CB_W-1:0] out_cnt
);

  // SIZES AND ENTRY LAYOUT
  localparam integer WAY_W = SLOT_W - 1;
  localparam integer AGE_W = NUM_WAYS * (NUM_WAYS - 1) / 2;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer FP_W = `ATK_FP_W;
  localparam integer DOM_W = `ATK_DOMAIN_W;
  localparam integer FEED_W = `ATK_FEED_W;
  localparam integer MASK_W = `ATK_MASK_W;

  localparam integer E_VALID = 0;
  localparam integer E_FP = 1;
  localparam integer E_DOM = E_FP + FP_W;
  localparam integer E_TQ = E_DOM + DOM_W;
  localparam integer E_FEED = E_TQ + TQ_W;
  localparam integer E_MASK = E_FEED + FEED_W;
  localparam integer E_SLOT = E_MASK + MASK_W;
  localparam integer E_ALT = E_SLOT + 2;  // bucket in the other table

  localparam [1:0] OP_SWEEP = 2'd1;
  localparam [1:0] OP_RELOC = 2'd2;

  localparam integer STASH_W = SLOT_W;
  localparam integer ALL_W = $clog2(ALL);
  localparam [ALL_W-1:0] FIRST_STASH = SLOTS[ALL_W-1:0];

  integer i;
  integer j;
  integer k;
  integer t;

  // AGE MATRIX HELPERS
  // Bit pair_index(i, j) of a row's age field is set when way i went in
  // before way j (i < j).
  function integer pair_index;
    input integer a;
    input integer b;
    begin
      pair_index = a * NUM_WAYS - (a * (a + 1)) / 2 + (b - a - 1);
    end
  endfunction

  function way_older;
    input [AGE_W-1:0] age;
    input integer a;
    input integer b;
    begin
      if (a < b) way_older = age[pair_index(a, b)];
      else way_older = ~age[pair_index(b, a)];
    end
  endfunction

  function [AGE_W-1:0] make_newest;
    input [AGE_W-1:0] age;
    input [WAY_W-1:0] w;
    integer a;
    integer b;
    begin
      make_newest = age;
      for (a = 0; a < NUM_WAYS; a = a + 1) begin
        for (b = a + 1; b < NUM_WAYS; b = b + 1) begin
          if (b[WAY_W-1:0] == w) make_newest[pair_index(a, b)] = 1'b1;
          if (a[WAY_W-1:0] == w) make_newest[pair_index(a, b)] = 1'b0;
        end
      end
    end
  endfunction

  function [ALL_W-1:0] row_index;
    input table_bit;
    input [WAY_W-1:0] way;
    begin
      row_index = {{(ALL_W - SLOT_W) {1'b0}}, table_bit, way};
    end
  endfunction

  // UNPACKED VIEWS
  reg [BKT_W-1:0] dec_bkt[0:1];
  reg [ROW_W-1:0] dec_row[0:1];
  reg dec_fwd[0:1];
  reg [TQ_W-1:0] dec_delay[0:ALL-1];
  reg [BKT_W-1:0] wr_bkt[0:1];
  reg [ROW_W-1:0] wr_row[0:1];
  reg [ALL-1:0] wr_key_b;  // slot now holds this op's key
  reg [ALL-1:0] wr_tq_b;  // slot now holds this op's time
  reg [ENTRY_W-1:0] stash_entry_reg[0:STASH-1];
  reg [BKT_W-1:0] stash_home_reg[0:2*STASH-1];  // index s*2+table
  reg [BKT_W-1:0] stash_alt_reg[0:STASH*SLOTS-1];  // index s*SLOTS+slot
  reg [SLOT_W-1:0] stash_try_reg[0:STASH-1];

  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      dec_bkt[t] = dec_bkt_flat[t*BKT_W+:BKT_W];
      dec_row[t] = dec_row_flat[t*ROW_W+:ROW_W];
      dec_fwd[t] = dec_fwd_flat[t];
    end
    for (k = 0; k < ALL; k = k + 1) dec_delay[k] = dec_delay_flat[k*TQ_W+:TQ_W];
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_write
      assign wr_bkt_flat[g*BKT_W+:BKT_W] = wr_bkt[g];
      assign wr_row_flat[g*ROW_W+:ROW_W] = wr_row[g];
    end
    for (g = 0; g < STASH; g = g + 1) begin : g_stash
      assign stash_entry_flat[g*ENTRY_W+:ENTRY_W] = stash_entry_reg[g];
      assign stash_try_flat[g*SLOT_W+:SLOT_W] = stash_try_reg[g];
    end
    for (g = 0; g < 2 * STASH; g = g + 1) begin : g_home
      assign stash_home_flat[g*BKT_W+:BKT_W] = stash_home_reg[g];
    end
    for (g = 0; g < STASH * SLOTS; g = g + 1) begin : g_alt
      assign stash_alt_flat[g*BKT_W+:BKT_W] = stash_alt_reg[g];
    end
  endgenerate

  // DECIDE STAGE
  // The op one ahead is in the write stage. Where it wrote one of our rows,
  // its row replaces ours, and every way it filled with its own key or time
  // takes the compare made against that op instead of the stored one. The
  // stash registers are already up to date, and its slots take the same
  // selection.
  reg [ROW_W-1:0] row[0:1];
  reg [ENTRY_W-1:0] view[0:ALL-1];
  reg [ALL-1:0] slot_valid;
  reg [ALL-1:0] hit;
  reg [ALL-1:0] in_window;
  reg [ALL-1:0] expired;
  reg [TQ_W-1:0] delay[0:ALL-1];
  reg [ALL-1:0] tq_from_b;
  reg [ALL-1:0] key_next;
  reg [ALL-1:0] tq_next;
  reg [ROW_W-1:0] row_next[0:1];
  reg [ENTRY_W-1:0] stash_next[0:STASH-1];
  reg [BKT_W-1:0] home_next[0:2*STASH-1];
  reg [BKT_W-1:0] alt_next[0:STASH*SLOTS-1];
  reg [SLOT_W-1:0] try_next[0:STASH-1];
  reg [AGE_W-1:0] age_field;
  reg hit_found;
  reg [ALL_W-1:0] hit_slot;
  reg sweep_found;
  reg sweep_more;
  reg [ALL_W-1:0] sweep_slot;
  reg [2:0] count_row[0:1];
  reg free_found[0:1];
  reg [WAY_W-1:0] free_way[0:1];
  reg [WAY_W-1:0] oldest_way[0:1];
  reg oldest_older;
  reg is_oldest;
  reg stash_free_found;
  reg [STASH_W-1:0] stash_free;
  reg victim_table;
  reg [ALL_W-1:0] target_slot;  // a row slot
  reg [ENTRY_W-1:0] old_entry;
  reg [ENTRY_W-1:0] new_entry;
  reg [ENTRY_W-1:0] moved_entry;
  reg [MASK_W-1:0] slot_bit;
  reg [MASK_W-1:0] mask_new;
  reg [1:0] op_slot;
  reg [STASH_W-1:0] rel_slot;
  reg [SLOT_W-1:0] rel_try;
  reg rel_table;
  reg [WAY_W-1:0] rel_way;

  reg rec_valid_next;
  reg [1:0] rec_ring_next;
  reg [7:0] rec_kind_next;
  reg rec_shift_next;
  reg rec_complete_next;
  reg rec_inline_next;
  reg [ENTRY_W-1:0] rec_entry_next;  // entry as reported
  reg [FEED_W-1:0] rec_feed2_next;
  reg [31:0] rec_delay_next;
  reg rec_negate_next;  // report minus the delay
  reg js_valid_next;
  reg [1:0] js_slot_next;
  reg [`ATK_CB_W-1:0] cnt_next;

  always @* begin
    op_slot = dec_op[`ATK_JOP_SLOT];
    slot_bit = 4'b0001 << op_slot;
    {rel_slot, rel_try} = dec_aux;
    rel_table = rel_try[SLOT_W-1];
    rel_way = rel_try[WAY_W-1:0];

    // forwarded view
    for (t = 0; t < 2; t = t + 1) row[t] = (dec_fwd[t] && wr_valid) ? wr_row[t] : dec_row[t];
    for (k = 0; k < ALL; k = k + 1) begin
      if (k < SLOTS) begin
        view[k] = row[k/NUM_WAYS][(k%NUM_WAYS)*ENTRY_W+:ENTRY_W];
        tq_from_b[k] = dec_fwd[k/NUM_WAYS] && wr_valid && wr_tq_b[k];
        if (dec_fwd[k/NUM_WAYS] && wr_valid && wr_key_b[k]) hit[k] = view[k][E_VALID] && dec_eq_b;
        else hit[k] = view[k][E_VALID] && dec_eq[k];
      end else begin
        view[k] = stash_entry_reg[k-SLOTS];
        tq_from_b[k] = wr_valid && wr_tq_b[k];
        if (wr_valid && wr_key_b[k]) hit[k] = view[k][E_VALID] && dec_eq_b;
        else hit[k] = view[k][E_VALID] && dec_eq[k];
      end
      slot_valid[k] = view[k][E_VALID];
      in_window[k] = tq_from_b[k] ? dec_within_b : dec_within[k];
      expired[k] = view[k][E_VALID] && (tq_from_b[k] ? dec_expired_b : dec_expired[k]);
      delay[k] = tq_from_b[k] ? dec_delay_b : dec_delay[k];
    end

    hit_found = 1'b0;
    hit_slot = {ALL_W{1'b0}};
    sweep_found = 1'b0;
    sweep_more = 1'b0;
    sweep_slot = {ALL_W{1'b0}};
    for (k = ALL - 1; k >= 0; k = k - 1) begin
      if (hit[k]) begin
        hit_found = 1'b1;
        hit_slot  = k[ALL_W-1:0];
      end
      if (expired[k]) begin
        sweep_more  = sweep_found;
        sweep_found = 1'b1;
        sweep_slot  = k[ALL_W-1:0];
      end
    end

    for (t = 0; t < 2; t = t + 1) begin
      count_row[t] = 3'd0;
      free_found[t] = 1'b0;
      free_way[t] = {WAY_W{1'b0}};
      oldest_way[t] = {WAY_W{1'b0}};
      age_field = row[t][NUM_WAYS*ENTRY_W+:AGE_W];
      for (i = NUM_WAYS - 1; i >= 0; i = i - 1) begin
        if (slot_valid[t*NUM_WAYS+i]) count_row[t] = count_row[t] + 3'd1;
        else begin
          free_found[t] = 1'b1;
          free_way[t]   = i[WAY_W-1:0];
        end
      end
      for (i = 0; i < NUM_WAYS; i = i + 1) begin
        is_oldest = 1'b1;
        for (j = 0; j < NUM_WAYS; j = j + 1) begin
          if (j != i && !way_older(age_field, i, j)) is_oldest = 1'b0;
        end
        if (is_oldest) oldest_way[t] = i[WAY_W-1:0];
      end
    end

    stash_free_found = 1'b0;
    stash_free = {STASH_W{1'b0}};
    for (i = STASH - 1; i >= 0; i = i - 1) begin
      if (!stash_entry_reg[i][E_VALID]) begin
        stash_free_found = 1'b1;
        stash_free = i[STASH_W-1:0];
      end
    end

    // older of the two oldest, table 0 on equal times
    if (tq_from_b[row_index(1'b0, oldest_way[0])]) oldest_older = dec_older_b0[oldest_way[1]];
    else if (tq_from_b[row_index(1'b1, oldest_way[1])]) oldest_older = dec_older_b1[oldest_way[0]];
    else oldest_older = dec_older[{oldest_way[0], oldest_way[1]}];

    // defaults
    row_next[0] = row[0];
    row_next[1] = row[1];
    for (i = 0; i < STASH; i = i + 1) begin
      stash_next[i] = stash_entry_reg[i];
      try_next[i] = stash_try_reg[i];
      home_next[2*i] = stash_home_reg[2*i];
      home_next[2*i+1] = stash_home_reg[2*i+1];
      for (j = 0; j < SLOTS; j = j + 1) alt_next[i*SLOTS+j] = stash_alt_reg[i*SLOTS+j];
    end
    busy_clear = {STASH{1'b0}};
    key_next = {ALL{1'b0}};
    tq_next = {ALL{1'b0}};
    rec_valid_next = 1'b0;
    rec_ring_next = `ATK_RING_MATCH;
    rec_kind_next = 8'd0;
    rec_shift_next = 1'b0;
    rec_complete_next = 1'b0;
    rec_inline_next = 1'b0;
    rec_entry_next = {ENTRY_W{1'b0}};
    rec_feed2_next = {FEED_W{1'b0}};
    rec_delay_next = 32'd0;
    rec_negate_next = 1'b0;
    js_valid_next = 1'b0;
    js_slot_next = 2'd0;
    cnt_next = {`ATK_CB_W{1'b0}};
    revisit_next = 1'b0;
    victim_table = 1'b0;
    target_slot = {ALL_W{1'b0}};
    old_entry = {ENTRY_W{1'b0}};
    moved_entry = {ENTRY_W{1'b0}};
    mask_new = {MASK_W{1'b0}};

    new_entry = {ENTRY_W{1'b0}};
    new_entry[E_VALID] = 1'b1;
    new_entry[E_FP+:FP_W] = dec_op[`ATK_JOP_FP];
    new_entry[E_DOM+:DOM_W] = dec_op[`ATK_JOP_DOMAIN];
    new_entry[E_TQ+:TQ_W] = dec_op[`ATK_JOP_TQ];
    new_entry[E_FEED+:FEED_W] = dec_op[`ATK_JOP_FEED];
    new_entry[E_MASK+:MASK_W] = slot_bit;
    new_entry[E_SLOT+:2] = op_slot;

    if (dec_valid && dec_kind == OP_RELOC) begin
      // place the stash entry in its own row, or move one way of that row to
      // the bucket it could also live in and take its place
      busy_clear[rel_slot] = 1'b1;
      moved_entry = stash_entry_reg[rel_slot];
      moved_entry[E_ALT+:BKT_W] = stash_home_reg[{rel_slot, ~rel_table}];
      old_entry = row[rel_table][rel_way*ENTRY_W+:ENTRY_W];
      if (stash_entry_reg[rel_slot][E_VALID] &&
          stash_home_reg[{rel_slot, rel_table}] == dec_bkt[rel_table] &&
          stash_alt_reg[{rel_slot, rel_try}] == dec_bkt[~rel_table]) begin
        if (free_found[rel_table]) begin
          row_next[rel_table][free_way[rel_table]*ENTRY_W+:ENTRY_W] = moved_entry;
          row_next[rel_table][NUM_WAYS*ENTRY_W+:AGE_W] =
              make_newest(row[rel_table][NUM_WAYS*ENTRY_W+:AGE_W], free_way[rel_table]);
          stash_next[rel_slot][E_VALID] = 1'b0;
        end else if (old_entry[E_ALT+:BKT_W] == dec_bkt[~rel_table] && free_found[~rel_table]) begin
          old_entry[E_ALT+:BKT_W] = dec_bkt[rel_table];
          row_next[~rel_table][free_way[~rel_table]*ENTRY_W+:ENTRY_W] = old_entry;
          row_next[~rel_table][NUM_WAYS*ENTRY_W+:AGE_W] =
              make_newest(row[~rel_table][NUM_WAYS*ENTRY_W+:AGE_W], free_way[~rel_table]);
          row_next[rel_table][rel_way*ENTRY_W+:ENTRY_W] = moved_entry;
          row_next[rel_table][NUM_WAYS*ENTRY_W+:AGE_W] =
              make_newest(row[rel_table][NUM_WAYS*ENTRY_W+:AGE_W], rel_way);
          stash_next[rel_slot][E_VALID] = 1'b0;
        end else begin
          try_next[rel_slot] = rel_try + 1'b1;
          alt_next[{rel_slot, rel_try}] = old_entry[E_ALT+:BKT_W];
        end
      end
    end else if (dec_valid && dec_kind == OP_SWEEP) begin
      // one aged entry a visit, the bucket is visited again when more remain
      if (sweep_found) begin
        old_entry = view[sweep_slot];
        if (sweep_slot < FIRST_STASH) begin
          row_next[sweep_slot[SLOT_W-1]][sweep_slot[WAY_W-1:0]*ENTRY_W+E_VALID] = 1'b0;
        end else begin
          stash_next[sweep_slot[STASH_W-1:0]][E_VALID] = 1'b0;
        end
        rec_valid_next = 1'b1;
        rec_ring_next = `ATK_RING_AGED;
        rec_kind_next = `ATK_RK_UNMATCHED;
        rec_entry_next = old_entry;
        rec_delay_next = delay[sweep_slot][31:0];
        cnt_next[`ATK_CB_AGED] = 1'b1;
        revisit_next = sweep_more;
      end
    end else if (dec_valid) begin
      cnt_next[`ATK_CB_OPS] = 1'b1;
      if (hit_found) begin
        old_entry = view[hit_slot];
        if (in_window[hit_slot]) begin
          if ((old_entry[E_MASK+:MASK_W] & slot_bit) != {MASK_W{1'b0}}) begin
            cnt_next[`ATK_CB_DUPLICATES] = 1'b1;
          end else begin
            // match
            cnt_next[`ATK_CB_MATCHES] = 1'b1;
            mask_new = old_entry[E_MASK+:MASK_W] | slot_bit;
            rec_valid_next = 1'b1;
            rec_ring_next = `ATK_RING_MATCH;
            rec_kind_next = `ATK_RK_MATCH;
            rec_entry_next = old_entry;
            rec_entry_next[E_MASK+:MASK_W] = mask_new;
            js_valid_next = 1'b1;
            if (delay[hit_slot][TQ_W-1]) begin
              // the arrival is the earlier copy and becomes first
              rec_shift_next = 1'b1;
              rec_entry_next[E_TQ+:TQ_W] = dec_op[`ATK_JOP_TQ];
              rec_entry_next[E_FEED+:FEED_W] = dec_op[`ATK_JOP_FEED];
              rec_entry_next[E_SLOT+:2] = op_slot;
              rec_feed2_next = old_entry[E_FEED+:FEED_W];
              rec_delay_next = delay[hit_slot][31:0];
              rec_negate_next = 1'b1;
              js_slot_next = old_entry[E_SLOT+:2];
              tq_next[hit_slot] = 1'b1;
            end else begin
              rec_feed2_next = dec_op[`ATK_JOP_FEED];
              rec_delay_next = delay[hit_slot][31:0];
              js_slot_next   = op_slot;
            end
            if ((mask_new & dec_members) == dec_members) begin
              rec_complete_next = 1'b1;
              cnt_next[`ATK_CB_COMPLETIONS] = 1'b1;
              rec_entry_next[E_VALID] = 1'b0;
              tq_next[hit_slot] = 1'b0;
            end
            if (hit_slot < FIRST_STASH) begin
              row_next[hit_slot[SLOT_W-1]][hit_slot[WAY_W-1:0]*ENTRY_W+:ENTRY_W] = rec_entry_next;
            end else begin
              stash_next[hit_slot[STASH_W-1:0]] = rec_entry_next;
            end
            rec_entry_next[E_VALID] = 1'b1;
          end
        end else begin
          // outside the window: the stored copy ages, the arrival takes its place
          cnt_next[`ATK_CB_AGED] = 1'b1;
          cnt_next[`ATK_CB_INSERTS] = 1'b1;
          rec_valid_next = 1'b1;
          rec_ring_next = `ATK_RING_AGED;
          rec_kind_next = `ATK_RK_UNMATCHED;
          rec_inline_next = 1'b1;
          rec_entry_next = old_entry;
          rec_delay_next = delay[hit_slot][31:0];
          key_next[hit_slot] = 1'b1;
          tq_next[hit_slot] = 1'b1;
          if (hit_slot < FIRST_STASH) begin
            new_entry[E_ALT+:BKT_W] = dec_bkt[~hit_slot[SLOT_W-1]];
            row_next[hit_slot[SLOT_W-1]][hit_slot[WAY_W-1:0]*ENTRY_W+:ENTRY_W] = new_entry;
            row_next[hit_slot[SLOT_W-1]][NUM_WAYS*ENTRY_W+:AGE_W] =
                make_newest(row[hit_slot[SLOT_W-1]][NUM_WAYS*ENTRY_W+:AGE_W], hit_slot[WAY_W-1:0]);
          end else begin
            stash_next[hit_slot[STASH_W-1:0]] = new_entry;
          end
        end
      end else begin
        // miss: the less loaded bucket, table 0 on a tie, else the stash,
        // else evict
        cnt_next[`ATK_CB_INSERTS] = 1'b1;
        if (free_found[0] && count_row[0] <= count_row[1]) begin
          victim_table = 1'b0;
          target_slot  = row_index(1'b0, free_way[0]);
        end else if (free_found[1]) begin
          victim_table = 1'b1;
          target_slot  = row_index(1'b1, free_way[1]);
        end else begin
          victim_table = ~oldest_older;
          target_slot = oldest_older ? row_index(1'b0, oldest_way[0]) :
              row_index(1'b1, oldest_way[1]);
        end
        new_entry[E_ALT+:BKT_W] = dec_bkt[~victim_table];
        if (!free_found[0] && !free_found[1] && stash_free_found) begin
          stash_next[stash_free] = new_entry;
          home_next[{stash_free, 1'b0}] = dec_bkt[0];
          home_next[{stash_free, 1'b1}] = dec_bkt[1];
          try_next[stash_free] = {SLOT_W{1'b0}};
          for (j = 0; j < SLOTS; j = j + 1) alt_next[stash_free*SLOTS+j] = view[j][E_ALT+:BKT_W];
          key_next[FIRST_STASH+{{(ALL_W-STASH_W) {1'b0}}, stash_free}] = 1'b1;
          tq_next[FIRST_STASH+{{(ALL_W-STASH_W) {1'b0}}, stash_free}]  = 1'b1;
        end else begin
          if (!free_found[0] && !free_found[1]) begin
            old_entry = view[target_slot];
            cnt_next[`ATK_CB_EVICTED] = 1'b1;
            rec_valid_next = 1'b1;
            rec_ring_next = `ATK_RING_OVERFLOW;
            rec_kind_next = `ATK_RK_EVICTED;
            rec_entry_next = old_entry;
            rec_delay_next = delay[target_slot][31:0];
          end
          row_next[victim_table][target_slot[WAY_W-1:0]*ENTRY_W+:ENTRY_W] = new_entry;
          row_next[victim_table][NUM_WAYS*ENTRY_W+:AGE_W] =
              make_newest(row[victim_table][NUM_WAYS*ENTRY_W+:AGE_W], target_slot[WAY_W-1:0]);
          key_next[target_slot] = 1'b1;
          tq_next[target_slot] = 1'b1;
        end
      end
    end
  end

  // WRITE STAGE

  always @(posedge clk) begin
    if (rst) begin
      wr_valid <= 1'b0;
      out_valid <= 1'b0;
      out_js_valid <= 1'b0;
      out_cnt <= {`ATK_CB_W{1'b0}};
    end else begin
      wr_valid <= dec_valid;
      out_valid <= rec_valid_next;
      out_js_valid <= js_valid_next;
      out_cnt <= cnt_next;
    end
    for (t = 0; t < 2; t = t + 1) begin
      wr_bkt[t] <= dec_bkt[t];
      wr_row[t] <= row_next[t];
    end
    wr_key_b <= key_next;
    wr_tq_b <= tq_next;
    out_ring <= rec_ring_next;
    out_kind <= rec_kind_next;
    out_shift <= rec_shift_next;
    out_complete <= rec_complete_next;
    out_inline <= rec_inline_next;
    out_entry <= rec_entry_next;
    out_feed2 <= rec_feed2_next;
    out_delay <= rec_delay_next;
    out_negate <= rec_negate_next;
    out_js_slot <= js_slot_next;
  end

  // STASH UPDATE
  always @(posedge clk) begin
    for (i = 0; i < STASH; i = i + 1) begin
      if (rst) begin
        stash_entry_reg[i][E_VALID] <= 1'b0;
        stash_try_reg[i] <= {SLOT_W{1'b0}};
      end else if (dec_valid) begin
        stash_entry_reg[i] <= stash_next[i];
        stash_try_reg[i]   <= try_next[i];
      end
      if (dec_valid) begin
        stash_home_reg[2*i]   <= home_next[2*i];
        stash_home_reg[2*i+1] <= home_next[2*i+1];
        for (j = 0; j < SLOTS; j = j + 1) stash_alt_reg[i*SLOTS+j] <= alt_next[i*SLOTS+j];
      end
    end
  end

endmodule
