// Registered summaries of the packet index for the engine, the release step and the holes.
`include "atk_seq_defs.vh"

module atk_seq_summary #(
    parameter integer DEPTH   = `ATK_SEQ_ENTRIES,
    parameter integer ENTRY_W = `ATK_SEQ_ENTRY_W
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               feed_enable,
    input  wire                               release_ctx,     // the front context
    input  wire                               lowest_ctx,      // context of L
    input  wire [                DEPTH-1:0]   release_mask,    // acted on, not yet shown
    input  wire [                DEPTH-1:0]   entry_used,
    input  wire [                DEPTH-1:0]   entry_ctx,
    input  wire [                DEPTH-1:0]   entry_ended,
    input  wire [                DEPTH-1:0]   entry_slot,
    input  wire [                DEPTH-1:0]   entry_waiting,
    input  wire [                DEPTH-1:0]   entry_ready,
    input  wire [                DEPTH-1:0]   entry_ready_now,
    input  wire [                DEPTH-1:0]   entry_reached,
    input  wire [                DEPTH-1:0]   entry_passed,
    input  wire [          DEPTH*DEPTH-1:0]   entry_older,
    input  wire [ DEPTH*`ATK_SEQ_KEY_W-1:0]   entry_first,
    input  wire [ DEPTH*`ATK_SEQ_KEY_W-1:0]   entry_last,
    output reg                                head_valid,
    output reg  [              ENTRY_W-1:0]   head_entry,
    output reg                                head_ended,
    output reg  [       `ATK_SEQ_KEY_W-1:0]   head_first,
    output reg  [       `ATK_SEQ_KEY_W-1:0]   head_last,
    output reg                                pass_valid,
    output reg  [              ENTRY_W-1:0]   pass_entry,
    output reg  [           `ATK_SQM_W-1:0]   lowest_data,     // L of the front context
    output reg  [   2*`ATK_SEQ_SLOTS_W-1:0]   slots_taken,
    output reg  [                      1:0]   arriving,        // a ready entry not ended
    output reg  [                DEPTH-1:0]   arriving_front,  // the same of the front context, a cycle older
    output reg  [                      1:0]   empty
);

  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer SLOTS_W = `ATK_SEQ_SLOTS_W;
  localparam integer FAN = 4;
  localparam integer GROUPS_A = (DEPTH + FAN - 1) / FAN;
  localparam integer GROUPS_B = (GROUPS_A + FAN - 1) / FAN;  // at most 2 * FAN
  localparam integer COUNT_GROUP = 8;
  localparam integer COUNT_GROUPS = (DEPTH + COUNT_GROUP - 1) / COUNT_GROUP;
  localparam integer PART_W = 4;

  `include "atk_seq_key.vh"

  localparam integer NODE_W = 2 + K_W + ENTRY_W;

  // Lower of two tree nodes {valid, ended, key, entry}.
  function [NODE_W-1:0] lower;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    begin
      if (!right[NODE_W-1]) lower = left;
      else if (!left[NODE_W-1]) lower = right;
      else if (below_key(right[ENTRY_W+:K_W], left[ENTRY_W+:K_W])) lower = right;
      else lower = left;
    end
  endfunction

  wire [DEPTH-1:0] front = entry_used & (release_ctx ? entry_ctx : ~entry_ctx);

  // HEAD
  // The oldest candidate is the one that no other candidate started before.
  wire [DEPTH-1:0] head_candidate = front & entry_reached & ~entry_passed & ~release_mask &
      {DEPTH{feed_enable}};

  reg [DEPTH-1:0] head_pick;
  reg head_any;
  reg [ENTRY_W-1:0] head_id;
  reg head_done;
  reg [K_W-1:0] head_first_pick;
  reg [K_W-1:0] head_last_pick;

  always @(*) begin : head
    integer entry;
    integer other;
    reg beaten;
    head_any = |head_candidate;
    head_id = {ENTRY_W{1'b0}};
    head_done = 1'b0;
    head_first_pick = {K_W{1'b0}};
    head_last_pick = {K_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      beaten = 1'b0;
      for (other = 0; other < DEPTH; other = other + 1) begin
        if (other != entry) beaten = beaten | head_candidate[other] & entry_older[other*DEPTH+entry];
      end
      head_pick[entry] = head_candidate[entry] && !beaten;
      if (head_pick[entry]) begin
        head_id = head_id | entry[ENTRY_W-1:0];
        head_done = head_done | entry_ended[entry];
        head_first_pick = head_first_pick | entry_first[entry*K_W+:K_W];
        head_last_pick = head_last_pick | entry_last[entry*K_W+:K_W];
      end
    end
  end

  // PASS
  // Entries to pass go in start order. A cut entry waits for its END, because
  // the port's writer owns its cells until then.
  wire [DEPTH-1:0] pass_candidate = entry_used & entry_ended & ~entry_waiting & ~release_mask &
      (feed_enable ? front & entry_passed : {DEPTH{1'b1}});

  reg pass_any;
  reg [ENTRY_W-1:0] pass_id;

  always @(*) begin : pass
    integer entry;
    integer other;
    reg beaten;
    pass_any = |pass_candidate;
    pass_id  = {ENTRY_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      beaten = 1'b0;
      for (other = 0; other < DEPTH; other = other + 1) begin
        if (other != entry) beaten = beaten | pass_candidate[other] & entry_older[other*DEPTH+entry];
      end
      if (pass_candidate[entry] && !beaten) pass_id = pass_id | entry[ENTRY_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_valid <= 1'b0;
      pass_valid <= 1'b0;
    end else begin
      head_valid <= head_any;
      pass_valid <= pass_any;
    end
    head_entry <= head_id;
    head_ended <= head_done;
    head_first <= head_first_pick;
    head_last  <= head_last_pick;
    pass_entry <= pass_id;
  end

  // L
  // Only the slot holder of a first number is a candidate, so keys never tie.
  // The tree carries the ended flag, so L and its flag are of one cycle.
  wire [DEPTH-1:0] lowest_front = entry_used & (lowest_ctx ? entry_ctx : ~entry_ctx);
  wire [DEPTH-1:0] lowest_candidate = lowest_front & entry_slot & ~entry_ready_now;

  reg lowest_valid;
  reg lowest_ended;
  reg [ENTRY_W-1:0] lowest_entry;
  reg [K_W-1:0] lowest_key;
  reg [GROUPS_A*NODE_W-1:0] group_a_reg;
  reg [GROUPS_B*NODE_W-1:0] group_b_reg;
  reg [2*FAN*NODE_W-1:0] leaves_c;

  always @(*) begin : last_level
    integer index;
    leaves_c = {2 * FAN * NODE_W{1'b0}};
    for (index = 0; index < GROUPS_B; index = index + 1) begin
      leaves_c[index*NODE_W+:NODE_W] = group_b_reg[index*NODE_W+:NODE_W];
    end
  end

  function [NODE_W-1:0] leaf;
    input integer entry;
    begin
      if (entry < DEPTH) leaf = {lowest_candidate[entry], entry_ended[entry], entry_first[entry*K_W+:K_W],
                                 entry[ENTRY_W-1:0]};
      else leaf = {NODE_W{1'b0}};
    end
  endfunction

  // Lowest of four leaves, the same node as lower(lower(a, b), lower(c, d)).
  // The six key compares do not wait for the candidate flags, which come
  // late from the ready compare of this cycle.
  function [NODE_W-1:0] lowest_of_four;
    input [NODE_W-1:0] a;
    input [NODE_W-1:0] b;
    input [NODE_W-1:0] c;
    input [NODE_W-1:0] d;
    reg b_below_a;
    reg d_below_c;
    reg c_below_a;
    reg c_below_b;
    reg d_below_a;
    reg d_below_b;
    reg left_b;
    reg right_d;
    reg right_below;
    reg right;
    begin
      b_below_a = below_key(b[ENTRY_W+:K_W], a[ENTRY_W+:K_W]);
      d_below_c = below_key(d[ENTRY_W+:K_W], c[ENTRY_W+:K_W]);
      c_below_a = below_key(c[ENTRY_W+:K_W], a[ENTRY_W+:K_W]);
      c_below_b = below_key(c[ENTRY_W+:K_W], b[ENTRY_W+:K_W]);
      d_below_a = below_key(d[ENTRY_W+:K_W], a[ENTRY_W+:K_W]);
      d_below_b = below_key(d[ENTRY_W+:K_W], b[ENTRY_W+:K_W]);
      left_b = b[NODE_W-1] && (!a[NODE_W-1] || b_below_a);
      right_d = d[NODE_W-1] && (!c[NODE_W-1] || d_below_c);
      if (left_b) right_below = right_d ? d_below_b : c_below_b;
      else right_below = right_d ? d_below_a : c_below_a;
      right = (c[NODE_W-1] || d[NODE_W-1]) && (!(a[NODE_W-1] || b[NODE_W-1]) || right_below);
      if (right) lowest_of_four = right_d ? d : c;
      else lowest_of_four = left_b ? b : a;
    end
  endfunction

  function [NODE_W-1:0] node_a;
    input integer group;
    begin
      if (group < GROUPS_A) node_a = group_a_reg[group*NODE_W+:NODE_W];
      else node_a = {NODE_W{1'b0}};
    end
  endfunction

  always @(posedge clk) begin : tree
    integer group;
    for (group = 0; group < GROUPS_A; group = group + 1) begin
      group_a_reg[group*NODE_W+:NODE_W] <= lowest_of_four(leaf(group * FAN), leaf(group * FAN + 1),
                                                          leaf(group * FAN + 2), leaf(group * FAN + 3));
      if (rst) group_a_reg[group*NODE_W+NODE_W-1] <= 1'b0;
    end
    for (group = 0; group < GROUPS_B; group = group + 1) begin
      group_b_reg[group*NODE_W+:NODE_W] <= lower(lower(node_a(group * FAN), node_a(group * FAN + 1)),
                                                 lower(node_a(group * FAN + 2), node_a(group * FAN + 3)));
      if (rst) group_b_reg[group*NODE_W+NODE_W-1] <= 1'b0;
    end
    {lowest_valid, lowest_ended, lowest_key, lowest_entry} <= lower(lower(lower(leaves_c[0+:NODE_W], leaves_c[NODE_W+:NODE_W]),
                    lower(leaves_c[2*NODE_W+:NODE_W], leaves_c[3*NODE_W+:NODE_W])),
              lower(lower(leaves_c[4*NODE_W+:NODE_W], leaves_c[5*NODE_W+:NODE_W]),
                    lower(leaves_c[6*NODE_W+:NODE_W], leaves_c[7*NODE_W+:NODE_W])));
    if (rst) lowest_valid <= 1'b0;
  end

  always @(*) begin
    lowest_data = {`ATK_SQM_W{1'b0}};
    lowest_data[`ATK_SQM_VALID] = lowest_valid;
    lowest_data[`ATK_SQM_ENDED] = lowest_ended;
    lowest_data[`ATK_SQM_ENTRY] = lowest_entry;
    lowest_data[`ATK_SQM_KEY] = lowest_key;
  end

  // WINDOW SLOTS, ARRIVING AND EMPTY
  reg [2*COUNT_GROUPS*PART_W-1:0] part_reg;

  always @(posedge clk) begin : slots
    integer ctx;
    integer group;
    integer member;
    integer entry;
    reg [PART_W-1:0] part;
    reg [SLOTS_W-1:0] total;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      total = {SLOTS_W{1'b0}};
      for (group = 0; group < COUNT_GROUPS; group = group + 1) begin
        part = {PART_W{1'b0}};
        for (member = 0; member < COUNT_GROUP; member = member + 1) begin
          entry = group * COUNT_GROUP + member;
          if (entry < DEPTH) begin
            part = part + {{(PART_W - 1) {1'b0}}, entry_used[entry] && entry_ctx[entry] == ctx[0] &&
                entry_slot[entry] && !entry_ready_now[entry]};
          end
        end
        part_reg[(ctx*COUNT_GROUPS+group)*PART_W+:PART_W] <= part;
        total = total + {{(SLOTS_W - PART_W) {1'b0}},
                         part_reg[(ctx*COUNT_GROUPS+group)*PART_W+:PART_W]};
      end
      slots_taken[ctx*SLOTS_W+:SLOTS_W] <= rst ? {SLOTS_W{1'b0}} : total;
    end
  end

  reg [DEPTH-1:0] arriving_front_reg;

  always @(posedge clk) begin
    if (rst) begin
      arriving <= 2'b00;
      arriving_front_reg <= {DEPTH{1'b0}};
      arriving_front <= {DEPTH{1'b0}};
      empty <= 2'b11;
    end else begin
      arriving <= {|(entry_used & entry_ctx & entry_ready & ~entry_ended),
                   |(entry_used & ~entry_ctx & entry_ready & ~entry_ended)};
      empty <= {~|(entry_used & entry_ctx), ~|(entry_used & ~entry_ctx)};
      arriving_front_reg <= front & entry_ready_now & ~entry_ended;
      arriving_front <= arriving_front_reg;
    end
  end

endmodule
