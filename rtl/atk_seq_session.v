// Sessions and contexts of one feed: session classes, drain, flush, takeback and the start bus.
`include "atk_seq_defs.vh"

module atk_seq_session #(
    parameter integer SEQ_W        = 64,
    parameter integer FLUSH_SETTLE = 6   // quiet cycles before the flush ends
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             feed_enable,
    input  wire [                SEQ_W-1:0] start_seq,
    input  wire [                     31:0] silence_to,
    input  wire [                     31:0] drain_to,
    input  wire [            `ATK_TQ_W-1:0] now_tq,
    input  wire [            `ATK_TQ_W-1:0] now_tq_next,    // a cycle ahead of now_tq
    // events of the lines, a cycle after the port
    input  wire [                      2:0] ev_valid,
    input  wire [            3*`ATK_EV_W-1:0] ev_data,
    input  wire [                      2:0] ev_abandon,     // start of a packet abandoned by a disable
    // state of the contexts
    input  wire [      2*`ATK_SEQ_KEY_W-1:0] expected_key,
    input  wire [          2*`ATK_SEQ_W-1:0] expected_full,
    input  wire [    `ATK_SEQ_COUNT_W-1:0] count,          // index entries in use
    input  wire [                      1:0] empty,          // no entry of the context
    input  wire [                      1:0] mark_valid,     // heartbeat mark of the context
    input  wire                             release_settled,  // no skip or action of the releasing context waits
    // start of the cycle, one for the block
    output reg                              start_valid,
    output reg  [            `ATK_SQS_W-1:0] start_data,
    // class of the start, for the lines' open packets
    output reg                              class_ctx,
    output reg                              class_drop,     // stale or session fault
    output reg                              class_far,      // far below the expected number
    output reg  [        `ATK_SEQ_KEY_W-1:0] class_key,
    // context set-up
    output wire                             init_valid,
    output wire                             init_ctx,
    output wire [        `ATK_SEQ_KEY_W-1:0] init_key,
    output wire [           `ATK_SEQ_W-1:0] init_full,
    output reg                              cur_ctx,
    output reg                              old_open,       // the other context holds the old session
    output reg                              old_flush,      // its drain has ended
    output wire                             flush_end,      // the old context closes in this cycle
    // counter pulses
    output reg                              cnt_stale,
    output reg                              cnt_session
);

  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer SES_W = `ATK_SESSION_W;
  localparam integer NUM_W = `ATK_SEQ_W;
  localparam integer KEY_W = `ATK_SEQ_KEY_W;
  localparam integer HIGH_W = NUM_W - KEY_W;
  localparam integer FAR_BELOW = `ATK_SEQ_FAR;
  localparam integer LATE_AHEAD = 31;  // log2 of the distance above E at which a start is a fault
  localparam integer COUNT_W = `ATK_SEQ_COUNT_W;
  localparam [COUNT_W-1:0] FEW_FREE = `ATK_SEQ_ENTRIES - `ATK_SEQ_FREE_RESERVE;
  localparam integer SETTLE_W = $clog2(FLUSH_SETTLE + 1);

  // SESSION STATE
  reg cur_valid_reg;
  reg [SES_W-1:0] cur_session_reg;
  reg prev_valid_reg;
  reg [SES_W-1:0] prev_session_reg;
  reg [NUM_W-1:0] base_reg[0:1];  // number of key zero
  reg [NUM_W-1:0] saved_base_reg;  // previous session, for a takeback
  reg [KEY_W-1:0] saved_key_reg;
  reg [NUM_W-1:0] saved_full_reg;
  reg [TQ_W-1:0] silent_at_reg;  // the current session is silent from this time
  reg silent_reg;
  reg [TQ_W-1:0] drained_at_reg;  // the drain ends at this time
  reg drained_reg;

  wire [NUM_W-1:0] start_full = {{(64 - SEQ_W) {1'b0}}, start_seq};

  // SILENCE AND DRAIN
  // Both are taken a cycle ahead from the next block time, so an event sees
  // the silence and the drain end of its own cycle. Each keeps the time at
  // which it is due, so the block time, which comes late in the cycle, meets
  // one subtraction. A time set in this cycle counts from now_tq.
  wire [TQ_W-1:0] silence_units = {6'd0, silence_to, 2'd0};
  wire [TQ_W-1:0] drain_units = {6'd0, drain_to, 2'd0};
  reg seen_current;
  reg changed;
  wire [TQ_W-1:0] silent_at_now = now_tq + silence_units;
  wire [TQ_W-1:0] drained_at_now = now_tq + drain_units;

  // The drain also ends when the new session's starts leave fewer than the
  // reserve of free entries. The count is the index's own, kept by
  // increments, and shows a start's entry four cycles after the start is
  // classified, so an old-session start of those cycles is still taken.
  wire few_free = count > FEW_FREE;
  wire drain_over = old_open && !old_flush && (drained_reg || few_free);

  // START OF THE CYCLE
  // The admission grant lets at most one PKT, heartbeat or REFUSED event of
  // the block through a cycle. A packet start of a disabled feed or line
  // belongs to a packet admitted before the disable and takes no part in
  // the session rules.
  reg event_valid;
  reg event_foreign;
  reg event_counted;  // a stale PKT or heartbeat is counted, a REFUSED event is not
  reg [`ATK_LINE_W-1:0] event_line;
  reg [EV_W-1:0] event_data;

  always @(*) begin : starts
    integer line;
    reg [EV_W-1:0] line_data;
    event_valid = 1'b0;
    event_foreign = 1'b0;
    event_counted = 1'b0;
    event_line = {`ATK_LINE_W{1'b0}};
    event_data = ev_data[0+:EV_W];
    for (line = LINES - 1; line >= 0; line = line - 1) begin
      line_data = ev_data[line*EV_W+:EV_W];
      if (ev_valid[line] && (line_data[`ATK_EV_KIND] == `ATK_EV_PKT || line_data[`ATK_EV_KIND] == `ATK_EV_REFUSED)) begin
        event_valid = 1'b1;
        event_foreign = ev_abandon[line];
        event_counted = line_data[`ATK_EV_KIND] == `ATK_EV_PKT;
        event_line = line[`ATK_LINE_W-1:0];
        event_data = line_data;
      end
    end
  end

  wire sequenced = event_valid && !event_foreign;

  // NUMBER DISTANCES
  // The first number is taken against both contexts, the start number and
  // the saved session at once. The key is the low bits of the number minus
  // the context's base, and the distance to the expected number is classed
  // from its low bits and a compare of the high part. The high part is taken
  // with and without the borrow of the low part and picked by it, so no
  // carry runs through the whole number.
  function automatic [KEY_W+1:0] distance;  // {fault, far, low key}
    input [NUM_W-1:0] number;
    input [NUM_W-1:0] reference;
    reg [KEY_W:0] low;
    reg [HIGH_W-1:0] high_clear;
    reg [HIGH_W-1:0] high_borrow;
    reg [HIGH_W-1:0] high;
    reg below;
    begin
      low = {1'b0, number[KEY_W-1:0]} - {1'b0, reference[KEY_W-1:0]};
      high_clear = number[NUM_W-1:KEY_W] - reference[NUM_W-1:KEY_W];
      high_borrow = number[NUM_W-1:KEY_W] - reference[NUM_W-1:KEY_W] - 1'b1;
      high = low[KEY_W] ? high_borrow : high_clear;
      below = high[HIGH_W-1];
      distance[KEY_W-1:0] = low[KEY_W-1:0];
      distance[KEY_W] = below && !(&high && &low[KEY_W-1:FAR_BELOW]);
      distance[KEY_W+1] = !below && (high != {HIGH_W{1'b0}} || low[KEY_W-1:LATE_AHEAD] != {(KEY_W - LATE_AHEAD) {1'b0}});
    end
  endfunction

  localparam [1:0] SOURCE_CURRENT = 2'd0;
  localparam [1:0] SOURCE_OTHER = 2'd1;
  localparam [1:0] SOURCE_START = 2'd2;
  localparam [1:0] SOURCE_SAVED = 2'd3;

  reg [KEY_W-1:0] key_of[0:3];
  reg far_of[0:3];
  reg fault_of[0:3];

  always @(*) begin : distances
    reg [NUM_W-1:0] first;
    reg [KEY_W+1:0] to_base;
    reg [KEY_W+1:0] to_expected;
    first = {{(64 - SEQ_W) {1'b0}}, event_data[`ATK_EV_SEQ]};
    to_base = distance(first, base_reg[cur_ctx]);
    to_expected = distance(first, expected_full[cur_ctx*NUM_W+:NUM_W]);
    key_of[SOURCE_CURRENT] = to_base[KEY_W-1:0];
    far_of[SOURCE_CURRENT] = to_expected[KEY_W];
    fault_of[SOURCE_CURRENT] = to_expected[KEY_W+1];
    to_base = distance(first, base_reg[!cur_ctx]);
    to_expected = distance(first, expected_full[!cur_ctx*NUM_W+:NUM_W]);
    key_of[SOURCE_OTHER] = to_base[KEY_W-1:0];
    far_of[SOURCE_OTHER] = to_expected[KEY_W];
    fault_of[SOURCE_OTHER] = to_expected[KEY_W+1];
    to_base = distance(first, start_full);
    key_of[SOURCE_START] = to_base[KEY_W-1:0];
    far_of[SOURCE_START] = to_base[KEY_W];
    fault_of[SOURCE_START] = to_base[KEY_W+1];
    to_base = distance(first, saved_base_reg);
    to_expected = distance(first, saved_full_reg);
    key_of[SOURCE_SAVED] = to_base[KEY_W-1:0];
    far_of[SOURCE_SAVED] = to_expected[KEY_W];
    fault_of[SOURCE_SAVED] = to_expected[KEY_W+1];
  end

  // CLASSIFICATION
  reg cur_valid_next;
  reg [SES_W-1:0] cur_session_next;
  reg prev_valid_next;
  reg [SES_W-1:0] prev_session_next;
  reg cur_ctx_next;
  reg old_open_next;
  reg old_flush_next;
  reg [NUM_W-1:0] base_next[0:1];
  reg [NUM_W-1:0] saved_base_next;
  reg [KEY_W-1:0] saved_key_next;
  reg [NUM_W-1:0] saved_full_next;
  reg init_next;
  reg init_ctx_next;
  reg [KEY_W-1:0] init_key_next;
  reg [NUM_W-1:0] init_full_next;
  reg start_first;  // first session after enable, key zero
  reg [1:0] source;
  reg class_fault;

  always @(*) begin : classify
    reg [SES_W-1:0] session;
    session = event_data[`ATK_EV_SESSION];
    cur_valid_next = cur_valid_reg;
    cur_session_next = cur_session_reg;
    prev_valid_next = prev_valid_reg;
    prev_session_next = prev_session_reg;
    cur_ctx_next = cur_ctx;
    old_open_next = old_open;
    old_flush_next = old_flush || drain_over;
    base_next[0] = base_reg[0];
    base_next[1] = base_reg[1];
    saved_base_next = saved_base_reg;
    saved_key_next = saved_key_reg;
    saved_full_next = saved_full_reg;
    init_next = 1'b0;
    init_ctx_next = 1'b0;
    init_key_next = {KEY_W{1'b0}};
    init_full_next = {NUM_W{1'b0}};
    class_ctx = cur_ctx;
    class_drop = 1'b1;
    class_fault = 1'b0;
    start_first = 1'b0;
    source = SOURCE_CURRENT;
    seen_current = 1'b0;
    changed = 1'b0;

    // The previous session keeps the E that its flush ends with.
    if (old_open) begin
      saved_base_next = base_reg[!cur_ctx];
      saved_key_next  = expected_key[!cur_ctx*KEY_W+:KEY_W];
      saved_full_next = expected_full[!cur_ctx*NUM_W+:NUM_W];
    end

    if (sequenced) begin
      if (!cur_valid_reg) begin
        // first session after enable starts at its first number
        class_drop = 1'b0;
        start_first = 1'b1;
        seen_current = 1'b1;
        changed = 1'b1;
        cur_valid_next = 1'b1;
        cur_session_next = session;
        base_next[cur_ctx_next] = {{(64 - SEQ_W) {1'b0}}, event_data[`ATK_EV_SEQ]};
        init_next = 1'b1;
        init_ctx_next = cur_ctx_next;
        init_full_next = {{(64 - SEQ_W) {1'b0}}, event_data[`ATK_EV_SEQ]};
      end else if (session == cur_session_reg) begin
        class_drop = 1'b0;
        seen_current = 1'b1;
      end else if (old_open) begin
        // the old session while it drains, anything else is stale
        if (prev_valid_reg && session == prev_session_reg && !old_flush_next) begin
          class_drop = 1'b0;
          class_ctx  = !cur_ctx;
          source     = SOURCE_OTHER;
        end
      end else if (prev_valid_reg && session == prev_session_reg) begin
        if (silent_reg) begin
          // takeback: the previous session returns at its saved number
          class_drop = 1'b0;
          class_ctx = !cur_ctx;
          source = SOURCE_SAVED;
          seen_current = 1'b1;
          changed = 1'b1;
          base_next[!cur_ctx] = saved_base_reg;
          init_next = 1'b1;
          init_ctx_next = !cur_ctx;
          init_key_next = saved_key_reg;
          init_full_next = saved_full_reg;
          saved_base_next = base_reg[cur_ctx];
          saved_key_next = expected_key[cur_ctx*KEY_W+:KEY_W];
          saved_full_next = expected_full[cur_ctx*NUM_W+:NUM_W];
          prev_session_next = cur_session_reg;
          cur_session_next = session;
          cur_ctx_next = !cur_ctx;
          old_open_next = 1'b1;
          old_flush_next = 1'b0;
        end
      end else begin
        // new session in the other context, the current one drains
        class_drop = 1'b0;
        class_ctx = !cur_ctx;
        source = SOURCE_START;
        seen_current = 1'b1;
        changed = 1'b1;
        base_next[!cur_ctx] = start_full;
        init_next = 1'b1;
        init_ctx_next = !cur_ctx;
        init_full_next = start_full;
        saved_base_next = base_reg[cur_ctx];
        saved_key_next = expected_key[cur_ctx*KEY_W+:KEY_W];
        saved_full_next = expected_full[cur_ctx*NUM_W+:NUM_W];
        prev_valid_next = 1'b1;
        prev_session_next = cur_session_reg;
        cur_session_next = session;
        cur_ctx_next = !cur_ctx;
        old_open_next = 1'b1;
        old_flush_next = 1'b0;
      end
    end

    if (flush_end) begin
      old_open_next  = 1'b0;
      old_flush_next = 1'b0;
    end

    // START KEY
    class_key = key_of[source];
    class_far = far_of[source];
    if (start_first) begin
      class_key = {KEY_W{1'b0}};
      class_far = 1'b0;
    end else if (fault_of[source] && !class_drop) begin
      class_drop  = 1'b1;
      class_fault = 1'b1;
    end
  end

  // REGISTERS
  wire [TQ_W-1:0] to_silent = now_tq_next - (seen_current ? silent_at_now : silent_at_reg);
  wire [TQ_W-1:0] to_drained = now_tq_next - (changed ? drained_at_now : drained_at_reg);

  always @(posedge clk) begin
    if (rst || !feed_enable) begin
      cur_valid_reg <= 1'b0;
      prev_valid_reg <= 1'b0;
      cur_ctx <= 1'b0;
      old_open <= 1'b0;
      old_flush <= 1'b0;
    end else begin
      cur_valid_reg <= cur_valid_next;
      prev_valid_reg <= prev_valid_next;
      cur_ctx <= cur_ctx_next;
      old_open <= old_open_next;
      old_flush <= old_flush_next;
    end
    cur_session_reg <= cur_session_next;
    prev_session_reg <= prev_session_next;
    base_reg[0] <= base_next[0];
    base_reg[1] <= base_next[1];
    saved_base_reg <= saved_base_next;
    saved_key_reg <= saved_key_next;
    saved_full_reg <= saved_full_next;
    if (rst || seen_current) silent_at_reg <= silent_at_now;
    if (rst || changed) drained_at_reg <= drained_at_now;
    if (rst) begin
      silent_reg  <= 1'b0;
      drained_reg <= 1'b0;
    end else begin
      silent_reg  <= !to_silent[TQ_W-1];
      drained_reg <= !to_drained[TQ_W-1];
    end
  end

  assign init_valid = !rst && feed_enable && init_next;
  assign init_ctx   = init_ctx_next;
  assign init_key   = init_key_next;
  assign init_full  = init_full_next;

  // FLUSH END
  // The old context closes in the FLUSH_SETTLE-th cycle in a row in which it
  // is empty, without a mark and with nothing left for the release step. That covers
  // the summaries' lag and an old start that was on its way at the drain end.
  reg [SETTLE_W-1:0] quiet_reg;
  wire quiet = old_flush && empty[!cur_ctx] && !mark_valid[!cur_ctx] && release_settled;

  always @(posedge clk) begin
    if (rst || !feed_enable || !quiet) quiet_reg <= {SETTLE_W{1'b0}};
    else if (!flush_end) quiet_reg <= quiet_reg + 1'b1;
  end

  assign flush_end = quiet && quiet_reg == FLUSH_SETTLE[SETTLE_W-1:0] - 1'b1;

  // START BUS
  always @(posedge clk) begin
    if (rst) start_valid <= 1'b0;
    else start_valid <= event_valid;
    start_data <= {`ATK_SQS_W{1'b0}};
    start_data[`ATK_SQS_KIND] <= event_data[`ATK_EV_KIND];
    start_data[`ATK_SQS_HEARTBEAT] <= event_data[`ATK_EV_KIND] == `ATK_EV_PKT && event_data[`ATK_EV_HEARTBEAT];
    start_data[`ATK_SQS_LINE] <= event_line;
    start_data[`ATK_SQS_CTX] <= class_ctx;
    start_data[`ATK_SQS_CLASS] <= event_foreign ? `ATK_SQC_FOREIGN :
        class_fault ? `ATK_SQC_FAULT : class_drop ? `ATK_SQC_STALE : `ATK_SQC_SEQUENCED;
    start_data[`ATK_SQS_FAR] <= class_far;
    start_data[`ATK_SQS_CHANGE] <= changed;
    start_data[`ATK_SQS_KEY] <= class_key;
    start_data[`ATK_SQS_LAST] <= class_key + {{(KEY_W - `ATK_CNT16_W) {1'b0}}, event_data[`ATK_EV_COUNT]} - 1'b1;
    start_data[`ATK_SQS_COUNT] <= event_data[`ATK_EV_COUNT];
    start_data[`ATK_SQS_CELL] <= event_data[`ATK_EV_CELL];
    start_data[`ATK_SQS_PACKET_TQ] <= event_data[`ATK_EV_TQ];
    start_data[`ATK_SQS_START_TQ] <= now_tq_next;
    start_data[`ATK_SQS_FIRST] <= event_data[`ATK_EV_SEQ];
  end

  // COUNTER PULSES
  // A stale packet or heartbeat, or one too far ahead of E, counts as stale.
  always @(posedge clk) begin
    if (rst) begin
      cnt_stale   <= 1'b0;
      cnt_session <= 1'b0;
    end else begin
      cnt_stale   <= feed_enable && sequenced && event_counted && class_drop;
      cnt_session <= feed_enable && changed;
    end
  end

endmodule
