// Scan trees of one feed's packet index: head, lowest held entry, an entry to pass.
`include "atk_defs.vh"

module atk_seq_scan #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                front_ctx,
    input  wire                changed,      // entries or E changed in this cycle
    input  wire [   DEPTH-1:0] used,
    input  wire [   DEPTH-1:0] ctx,
    input  wire [   DEPTH-1:0] reached,
    input  wire [   DEPTH-1:0] passed,
    input  wire [   DEPTH-1:0] ended,
    input  wire [   DEPTH-1:0] ready,
    input  wire [DEPTH*33-1:0] keys,
    input  wire [DEPTH*24-1:0] stamps,
    output reg                 head_valid,
    output reg  [ ENTRY_W-1:0] head_id,
    output reg                 above_valid,  // an entry above the expected number
    output reg  [        32:0] above_key,    // lowest first number above it
    output reg  [ ENTRY_W-1:0] reveal_id,    // earliest arrival above it
    output reg                 pass_valid,
    output reg  [ ENTRY_W-1:0] pass_id,
    output reg                 front_empty,  // no entry of the front context
    output wire                scan_busy     // entries changed since the scan
);

  localparam integer K_W = 33;
  localparam integer STAMP_W = 24;
  localparam integer GROUP = 8;
  localparam integer GROUPS = (DEPTH + GROUP - 1) / GROUP;

  `include "atk_seq_key.vh"

  function automatic older;  // stamp left started before stamp right
    input [STAMP_W-1:0] left;
    input [STAMP_W-1:0] right;
    reg [STAMP_W-1:0] difference;
    begin
      difference = left - right;
      older = difference[STAMP_W-1];
    end
  endfunction

  // CANDIDATES
  // A candidate packs what one entry or one group offers each tree, and the
  // two steps merge candidates the same way.
  localparam integer F_FRONT = 0;
  localparam integer F_PASS_ID = F_FRONT + 1;
  localparam integer F_PASS = F_PASS_ID + ENTRY_W;
  localparam integer F_REVEAL_STAMP = F_PASS + 1;
  localparam integer F_REVEAL_ID = F_REVEAL_STAMP + STAMP_W;
  localparam integer F_ABOVE_STAMP = F_REVEAL_ID + ENTRY_W;
  localparam integer F_ABOVE_KEY = F_ABOVE_STAMP + STAMP_W;
  localparam integer F_ABOVE = F_ABOVE_KEY + K_W;
  localparam integer F_HEAD_STAMP = F_ABOVE + 1;
  localparam integer F_HEAD_ID = F_HEAD_STAMP + STAMP_W;
  localparam integer F_HEAD = F_HEAD_ID + ENTRY_W;
  localparam integer CAND_W = F_HEAD + 1;

  function automatic [CAND_W-1:0] merge;  // front candidate, then one behind it
    input [CAND_W-1:0] front;
    input [CAND_W-1:0] behind;
    reg [CAND_W-1:0] result;
    begin
      result = front;
      if (behind[F_HEAD] && (!front[F_HEAD] || older(
              behind[F_HEAD_STAMP+:STAMP_W], front[F_HEAD_STAMP+:STAMP_W]
          ))) begin
        result[F_HEAD] = 1'b1;
        result[F_HEAD_ID+:ENTRY_W] = behind[F_HEAD_ID+:ENTRY_W];
        result[F_HEAD_STAMP+:STAMP_W] = behind[F_HEAD_STAMP+:STAMP_W];
      end
      if (behind[F_ABOVE]) begin
        // copies in start order
        if (!front[F_ABOVE] || below_key(
                behind[F_ABOVE_KEY+:K_W], front[F_ABOVE_KEY+:K_W]
            ) || behind[F_ABOVE_KEY+:K_W] == front[F_ABOVE_KEY+:K_W] && older(
                behind[F_ABOVE_STAMP+:STAMP_W], front[F_ABOVE_STAMP+:STAMP_W]
            )) begin
          result[F_ABOVE_KEY+:K_W] = behind[F_ABOVE_KEY+:K_W];
          result[F_ABOVE_STAMP+:STAMP_W] = behind[F_ABOVE_STAMP+:STAMP_W];
        end
        if (!front[F_ABOVE] || older(behind[F_REVEAL_STAMP+:STAMP_W], front[F_REVEAL_STAMP+:STAMP_W])) begin
          result[F_REVEAL_ID+:ENTRY_W] = behind[F_REVEAL_ID+:ENTRY_W];
          result[F_REVEAL_STAMP+:STAMP_W] = behind[F_REVEAL_STAMP+:STAMP_W];
        end
        result[F_ABOVE] = 1'b1;
      end
      if (behind[F_PASS] && !front[F_PASS]) begin
        result[F_PASS] = 1'b1;
        result[F_PASS_ID+:ENTRY_W] = behind[F_PASS_ID+:ENTRY_W];
      end
      result[F_FRONT] = front[F_FRONT] || behind[F_FRONT];
      merge = result;
    end
  endfunction

  reg [CAND_W-1:0] group_reg[0:GROUPS-1];
  reg [3:0] busy_reg;

  // SCAN
  // The trees run over registered entry flags in two registered steps, a
  // group of eight and then the groups. Results trail the entries by two
  // cycles.
  assign scan_busy = busy_reg != 4'd0;

  always @(posedge clk) begin : scan_groups
    integer group;
    integer member;
    integer id;
    reg front;
    reg [CAND_W-1:0] entry;
    reg [CAND_W-1:0] best;
    for (group = 0; group < GROUPS; group = group + 1) begin
      best = {CAND_W{1'b0}};
      for (member = 0; member < GROUP; member = member + 1) begin
        id = group * GROUP + member;
        if (id < DEPTH) begin
          front = used[id] && ctx[id] == front_ctx;
          entry = {CAND_W{1'b0}};
          entry[F_HEAD] = front && reached[id] && !passed[id];
          entry[F_HEAD_ID+:ENTRY_W] = id[ENTRY_W-1:0];
          entry[F_HEAD_STAMP+:STAMP_W] = stamps[id*STAMP_W+:STAMP_W];
          entry[F_ABOVE] = front && !ready[id];
          entry[F_ABOVE_KEY+:K_W] = keys[id*K_W+:K_W];
          entry[F_ABOVE_STAMP+:STAMP_W] = stamps[id*STAMP_W+:STAMP_W];
          entry[F_REVEAL_ID+:ENTRY_W] = id[ENTRY_W-1:0];
          entry[F_REVEAL_STAMP+:STAMP_W] = stamps[id*STAMP_W+:STAMP_W];
          entry[F_PASS] = used[id] && ended[id] && passed[id];
          entry[F_PASS_ID+:ENTRY_W] = id[ENTRY_W-1:0];
          entry[F_FRONT] = front;
          best = merge(best, entry);
        end
      end
      group_reg[group] <= best;
    end
  end

  always @(posedge clk) begin : scan_total
    integer group;
    reg [CAND_W-1:0] best;
    best = {CAND_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) best = merge(best, group_reg[group]);
    head_valid <= !rst && best[F_HEAD];
    head_id <= best[F_HEAD_ID+:ENTRY_W];
    above_valid <= !rst && best[F_ABOVE];
    above_key <= best[F_ABOVE_KEY+:K_W];
    reveal_id <= best[F_REVEAL_ID+:ENTRY_W];
    pass_valid <= !rst && best[F_PASS];
    pass_id <= best[F_PASS_ID+:ENTRY_W];
    front_empty <= !best[F_FRONT];
  end

  // Releases and passes act only on results that saw every change before them.
  always @(posedge clk) begin
    if (rst) busy_reg <= 4'b1111;
    else busy_reg <= {busy_reg[2:0], changed};
  end

endmodule
