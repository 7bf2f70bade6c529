// Run end R of each context and the settled run that each index entry starts.
`include "atk_defs.vh"

module atk_seq_run #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 feed_enable,
    input  wire [         65:0] expected_key,
    input  wire                 front_ctx,
    input  wire                 init_valid,
    input  wire                 init_ctx,
    input  wire                 init_other,        // the other context too, at key zero
    input  wire [         32:0] init_key,
    // index entries
    input  wire [    DEPTH-1:0] entry_used,
    input  wire [    DEPTH-1:0] entry_ctx,
    input  wire [ DEPTH*33-1:0] entry_key,
    output wire [ DEPTH*33-1:0] entry_reach,       // end of the settled run from the first number
    output wire [    DEPTH-1:0] entry_covered,     // the first number is settled
    // inserts of this cycle
    input  wire [          2:0] insert_valid,
    input  wire [3*ENTRY_W-1:0] insert_id,
    input  wire [          2:0] insert_ctx,
    input  wire [          2:0] insert_covered,    // first number already settled
    input  wire [         98:0] insert_reach,
    // messages, two cycles after the port
    input  wire [          2:0] msg_valid,
    input  wire [          2:0] msg_ctx,
    input  wire [         98:0] msg_key,
    input  wire [          2:0] msg_settle,        // the stage's message belongs to an entry
    // losses of this cycle on the front context
    input  wire                 loss_valid,
    input  wire [         32:0] loss_run,          // R after a start's or a refusal's loss
    input  wire                 timer_loss_valid,
    input  wire [         32:0] timer_loss_to,
    // R + 1 of each context
    output wire [         65:0] run_key,           // after the messages of the start stage
    output wire [         65:0] run_next_key,      // of the next cycle
    output reg  [          1:0] run_steady         // R + 1 takes no step in this cycle
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;

  `include "atk_seq_key.vh"

  // MESSAGE STAGE
  reg [LINES-1:0] msg_valid_reg;
  reg [LINES-1:0] msg_ctx_reg;
  reg [K_W-1:0] msg_key_reg[0:LINES-1];

  always @(posedge clk) begin : message_stage
    integer line;
    msg_valid_reg <= rst || !feed_enable ? {LINES{1'b0}} : msg_valid;
    msg_ctx_reg   <= msg_ctx;
    for (line = 0; line < LINES; line = line + 1) msg_key_reg[line] <= msg_key[line*K_W+:K_W];
  end

  wire [LINES-1:0] settle = msg_valid_reg & msg_settle;

  // ENTRY RUNS
  // An entry's run ends at the highest number that every number from its
  // first is settled up to, or one below its first. Runs above R grow only
  // where a message settles the number after their end.
  reg [K_W-1:0] reach_reg[0:DEPTH-1];
  reg [DEPTH-1:0] covered_reg;  // the first number is settled

  assign entry_covered = covered_reg;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_reach
      assign entry_reach[slot*K_W+:K_W] = reach_reg[slot];
    end
  endgenerate

  // run that starts right after a settled number, before this cycle
  function automatic [K_W-1:0] run_from;
    input [K_W-1:0] key;  // first number of the run
    input ctx;
    input [DEPTH-1:0] used;
    input [DEPTH-1:0] ctxs;
    input [DEPTH*K_W-1:0] keys;
    input [DEPTH-1:0] covered;
    input [DEPTH*K_W-1:0] reaches;
    integer id;
    reg hit;
    reg [K_W-1:0] reach;
    begin
      hit   = 1'b0;
      reach = {K_W{1'b0}};
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (used[id] && ctxs[id] == ctx && covered[id] && keys[id*K_W+:K_W] == key) begin
          hit   = 1'b1;
          reach = reach | reaches[id*K_W+:K_W];
        end
      end
      run_from = hit ? reach : key - 1'b1;
    end
  endfunction

  // Copies share their first number and so their run, and the OR of the
  // runs found is that run.
  reg [DEPTH*K_W-1:0] reach_flat;

  always @(*) begin : flatten
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) reach_flat[id*K_W+:K_W] = reach_reg[id];
  end

  // a run end after the messages of this cycle
  function automatic [K_W-1:0] extend_end;
    input [K_W-1:0] run_end;
    input ctx;
    input [LINES-1:0] settles;
    input [LINES-1:0] ctxs;
    input [LINES*K_W-1:0] keys;
    input [LINES*K_W-1:0] joined;
    integer line;
    begin
      extend_end = run_end;
      for (line = 0; line < LINES; line = line + 1) begin
        if (settles[line] && ctxs[line] == ctx && run_end + 1'b1 == keys[line*K_W+:K_W])
          extend_end = joined[line*K_W+:K_W];
      end
    end
  endfunction

  function automatic grows;
    input [K_W-1:0] run_end;
    input ctx;
    input [LINES-1:0] settles;
    input [LINES-1:0] ctxs;
    input [LINES*K_W-1:0] keys;
    integer line;
    begin
      grows = 1'b0;
      for (line = 0; line < LINES; line = line + 1) begin
        if (settles[line] && ctxs[line] == ctx && run_end + 1'b1 == keys[line*K_W+:K_W]) grows = 1'b1;
      end
    end
  endfunction

  reg [K_W-1:0] after_key[0:LINES-1];
  reg [K_W-1:0] joined_end[0:LINES-1];
  reg [LINES*K_W-1:0] keys_flat;
  reg [LINES*K_W-1:0] joined_flat;

  always @(*) begin : flatten_lines
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      keys_flat[line*K_W+:K_W]   = msg_key_reg[line];
      joined_flat[line*K_W+:K_W] = joined_end[line];
    end
  end

  // MESSAGE RUNS
  // A message that settles a new number s joins the run ending at s - 1
  // to the run from s + 1, and so on through the other messages of the
  // cycle. The run after each message's number is looked up in the cycle
  // before its stage, and brought up to date with that cycle's messages.
  reg [K_W-1:0] after_early_reg[0:LINES-1];
  reg [LINES-1:0] settle_last_reg;
  reg [LINES-1:0] ctx_last_reg;
  reg [LINES*K_W-1:0] keys_last_reg;
  reg [LINES*K_W-1:0] joined_last_reg;

  always @(posedge clk) begin : lookup_ahead
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      after_early_reg[line] <= run_from(msg_key[line*K_W+:K_W] + 1'b1, msg_ctx[line], entry_used, entry_ctx, entry_key,
                                        covered_reg, reach_flat);
    end
    settle_last_reg <= rst ? {LINES{1'b0}} : settle;
    ctx_last_reg <= msg_ctx_reg;
    keys_last_reg <= keys_flat;
    joined_last_reg <= joined_flat;
  end

  always @(*) begin : message_runs
    integer line;
    integer other;
    integer pass;
    reg [K_W-1:0] value;
    for (line = 0; line < LINES; line = line + 1) begin
      after_key[line] = extend_end(after_early_reg[line], msg_ctx_reg[line], settle_last_reg, ctx_last_reg,
                                   keys_last_reg, joined_last_reg);
    end
    for (line = 0; line < LINES; line = line + 1) begin
      value = after_key[line];
      for (pass = 0; pass < LINES - 1; pass = pass + 1) begin
        for (other = 0; other < LINES; other = other + 1) begin
          if (settle[other] && msg_ctx_reg[other] == msg_ctx_reg[line] && value + 1'b1 == msg_key_reg[other])
            value = after_key[other];
        end
      end
      joined_end[line] = value;
    end
  end

  always @(posedge clk) begin : entry_runs
    integer id;
    integer line;
    reg [ENTRY_W-1:0] entry;
    for (id = 0; id < DEPTH; id = id + 1) begin
      reach_reg[id] <= extend_end(reach_reg[id], entry_ctx[id], settle, msg_ctx_reg, keys_flat, joined_flat);
      if (grows(reach_reg[id], entry_ctx[id], settle, msg_ctx_reg, keys_flat)) covered_reg[id] <= 1'b1;
    end

    // inserts start from the run their first number already has
    for (line = 0; line < LINES; line = line + 1) begin
      entry = insert_id[line*ENTRY_W+:ENTRY_W];
      if (insert_valid[line]) begin
        reach_reg[entry] <= extend_end(
            insert_reach[line*K_W+:K_W], insert_ctx[line], settle, msg_ctx_reg, keys_flat, joined_flat
        );
        covered_reg[entry] <= insert_covered[line] || grows(
            insert_reach[line*K_W+:K_W], insert_ctx[line], settle, msg_ctx_reg, keys_flat
        );
      end
    end
  end

  // RUN ENDS
  // R moves past the losses of the cycle and then past the numbers its
  // messages settle, each with the runs they join.
  reg [K_W-1:0] run_reg[0:1];  // R + 1
  reg [K_W-1:0] run_next[0:1];
  reg [K_W-1:0] timer_run;
  reg [1:0] run_moved;  // without the timer's loss, which waits for a steady run

  reg [K_W-1:0] run_base[0:1];  // R after the start stage's loss

  always @(*) begin : run_bases
    integer ctx;
    reg [K_W-1:0] value;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      value = run_reg[ctx] - 1'b1;
      if (below_key(value + 1'b1, expected_key[ctx*K_W+:K_W])) value = expected_key[ctx*K_W+:K_W] - 1'b1;
      if (front_ctx == ctx[0] && loss_valid && below_key(value, loss_run)) value = loss_run;
      run_base[ctx]  = value;
      run_moved[ctx] = extend_end(value, ctx[0], settle, msg_ctx_reg, keys_flat, joined_flat) + 1'b1 != run_reg[ctx];
    end
  end

  always @(*) begin : run_ends
    integer ctx;
    reg [K_W-1:0] value;
    timer_run = run_from(timer_loss_to, front_ctx, entry_used, entry_ctx, entry_key, covered_reg, reach_flat);
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      value = run_base[ctx];
      if (front_ctx == ctx[0] && timer_loss_valid && below_key(value, timer_run)) value = timer_run;
      run_next[ctx] = extend_end(value, ctx[0], settle, msg_ctx_reg, keys_flat, joined_flat) + 1'b1;
    end
  end

  always @(posedge clk) begin : run_update
    integer ctx;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      if (init_valid && init_ctx == ctx[0]) run_reg[ctx] <= init_key;
      else if (init_other) run_reg[ctx] <= {K_W{1'b0}};
      else if (rst || !feed_enable) run_reg[ctx] <= expected_key[ctx*K_W+:K_W];
      else run_reg[ctx] <= run_next[ctx];
    end
  end

  assign run_key = {run_reg[1], run_reg[0]};
  assign run_next_key = {run_next[1], run_next[0]};

  always @(*) begin : outputs
    integer ctx;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      run_steady[ctx] = !run_moved[ctx];
    end
  end

endmodule
