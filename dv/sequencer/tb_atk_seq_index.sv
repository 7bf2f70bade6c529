// Held index testbench: random inserts, ends, releases and coverage queries against a sorted list.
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

  logic clear, age, pop, query_valid;
  logic [2:0] ins_valid, end_valid, end_trunc;
  logic [3*KEY_W-1:0] ins_key;
  logic [3*CNT_W-1:0] ins_count, end_count;
  logic [3*`ATK_CELL_W-1:0] ins_cell;
  logic [3*`ATK_TQ_W-1:0] ins_tq;
  logic [KEY_W-1:0] query_key;
  logic cover_hit;
  logic [CNT_W-1:0] cover_extent;
  logic head_valid, head_old, head_arriving, head_trunc, stage_empty;
  logic [KEY_W-1:0] head_key;
  logic [CNT_W-1:0] head_count;
  logic [`ATK_CELL_W-1:0] head_cell;
  logic [`ATK_TQ_W-1:0] head_tq;
  logic [1:0] head_line;
  logic [6:0] used;

  atk_seq_index #(
      .DEPTH(DEPTH),
      .KEY_W(KEY_W)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .age          (age),
      .ins_valid    (ins_valid),
      .ins_key      (ins_key),
      .ins_count    (ins_count),
      .ins_cell     (ins_cell),
      .ins_tq       (ins_tq),
      .end_valid    (end_valid),
      .end_count    (end_count),
      .end_trunc    (end_trunc),
      .pop          (pop),
      .query_valid  (query_valid),
      .query_key    (query_key),
      .cover_hit    (cover_hit),
      .cover_extent (cover_extent),
      .head_valid   (head_valid),
      .head_old     (head_old),
      .head_key     (head_key),
      .head_count   (head_count),
      .head_cell    (head_cell),
      .head_tq      (head_tq),
      .head_line    (head_line),
      .head_arriving(head_arriving),
      .head_trunc   (head_trunc),
      .stage_empty  (stage_empty),
      .used         (used)
  );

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
  int errors = 0;
  int rng = 7;
  bit query_pipe_valid[2];
  bit query_pipe_hit[2];
  int query_pipe_extent[2];
  int pops = 0, queries_hit = 0, ends_seen = 0, ages_seen = 0;

  function automatic int pick(int low, int high);
    rng = rng * 1103515245 + 12345;
    return low + int'((rng >>> 8) & 32'h7fffff) % (high - low + 1);
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0t: %s", $time, text);
  endfunction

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
    return 0;
  endfunction

  function automatic void model_cover(longint unsigned key, output bit hit, output int extent);
    hit = 0;
    extent = 0;
    foreach (sorted[i]) begin
      if (!sorted[i].old && key >= sorted[i].key && key < sorted[i].key + sorted[i].count) begin
        hit = 1;
        if (int'(sorted[i].key + sorted[i].count - key) > extent)
          extent = int'(sorted[i].key + sorted[i].count - key);
      end
    end
    foreach (stage[i]) begin
      if (!stage[i].old && key >= stage[i].key && key < stage[i].key + stage[i].count) begin
        hit = 1;
        if (int'(stage[i].key + stage[i].count - key) > extent)
          extent = int'(stage[i].key + stage[i].count - key);
      end
    end
  endfunction

  // CHECKS OF THE STATE AT THE START OF A CYCLE
  task automatic check_state();
    if (used != 7'(sorted.size() + stage.size()))
      fail($sformatf("used %0d, expected %0d", used, sorted.size() + stage.size()));
    if (stage_empty != (stage.size() == 0)) fail("stage empty flag");
    if (head_valid != (sorted.size() != 0)) fail("head valid");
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

  // STIMULUS
  initial begin
    int window;
    clear = 0;
    age = 0;
    pop = 0;
    query_valid = 0;
    query_key = '0;
    ins_valid = '0;
    ins_key = '0;
    ins_count = '0;
    ins_cell = '0;
    ins_tq = '0;
    end_valid = '0;
    end_count = '0;
    end_trunc = '0;
    query_pipe_valid = '{0, 0};
    repeat (4) @(posedge clk);
    #0.1 rst = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit drain;
      bit hit;
      int extent;
      int room;
      window = (cycle / 5000) % 2 == 0 ? DEPTH : 6;
      @(negedge clk);
      check_state();

      // coverage result of two cycles back
      if (query_pipe_valid[1]) begin
        if (cover_hit != query_pipe_hit[1] || (cover_hit && cover_extent != CNT_W'(query_pipe_extent[1])))
          fail($sformatf(
               "cover hit %0d extent %0d, expected %0d extent %0d",
               cover_hit,
               cover_extent,
               query_pipe_hit[1],
               query_pipe_extent[1]
               ));
        if (cover_hit) queries_hit++;
      end

      // inputs of this cycle
      clear = (pick(0, 9999) == 0);
      age = !clear && (pick(0, 1999) == 0);
      pop = !clear && sorted.size() != 0 && stage.size() == 0 && pick(0, 99) < 28;
      query_valid = !clear && pick(0, 1) == 1;
      query_key = 32'(pick(0, 220));
      end_valid = '0;
      ins_valid = '0;
      for (int l = 0; l < LINES; l++) begin
        if (!clear && line_arriving(l) && pick(0, 3) == 0) begin
          end_valid[l] = 1;
          end_trunc[l] = pick(0, 3) == 0;
        end
      end
      drain = stage.size() != 0 && (sorted.size() != DEPTH || pop);
      room  = window - (sorted.size() + stage.size());
      for (int l = 0; l < LINES; l++) begin
        if (!clear && !line_arriving(
                l
            ) && !end_valid[l] && room > 0 && stage.size() - int'(drain) + $countones(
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
      model_cover(query_key, hit, extent);
      query_pipe_valid[1] = query_pipe_valid[0];
      query_pipe_hit[1] = query_pipe_hit[0];
      query_pipe_extent[1] = query_pipe_extent[0];
      query_pipe_valid[0] = query_valid;
      query_pipe_hit[0] = hit;
      query_pipe_extent[0] = extent;

      if (clear) begin
        sorted.delete();
        stage.delete();
        query_pipe_valid = '{0, 0};
        continue;
      end
      for (int l = 0; l < LINES; l++) begin
        if (end_valid[l]) begin
          int valid_count;
          ends_seen++;
          foreach (sorted[i]) begin
            if (sorted[i].arriving && sorted[i].line == l) begin
              valid_count = end_trunc[l] ? pick(0, sorted[i].count) : sorted[i].count;
              sorted[i].count = valid_count;
              sorted[i].arriving = 0;
              sorted[i].trunc = end_trunc[l];
            end
          end
          foreach (stage[i]) begin
            if (stage[i].arriving && stage[i].line == l) begin
              valid_count = end_trunc[l] ? pick(0, stage[i].count) : stage[i].count;
              stage[i].count = valid_count;
              stage[i].arriving = 0;
              stage[i].trunc = end_trunc[l];
            end
          end
          end_count[l*CNT_W+:CNT_W] = CNT_W'(valid_count);
        end
      end
      if (pop) begin
        void'(sorted.pop_front());
        pops++;
      end
      if (drain) model_insert(stage.pop_front());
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
          stage.push_back(e);
        end
      end
    end

    if (pops < 1000 || queries_hit < 1000 || ends_seen < 1000 || ages_seen == 0)
      fail($sformatf(
           "too little exercised: %0d releases, %0d hits, %0d ends, %0d ages",
           pops,
           queries_hit,
           ends_seen,
           ages_seen
           ));
    $display("%0d releases, %0d coverage hits, %0d ends, %0d session ages", pops, queries_hit,
             ends_seen, ages_seen);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
