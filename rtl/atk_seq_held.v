// Held packets of one feed: the index, its coverage queries and the head's distance to expected.
`include "atk_defs.vh"

module atk_seq_held #(
    parameter integer SEQ_W = 64,
    parameter integer REL_W = 20,
    parameter integer IDX_W = 32
) (
    input wire clk,
    input wire rst,
    input wire reorder_on,
    input wire flush,
    input wire session_change,
    input wire [SEQ_W-1:0] expected,
    input wire [SEQ_W-1:0] key_base,
    // coverage queries of packets two stages before the decision
    input wire [2:0] early_pkt,
    input wire [3*SEQ_W-1:0] early_seq,
    // index updates of the decision and the release step
    input wire [2:0] new_valid,
    input wire [2:0] end_valid,
    input wire [3*`ATK_CNT16_W-1:0] end_count,
    input wire [2:0] end_trunc,
    input wire pop,
    input wire look_ahead,
    input wire signed [IDX_W-1:0] look_ahead_dist,
    // each line's packet, from the cycle after its start
    input wire [3*IDX_W-1:0] line_keys,
    input wire [3*`ATK_CNT16_W-1:0] line_counts,
    input wire [3*`ATK_CELL_W-1:0] line_cells,
    input wire [3*`ATK_TQ_W-1:0] line_times,
    // answers
    output wire [2:0] cover_hit,
    output wire [3*`ATK_CNT16_W-1:0] cover_extent,
    // head and the entry behind it
    output wire head_valid,
    output wire head_old,
    output wire head_live,  // the head's keys count from key_base
    output wire [IDX_W-1:0] head_key,
    output wire [`ATK_CNT16_W-1:0] head_count,
    output wire [`ATK_CELL_W-1:0] head_cell,
    output wire [`ATK_TQ_W-1:0] head_tq,
    output wire [1:0] head_line,
    output wire head_arriving,
    output wire head_trunc,
    output wire next_valid,
    output wire next_old,
    output wire [IDX_W-1:0] next_key,
    output wire stage_empty,
    output wire moved,
    output wire [6:0] used,
    // the head measured against expected
    output wire signed [IDX_W-1:0] head_ahead,  // head first number minus expected
    output wire signed [REL_W-1:0] held_dist,  // the same, saturated
    output wire [SEQ_W-1:0] head_number,
    output wire [3*IDX_W-1:0] head_rel,  // head first number minus each line's
    output wire [2:0] head_before,  // the head started before the line's packet
    output wire claim_valid,
    output wire [`ATK_CNT16_W-1:0] claim_count
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer KEY_W = (SEQ_W < 32) ? SEQ_W : 32;

  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};

  `include "atk_seq_key.vh"

  // index key back to a number
  function automatic [SEQ_W-1:0] key_number;
    input [IDX_W-1:0] key;
    integer b;
    begin
      for (b = 0; b < SEQ_W; b = b + 1) key_number[b] = (b < IDX_W) ? key[b%IDX_W] : 1'b0;
    end
  endfunction

  // COVERAGE QUERY
  // Every line with a packet two stages before the decision asks the index,
  // so the answers come with the decisions. The index takes the session base
  // off the number itself.
  reg [LINES*IDX_W-1:0] query_first;

  always @(*) begin : query_numbers
    integer i;
    for (i = 0; i < LINES; i = i + 1)
    query_first[i*IDX_W+:IDX_W] = index_key(early_seq[i*SEQ_W+:SEQ_W]);
  end

  // INDEX
  wire [1:0] head_from_stage;
  wire [IDX_W-1:0] stage_key;

  atk_seq_index #(
      .DEPTH   (64),
      .KEY_W   (IDX_W),
      .NUMBER_W(KEY_W)
  ) u_index (
      .clk            (clk),
      .rst            (rst),
      .clear          (1'b0),
      .age            (session_change),
      .new_valid      (new_valid),
      .line_key       (line_keys),
      .line_count     (line_counts),
      .line_cell      (line_cells),
      .line_tq        (line_times),
      .end_valid      (end_valid),
      .end_count      (end_count),
      .end_trunc      (end_trunc),
      .pop            (pop),
      .query_valid    (early_pkt),
      .query_first    (query_first),
      .key_base       (index_key(key_base)),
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

  assign head_live = head_valid && head_old == flush;

  // HEAD DISTANCE
  // The register follows the head of the next cycle, after a pop or a drain
  // that puts a new entry first, so the head's count and distance always
  // belong to one packet. It is measured against the expected number of this
  // cycle, except after a release, where the look-ahead already counts the
  // release step. A move of expected by the decision shows a cycle later.
  reg signed [IDX_W-1:0] head_ahead_reg;
  reg [SEQ_W-1:0] head_number_reg;
  wire [IDX_W-1:0] expected_key = index_key(expected - key_base);
  wire signed [IDX_W-1:0] keep_dist = head_key - expected_key;
  wire signed [IDX_W-1:0] next_dist = next_key - expected_key;
  wire signed [IDX_W-1:0] stage_dist = stage_key - expected_key;
  wire [IDX_W-1:0] next_head_key = pop ? (head_from_stage[1] ? stage_key : next_key) :
      (head_from_stage[0] ? stage_key : head_key);

  always @(posedge clk) begin : head_distance
    if (look_ahead && !session_change) head_ahead_reg <= look_ahead_dist;
    else if (pop) head_ahead_reg <= head_from_stage[1] ? stage_dist : next_dist;
    else head_ahead_reg <= head_from_stage[0] ? stage_dist : keep_dist;
    head_number_reg <= key_base + key_number(next_head_key);
  end

  assign head_ahead = head_ahead_reg;
  assign held_dist = (head_ahead_reg > $signed(
      {{(IDX_W - REL_W + 1) {1'b0}}, REL_MAX[REL_W-2:0]}
  )) ? REL_MAX : head_ahead_reg[REL_W-1:0];
  assign head_number = head_number_reg;

  // HEAD CLAIM
  // The head's first number is kept relative to each line's packet, which
  // holds while an owner delivers, so the owner finds the head's range by
  // message index. The terms are a cycle late after the head changes.
  reg [LINES*TQ_W-1:0] head_started;  // head packet time minus the line's, modulo 2^40
  reg [3*IDX_W-1:0] head_rel_reg;
  reg [LINES-1:0] head_before_reg;
  reg [CNT_W-1:0] claim_count_reg;
  reg claim_valid_reg;

  always @(*) begin : head_age
    integer i;
    for (i = 0; i < LINES; i = i + 1)
    head_started[i*TQ_W+:TQ_W] = head_tq - line_times[i*TQ_W+:TQ_W];
  end

  always @(posedge clk) begin : head_relative
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      head_rel_reg[i*IDX_W+:IDX_W] <= head_key - line_keys[i*IDX_W+:IDX_W];
      head_before_reg[i] <= head_started[i*TQ_W+TQ_W-1] || head_started[i*TQ_W+:TQ_W] == {TQ_W{1'b0}};
    end
    claim_count_reg <= head_count;
    if (rst) claim_valid_reg <= 1'b0;
    else claim_valid_reg <= reorder_on && head_live;
  end

  assign head_rel = head_rel_reg;
  assign head_before = head_before_reg;
  assign claim_count = claim_count_reg;
  assign claim_valid = claim_valid_reg;

endmodule
