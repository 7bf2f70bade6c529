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
    output reg  [ ENTRY_W-1:0] above_id,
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

  reg [GROUPS-1:0] group_head_valid_reg;
  reg [ENTRY_W-1:0] group_head_id_reg[0:GROUPS-1];
  reg [STAMP_W-1:0] group_head_stamp_reg[0:GROUPS-1];
  reg [GROUPS-1:0] group_above_valid_reg;
  reg [ENTRY_W-1:0] group_above_id_reg[0:GROUPS-1];
  reg [K_W-1:0] group_above_key_reg[0:GROUPS-1];
  reg [STAMP_W-1:0] group_above_stamp_reg[0:GROUPS-1];
  reg [ENTRY_W-1:0] group_reveal_id_reg[0:GROUPS-1];
  reg [STAMP_W-1:0] group_reveal_stamp_reg[0:GROUPS-1];
  reg [GROUPS-1:0] group_pass_valid_reg;
  reg [ENTRY_W-1:0] group_pass_id_reg[0:GROUPS-1];
  reg [GROUPS-1:0] group_front_reg;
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
    reg head_v;
    reg [ENTRY_W-1:0] head_i;
    reg [STAMP_W-1:0] head_s;
    reg above_v;
    reg [ENTRY_W-1:0] above_i;
    reg [K_W-1:0] above_k;
    reg [STAMP_W-1:0] above_s;
    reg [ENTRY_W-1:0] reveal_i;
    reg [STAMP_W-1:0] reveal_s;
    reg pass_v;
    reg [ENTRY_W-1:0] pass_i;
    reg front_v;
    for (group = 0; group < GROUPS; group = group + 1) begin
      head_v   = 1'b0;
      head_i   = {ENTRY_W{1'b0}};
      head_s   = {STAMP_W{1'b0}};
      above_v  = 1'b0;
      above_i  = {ENTRY_W{1'b0}};
      above_k  = {K_W{1'b0}};
      above_s  = {STAMP_W{1'b0}};
      reveal_i = {ENTRY_W{1'b0}};
      reveal_s = {STAMP_W{1'b0}};
      pass_v   = 1'b0;
      pass_i   = {ENTRY_W{1'b0}};
      front_v  = 1'b0;
      for (member = 0; member < GROUP; member = member + 1) begin
        id = group * GROUP + member;
        if (id < DEPTH) begin
          front = used[id] && ctx[id] == front_ctx;
          if (front && reached[id] && !passed[id] && (!head_v || older(stamps[id*STAMP_W+:STAMP_W], head_s))) begin
            head_v = 1'b1;
            head_i = id[ENTRY_W-1:0];
            head_s = stamps[id*STAMP_W+:STAMP_W];
          end
          if (front && !ready[id]) begin
            // copies in start order
            if (!above_v || below_key(
                    keys[id*K_W+:K_W], above_k
                ) || keys[id*K_W+:K_W] == above_k && older(
                    stamps[id*STAMP_W+:STAMP_W], above_s
                )) begin
              above_i = id[ENTRY_W-1:0];
              above_k = keys[id*K_W+:K_W];
              above_s = stamps[id*STAMP_W+:STAMP_W];
            end
            if (!above_v || older(stamps[id*STAMP_W+:STAMP_W], reveal_s)) begin
              reveal_i = id[ENTRY_W-1:0];
              reveal_s = stamps[id*STAMP_W+:STAMP_W];
            end
            above_v = 1'b1;
          end
          if (used[id] && ended[id] && passed[id] && !pass_v) begin
            pass_v = 1'b1;
            pass_i = id[ENTRY_W-1:0];
          end
          if (front) front_v = 1'b1;
        end
      end
      group_head_valid_reg[group] <= head_v;
      group_head_id_reg[group] <= head_i;
      group_head_stamp_reg[group] <= head_s;
      group_above_valid_reg[group] <= above_v;
      group_above_id_reg[group] <= above_i;
      group_above_key_reg[group] <= above_k;
      group_above_stamp_reg[group] <= above_s;
      group_reveal_id_reg[group] <= reveal_i;
      group_reveal_stamp_reg[group] <= reveal_s;
      group_pass_valid_reg[group] <= pass_v;
      group_pass_id_reg[group] <= pass_i;
      group_front_reg[group] <= front_v;
    end
  end

  always @(posedge clk) begin : scan_total
    integer group;
    reg head_v;
    reg [ENTRY_W-1:0] head_i;
    reg [STAMP_W-1:0] head_s;
    reg above_v;
    reg [ENTRY_W-1:0] above_i;
    reg [K_W-1:0] above_k;
    reg [STAMP_W-1:0] above_s;
    reg [ENTRY_W-1:0] reveal_i;
    reg [STAMP_W-1:0] reveal_s;
    reg pass_v;
    reg [ENTRY_W-1:0] pass_i;
    reg front_v;
    head_v   = 1'b0;
    head_i   = {ENTRY_W{1'b0}};
    head_s   = {STAMP_W{1'b0}};
    above_v  = 1'b0;
    above_i  = {ENTRY_W{1'b0}};
    above_k  = {K_W{1'b0}};
    above_s  = {STAMP_W{1'b0}};
    reveal_i = {ENTRY_W{1'b0}};
    reveal_s = {STAMP_W{1'b0}};
    pass_v   = 1'b0;
    pass_i   = {ENTRY_W{1'b0}};
    front_v  = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_head_valid_reg[group] && (!head_v || older(group_head_stamp_reg[group], head_s))) begin
        head_v = 1'b1;
        head_i = group_head_id_reg[group];
        head_s = group_head_stamp_reg[group];
      end
      if (group_above_valid_reg[group]) begin
        if (!above_v || below_key(
                group_above_key_reg[group], above_k
            ) || group_above_key_reg[group] == above_k && older(
                group_above_stamp_reg[group], above_s
            )) begin
          above_i = group_above_id_reg[group];
          above_k = group_above_key_reg[group];
          above_s = group_above_stamp_reg[group];
        end
        if (!above_v || older(group_reveal_stamp_reg[group], reveal_s)) begin
          reveal_i = group_reveal_id_reg[group];
          reveal_s = group_reveal_stamp_reg[group];
        end
        above_v = 1'b1;
      end
      if (group_pass_valid_reg[group] && !pass_v) begin
        pass_v = 1'b1;
        pass_i = group_pass_id_reg[group];
      end
      if (group_front_reg[group]) front_v = 1'b1;
    end
    head_valid <= !rst && head_v;
    head_id <= head_i;
    above_valid <= !rst && above_v;
    above_key <= above_k;
    above_id <= above_i;
    reveal_id <= reveal_i;
    pass_valid <= !rst && pass_v;
    pass_id <= pass_i;
    front_empty <= !front_v;
  end

  // Releases and passes act only on results that saw every change before them.
  always @(posedge clk) begin
    if (rst) busy_reg <= 4'b1111;
    else busy_reg <= {busy_reg[2:0], changed};
  end

endmodule
