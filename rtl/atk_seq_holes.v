// Holes above R of one feed, their timers, loss requests and records, and the heartbeat marks.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_holes (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        feed_enable,
    input  wire [              `ATK_SEQ_TIMEOUT_W-1:0] reorder_to,
    input  wire [              `ATK_SEQ_TIMEOUT_W-1:0] recover_to,
    input  wire [                       `ATK_TQ_W-1:0] now_tq,
    input  wire                                        front_ctx,
    input  wire                                        flush,            // the front context is being flushed
    input  wire                                        init_valid,
    input  wire                                        init_ctx,
    input  wire [               `ATK_SEQ_CONTEXTS-1:0] clear,
    // R, the arriving flags and L of the front context
    input  wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_key,
    input  wire [               `ATK_SEQ_CONTEXTS-1:0] arriving,
    input  wire [                      `ATK_SQM_W-1:0] lowest,
    input  wire                                        lowest_ctx,       // context of L, three cycles ahead
    // L's row from the slot table
    output reg                                         hole_read_valid,
    output reg  [                `ATK_SEQ_ENTRY_W-1:0] hole_read_entry,
    input  wire                                        hole_read_ready,
    input  wire                                        read_valid,
    input  wire [                      `ATK_SQR_W-1:0] read_data,
    // rows as the slot table writes them
    input  wire                                        write_valid,
    input  wire [                `ATK_SEQ_ENTRY_W-1:0] write_entry,
    input  wire [                   2*`ATK_TQ_W+1:0] write_reveal,
    // heartbeats and truncating ends raise the marks
    input  wire                                        decision_valid,
    input  wire [                      `ATK_SQD_W-1:0] decision_data,
    input  wire [                      `ATK_SQS_W-1:0] decision_start,
    input  wire                                        trunc_valid,
    input  wire [                      `ATK_SQU_W-1:0] trunc_data,
    // losses as the R stage applied them
    input  wire                                        lost_valid,
    input  wire                                        lost_ctx,
    input  wire [                  `ATK_SEQ_KEY_W-1:0] lost_from,
    input  wire [                  `ATK_SEQ_KEY_W-1:0] lost_to,
    input  wire [                      `ATK_SQL_W-1:0] lost_tag,
    // marks for the engine, loss requests and hole records
    output wire [               `ATK_SEQ_CONTEXTS-1:0] mark_valid,
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] mark_key,
    output reg                                         step_valid,
    output reg  [                      `ATK_SQT_W-1:0] step_data,
    input  wire                                        step_ready,
    output wire                                        hole_room,        // a loss of three pieces fits
    output reg                                         hole_valid,
    output reg  [                     `ATK_SQLH_W-1:0] hole_data,
    input  wire [                `ATK_SEQ_HOLES_W-1:0] hole_count
);

  localparam integer CONTEXTS = `ATK_SEQ_CONTEXTS;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer HOLE_W = `ATK_SQLH_W;
  localparam integer E_W = `ATK_SEQ_ENTRY_W;
  localparam integer REVEAL_W = 2 * TQ_W + 2;
  localparam integer WRITES = 4;  // rows kept besides the one being written
  localparam integer STEP_WAIT = 7;  // cycles from a taken request to its applied loss
  localparam [`ATK_SEQ_HOLES_W-1:0] ROOM_LEFT = 3'd1;  // most holes waiting when a loss may come

  `include "atk_seq_key.vh"

  // an earlier time, taken by the larger age
  function automatic older;
    input [TQ_W-1:0] now;
    input [TQ_W-1:0] left;
    input [TQ_W-1:0] right;
    begin
      older = (now - right) < (now - left);
    end
  endfunction

  // MARKS
  // One a context: the highest number announced above R + 1, with the time,
  // line and packet time of the first heartbeat or truncation that raised it
  // since it was last clear.
  reg [CONTEXTS-1:0] mark_valid_reg;
  reg [K_W-1:0] mark_key_reg[0:CONTEXTS-1];
  reg [TQ_W-1:0] mark_time_reg[0:CONTEXTS-1];
  reg [1:0] mark_line_reg[0:CONTEXTS-1];
  reg [TQ_W-1:0] mark_packet_reg[0:CONTEXTS-1];

  reg [K_W-1:0] run[0:CONTEXTS-1];  // R + 1

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < CONTEXTS; ctx_index = ctx_index + 1) begin : g_marks
      assign mark_valid[ctx_index] = mark_valid_reg[ctx_index];
      assign mark_key[ctx_index*K_W+:K_W] = mark_key_reg[ctx_index];

      always @(*) run[ctx_index] = run_key[ctx_index*K_W+:K_W] + 1'b1;
    end
  endgenerate

  wire heartbeat = decision_valid && decision_data[`ATK_SQD_KIND] == `ATK_EV_PKT &&
      decision_data[`ATK_SQD_HEARTBEAT] && !decision_data[`ATK_SQD_DROP];

  always @(posedge clk) begin : marks
    integer ctx;
    reg raise;
    reg [K_W-1:0] key;
    reg [TQ_W-1:0] time_now;
    reg [1:0] line;
    reg [TQ_W-1:0] packet;
    reg kept;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (trunc_valid && trunc_data[`ATK_SQU_CTX] == ctx[0]) begin
        raise = 1'b1;
        key = trunc_data[`ATK_SQU_KEY];
        time_now = trunc_data[`ATK_SQU_TQ];
        line = trunc_data[`ATK_SQU_LINE];
        packet = trunc_data[`ATK_SQU_PACKET_TQ];
      end else begin
        raise = heartbeat && decision_data[`ATK_SQD_CTX] == ctx[0];
        key = decision_start[`ATK_SQS_KEY];
        time_now = decision_start[`ATK_SQS_START_TQ];
        line = decision_start[`ATK_SQS_LINE];
        packet = decision_start[`ATK_SQS_PACKET_TQ];
      end
      raise = raise && below_key(run[ctx], key);

      // The mark clears once R + 1 reaches it.
      kept  = mark_valid_reg[ctx] && below_key(run[ctx], mark_key_reg[ctx]);
      if (rst || !feed_enable || clear[ctx] || (init_valid && init_ctx == ctx[0])) begin
        mark_valid_reg[ctx] <= 1'b0;
      end else if (raise && !kept) begin
        mark_valid_reg[ctx]  <= 1'b1;
        mark_key_reg[ctx]    <= key;
        mark_time_reg[ctx]   <= time_now;
        mark_line_reg[ctx]   <= line;
        mark_packet_reg[ctx] <= packet;
      end else begin
        mark_valid_reg[ctx] <= kept;
        if (raise && below_key(mark_key_reg[ctx], key)) mark_key_reg[ctx] <= key;
      end
    end
  end

  // REVEAL OF L
  // L's row is read once for each entry that becomes L, and the hole waits
  // until it is there. A row write to the kept entry means that the entry
  // was freed and taken again, so the kept row is no longer L's.
  reg reveal_have_reg;
  reg reveal_current_reg;  // no row write to the entry since its read
  reg reveal_pending_reg;
  reg [`ATK_SEQ_ENTRY_W-1:0] reveal_entry_reg;
  reg [K_W-1:0] reveal_key_reg;
  reg [TQ_W-1:0] reveal_time_reg;
  reg [1:0] reveal_line_reg;
  reg [TQ_W-1:0] reveal_packet_reg;

  // L comes from a three-stage tree, and counts only while it is the front
  // context's. Its row can be read before, while a flush ends.
  reg [2:0] lowest_ctx_reg;
  reg [2:0] lowest_known_reg;

  always @(posedge clk) begin
    lowest_ctx_reg   <= {lowest_ctx_reg[1:0], lowest_ctx};
    lowest_known_reg <= rst ? 3'b000 : {lowest_known_reg[1:0], 1'b1};
  end

  wire lowest_front = lowest_known_reg[2] && lowest_ctx_reg[2] == front_ctx;
  wire lowest_seen = lowest[`ATK_SQM_VALID];
  wire lowest_on = lowest_seen && lowest_front;
  wire lowest_same = reveal_entry_reg == lowest[`ATK_SQM_ENTRY] && reveal_key_reg == lowest[`ATK_SQM_KEY];
  wire reveal_known = reveal_have_reg && reveal_current_reg && lowest_same;

  // A read returns the row as it stood before the write of its own cycle,
  // so a write from the cycle of the read to the cycle of its return leaves
  // the returned row stale as well. The flag falls at the end of the write's
  // cycle, before L can show the new entry a cycle after its row write.
  wire lowest_write_hit = write_valid && write_entry == lowest[`ATK_SQM_ENTRY];
  wire reveal_write_hit = write_valid && write_entry == reveal_entry_reg;

  // A loss whose L was not found among the recent rows reads L's row
  // itself, and its records wait for it. The two reads never overlap.
  reg cut_fetch_reg;
  reg cut_fetch_pending_reg;
  reg cut_current_reg;  // no row write to the named entry since its read
  reg [E_W-1:0] cut_entry_reg;

  // A fetched row that a write has made stale is read again.
  wire cut_write_hit = write_valid && write_entry == cut_entry_reg;
  wire cut_returned = read_valid && cut_fetch_pending_reg;
  wire cut_row_current = cut_current_reg && !cut_write_hit;

  wire lowest_read = feed_enable && lowest_seen && !reveal_pending_reg && !reveal_known && !cut_fetch_reg;
  wire cut_read = cut_fetch_reg && !cut_fetch_pending_reg && !reveal_pending_reg;
  wire lowest_read_taken = lowest_read && hole_read_ready;
  wire lowest_returned = read_valid && !cut_fetch_pending_reg;

  always @(*) begin
    hole_read_valid = lowest_read || cut_read;
    hole_read_entry = cut_read ? cut_entry_reg : lowest[`ATK_SQM_ENTRY];
  end

  always @(posedge clk) begin : reveal
    if (lowest_read_taken) begin
      reveal_entry_reg <= lowest[`ATK_SQM_ENTRY];
      reveal_key_reg   <= lowest[`ATK_SQM_KEY];
    end
    if (lowest_read_taken) reveal_current_reg <= !lowest_write_hit;
    else if (reveal_write_hit) reveal_current_reg <= 1'b0;
    if (lowest_returned) begin
      reveal_time_reg   <= read_data[`ATK_SQR_REVEAL_TQ];
      reveal_line_reg   <= read_data[`ATK_SQR_REVEAL_LINE];
      reveal_packet_reg <= read_data[`ATK_SQR_REVEAL_PACKET_TQ];
    end
    if (rst || !feed_enable) begin
      reveal_have_reg <= 1'b0;
      reveal_pending_reg <= 1'b0;
    end else if (lowest_read_taken) begin
      reveal_have_reg <= 1'b0;
      reveal_pending_reg <= 1'b1;
    end else if (lowest_returned) begin
      reveal_have_reg <= 1'b1;
      reveal_pending_reg <= 1'b0;
    end
  end

  // RECENT ROWS
  // The rows of the last inserts, which L of a window-full or quota loss
  // can be before the holes unit sees it as L.
  reg [WRITES-1:0] written_valid_reg;
  reg [WRITES*E_W-1:0] written_entry_reg;
  reg [WRITES*REVEAL_W-1:0] written_reveal_reg;

  always @(posedge clk) begin
    written_valid_reg  <= rst ? {WRITES{1'b0}} : {written_valid_reg[WRITES-2:0], write_valid};
    written_entry_reg  <= {written_entry_reg[(WRITES-1)*E_W-1:0], write_entry};
    written_reveal_reg <= {written_reveal_reg[(WRITES-1)*REVEAL_W-1:0], write_reveal};
  end

  wire named = lost_tag[`ATK_SQL_LOWEST_SENT];
  wire named_valid = lost_tag[`ATK_SQL_LOWEST_VALID];
  wire [E_W-1:0] named_entry = lost_tag[`ATK_SQL_LOWEST_ENTRY];
  reg named_written;
  reg [REVEAL_W-1:0] named_reveal;

  // the newest row of the named entry wins
  always @(*) begin : named_row
    integer age;
    named_written = 1'b0;
    named_reveal  = {REVEAL_W{1'b0}};
    for (age = WRITES - 1; age >= 0; age = age - 1) begin
      if (written_valid_reg[age] && written_entry_reg[age*E_W+:E_W] == named_entry) begin
        named_written = 1'b1;
        named_reveal  = written_reveal_reg[age*REVEAL_W+:REVEAL_W];
      end
    end
    if (write_valid && write_entry == named_entry) begin
      named_written = 1'b1;
      named_reveal  = write_reveal;
    end
  end

  wire named_read = reveal_have_reg && reveal_current_reg && reveal_entry_reg == named_entry;

  // HOLE
  // The hole runs from R + 1 to just below the lower of L and the mark while
  // no ready entry arrives. Its reveal is the earlier of L's and the mark's.
  wire [K_W-1:0] front_run = run[front_ctx];
  wire mark_on = mark_valid_reg[front_ctx] && below_key(front_run, mark_key_reg[front_ctx]);
  wire lowest_above = lowest_on && below_key(front_run, lowest[`ATK_SQM_KEY]);
  wire mark_lower = mark_on && (!lowest_above || below_key(mark_key_reg[front_ctx], lowest[`ATK_SQM_KEY]));
  wire [K_W-1:0] hole_end = mark_lower ? mark_key_reg[front_ctx] : lowest[`ATK_SQM_KEY];  // one past the hole
  wire by_mark = mark_on && (!lowest_above || older(now_tq, mark_time_reg[front_ctx], reveal_time_reg));
  wire open_now = feed_enable && lowest_front && !arriving[front_ctx] &&
      (lowest_above || mark_on) && (reveal_known || !lowest_above);

  // REPORTED GAPS
  // A hole stays reported while R + 1 is at or below its gap record's last
  // number.
  reg [CONTEXTS-1:0] reported_valid_reg;
  reg [K_W-1:0] reported_last_reg[0:CONTEXTS-1];

  wire reported = reported_valid_reg[front_ctx] && !below_key(reported_last_reg[front_ctx], front_run);

  // TIMER
  // The hole and its age are registered, and the timer acts in the next
  // cycle while the hole is the same.
  reg open_reg;
  reg front_reg;
  reg [K_W-1:0] from_reg;
  reg [K_W-1:0] end_reg;
  reg [TQ_W-1:0] age_reg;
  reg [1:0] line_reg;
  reg [TQ_W-1:0] packet_reg;

  always @(posedge clk) begin
    open_reg   <= !rst && open_now;
    front_reg  <= front_ctx;
    from_reg   <= front_run;
    end_reg    <= hole_end;
    age_reg    <= now_tq - (by_mark ? mark_time_reg[front_ctx] : reveal_time_reg);
    line_reg   <= by_mark ? mark_line_reg[front_ctx] : reveal_line_reg;
    packet_reg <= by_mark ? mark_packet_reg[front_ctx] : reveal_packet_reg;
  end

  wire immediate = reorder_to == {`ATK_SEQ_TIMEOUT_W{1'b0}} && recover_to == {`ATK_SEQ_TIMEOUT_W{1'b0}};
  wire [TQ_W-1:0] gap_due = {{(TQ_W - `ATK_SEQ_TIMEOUT_W - 2) {1'b0}}, reorder_to, 2'd0};
  wire [TQ_W-1:0] lost_due = {{(TQ_W - `ATK_SEQ_TIMEOUT_W - 3) {1'b0}}, {1'b0, reorder_to} + {1'b0, recover_to}, 2'd0};
  wire [TQ_W-1:0] age = age_reg[TQ_W-1] ? {TQ_W{1'b0}} : age_reg;  // a negative age counts as zero

  wire stable = open_reg && open_now && front_reg == front_ctx && from_reg == front_run && end_reg == hole_end;

  // CUTS OF AN APPLIED LOSS
  // An applied loss is cut at the mark and at the end of a reported gap, as
  // they stood when it was applied, and each piece goes out in its own cycle.
  reg cut_valid_reg;
  reg cut_ctx_reg;
  reg [K_W-1:0] cut_from_reg;
  reg [K_W-1:0] cut_to_reg;
  reg [2:0] cut_reason_reg;
  reg cut_mark_reg;
  reg [K_W-1:0] cut_mark_key_reg;
  reg [K_W-1:0] cut_mark_last_reg;  // the mark minus one
  reg cut_reported_reg;
  reg [K_W-1:0] cut_reported_last_reg;
  reg [K_W-1:0] cut_reported_next_reg;  // the gap's last number plus one
  reg cut_lowest_reg;  // L's item
  reg cut_declarer_reg;  // the window-full start's item
  reg [TQ_W-1:0] cut_time_reg[0:2];  // L, mark, declarer
  reg cut_order_reg;  // the items' times are ordered in this cycle
  reg cut_mark_first_reg;  // the mark's time before L's
  reg cut_declarer_first_reg;  // the declarer's time before L's
  reg cut_declarer_early_reg;  // the declarer's time before the mark's
  reg [1:0] cut_line_reg[0:2];
  reg [TQ_W-1:0] cut_packet_reg[0:2];

  wire [`ATK_SEQ_HOLES_W-1:0] holes_waiting = hole_count + {{(`ATK_SEQ_HOLES_W - 1) {1'b0}}, hole_valid};
  wire queue_room = holes_waiting < `ATK_SEQ_HOLES;

  assign hole_room = !cut_valid_reg && !lost_valid && holes_waiting <= ROOM_LEFT;

  reg [K_W-1:0] piece_to;
  reg piece_in_gap;
  reg piece_below_mark;
  reg [1:0] piece_item;

  reg piece_last;  // the last piece of the loss
  reg [K_W-1:0] piece_next;

  // The order of the items' times is taken when the loss is applied, because
  // two compares of ages in a row do not fit the cycle of a piece.
  wire [TQ_W-1:0] named_time = named_reveal[REVEAL_W-1-:TQ_W];
  wire [TQ_W-1:0] lowest_time = named && named_written ? named_time : reveal_time_reg;

  // Ends are taken at the end of the reported gap, below the mark or at the
  // loss's end, each compare on registers.
  always @(*) begin : piece
    reg at_mark;
    reg at_gap;
    piece_in_gap = cut_reported_reg && !below_key(cut_reported_last_reg, cut_from_reg);
    at_mark = cut_mark_reg && below_key(cut_from_reg, cut_mark_key_reg) && !below_key(cut_to_reg, cut_mark_key_reg);
    at_gap = piece_in_gap && below_key(cut_reported_last_reg, cut_to_reg) &&
        (!at_mark || below_key(cut_reported_last_reg, cut_mark_last_reg));
    piece_to = at_gap ? cut_reported_last_reg : at_mark ? cut_mark_last_reg : cut_to_reg;
    piece_next = at_gap ? cut_reported_next_reg : cut_mark_key_reg;
    piece_last = !at_gap && !at_mark;
    piece_below_mark = cut_mark_reg && (at_gap ? below_key(cut_reported_last_reg, cut_mark_key_reg) :
                                        at_mark || below_key(cut_to_reg, cut_mark_key_reg));

    // The item with the earliest time: L, the mark while the piece lies
    // below it, the declaring start. On a tie L comes first.
    piece_item = cut_lowest_reg ? (piece_below_mark && cut_mark_first_reg ? 2'd1 : 2'd0) :
        piece_below_mark ? 2'd1 : 2'd2;
    if (cut_declarer_reg && (piece_item == 2'd0 && cut_declarer_first_reg ||
                             piece_item == 2'd1 && cut_declarer_early_reg))
      piece_item = 2'd2;
  end

  wire cut_send = cut_valid_reg && !cut_fetch_reg && !cut_order_reg && queue_room;

  // TIMER ACTIONS
  // A gap record goes out when due and not yet sent. A loss is requested
  // once the hole is reported, up to the gap's last number, and the timer
  // then waits for the applied loss to come back.
  reg [2:0] wait_reg;

  wire waiting = step_valid || wait_reg != 3'd0 || cut_valid_reg || lost_valid;
  wire gap_fire = stable && !waiting && !reported && (immediate || flush || age >= gap_due) && queue_room;
  wire lost_fire = stable && !waiting && reported && (immediate || flush || age >= lost_due) && hole_room;
  wire [K_W-1:0] hole_last = end_reg - 1'b1;
  wire [K_W-1:0] lost_last = below_key(
      reported_last_reg[front_ctx], hole_last
  ) ? reported_last_reg[front_ctx] : hole_last;
  wire [2:0] lost_reason = immediate ? `ATK_LR_IMMEDIATE : age >= lost_due ? `ATK_LR_TIMEOUT : `ATK_LR_SESSION;

  always @(posedge clk) begin : requests
    if (rst || !feed_enable) begin
      step_valid <= 1'b0;
      wait_reg   <= 3'd0;
    end else if (step_valid) begin
      if (step_ready) begin
        step_valid <= 1'b0;
        wait_reg   <= STEP_WAIT[2:0];
      end
    end else if (lost_fire) begin
      step_valid <= 1'b1;
    end else if (wait_reg != 3'd0) begin
      wait_reg <= wait_reg - 1'b1;
    end
    if (!step_valid) begin
      step_data <= {`ATK_SQT_W{1'b0}};
      step_data[`ATK_SQT_CTX] <= front_ctx;
      step_data[`ATK_SQT_REASON] <= lost_reason;
      step_data[`ATK_SQT_TO] <= lost_last;
    end
  end

  // HOLE RECORDS
  always @(posedge clk) begin : records
    reg [HOLE_W-1:0] one;
    one = {HOLE_W{1'b0}};
    if (cut_send) begin
      one[`ATK_SQLH_GAP] = !piece_in_gap;
      one[`ATK_SQLH_LOST] = 1'b1;
      one[`ATK_SQLH_REASON] = cut_reason_reg;
      one[`ATK_SQLH_CTX] = cut_ctx_reg;
      one[`ATK_SQLH_FROM] = cut_from_reg;
      one[`ATK_SQLH_TO] = piece_to;
      one[`ATK_SQLH_LINE] = cut_line_reg[piece_item];
      one[`ATK_SQLH_TQ] = cut_packet_reg[piece_item];
    end else begin
      one[`ATK_SQLH_GAP]  = 1'b1;
      one[`ATK_SQLH_CTX]  = front_ctx;
      one[`ATK_SQLH_FROM] = from_reg;
      one[`ATK_SQLH_TO]   = end_reg - 1'b1;
      one[`ATK_SQLH_LINE] = line_reg;
      one[`ATK_SQLH_TQ]   = packet_reg;
    end
    hole_valid <= !rst && (cut_send || gap_fire);
    hole_data  <= one;

    // the loss as applied, with the mark, the gap and the items of now
    if (rst || !feed_enable || !cut_fetch_reg) begin
      cut_fetch_pending_reg <= 1'b0;
    end else if (cut_read && hole_read_ready) begin
      cut_fetch_pending_reg <= 1'b1;
    end else if (cut_returned && !cut_row_current) begin
      cut_fetch_pending_reg <= 1'b0;
    end
    if (cut_read && hole_read_ready) cut_current_reg <= !cut_write_hit;
    else if (cut_write_hit) cut_current_reg <= 1'b0;

    if (rst || !feed_enable) begin
      cut_valid_reg <= 1'b0;
      cut_fetch_reg <= 1'b0;
    end else if (lost_valid) begin
      cut_valid_reg <= 1'b1;
      cut_ctx_reg <= lost_ctx;
      cut_from_reg <= lost_from;
      cut_to_reg <= lost_to;
      cut_reason_reg <= lost_tag[`ATK_SQL_REASON];
      cut_mark_reg <= mark_valid_reg[lost_ctx];
      cut_mark_key_reg <= mark_key_reg[lost_ctx];
      cut_mark_last_reg <= mark_key_reg[lost_ctx] - 1'b1;
      cut_reported_reg <= reported_valid_reg[lost_ctx];
      cut_reported_last_reg <= reported_last_reg[lost_ctx];
      cut_reported_next_reg <= reported_last_reg[lost_ctx] + 1'b1;
      cut_declarer_reg <= lost_tag[`ATK_SQL_DECLARER];
      cut_entry_reg <= named_entry;
      if (named) begin
        // L as the start's decision saw it, which is L now whenever the loss
        // is not empty
        cut_lowest_reg <= named_valid;
        cut_fetch_reg  <= named_valid && !named_written && !named_read;
      end else begin
        cut_lowest_reg <= lost_ctx == front_ctx && lowest_on && below_key(lost_from, lowest[`ATK_SQM_KEY]) &&
            reveal_known;
        cut_fetch_reg  <= 1'b0;
      end
      if (named && named_written) begin
        {cut_line_reg[0], cut_packet_reg[0]} <= named_reveal[TQ_W+1:0];
      end else begin
        cut_line_reg[0] <= reveal_line_reg;
        cut_packet_reg[0] <= reveal_packet_reg;
      end
      cut_time_reg[0] <= lowest_time;
      cut_time_reg[1] <= mark_time_reg[lost_ctx];
      cut_line_reg[1] <= mark_line_reg[lost_ctx];
      cut_packet_reg[1] <= mark_packet_reg[lost_ctx];
      cut_time_reg[2] <= lost_tag[`ATK_SQL_START_TQ];
      cut_line_reg[2] <= lost_tag[`ATK_SQL_LINE];
      cut_packet_reg[2] <= lost_tag[`ATK_SQL_PACKET_TQ];
    end else if (cut_fetch_reg) begin
      if (cut_returned && cut_row_current) begin
        cut_fetch_reg <= 1'b0;
        cut_mark_first_reg <= older(now_tq, cut_time_reg[1], read_data[`ATK_SQR_REVEAL_TQ]);
        cut_declarer_first_reg <= older(now_tq, cut_time_reg[2], read_data[`ATK_SQR_REVEAL_TQ]);
        cut_line_reg[0] <= read_data[`ATK_SQR_REVEAL_LINE];
        cut_packet_reg[0] <= read_data[`ATK_SQR_REVEAL_PACKET_TQ];
      end
    end else if (cut_send) begin
      cut_valid_reg <= !piece_last;
      cut_from_reg  <= piece_next;
      if (piece_in_gap) cut_reported_reg <= 1'b0;
      if (!piece_below_mark) cut_mark_reg <= 1'b0;
    end

    // The items' ages are compared a cycle after the loss is taken, off the
    // path from the applied loss through L's lookup. A fetched row orders its
    // own time when it arrives.
    cut_order_reg <= !rst && feed_enable && lost_valid;
    if (cut_order_reg) begin
      cut_declarer_early_reg <= older(now_tq, cut_time_reg[2], cut_time_reg[1]);
      if (!cut_fetch_reg) begin
        cut_mark_first_reg <= older(now_tq, cut_time_reg[1], cut_time_reg[0]);
        cut_declarer_first_reg <= older(now_tq, cut_time_reg[2], cut_time_reg[0]);
      end
    end
  end

  always @(posedge clk) begin : reported_gaps
    integer ctx;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      if (rst || !feed_enable || clear[ctx] || (init_valid && init_ctx == ctx[0])) begin
        reported_valid_reg[ctx] <= 1'b0;
      end else if (gap_fire && front_ctx == ctx[0]) begin
        reported_valid_reg[ctx] <= 1'b1;
        reported_last_reg[ctx]  <= end_reg - 1'b1;
      end
    end
  end

endmodule
