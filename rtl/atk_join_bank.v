// Hash join bank: two tables of buckets, one read-modify-write a cycle with full forwarding.
`include "atk_defs.vh"

// verilator lint_off UNUSEDPARAM
module atk_join_bank #(
    parameter integer BANK        = 0,     // read by the bound checkers only
    parameter integer NUM_BUCKETS = 2048,
    parameter integer NUM_WAYS    = 4,
    parameter integer NUM_DOMAINS   = 64,
    parameter integer SWEEP_CREDITS = 2   // entries kept for sweep records in the writer
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             s_jop_valid,
    output wire                             s_jop_ready,
    input  wire [           `ATK_JOP_W-1:0] s_jop_data,
    input  wire [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    input  wire [                     15:0] cfg_sweep_interval,
    input  wire [                     31:0] cfg_aging_guard,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                     63:0] now_ts,              // only the tq bits
    // verilator lint_on UNUSEDSIGNAL
    output reg                              m_rec_valid,
    output reg  [                      1:0] m_rec_ring,
    output reg  [                    255:0] m_rec_data,
    output reg                              m_rec_wait,          // sent against a credit
    input  wire                             m_rec_credit,
    output wire                             m_js_valid,
    input  wire                             m_js_ready,
    output wire [            `ATK_JS_W-1:0] m_js_data,
    output wire                             init_done,
    output reg  [            `ATK_CB_W-1:0] cnt_bank
);
  // verilator lint_on UNUSEDPARAM

  // SIZES AND ENTRY LAYOUT
  localparam integer BKT_W = (NUM_BUCKETS > 1) ? $clog2(NUM_BUCKETS) : 1;
  localparam integer SLOTS = 2 * NUM_WAYS;  // both rows, table 0 first
  localparam integer SLOT_W = $clog2(SLOTS);  // table in the top bit
  localparam integer AGE_W = NUM_WAYS * (NUM_WAYS - 1) / 2;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer FP_W = `ATK_FP_W;
  localparam integer DOM_W = `ATK_DOMAIN_W;
  localparam integer FEED_W = `ATK_FEED_W;
  localparam integer MASK_W = `ATK_MASK_W;
  localparam integer JOP_W = `ATK_JOP_W;
  localparam integer LIMIT_W = 33;  // window plus guard

  localparam integer E_VALID = 0;
  localparam integer E_FP = 1;
  localparam integer E_DOM = E_FP + FP_W;
  localparam integer E_TQ = E_DOM + DOM_W;
  localparam integer E_FEED = E_TQ + TQ_W;
  localparam integer E_MASK = E_FEED + FEED_W;
  localparam integer E_SLOT = E_MASK + MASK_W;
  localparam integer E_ALT = E_SLOT + 2;  // bucket in the other table
  localparam integer ENTRY_W = E_ALT + BKT_W;
  localparam integer ROW_W = NUM_WAYS * ENTRY_W + AGE_W;

  localparam [1:0] OP_LOOK = 2'd0;
  localparam [1:0] OP_SWEEP = 2'd1;
  localparam [1:0] OP_RELOC = 2'd2;

  localparam integer STASH = SLOTS;  // a second set of ways
  localparam integer STASH_W = SLOT_W;
  localparam integer ALL = SLOTS + STASH;  // rows, then stash
  localparam integer AUX_W = STASH_W + SLOT_W;  // relocation: stash entry and way tried

  localparam integer JS_DEPTH = 8;
  localparam integer JS_COUNT_W = $clog2(JS_DEPTH + 1);
  localparam integer IN_FLIGHT = 5;  // read to write
  localparam integer JS_ROOM_INT = JS_DEPTH - IN_FLIGHT - 1;
  localparam [JS_COUNT_W-1:0] JS_ROOM = JS_ROOM_INT[JS_COUNT_W-1:0];
  localparam integer SWEEP_QUEUE = 8;
  localparam integer SWEEP_CW = $clog2(SWEEP_QUEUE + 1);
  localparam integer CREDIT_W = $clog2(SWEEP_CREDITS + 1);
  localparam [SWEEP_CW-1:0] SWEEP_LIMIT = SWEEP_QUEUE[SWEEP_CW-1:0];
  localparam [CREDIT_W-1:0] CREDIT_INIT = SWEEP_CREDITS[CREDIT_W-1:0];
  localparam integer BUCKET_LAST = NUM_BUCKETS - 1;
  localparam [BKT_W-1:0] LAST_BUCKET = BUCKET_LAST[BKT_W-1:0];

  integer                           i;
  integer                           j;
  integer                           k;
  integer                           t;

  // CONFIGURATION SHADOW
  // The aging limit of every domain is summed a cycle ahead so the compare
  // stage only selects it.
  reg     [            LIMIT_W-1:0] limit_reg  [0:NUM_DOMAINS-1];
  wire    [NUM_DOMAINS*LIMIT_W-1:0] limit_flat;

  genvar limit_index;
  generate
    for (limit_index = 0; limit_index < NUM_DOMAINS; limit_index = limit_index + 1) begin : g_limit
      assign limit_flat[limit_index*LIMIT_W+:LIMIT_W] = limit_reg[limit_index];
    end
  endgenerate

  function [LIMIT_W-1:0] domain_limit;
    input [DOM_W-1:0] d;
    input [NUM_DOMAINS*LIMIT_W-1:0] limits;
    integer x;
    begin
      domain_limit = {LIMIT_W{1'b0}};
      for (x = 0; x < NUM_DOMAINS; x = x + 1) begin
        if (d == x[DOM_W-1:0]) domain_limit = limits[x*LIMIT_W+:LIMIT_W];
      end
    end
  endfunction

  wire [TQ_W-1:0] now_tq = now_ts[`ATK_TQ_LSB+TQ_W-1:`ATK_TQ_LSB];

  // The guard is registered before the 64 limit adders. Straight from the
  // port, the hold buffers that its low bits need sat on the carry path.
  reg [31:0] aging_guard_reg;

  always @(posedge clk) begin
    aging_guard_reg <= cfg_aging_guard;
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
      limit_reg[i] <= {2'b00, domain_window(i[DOM_W-1:0])} + {1'b0, aging_guard_reg};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function [`ATK_DT_W-1:0] domain_entry;  // only window and members are read
    input [DOM_W-1:0] d;
    integer x;
    begin
      domain_entry = {`ATK_DT_W{1'b0}};
      for (x = 0; x < NUM_DOMAINS; x = x + 1) begin
        if (d == x[DOM_W-1:0]) domain_entry = cfg_domain[x*`ATK_DT_W+:`ATK_DT_W];
      end
    end
  endfunction

  function [30:0] domain_window;
    input [DOM_W-1:0] d;
    reg [`ATK_DT_W-1:0] entry;
    begin
      entry = domain_entry(d);
      domain_window = entry[`ATK_DT_WINDOW];
    end
  endfunction

  function [MASK_W-1:0] domain_members;
    input [DOM_W-1:0] d;
    reg [`ATK_DT_W-1:0] entry;
    begin
      entry = domain_entry(d);
      domain_members = entry[`ATK_DT_MEMBERS];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ROW CLEAR
  reg [BKT_W-1:0] clear_index_reg;
  reg             init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_index_reg <= {BKT_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (!init_done_reg) begin
      clear_index_reg <= clear_index_reg + 1'b1;
      if (clear_index_reg == LAST_BUCKET) init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // STASH
  // Entries that find both candidate buckets full wait here. Every lookup and
  // sweep searches the stash after the rows. The decide stage keeps the
  // entries, and only the relocation flags live here.
  wire [ENTRY_W-1:0] stash_entry[0:STASH-1];
  wire [BKT_W-1:0] stash_home[0:2*STASH-1];  // index s*2+table
  wire [BKT_W-1:0] stash_alt[0:STASH*SLOTS-1];  // index s*SLOTS+slot
  wire [SLOT_W-1:0] stash_try[0:STASH-1];
  wire [STASH-1:0] busy_clear;
  wire revisit_next;
  reg [STASH-1:0] stash_busy_reg;  // a relocation is in flight

  // PIPELINE REGISTERS
  reg rd_valid;
  reg [1:0] rd_kind;
  reg [JOP_W-1:0] rd_op;
  reg [AUX_W-1:0] rd_aux;
  reg [BKT_W-1:0] rd_bkt[0:1];
  reg rd_fwd[0:1];
  reg [ROW_W-1:0] rd_fwd_row[0:1];

  reg ld_valid;
  reg [1:0] ld_kind;
  reg [JOP_W-1:0] ld_op;
  reg [AUX_W-1:0] ld_aux;
  reg [BKT_W-1:0] ld_bkt[0:1];
  reg [ROW_W-1:0] ld_row[0:1];
  reg [30:0] ld_window;
  reg [MASK_W-1:0] ld_members;

  reg cmp_valid;
  reg [1:0] cmp_kind;
  reg [JOP_W-1:0] cmp_op;
  reg [AUX_W-1:0] cmp_aux;
  reg [BKT_W-1:0] cmp_bkt[0:1];
  reg [ROW_W-1:0] cmp_row[0:1];
  reg [TQ_W-1:0] cmp_low;  // op time minus window
  reg [TQ_W-1:0] cmp_high;  // op time plus window
  reg cmp_wrap;  // window passes zero, low above high
  reg cmp_wr_fwd[0:1];  // the op in the write stage holds our row
  reg [MASK_W-1:0] cmp_members;

  reg dec_valid;
  reg [1:0] dec_kind;
  // verilator lint_off UNUSEDSIGNAL
  reg [JOP_W-1:0] dec_op;  // buckets travel separately
  // verilator lint_on UNUSEDSIGNAL
  reg [AUX_W-1:0] dec_aux;
  reg [BKT_W-1:0] dec_bkt[0:1];
  reg [ROW_W-1:0] dec_row[0:1];
  reg [MASK_W-1:0] dec_members;
  reg dec_fwd[0:1];
  reg [ALL-1:0] dec_eq;
  reg [ALL-1:0] dec_within;
  reg [ALL-1:0] dec_expired;
  reg [TQ_W-1:0] dec_delay[0:ALL-1];
  reg [NUM_WAYS*NUM_WAYS-1:0] dec_older;  // table 0 way i not newer than table 1 way j
  reg dec_eq_b;
  reg dec_within_b;
  reg dec_expired_b;
  reg [TQ_W-1:0] dec_delay_b;
  reg [NUM_WAYS-1:0] dec_older_b0;  // previous op time not after table 1 way j
  reg [NUM_WAYS-1:0] dec_older_b1;  // table 0 way i not after previous op time

  wire wr_valid;
  wire [BKT_W-1:0] wr_bkt[0:1];
  wire [ROW_W-1:0] wr_row[0:1];

  // ISSUE
  // A lookup goes in when the sample FIFO has room for every lookup in
  // flight. The sweeper takes its guaranteed slot ahead of a lookup. A cycle
  // without either relocates a stash entry, else sweeps.
  // A sweep goes in only when the sweep queue has an entry for its record and
  // for the record of every sweep in flight. Without one the sweeper gives up
  // its slots, guaranteed or idle, and keeps its turn.
  // The cycle after a relocation issues nothing. The decide stage forwards
  // only what the op ahead did to ways in its own view, and a relocation
  // moves an entry in from a row outside that view.
  wire [JS_COUNT_W-1:0] js_count;
  wire js_room = (js_count <= JS_ROOM);
  reg [15:0] sweep_timer_reg;
  reg [BKT_W-1:0] sweep_index_reg;
  reg revisit_reg;
  reg [BKT_W-1:0] revisit_index_reg;
  reg bubble_reg;
  reg [STASH_W-1:0] reloc_pointer_reg;
  reg reloc_found;
  reg [STASH_W-1:0] reloc_slot;
  wire sweep_room;
  // The interval compare is registered, so the sweeper's due flag reaches the
  // issue logic and s_jop_ready from a flop. A new interval is seen a cycle late.
  reg sweep_due_reg;
  wire sweep_due = sweep_due_reg;
  wire [15:0] sweep_timer_count =
      (init_done_reg && !sweep_due) ? sweep_timer_reg + 16'd1 : sweep_timer_reg;
  wire sweep_first = sweep_due & sweep_room;
  wire issue_open = init_done_reg & ~bubble_reg;
  wire take_lookup = issue_open & s_jop_valid & js_room & ~sweep_first;
  wire take_reloc = issue_open & ~take_lookup & ~sweep_first & reloc_found;
  wire take_sweep = issue_open & sweep_room & ~take_lookup & ~take_reloc;
  wire issue_valid = take_lookup | take_sweep | take_reloc;
  wire [BKT_W-1:0] sweep_bucket = revisit_reg ? revisit_index_reg : sweep_index_reg;
  wire [SLOT_W-1:0] reloc_try = stash_try[reloc_slot];
  wire reloc_table = reloc_try[SLOT_W-1];
  reg [BKT_W-1:0] issue_bkt[0:1];
  reg [JOP_W-1:0] issue_op;
  reg [AUX_W-1:0] issue_aux;
  // verilator lint_off UNUSEDSIGNAL
  reg [`ATK_BUCKET_W-1:0] bucket_field;  // upper bits zero in smaller builds
  // verilator lint_on UNUSEDSIGNAL

  assign s_jop_ready = issue_open & js_room & ~sweep_first;

  reg [STASH_W-1:0] reloc_candidate;

  always @* begin
    reloc_found = 1'b0;
    reloc_slot  = reloc_pointer_reg;
    for (i = STASH - 1; i >= 0; i = i - 1) begin
      reloc_candidate = i[STASH_W-1:0] + reloc_pointer_reg;
      if (stash_entry[reloc_candidate][E_VALID] && !stash_busy_reg[reloc_candidate]) begin
        reloc_found = 1'b1;
        reloc_slot  = reloc_candidate;
      end
    end
  end

  always @* begin
    issue_op = s_jop_data;
    issue_aux = {reloc_slot, reloc_try};
    bucket_field = s_jop_data[`ATK_JOP_BKT0];
    issue_bkt[0] = bucket_field[BKT_W-1:0];
    bucket_field = s_jop_data[`ATK_JOP_BKT1];
    issue_bkt[1] = bucket_field[BKT_W-1:0];
    if (!take_lookup) begin
      issue_op = {JOP_W{1'b0}};
      issue_op[`ATK_JOP_TQ] = now_tq;
      issue_bkt[0] = sweep_bucket;
      issue_bkt[1] = sweep_bucket;
    end
    if (take_reloc) begin
      issue_bkt[reloc_table]  = stash_home[{reloc_slot, reloc_table}];
      issue_bkt[~reloc_table] = stash_alt[{reloc_slot, reloc_try}];
    end
  end

  // TABLE RAMS
  wire [ROW_W-1:0] ram_rd_data                           [0:1];
  wire             ram_wr_en = ~init_done_reg | wr_valid;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_table
      atk_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(NUM_BUCKETS)
      ) u_rows (
          .clk    (clk),
          .wr_en  (ram_wr_en),
          .wr_addr(init_done_reg ? wr_bkt[g] : clear_index_reg),
          .wr_data(init_done_reg ? wr_row[g] : {ROW_W{1'b0}}),
          .rd_en  (issue_valid),
          .rd_addr(issue_bkt[g]),
          .rd_data(ram_rd_data[g])
      );
    end
  endgenerate

  // READ AND LOAD STAGES
  // The row written in the same cycle as the read is captured beside the
  // RAM, because the RAM returns the old row.
  // The window bounds are formed here, so the compare stage has only two
  // magnitude compares per way. At most one of the borrow and the carry is
  // set, and either one means the window passes zero.
  reg [TQ_W:0] low_sum;
  reg [TQ_W:0] high_sum;

  always @* begin
    low_sum  = {1'b0, ld_op[`ATK_JOP_TQ]} - {10'd0, ld_window};
    high_sum = {1'b0, ld_op[`ATK_JOP_TQ]} + {10'd0, ld_window};
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_valid  <= 1'b0;
      ld_valid  <= 1'b0;
      cmp_valid <= 1'b0;
    end else begin
      rd_valid  <= issue_valid;
      ld_valid  <= rd_valid;
      cmp_valid <= ld_valid;
    end

    rd_kind <= take_lookup ? OP_LOOK : (take_reloc ? OP_RELOC : OP_SWEEP);
    rd_op   <= issue_op;
    rd_aux  <= issue_aux;
    for (t = 0; t < 2; t = t + 1) begin
      rd_bkt[t] <= issue_bkt[t];
      rd_fwd[t] <= wr_valid && (wr_bkt[t] == issue_bkt[t]);
      rd_fwd_row[t] <= wr_row[t];
    end

    ld_kind <= rd_kind;
    ld_op <= rd_op;
    ld_aux <= rd_aux;
    ld_window <= domain_window(rd_op[`ATK_JOP_DOMAIN]);
    ld_members <= domain_members(rd_op[`ATK_JOP_DOMAIN]);
    for (t = 0; t < 2; t = t + 1) begin
      ld_bkt[t] <= rd_bkt[t];
      if (wr_valid && wr_bkt[t] == rd_bkt[t]) ld_row[t] <= wr_row[t];
      else if (rd_fwd[t]) ld_row[t] <= rd_fwd_row[t];
      else ld_row[t] <= ram_rd_data[t];
    end

    cmp_kind <= ld_kind;
    cmp_op <= ld_op;
    cmp_aux <= ld_aux;
    cmp_low <= low_sum[TQ_W-1:0];
    cmp_high <= high_sum[TQ_W-1:0];
    cmp_wrap <= low_sum[TQ_W] | high_sum[TQ_W];
    cmp_members <= ld_members;
    for (t = 0; t < 2; t = t + 1) begin
      cmp_bkt[t] <= ld_bkt[t];
      cmp_wr_fwd[t] <= dec_valid && (dec_bkt[t] == ld_bkt[t]);
      if (wr_valid && wr_bkt[t] == ld_bkt[t]) cmp_row[t] <= wr_row[t];
      else cmp_row[t] <= ld_row[t];
    end
  end

  // COMPARE STAGE
  // Every way and stash entry is compared against the operation as it
  // stands after the op in the write stage. The same compares are made
  // against the op in the decide stage, whose result the decide stage picks
  // per slot.
  // The aging test adds three terms instead of subtracting and then
  // comparing. An age below 2^39 and a limit below 2^33 keep
  // age - limit - 1 inside the signed range, so its sign alone gives
  // age > limit.
  function in_window;
    input [TQ_W-1:0] value;
    input [TQ_W-1:0] low;
    input [TQ_W-1:0] high;
    input wrap;
    reg above;
    reg below;
    begin
      above = (value >= low);
      below = (value <= high);
      in_window = wrap ? (above | below) : (above & below);
    end
  endfunction

  reg [ROW_W-1:0] eff_row[0:1];
  // verilator lint_off UNUSEDSIGNAL
  reg [ENTRY_W-1:0] entry;  // key and time fields only
  reg [ENTRY_W-1:0] entry_j;  // time only
  // verilator lint_on UNUSEDSIGNAL
  reg [TQ_W-1:0] cmp_tq;
  reg [TQ_W-1:0] age;
  reg [TQ_W-1:0] age_over;  // age minus limit minus one
  reg [TQ_W-1:0] pair_diff;
  reg [LIMIT_W-1:0] limit;
  reg [ALL-1:0] eq_next;
  reg [ALL-1:0] within_next;
  reg [ALL-1:0] expired_next;
  reg [TQ_W-1:0] delay_next[0:ALL-1];
  reg [NUM_WAYS*NUM_WAYS-1:0] older_next;
  reg [NUM_WAYS-1:0] older_b0_next;
  reg [NUM_WAYS-1:0] older_b1_next;
  reg eq_b_next;
  reg within_b_next;
  reg expired_b_next;
  reg [TQ_W-1:0] delay_b_next;
  reg [TQ_W-1:0] dec_tq;

  always @* begin
    cmp_tq = cmp_op[`ATK_JOP_TQ];
    dec_tq = dec_op[`ATK_JOP_TQ];
    for (t = 0; t < 2; t = t + 1) begin
      if (cmp_wr_fwd[t]) eff_row[t] = wr_row[t];
      else eff_row[t] = cmp_row[t];
    end

    for (k = 0; k < ALL; k = k + 1) begin
      if (k < SLOTS) entry = eff_row[k/NUM_WAYS][(k%NUM_WAYS)*ENTRY_W+:ENTRY_W];
      else entry = stash_entry[k-SLOTS];
      eq_next[k] = (entry[E_FP+:FP_W] == cmp_op[`ATK_JOP_FP]) &&
          (entry[E_DOM+:DOM_W] == cmp_op[`ATK_JOP_DOMAIN]);
      within_next[k] = in_window(entry[E_TQ+:TQ_W], cmp_low, cmp_high, cmp_wrap);
      age = cmp_tq - entry[E_TQ+:TQ_W];
      delay_next[k] = age;
      limit = domain_limit(entry[E_DOM+:DOM_W], limit_flat);
      age_over = cmp_tq + ~entry[E_TQ+:TQ_W] + ~{7'd0, limit} + 1'b1;
      expired_next[k] = ~age[TQ_W-1] && ~age_over[TQ_W-1];
    end

    for (i = 0; i < NUM_WAYS; i = i + 1) begin
      entry = eff_row[0][i*ENTRY_W+:ENTRY_W];
      for (j = 0; j < NUM_WAYS; j = j + 1) begin
        entry_j = eff_row[1][j*ENTRY_W+:ENTRY_W];
        pair_diff = entry[E_TQ+:TQ_W] - entry_j[E_TQ+:TQ_W];
        older_next[i*NUM_WAYS+j] = pair_diff[TQ_W-1] || (pair_diff == {TQ_W{1'b0}});
      end
      pair_diff = entry[E_TQ+:TQ_W] - dec_tq;
      older_b1_next[i] = pair_diff[TQ_W-1] || (pair_diff == {TQ_W{1'b0}});
    end
    for (j = 0; j < NUM_WAYS; j = j + 1) begin
      entry_j = eff_row[1][j*ENTRY_W+:ENTRY_W];
      pair_diff = dec_tq - entry_j[E_TQ+:TQ_W];
      older_b0_next[j] = pair_diff[TQ_W-1] || (pair_diff == {TQ_W{1'b0}});
    end

    eq_b_next = (dec_op[`ATK_JOP_FP] == cmp_op[`ATK_JOP_FP]) &&
        (dec_op[`ATK_JOP_DOMAIN] == cmp_op[`ATK_JOP_DOMAIN]);
    within_b_next = in_window(dec_tq, cmp_low, cmp_high, cmp_wrap);
    age = cmp_tq - dec_tq;
    delay_b_next = age;
    limit = domain_limit(dec_op[`ATK_JOP_DOMAIN], limit_flat);
    age_over = cmp_tq + ~dec_tq + ~{7'd0, limit} + 1'b1;
    expired_b_next = ~age[TQ_W-1] && ~age_over[TQ_W-1];
  end

  always @(posedge clk) begin
    if (rst) dec_valid <= 1'b0;
    else dec_valid <= cmp_valid;
    dec_kind <= cmp_kind;
    dec_op <= cmp_op;
    dec_aux <= cmp_aux;
    dec_members <= cmp_members;
    for (t = 0; t < 2; t = t + 1) begin
      dec_bkt[t] <= cmp_bkt[t];
      dec_row[t] <= eff_row[t];
      dec_fwd[t] <= dec_valid && (dec_bkt[t] == cmp_bkt[t]);
    end
    dec_eq <= eq_next;
    dec_within <= within_next;
    dec_expired <= expired_next;
    for (k = 0; k < ALL; k = k + 1) dec_delay[k] <= delay_next[k];
    dec_older <= older_next;
    dec_older_b0 <= older_b0_next;
    dec_older_b1 <= older_b1_next;
    dec_eq_b <= eq_b_next && (dec_kind == OP_LOOK);
    dec_within_b <= within_b_next;
    dec_expired_b <= expired_b_next;
    dec_delay_b <= delay_b_next;
  end

  // DECIDE AND WRITE STAGES
  wire [2*BKT_W-1:0] dec_bkt_flat;
  wire [2*ROW_W-1:0] dec_row_flat;
  wire [1:0] dec_fwd_flat;
  wire [ALL*TQ_W-1:0] dec_delay_flat;
  wire [2*BKT_W-1:0] wr_bkt_flat;
  wire [2*ROW_W-1:0] wr_row_flat;
  wire [STASH*ENTRY_W-1:0] stash_entry_flat;
  wire [2*STASH*BKT_W-1:0] stash_home_flat;
  wire [STASH*SLOTS*BKT_W-1:0] stash_alt_flat;
  wire [STASH*SLOT_W-1:0] stash_try_flat;
  wire out_valid;
  wire [1:0] out_ring;
  wire [7:0] out_kind;
  wire out_shift;
  wire out_complete;
  wire out_inline;
  // verilator lint_off UNUSEDSIGNAL
  wire [ENTRY_W-1:0] out_entry;  // valid and alternate bucket are not reported
  // verilator lint_on UNUSEDSIGNAL
  wire [FEED_W-1:0] out_feed2;
  wire [31:0] out_delay;  // at most the window
  wire out_negate;
  wire out_js_valid;
  wire [1:0] out_js_slot;
  wire [`ATK_CB_W-1:0] out_cnt;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_flat
      assign dec_bkt_flat[g*BKT_W+:BKT_W] = dec_bkt[g];
      assign dec_row_flat[g*ROW_W+:ROW_W] = dec_row[g];
      assign dec_fwd_flat[g] = dec_fwd[g];
      assign wr_bkt[g] = wr_bkt_flat[g*BKT_W+:BKT_W];
      assign wr_row[g] = wr_row_flat[g*ROW_W+:ROW_W];
    end
    for (g = 0; g < ALL; g = g + 1) begin : g_delay
      assign dec_delay_flat[g*TQ_W+:TQ_W] = dec_delay[g];
    end
    for (g = 0; g < STASH; g = g + 1) begin : g_stash
      assign stash_entry[g] = stash_entry_flat[g*ENTRY_W+:ENTRY_W];
      assign stash_try[g]   = stash_try_flat[g*SLOT_W+:SLOT_W];
    end
    for (g = 0; g < 2 * STASH; g = g + 1) begin : g_home
      assign stash_home[g] = stash_home_flat[g*BKT_W+:BKT_W];
    end
    for (g = 0; g < STASH * SLOTS; g = g + 1) begin : g_alt
      assign stash_alt[g] = stash_alt_flat[g*BKT_W+:BKT_W];
    end
  endgenerate

  atk_join_decide #(
      .NUM_BUCKETS(NUM_BUCKETS),
      .NUM_WAYS   (NUM_WAYS)
  ) u_decide (
      .clk             (clk),
      .rst             (rst),
      .dec_valid       (dec_valid),
      .dec_kind        (dec_kind),
      .dec_op          (dec_op),
      .dec_aux         (dec_aux),
      .dec_bkt_flat    (dec_bkt_flat),
      .dec_row_flat    (dec_row_flat),
      .dec_members     (dec_members),
      .dec_fwd_flat    (dec_fwd_flat),
      .dec_eq          (dec_eq),
      .dec_within      (dec_within),
      .dec_expired     (dec_expired),
      .dec_delay_flat  (dec_delay_flat),
      .dec_older       (dec_older),
      .dec_eq_b        (dec_eq_b),
      .dec_within_b    (dec_within_b),
      .dec_expired_b   (dec_expired_b),
      .dec_delay_b     (dec_delay_b),
      .dec_older_b0    (dec_older_b0),
      .dec_older_b1    (dec_older_b1),
      .wr_valid        (wr_valid),
      .wr_bkt_flat     (wr_bkt_flat),
      .wr_row_flat     (wr_row_flat),
      .stash_entry_flat(stash_entry_flat),
      .stash_home_flat (stash_home_flat),
      .stash_alt_flat  (stash_alt_flat),
      .stash_try_flat  (stash_try_flat),
      .busy_clear      (busy_clear),
      .revisit_next    (revisit_next),
      .out_valid       (out_valid),
      .out_ring        (out_ring),
      .out_kind        (out_kind),
      .out_shift       (out_shift),
      .out_complete    (out_complete),
      .out_inline      (out_inline),
      .out_entry       (out_entry),
      .out_feed2       (out_feed2),
      .out_delay       (out_delay),
      .out_negate      (out_negate),
      .out_js_valid    (out_js_valid),
      .out_js_slot     (out_js_slot),
      .out_cnt         (out_cnt)
  );

  // RELOCATION FLAGS
  always @(posedge clk) begin
    if (rst) begin
      stash_busy_reg <= {STASH{1'b0}};
      bubble_reg <= 1'b0;
      reloc_pointer_reg <= {STASH_W{1'b0}};
    end else begin
      stash_busy_reg <= (stash_busy_reg & ~(busy_clear & {STASH{dec_valid}})) |
          ({{(STASH - 1) {1'b0}}, take_reloc} << reloc_slot);
      bubble_reg <= take_reloc;
      if (take_reloc) reloc_pointer_reg <= reloc_slot + 1'b1;
    end
  end

  // SWEEPER
  always @(posedge clk) begin
    if (rst) begin
      sweep_timer_reg <= 16'd0;
      sweep_due_reg <= 1'b0;
      sweep_index_reg <= {BKT_W{1'b0}};
      revisit_reg <= 1'b0;
      revisit_index_reg <= {BKT_W{1'b0}};
    end else begin
      if (take_sweep) sweep_timer_reg <= 16'd0;
      else sweep_timer_reg <= sweep_timer_count;
      sweep_due_reg <= !take_sweep && (cfg_sweep_interval != 16'd0) &&
          (sweep_timer_count >= cfg_sweep_interval);

      if (take_sweep && !revisit_reg) begin
        sweep_index_reg <= (sweep_index_reg == LAST_BUCKET) ? {BKT_W{1'b0}} : sweep_index_reg + 1'b1;
      end
      if (revisit_next && dec_valid) begin
        revisit_reg <= 1'b1;
        revisit_index_reg <= dec_bkt[0];
      end else if (take_sweep) begin
        revisit_reg <= 1'b0;
      end
    end
  end

  // SWEEP RECORDS
  // The record of a sweep leaves through the queue when no credit is free,
  // and queued records go out in cycles without a lookup's record. The queue
  // cannot overflow because issue counts the sweeps between issue and the
  // decide output against it. That count and the queued records are kept in
  // one register, so issue reads a single bit of it.
  reg out_sweep_reg;  // the record at the decide output is a sweep's
  reg [SWEEP_CW-1:0] sweep_held_reg;  // sweeps in flight and queued records
  reg [CREDIT_W-1:0] credit_reg;
  // verilator lint_off UNUSEDSIGNAL
  wire [SWEEP_CW-1:0] queue_count;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire queue_valid;
  wire [255:0] queue_data;
  // verilator lint_off UNUSEDSIGNAL
  wire queue_ready;  // never low on a push, sweeps are held back instead
  // verilator lint_on UNUSEDSIGNAL
  wire credit_free = (credit_reg != {CREDIT_W{1'b0}});
  wire lookup_record = out_valid & ~out_sweep_reg;
  wire sweep_record = out_valid & out_sweep_reg;
  wire queue_pop = queue_valid & credit_free & ~lookup_record;
  wire sweep_direct = sweep_record & ~queue_valid & credit_free;
  wire queue_push = sweep_record & ~sweep_direct;
  wire credit_take = sweep_direct | queue_pop;

  assign sweep_room = (sweep_held_reg < SWEEP_LIMIT);

  always @(posedge clk) begin
    if (rst) begin
      out_sweep_reg <= 1'b0;
      sweep_held_reg <= {SWEEP_CW{1'b0}};
      credit_reg <= CREDIT_INIT;
    end else begin
      out_sweep_reg <= dec_valid && (dec_kind == OP_SWEEP);
      sweep_held_reg <= sweep_held_reg + {{(SWEEP_CW - 1) {1'b0}}, take_sweep} -
          {{(SWEEP_CW - 1) {1'b0}}, out_sweep_reg & ~queue_push} -
          {{(SWEEP_CW - 1) {1'b0}}, queue_pop};
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, m_rec_credit} -
          {{(CREDIT_W - 1) {1'b0}}, credit_take};
    end
  end

  // RECORDS AND SAMPLES
  reg [255:0] record;
  reg [ 31:0] delay32;

  always @* begin
    delay32 = out_negate ? (32'd0 - out_delay) : out_delay;
    record = 256'd0;
    record[`ATK_REC_KIND] = out_kind;
    record[`ATK_REC_FEED] = {3'd0, out_entry[E_FEED+:FEED_W]};
    record[`ATK_REC_DOMAIN] = {2'd0, out_entry[E_DOM+:DOM_W]};
    record[`ATK_REC_MASK] = {4'd0, out_entry[E_MASK+:MASK_W]};
    record[`ATK_REC_FP] = out_entry[E_FP+:FP_W];
    record[`ATK_REC_TQ_FIRST] = out_entry[E_TQ+:TQ_W];
    record[`ATK_REC_DELAY] = delay32;
    if (out_kind == `ATK_RK_MATCH) begin
      record[`ATK_REC_FEED2] = {3'd0, out_feed2};
      record[`ATK_RF_MATCH_SHIFT] = out_shift;
      record[`ATK_RF_MATCH_COMPLETE] = out_complete;
      if (out_shift) record[`ATK_REC_SHIFT] = delay32;
    end else begin
      record[`ATK_RF_AGED_INLINE] = out_inline;
    end
  end

  atk_fifo #(
      .WIDTH(256),
      .DEPTH(SWEEP_QUEUE)
  ) u_sweep_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data (record),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      m_rec_valid <= 1'b0;
      m_rec_wait <= 1'b0;
      cnt_bank <= {`ATK_CB_W{1'b0}};
    end else begin
      m_rec_valid <= lookup_record | credit_take;
      m_rec_wait <= credit_take;
      cnt_bank <= out_cnt;
      cnt_bank[`ATK_CB_STATS_HOLD] <= s_jop_valid & init_done_reg & ~js_room;
    end
    m_rec_ring <= queue_pop ? `ATK_RING_AGED : out_ring;
    m_rec_data <= queue_pop ? queue_data : record;
  end

  // verilator lint_off UNUSEDSIGNAL
  wire js_fifo_ready;  // never low on a push, lookups are held back instead
  // verilator lint_on UNUSEDSIGNAL
  wire [`ATK_JS_W-1:0] js_sample = {delay32, out_js_slot, out_entry[E_DOM+:DOM_W]};

  atk_fifo #(
      .WIDTH(`ATK_JS_W),
      .DEPTH(JS_DEPTH)
  ) u_samples (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_js_valid),
      .s_ready(js_fifo_ready),
      .s_data (js_sample),
      .m_valid(m_js_valid),
      .m_ready(m_js_ready),
      .m_data (m_js_data),
      .count  (js_count)
  );

endmodule
