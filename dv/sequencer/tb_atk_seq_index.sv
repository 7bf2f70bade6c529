// Held index testbench: directed coverage cases, then random traffic against a sorted list.
`include "atk_defs.vh"
`timescale 1ns / 1ps

module tb;

  localparam int DEPTH = 64;
  localparam int KEY_W = 32;
  localparam int CNT_W = `ATK_CNT16_W;
  localparam int LINES = 3;
  localparam int CYCLES = 40000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.3 clk = ~clk;

  logic clear, age, pop;
  logic [2:0] ins_valid, end_valid, end_trunc, query_valid;
  logic [3*KEY_W-1:0] ins_key, query_first;
  logic [KEY_W-1:0] key_base;
  logic [3*CNT_W-1:0] ins_count, end_count;
  logic [3*`ATK_CELL_W-1:0] ins_cell;
  logic [3*`ATK_TQ_W-1:0] ins_tq;
  logic [2:0] cover_hit;
  logic [3*CNT_W-1:0] cover_extent;
  logic head_valid, head_old, head_arriving, head_trunc, stage_empty, moved;
  logic next_valid, next_old;
  logic [1:0] head_from_stage;
  logic [KEY_W-1:0] head_key, next_key, stage_key;
  logic [CNT_W-1:0] head_count;
  logic [`ATK_CELL_W-1:0] head_cell;
  logic [`ATK_TQ_W-1:0] head_tq;
  logic [1:0] head_line;
  logic [6:0] used;

  // The sequencer's line registers load at the packet start, here at the insert.
  logic [3*KEY_W-1:0] line_key;
  logic [3*CNT_W-1:0] line_count;
  logic [3*`ATK_CELL_W-1:0] line_cell;
  logic [3*`ATK_TQ_W-1:0] line_tq;

  always @(posedge clk) begin
    for (int l = 0; l < LINES; l++) begin
      if (ins_valid[l]) begin
        line_key[l*KEY_W+:KEY_W] <= ins_key[l*KEY_W+:KEY_W];
        line_count[l*CNT_W+:CNT_W] <= ins_count[l*CNT_W+:CNT_W];
        line_cell[l*`ATK_CELL_W+:`ATK_CELL_W] <= ins_cell[l*`ATK_CELL_W+:`ATK_CELL_W];
        line_tq[l*`ATK_TQ_W+:`ATK_TQ_W] <= ins_tq[l*`ATK_TQ_W+:`ATK_TQ_W];
      end
    end
  end

  atk_seq_index #(
      .DEPTH(DEPTH),
      .KEY_W(KEY_W)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .age            (age),
      .new_valid      (ins_valid),
      .line_key       (line_key),
      .line_count     (line_count),
      .line_cell      (line_cell),
      .line_tq        (line_tq),
      .end_valid      (end_valid),
      .end_count      (end_count),
      .end_trunc      (end_trunc),
      .pop            (pop),
      .query_valid    (query_valid),
      .query_first    (query_first),
      .key_base       (key_base),
      .cover_hit      (cover_hit),
      .cover_extent   (cover_extent),
      .head_valid     (head_valid),
      .head_old       (head_old),
      .head_key       (head_key),
      .head_count     (head_count),
      .head_cell      (head_cell),
      .head_tq        (head_tq),
      .head_line      (head_line),
      .head_arriving  (head_arriving),
      .head_trunc     (head_trunc),
      .next_valid     (next_valid),
      .next_old       (next_old),
      .next_key       (next_key),
      .head_from_stage(head_from_stage),
      .stage_key      (stage_key),
      .stage_empty    (stage_empty),
      .moved          (moved),
      .used           (used)
  );

  int errors = 0;
  int rng = 7;

  function automatic int pick(int low, int high);
    rng = rng * 1103515245 + 12345;
    return low + int'((rng >>> 8) & 32'h7fffff) % (high - low + 1);
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0t: %s", $time, text);
  endfunction

  // DIRECTED STIMULUS
  task automatic quiet();
    clear = 0;
    age = 0;
    pop = 0;
    query_valid = '0;
    ins_valid = '0;
    end_valid = '0;
    end_trunc = '0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    quiet();
  endtask

  task automatic insert(int line, int key, int count);
    ins_valid[line] = 1'b1;
    ins_key[line*KEY_W+:KEY_W] = KEY_W'(key);
    ins_count[line*CNT_W+:CNT_W] = CNT_W'(count);
    ins_cell[line*`ATK_CELL_W+:`ATK_CELL_W] = `ATK_CELL_W'(key);
    ins_tq[line*`ATK_TQ_W+:`ATK_TQ_W] = `ATK_TQ_W'(key);
  endtask

  task automatic end_packet(int line, int valid_count, bit truncated);
    end_valid[line] = 1'b1;
    end_count[line*CNT_W+:CNT_W] = CNT_W'(valid_count);
    end_trunc[line] = truncated;
  endtask

  task automatic ask(int line, int key);
    query_valid[line] = 1'b1;
    query_first[line*KEY_W+:KEY_W] = KEY_W'(key) + key_base;
  endtask

  // answer of a query made two cycles before
  task automatic expect_cover(string name, int line, int extent);
    if (cover_hit[line] != (extent != 0) || cover_extent[line*CNT_W+:CNT_W] != CNT_W'(extent))
      fail($sformatf(
           "%s: line %0d hit %0d extent %0d, expected extent %0d",
           name,
           line,
           cover_hit[line],
           cover_extent[line*CNT_W+:CNT_W],
           extent
           ));
  endtask

  task automatic empty_index();
    clear = 1'b1;
    next_cycle();
  endtask

  // The expected extents are the numbers from the query key to the highest
  // last number among the packets that carry it: an arriving packet carries
  // its announced count, an ended one its valid messages, and only packets of
  // the current session count.
  task automatic directed_cases();
    key_base = 32'hffff_fff0;
    next_cycle();

    // three queries in one cycle against ended entries
    insert(0, 10, 5);
    insert(1, 12, 10);
    insert(2, 30, 3);
    next_cycle();
    end_packet(0, 5, 0);
    end_packet(1, 10, 0);
    end_packet(2, 3, 0);
    repeat (4) next_cycle();
    ask(0, 13);
    ask(1, 22);
    ask(2, 30);
    repeat (2) next_cycle();
    expect_cover("settled, 13 in 10-14 and 12-21", 0, 9);
    expect_cover("settled, 22 above 12-21", 1, 0);
    expect_cover("settled, 30 in 30-32", 2, 3);
    if (used != 7'd3 || head_key != KEY_W'(10)) fail("settled entries not in the index");
    empty_index();

    // packets still in the insert stage, asked in the next cycle
    insert(0, 50, 4);
    insert(1, 52, 6);
    insert(2, 40, 2);
    next_cycle();
    ask(0, 53);
    ask(1, 41);
    ask(2, 54);
    if (stage_empty) fail("insert stage empty after three inserts");
    repeat (2) next_cycle();
    expect_cover("stage, 53 in 50-53 and 52-57", 0, 5);
    expect_cover("stage, 41 in 40-41", 1, 1);
    expect_cover("stage, 54 in 52-57", 2, 4);

    // an end between the query and its answer
    ask(0, 55);
    next_cycle();
    end_packet(1, 2, 1);
    ask(2, 51);
    next_cycle();
    expect_cover("55 after 52-57 truncated to 52-53", 0, 0);
    next_cycle();
    expect_cover("51 in 50-53, 52-53 starts above", 2, 3);

    // a session change between the query and its answer
    ask(0, 50);
    next_cycle();
    age = 1'b1;
    insert(1, 50, 8);
    ask(2, 50);
    next_cycle();
    expect_cover("50 after the session change", 0, 0);
    ask(0, 51);
    next_cycle();
    expect_cover("50 asked with the session change", 2, 0);
    next_cycle();
    expect_cover("51 in the new session's 50-57", 0, 7);

    // A packet inserted in the cycle of the query is left out, because the
    // sequencer still sees it open on its line at the decision.
    end_packet(0, 4, 0);
    next_cycle();
    insert(0, 70, 4);
    ask(1, 71);
    ask(2, 57);
    next_cycle();
    ask(1, 71);
    next_cycle();
    expect_cover("71 with 70-73 inserted in the query cycle", 1, 0);
    expect_cover("57 in 50-57", 2, 1);
    next_cycle();
    expect_cover("71 in 70-73 inserted a cycle before", 1, 3);
    empty_index();

    // a pop in the cycle of the query removes the head, a pop after it does not
    insert(0, 100, 5);
    insert(1, 200, 5);
    next_cycle();
    end_packet(0, 5, 0);
    end_packet(1, 5, 0);
    repeat (4) next_cycle();
    if (head_key != KEY_W'(100)) fail("head is not 100");
    ask(0, 102);
    pop = 1'b1;
    next_cycle();
    ask(0, 201);
    next_cycle();
    pop = 1'b1;
    expect_cover("102 with 100-104 popped in the query cycle", 0, 0);
    next_cycle();
    expect_cover("201 with 200-204 popped in the next cycle", 0, 4);
    empty_index();
  endtask

  // REFERENCE LIST
  typedef struct {
    bit old;
    longint unsigned key;
    int count;
    int cell_number;
    longint unsigned tq;
    int line;
    bit arriving;
    bit trunc;
  } entry_t;

  entry_t sorted[$];
  entry_t stage[$];
  entry_t feed[$];  // insert stage, one cycle before the sorting stage
  entry_t asked[LINES][2][$];  // entries seen by a query, one and two cycles back
  bit asked_valid[LINES][2];
  longint unsigned asked_key[LINES][2];
  int pops = 0, queries_hit = 0, same_cycle_hits = 0, ends_seen = 0, ages_seen = 0;
  int stage_heads = 0;
  bit head_known = 0;
  logic [KEY_W-1:0] head_coming;  // next head as the DUT announced it

  function automatic void model_insert(entry_t e);
    int at = sorted.size();
    for (int i = 0; i < sorted.size(); i++) begin
      if (!((sorted[i].old && !e.old) || (sorted[i].old == e.old && sorted[i].key <= e.key))) begin
        at = i;
        break;
      end
    end
    sorted.insert(at, e);
  endfunction

  function automatic bit line_arriving(int line);
    foreach (sorted[i]) if (sorted[i].arriving && sorted[i].line == line) return 1;
    foreach (stage[i]) if (stage[i].arriving && stage[i].line == line) return 1;
    foreach (feed[i]) if (feed[i].arriving && feed[i].line == line) return 1;
    return 0;
  endfunction

  function automatic bit old_left();
    foreach (sorted[i]) if (sorted[i].old) return 1;
    foreach (stage[i]) if (stage[i].old) return 1;
    foreach (feed[i]) if (feed[i].old) return 1;
    return 0;
  endfunction

  function automatic int model_cover(longint unsigned key, const ref entry_t list[$]);
    int extent = 0;
    foreach (list[i]) begin
      if (!list[i].old && key >= list[i].key && key < list[i].key + list[i].count &&
          int'(list[i].key + list[i].count - key) > extent)
        extent = int'(list[i].key + list[i].count - key);
    end
    return extent;
  endfunction

  // CHECKS OF THE STATE AT THE START OF A CYCLE
  task automatic check_state();
    if (used != 7'(sorted.size() + stage.size() + feed.size()))
      fail($sformatf("used %0d, expected %0d", used, sorted.size() + stage.size() + feed.size()));
    if (stage_empty != (stage.size() == 0 && feed.size() == 0)) fail("stage empty flag");
    if (head_valid != (sorted.size() != 0)) fail("head valid");
    if (next_valid != (sorted.size() > 1)) fail("next valid");
    if (sorted.size() > 1 && (next_key != sorted[1].key[KEY_W-1:0] || next_old != sorted[1].old))
      fail("entry behind the head");
    if (head_known && sorted.size() != 0 && head_key != head_coming)
      fail($sformatf("head key %0d, announced %0d a cycle before", head_key, head_coming));
    if (sorted.size() != 0) begin
      if (head_key != sorted[0].key[KEY_W-1:0] || head_old != sorted[0].old)
        fail($sformatf(
             "head key %0d old %0d, expected %0d old %0d",
             head_key,
             head_old,
             sorted[0].key,
             sorted[0].old
             ));
      if (head_count != CNT_W'(sorted[0].count))
        fail($sformatf("head count %0d, expected %0d", head_count, sorted[0].count));
      if (head_cell != `ATK_CELL_W'(sorted[0].cell_number) || head_tq != `ATK_TQ_W'(sorted[0].tq) ||
          head_line != 2'(sorted[0].line))
        fail("head slot fields");
      if (head_arriving != sorted[0].arriving || head_trunc != sorted[0].trunc) fail("head flags");
    end
    for (int i = 0; i < sorted.size(); i++) begin
      if (!dut.entry_valid_reg[i] || dut.entry_key_reg[i] != sorted[i].key[KEY_W-1:0] ||
          dut.entry_count_reg[i] != CNT_W'(sorted[i].count))
        fail($sformatf(
             "entry %0d: key %0d count %0d, expected %0d count %0d",
             i,
             dut.entry_key_reg[i],
             dut.entry_count_reg[i],
             sorted[i].key,
             sorted[i].count
             ));
    end
    if (sorted.size() < DEPTH && dut.entry_valid_reg[sorted.size()])
      fail("entry past the end is valid");
  endtask

  // The answer to a query covers the entries at the start of its cycle, less
  // a head popped in it, with the ends of that cycle and the next applied. A
  // session change in either cycle leaves nothing of the current session.
  task automatic check_cover();
    int extent;
    for (int p = 0; p < LINES; p++) begin
      if (!asked_valid[p][1]) begin
        if (cover_hit[p]) fail($sformatf("line %0d hit without a query", p));
        continue;
      end
      extent = model_cover(asked_key[p][1], asked[p][1]);
      if (cover_hit[p] != (extent != 0) || cover_extent[p*CNT_W+:CNT_W] != CNT_W'(extent))
        fail($sformatf(
             "line %0d key %0d: hit %0d extent %0d, expected extent %0d",
             p,
             asked_key[p][1],
             cover_hit[p],
             cover_extent[p*CNT_W+:CNT_W],
             extent
             ));
      if (extent != 0) queries_hit++;
    end
  endtask

  // RANDOM STIMULUS
  task automatic random_traffic();
    int window;
    bit three_asked[2];
    three_asked = '{0, 0};
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit drain;
      int room;
      int valid_count[LINES];
      window = (cycle / 5000) % 2 == 0 ? DEPTH : 6;
      @(negedge clk);
      check_state();
      check_cover();
      if (three_asked[1]) begin
        for (int p = 0; p < LINES; p++) if (cover_hit[p]) same_cycle_hits++;
      end

      // inputs of this cycle
      clear = (pick(0, 9999) == 0);
      // a second session change waits until the old session has left, as in the sequencer
      age = !clear && !old_left() && (pick(0, 1999) == 0);
      pop = !clear && sorted.size() != 0 && pick(0, 99) < (stage.size() == 0 ? 28 : 8);
      key_base = 32'(pick(0, 255)) << pick(0, 24);
      if (pick(0, 3) == 0) key_base = ~key_base;
      for (int p = 0; p < LINES; p++) begin
        query_valid[p] = pick(0, 2) != 0;
        query_first[p*KEY_W+:KEY_W] = 32'(pick(0, 220)) + key_base;
      end
      end_valid = '0;
      ins_valid = '0;
      for (int l = 0; l < LINES; l++) begin
        if (!clear && line_arriving(l) && pick(0, 3) == 0) begin
          end_valid[l] = 1;
          end_trunc[l] = pick(0, 3) == 0;
        end
      end
      drain = stage.size() != 0 && sorted.size() != DEPTH;
      room  = window - (sorted.size() + stage.size() + feed.size());
      for (int l = 0; l < LINES; l++) begin
        if (!clear && !line_arriving(
                l
            ) && !end_valid[l] && room > 0 && stage.size() - int'(drain) + feed.size() + $countones(
                ins_valid
            ) < 3 && pick(
                0, 5
            ) == 0) begin
          ins_valid[l] = 1;
          ins_key[l*KEY_W+:KEY_W] = 32'(pick(0, 200));
          ins_count[l*CNT_W+:CNT_W] = CNT_W'(pick(1, 9));
          ins_cell[l*`ATK_CELL_W+:`ATK_CELL_W] = `ATK_CELL_W'(pick(0, 1023));
          ins_tq[l*`ATK_TQ_W+:`ATK_TQ_W] = `ATK_TQ_W'(cycle);
          room--;
        end
      end

      // model update, in the DUT's order within a cycle
      for (int l = 0; l < LINES; l++) begin
        valid_count[l] = 0;
        if (end_valid[l]) begin
          foreach (sorted[i]) begin
            if (sorted[i].arriving && sorted[i].line == l)
              valid_count[l] = end_trunc[l] ? pick(0, sorted[i].count) : sorted[i].count;
          end
          foreach (stage[i]) begin
            if (stage[i].arriving && stage[i].line == l)
              valid_count[l] = end_trunc[l] ? pick(0, stage[i].count) : stage[i].count;
          end
          foreach (feed[i]) begin
            if (feed[i].arriving && feed[i].line == l)
              valid_count[l] = end_trunc[l] ? pick(0, feed[i].count) : feed[i].count;
          end
          end_count[l*CNT_W+:CNT_W] = CNT_W'(valid_count[l]);
        end
      end

      // entries seen by last cycle's queries take this cycle's ends and session change
      for (int p = 0; p < LINES; p++) begin
        asked[p][1] = asked[p][0];
        asked_valid[p][1] = asked_valid[p][0];
        asked_key[p][1] = asked_key[p][0];
        if (clear) asked[p][1].delete();
        for (int i = 0; i < asked[p][1].size(); i++) begin
          if (end_valid[asked[p][1][i].line] && asked[p][1][i].arriving) begin
            asked[p][1][i].count = valid_count[asked[p][1][i].line];
            asked[p][1][i].arriving = 0;
          end
          if (age) asked[p][1][i].old = 1;
        end
      end
      // this cycle's queries see the entries at its start, less a popped head, with its ends
      for (int p = 0; p < LINES; p++) begin
        asked_valid[p][0] = query_valid[p];
        asked_key[p][0]   = 32'(query_first[p*KEY_W+:KEY_W] - key_base);
        asked[p][0].delete();
        if (query_valid[p] && !age && !clear) begin
          foreach (sorted[i]) if (!(pop && i == 0)) asked[p][0].push_back(sorted[i]);
          foreach (stage[i]) asked[p][0].push_back(stage[i]);
          foreach (feed[i]) asked[p][0].push_back(feed[i]);
          for (int i = 0; i < asked[p][0].size(); i++) begin
            if (end_valid[asked[p][0][i].line] && asked[p][0][i].arriving) begin
              asked[p][0][i].count = valid_count[asked[p][0][i].line];
              asked[p][0][i].arriving = 0;
            end
          end
        end
      end
      three_asked[1] = three_asked[0];
      three_asked[0] = query_valid == 3'b111;

      // the DUT's head of the next cycle
      head_known = !clear;
      head_coming = pop ? (head_from_stage[1] ? stage_key : next_key) :
          (head_from_stage[0] ? stage_key : head_key);
      if (head_from_stage != 2'b00) stage_heads++;

      if (clear) begin
        sorted.delete();
        stage.delete();
        feed.delete();
      end else begin
        for (int l = 0; l < LINES; l++) begin
          if (end_valid[l]) begin
            ends_seen++;
            foreach (sorted[i]) begin
              if (sorted[i].arriving && sorted[i].line == l) begin
                sorted[i].count = valid_count[l];
                sorted[i].arriving = 0;
                sorted[i].trunc = end_trunc[l];
              end
            end
            foreach (stage[i]) begin
              if (stage[i].arriving && stage[i].line == l) begin
                stage[i].count = valid_count[l];
                stage[i].arriving = 0;
                stage[i].trunc = end_trunc[l];
              end
            end
            foreach (feed[i]) begin
              if (feed[i].arriving && feed[i].line == l) begin
                feed[i].count = valid_count[l];
                feed[i].arriving = 0;
                feed[i].trunc = end_trunc[l];
              end
            end
          end
        end
        if (pop) begin
          void'(sorted.pop_front());
          pops++;
        end
        if (drain) model_insert(stage.pop_front());
        while (feed.size() != 0) stage.push_back(feed.pop_front());
        if (age) begin
          ages_seen++;
          foreach (sorted[i]) sorted[i].old = 1;
          foreach (stage[i]) stage[i].old = 1;
        end
        for (int l = 0; l < LINES; l++) begin
          if (ins_valid[l]) begin
            entry_t e;
            e.old = 0;
            e.key = ins_key[l*KEY_W+:KEY_W];
            e.count = ins_count[l*CNT_W+:CNT_W];
            e.cell_number = ins_cell[l*`ATK_CELL_W+:`ATK_CELL_W];
            e.tq = ins_tq[l*`ATK_TQ_W+:`ATK_TQ_W];
            e.line = l;
            e.arriving = 1;
            e.trunc = 0;
            feed.push_back(e);
          end
        end
      end

    end
  endtask

  initial begin
    quiet();
    query_first = '0;
    key_base = '0;
    ins_key = '0;
    ins_count = '0;
    ins_cell = '0;
    ins_tq = '0;
    end_count = '0;
    for (int p = 0; p < LINES; p++) begin
      asked_valid[p] = '{0, 0};
      asked_key[p]   = '{0, 0};
    end
    repeat (4) @(posedge clk);
    #0.1 rst = 0;

    directed_cases();
    if (errors != 0) $display("directed cases: %0d errors", errors);
    random_traffic();

    if (pops < 1000 || queries_hit < 3000 || same_cycle_hits < 500 || ends_seen < 1000 ||
        ages_seen == 0 || stage_heads < 100)
      fail($sformatf(
           "too little exercised: %0d releases, %0d hits, %0d hits of three-line cycles, %0d ends, %0d ages, %0d heads from the stage",
           pops,
           queries_hit,
           same_cycle_hits,
           ends_seen,
           ages_seen,
           stage_heads
           ));
    $display(
        "%0d releases, %0d coverage hits (%0d of three-line cycles), %0d ends, %0d session ages, %0d heads from the stage",
        pops, queries_hit, same_cycle_hits, ends_seen, ages_seen, stage_heads);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
