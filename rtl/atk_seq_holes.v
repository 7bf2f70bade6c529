// Holes above the run end, their timeouts and records, the heartbeat marks and the flush of an old session.
`include "atk_defs.vh"

module atk_seq_holes (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   feed_enable,
    input  wire [           31:0] reorder_to,
    input  wire [           31:0] recover_to,
    input  wire [  `ATK_TQ_W-1:0] now_tq,
    input  wire [  `ATK_TQ_W-1:0] event_now,          // block time of the start stage
    input  wire                   front_ctx,
    input  wire                   flush,              // the front context is an old session's
    output reg                    flush_done,
    input  wire                   init_valid,
    input  wire                   init_ctx,
    input  wire                   init_other,         // the other context too
    input  wire [           65:0] expected_key,
    input  wire [          127:0] expected_full,
    // run ends from the index
    input  wire [           65:0] run_key,            // R + 1 of each context
    input  wire [            1:0] run_steady,
    input  wire [            1:0] arriving,           // a ready entry is still arriving
    input  wire                   events_now,         // a start, heartbeat, refusal or end in this cycle
    // heartbeats, four cycles after the port
    input  wire [            2:0] hb_valid,
    input  wire [            2:0] hb_ctx,
    input  wire [            2:0] hb_drop,
    input  wire [           98:0] hb_key,
    input  wire [3*`ATK_TQ_W-1:0] hb_tq,
    // truncated ends, in step with the starts of their port cycle
    input  wire [            2:0] trunc_valid,
    input  wire [            2:0] trunc_ctx,
    input  wire [           98:0] trunc_key,
    input  wire [            5:0] trunc_line,
    input  wire [3*`ATK_TQ_W-1:0] trunc_tq,
    // index scan
    input  wire                   scan_busy,
    input  wire                   above_valid,        // an entry that is not ready
    input  wire [           32:0] above_key,          // lowest first number of those
    input  wire [            1:0] reveal_line,        // earliest start among them
    input  wire [  `ATK_TQ_W-1:0] reveal_tq,
    input  wire [  `ATK_TQ_W-1:0] reveal_arrival,
    input  wire                   front_empty,
    // a loss at a start or a refusal, decided by the index
    input  wire                   start_loss_valid,
    input  wire [           32:0] start_loss_from,
    input  wire [           32:0] start_loss_to,
    input  wire [            2:0] start_loss_reason,
    input  wire [            1:0] start_loss_line,
    input  wire [  `ATK_TQ_W-1:0] start_loss_tq,
    input  wire                   first_valid,        // held entry that started first, at a start loss
    input  wire [            1:0] first_line,
    input  wire [  `ATK_TQ_W-1:0] first_tq,
    input  wire [  `ATK_TQ_W-1:0] first_arrival,
    output wire                   start_loss_room,    // records and skips can take a loss now
    // a loss of the hole timer or the flush, taken in this cycle
    output reg                    timer_loss_valid,
    output reg  [           32:0] timer_loss_from,
    output reg  [           32:0] timer_loss_to,
    input  wire                   skip_room,
    // gap and lost records
    input  wire [            2:0] hole_count,         // holes in the record queue
    output reg                    rec_valid,
    output reg                    rec_gap,            // a gap record first
    output reg                    rec_lost,           // then a lost record
    output reg  [            2:0] rec_reason,
    output reg  [           63:0] rec_first,
    output reg  [           32:0] rec_span,
    output reg  [            1:0] rec_line,
    output reg  [  `ATK_TQ_W-1:0] rec_tq
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam [2:0] HOLES = 3'd4;

  `include "atk_seq_key.vh"

  // HEARTBEAT MARKS
  // One mark a context: the highest number announced above R + 1, and the
  // earliest heartbeat or truncated end among those that raised it. The
  // mark after this cycle's events is also what a loss of this cycle is cut
  // at.
  reg [1:0] mark_valid_reg;
  reg [K_W-1:0] mark_key_reg[0:1];
  reg [TQ_W-1:0] mark_arrival_reg[0:1];
  reg [TQ_W-1:0] mark_tq_reg[0:1];
  reg [1:0] mark_line_reg[0:1];

  reg [1:0] mark_valid_next;
  reg [K_W-1:0] mark_key_next[0:1];
  reg [TQ_W-1:0] mark_arrival_next[0:1];
  reg [TQ_W-1:0] mark_tq_next[0:1];
  reg [1:0] mark_line_next[0:1];

  always @(*) begin : marks
    integer ctx;
    integer line;
    reg [K_W-1:0] run;
    reg [K_W-1:0] key;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      run = run_key[ctx*K_W+:K_W];
      mark_valid_next[ctx] = mark_valid_reg[ctx] && below_key(run, mark_key_reg[ctx]);
      mark_key_next[ctx] = mark_key_reg[ctx];
      mark_arrival_next[ctx] = mark_arrival_reg[ctx];
      mark_tq_next[ctx] = mark_tq_reg[ctx];
      mark_line_next[ctx] = mark_line_reg[ctx];
      // Times only grow, so the first to raise an empty mark keeps the
      // earliest reveal time.
      for (line = 0; line < LINES; line = line + 1) begin
        key = trunc_key[line*K_W+:K_W];
        if (trunc_valid[line] && trunc_ctx[line] == ctx[0] && below_key(run, key)) begin
          if (!mark_valid_next[ctx] || below_key(mark_key_next[ctx], key)) mark_key_next[ctx] = key;
          if (!mark_valid_next[ctx]) begin
            mark_arrival_next[ctx] = event_now;
            mark_tq_next[ctx] = trunc_tq[line*TQ_W+:TQ_W];
            mark_line_next[ctx] = trunc_line[line*2+:2];
          end
          mark_valid_next[ctx] = 1'b1;
        end
      end
      for (line = 0; line < LINES; line = line + 1) begin
        key = hb_key[line*K_W+:K_W];
        if (hb_valid[line] && !hb_drop[line] && hb_ctx[line] == ctx[0] && below_key(run, key)) begin
          if (!mark_valid_next[ctx] || below_key(mark_key_next[ctx], key)) mark_key_next[ctx] = key;
          if (!mark_valid_next[ctx]) begin
            mark_arrival_next[ctx] = event_now;
            mark_tq_next[ctx] = hb_tq[line*TQ_W+:TQ_W];
            mark_line_next[ctx] = line[1:0];
          end
          mark_valid_next[ctx] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : mark_update
    integer ctx;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      if (rst || !feed_enable || (init_valid && (init_ctx == ctx[0] || init_other))) mark_valid_reg[ctx] <= 1'b0;
      else mark_valid_reg[ctx] <= mark_valid_next[ctx];
      mark_key_reg[ctx] <= mark_key_next[ctx];
      mark_arrival_reg[ctx] <= mark_arrival_next[ctx];
      mark_tq_reg[ctx] <= mark_tq_next[ctx];
      mark_line_reg[ctx] <= mark_line_next[ctx];
    end
  end

  // REPORTED GAPS
  // A hole stays reported while R + 1 is at or below its gap record's last
  // number.
  reg [1:0] reported_valid_reg;
  reg [K_W-1:0] reported_end_reg[0:1];  // one past the gap record's last number

  wire [K_W-1:0] run = run_key[front_ctx*K_W+:K_W];
  wire [K_W-1:0] expected = expected_key[front_ctx*K_W+:K_W];
  wire reported = reported_valid_reg[front_ctx] && below_key(run, reported_end_reg[front_ctx]);

  // PIECES
  // Numbers declared at once are cut at the mark and at the end of a
  // reported gap, and every piece gets its own records.
  function automatic [K_W+2:0] piece;  // {end, gap, mark used, reported used}
    input [K_W-1:0] from;
    input [K_W-1:0] limit;
    input mark_v;
    input [K_W-1:0] mark_k;
    input rep_v;
    input [K_W-1:0] rep_end;
    reg [K_W-1:0] stop;
    reg in_gap;
    begin
      stop   = limit;
      in_gap = rep_v && below_key(from, rep_end);
      if (mark_v && below_key(from, mark_k) && below_key(mark_k, stop)) stop = mark_k;
      if (in_gap && below_key(rep_end, stop)) stop = rep_end;
      piece = {stop, !in_gap, mark_v && !below_key(stop, mark_k), in_gap};
    end
  endfunction

  // The revealing item is the one with the earliest time: a waiting entry,
  // then the mark, then the packet that declares the loss, on a tie.
  function automatic [1:0] earliest;  // {mark, entry}, neither for the declaring packet
    input [TQ_W-1:0] now;
    input entry_v;
    input [TQ_W-1:0] entry_t;
    input mark_v;
    input [TQ_W-1:0] mark_t;
    input extra_v;
    input [TQ_W-1:0] extra_t;
    reg [TQ_W-1:0] best;
    begin
      earliest = 2'b00;
      best = {TQ_W{1'b0}};
      if (entry_v) begin
        earliest = 2'b01;
        best = now - entry_t;
      end
      if (mark_v && (earliest == 2'b00 || now - mark_t > best)) begin
        earliest = 2'b10;
        best = now - mark_t;
      end
      if (extra_v && (earliest == 2'b00 || now - extra_t > best)) earliest = 2'b00;
    end
  endfunction

  // DECLARATIONS
  // A loss is sent as its first piece in the cycle it is taken. Further
  // pieces wait here, with the mark and the reported gap as they stood then,
  // as R + 1 has already moved past them. The revealing item of a piece
  // below the mark and of one above it are picked at the start, because the
  // order of the items' times does not change while the pieces wait.
  reg decl_busy_reg;
  reg [K_W-1:0] decl_from_reg;
  reg [K_W-1:0] decl_to_reg;
  reg [2:0] decl_reason_reg;
  reg decl_mark_valid_reg;
  reg [K_W-1:0] decl_mark_key_reg;
  reg decl_rep_valid_reg;
  reg [K_W-1:0] decl_rep_end_reg;
  reg [TQ_W-1:0] decl_below_tq_reg;  // revealing item below the mark
  reg [1:0] decl_below_line_reg;
  reg [TQ_W-1:0] decl_above_tq_reg;  // revealing item above it
  reg [1:0] decl_above_line_reg;
  reg [K_W-1:0] decl_base_key_reg;  // the loss's first number, as a key and in full
  reg [63:0] decl_base_full_reg;

  // record queue room, counting the record on its way
  wire [2:0] in_flight = {2'd0, rec_valid};
  wire [2:0] holes_free = HOLES - hole_count - in_flight;

  assign start_loss_room = !decl_busy_reg && holes_free >= 3'd2 && skip_room;

  // HOLE
  // The hole runs from R + 1 to just below the lowest entry that is not
  // ready or the mark, while every ready entry has ended.
  wire mark_on = mark_valid_reg[front_ctx] && below_key(run, mark_key_reg[front_ctx]);
  wire mark_lower = mark_on && (!above_valid || below_key(mark_key_reg[front_ctx], above_key));
  wire [K_W-1:0] hole_end = mark_lower ? mark_key_reg[front_ctx] : above_key;
  wire hole_by_mark = mark_on && (!above_valid || now_tq - mark_arrival_reg[front_ctx] > now_tq - reveal_arrival);
  wire [TQ_W-1:0] hole_time = hole_by_mark ? mark_arrival_reg[front_ctx] : reveal_arrival;
  wire [TQ_W-1:0] hole_tq = hole_by_mark ? mark_tq_reg[front_ctx] : reveal_tq;
  wire [1:0] hole_line = hole_by_mark ? mark_line_reg[front_ctx] : reveal_line;
  wire open_now = feed_enable && !arriving[front_ctx] && run_steady[front_ctx] && !scan_busy &&
      (above_valid || mark_on) && below_key(
      run, hole_end
  );

  // TIMER
  // The age and its compares are registered. A record is sent only while
  // R + 1 stays where the timer saw it and no event of this or the last
  // cycle can have changed the hole.
  reg open_reg;
  reg [K_W-1:0] from_reg;
  reg [TQ_W-1:0] age_reg;
  reg events_reg;

  wire immediate = reorder_to == 32'd0 && recover_to == 32'd0;
  wire [TQ_W-1:0] gap_due = {6'd0, reorder_to, 2'd0};
  wire [TQ_W-1:0] lost_due = {5'd0, {1'b0, reorder_to} + {1'b0, recover_to}, 2'd0};

  always @(posedge clk) begin
    open_reg <= !rst && open_now;
    from_reg <= run;
    age_reg <= now_tq - hole_time;
    events_reg <= events_now;
  end

  wire age_ok = !age_reg[TQ_W-1];
  wire timer_ok = open_reg && open_now && from_reg == run && !events_now && !events_reg && !decl_busy_reg;
  wire lost_due_now = immediate || (age_ok && age_reg >= lost_due);
  wire lost_fire = timer_ok && (lost_due_now || flush) && holes_free != 3'd0 && skip_room;
  wire gap_fire = timer_ok && !lost_fire && !flush && !reported && (immediate || (age_ok && age_reg >= gap_due)) &&
      holes_free != 3'd0;

  // The timer sends one piece a loss and keeps nothing of the cuts.
  // verilator lint_off UNUSEDSIGNAL
  wire [K_W+2:0] timer_piece = piece(
      run, hole_end, mark_on, mark_key_reg[front_ctx], reported, reported_end_reg[front_ctx]
  );
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    timer_loss_valid = lost_fire;
    timer_loss_from = run;
    timer_loss_to = timer_piece[K_W+2:3];
  end

  // FIRST PIECE OF A LOSS AT A START
  // A loss that declares nothing sends no record.
  wire entry_valid = first_valid;
  wire [1:0] entry_line = first_line;
  wire [TQ_W-1:0] entry_tq = first_tq;
  wire [TQ_W-1:0] entry_arrival = first_arrival;
  wire start_mark_on = mark_valid_next[front_ctx] && below_key(start_loss_from, mark_key_next[front_ctx]);
  wire [K_W+2:0] start_piece = piece(
      start_loss_from, start_loss_to, start_mark_on, mark_key_next[front_ctx], reported, reported_end_reg[front_ctx]
  );
  wire [K_W-1:0] start_end = start_piece[K_W+2:3];
  wire [1:0] start_item = earliest(
      now_tq,
      entry_valid,
      entry_arrival,
      start_mark_on,
      mark_arrival_next[front_ctx],
      start_loss_reason == `ATK_LR_WINDOW,
      event_now
  );
  wire start_above_entry = entry_valid && !(start_loss_reason == `ATK_LR_WINDOW &&
      now_tq - event_now > now_tq - entry_arrival);
  wire [1:0] start_line = start_item[0] ? entry_line : start_item[1] ? mark_line_next[front_ctx] : start_loss_line;
  wire [TQ_W-1:0] start_tq = start_item[0] ? entry_tq : start_item[1] ? mark_tq_next[front_ctx] : start_loss_tq;

  // LATER PIECES
  wire decl_mark_on = decl_mark_valid_reg && below_key(decl_from_reg, decl_mark_key_reg);
  wire [K_W+2:0] decl_piece = piece(
      decl_from_reg, decl_to_reg, decl_mark_on, decl_mark_key_reg, decl_rep_valid_reg, decl_rep_end_reg
  );
  wire [K_W-1:0] decl_end = decl_piece[K_W+2:3];
  // The first number is taken from the loss's start, so it does not wait
  // for the piece's end.
  wire [63:0] decl_first = decl_base_full_reg + {{(64 - K_W) {1'b0}}, decl_from_reg - decl_base_key_reg};
  wire decl_send = decl_busy_reg && holes_free != 3'd0;

  wire [2:0] reason_now = immediate ? `ATK_LR_IMMEDIATE : lost_due_now ? `ATK_LR_TIMEOUT : `ATK_LR_SESSION;

  // One 64-bit sum gives the first number of every record but a later
  // piece's, which keeps its own.
  wire [K_W-1:0] record_from = start_loss_valid ? start_loss_from : run;
  wire [63:0] record_first = expected_full[front_ctx*64+:64] + {{(64 - K_W) {1'b0}}, record_from - expected};

  always @(posedge clk) begin : records
    reg [K_W-1:0] stop;
    rec_valid <= 1'b0;

    // a loss at a start: its first piece now, the rest kept
    if (start_loss_valid) begin
      stop = start_end;
      rec_valid <= below_key(record_from, stop);
      rec_gap <= start_piece[2];
      rec_lost <= 1'b1;
      rec_reason <= start_loss_reason;
      rec_first <= record_first;
      rec_span <= stop - record_from;
      rec_line <= start_line;
      rec_tq <= start_tq;
      decl_busy_reg <= stop != start_loss_to;
      decl_from_reg <= stop;
      decl_to_reg <= start_loss_to;
      decl_reason_reg <= start_loss_reason;
      decl_mark_valid_reg <= start_mark_on && !start_piece[1];
      decl_mark_key_reg <= mark_key_next[front_ctx];
      decl_rep_valid_reg <= reported && !start_piece[0];
      decl_rep_end_reg <= reported_end_reg[front_ctx];
      decl_below_line_reg <= start_line;
      decl_below_tq_reg <= start_tq;
      decl_above_line_reg <= start_above_entry ? entry_line : start_loss_line;
      decl_above_tq_reg <= start_above_entry ? entry_tq : start_loss_tq;
      decl_base_key_reg <= record_from;
      decl_base_full_reg <= record_first;
    end else if (decl_send) begin
      stop = decl_end;
      rec_valid <= below_key(decl_from_reg, stop);
      rec_gap <= decl_piece[2];
      rec_lost <= 1'b1;
      rec_reason <= decl_reason_reg;
      rec_first <= decl_first;
      rec_span <= stop - decl_from_reg;
      rec_line <= decl_mark_on ? decl_below_line_reg : decl_above_line_reg;
      rec_tq <= decl_mark_on ? decl_below_tq_reg : decl_above_tq_reg;
      decl_busy_reg <= stop != decl_to_reg;
      decl_from_reg <= stop;
      if (decl_piece[1]) decl_mark_valid_reg <= 1'b0;
      if (decl_piece[0]) decl_rep_valid_reg <= 1'b0;
    end else if (lost_fire || gap_fire) begin
      // a lost record of the timer or the flush, or a gap record alone
      stop = lost_fire ? timer_piece[K_W+2:3] : hole_end;
      rec_valid <= 1'b1;
      rec_gap <= lost_fire ? timer_piece[2] : 1'b1;
      rec_lost <= lost_fire;
      rec_reason <= lost_fire ? reason_now : 3'd0;
      rec_first <= record_first;
      rec_span <= stop - run;
      rec_line <= hole_line;
      rec_tq <= hole_tq;
    end

    if (rst || !feed_enable) decl_busy_reg <= 1'b0;
    if (rst) rec_valid <= 1'b0;
  end

  always @(posedge clk) begin : reported_gaps
    integer ctx;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      if (rst || !feed_enable || (init_valid && (init_ctx == ctx[0] || init_other))) begin
        reported_valid_reg[ctx] <= 1'b0;
      end else if (front_ctx == ctx[0] && gap_fire) begin
        reported_valid_reg[ctx] <= 1'b1;
        reported_end_reg[ctx]   <= hole_end;
      end else if (front_ctx == ctx[0] && lost_fire && timer_piece[2]) begin
        reported_valid_reg[ctx] <= 1'b1;
        reported_end_reg[ctx]   <= timer_piece[K_W+2:3];
      end
    end
  end

  // FLUSH END
  // The old session is done when no entry, hole, mark or skipped range is
  // left and E has reached R + 1.
  always @(posedge clk) begin
    flush_done <= !rst && flush && front_empty && !open_now && !mark_on && !scan_busy && !decl_busy_reg &&
        !start_loss_valid && !timer_loss_valid && run_steady[front_ctx] && expected == run && !flush_done;
  end

endmodule
