module atk_seq_window_chk #(
    parameter int DEPTH   = 80,
    parameter int ENTRY_W = 7
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   front_ctx,
    input logic [      DEPTH-1:0] entry_used,
    input logic [      DEPTH-1:0] entry_ctx,
    input logic [      DEPTH-1:0] entry_ready,
    input logic [      DEPTH-1:0] entry_leaving,
    input logic [   DEPTH*33-1:0] entry_key,
    input logic [            2:0] insert,
    input logic [  3*ENTRY_W-1:0] insert_id,
    input logic [      DEPTH-1:0] win,
    input logic [      DEPTH-1:0] first_hot,
    input logic [            6:0] slots,
    input logic                   lowest_valid,
    input logic [           32:0] lowest_key
);

  localparam int K_W = 33;

  // START ORDER
  // Kept here from the inserts, apart from the design's stamps.
  longint unsigned order_of[DEPTH];
  longint unsigned next_order;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_order <= 0;
    end else begin
      automatic longint unsigned order = next_order;
      for (int line = 0; line < 3; line++) begin
        if (insert[line]) begin
          order_of[insert_id[line*ENTRY_W+:ENTRY_W]] <= order;
          order++;
        end
      end
      next_order <= order;
    end
  end

  function automatic logic below(logic [K_W-1:0] left, logic [K_W-1:0] right);
    logic [K_W-1:0] difference = left - right;
    return difference[K_W-1];
  endfunction

  // REFERENCE
  logic [DEPTH-1:0] expected_win;
  logic [DEPTH-1:0] expected_first;
  logic [K_W-1:0] expected_key;
  int expected_slots;

  always_comb begin
    int best;
    int first;
    logic [K_W-1:0] key;
    best = -1;
    first = -1;
    expected_first = '0;
    expected_win = '0;
    expected_key = '0;
    expected_slots = 0;
    for (int id = 0; id < DEPTH; id++) begin
      if (entry_used[id] && !entry_ready[id] && !entry_leaving[id] && entry_ctx[id] == front_ctx) begin
        key = entry_key[id*K_W+:K_W];
        if (best < 0 || below(key, entry_key[best*K_W+:K_W]) ||
            key == entry_key[best*K_W+:K_W] && order_of[id] < order_of[best])
          best = id;
        if (first < 0 || order_of[id] < order_of[first]) first = id;
      end
    end
    if (first >= 0) expected_first[first] = 1'b1;
    if (best >= 0) begin
      expected_win[best] = 1'b1;
      expected_key = entry_key[best*K_W+:K_W];
    end

    // slots: distinct first numbers of each context
    for (int id = 0; id < DEPTH; id++) begin
      automatic bit first = 1'b1;
      if (!entry_used[id] || entry_ready[id] || entry_leaving[id]) continue;
      for (int other = 0; other < id; other++) begin
        if (entry_used[other] && !entry_ready[other] && !entry_leaving[other] &&
            entry_ctx[other] == entry_ctx[id] && entry_key[other*K_W+:K_W] == entry_key[id*K_W+:K_W])
          first = 1'b0;
      end
      if (first) expected_slots++;
    end
  end

  a_lowest_entry :
  assert property (@(posedge clk) disable iff (rst) win == expected_win)
  else $error("lowest held entry %h, expected %h", win, expected_win);

  a_lowest_key :
  assert property (@(posedge clk) disable iff (rst)
      lowest_valid == (expected_win != 0) && (!lowest_valid || lowest_key == expected_key))
  else $error("lowest held key %0d", lowest_key);

  a_first_entry :
  assert property (@(posedge clk) disable iff (rst) first_hot == expected_first)
  else $error("first held entry %h, expected %h", first_hot, expected_first);

  a_slots :
  assert property (@(posedge clk) disable iff (rst) int'(slots) == expected_slots)
  else $error("window slots %0d, distinct waiting first numbers %0d", slots, expected_slots);

endmodule

bind atk_seq_window atk_seq_window_chk #(
    .DEPTH  (DEPTH),
    .ENTRY_W(ENTRY_W)
) u_atk_seq_window_chk (
    .clk          (clk),
    .rst          (rst),
    .front_ctx    (front_ctx),
    .entry_used   (entry_used),
    .entry_ctx    (entry_ctx),
    .entry_ready  (entry_ready),
    .entry_leaving(entry_leaving),
    .entry_key    (entry_key),
    .insert       (insert),
    .insert_id    (insert_id),
    .win          (win),
    .first_hot    (first_hot),
    .slots        (slots),
    .lowest_valid (lowest_valid),
    .lowest_key   (lowest_key)
);
