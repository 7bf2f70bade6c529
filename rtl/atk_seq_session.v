// Sessions, sequence keys and the open packet of each line.
`include "atk_defs.vh"

module atk_seq_session #(
    parameter integer SEQ_W = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      feed_enable,
    input  wire [         SEQ_W-1:0] start_seq,
    input  wire [              31:0] silence_to,
    input  wire [              31:0] drain_to,
    input  wire [     `ATK_TQ_W-1:0] now_tq,
    input  wire [     `ATK_TQ_W-1:0] now_tq_next,    // a cycle ahead of now_tq
    // events of the lines, a cycle after the port
    input  wire [               2:0] ev_valid,
    input  wire [   3*`ATK_EV_W-1:0] ev_data,
    input  wire [               2:0] ev_abandon,     // start of a packet abandoned by a disable
    // expected number of each context
    input  wire [              65:0] expected_key,   // two 33-bit keys
    input  wire [             127:0] expected_full,  // two 64-bit numbers
    input  wire                      old_done,       // the old context is flushed
    // context set-up
    output reg                       init_valid,
    output reg                       init_ctx,
    output reg  [              32:0] init_key,
    output reg  [              63:0] init_full,
    output wire                      init_other,     // the other context is set up too, at key zero
    output wire [              63:0] other_full,     // expected number of the other context
    output reg                       cur_ctx,
    output reg                       old_open,       // the other context holds the old session
    output reg                       old_flush,      // its drain has ended
    // decoded events, two cycles after the port
    output reg  [               2:0] pkt_valid,      // admitted packet start
    output reg  [               2:0] hb_valid,       // heartbeat
    output reg  [               2:0] ref_valid,      // refused for the feed quota
    output reg  [               2:0] pkt_ctx,
    output reg  [               2:0] pkt_drop,       // stale or session fault
    output reg  [               2:0] pkt_far,        // ends below the expected number
    output reg  [              98:0] pkt_key,        // first number, 33 bits a line
    output reg  [3*`ATK_CNT16_W-1:0] pkt_count,
    output reg  [ 3*`ATK_CELL_W-1:0] pkt_cell,
    output reg  [   3*`ATK_TQ_W-1:0] pkt_tq,
    output reg  [             191:0] pkt_first,      // full first number
    output reg  [               2:0] msg_valid,
    output reg  [               2:0] msg_ctx,
    output reg  [               2:0] msg_drop,       // packet dropped or cut
    output reg  [               2:0] msg_far,
    output reg  [              98:0] msg_key,
    output reg  [3*`ATK_CNT16_W-1:0] msg_index,
    output reg  [               2:0] end_valid,
    output reg  [               2:0] end_trunc,
    output reg  [               2:0] end_cut,        // closed by the flush, before its END
    output reg  [               2:0] end_late,       // END of a packet the flush cut
    output reg  [3*`ATK_CNT16_W-1:0] end_count,      // valid messages
    output reg                       cnt_stale,
    output reg                       cnt_session
);

  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer SES_W = `ATK_SESSION_W;
  localparam integer K_W = 33;

  // session classes
  localparam [1:0] CLASS_CURRENT = 2'd0;
  localparam [1:0] CLASS_OLD = 2'd1;
  localparam [1:0] CLASS_DROP = 2'd2;

  // key sources
  localparam [1:0] SRC_CTX0 = 2'd0;
  localparam [1:0] SRC_CTX1 = 2'd1;
  localparam [1:0] SRC_START = 2'd2;
  localparam [1:0] SRC_SAVED = 2'd3;

  // SESSION STATE
  reg cur_valid_reg;
  reg [SES_W-1:0] cur_session_reg;
  reg prev_valid_reg;
  reg [SES_W-1:0] prev_session_reg;
  reg [63:0] base_reg[0:1];  // number of key zero
  reg [63:0] saved_base_reg;  // previous session, for a takeback
  reg [K_W-1:0] saved_key_reg;
  reg [63:0] saved_full_reg;
  reg [TQ_W-1:0] last_seen_reg;  // last packet of the current session
  reg silent_reg;
  reg [TQ_W-1:0] drain_start_reg;
  reg drained_reg;

  wire [63:0] start_full = {{(64 - SEQ_W) {1'b0}}, start_seq};

  // SILENCE AND DRAIN
  // Both are taken a cycle ahead from the next block time, so an event sees
  // the silence and the drain end of its own cycle. A time stamp set in this
  // cycle is now_tq, and both compares are made before it is picked.
  wire [TQ_W-1:0] silence_units = {6'd0, silence_to, 2'd0};
  wire [TQ_W-1:0] drain_units = {6'd0, drain_to, 2'd0};
  wire [TQ_W-1:0] since_seen = now_tq_next - last_seen_reg;
  wire [TQ_W-1:0] since_drain = now_tq_next - drain_start_reg;
  wire [TQ_W-1:0] since_now = now_tq_next - now_tq;
  wire silent_kept = !since_seen[TQ_W-1] && since_seen >= silence_units;
  wire silent_set = !since_now[TQ_W-1] && since_now >= silence_units;
  wire drained_kept = !since_drain[TQ_W-1] && since_drain >= drain_units;
  wire drained_set = !since_now[TQ_W-1] && since_now >= drain_units;

  // NUMBER DISTANCES
  // Each line's first number is taken against both contexts, the start
  // number and the saved session at once. The key is the low 33 bits of
  // the number minus the context's base, and the distance to the expected
  // number is classed from its low 33 bits and a compare of the high part.
  // The high part is taken with and without the borrow of the low part and
  // picked by it, so no carry runs through 64 bits.
  function automatic [K_W+2:0] distance;  // {fault, far, below, low key}
    input [63:0] number;
    input [63:0] reference;
    reg [K_W:0] low;
    reg [63-K_W:0] high_clear;
    reg [63-K_W:0] high_borrow;
    reg [63-K_W:0] high;
    reg below;
    begin
      low = {1'b0, number[K_W-1:0]} - {1'b0, reference[K_W-1:0]};
      high_clear = number[63:K_W] - reference[63:K_W];
      high_borrow = number[63:K_W] - reference[63:K_W] - 1'b1;
      high = low[K_W] ? high_borrow : high_clear;
      below = high[63-K_W];
      distance[K_W-1:0] = low[K_W-1:0];
      distance[K_W] = below;
      distance[K_W+1] = below && !(&high && &low[K_W-1:16]);
      distance[K_W+2] = !below && (high != 0 || low[K_W-1:31] != 2'd0);
    end
  endfunction

  reg [63:0] first_of[0:LINES-1];
  reg [K_W-1:0] key_of[0:LINES*4-1];
  reg far_of[0:LINES*4-1];
  reg fault_of[0:LINES*4-1];

  always @(*) begin : distances
    integer line;
    reg [EV_W-1:0] event_data;
    reg [63:0] first;
    reg [K_W+2:0] to_expected;
    reg [K_W+2:0] to_base;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = ev_data[line*EV_W+:EV_W];
      first = event_data[`ATK_EV_SEQ];
      first_of[line] = first;
      to_base = distance(first, base_reg[0]);
      to_expected = distance(first, expected_full[63:0]);
      key_of[line*4+0] = to_base[K_W-1:0];
      far_of[line*4+0] = to_expected[K_W+1];
      fault_of[line*4+0] = to_expected[K_W+2];
      to_base = distance(first, base_reg[1]);
      to_expected = distance(first, expected_full[127:64]);
      key_of[line*4+1] = to_base[K_W-1:0];
      far_of[line*4+1] = to_expected[K_W+1];
      fault_of[line*4+1] = to_expected[K_W+2];
      to_base = distance(first, start_full);
      key_of[line*4+2] = to_base[K_W-1:0];
      far_of[line*4+2] = to_base[K_W+1];
      fault_of[line*4+2] = to_base[K_W+2];
      to_base = distance(first, saved_base_reg);
      to_expected = distance(first, saved_full_reg);
      key_of[line*4+3] = to_base[K_W-1:0];
      far_of[line*4+3] = to_expected[K_W+1];
      fault_of[line*4+3] = to_expected[K_W+2];
    end
  end

  // A first session opened by an earlier line of the same cycle has that
  // line's number as its base and its E.
  reg [K_W-1:0] key_from[0:LINES*LINES-1];  // line * LINES + earlier line
  reg far_from[0:LINES*LINES-1];
  reg fault_from[0:LINES*LINES-1];

  always @(*) begin : line_distances
    integer line;
    integer earlier;
    reg [K_W+2:0] to_line;
    for (line = 0; line < LINES; line = line + 1) begin
      for (earlier = 0; earlier < LINES; earlier = earlier + 1) begin
        to_line = {(K_W + 3) {1'b0}};
        if (earlier < line) to_line = distance(first_of[line], first_of[earlier]);
        key_from[line*LINES+earlier]   = to_line[K_W-1:0];
        far_from[line*LINES+earlier]   = to_line[K_W+1];
        fault_from[line*LINES+earlier] = to_line[K_W+2];
      end
    end
  end

  // CLASSIFICATION
  // Starts are classed in line order, each against the session state that
  // the lines before it left.
  reg cur_valid_next;
  reg [SES_W-1:0] cur_session_next;
  reg prev_valid_next;
  reg [SES_W-1:0] prev_session_next;
  reg cur_ctx_next;
  reg old_open_next;
  reg old_flush_next;
  reg [63:0] base_next[0:1];
  reg [63:0] saved_base_next;
  reg [K_W-1:0] saved_key_next;
  reg [63:0] saved_full_next;
  reg init_next;
  reg init_ctx_next;
  reg [K_W-1:0] init_key_next;
  reg [63:0] init_full_next;
  reg init_other_next;
  reg [63:0] other_full_next;
  reg [LINES-1:0] start_class_drop;
  reg [LINES-1:0] start_ctx;
  reg [LINES-1:0] start_first;  // first session after enable, key zero
  reg [1:0] start_src[0:LINES-1];
  reg [LINES-1:0] start_from_line;  // key taken from an earlier line's first session
  reg [1:0] start_from[0:LINES-1];
  reg [1:0] session_total;
  reg seen_current;

  always @(*) begin : classify
    integer line;
    reg [EV_W-1:0] event_data;
    reg [SES_W-1:0] session;
    reg [1:0] session_class;
    reg is_start;
    reg [1:0] cur_src;
    reg cur_from_line;
    reg [1:0] cur_from;
    cur_src = cur_ctx ? SRC_CTX1 : SRC_CTX0;
    cur_from_line = 1'b0;
    cur_from = 2'd0;
    cur_valid_next = cur_valid_reg;
    cur_session_next = cur_session_reg;
    prev_valid_next = prev_valid_reg;
    prev_session_next = prev_session_reg;
    cur_ctx_next = cur_ctx;
    old_open_next = old_open;
    old_flush_next = old_flush || (old_open && drained_reg);
    base_next[0] = base_reg[0];
    base_next[1] = base_reg[1];
    saved_base_next = saved_base_reg;
    saved_key_next = saved_key_reg;
    saved_full_next = saved_full_reg;
    init_next = 1'b0;
    init_ctx_next = 1'b0;
    init_key_next = {K_W{1'b0}};
    init_full_next = 64'd0;
    init_other_next = 1'b0;
    other_full_next = 64'd0;
    session_total = 2'd0;
    seen_current = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = ev_data[line*EV_W+:EV_W];
      session = event_data[`ATK_EV_SESSION];
      is_start = ev_valid[line] && !ev_abandon[line] &&
          (event_data[`ATK_EV_KIND] == `ATK_EV_PKT || event_data[`ATK_EV_KIND] == `ATK_EV_REFUSED);
      session_class = CLASS_DROP;
      start_ctx[line] = cur_ctx_next;
      start_first[line] = 1'b0;
      start_src[line] = cur_src;
      start_from_line[line] = cur_from_line;
      start_from[line] = cur_from;
      if (is_start) begin
        if (!cur_valid_next) begin
          // first session after enable starts at its first number
          session_class = CLASS_CURRENT;
          start_first[line] = 1'b1;
          cur_valid_next = 1'b1;
          cur_session_next = session;
          base_next[cur_ctx_next] = {{(64 - SEQ_W) {1'b0}}, event_data[`ATK_EV_SEQ]};
          init_next = 1'b1;
          init_ctx_next = cur_ctx_next;
          init_key_next = {K_W{1'b0}};
          init_full_next = {{(64 - SEQ_W) {1'b0}}, event_data[`ATK_EV_SEQ]};
          session_total = session_total + 1'b1;
          cur_from_line = 1'b1;
          cur_from = line[1:0];
        end else if (session == cur_session_next) begin
          session_class = CLASS_CURRENT;
        end else if (old_open_next && prev_valid_next && session == prev_session_next) begin
          if (!old_flush_next) begin
            session_class = CLASS_OLD;
            start_ctx[line] = !cur_ctx_next;
            start_src[line] = cur_ctx_next ? SRC_CTX0 : SRC_CTX1;
            start_from_line[line] = 1'b0;
          end
        end else if (!old_open_next && prev_valid_next && session == prev_session_next) begin
          if (silent_reg) begin
            // takeback: the previous session returns at its saved number
            session_class = CLASS_CURRENT;
            start_ctx[line] = !cur_ctx_next;
            start_src[line] = SRC_SAVED;
            start_from_line[line] = 1'b0;
            cur_src = SRC_SAVED;
            cur_from_line = 1'b0;
            base_next[!cur_ctx_next] = saved_base_reg;
            init_next = 1'b1;
            init_ctx_next = !cur_ctx_next;
            init_key_next = saved_key_reg;
            init_full_next = saved_full_reg;
            saved_base_next = base_reg[cur_ctx_next];
            saved_key_next = expected_key[cur_ctx_next*K_W+:K_W];
            saved_full_next = expected_full[cur_ctx_next*64+:64];
            prev_session_next = cur_session_next;
            cur_session_next = session;
            cur_ctx_next = !cur_ctx_next;
            old_open_next = 1'b1;
            old_flush_next = 1'b0;
            session_total = session_total + 1'b1;
          end
        end else if (!old_open_next) begin
          // new session in the other context, the current one drains
          session_class = CLASS_CURRENT;
          start_ctx[line] = !cur_ctx_next;
          start_src[line] = SRC_START;
          start_from_line[line] = 1'b0;
          cur_src = SRC_START;
          cur_from_line = 1'b0;
          base_next[!cur_ctx_next] = start_full;
          // A first session opened by an earlier line of this cycle keeps
          // its own set-up, so both contexts start in one cycle.
          init_other_next = init_next;
          other_full_next = init_full_next;
          init_next = 1'b1;
          init_ctx_next = !cur_ctx_next;
          init_key_next = {K_W{1'b0}};
          init_full_next = start_full;
          saved_base_next = base_reg[cur_ctx_next];
          saved_key_next = expected_key[cur_ctx_next*K_W+:K_W];
          saved_full_next = expected_full[cur_ctx_next*64+:64];
          prev_valid_next = 1'b1;
          prev_session_next = cur_session_next;
          cur_session_next = session;
          cur_ctx_next = !cur_ctx_next;
          old_open_next = 1'b1;
          old_flush_next = 1'b0;
          session_total = session_total + 1'b1;
        end
        if (session_class == CLASS_CURRENT) seen_current = 1'b1;
      end
      start_class_drop[line] = session_class == CLASS_DROP;
    end

    // The previous session keeps the E that its flush ended with.
    if (old_open) begin
      saved_base_next = base_reg[!cur_ctx];
      saved_key_next  = expected_key[!cur_ctx*K_W+:K_W];
      saved_full_next = expected_full[!cur_ctx*64+:64];
    end
    if (old_done) begin
      old_open_next  = 1'b0;
      old_flush_next = 1'b0;
    end
  end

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
    if (rst || seen_current || (init_next && !old_open)) last_seen_reg <= now_tq;
    if (rst || (old_open_next && !old_open)) drain_start_reg <= now_tq;
    if (rst) begin
      silent_reg  <= 1'b0;
      drained_reg <= 1'b0;
    end else begin
      silent_reg  <= (seen_current || (init_next && !old_open)) ? silent_set : silent_kept;
      drained_reg <= (old_open_next && !old_open) ? drained_set : drained_kept;
    end
  end

  // START KEYS
  reg [K_W-1:0] start_key[0:LINES-1];
  reg [LINES-1:0] start_far;
  reg [LINES-1:0] start_fault;

  always @(*) begin : start_keys
    integer line;
    reg [3:0] from;
    reg [1:0] src;
    for (line = 0; line < LINES; line = line + 1) begin
      src  = start_src[line];
      from = line[3:0] * LINES[3:0] + {2'd0, start_from[line]};
      if (start_from_line[line]) begin
        start_key[line]   = key_from[from];
        start_far[line]   = far_from[from];
        start_fault[line] = fault_from[from];
      end else begin
        start_key[line]   = key_of[line*4+{30'd0, src}];
        start_far[line]   = far_of[line*4+{30'd0, src}];
        start_fault[line] = fault_of[line*4+{30'd0, src}];
      end
      if (start_first[line]) begin
        start_key[line]   = {K_W{1'b0}};
        start_far[line]   = 1'b0;
        start_fault[line] = 1'b0;
      end
    end
  end

  // A stale packet or heartbeat, or one too far ahead of E, counts as stale.
  reg [1:0] stale_total;

  always @(*) begin : stale_starts
    integer line;
    reg [EV_W-1:0] event_data;
    stale_total = 2'd0;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = ev_data[line*EV_W+:EV_W];
      if (ev_valid[line] && !ev_abandon[line] && event_data[`ATK_EV_KIND] == `ATK_EV_PKT &&
          (start_class_drop[line] || start_fault[line]))
        stale_total = stale_total + 1'b1;
    end
  end

  // OPEN PACKETS
  reg  [LINES-1:0] open_reg;
  reg  [LINES-1:0] open_ctx_reg;
  reg  [LINES-1:0] open_drop_reg;
  reg  [LINES-1:0] open_cut_reg;
  reg  [LINES-1:0] open_far_reg;
  reg  [  K_W-1:0] open_key_reg  [0:LINES-1];
  reg  [CNT_W-1:0] open_seen_reg [0:LINES-1];  // messages so far

  // A flush cuts the old session's open packets at their messages so far.
  // An END of the same cycle comes first, so its packet is not cut.
  wire [LINES-1:0] cut_now;
  reg  [LINES-1:0] end_now;

  always @(*) begin : ends_now
    integer line;
    reg [EV_W-1:0] event_data;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = ev_data[line*EV_W+:EV_W];
      end_now[line] = ev_valid[line] && event_data[`ATK_EV_KIND] == `ATK_EV_END;
    end
  end

  genvar gline;
  generate
    for (gline = 0; gline < LINES; gline = gline + 1) begin : g_cut
      assign cut_now[gline] = open_reg[gline] && !open_drop_reg[gline] && open_ctx_reg[gline] != cur_ctx && old_flush &&
          !end_now[gline];
    end
  endgenerate

  always @(posedge clk) begin : line_state
    integer line;
    reg [EV_W-1:0] event_data;
    reg [1:0] kind;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = ev_data[line*EV_W+:EV_W];
      kind = event_data[`ATK_EV_KIND];
      pkt_valid[line] <= !rst && ev_valid[line] && kind == `ATK_EV_PKT && !event_data[`ATK_EV_HEARTBEAT];
      hb_valid[line] <= !rst && ev_valid[line] && kind == `ATK_EV_PKT && event_data[`ATK_EV_HEARTBEAT];
      ref_valid[line] <= !rst && ev_valid[line] && kind == `ATK_EV_REFUSED;
      pkt_ctx[line] <= start_ctx[line];
      pkt_drop[line] <= start_class_drop[line] || start_fault[line];
      pkt_far[line] <= start_far[line];
      pkt_key[line*K_W+:K_W] <= start_key[line];
      pkt_count[line*CNT_W+:CNT_W] <= event_data[`ATK_EV_COUNT];
      pkt_cell[line*`ATK_CELL_W+:`ATK_CELL_W] <= event_data[`ATK_EV_CELL];
      pkt_tq[line*TQ_W+:TQ_W] <= event_data[`ATK_EV_TQ];
      pkt_first[line*64+:64] <= event_data[`ATK_EV_SEQ];

      msg_valid[line] <= !rst && ev_valid[line] && kind == `ATK_EV_MSG;
      msg_ctx[line] <= open_ctx_reg[line];
      msg_drop[line] <= open_drop_reg[line] || cut_now[line] || !feed_enable;
      msg_far[line] <= open_far_reg[line];
      msg_key[line*K_W+:K_W] <= open_key_reg[line] + {{(K_W - CNT_W) {1'b0}}, event_data[`ATK_EV_INDEX]};
      msg_index[line*CNT_W+:CNT_W] <= event_data[`ATK_EV_INDEX];

      end_valid[line] <= !rst && ((ev_valid[line] && kind == `ATK_EV_END && !open_cut_reg[line]) || cut_now[line]);
      end_cut[line] <= !rst && cut_now[line];
      end_late[line] <= !rst && ev_valid[line] && kind == `ATK_EV_END && open_cut_reg[line];
      // A cut is no truncation: the payload is stored whole.
      end_trunc[line] <= !cut_now[line] && event_data[`ATK_EV_TRUNC];
      end_count[line*CNT_W+:CNT_W] <= cut_now[line] ? open_seen_reg[line] : event_data[`ATK_EV_INDEX];

      // A disable abandons the open packets, and they keep DROP to their END.
      if (rst) open_reg[line] <= 1'b0;
      else if (ev_valid[line] && kind == `ATK_EV_PKT && !event_data[`ATK_EV_HEARTBEAT])
        open_reg[line] <= 1'b1;
      else if (ev_valid[line] && kind == `ATK_EV_END) open_reg[line] <= 1'b0;
      if (ev_valid[line] && kind == `ATK_EV_PKT) begin
        open_ctx_reg[line]  <= start_ctx[line];
        open_drop_reg[line] <= start_class_drop[line] || start_fault[line];
        open_far_reg[line]  <= start_far[line];
        open_key_reg[line]  <= start_key[line];
        open_seen_reg[line] <= {CNT_W{1'b0}};
        open_cut_reg[line]  <= 1'b0;
      end else begin
        if (!feed_enable) open_drop_reg[line] <= 1'b1;
        if (cut_now[line]) begin
          open_drop_reg[line] <= 1'b1;
          open_cut_reg[line]  <= 1'b1;
        end
        if (ev_valid[line] && kind == `ATK_EV_MSG)
          open_seen_reg[line] <= open_seen_reg[line] + 1'b1;
      end
    end
  end

  // The set-up takes effect with the classification, so a context's expected
  // number is in place when the start that made it reaches the search.
  assign init_valid = !rst && feed_enable && init_next;
  assign init_ctx   = init_ctx_next;
  assign init_key   = init_key_next;
  assign init_full  = init_full_next;
  assign init_other = !rst && feed_enable && init_other_next;
  assign other_full = other_full_next;

  // COUNTER PULSES
  // Stale starts and session changes of one cycle are spread over the
  // following cycles.
  reg [3:0] stale_owed_reg;
  reg [1:0] session_owed_reg;

  always @(posedge clk) begin
    if (rst) begin
      stale_owed_reg <= 4'd0;
      session_owed_reg <= 2'd0;
      cnt_stale <= 1'b0;
      cnt_session <= 1'b0;
    end else begin
      cnt_stale <= stale_owed_reg != 4'd0 || stale_total != 2'd0;
      stale_owed_reg <= stale_owed_reg + {2'd0, stale_total} - {3'd0, stale_owed_reg != 4'd0 || stale_total != 2'd0};
      cnt_session <= session_owed_reg != 2'd0 || session_total != 2'd0;
      session_owed_reg <= session_owed_reg + session_total - {1'b0, session_owed_reg != 2'd0 || session_total != 2'd0};
    end
  end

endmodule
