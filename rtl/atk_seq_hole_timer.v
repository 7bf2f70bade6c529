// Revealing time and age of the open hole of one feed against its timeouts.
`include "atk_defs.vh"

module atk_seq_hole_timer #(
    parameter integer KEY_W = 32,
    parameter integer DEPTH = 64
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [  `ATK_TQ_W-1:0] now_tq,
    input  wire [           31:0] reorder_to,
    input  wire [           31:0] recover_to,
    input  wire [            6:0] window,
    // heartbeat mark
    input  wire                   mark_load,      // a heartbeat sets the mark
    input  wire                   mark_raise,     // a heartbeat raises the mark
    input  wire [  `ATK_TQ_W-1:0] mark_tq,
    input  wire [            1:0] mark_line,
    input  wire                   mark_open,      // the mark is above expected
    // held packets
    input  wire [            2:0] ins_valid,
    input  wire [    3*KEY_W-1:0] ins_key,
    input  wire [3*`ATK_TQ_W-1:0] ins_tq,
    input  wire [      KEY_W-1:0] expected_key,
    input  wire                   head_above,     // the head is above expected
    input  wire [  `ATK_TQ_W-1:0] head_tq,
    input  wire [            1:0] head_line,
    input  wire                   restart,        // a session starts
    input  wire                   flushing,       // the old session is flushed
    input  wire                   clear,          // feed disabled
    output reg                    immediate,      // holes are declared at once
    output reg                    zero_timeouts,
    output reg                    reveal_valid,
    output reg  [  `ATK_TQ_W-1:0] reveal_tq,
    output reg  [            1:0] reveal_line,
    output reg                    gap_due,
    output reg                    lost_due
);

  localparam integer LINES = 3;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer HALF_W = TQ_W / 2;
  localparam integer AW = $clog2(DEPTH);
  localparam integer LIST_W = 1 + KEY_W + TQ_W + 2;
  localparam [2:0] SETTLE = 3'd3;

  // LIMITS
  // The timeouts are in ns and are compared in tq units of 0.25 ns.
  reg [33:0] gap_limit_reg;
  reg [34:0] lost_limit_reg;

  always @(posedge clk) begin
    gap_limit_reg  <= {reorder_to, 2'b00};
    lost_limit_reg <= {({1'b0, reorder_to} + {1'b0, recover_to}), 2'b00};
    if (rst) begin
      immediate <= 1'b1;
      zero_timeouts <= 1'b1;
    end else begin
      immediate <= window == 7'd0 || (reorder_to == 32'd0 && recover_to == 32'd0);
      zero_timeouts <= reorder_to == 32'd0 && recover_to == 32'd0;
    end
  end

  // MARK TIME
  // A later heartbeat takes over the time and line only when its own time is
  // earlier. The modular compare is split in two half-width stages.
  reg [TQ_W-1:0] mark_tq_reg;
  reg [1:0] mark_line_reg;
  reg raise_reg;
  reg raise_check_reg;
  reg [TQ_W-1:0] raise_tq_reg;
  reg [1:0] raise_line_reg;
  reg [HALF_W:0] raise_lo_reg;
  wire [HALF_W:0] raise_hi = {1'b0, raise_tq_reg[TQ_W-1:HALF_W]} - {1'b0, mark_tq_reg[TQ_W-1:HALF_W]}
      - {{HALF_W{1'b0}}, raise_lo_reg[HALF_W]};
  wire raise_earlier = raise_hi[HALF_W-1];

  always @(posedge clk) begin
    if (mark_raise) begin
      raise_tq_reg   <= mark_tq;
      raise_line_reg <= mark_line;
    end
    raise_lo_reg <= {1'b0, raise_tq_reg[HALF_W-1:0]} - {1'b0, mark_tq_reg[HALF_W-1:0]};
    if (mark_load) begin
      mark_tq_reg   <= mark_tq;
      mark_line_reg <= mark_line;
    end else if (raise_check_reg && raise_earlier) begin
      mark_tq_reg   <= raise_tq_reg;
      mark_line_reg <= raise_line_reg;
    end
    if (rst) begin
      raise_reg <= 1'b0;
      raise_check_reg <= 1'b0;
    end else begin
      raise_reg <= mark_raise && !mark_load;
      raise_check_reg <= raise_reg && !mark_load;
    end
  end

  // SESSION CHANGE
  // Entries carry the session they were held in as one tag bit, which flips
  // in the cycle after a change, when the old session's last starts have
  // reached the list. While the old session is flushed its entries are read
  // and passed against its expected number, and the new session's wait
  // behind them. After the flush, and for a cycle more while the registered
  // expected number is still the old one, an old entry at the front is
  // dropped unread. So packets held during a flush keep their times.
  reg  flushing_reg;
  reg  restart_reg;
  reg  tag_reg;

  wire session_flip = (flushing && !flushing_reg) || (restart_reg && !flushing_reg);
  wire tag = tag_reg ^ session_flip;
  wire new_hold = flushing || flushing_reg;

  always @(posedge clk) begin
    if (rst) begin
      flushing_reg <= 1'b0;
      restart_reg <= 1'b0;
      tag_reg <= 1'b0;
    end else begin
      flushing_reg <= flushing;
      restart_reg <= restart;
      tag_reg <= tag;
    end
  end

  // REVEALING LIST
  // The earliest arrival above expected is kept as a list of the held
  // packets that were the highest when they arrived, in number order. Every
  // other held packet has one of these above it that arrived earlier, so the
  // first entry of the list above expected gives the time, and entries leave
  // only from the front as expected passes them. Up to three packets start
  // in a cycle and the list takes one a cycle, so they wait in a short queue
  // in front of it.
  localparam integer PEND = 4;

  reg [2:0] in_valid_reg;
  reg [KEY_W-1:0] in_key_reg[0:LINES-1];
  reg [TQ_W-1:0] in_tq_reg[0:LINES-1];
  reg [KEY_W-1:0] expected_key_reg;
  reg tail_valid_reg;
  reg [KEY_W-1:0] tail_key_reg;
  reg [PEND-1:0] pend_valid_reg;
  reg [LIST_W-1:0] pend_data_reg[0:PEND-1];
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;
  reg [AW:0] count_reg;
  reg bypass_reg;
  reg [LIST_W-1:0] bypass_data_reg;

  always @(posedge clk) begin : list_input
    integer l;
    expected_key_reg <= expected_key;
    for (l = 0; l < LINES; l = l + 1) begin
      in_key_reg[l] <= ins_key[l*KEY_W+:KEY_W];
      in_tq_reg[l]  <= ins_tq[l*TQ_W+:TQ_W];
    end
    if (rst || clear) in_valid_reg <= 3'b000;
    else in_valid_reg <= ins_valid;
  end

  // new entries of the cycle, in line order
  reg [2:0] rec_new;
  reg tail_valid_next;
  reg [KEY_W-1:0] tail_key_next;

  always @(*) begin : list_records
    integer l;
    reg [KEY_W-1:0] above;
    tail_valid_next = tail_valid_reg && !session_flip;
    tail_key_next   = tail_key_reg;
    for (l = 0; l < LINES; l = l + 1) begin
      above = in_key_reg[l] - tail_key_next;
      rec_new[l] = in_valid_reg[l] && (!tail_valid_next || (!above[KEY_W-1] && above != 0));
      if (rec_new[l]) begin
        tail_valid_next = 1'b1;
        tail_key_next   = in_key_reg[l];
      end
    end
  end

  // A full list keeps its entries, and a later arrival is then timed from
  // the head as before. The queue never fills at one start per line in
  // three cycles, and drops the newest entry if it does.
  wire push = pend_valid_reg[0] && count_reg != DEPTH[AW:0];
  wire [LIST_W-1:0] push_data = pend_data_reg[0];

  always @(posedge clk) begin : list_queue
    integer k, l;
    reg [2:0] used;
    reg [PEND-1:0] valid_next;
    used = 3'd0;
    valid_next = {PEND{1'b0}};
    for (k = 1; k < PEND; k = k + 1) begin
      if (pend_valid_reg[k]) begin
        pend_data_reg[used[1:0]] <= pend_data_reg[k];
        valid_next[used[1:0]] = 1'b1;
        used = used + 1'b1;
      end
    end
    for (l = 0; l < LINES; l = l + 1) begin
      if (rec_new[l] && used != PEND[2:0]) begin
        pend_data_reg[used[1:0]] <= {tag, in_key_reg[l], in_tq_reg[l], l[1:0]};
        valid_next[used[1:0]] = 1'b1;
        used = used + 1'b1;
      end
    end
    if (rst || clear) begin
      pend_valid_reg <= {PEND{1'b0}};
      tail_valid_reg <= 1'b0;
      tail_key_reg   <= {KEY_W{1'b0}};
    end else begin
      pend_valid_reg <= valid_next;
      tail_valid_reg <= tail_valid_next;
      tail_key_reg   <= tail_key_next;
    end
  end

  wire [LIST_W-1:0] read_data;
  wire [LIST_W-1:0] front = bypass_reg ? bypass_data_reg : read_data;
  wire front_old = front[LIST_W-1] != tag;
  wire [KEY_W-1:0] front_key = front[LIST_W-2-:KEY_W];
  wire [TQ_W-1:0] front_tq = front[TQ_W+1:2];
  wire [1:0] front_line = front[1:0];
  wire [KEY_W-1:0] front_ahead = front_key - expected_key_reg;
  wire front_below = front_ahead[KEY_W-1] || front_ahead == 0;
  wire front_passed = count_reg != 0 && (front_old ? !flushing || front_below : !new_hold && front_below);
  wire [AW-1:0] rd_next = rd_ptr_reg + {{(AW - 1) {1'b0}}, front_passed};

  always @(posedge clk) begin : list_state
    bypass_data_reg <= push_data;
    if (rst || clear) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
      bypass_reg <= 1'b0;
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      rd_ptr_reg <= rd_next;
      count_reg  <= count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, front_passed};
      bypass_reg <= push && wr_ptr_reg == rd_next;
    end
  end

  atk_ram_1r1w #(
      .WIDTH(LIST_W),
      .DEPTH(DEPTH)
  ) u_list (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(rd_next),
      .rd_data(read_data)
  );

  // REVEALING TIME
  // The earlier of the mark and the held packets, compared in two
  // half-width stages.
  // Times of sources that are not open read as zero, so that the compare
  // below never sees a stale or unwritten value.
  wire list_live = count_reg != 0 && !front_passed && (front_old ? flushing : !new_hold);
  wire entries_valid = list_live || head_above;
  wire [TQ_W-1:0] entries_tq = list_live ? front_tq : head_above ? head_tq : {TQ_W{1'b0}};
  wire [1:0] entries_line = list_live ? front_line : head_line;
  wire [TQ_W-1:0] mark_time = mark_open ? mark_tq_reg : {TQ_W{1'b0}};

  reg pick_mark_reg;
  reg [TQ_W-1:0] pick_mark_tq_reg;
  reg [1:0] pick_mark_line_reg;
  reg pick_entries_reg;
  reg [TQ_W-1:0] pick_entries_tq_reg;
  reg [1:0] pick_entries_line_reg;
  reg [HALF_W:0] pick_lo_reg;
  wire [HALF_W:0] pick_hi = {1'b0, pick_mark_tq_reg[TQ_W-1:HALF_W]} -
      {1'b0, pick_entries_tq_reg[TQ_W-1:HALF_W]} - {{HALF_W{1'b0}}, pick_lo_reg[HALF_W]};
  wire mark_earlier = pick_hi[HALF_W-1];
  wire take_mark = pick_mark_reg && (!pick_entries_reg || mark_earlier);

  // Any change of the sources, or of expected, holds the flags low until
  // the age has been taken from the new time.
  wire changed = mark_open != pick_mark_reg || mark_time != pick_mark_tq_reg ||
      entries_valid != pick_entries_reg || entries_tq != pick_entries_tq_reg ||
      expected_key != expected_key_reg || restart || flushing || clear;

  always @(posedge clk) begin : pick
    pick_mark_tq_reg <= mark_time;
    pick_mark_line_reg <= mark_line_reg;
    pick_entries_tq_reg <= entries_tq;
    pick_entries_line_reg <= entries_line;
    pick_lo_reg <= {1'b0, mark_time[HALF_W-1:0]} - {1'b0, entries_tq[HALF_W-1:0]};
    reveal_tq <= take_mark ? pick_mark_tq_reg : pick_entries_tq_reg;
    reveal_line <= take_mark ? pick_mark_line_reg : pick_entries_line_reg;
    if (rst) begin
      pick_mark_reg <= 1'b0;
      pick_entries_reg <= 1'b0;
      reveal_valid <= 1'b0;
    end else begin
      pick_mark_reg <= mark_open;
      pick_entries_reg <= entries_valid;
      reveal_valid <= pick_mark_reg || pick_entries_reg;
    end
  end

  // AGE
  // The age now_tq - T is taken modulo 2^40 in two half-width stages and read
  // as signed, and a negative age counts as zero. The flags lag now by three
  // cycles.
  reg [HALF_W:0] age_lo_reg;
  reg [HALF_W-1:0] age_now_hi_reg;
  reg [HALF_W-1:0] age_reveal_hi_reg;
  reg [TQ_W-1:0] age_reg;
  reg [2:0] settle_reg;

  always @(posedge clk) begin
    age_lo_reg <= {1'b0, now_tq[HALF_W-1:0]} - {1'b0, reveal_tq[HALF_W-1:0]};
    age_now_hi_reg <= now_tq[TQ_W-1:HALF_W];
    age_reveal_hi_reg <= reveal_tq[TQ_W-1:HALF_W];
    age_reg <= {
      age_now_hi_reg - age_reveal_hi_reg - {{(HALF_W - 1) {1'b0}}, age_lo_reg[HALF_W]}, age_lo_reg[HALF_W-1:0]
    };
  end

  wire [34:0] age_wide = age_reg[TQ_W-1] ? 35'd0 : age_reg[34:0];
  wire age_high = !age_reg[TQ_W-1] && age_reg[TQ_W-2:35] != {(TQ_W - 36) {1'b0}};
  wire gap_reached = age_high || age_wide >= {1'b0, gap_limit_reg};
  wire lost_reached = age_high || age_wide >= lost_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= SETTLE;
      gap_due <= 1'b0;
      lost_due <= 1'b0;
    end else begin
      if (changed) settle_reg <= SETTLE;
      else if (settle_reg != 3'd0) settle_reg <= settle_reg - 1'b1;
      gap_due  <= !changed && settle_reg == 3'd0 && gap_reached;
      lost_due <= !changed && settle_reg == 3'd0 && lost_reached;
    end
  end

endmodule
