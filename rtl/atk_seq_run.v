// Run end R of each context, moved by the received messages, one loss and one list interval a cycle.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_run (
    input  wire                                        clk,
    input  wire                                        rst,
    // a context opens at its expected number
    input  wire                                        init_valid,
    input  wire                                        init_ctx,
    input  wire [                  `ATK_SEQ_KEY_W-1:0] init_key,
    // list changes of the verdict stage and the first interval of each context
    input  wire [      `ATK_SEQ_LINES*`ATK_SQLX_W-1:0] change,
    input  wire [   `ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] first,
    input  wire [   `ATK_SEQ_CONTEXTS*`ATK_SQLI_W-1:0] following,      // the interval after the first
    // a loss posted by the engine, up to its upper end
    input  wire                                        loss_valid,
    input  wire [                      `ATK_SQL_W-1:0] loss_data,
    input  wire [          `ATK_SEQ_LINES*`ATK_SQO_W-1:0] open_data,      // packets at the run still arriving
    input  wire                                        hole_room,      // the holes unit takes two holes
    output wire                                        loss_room,
    // R and R + 1 of each context, and the crossings of this cycle
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_key,
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_key_next,   // R as the next edge loads it
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_end,
    output reg  [               `ATK_SEQ_CONTEXTS-1:0] crossing,
    output reg  [               `ATK_SEQ_CONTEXTS-1:0] trimmed,
    // the numbers a loss declared, a cycle later
    output reg                                         applied_valid,
    output reg                                         applied_ctx,
    output reg  [                  `ATK_SEQ_KEY_W-1:0] applied_from,
    output reg  [                  `ATK_SEQ_KEY_W-1:0] applied_to,     // inclusive
    output reg  [                      `ATK_SQL_W-1:0] applied_loss
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer CONTEXTS = `ATK_SEQ_CONTEXTS;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer INTERVAL_W = `ATK_SQLI_W;
  localparam integer CHANGE_W = `ATK_SQLX_W;

  `include "atk_seq_key.vh"

  reg [K_W-1:0] run_reg [0:CONTEXTS-1];  // R + 1
  reg [K_W-1:0] last_reg[0:CONTEXTS-1];  // R
  reg [K_W-1:0] plus_reg[0:CONTEXTS-1];  // R + 2
  reg [K_W-1:0] last_load[0:CONTEXTS-1];

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < CONTEXTS; ctx_index = ctx_index + 1) begin : g_run
      assign run_end[ctx_index*K_W+:K_W] = run_reg[ctx_index];
      assign run_key[ctx_index*K_W+:K_W] = last_reg[ctx_index];
      assign run_key_next[ctx_index*K_W+:K_W] = last_load[ctx_index];
    end
  endgenerate

  // A posted loss reaches the holes unit two cycles later.
  assign loss_room = hole_room && !loss_valid && !applied_valid;

  wire loss_ctx = loss_data[`ATK_SQL_CTX];
  wire [K_W-1:0] loss_last = loss_data[`ATK_SQL_TO];
  wire [K_W-1:0] loss_to = loss_last + 1'b1;  // one past the upper end

  // STEPS OF ONE CONTEXT
  // First the messages of the cycle, which move R + 1 once for each line in
  // turn that receives it, then the first interval as it was at the end of
  // the last cycle when R + 1 reaches it, then the loss as a fourth line. The
  // list never holds touching intervals, so the first interval is the whole
  // run. A number that grows the first interval in this cycle is passed in
  // the next one, so the interval stays in the list from its registered end
  // (trimmed).
  reg [K_W-1:0] run_next[0:CONTEXTS-1];
  reg [K_W-1:0] last_next[0:CONTEXTS-1];
  reg [K_W-1:0] plus_next[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] applied;
  reg [K_W-1:0] applied_from_next;
  reg [K_W-1:0] applied_to_next;

  always @(*) begin : steps
    integer ctx;
    integer line;
    // The links of new intervals are the list's business.
    // verilator lint_off UNUSEDSIGNAL
    reg [CHANGE_W-1:0] one;
    reg [INTERVAL_W-1:0] lowest;
    reg [INTERVAL_W-1:0] after;
    // verilator lint_on UNUSEDSIGNAL
    reg [1:0] grown;  // messages received at R + 1 in line order
    reg [K_W-1:0] head;  // R + 1 after them
    reg [K_W-1:0] head_last;
    reg [K_W-1:0] head_plus;
    reg made;
    reg [K_W-1:0] made_lo;
    reg [K_W-1:0] lowest_lo;
    reg [K_W-1:0] lowest_end;
    reg [K_W-1:0] from;
    reg bounded;  // a settled number lies above R + 1
    reg [K_W-1:0] bound;
    reg [K_W-1:0] limit;
    reg [K_W-1:0] limit_last;
    reg [K_W-1:0] from_last;  // one below
    reg [K_W-1:0] from_plus;  // one above
    reg [K_W-1:0] limit_plus;
    reg [K_W-1:0] bound_plus;
    reg [K_W-1:0] made_end;
    reg made_next;  // made at R + 1 as the messages leave it
    reg room;
    reg clamped;
    reg reach;  // the loss reaches R + 1
    reg first_grown;
    reg at_first;
    reg open;  // a packet at the run can still receive R + 1
    // verilator lint_off UNUSEDSIGNAL
    reg [`ATK_SQO_W-1:0] packet;
    // verilator lint_on UNUSEDSIGNAL
    applied_from_next = {K_W{1'b0}};
    applied_to_next   = {K_W{1'b0}};
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      lowest = first[ctx*INTERVAL_W+:INTERVAL_W];
      after = following[ctx*INTERVAL_W+:INTERVAL_W];
      lowest_lo = lowest[`ATK_SQLI_LO];
      lowest_end = lowest[`ATK_SQLI_END];
      grown = 2'd0;
      made = 1'b0;
      made_lo = {K_W{1'b0}};
      first_grown = 1'b0;
      made_end = {K_W{1'b0}};
      made_next = 1'b0;
      for (line = 0; line < LINES; line = line + 1) begin
        one = change[line*CHANGE_W+:CHANGE_W];
        if (one[`ATK_SQLX_CTX] == ctx[0] && one[`ATK_SQLX_HEAD]) begin
          if (one[`ATK_SQLX_GROW]) grown = grown + 2'd1;
          if (one[`ATK_SQLX_MAKE]) begin
            made = 1'b1;
            made_lo = one[`ATK_SQLX_LO];
            made_end = one[`ATK_SQLX_END];
          end
        end
        if (one[`ATK_SQLX_CTX] == ctx[0] && one[`ATK_SQLX_GROW] && !one[`ATK_SQLX_HEAD] &&
            one[`ATK_SQLX_SLOT] == lowest[`ATK_SQLI_SLOT])
          first_grown = 1'b1;
      end

      // messages, then the first interval as it was at the end of the last cycle
      case (grown)
        2'd0: head = run_reg[ctx];
        2'd1: head = plus_reg[ctx];
        2'd2: head = plus_reg[ctx] + 1'b1;
        default: head = plus_reg[ctx] + {{(K_W - 2) {1'b0}}, 2'd2};
      endcase
      head_last = grown == 2'd0 ? last_reg[ctx] : head - 1'b1;
      head_plus = grown == 2'd0 ? plus_reg[ctx] : head + 1'b1;
      made_next = made_lo == head;
      at_first = lowest[`ATK_SQLI_VALID] && !made && lowest_lo == head;
      crossing[ctx] = at_first && !first_grown;
      trimmed[ctx] = at_first && first_grown;
      from = at_first ? lowest_end : head;
      from_plus = at_first ? lowest_end + 1'b1 : head_plus;
      from_last = at_first ? lowest_end - 1'b1 : head_last;
      reach = !below_key(loss_last, from);

      // The loss ends below the lowest settled number above R + 1: the
      // interval after a crossed one, an interval made at the head in this
      // cycle, or the first one.
      if (crossing[ctx]) begin
        bounded = after[`ATK_SQLI_VALID];
        bound = after[`ATK_SQLI_LO];
        bound_plus = after[`ATK_SQLI_LO] + 1'b1;
      end else if (made) begin
        bounded = 1'b1;
        bound = made_lo;
        bound_plus = made_end;
      end else begin
        bounded = lowest[`ATK_SQLI_VALID];
        bound = lowest_lo;
        bound_plus = lowest_lo + 1'b1;
      end
      clamped = bounded && below_key(bound, loss_to);
      limit = clamped ? bound : loss_to;
      limit_last = clamped ? bound - 1'b1 : loss_last;
      limit_plus = clamped ? bound_plus : loss_to + 1'b1;
      // The room above R + 1 comes from compares on registers but after a
      // crossing, where the interval after the first may be made this cycle.
      // A trimmed interval starts at R + 1, so no loss can be applied.
      if (trimmed[ctx]) room = 1'b0;
      else if (crossing[ctx]) room = !bounded || below_key(from, bound);
      else if (made) room = !made_next;
      else room = !bounded || below_key(head, lowest_lo);
      // A packet whose entry is ready and has not ended may still receive
      // the numbers from R + 1 to its announced end, so no loss is applied
      // over them. The engine sees such a packet arriving only a few cycles
      // late, and the hole is asked for again. The packet whose start
      // declared the loss begins above it. An early entry counts once R + 1
      // has reached its first number, because its release streams from E on
      // and E only skips a lost range that starts at E.
      open = 1'b0;
      for (line = 0; line < LINES; line = line + 1) begin
        packet = open_data[line*`ATK_SQO_W+:`ATK_SQO_W];
        if (packet[`ATK_SQO_VALID] && packet[`ATK_SQO_CTX] == ctx[0] &&
            !below_key(packet[`ATK_SQO_LAST], from) &&
            !below_key(packet[`ATK_SQO_HELD] ? from : loss_last, packet[`ATK_SQO_FIRST]))
          open = 1'b1;
      end
      applied[ctx] = loss_valid && loss_ctx == ctx[0] && reach && room && !open;
      if (applied[ctx]) begin
        applied_from_next = from;
        applied_to_next   = limit_last;
      end
      run_next[ctx]  = applied[ctx] ? limit : from;
      last_next[ctx] = applied[ctx] ? limit_last : from_last;
      plus_next[ctx] = applied[ctx] ? limit_plus : from_plus;
    end
  end

  // R AT THE NEXT EDGE
  // The index keeps its own copy of R from this value, so its ready
  // compare starts at a register of its own.
  always @(*) begin : loads
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (init_valid && init_ctx == ctx[0]) last_load[ctx] = init_key - 1'b1;
      else if (rst) last_load[ctx] = {K_W{1'b1}};
      else last_load[ctx] = last_next[ctx];
    end
  end

  always @(posedge clk) begin : update
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (init_valid && init_ctx == ctx[0]) begin
        run_reg[ctx]  <= init_key;
        plus_reg[ctx] <= init_key + 1'b1;
      end else if (rst) begin
        run_reg[ctx]  <= {K_W{1'b0}};
        plus_reg[ctx] <= {{(K_W - 1) {1'b0}}, 1'b1};
      end else begin
        run_reg[ctx]  <= run_next[ctx];
        plus_reg[ctx] <= plus_next[ctx];
      end
      last_reg[ctx] <= last_load[ctx];
    end
    applied_valid <= !rst && |applied;
    applied_ctx   <= loss_ctx;
    applied_from  <= applied_from_next;
    applied_to    <= applied_to_next;
    applied_loss  <= loss_data;
  end

endmodule
