// Unit testbench of the join bank against a one-operation-at-a-time model.
`timescale 1ns / 1ps
`include "atk_defs.vh"

// BANK CASE
// One bank with its own reset, traffic and reference model. CASE_ID 0 runs
// the directed cases and random traffic on a few buckets; CASE_ID 1 runs the
// occupancy case at the large build's size.
module tb_bank_case #(
    parameter int NUM_BUCKETS = 4,
    parameter int NUM_WAYS = 2,
    parameter int NUM_DOMAINS = 2,
    parameter int CASE_ID = 0
) (
    input  logic        clk,
    input  logic        top_rst,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int JOP_W = `ATK_JOP_W;
  localparam int DT_W = `ATK_DT_W;
  localparam int CAPACITY = 2 * NUM_BUCKETS * NUM_WAYS;

  // RANDOM SOURCE
  int unsigned rng;

  function automatic int unsigned next_random();
    if (rng == 0) rng = 32'h1;
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return next_random() % range;
  endfunction

  // DEVICE
  logic                        case_rst;
  logic                        rst;
  logic                        s_jop_valid;
  logic                        s_jop_ready;
  logic [           JOP_W-1:0] s_jop_data;
  logic [NUM_DOMAINS*DT_W-1:0] cfg_domain;
  logic [                15:0] cfg_sweep_interval;
  logic [                31:0] cfg_aging_guard;
  logic [                63:0] now_ts;
  logic                        m_rec_valid;
  logic [                 1:0] m_rec_ring;
  logic [               255:0] m_rec_data;
  logic                        m_rec_wait;
  logic                        m_rec_credit;
  logic                        m_js_valid;
  logic                        m_js_ready;
  logic [       `ATK_JS_W-1:0] m_js_data;
  logic                        init_done;
  logic [       `ATK_CB_W-1:0] cnt_bank;

  assign rst = top_rst | case_rst;

  atk_join_bank #(
      .BANK       (CASE_ID),
      .NUM_BUCKETS(NUM_BUCKETS),
      .NUM_WAYS   (NUM_WAYS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .s_jop_valid       (s_jop_valid),
      .s_jop_ready       (s_jop_ready),
      .s_jop_data        (s_jop_data),
      .cfg_domain        (cfg_domain),
      .cfg_sweep_interval(cfg_sweep_interval),
      .cfg_aging_guard   (cfg_aging_guard),
      .now_ts            (now_ts),
      .m_rec_valid       (m_rec_valid),
      .m_rec_ring        (m_rec_ring),
      .m_rec_data        (m_rec_data),
      .m_rec_wait        (m_rec_wait),
      .m_rec_credit      (m_rec_credit),
      .m_js_valid        (m_js_valid),
      .m_js_ready        (m_js_ready),
      .m_js_data         (m_js_data),
      .init_done         (init_done),
      .cnt_bank          (cnt_bank)
  );

  // CONFIGURATION
  int unsigned dom_window  [NUM_DOMAINS];
  bit   [ 3:0] dom_members [NUM_DOMAINS];

  task automatic set_domain(int d, int unsigned window, bit [3:0] members);
    logic [DT_W-1:0] entry;
    dom_window[d] = window;
    dom_members[d] = members;
    entry = '0;
    entry[`ATK_DT_ENABLE] = 1'b1;
    entry[`ATK_DT_MEMBERS] = members;
    entry[`ATK_DT_WINDOW] = window[30:0];
    entry[`ATK_DT_SEED] = 64'h0123_4567_89AB_CDEF ^ 64'(d);
    cfg_domain[d*DT_W+:DT_W] = entry;
  endtask

  // BLOCK TIME
  // The tq field advances one unit a cycle; the bits around it hold junk so
  // that only the tq bits can matter.
  logic [39:0] now_tq;
  logic [39:0] now_step;
  logic        now_load;
  logic [39:0] now_value;
  assign now_ts = {10'h2A5, now_tq, 14'h1B3C};

  always @(posedge clk) now_tq <= now_load ? now_value : now_tq + now_step;

  task automatic set_now(bit [39:0] value);
    now_value <= value;
    now_load <= 1'b1;
    @(posedge clk);
    now_load <= 1'b0;
  endtask

  // REFERENCE MODEL
  bit          mv    [2][NUM_BUCKETS][NUM_WAYS];
  bit   [47:0] mfp   [2][NUM_BUCKETS][NUM_WAYS];
  bit   [ 5:0] mdom  [2][NUM_BUCKETS][NUM_WAYS];
  bit   [39:0] mtq   [2][NUM_BUCKETS][NUM_WAYS];
  bit   [ 4:0] mfeed [2][NUM_BUCKETS][NUM_WAYS];
  bit   [ 3:0] mmask [2][NUM_BUCKETS][NUM_WAYS];
  bit   [ 1:0] mslot [2][NUM_BUCKETS][NUM_WAYS];
  longint      morder[2][NUM_BUCKETS][NUM_WAYS];
  int          malt  [2][NUM_BUCKETS][NUM_WAYS];

  // stash, searched after the rows
  localparam int SLOTS = 2 * NUM_WAYS;
  localparam int STASH = SLOTS;
  bit          sv    [STASH];
  bit   [47:0] sfp   [STASH];
  bit   [ 5:0] sdom  [STASH];
  bit   [39:0] stq   [STASH];
  bit   [ 4:0] sfeed [STASH];
  bit   [ 3:0] smask [STASH];
  bit   [ 1:0] sslot [STASH];
  int          shome [STASH][2];
  int          salts [STASH][SLOTS];
  int          stry  [STASH];
  longint      stashed;
  longint      relocated;
  longint      order_counter;
  int          live;

  typedef enum int {
    R_NONE,
    R_MATCH,
    R_COMPLETE,
    R_DUP,
    R_INSERT,
    R_AGED_INSERT,
    R_EVICT_INSERT,
    R_STASH
  } result_e;
  result_e last_result;  // last lookup

  typedef struct {
    bit [1:0]   ring;
    bit [255:0] data;
    longint     cycle;  // when the model produced it
  } rec_t;
  longint cycle_count = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;
  rec_t exp_rec[$];
  rec_t exp_sweep[$];  // sweep records, which may wait behind later lookup records
  bit [`ATK_JS_W-1:0] exp_js[$];
  longint model_count[`ATK_CB_W];
  longint dut_count[`ATK_CB_W];
  longint evictions;
  longint inserts;
  longint late_misses;  // a member copy found no entry

  function automatic void model_clear();
    for (int t = 0; t < 2; t++)
    for (int b = 0; b < NUM_BUCKETS; b++)
    for (int w = 0; w < NUM_WAYS; w++) mv[t][b][w] = 0;
    for (int i = 0; i < STASH; i++) sv[i] = 0;
    live = 0;
    exp_rec.delete();
    exp_sweep.delete();
    exp_js.delete();
  endfunction

  function automatic bit [255:0] entry_record(bit [7:0] kind, int t, int b, int w, bit [31:0] age,
                                              bit inline_flag);
    bit [255:0] r = '0;
    r[`ATK_REC_KIND] = kind;
    r[`ATK_REC_FEED] = 8'(mfeed[t][b][w]);
    r[`ATK_REC_DOMAIN] = 8'(mdom[t][b][w]);
    r[`ATK_REC_MASK] = 8'(mmask[t][b][w]);
    r[`ATK_REC_FP] = mfp[t][b][w];
    r[`ATK_REC_TQ_FIRST] = mtq[t][b][w];
    r[`ATK_REC_DELAY] = age;
    r[`ATK_RF_AGED_INLINE] = inline_flag;
    return r;
  endfunction

  function automatic void push_rec(bit [1:0] ring, bit [255:0] data, bit sweep = 1'b0);
    rec_t r;
    r.ring = ring;
    r.data = data;
    r.cycle = cycle_count;
    if (sweep) exp_sweep.push_back(r);
    else exp_rec.push_back(r);
  endfunction

  function automatic longint signed40(bit [39:0] v);
    return v[39] ? longint'(v) - (longint'(1) << 40) : longint'(v);
  endfunction

  function automatic void place(int t, int b, int w, bit [JOP_W-1:0] op);
    malt[t][b][w] = (t == 0) ? int'(op[`ATK_JOP_BKT1]) % NUM_BUCKETS : int'(op[`ATK_JOP_BKT0]) % NUM_BUCKETS;
    mv[t][b][w] = 1;
    mfp[t][b][w] = op[`ATK_JOP_FP];
    mdom[t][b][w] = op[`ATK_JOP_DOMAIN];
    mtq[t][b][w] = op[`ATK_JOP_TQ];
    mfeed[t][b][w] = op[`ATK_JOP_FEED];
    mmask[t][b][w] = 4'b0001 << op[`ATK_JOP_SLOT];
    mslot[t][b][w] = op[`ATK_JOP_SLOT];
    order_counter++;
    morder[t][b][w] = order_counter;
  endfunction

  // Slot n of an operation's view: the ways of its table 0 row, of its
  // table 1 row, then the stash.
  typedef struct {
    bit        valid;
    bit [47:0] fp;
    bit [5:0]  dom;
    bit [39:0] tq;
    bit [4:0]  feed;
    bit [3:0]  mask;
    bit [1:0]  slot;
  } entry_t;

  function automatic entry_t get_slot(int n, int bkt[2]);
    entry_t e;
    if (n < SLOTS) begin
      int t = n / NUM_WAYS, w = n % NUM_WAYS, b = bkt[n / NUM_WAYS];
      e.valid = mv[t][b][w];
      e.fp = mfp[t][b][w];
      e.dom = mdom[t][b][w];
      e.tq = mtq[t][b][w];
      e.feed = mfeed[t][b][w];
      e.mask = mmask[t][b][w];
      e.slot = mslot[t][b][w];
    end else begin
      int i = n - SLOTS;
      e.valid = sv[i];
      e.fp = sfp[i];
      e.dom = sdom[i];
      e.tq = stq[i];
      e.feed = sfeed[i];
      e.mask = smask[i];
      e.slot = sslot[i];
    end
    return e;
  endfunction

  function automatic void set_slot(int n, int bkt[2], entry_t e);
    if (n < SLOTS) begin
      int t = n / NUM_WAYS, w = n % NUM_WAYS, b = bkt[n / NUM_WAYS];
      mv[t][b][w] = e.valid;
      mfp[t][b][w] = e.fp;
      mdom[t][b][w] = e.dom;
      mtq[t][b][w] = e.tq;
      mfeed[t][b][w] = e.feed;
      mmask[t][b][w] = e.mask;
      mslot[t][b][w] = e.slot;
    end else begin
      int i = n - SLOTS;
      sv[i] = e.valid;
      sfp[i] = e.fp;
      sdom[i] = e.dom;
      stq[i] = e.tq;
      sfeed[i] = e.feed;
      smask[i] = e.mask;
      sslot[i] = e.slot;
    end
  endfunction

  function automatic bit [255:0] slot_record(bit [7:0] kind, entry_t e, bit [31:0] age,
                                             bit inline_flag);
    bit [255:0] r = '0;
    r[`ATK_REC_KIND] = kind;
    r[`ATK_REC_FEED] = 8'(e.feed);
    r[`ATK_REC_DOMAIN] = 8'(e.dom);
    r[`ATK_REC_MASK] = 8'(e.mask);
    r[`ATK_REC_FP] = e.fp;
    r[`ATK_REC_TQ_FIRST] = e.tq;
    r[`ATK_REC_DELAY] = age;
    r[`ATK_RF_AGED_INLINE] = inline_flag;
    return r;
  endfunction

  function automatic entry_t op_entry(bit [JOP_W-1:0] op);
    entry_t e;
    e.valid = 1;
    e.fp = op[`ATK_JOP_FP];
    e.dom = op[`ATK_JOP_DOMAIN];
    e.tq = op[`ATK_JOP_TQ];
    e.feed = op[`ATK_JOP_FEED];
    e.mask = 4'b0001 << op[`ATK_JOP_SLOT];
    e.slot = op[`ATK_JOP_SLOT];
    return e;
  endfunction

  function automatic void model_lookup(bit [JOP_W-1:0] op);
    bit [47:0] fp = op[`ATK_JOP_FP];
    bit [5:0] dom = op[`ATK_JOP_DOMAIN];
    bit [1:0] slot = op[`ATK_JOP_SLOT];
    bit [39:0] tq = op[`ATK_JOP_TQ];
    bit [4:0] feed = op[`ATK_JOP_FEED];
    bit [3:0] slot_bit = 4'b0001 << slot;
    int bkt[2];
    int hit = -1;
    int unsigned win = dom_window[int'(dom) % NUM_DOMAINS];
    bit [3:0] members = dom_members[int'(dom) % NUM_DOMAINS];
    entry_t e;
    bkt[0] = int'(op[`ATK_JOP_BKT0]) % NUM_BUCKETS;
    bkt[1] = int'(op[`ATK_JOP_BKT1]) % NUM_BUCKETS;
    model_count[`ATK_CB_OPS]++;

    for (int n = 0; n < SLOTS + STASH && hit < 0; n++) begin
      e = get_slot(n, bkt);
      if (e.valid && e.fp == fp && e.dom == dom) hit = n;
    end

    if (hit >= 0) begin
      longint d;
      e = get_slot(hit, bkt);
      d = signed40(tq - e.tq);
      if (d <= longint'(win) && d >= -longint'(win)) begin
        bit [255:0] r = '0;
        bit [1:0] late_slot;
        if ((e.mask & slot_bit) != 0) begin
          model_count[`ATK_CB_DUPLICATES]++;
          last_result = R_DUP;
          return;
        end
        model_count[`ATK_CB_MATCHES]++;
        e.mask |= slot_bit;
        r[`ATK_REC_KIND] = `ATK_RK_MATCH;
        r[`ATK_REC_DOMAIN] = 8'(dom);
        r[`ATK_REC_FP] = fp;
        if (d < 0) begin
          r[`ATK_RF_MATCH_SHIFT] = 1'b1;
          r[`ATK_REC_FEED] = 8'(feed);
          r[`ATK_REC_FEED2] = 8'(e.feed);
          r[`ATK_REC_TQ_FIRST] = tq;
          r[`ATK_REC_DELAY] = 32'(-d);
          r[`ATK_REC_SHIFT] = 32'(-d);
          late_slot = e.slot;
          e.tq = tq;
          e.feed = feed;
          e.slot = slot;
        end else begin
          r[`ATK_REC_FEED] = 8'(e.feed);
          r[`ATK_REC_FEED2] = 8'(feed);
          r[`ATK_REC_TQ_FIRST] = e.tq;
          r[`ATK_REC_DELAY] = 32'(d);
          late_slot = slot;
        end
        r[`ATK_REC_MASK] = 8'(e.mask);
        last_result = R_MATCH;
        if ((e.mask & members) == members) begin
          r[`ATK_RF_MATCH_COMPLETE] = 1'b1;
          model_count[`ATK_CB_COMPLETIONS]++;
          e.valid = 0;
          live--;
          last_result = R_COMPLETE;
        end
        set_slot(hit, bkt, e);
        push_rec(`ATK_RING_MATCH, r);
        exp_js.push_back({r[`ATK_REC_DELAY], late_slot, dom});
        return;
      end
      // outside the window
      model_count[`ATK_CB_AGED]++;
      model_count[`ATK_CB_INSERTS]++;
      inserts++;
      push_rec(`ATK_RING_AGED, slot_record(`ATK_RK_UNMATCHED, e, 32'(d), 1'b1));
      if (hit < SLOTS) place(hit / NUM_WAYS, bkt[hit / NUM_WAYS], hit % NUM_WAYS, op);
      else set_slot(hit, bkt, op_entry(op));
      last_result = R_AGED_INSERT;
      return;
    end

    // miss
    model_count[`ATK_CB_INSERTS]++;
    inserts++;
    if (slot != 0) late_misses++;
    begin
      int n[2];
      int free_w[2];
      int free_s = -1;
      for (int t = 0; t < 2; t++) begin
        n[t] = 0;
        free_w[t] = -1;
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          if (mv[t][bkt[t]][w]) n[t]++;
          else free_w[t] = w;
        end
      end
      for (int i = STASH - 1; i >= 0; i--) if (!sv[i]) free_s = i;
      last_result = R_INSERT;
      if (n[0] < NUM_WAYS && n[0] <= n[1]) begin
        place(0, bkt[0], free_w[0], op);
        live++;
      end else if (n[1] < NUM_WAYS) begin
        place(1, bkt[1], free_w[1], op);
        live++;
      end else if (free_s >= 0) begin
        set_slot(SLOTS + free_s, bkt, op_entry(op));
        shome[free_s][0] = bkt[0];
        shome[free_s][1] = bkt[1];
        for (int j = 0; j < SLOTS; j++) salts[free_s][j] = malt[j / NUM_WAYS][bkt[j / NUM_WAYS]][j % NUM_WAYS];
        stry[free_s] = 0;
        stashed++;
        live++;
        last_result = R_STASH;
      end else begin
        int oldest[2];
        int vt;
        for (int t = 0; t < 2; t++) begin
          oldest[t] = 0;
          for (int w = 1; w < NUM_WAYS; w++)
          if (morder[t][bkt[t]][w] < morder[t][bkt[t]][oldest[t]]) oldest[t] = w;
        end
        vt = (signed40(mtq[0][bkt[0]][oldest[0]] - mtq[1][bkt[1]][oldest[1]]) <= 0) ? 0 : 1;
        push_rec(`ATK_RING_OVERFLOW, entry_record(`ATK_RK_EVICTED, vt, bkt[vt], oldest[vt],
                                                  32'(tq - mtq[vt][bkt[vt]][oldest[vt]]), 1'b0));
        model_count[`ATK_CB_EVICTED]++;
        evictions++;
        place(vt, bkt[vt], oldest[vt], op);
        last_result = R_EVICT_INSERT;
      end
    end
  endfunction

  // Returns whether a second entry of the visit was past its limit too.
  function automatic bit model_sweep(int b, bit [39:0] now);
    int bkt[2];
    bit found = 0;
    bkt[0] = b;
    bkt[1] = b;
    for (int n = 0; n < SLOTS + STASH; n++) begin
      entry_t e = get_slot(n, bkt);
      if (e.valid) begin
        bit [39:0] age = now - e.tq;
        longint limit = longint'(dom_window[int'(e.dom) % NUM_DOMAINS]) + longint'(cfg_aging_guard);
        if (!age[39] && longint'(age) > limit) begin
          if (found) return 1;
          push_rec(`ATK_RING_AGED, slot_record(`ATK_RK_UNMATCHED, e, age[31:0], 1'b0), 1'b1);
          model_count[`ATK_CB_AGED]++;
          e.valid = 0;
          set_slot(n, bkt, e);
          live--;
          found = 1;
        end
      end
    end
    return 0;
  endfunction

  // A relocation reads the stash entry's own row in one table and, in the
  // other, the bucket that way j of that row could move to.
  function automatic void model_reloc(int i, int j, int read_bkt[2]);
    int t = j / NUM_WAYS;
    int w = j % NUM_WAYS;
    int u = 1 - t;
    int free_p = -1;
    int free_a = -1;
    if (!sv[i] || shome[i][t] != read_bkt[t] || salts[i][j] != read_bkt[u]) return;
    for (int x = NUM_WAYS - 1; x >= 0; x--) begin
      if (!mv[t][read_bkt[t]][x]) free_p = x;
      if (!mv[u][read_bkt[u]][x]) free_a = x;
    end
    if (free_p >= 0 || (malt[t][read_bkt[t]][w] == read_bkt[u] && free_a >= 0)) begin
      int p = (free_p >= 0) ? free_p : w;
      int pb = read_bkt[t];
      if (free_p < 0) begin
        // move way w to the other table
        int ab = read_bkt[u];
        mv[u][ab][free_a] = 1;
        mfp[u][ab][free_a] = mfp[t][pb][w];
        mdom[u][ab][free_a] = mdom[t][pb][w];
        mtq[u][ab][free_a] = mtq[t][pb][w];
        mfeed[u][ab][free_a] = mfeed[t][pb][w];
        mmask[u][ab][free_a] = mmask[t][pb][w];
        mslot[u][ab][free_a] = mslot[t][pb][w];
        malt[u][ab][free_a] = pb;
        order_counter++;
        morder[u][ab][free_a] = order_counter;
      end
      mv[t][pb][p] = 1;
      mfp[t][pb][p] = sfp[i];
      mdom[t][pb][p] = sdom[i];
      mtq[t][pb][p] = stq[i];
      mfeed[t][pb][p] = sfeed[i];
      mmask[t][pb][p] = smask[i];
      mslot[t][pb][p] = sslot[i];
      malt[t][pb][p] = shome[i][u];
      order_counter++;
      morder[t][pb][p] = order_counter;
      sv[i] = 0;
      relocated++;
    end else begin
      stry[i] = (j + 1) % SLOTS;
      salts[i][j] = malt[t][read_bkt[t]][w];
    end
  endfunction

  // DRIVER
  bit [JOP_W-1:0] send_queue[$];
  int unsigned gap_percent;
  int unsigned js_ready_percent;

  always @(posedge clk) begin
    if (rst) begin
      s_jop_valid <= 1'b0;
    end else if (!s_jop_valid || s_jop_ready) begin
      if (send_queue.size() != 0 && pick(100) >= gap_percent) begin
        s_jop_data <= send_queue.pop_front();
        s_jop_valid <= 1'b1;
      end else begin
        s_jop_valid <= 1'b0;
      end
    end
    m_js_ready <= (pick(100) < js_ready_percent);
  end

  // RECORD PATH
  // Stands in for the writer's FIFO entries kept for sweep records. Each
  // record sent with m_rec_wait holds an entry until its credit returns a few
  // cycles later, or until the path is released when it is held. A record
  // that finds every entry taken would be dropped by the writer.
  localparam int CREDITS = 2;
  int credit_held;
  bit path_held;
  int unsigned credit_delay_max;
  longint credit_due[$];
  int sweep_records_seen;

  always @(posedge clk) begin
    if (rst) begin
      credit_held = 0;
      credit_due.delete();
      m_rec_credit <= 1'b0;
    end else begin
      m_rec_credit <= 1'b0;
      if (credit_due.size() != 0 && credit_due[0] <= cycle_count && !path_held) begin
        void'(credit_due.pop_front());
        credit_held--;
        m_rec_credit <= 1'b1;
      end
      if (m_rec_valid && m_rec_wait) begin
        sweep_records_seen++;
        if (credit_held >= CREDITS) begin
          fail($sformatf("sweep record %h sent with all %0d entries taken, it would be dropped",
                         m_rec_data[`ATK_REC_FP], CREDITS));
        end else begin
          credit_held++;
          credit_due.push_back(cycle_count + 2 + longint'(pick(credit_delay_max + 1)));
        end
      end
    end
  end

  // MONITOR
  // The bank chooses the cycles of its sweeps, so the model takes every
  // sweep from the issue point. The bucket of each visit comes from the
  // model: indices in turn from zero after reset, and the same index again
  // when the visit four cycles earlier, now in the decide stage, left a
  // second aged entry.
  localparam int SWEEP_TO_DECIDE = 4;
  int shown;
  bit idle_count;
  int idle_cycles;
  int idle_sweeps;
  int sweep_index;
  bit sweep_revisit;
  int sweep_revisit_bucket;
  int revisit_bucket[$];
  longint revisit_cycle[$];

  task automatic fail(string text);
    errors++;
    if (shown < 20) $display("ERROR: bank case %0d: %s", CASE_ID, text);
    shown++;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      sweep_index = 0;
      sweep_revisit = 0;
      revisit_bucket.delete();
      revisit_cycle.delete();
    end else begin
      if (s_jop_valid && s_jop_ready) model_lookup(s_jop_data);
      if (u_dut.take_sweep) begin
        int bucket;
        bucket = sweep_revisit ? sweep_revisit_bucket : sweep_index;
        if (int'(u_dut.sweep_bucket) != bucket)
          fail($sformatf("sweep of bucket %0d, model bucket %0d", u_dut.sweep_bucket, bucket));
        if (model_sweep(bucket, now_tq)) begin
          revisit_bucket.push_back(bucket);
          revisit_cycle.push_back(cycle_count + SWEEP_TO_DECIDE);
        end
        if (!sweep_revisit) sweep_index = (sweep_index + 1) % NUM_BUCKETS;
      end
      if (revisit_cycle.size() != 0 && revisit_cycle[0] == cycle_count) begin
        sweep_revisit = 1;
        sweep_revisit_bucket = revisit_bucket.pop_front();
        void'(revisit_cycle.pop_front());
      end else if (u_dut.take_sweep) begin
        sweep_revisit = 0;
      end
      if (idle_count) begin
        idle_cycles++;
        if (u_dut.take_sweep) idle_sweeps++;
      end
      if (u_dut.take_reloc) begin
        int read_bkt[2];
        read_bkt[0] = int'(u_dut.issue_bkt[0]);
        read_bkt[1] = int'(u_dut.issue_bkt[1]);
        model_reloc(int'(u_dut.reloc_slot), int'(u_dut.reloc_try), read_bkt);
      end

      if (m_rec_valid && !m_rec_wait) begin
        if (exp_rec.size() == 0) begin
          fail($sformatf("unexpected record ring %0d %h", m_rec_ring, m_rec_data));
        end else begin
          rec_t e;
          e = exp_rec.pop_front();
          if (e.ring != m_rec_ring || e.data != m_rec_data)
            fail($sformatf("record ring %0d %h, model ring %0d %h", m_rec_ring, m_rec_data,
                           e.ring, e.data));
        end
      end
      if (m_rec_valid && m_rec_wait) begin
        if (exp_sweep.size() == 0) begin
          fail($sformatf("unexpected sweep record ring %0d %h", m_rec_ring, m_rec_data));
        end else begin
          rec_t e;
          e = exp_sweep.pop_front();
          if (e.ring != m_rec_ring || e.data != m_rec_data)
            fail($sformatf("sweep record ring %0d %h, model ring %0d %h", m_rec_ring, m_rec_data,
                           e.ring, e.data));
        end
      end
      if (m_js_valid && m_js_ready) begin
        if (exp_js.size() == 0) fail($sformatf("unexpected sample %h", m_js_data));
        else begin
          bit [`ATK_JS_W-1:0] e;
          e = exp_js.pop_front();
          if (e != m_js_data) fail($sformatf("sample %h, model %h", m_js_data, e));
        end
      end
      for (int c = 0; c < `ATK_CB_W; c++) if (cnt_bank[c]) dut_count[c]++;
    end
  end

  // SCENARIO HELPERS
  function automatic bit [JOP_W-1:0] make_op(bit [47:0] fp, int dom, int slot, bit [39:0] tq,
                                              int feed, int b0, int b1);
    bit [JOP_W-1:0] op = '0;
    op[`ATK_JOP_FP] = fp;
    op[`ATK_JOP_DOMAIN] = 6'(dom);
    op[`ATK_JOP_SLOT] = 2'(slot);
    op[`ATK_JOP_TQ] = tq;
    op[`ATK_JOP_FEED] = 5'(feed);
    op[`ATK_JOP_BKT0] = 11'(b0);
    op[`ATK_JOP_BKT1] = 11'(b1);
    op[`ATK_JOP_BANK] = 3'(CASE_ID);
    return op;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    while (send_queue.size() != 0 || s_jop_valid) @(posedge clk);
    wait_cycles(12);
    while (exp_js.size() != 0 && m_js_valid) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic send_now(bit [JOP_W-1:0] op);
    send_queue.push_back(op);
    drain();
  endtask

  task automatic expect_result(result_e want, string what);
    if (last_result != want) fail($sformatf("%s: model gave %s, case wants %s", what,
                                            last_result.name(), want.name()));
  endtask

  task automatic reset_bank();
    case_rst <= 1'b1;
    wait_cycles(3);
    case_rst <= 1'b0;
    @(posedge clk);
    model_clear();
    // operations in flight at the reset leave no trace, so the counts restart here
    for (int c = 0; c < `ATK_CB_W; c++) model_count[c] = dut_count[c];
    while (!init_done) @(posedge clk);
  endtask

  task automatic check_quiet(string what);
    drain();
    // records of sweeps issued during the drain are still on their way
    wait_cycles(12);
    if (exp_rec.size() != 0 && exp_rec[0].cycle < cycle_count - 12) begin
      fail($sformatf("%s: %0d records missing, first ring %0d %h", what, exp_rec.size(),
                     exp_rec[0].ring, exp_rec[0].data));
      exp_rec.delete();
    end
    // a sweep record may wait for the record path behind lookup records
    if (exp_sweep.size() != 0 && exp_sweep[0].cycle < cycle_count - 100) begin
      fail($sformatf("%s: %0d sweep records missing, first %h", what, exp_sweep.size(),
                     exp_sweep[0].data));
      exp_sweep.delete();
    end
    if (exp_js.size() != 0) fail($sformatf("%s: %0d samples missing", what, exp_js.size()));
  endtask

  // Moves time far ahead so that the sweeper ages every entry, then checks
  // that each one came out once and the model is empty.
  task automatic flush_all(string what);
    int guard_cycles = 0;
    drain();
    set_now(now_tq + 40'h2_0000_0000);
    wait_cycles(2);
    while (live != 0 && guard_cycles < 40 * CAPACITY + 1000) begin
      @(posedge clk);
      guard_cycles++;
    end
    wait_cycles(12);
    if (live != 0) fail($sformatf("%s: %0d entries never aged", what, live));
    check_quiet(what);
  endtask

  // An empty bank has no relocation to issue, so every cycle without a lookup
  // must be a sweeper slot, whether or not the guaranteed slot is enabled.
  task automatic check_idle_sweeps(string what);
    drain();
    wait_cycles(8);
    idle_cycles = 0;
    idle_sweeps = 0;
    idle_count  = 1'b1;
    wait_cycles(8 * NUM_BUCKETS);
    idle_count = 1'b0;
    if (live != 0) fail($sformatf("%s: %0d entries live in an idle bank", what, live));
    if (idle_cycles == 0) fail($sformatf("%s: no idle cycle counted", what));
    if (idle_sweeps != idle_cycles)
      fail($sformatf("%s: %0d sweeps in %0d idle cycles of an empty bank", what, idle_sweeps,
                     idle_cycles));
  endtask

  // IDLE SWEEPS
  // With the guaranteed slot off, only idle cycles sweep, and they must still
  // age every entry.
  task automatic idle_sweep_case(int num_keys);
    cfg_sweep_interval = 16'd0;
    check_idle_sweeps("idle bank, no guaranteed slot");
    for (int k = 0; k < num_keys; k++) begin
      send_queue.push_back(make_op(48'h5100 + 48'(k), 1, 0, now_tq, 3, k % NUM_BUCKETS,
                                   (k + 1) % NUM_BUCKETS));
    end
    flush_all("aging with no guaranteed slot");
    check_idle_sweeps("idle bank after aging, no guaranteed slot");
    cfg_sweep_interval = 16'd8;
  endtask

  // DIRECTED CASES
  // HELD RECORD PATH
  // Entries that never meet their second copy fall due while the record path
  // gives back no credit. The bank may send only the records it has credits
  // for, its sweeper must stop rather than age entries whose records have no
  // place, and lookups must still be taken. Once the path is released, every
  // entry must come out aged in the model's turn, none lost and none skipped.
  task automatic held_sweep_case(int num_keys);
    int seen;
    int late_sweeps;
    int waited;
    drain();
    for (int k = 0; k < num_keys; k++) begin
      send_queue.push_back(make_op(48'h7700 + 48'(k), 1, 0, now_tq, 3, k % NUM_BUCKETS,
                                   (k + 1) % NUM_BUCKETS));
    end
    drain();
    if (live != num_keys) fail($sformatf("held path: %0d entries live, expected %0d", live, num_keys));
    wait_cycles(4 * CREDITS + 40);  // credits of earlier records come back
    path_held = 1'b1;
    seen = sweep_records_seen;
    set_now(now_tq + 40'h1_0000);
    wait_cycles(150);
    if (live == 0) fail("held path: the sweeper aged every entry with its record path held");
    late_sweeps = 0;
    for (int c = 0; c < 50; c++) begin
      @(posedge clk);
      if (u_dut.take_sweep) late_sweeps++;
    end
    if (late_sweeps != 0) fail($sformatf("held path: %0d sweeps with the queue full", late_sweeps));
    if (sweep_records_seen - seen > CREDITS)
      fail($sformatf("held path: %0d sweep records sent without credit", sweep_records_seen - seen));

    // lookups go in while the sweeper waits
    gap_percent = 0;
    for (int k = 0; k < 6; k++) begin
      send_queue.push_back(make_op(48'h7800 + 48'(k), 0, 0, now_tq, 2, k % NUM_BUCKETS,
                                   (k + 2) % NUM_BUCKETS));
    end
    waited = 0;
    while ((send_queue.size() != 0 || s_jop_valid) && waited < 60) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 60) fail("held path: lookups stalled behind the waiting sweeper");
    wait_cycles(100);
    if (sweep_records_seen - seen > CREDITS)
      fail($sformatf("held path: %0d sweep records sent without credit", sweep_records_seen - seen));

    path_held = 1'b0;
    flush_all("held record path");
    if (exp_sweep.size() != 0) fail($sformatf("held path: %0d sweep records never sent",
                                              exp_sweep.size()));
    gap_percent = 30;
  endtask

  task automatic directed_cases();
    bit [39:0] t0;
    // window boundary: domain 1 window 8 inclusive
    t0 = now_tq;
    send_now(make_op(48'hA1, 1, 0, t0, 3, 1, 2));
    expect_result(R_INSERT, "boundary first copy");
    send_now(make_op(48'hA1, 1, 1, t0 + 8, 4, 1, 2));
    expect_result(R_COMPLETE, "copy exactly one window late");
    send_now(make_op(48'hA2, 1, 0, t0, 3, 1, 2));
    send_now(make_op(48'hA2, 1, 1, t0 + 9, 4, 1, 2));
    expect_result(R_AGED_INSERT, "copy one past the window");
    send_now(make_op(48'hA3, 1, 1, t0 + 8, 4, 2, 1));
    send_now(make_op(48'hA3, 1, 0, t0, 3, 2, 1));
    expect_result(R_COMPLETE, "earlier copy exactly one window early");

    // duplicate
    send_now(make_op(48'hA4, 1, 0, t0, 3, 0, 0));
    send_now(make_op(48'hA4, 1, 0, t0 + 1, 5, 0, 0));
    expect_result(R_DUP, "second copy of one slot");

    // timestamp wrap: first copy just below 2^40, second just above
    send_now(make_op(48'hB1, 1, 0, 40'hFF_FFFF_FFFD, 3, 3, 3));
    send_now(make_op(48'hB1, 1, 1, 40'h00_0000_0004, 4, 3, 3));
    expect_result(R_COMPLETE, "match across the wrap");

    // R11: three members, the leading copy arrives last
    t0 = now_tq;
    begin
      bit [255:0] r;
      send_now(make_op(48'hC1, 0, 1, t0 + 12, 7, 1, 1));
      send_now(make_op(48'hC1, 0, 2, t0 + 17, 9, 1, 1));
      expect_result(R_MATCH, "third member behind the second");
      fork
        send_now(make_op(48'hC1, 0, 0, t0, 2, 1, 1));
        begin
          while (!(m_rec_valid && m_rec_data[`ATK_REC_FP] == 48'hC1 && m_rec_data[`ATK_RF_MATCH_SHIFT]))
            @(posedge clk);
          r = m_rec_data;
        end
      join
      expect_result(R_COMPLETE, "leading copy last");
      if (r[`ATK_REC_DELAY] != 32'd12 || r[`ATK_REC_SHIFT] != 32'd12 || r[`ATK_REC_FEED] != 8'd2 ||
          r[`ATK_REC_FEED2] != 8'd7 || !r[`ATK_RF_MATCH_COMPLETE] || r[`ATK_REC_MASK] != 8'h7 ||
          r[`ATK_REC_TQ_FIRST] != t0)
        fail($sformatf("three-member record %h", r));
    end

    // eviction at full buckets: keys on one bucket pair fill both rows and
    // then the stash, because no way can move anywhere else
    for (int k = 0; k < 2 * NUM_WAYS + STASH; k++) begin
      send_now(make_op(48'hD0 + 48'(k), 1, 0, now_tq - 40'(k), 3, 2, 2));
      expect_result(k < 2 * NUM_WAYS ? R_INSERT : R_STASH, "filling a bucket pair and the stash");
    end
    send_now(make_op(48'hDF, 1, 0, now_tq, 3, 2, 2));
    expect_result(R_EVICT_INSERT, "both candidates and the stash full");

    // the stash is still full: table 1's oldest way has the earlier time,
    // both times just below the wrap
    t0 = now_tq;
    send_now(make_op(48'hF0, 1, 0, t0, 3, 3, 3));
    send_now(make_op(48'hF1, 1, 0, t0 - 40'd100, 3, 3, 3));
    for (int k = 2; k < 2 * NUM_WAYS; k++) send_now(make_op(48'hF0 + 48'(k), 1, 0, t0, 3, 3, 3));
    send_now(make_op(48'hFF, 1, 0, t0, 3, 3, 3));
    expect_result(R_EVICT_INSERT, "table 1 holds the earlier oldest way");

    // back-to-back operations on one key and one bucket pair, no gaps
    gap_percent = 0;
    send_queue.push_back(make_op(48'hE1, 1, 0, now_tq, 3, 0, 1));
    send_queue.push_back(make_op(48'hE1, 1, 1, now_tq + 2, 4, 0, 1));
    send_queue.push_back(make_op(48'hE2, 1, 0, now_tq, 3, 0, 1));
    send_queue.push_back(make_op(48'hE2, 1, 0, now_tq + 1, 3, 0, 1));
    send_queue.push_back(make_op(48'hE2, 1, 1, now_tq - 3, 4, 0, 1));
    send_queue.push_back(make_op(48'hE3, 1, 1, now_tq, 4, 0, 1));
    send_queue.push_back(make_op(48'hE3, 1, 0, now_tq + 30, 4, 0, 1));
    check_quiet("back-to-back on one bucket");
  endtask

  // RANDOM TRAFFIC ON A FEW BUCKETS
  task automatic random_traffic(int num_ops, int num_keys, bit with_reset);
    bit [47:0] key_fp[];
    int key_dom[];
    int key_b0[];
    int key_b1[];
    int reset_at = with_reset ? num_ops / 2 : -1;
    key_fp = new[num_keys];
    key_dom = new[num_keys];
    key_b0 = new[num_keys];
    key_b1 = new[num_keys];
    for (int k = 0; k < num_keys; k++) begin
      key_fp[k] = {16'(k), 32'(next_random())};
      key_dom[k] = pick(NUM_DOMAINS);
      key_b0[k] = pick(NUM_BUCKETS);
      key_b1[k] = pick(NUM_BUCKETS);
    end
    for (int n = 0; n < num_ops; n++) begin
      int k = pick(num_keys);
      bit [39:0] tq = now_tq + 40'(send_queue.size()) - 40'(pick(60)) + 40'd30;
      if (pick(16) == 0) tq = now_tq - 40'(200 + pick(100));
      send_queue.push_back(make_op(key_fp[k], key_dom[k], pick(3), tq, pick(32), key_b0[k],
                                   key_b1[k]));
      if (send_queue.size() > 8) @(posedge clk);
      if (n == reset_at) begin
        wait_cycles(pick(7));
        send_queue.delete();
        reset_bank();
      end
    end
    check_quiet("random traffic");
  endtask

  // EVICTION AND RELOCATION
  // Fresh keys on few buckets, with times spread over 4,000 units, keep both
  // rows and the stash nearly full. A third of the operations are second
  // copies that complete a recent key and free its way, and the idle cycles
  // between operations are relocation slots. The guard must keep every entry
  // from aging meanwhile.
  task automatic eviction_stress(int num_ops);
    longint evicted_before = evictions;
    longint stashed_before = stashed;
    longint relocated_before = relocated;
    bit [47:0] recent_fp[$];
    bit [39:0] recent_tq[$];
    int recent_b0[$];
    int recent_b1[$];
    for (int n = 0; n < num_ops; n++) begin
      if (recent_fp.size() > 4 && pick(3) == 0) begin
        int k = pick(recent_fp.size());
        send_queue.push_back(make_op(recent_fp[k], 1, 1, recent_tq[k] + 40'(pick(9)), 4,
                                     recent_b0[k], recent_b1[k]));
        recent_fp.delete(k);
        recent_tq.delete(k);
        recent_b0.delete(k);
        recent_b1.delete(k);
      end else begin
        recent_fp.push_back({16'hE000 + 16'(n), 32'(next_random())});
        recent_tq.push_back(now_tq - 40'(pick(4000)));
        recent_b0.push_back(pick(NUM_BUCKETS));
        recent_b1.push_back(pick(NUM_BUCKETS));
        send_queue.push_back(make_op(recent_fp[$], 1, 0, recent_tq[$], pick(32), recent_b0[$],
                                     recent_b1[$]));
        if (recent_fp.size() > 24) begin
          recent_fp.delete(0);
          recent_tq.delete(0);
          recent_b0.delete(0);
          recent_b1.delete(0);
        end
      end
      while (send_queue.size() > 2) @(posedge clk);
      if (pick(4) == 0) wait_cycles(pick(6));
    end
    check_quiet("eviction and relocation");
    $display("bank eviction case: %0d operations, %0d stashed, %0d relocated, %0d evicted", num_ops,
             stashed - stashed_before, relocated - relocated_before, evictions - evicted_before);
    if (evictions - evicted_before < num_ops / 20 || relocated - relocated_before < num_ops / 50)
      fail("eviction case: too few evictions or relocations to mean anything");
  endtask

  // OCCUPANCY
  // Keys are uniformly random; every key gets two member copies. The live
  // set is held near the target occupancy by sending one second copy for
  // each new first copy. A second copy that misses has lost its match.
  task automatic occupancy_case(int percent, int steady_pairs);
    bit [47:0] live_fp[$];
    int live_b0[$];
    int live_b1[$];
    bit [39:0] live_tq[$];
    int target = CAPACITY * percent / 100;
    longint ev0, in0, miss0;
    bit [47:0] fp_counter = 48'h1000;
    for (int phase = 0; phase < 2; phase++) begin
      int count = (phase == 0) ? target : steady_pairs;
      if (phase == 1) begin
        ev0 = evictions;
        in0 = inserts;
        miss0 = late_misses;
      end
      for (int n = 0; n < count; n++) begin
        if (phase == 1) begin
          int k = pick(live_fp.size());
          send_queue.push_back(make_op(live_fp[k], 0, 1, live_tq[k] + 40'd20, 1, live_b0[k],
                                       live_b1[k]));
          live_fp[k] = live_fp[$];
          live_b0[k] = live_b0[$];
          live_b1[k] = live_b1[$];
          live_tq[k] = live_tq[$];
          void'(live_fp.pop_back());
          void'(live_b0.pop_back());
          void'(live_b1.pop_back());
          void'(live_tq.pop_back());
        end
        fp_counter = fp_counter + 48'd1;
        live_fp.push_back({fp_counter[15:0], 32'(next_random())});
        live_b0.push_back(pick(NUM_BUCKETS));
        live_b1.push_back(pick(NUM_BUCKETS));
        live_tq.push_back(now_tq);
        send_queue.push_back(make_op(live_fp[$], 0, 0, now_tq, 0, live_b0[$], live_b1[$]));
        while (send_queue.size() > 4) @(posedge clk);
      end
    end
    drain();
    $display("bank occupancy %0d%%: %0d live of %0d, %0d inserts, %0d stashed, %0d relocated, %0d evicted (%0.3f%%), %0d second copies without an entry",
             percent, live, CAPACITY, inserts - in0, stashed, relocated, evictions - ev0,
             100.0 * real'(evictions - ev0) / real'(inserts - in0), late_misses - miss0);
    if (evictions != ev0 || late_misses != miss0)
      fail($sformatf("%0d live entries evicted below %0d%% occupancy", evictions - ev0, percent + 1));
  endtask

  // SEQUENCE
  initial begin
    done = 1'b0;
    errors = 0;
    shown = 0;
    idle_count = 1'b0;
    case_rst = 1'b0;
    gap_percent = 30;
    js_ready_percent = 100;
    path_held = 1'b0;
    credit_delay_max = 4;
    sweep_records_seen = 0;
    now_step = 40'd1;
    now_load = 1'b0;
    order_counter = 0;
    evictions = 0;
    inserts = 0;
    late_misses = 0;
    stashed = 0;
    relocated = 0;
    for (int c = 0; c < `ATK_CB_W; c++) begin
      model_count[c] = 0;
      dut_count[c] = 0;
    end
    cfg_domain = '0;
    model_clear();
    @(posedge clk);
    rng = ((seed + 1) * 32'h9E3779B9) ^ (32'(CASE_ID + 1) * 32'h85EBCA6B);
    cfg_aging_guard = 32'd16;
    cfg_sweep_interval = 16'd8;

    if (CASE_ID == 0) begin
      // time starts near the wrap of the 40-bit tq
      set_now(40'hFF_FFFF_F000);
      set_domain(0, 20, 4'b0111);
      set_domain(1, 8, 4'b0011);
      cfg_aging_guard = 32'd1000;
      while (top_rst || !init_done) @(posedge clk);
      directed_cases();
      flush_all("directed cases");
      check_idle_sweeps("idle bank after the directed cases");
      idle_sweep_case(2 * NUM_BUCKETS);
      held_sweep_case(14);
      cfg_aging_guard = 32'd16;
      gap_percent = 20;
      js_ready_percent = 60;
      random_traffic(4000, 12, 1'b1);
      gap_percent = 0;
      js_ready_percent = 100;
      credit_delay_max = 16;
      random_traffic(3000, 6, 1'b0);
      credit_delay_max = 4;
      flush_all("small bank");
      gap_percent = 40;
      cfg_aging_guard = 32'd1_000_000;
      eviction_stress(3000);
      flush_all("eviction and relocation");
      cfg_aging_guard = 32'd16;
    end else begin
      set_now(40'h00_0010_0000);
      for (int d = 0; d < NUM_DOMAINS; d++) set_domain(d, 32'h4000_0000, 4'b0011);
      cfg_aging_guard = 32'd1000;
      cfg_sweep_interval = 16'd16;
      gap_percent = 70;  // about the rated load of one bank
      while (top_rst || !init_done) @(posedge clk);
      occupancy_case(74, 3 * CAPACITY);
      flush_all("occupancy");
    end

    for (int c = 0; c < `ATK_CB_W; c++) begin
      if (c != `ATK_CB_STATS_HOLD && model_count[c] != dut_count[c])
        fail($sformatf("counter %0d: bank %0d, model %0d", c, dut_count[c], model_count[c]));
    end
    $display("bank case %0d: %0d operations, %0d matches, %0d aged, %0d evicted, %0d errors",
             CASE_ID, model_count[`ATK_CB_OPS], model_count[`ATK_CB_MATCHES],
             model_count[`ATK_CB_AGED], model_count[`ATK_CB_EVICTED], errors);
    done = 1'b1;
  end

endmodule

// TOP
module tb;
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  logic [1:0]  done;
  int          errors[2];
  longint      cycle = 0;

  always #1.3 clk = ~clk;

  tb_bank_case #(
      .NUM_BUCKETS(4),
      .NUM_WAYS   (2),
      .NUM_DOMAINS(2),
      .CASE_ID    (0)
  ) u_small (
      .clk    (clk),
      .top_rst(rst),
      .seed   (seed),
      .done   (done[0]),
      .errors (errors[0])
  );

  tb_bank_case #(
      .NUM_BUCKETS(2048),
      .NUM_WAYS   (4),
      .NUM_DOMAINS(64),
      .CASE_ID    (1)
  ) u_large (
      .clk    (clk),
      .top_rst(rst),
      .seed   (seed),
      .done   (done[1]),
      .errors (errors[1])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3_000_000) begin
      $display("FAIL");
      $fatal(1, "watchdog: bank cases did not finish");
    end
    if (&done) begin
      if (errors[0] + errors[1] == 0) begin
        $display("PASS");
        $finish;
      end else begin
        $display("FAIL");
        $fatal(1, "%0d bank errors", errors[0] + errors[1]);
      end
    end
  end
endmodule
