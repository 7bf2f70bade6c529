// Held-packet part of the sequencer decision: held verdicts, copies held past E and index inserts.
`include "atk_defs.vh"

module atk_seq_decide_held #(
    parameter integer REL_W  = 20,
    parameter integer WIDE_W = 24,
    parameter integer IDX_W  = 32
) (
    input wire reorder_on,
    input wire flush,
    input wire signed [IDX_W-1:0] head_ahead,  // head first number minus expected
    input wire head_valid,
    input wire head_old,
    input wire [`ATK_CNT16_W-1:0] head_count,
    input wire claim_valid,  // a held head of the session claims its range
    input wire [`ATK_CNT16_W-1:0] claim_count,
    input wire [3*IDX_W-1:0] head_rel,  // head first number minus each line's first number
    input wire [2:0] head_before,  // the head started before the line's packet
    input wire owner_valid,
    input wire [6:0] index_used,
    input wire [6:0] window,
    input wire [2:0] admit,
    input wire [2:0] drop_mark,
    input wire session_change,
    input wire owner_open,
    input wire [1:0] owner_line,
    input wire [1:0] head_line,
    input wire head_arriving,
    // line state
    input wire [2:0] pkt_open,
    input wire [2:0] pkt_current,
    input wire [2:0] held,
    input wire [2:0] dropped,
    input wire [3*`ATK_CNT16_W-1:0] line_count,
    input wire [9*REL_W-1:0] line_dist,
    input wire [3*`ATK_CNT16_W-1:0] line_cover,
    input wire [3*IDX_W-1:0] line_keys,
    input wire [3*`ATK_CELL_W-1:0] line_cells,
    input wire [3*`ATK_TQ_W-1:0] line_times,
    input wire [5:0] coverer,
    input wire [2:0] coverer_valid,
    // events
    input wire [3*`ATK_EV_W-1:0] dec_data,
    input wire [9*REL_W-1:0] start_gap,  // first number of a line minus another's, new slot
    input wire [2:0] msg3,
    input wire [2:0] pkt3,
    input wire [2:0] end3,
    input wire [2:0] cover_hit,
    input wire [3*`ATK_CNT16_W-1:0] cover_extent,
    // live verdicts
    input wire [5:0] verdict_bits,
    input wire [2:0] past,
    // packet starts of the cycle
    input wire [2:0] held_start,
    input wire [2:0] indexed_start,
    input wire [2:0] dropped_start,
    input wire [2:0] change_at,
    input wire [8:0] open_seen,
    input wire [2:0] cover_skip,
    input wire flush_cycle,
    input wire [3*REL_W-1:0] hold_base,
    input wire [3*IDX_W-1:0] start_keys,
    // verdicts
    output reg [REL_W-1:0] held_span,  // numbers from expected carried by the held head
    output reg [2:0] claim,  // the owner's message is in the range the held head claims
    output reg [2:0] carried,  // an entry carried the live copy's message when its packet started
    output reg [5:0] final_verdicts,
    output reg [2:0] past_held,
    output reg look_valid,
    output reg [1:0] look_line,
    output reg held_write,
    output reg [1:0] held_write_line,
    // next state
    output reg [2:0] held_next,
    output reg [2:0] indexed_next,
    output reg [2:0] dropped_next,
    output reg [3*`ATK_CNT16_W-1:0] line_cover_next,
    output reg [5:0] coverer_next,
    output reg [2:0] coverer_valid_next,
    // index inserts
    output reg [2:0] ins_valid,
    output reg [3*IDX_W-1:0] ins_key,
    output reg [3*`ATK_CNT16_W-1:0] ins_count,
    output reg [3*`ATK_CELL_W-1:0] ins_cell,
    output reg [3*`ATK_TQ_W-1:0] ins_tq
);

  // PARAMETERS
  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer TQ_W = `ATK_TQ_W;

  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};

  // FUNCTIONS
  `include "atk_seq_widen.vh"

  // UNPACK
  reg [EV_W-1:0] in3_data[0:LINES-1];
  reg [CNT_W-1:0] index3[0:LINES-1];
  reg [CNT_W-1:0] pkt_count[0:LINES-1];
  reg [CNT_W-1:0] cover_count[0:LINES-1];
  reg signed [REL_W-1:0] line_distance[0:LINES*LINES-1];
  reg signed [REL_W-1:0] gap[0:LINES*LINES-1];

  always @(*) begin : unpack
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in3_data[i] = dec_data[i*EV_W+:EV_W];
      index3[i] = in3_data[i][`ATK_EV_INDEX];
      pkt_count[i] = line_count[i*CNT_W+:CNT_W];
      cover_count[i] = line_cover[i*CNT_W+:CNT_W];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) begin
      line_distance[i] = line_dist[i*REL_W+:REL_W];
      gap[i] = start_gap[i*REL_W+:REL_W];
    end
  end

  // HELD HEAD AT E
  // A live copy is DUP inside the range of a held head that carries E, and
  // inside the prefix that entries carried when its packet started. The
  // owner delivers through either range, and its messages there are DUP
  // because the entries' copies were joined. The prefix is taken because the
  // head register can still show a passed head, or a distance to the
  // previous E, in the cycles after E or the head moves.
  always @(*) begin : head_claim
    integer i;
    reg signed [IDX_W-1:0] span;
    reg [IDX_W-1:0] offset;
    span = $signed({16'd0, head_count}) + head_ahead;
    held_span = {REL_W{1'b0}};
    if (reorder_on && head_valid && head_old == flush && head_ahead <= 0 && span > 0)
      held_span = (span > $signed(
          {{(IDX_W - REL_W + 1) {1'b0}}, REL_MAX[REL_W-2:0]}
      )) ? REL_MAX : span[REL_W-1:0];
    for (i = 0; i < LINES; i = i + 1) begin
      offset = {{(IDX_W - CNT_W) {1'b0}}, index3[i]} - head_rel[i*IDX_W+:IDX_W];
      carried[i] = msg3[i] && pkt_current[i] && !held[i] && !dropped[i] && index3[i] < cover_count[i];
      claim[i] = owner_valid && {30'd0, owner_line} == i && (carried[i] || claim_valid &&
          head_before[i] && !offset[IDX_W-1] && offset < {{(IDX_W - CNT_W) {1'b0}}, claim_count});
    end
  end

  // HELD VERDICTS
  // A held line is no candidate. Its messages are DUP up to the covered
  // number and HELD above it. A dropped line keeps DUP up to its cover too.
  reg [5:0] base_verdicts;

  always @(*) begin : held_verdicts
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      base_verdicts[i*2+:2] = verdict_bits[i*2+:2];
      if (msg3[i] && pkt_current[i] && held[i]) begin
        base_verdicts[i*2+:2] = (index3[i] < cover_count[i]) ? `ATK_VD_DUP : `ATK_VD_HELD;
      end else if (msg3[i] && pkt_current[i] && dropped[i] && index3[i] < cover_count[i]) begin
        base_verdicts[i*2+:2] = `ATK_VD_DUP;
      end
    end
  end

  // LIVE COPY PAST THE CARRIER OF E
  // A live copy that runs past the owner, or past a held head at E, is held
  // from that message when the window has room, and dropped from it when not.
  // The starts of the cycle take their slots first.
  reg [2:0] past_drop;
  reg [1:0] verdict[0:LINES-1];

  always @(*) begin : past_hold
    integer i;
    reg [6:0] room_used;
    room_used = index_used + {6'd0, admit[0]} + {6'd0, admit[1]} + {6'd0, admit[2]};
    past_held = 3'b000;
    past_drop = 3'b000;
    for (i = 0; i < LINES; i = i + 1) begin
      if (reorder_on && msg3[i] && past[i]) begin
        if (room_used < window) begin
          room_used = room_used + 1'b1;
          past_held[i] = 1'b1;
        end else begin
          past_drop[i] = 1'b1;
        end
      end
    end
  end

  always @(*) begin : past_verdicts
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      final_verdicts[i*2+:2] = past_held[i] ? `ATK_VD_HELD : base_verdicts[i*2+:2];
      verdict[i] = final_verdicts[i*2+:2];
    end
  end

  // SKEW AND HISTORY
  // A held first message enters the history like a delivered one.
  always @(*) begin : skew_pick
    integer i;
    held_write = 1'b0;
    held_write_line = 2'd0;
    look_valid = 1'b0;
    look_line = 2'd0;
    for (i = LINES - 2; i >= 0; i = i - 1) begin
      if (msg3[i] && pkt_current[i] && held[i] && verdict[i] == `ATK_VD_HELD &&
          index3[i] == {CNT_W{1'b0}}) begin
        held_write = 1'b1;
        held_write_line = i[1:0];
      end
      if (msg3[i] && pkt_current[i] && verdict[i] == `ATK_VD_DUP && index3[i] == {CNT_W{1'b0}}) begin
        look_valid = 1'b1;
        look_line  = i[1:0];
      end
    end
  end

  // HELD PACKETS
  // A packet given a slot is inserted with its covered prefix, which comes
  // from the index and from the other lines' packets that carry its first
  // number, the owner among them. A session change on an earlier line of the
  // cycle makes every index entry old, so the index answer is dropped. A
  // session change on a later line clears the hold again.
  always @(*) begin : hold
    integer i, j;
    reg earlier_change;
    reg later_change;
    reg other_open;
    reg [CNT_W-1:0] other_count;
    reg signed [REL_W-1:0] line_gap;
    reg [CNT_W:0] extent;
    reg [CNT_W:0] covered;
    reg coverer_found;
    reg [1:0] coverer_line;
    reg [1:0] ended_line;
    reg signed [WIDE_W-1:0] lowered;
    reg [CNT_W:0] live_covered;

    held_next = held_start;
    coverer_next = coverer;
    coverer_valid_next = coverer_valid;
    indexed_next = indexed_start;
    dropped_next = dropped_start;
    line_cover_next = line_cover;
    ins_valid = 3'b000;
    ins_key = {(3 * IDX_W) {1'b0}};
    ins_count = {(3 * CNT_W) {1'b0}};
    ins_cell = {(3 * `ATK_CELL_W) {1'b0}};
    ins_tq = {(3 * TQ_W) {1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      later_change = 1'b0;
      for (j = i + 1; j < LINES; j = j + 1) if (change_at[j]) later_change = 1'b1;

      earlier_change = 1'b0;
      for (j = 0; j < i; j = j + 1) if (change_at[j]) earlier_change = 1'b1;

      // During a flush the covered prefix starts at the new session's
      // expected number, and the index answers in the old session's keys, so
      // only the lines cover the packet.
      covered = {(CNT_W + 1) {1'b0}};
      coverer_found = 1'b0;
      coverer_line = 2'd0;
      if (flush_cycle && hold_base[i*REL_W+REL_W-1])
        covered = {(CNT_W + 1) {1'b0}} - hold_base[i*REL_W+:CNT_W+1];
      if (cover_hit[i] && !earlier_change && !flush_cycle)
        covered = {1'b0, cover_extent[i*CNT_W+:CNT_W]};
      for (j = 0; j < LINES; j = j + 1) begin
        if (j < i && pkt3[j]) begin
          other_open  = open_seen[i*LINES+j] && !drop_mark[j];
          other_count = in3_data[j][`ATK_EV_COUNT];
        end else begin
          other_open  = pkt_open[j] && pkt_current[j] && !dropped[j] && !pkt3[j];
          other_count = pkt_count[j];
        end
        line_gap = gap[i*LINES+j];
        extent   = {1'b0, other_count} - line_gap[CNT_W:0];
        if (j != i && other_open && line_gap >= 0 && widen(
                line_gap
            ) < widen_count(
                {1'b0, other_count}
            ) && extent >= covered) begin
          covered = extent;
          coverer_found = 1'b1;
          coverer_line = j[1:0];
        end
      end

      // A live packet keeps the prefix that entries carry, from the index and
      // from held packets still open on the other lines.
      live_covered = {(CNT_W + 1) {1'b0}};
      if (cover_hit[i] && !earlier_change && !flush_cycle)
        live_covered = {1'b0, cover_extent[i*CNT_W+:CNT_W]};
      for (j = 0; j < LINES; j = j + 1) begin
        line_gap = gap[i*LINES+j];
        extent   = {1'b0, pkt_count[j]} - line_gap[CNT_W:0];
        if (j != i && !pkt3[j] && held[j] && pkt_open[j] && pkt_current[j] && !dropped[j] &&
            line_gap >= 0 && widen(
                line_gap
            ) < widen_count(
                {1'b0, pkt_count[j]}
            ) && extent > live_covered)
          live_covered = extent;
      end

      // When the coverer ends, the cover drops to its last valid message, and
      // the rest of a copy that was covered is held from then on.
      ended_line = coverer[i*2+:2];
      lowered = widen_count({1'b0, index3[ended_line]}) -
          widen(line_distance[i*LINES+{30'd0, ended_line}]);

      if (admit[i]) begin
        if (!later_change) held_next[i] = 1'b1;
        indexed_next[i] = 1'b1;
        line_cover_next[i*CNT_W+:CNT_W] = covered[CNT_W-1:0];
        coverer_next[i*2+:2] = coverer_line;
        coverer_valid_next[i] = coverer_found;
        // A coverer that ends in the start's cycle lowers the new cover at once.
        line_gap = gap[i*LINES+{30'd0, coverer_line}];
        lowered = widen_count({1'b0, index3[coverer_line]}) - widen(line_gap);
        if (coverer_found && end3[coverer_line]) begin
          coverer_valid_next[i] = 1'b0;
          if (lowered < widen_count(covered))
            line_cover_next[i*CNT_W+:CNT_W] = (lowered < 0) ? {CNT_W{1'b0}} : lowered[CNT_W-1:0];
        end
        ins_valid[i] = 1'b1;
        ins_key[i*IDX_W+:IDX_W] = start_keys[i*IDX_W+:IDX_W];
        ins_count[i*CNT_W+:CNT_W] = in3_data[i][`ATK_EV_COUNT];
        ins_cell[i*`ATK_CELL_W+:`ATK_CELL_W] = in3_data[i][`ATK_EV_CELL];
        ins_tq[i*TQ_W+:TQ_W] = in3_data[i][`ATK_EV_TQ];
      end else if (past_held[i]) begin
        if (!session_change) held_next[i] = 1'b1;
        indexed_next[i] = 1'b1;
        line_cover_next[i*CNT_W+:CNT_W] = index3[i];
        coverer_next[i*2+:2] = owner_open ? owner_line : head_line;
        coverer_valid_next[i] = owner_open || head_arriving;
        ins_valid[i] = 1'b1;
        ins_key[i*IDX_W+:IDX_W] = line_keys[i*IDX_W+:IDX_W];
        ins_count[i*CNT_W+:CNT_W] = pkt_count[i];
        ins_cell[i*`ATK_CELL_W+:`ATK_CELL_W] = line_cells[i*`ATK_CELL_W+:`ATK_CELL_W];
        ins_tq[i*TQ_W+:TQ_W] = line_times[i*TQ_W+:TQ_W];
      end else if (cover_skip[i]) begin
        if (!later_change) dropped_next[i] = 1'b1;
        line_cover_next[i*CNT_W+:CNT_W] = covered[CNT_W-1:0];
      end else if (pkt3[i]) begin
        line_cover_next[i*CNT_W+:CNT_W] = live_covered[CNT_W-1:0];
      end else if (held[i] && coverer_valid[i] && end3[ended_line]) begin
        coverer_valid_next[i] = 1'b0;
        if (lowered < widen_count({1'b0, cover_count[i]}))
          line_cover_next[i*CNT_W+:CNT_W] = (lowered < 0) ? {CNT_W{1'b0}} : lowered[CNT_W-1:0];
      end
      if (drop_mark[i] && !later_change || past_drop[i] && !session_change) begin
        dropped_next[i] = 1'b1;
        line_cover_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
    end
  end

endmodule
