// Random packets on three lines against a model of the settled numbers, the list intervals and R.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module tb;

  localparam int LINES = `ATK_SEQ_LINES;
  localparam int K_W = `ATK_SEQ_KEY_W;
  localparam int INTERVAL_W = `ATK_SQLI_W;
  localparam int CYCLES = 40000;
  localparam int BASE = 1000;
  localparam int SPAN = 1 << 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // RANDOM SOURCE
  int unsigned rng = 32'h2545_f491;
  int unsigned seed;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  // DEVICE UNDER TEST
  // The coverage list, the cursors and the R stage, wired as the sequencer
  // wires them.
  localparam int SLOT_W = `ATK_SEQ_INTERVAL_W;
  localparam int CHANGE_W = `ATK_SQLX_W;

  logic [LINES-1:0] msg_valid;
  logic [LINES-1:0] msg_ctx;
  logic [LINES-1:0] msg_drop;
  logic [LINES*K_W-1:0] msg_key;
  logic [LINES*`ATK_SQO_W-1:0] open_data;
  logic [LINES-1:0] end_valid;
  logic start_valid;
  logic [`ATK_SQS_W-1:0] start_data;
  logic decision_valid;
  logic [`ATK_SQD_W-1:0] decision_data;
  logic init_valid;
  logic init_ctx;
  logic [K_W-1:0] init_key;
  logic [1:0] clear;
  logic loss_valid;
  logic [`ATK_SQL_W-1:0] loss_data;
  logic loss_room;
  logic applied_valid;
  logic applied_ctx;
  logic [K_W-1:0] applied_from;
  logic [K_W-1:0] applied_to;
  logic [`ATK_SQL_W-1:0] applied_loss;
  logic [2*K_W-1:0] run_key;
  logic list_full;
  logic [LINES-1:0] closed_valid;
  logic [LINES-1:0] closed_received;
  logic [LINES-1:0] m_vd_valid;
  logic [2*LINES-1:0] m_vd_data;
  logic [1:0] cnt_delivered;
  logic [1:0] cnt_duplicate;

  atk_seq_messages u_messages (
      .clk            (clk),
      .rst            (rst),
      .feed_enable    (1'b1),
      .msg_valid      (msg_valid),
      .msg_ctx        (msg_ctx),
      .msg_drop       (msg_drop),
      .msg_far        ('0),
      .msg_key        (msg_key),
      .end_valid      (end_valid),
      .open_data      (open_data),
      .start_valid    (start_valid),
      .start_data     (start_data),
      .decision_valid (decision_valid),
      .decision_data  (decision_data),
      .init_valid     (init_valid),
      .init_ctx       (init_ctx),
      .init_key       (init_key),
      .clear          (clear),
      .loss_valid     (loss_valid),
      .loss_data      (loss_data),
      .hole_room      (1'b1),
      .loss_room      (loss_room),
      .lost_valid     (applied_valid),
      .lost_ctx       (applied_ctx),
      .lost_from      (applied_from),
      .lost_to        (applied_to),
      .lost_tag       (applied_loss),
      .run_key        (run_key),
      .list_full      (list_full),
      .closed_valid   (closed_valid),
      .closed_received(closed_received),
      .m_vd_valid     (m_vd_valid),
      .m_vd_data      (m_vd_data),
      .cnt_delivered  (cnt_delivered),
      .cnt_duplicate  (cnt_duplicate)
  );

  wire [2*K_W-1:0] run_end = u_messages.run_end;
  wire [2*INTERVAL_W-1:0] first = u_messages.first;

  // MODEL
  // Numbers are kept as offsets from BASE within SPAN. A context holds R + 1,
  // its received numbers and the runs of received numbers above R + 1.
  bit received[2][SPAN];
  int model_run[2];
  int lo_of[2][$];
  int end_of[2][$];

  function automatic bit settled(int ctx, int key);
    return key < model_run[ctx] || received[ctx][key];
  endfunction

  function automatic int lowest(int ctx);
    int best = -1;
    for (int i = 0; i < lo_of[ctx].size(); i++) begin
      if (best < 0 || lo_of[ctx][i] < lo_of[ctx][best]) best = i;
    end
    return best;
  endfunction

  // a number settled at the end of the last cycle
  function automatic bit settled_before(int ctx, int key, bit taken[LINES], int taken_key[LINES]);
    if (!received[ctx][key]) return 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (taken[line] && stage_ctx[line] == ctx && taken_key[line] == key) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void add_number(int ctx, int key);
    int below = -1;
    int above = -1;
    for (int i = 0; i < lo_of[ctx].size(); i++) begin
      if (end_of[ctx][i] == key) below = i;
      if (lo_of[ctx][i] == key + 1) above = i;
    end
    if (below >= 0 && above >= 0) begin
      end_of[ctx][below] = end_of[ctx][above];
      lo_of[ctx].delete(above);
      end_of[ctx].delete(above);
    end else if (below >= 0) end_of[ctx][below] = key + 1;
    else if (above >= 0) lo_of[ctx][above] = key;
    else begin
      lo_of[ctx].push_back(key);
      end_of[ctx].push_back(key + 1);
    end
  endfunction

  function automatic void drop_below(int ctx, int run);
    for (int i = lo_of[ctx].size() - 1; i >= 0; i--) begin
      if (end_of[ctx][i] <= run) begin
        lo_of[ctx].delete(i);
        end_of[ctx].delete(i);
      end else if (lo_of[ctx][i] < run) lo_of[ctx][i] = run;
    end
  endfunction

  // LINE STIMULUS
  typedef enum int {
    IDLE,
    ASK,
    SEND,
    CLOSE
  } phase_e;

  phase_e phase[LINES];
  int wait_left[LINES];
  int packet_ctx[LINES];
  int packet_first[LINES];
  int packet_count[LINES];
  int packet_sent[LINES];
  bit packet_drop[LINES];
  bit packet_got[LINES];
  bit packet_cut[LINES];
  bit packet_at_run[LINES];
  bit open_now[LINES];
  int since_search[LINES];

  // messages in the verdict stage and expected results
  bit drive_valid[LINES];
  int drive_ctx[LINES];
  int drive_key[LINES];
  bit drive_drop[LINES];
  bit drive_end[LINES];
  bit late_valid[LINES];
  int late_ctx[LINES];
  int late_key[LINES];
  bit late_drop[LINES];
  bit late_end[LINES];
  bit stage_valid[LINES];
  int stage_ctx[LINES];
  int stage_key[LINES];
  bit stage_drop[LINES];
  bit stage_end[LINES];
  bit stage_got[LINES];
  bit expect_valid[LINES];
  int expect_code[LINES];
  bit expect_end[LINES];
  bit expect_got[LINES];
  int expect_run[2];
  bit expect_lost;
  int expect_lost_ctx;
  int expect_lost_from;
  int expect_lost_to;
  logic [2:0] expect_reason;
  logic [2:0] loss_reason_now;
  bit loss_now;
  int loss_now_ctx;
  int loss_now_to;

  int now_cycle = 0;
  bit wide = 1'b0;
  int trace_from = -1;
  int trace_to = -1;
  int errors = 0;
  int firsts = 0;
  int duplicates = 0;
  int losses = 0;
  int crossings = 0;
  int largest_list = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", now_cycle, what);
  endtask

  // one verdict stage of the model
  task automatic model_cycle();
    bit head_grow[2];
    int grow_to[2];
    int taken_key[LINES];
    bit taken[LINES];
    int from;
    int limit;
    bit held_back;
    for (int ctx = 0; ctx < 2; ctx++) begin
      head_grow[ctx] = 1'b0;
    end

    // messages, A then B then R, against the state of the last cycle
    for (int line = 0; line < LINES; line++) begin
      taken[line] = 1'b0;
      expect_valid[line] = stage_valid[line];
      expect_end[line] = stage_end[line];
      expect_got[line] = stage_got[line];
      if (!stage_valid[line]) continue;
      if (stage_drop[line]) begin
        expect_code[line] = `ATK_VD_DROP;
        continue;
      end
      begin
        int ctx = stage_ctx[line];
        int key = stage_key[line];
        bit dup = settled(ctx, key);
        for (int other = 0; other < line; other++) begin
          if (taken[other] && stage_ctx[other] == ctx && taken_key[other] == key) dup = 1'b1;
        end
        if (dup) begin
          expect_code[line] = `ATK_VD_DUP;
          duplicates++;
        end else begin
          expect_code[line] = `ATK_VD_DELIVER;
          firsts++;
          taken[line] = 1'b1;
          taken_key[line] = key;
          packet_got[line] = 1'b1;
        end
      end
    end

    // messages at R + 1 in line order, then the list of runs with this cycle's numbers merged in
    for (int ctx = 0; ctx < 2; ctx++) grow_to[ctx] = model_run[ctx];
    for (int line = 0; line < LINES; line++) begin
      if (taken[line] && taken_key[line] == grow_to[stage_ctx[line]]) begin
        head_grow[stage_ctx[line]] = 1'b1;
        grow_to[stage_ctx[line]] = taken_key[line] + 1;
      end
    end
    for (int line = 0; line < LINES; line++) begin
      if (taken[line]) begin
        received[stage_ctx[line]][taken_key[line]] = 1'b1;
        add_number(stage_ctx[line], taken_key[line]);
      end
    end

    // run end: messages at R + 1, the run settled at the end of the last
    // cycle, then the loss up to the lowest settled number above R + 1
    expect_lost = 1'b0;
    for (int ctx = 0; ctx < 2; ctx++) begin
      from = head_grow[ctx] ? grow_to[ctx] : model_run[ctx];
      if (settled_before(ctx, from, taken, taken_key)) begin
        while (settled_before(ctx, from, taken, taken_key)) from++;
        crossings++;
      end
      model_run[ctx] = from;
      held_back = 1'b0;
      for (int line = 0; line < LINES; line++) begin
        if (open_now[line] && packet_ctx[line] == ctx && packet_first[line] + packet_count[line] - 1 >= from &&
            packet_first[line] <= loss_now_to - 1)
          held_back = 1'b1;
      end
      if (loss_now && loss_now_ctx == ctx && !held_back) begin
        limit = loss_now_to;
        for (int key = from; key < loss_now_to; key++) begin
          if (received[ctx][key]) begin
            limit = key;
            break;
          end
        end
        if (from < limit) begin
          expect_lost = 1'b1;
          expect_lost_ctx = ctx;
          expect_lost_from = from;
          expect_lost_to = limit;
          expect_reason = loss_reason_now;
          model_run[ctx] = limit;
          losses++;
        end
      end
      expect_run[ctx] = model_run[ctx];
      drop_below(ctx, model_run[ctx]);
      if (lo_of[ctx].size() > largest_list) largest_list = lo_of[ctx].size();
    end
  endtask

  // CHECKS
  // closes are read in the verdict stage itself
  task automatic check_closes();
    for (int line = 0; line < LINES; line++) begin
      if (closed_valid[line] !== expect_end[line]) fail($sformatf("line %0d end valid", line));
      else if (expect_end[line] && closed_received[line] !== expect_got[line])
        fail($sformatf("line %0d end received, model %b", line, expect_got[line]));
    end
  endtask

  task automatic check_outputs();
    for (int line = 0; line < LINES; line++) begin
      if (m_vd_valid[line] !== expect_valid[line])
        fail($sformatf("line %0d verdict valid %b, model %b", line, m_vd_valid[line], expect_valid[line]));
      else if (expect_valid[line] && m_vd_data[line*2+:2] !== expect_code[line][1:0])
        fail($sformatf(
             "line %0d number %0d verdict %0d, model %0d",
             line,
             stage_key[line] + BASE,
             m_vd_data[line*2+:2],
             expect_code[line]
             ));
    end
    for (int ctx = 0; ctx < 2; ctx++) begin
      if (run_end[ctx*K_W+:K_W] !== K_W'(expect_run[ctx] + BASE) ||
          run_key[ctx*K_W+:K_W] !== K_W'(expect_run[ctx] + BASE - 1))
        fail($sformatf("context %0d R + 1 %0d, model %0d", ctx, run_end[ctx*K_W+:K_W], expect_run[ctx] + BASE));
    end
    if (applied_valid !== expect_lost) fail($sformatf("lost valid %b, model %b", applied_valid, expect_lost));
    else if (expect_lost && (applied_ctx !== expect_lost_ctx[0] || applied_from !== K_W'(expect_lost_from + BASE) ||
                             applied_to !== K_W'(expect_lost_to + BASE - 1) ||
                             applied_loss[`ATK_SQL_REASON] !== expect_reason))
      fail($sformatf(
           "lost %0d to %0d, model %0d to %0d",
           applied_from,
           applied_to,
           expect_lost_from + BASE,
           expect_lost_to + BASE - 1
           ));
    if (list_full) fail("a line has no spare slot");
  endtask

  // STIMULUS
  task automatic drive_cycle(input int cycle);
    int asker;
    msg_valid = '0;
    msg_ctx = '0;
    msg_drop = '0;
    msg_key = '0;
    end_valid = '0;
    start_valid = 1'b0;
    start_data = '0;
    decision_valid = 1'b0;
    decision_data = '0;
    init_valid = 1'b0;
    init_ctx = 1'b0;
    init_key = '0;
    clear = '0;

    // class of a start searched in the last cycle
    for (int line = 0; line < LINES; line++) begin
      since_search[line]++;
      if (phase[line] != ASK && since_search[line] == 3) begin
        decision_valid = 1'b1;
        decision_data[`ATK_SQD_LINE] = line[1:0];
        decision_data[`ATK_SQD_KIND] = `ATK_EV_PKT;
        decision_data[`ATK_SQD_DROP] = packet_drop[line];
      end
    end

    // one search a cycle, lines in turn
    asker = -1;
    for (int turn = 0; turn < LINES; turn++) begin
      int line = (cycle + turn) % LINES;
      if (asker < 0 && phase[line] == ASK) asker = line;
    end
    if (asker >= 0) begin
      int ctx = pick(0, 7) == 0 ? 1 : 0;
      int total = lo_of[0].size() + lo_of[1].size();
      packet_ctx[asker] = ctx;
      // Wide phases fill the list, narrow ones and copies of another
      // line's packet make numbers meet in one cycle.
      if (pick(0, 2) == 0 && phase[(asker+1)%LINES] == SEND && packet_ctx[(asker+1)%LINES] == ctx)
        packet_first[asker] = packet_first[(asker+1)%LINES] + pick(0, 1);
      else if (wide && total < 60) packet_first[asker] = model_run[ctx] + pick(-6, 400);
      else packet_first[asker] = model_run[ctx] + pick(-6, total > 40 ? 4 : 28);
      if (packet_first[asker] < 0) packet_first[asker] = 0;
      packet_count[asker] = pick(1, 7);
      packet_sent[asker] = 0;
      packet_drop[asker] = pick(0, 15) == 0;
      packet_got[asker] = 1'b0;
      packet_cut[asker] = 1'b0;
      packet_at_run[asker] = packet_first[asker] <= model_run[ctx];
      since_search[asker] = 0;
      start_valid = 1'b1;
      start_data[`ATK_SQS_KIND] = `ATK_EV_PKT;
      start_data[`ATK_SQS_LINE] = asker[1:0];
      start_data[`ATK_SQS_CTX] = ctx[0];
      start_data[`ATK_SQS_CLASS] = `ATK_SQC_SEQUENCED;
      start_data[`ATK_SQS_KEY] = K_W'(packet_first[asker] + BASE);
      phase[asker] = SEND;
      if (cycle >= trace_from && cycle <= trace_to)
        $display(
            "  search %0d ctx %0d first %0d count %0d%s",
            asker,
            ctx,
            packet_first[asker] + BASE,
            packet_count[asker],
            packet_drop[asker] ? " drop" : ""
        );
    end

    for (int line = 0; line < LINES; line++) begin
      drive_valid[line] = 1'b0;
      drive_end[line]   = 1'b0;
      case (phase[line])
        IDLE: begin
          if (wait_left[line] > 0) wait_left[line]--;
          else phase[line] = ASK;
        end
        SEND: begin
          if (since_search[line] >= 1 && pick(0, 9) < 7) begin
            msg_valid[line] = 1'b1;
            msg_ctx[line]   = packet_ctx[line][0];
            // a cut drops every later message of the packet
            if (!packet_cut[line]) packet_cut[line] = pick(0, 199) == 0;
            msg_drop[line] = !packet_drop[line] && packet_cut[line];
            msg_key[line*K_W+:K_W] = K_W'(packet_first[line] + packet_sent[line] + BASE);
            drive_valid[line] = 1'b1;
            drive_ctx[line] = packet_ctx[line];
            drive_key[line] = packet_first[line] + packet_sent[line];
            drive_drop[line] = packet_drop[line] || msg_drop[line];
            packet_sent[line]++;
            if (packet_sent[line] == packet_count[line]) phase[line] = CLOSE;
          end
        end
        CLOSE: begin
          end_valid[line] = 1'b1;
          drive_end[line] = 1'b1;
          phase[line] = IDLE;
          wait_left[line] = pick(1, 6);
        end
        default: ;
      endcase
    end
  endtask

  // Packets that started at or below R + 1 are open until their END, and no
  // loss is applied over the numbers they may still receive.
  task automatic drive_open();
    logic [`ATK_SQO_W-1:0] one;
    for (int line = 0; line < LINES; line++) begin
      open_now[line] = packet_at_run[line] && (phase[line] == SEND || phase[line] == CLOSE);
      one = '0;
      one[`ATK_SQO_VALID] = open_now[line];
      one[`ATK_SQO_CTX] = packet_ctx[line][0];
      one[`ATK_SQO_LAST] = K_W'(packet_first[line] + packet_count[line] - 1 + BASE);
      one[`ATK_SQO_FIRST] = K_W'(packet_first[line] + BASE);
      open_data[line*`ATK_SQO_W+:`ATK_SQO_W] = one;
    end
  endtask

  task automatic drive_loss();
    drive_open();
    if (pick(0, wide ? 60 : 11) == 0) begin
      int ctx = pick(0, 3) == 0 ? 1 : 0;
      loss_valid = 1'b1;
      loss_now_to = model_run[ctx] + pick(-2, 24);
      loss_data = '0;
      loss_data[`ATK_SQL_CTX] = ctx[0];
      loss_data[`ATK_SQL_TO] = K_W'(loss_now_to + BASE - 1);
      loss_data[`ATK_SQL_REASON] = 3'(pick(0, 4));
      loss_reason_now = loss_data[`ATK_SQL_REASON];
      loss_now = 1'b1;
      loss_now_ctx = ctx;
    end else begin
      loss_valid = 1'b0;
      loss_data  = '0;
      loss_now   = 1'b0;
    end
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed) && seed != 0) rng = seed;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    for (int line = 0; line < LINES; line++) begin
      phase[line] = IDLE;
      wait_left[line] = line;
      since_search[line] = 0;
      stage_valid[line] = 1'b0;
      stage_end[line] = 1'b0;
      late_valid[line] = 1'b0;
      late_end[line] = 1'b0;
      drive_valid[line] = 1'b0;
      drive_end[line] = 1'b0;
      expect_valid[line] = 1'b0;
      expect_end[line] = 1'b0;
    end
    model_run[0] = 0;
    model_run[1] = 0;
    loss_now = 1'b0;
    drive_cycle(-1);
    loss_valid = 1'b0;
    loss_data = '0;
    msg_valid = '0;
    end_valid = '0;
    decision_valid = 1'b0;
    start_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst = 1'b0;
    init_valid = 1'b1;
    init_ctx   = 1'b0;
    init_key   = K_W'(BASE);
    @(posedge clk);
    #1 init_ctx = 1'b1;
    @(posedge clk);
    #1 init_valid = 1'b0;
    @(posedge clk);

    // Each pass judges the messages driven in the last cycle, drives this
    // cycle and checks what the verdict stage registered.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      now_cycle = cycle;
      for (int line = 0; line < LINES; line++) begin
        stage_valid[line] = late_valid[line];
        stage_ctx[line] = late_ctx[line];
        stage_key[line] = late_key[line];
        stage_drop[line] = late_drop[line];
        stage_end[line] = late_end[line];
        late_valid[line] = drive_valid[line];
        late_ctx[line] = drive_ctx[line];
        late_key[line] = drive_key[line];
        late_drop[line] = drive_drop[line];
        late_end[line] = drive_end[line];
      end
      wide = (cycle / 3000) % 2 == 1;
      #1;
      for (int line = 0; line < LINES; line++) stage_got[line] = packet_got[line];
      drive_loss();
      if (cycle >= trace_from && cycle <= trace_to) begin
        $write("cycle %0d run %0d/%0d dut %0d first %b %0d,%0d", cycle, model_run[0] + BASE, model_run[1] + BASE,
               run_end[K_W-1:0], first[`ATK_SQLI_VALID], first[`ATK_SQLI_LO], first[`ATK_SQLI_END]);
        for (int line = 0; line < LINES; line++)
        if (stage_valid[line])
          $write(
              " %s:%0d/%0d%s",
              line == 0 ? "A" : line == 1 ? "B" : "R",
              stage_ctx[line],
              stage_key[line] + BASE,
              stage_drop[line] ? "x" : ""
          );
        if (loss_now) $write(" loss %0d/%0d", loss_now_ctx, loss_now_to + BASE);
        for (int ctx = 0; ctx < 2; ctx++)
        for (int i = 0; i < lo_of[ctx].size(); i++)
        $write(" [%0d/%0d,%0d)", ctx, lo_of[ctx][i] + BASE, end_of[ctx][i] + BASE);
        $display("");
      end
      model_cycle();
      drive_cycle(cycle);
      #1 check_closes();
      if (cycle >= trace_from && cycle <= trace_to) begin
        for (int line = 0; line < LINES; line++) begin
          logic [`ATK_SQLX_W-1:0] one;
          one = u_messages.change[line*`ATK_SQLX_W+:`ATK_SQLX_W];
          if (one[`ATK_SQLX_GROW] || one[`ATK_SQLX_MAKE])
            $display(
                "  change %0d %s%s slot %0d lo %0d end %0d after %0d next %b/%0d",
                line,
                one[`ATK_SQLX_GROW] ? "grow" : "make",
                one[`ATK_SQLX_HEAD] ? " head" : "",
                one[`ATK_SQLX_SLOT],
                one[`ATK_SQLX_LO],
                one[`ATK_SQLX_END],
                one[`ATK_SQLX_AFTER],
                one[`ATK_SQLX_NEXT_VALID],
                one[`ATK_SQLX_NEXT]
            );
        end
        for (int line = 0; line < LINES; line++)
        $display(
            "  cursor %0d head %b slot %0d end %0d next %b/%0d %0d,%0d waiting %b",
            line,
            u_messages.u_cursors.head_reg[line],
            u_messages.u_cursors.slot_reg[line],
            u_messages.u_cursors.end_reg[line],
            u_messages.u_cursors.next_reg[line][`ATK_SQLI_VALID],
            u_messages.u_cursors.next_reg[line][`ATK_SQLI_SLOT],
            u_messages.u_cursors.next_reg[line][`ATK_SQLI_LO],
            u_messages.u_cursors.next_reg[line][`ATK_SQLI_END],
            u_messages.u_cursors.waiting_reg[line]
        );
        if (u_messages.found_valid)
          $display(
              "  found line %0d head %b slot %0d end %0d next %b/%0d %0d,%0d",
              u_messages.found_line,
              u_messages.found_cursor[`ATK_SQLC_HEAD],
              u_messages.found_cursor[`ATK_SQLC_SLOT],
              u_messages.found_cursor[`ATK_SQLC_END],
              u_messages.found_cursor[`ATK_SQLI_VALID],
              u_messages.found_cursor[`ATK_SQLI_SLOT],
              u_messages.found_cursor[`ATK_SQLI_LO],
              u_messages.found_cursor[`ATK_SQLI_END]
          );
      end
      @(posedge clk);
      #1;
      check_outputs();
    end
    $display("messages: %0d first copies, %0d duplicates, %0d losses, %0d crossings, largest list %0d", firsts,
             duplicates, losses, crossings, largest_list);
    if (errors == 0 && firsts > 1000 && losses > 100 && crossings > 100) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
