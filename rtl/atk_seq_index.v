// Packet index of one feed: every admitted packet from its start to its release or pass.
`include "atk_defs.vh"

module atk_seq_index #(
    parameter integer DEPTH   = 80,
    parameter integer ENTRY_W = 7,
    parameter integer SLOT_W  = 7
) (
    input wire clk,
    input wire rst,
    input wire feed_enable,
    input wire [6:0] window,
    input wire [65:0] expected_key,
    input wire front_ctx,  // context served by the release step
    input wire draining,  // an old session is open
    input wire init_valid,
    input wire init_ctx,
    input wire init_other,  // the other context too
    input wire expected_moved,
    input wire [`ATK_TQ_W-1:0] now_tq,
    // packet starts, three cycles after the port for the searches
    input wire [2:0] ahead_ctx,
    input wire [98:0] ahead_key,
    // packet starts, four cycles after the port
    input wire [2:0] pkt_valid,
    input wire [2:0] pkt_ctx,
    input wire [2:0] pkt_drop,
    input wire [2:0] pkt_far,
    input wire [98:0] pkt_key,
    input wire [3*`ATK_CNT16_W-1:0] pkt_count,
    input wire [3*`ATK_CELL_W-1:0] pkt_cell,
    input wire [3*`ATK_TQ_W-1:0] pkt_tq,
    input wire [2:0] ref_valid,
    input wire [2:0] ref_ctx,
    input wire [2:0] ref_drop,
    // messages, two cycles after the port
    input wire [2:0] msg_valid,
    input wire [2:0] msg_drop,
    input wire [3*`ATK_CNT16_W-1:0] msg_index,
    output wire [2:0] start_valid,
    output wire [2:0] start_drop,
    output wire [2:0] start_held,
    output wire [2:0] reorder_drop,  // dropped for a full window or index
    output wire [2:0] late_recovery,
    output wire [2:0] start_settled,  // the first number was settled, for the skew
    // a loss that a start or a refusal needs at once
    output wire loss_valid,
    output wire [32:0] loss_from,  // R + 1 before the loss
    output wire [32:0] loss_to,
    output wire [2:0] loss_reason,
    output wire [1:0] loss_line,
    output wire [`ATK_TQ_W-1:0] loss_tq,
    output reg loss_reveal_valid,  // the held entry that reveals the loss
    output reg [1:0] loss_reveal_line,
    output reg [`ATK_TQ_W-1:0] loss_reveal_tq,
    output reg [`ATK_TQ_W-1:0] loss_reveal_arrival,
    input wire loss_room,  // the records can take two holes
    output wire [32:0] loss_run,  // R after the loss
    // run ends
    input wire [65:0] run_key,  // R + 1 of each context after the start stage's messages
    input wire [65:0] run_next_key,  // R + 1 of the next cycle
    input wire [DEPTH*33-1:0] entry_reach,  // end of the settled run from each first number
    output wire [DEPTH-1:0] entry_used,
    output wire [DEPTH-1:0] entry_ctx,
    output reg [DEPTH*33-1:0] entry_key,
    output wire [2:0] insert_valid,
    output wire [3*ENTRY_W-1:0] insert_id,
    output wire [2:0] insert_ctx,
    output wire [2:0] insert_covered,
    output wire [98:0] insert_reach,
    output wire [2:0] msg_settle,  // the message stage's message belongs to an entry
    output reg [1:0] arriving,  // a ready entry is still arriving
    // packet ends, four cycles after the port
    input wire [2:0] close_valid,
    input wire [2:0] close_trunc,
    input wire [3*`ATK_CNT16_W-1:0] close_count,
    input wire [2:0] close_slot_valid,
    input wire [3*SLOT_W-1:0] close_slot,
    input wire [2:0] close_first,
    input wire [2:0] close_cut,
    input wire [2:0] close_late,  // END of a packet cut before it
    // a truncated packet's announced end raises the mark
    output reg [2:0] trunc_valid,
    output reg [2:0] trunc_ctx,
    output reg [98:0] trunc_key,
    output reg [5:0] trunc_line,
    output reg [3*`ATK_TQ_W-1:0] trunc_tq,
    // scan results, a few cycles behind the entries
    output wire head_valid,
    output wire [ENTRY_W-1:0] head_id,
    output wire above_valid,  // an entry above the expected number
    output wire [32:0] above_key,  // lowest first number above it
    output wire [ENTRY_W-1:0] reveal_id,  // earliest arrival above it
    output wire pass_valid,
    output wire [ENTRY_W-1:0] pass_id,
    output wire front_empty,  // no entry of the front context
    output wire scan_busy,  // entries changed since the scan
    output wire order_busy,  // E, the front or the enable changed since the scan
    output wire head_arriving,  // the scan's head is in use and not ended
    // entry read port
    input wire [ENTRY_W-1:0] read_id,
    output wire read_used,
    output wire read_young,  // inserted after the scan looked
    output wire read_ended,
    output wire read_held,
    output wire read_trunc,
    output wire [32:0] read_key,
    output wire [32:0] read_last,
    output wire read_slot_valid,
    output wire [SLOT_W-1:0] read_slot,
    output wire [`ATK_CELL_W-1:0] read_cell,
    output wire [1:0] read_line,
    output wire [`ATK_TQ_W-1:0] read_tq,
    output wire [`ATK_TQ_W-1:0] read_arrival,
    output wire [1:0] reveal_line,
    output wire [`ATK_TQ_W-1:0] reveal_tq,
    output wire [`ATK_TQ_W-1:0] reveal_arrival,
    output reg read_waiting,  // a cut packet before its END
    // removal by the release step
    input wire remove_valid,
    input wire [ENTRY_W-1:0] remove_id,
    input wire remove_owed,  // a pass left the outcome to the END
    // packets freed at their end, outcome of count zero
    output reg [2:0] free_valid,
    output reg [3*`ATK_CELL_W-1:0] free_cell,
    output reg [2:0] free_trunc,
    output reg [2:0] free_held,
    output wire [6:0] held_count
);

  localparam integer LINES = 3;
  localparam integer K_W = 33;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer CELL_W = `ATK_CELL_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer STAMP_W = 24;

  `include "atk_seq_key.vh"


  // ENTRIES
  reg [DEPTH-1:0] used_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH-1:0] ended_reg;
  reg [DEPTH-1:0] held_reg;
  reg [DEPTH-1:0] trunc_reg;
  reg [DEPTH-1:0] reached_reg;  // first number at or below the expected number
  reg [DEPTH-1:0] ready_reg;  // first number at or below the run end plus one
  reg [DEPTH-1:0] passed_reg;  // every number below it
  reg [DEPTH-1:0] slot_valid_reg;
  reg [STAMP_W-1:0] stamp_reg[0:DEPTH-1];
  reg [K_W-1:0] key_reg[0:DEPTH-1];
  reg [K_W-1:0] last_reg[0:DEPTH-1];
  reg [K_W-1:0] settled_reg[0:DEPTH-1];  // last number its messages have reached
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [CELL_W-1:0] cell_reg[0:DEPTH-1];
  reg [1:0] line_reg[0:DEPTH-1];
  reg [TQ_W-1:0] tq_reg[0:DEPTH-1];
  reg [TQ_W-1:0] arrival_reg[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp_next_reg;
  reg [6:0] held_count_reg;
  reg [LINES-1:0] line_open_reg;
  reg [ENTRY_W-1:0] line_entry_reg[0:LINES-1];
  reg [LINES-1:0] line_started_reg;  // an admitted packet is open on the line
  reg [LINES-1:0] line_held_reg;
  reg [CELL_W-1:0] line_cell_reg[0:LINES-1];

  assign held_count = held_count_reg;

  assign read_used = used_reg[read_id];
  assign read_young = young_now[read_id];
  assign head_arriving = used_reg[head_id] && !ended_reg[head_id] && !young_now[head_id];
  assign read_ended = ended_reg[read_id];
  assign read_held = held_reg[read_id];
  assign read_trunc = trunc_reg[read_id];
  assign read_key = key_reg[read_id];
  assign read_last = last_reg[read_id];
  assign read_slot_valid = slot_valid_reg[read_id];
  assign read_slot = slot_reg[read_id];
  assign read_cell = cell_reg[read_id];
  assign read_line = line_reg[read_id];
  assign read_tq = tq_reg[read_id];
  assign read_arrival = arrival_reg[read_id];
  assign reveal_line = line_reg[reveal_id];
  assign reveal_tq = tq_reg[reveal_id];
  assign reveal_arrival = arrival_reg[reveal_id];

  // lowest held entry and slots taken, before this cycle's starts
  wire [6:0] slots_next;
  reg [DEPTH-1:0] leaving_ids;
  wire [LINES*DEPTH-1:0] mate_ids;
  wire base_valid;
  wire [K_W-1:0] base_key;
  wire base_ended;
  wire [K_W-1:0] base_reach;
  wire [DEPTH-1:0] first_hot;

  // FREE ENTRIES
  // A start takes the first free entry that no earlier line of its cycle
  // took, so a line is never refused while one entry is left.
  reg [ENTRY_W-1:0] pick_id[0:LINES-1];
  wire [LINES*ENTRY_W-1:0] take_ids;
  wire [LINES-1:0] free_valid_list;
  wire [LINES*ENTRY_W-1:0] free_id_list;

  atk_seq_free_pick #(
      .DEPTH(DEPTH),
      .ID_W (ENTRY_W),
      .PICKS(LINES)
  ) u_pick (
      .free      (~used_reg),
      .pick_valid(free_valid_list),
      .pick_id   (free_id_list)
  );

  always @(*) begin : take_list
    integer line;
    for (line = 0; line < LINES; line = line + 1) pick_id[line] = take_ids[line*ENTRY_W+:ENTRY_W];
  end

  // MESSAGE STAGE
  // Messages reach the entries' settled ends in the verdict stage, so a
  // start sees those of its own port cycle and no later one.
  reg [LINES-1:0] msg_valid_reg;
  reg [CNT_W-1:0] msg_index_reg [0:LINES-1];

  always @(posedge clk) begin : message_stage
    integer line;
    msg_valid_reg <= rst ? {LINES{1'b0}} : msg_valid & ~msg_drop;
    for (line = 0; line < LINES; line = line + 1) msg_index_reg[line] <= msg_index[line*CNT_W+:CNT_W];
  end

  // ENTRY VIEW

  assign entry_used = used_reg;
  assign entry_ctx  = ctx_reg;

  always @(*) begin : entry_view
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) begin
      entry_key[id*K_W+:K_W] = key_reg[id];
    end
  end

  // The sticky flag is set from R + 1 of the next cycle, so it is exact in
  // the start cycle without a compare there.
  wire [DEPTH-1:0] ready_now = ready_reg;

  // READY ENTRIES STILL ARRIVING
  // Ends of this cycle act before its starts.
  reg [LINES-1:0] closing;
  reg [DEPTH-1:0] closing_ids;
  reg [1:0] ready_open;

  always @(*) begin : ready_arriving
    integer line;
    integer id;
    closing_ids = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      closing[line] = close_valid[line] && line_open_reg[line];
      if (closing[line]) closing_ids[line_entry_reg[line]] = 1'b1;
    end
    ready_open = 2'b00;
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (used_reg[id] && ready_now[id] && !ended_reg[id] && !closing_ids[id]) ready_open[ctx_reg[id]] = 1'b1;
    end
    arriving = ready_open;
  end

  // START DECISIONS
  wire [LINES-1:0] insert;
  wire [LINES-1:0] insert_held;
  wire [LINES-1:0] insert_reached;
  wire [LINES-1:0] insert_counted;
  reg [DEPTH*K_W-1:0] entry_settled;
  reg [LINES*ENTRY_W-1:0] line_entry;
  reg [LINES*CNT_W-1:0] msg_counts;

  always @(*) begin : start_view
    integer line;
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) entry_settled[id*K_W+:K_W] = settled_reg[id];
    for (line = 0; line < LINES; line = line + 1) begin
      line_entry[line*ENTRY_W+:ENTRY_W] = line_entry_reg[line];
      msg_counts[line*CNT_W+:CNT_W] = msg_index_reg[line];
    end
  end

  atk_seq_starts #(
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_starts (
      .clk           (clk),
      .rst           (rst),
      .window        (window),
      .expected_key  (expected_key),
      .front_ctx     (front_ctx),
      .draining      (draining),
      .loss_room     (loss_room),
      .run_key       (run_key),
      .ahead_ctx     (ahead_ctx),
      .ahead_key     (ahead_key),
      .pkt_valid     (pkt_valid),
      .pkt_ctx       (pkt_ctx),
      .pkt_drop      (pkt_drop),
      .pkt_far       (pkt_far),
      .pkt_key       (pkt_key),
      .pkt_count     (pkt_count),
      .pkt_tq        (pkt_tq),
      .ref_valid     (ref_valid),
      .ref_ctx       (ref_ctx),
      .ref_drop      (ref_drop),
      .msg_valid     (msg_valid_reg),
      .msg_index     (msg_counts),
      .line_open     (line_open_reg),
      .line_entry    (line_entry),
      .entry_used    (used_reg),
      .entry_ctx     (ctx_reg),
      .entry_leaving (leaving_ids),
      .entry_key     (entry_key),
      .entry_settled (entry_settled),
      .entry_reach   (entry_reach),
      .pick_valid    (free_valid_list),
      .pick_ids      (free_id_list),
      .take_ids      (take_ids),
      .mate_ids      (mate_ids),
      .ready_open    (ready_open),
      .slots_next    (slots_next),
      .base_valid    (base_valid),
      .base_key      (base_key),
      .base_ended    (base_ended),
      .base_reach    (base_reach),
      .insert        (insert),
      .insert_held   (insert_held),
      .insert_reached(insert_reached),
      .insert_counted(insert_counted),
      .insert_covered(insert_covered),
      .insert_reach  (insert_reach),
      .msg_settle    (msg_settle),
      .start_valid   (start_valid),
      .start_drop    (start_drop),
      .start_held    (start_held),
      .reorder_drop  (reorder_drop),
      .late_recovery (late_recovery),
      .start_settled (start_settled),
      .loss_valid    (loss_valid),
      .loss_from     (loss_from),
      .loss_to       (loss_to),
      .loss_reason   (loss_reason),
      .loss_line     (loss_line),
      .loss_tq       (loss_tq),
      .loss_run      (loss_run)
  );


  // REVEALING ENTRY OF A LOSS
  // The held entry that started first reveals the hole, and without one the
  // first held insert of the lines before the loss in this cycle.
  always @(*) begin : loss_reveal
    integer id;
    integer line;
    loss_reveal_valid = |first_hot;
    loss_reveal_line = 2'd0;
    loss_reveal_tq = {TQ_W{1'b0}};
    loss_reveal_arrival = {TQ_W{1'b0}};
    for (id = 0; id < DEPTH; id = id + 1) begin
      if (first_hot[id]) begin
        loss_reveal_line = loss_reveal_line | line_reg[id];
        loss_reveal_tq = loss_reveal_tq | tq_reg[id];
        loss_reveal_arrival = loss_reveal_arrival | arrival_reg[id];
      end
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (!loss_reveal_valid && line[1:0] < loss_line && insert[line] && insert_held[line] &&
          pkt_ctx[line] == front_ctx) begin
        loss_reveal_valid = 1'b1;
        loss_reveal_line = line[1:0];
        loss_reveal_tq = pkt_tq[line*TQ_W+:TQ_W];
        loss_reveal_arrival = now_tq;
      end
    end
  end

  // CUT PACKETS
  // A cut entry that is passed before its packet's END sends its outcome at
  // that END, because the port's writer owns the cells until then. An END
  // in the pass cycle is taken first, and the pass then sends it.
  reg [LINES-1:0] cut_wait_reg;  // a cut entry in the index, END not yet seen
  reg [LINES-1:0] cut_owed_reg;  // passed, outcome due at the END
  reg [LINES-1:0] cut_owed_now;

  always @(*) begin : cut_waiting
    integer line;
    read_waiting = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      if (cut_wait_reg[line] && !close_late[line] && line_entry_reg[line] == read_id) read_waiting = 1'b1;
      cut_owed_now[line] = cut_owed_reg[line] ||
          (remove_valid && remove_owed && cut_wait_reg[line] && line_entry_reg[line] == remove_id);
    end
  end

  // ENDS
  reg [LINES-1:0] end_free;
  reg [ENTRY_W-1:0] end_id[0:LINES-1];

  always @(*) begin : ends
    integer line;
    for (line = 0; line < LINES; line = line + 1) begin
      end_id[line] = line_entry_reg[line];
      end_free[line] = close_valid[line] && line_open_reg[line] && !close_first[line];
      // A cut packet that received nothing leaves the index at the cut and
      // gets its outcome at its END, because the port's writer owns its
      // cells until then.
      free_valid[line] = (end_free[line] && !close_cut[line]) ||
          ((close_valid[line] || close_late[line]) && line_started_reg[line] && !line_open_reg[line]) ||
          (close_late[line] && cut_owed_now[line]);
      free_cell[line*CELL_W+:CELL_W] = line_cell_reg[line];
      free_trunc[line] = close_trunc[line] && !close_late[line];  // a cut is no truncation
      free_held[line] = line_held_reg[line];
      trunc_valid[line] = close_valid[line] && line_open_reg[line] && close_trunc[line] && !close_cut[line];
      trunc_ctx[line] = ctx_reg[end_id[line]];
      trunc_key[line*K_W+:K_W] = last_reg[end_id[line]] + 1'b1;
      trunc_line[line*2+:2] = line_reg[end_id[line]];
      trunc_tq[line*TQ_W+:TQ_W] = tq_reg[end_id[line]];
    end
  end

  // LOWEST HELD ENTRY AND WINDOW SLOTS
  always @(*) begin : leaving
    integer line;
    leaving_ids = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (end_free[line]) leaving_ids[end_id[line]] = 1'b1;
    end
  end

  atk_seq_window #(
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_window (
      .clk           (clk),
      .rst           (rst),
      .front_ctx     (front_ctx),
      .entry_used    (used_reg),
      .entry_ctx     (ctx_reg),
      .entry_ready   (ready_now),
      .entry_ended   (ended_reg),
      .entry_key     (entry_key),
      .entry_reach   (entry_reach),
      .entry_closing (closing_ids),
      .entry_leaving (leaving_ids),
      .line_free     (end_free),
      .line_entry    (line_entry),
      .pkt_valid     (pkt_valid),
      .pkt_ctx       (pkt_ctx),
      .pkt_key       (pkt_key),
      .mate_ids      (mate_ids),
      .insert        (insert),
      .insert_counted(insert_counted),
      .insert_id     (take_ids),
      .slots         (slots_next),
      .lowest_valid  (base_valid),
      .lowest_key    (base_key),
      .lowest_ended  (base_ended),
      .lowest_reach  (base_reach),
      .first_hot     (first_hot)
  );

  // ENTRY UPDATE
  assign insert_valid = insert;
  assign insert_ctx   = pkt_ctx;
  assign insert_id    = take_ids;

  reg enabled_reg;

  always @(posedge clk) enabled_reg <= !rst && feed_enable;

  wire changed = |(close_valid & line_open_reg) || remove_valid || |insert || (enabled_reg && !feed_enable);

  // SCAN AGE
  // Only a move of E, a change of the front or a disable can give the scan
  // another head or another passed entry. Inserts start after every entry
  // the scan saw, and an entry id taken by an insert since the scan looked
  // reads as young, so the release step need not wait for them.
  localparam integer SCAN_AGE = 4;

  reg [DEPTH-1:0] young_reg[0:SCAN_AGE-1];
  reg [DEPTH-1:0] young_now;
  reg [SCAN_AGE-1:0] order_busy_reg;
  reg front_ctx_reg;

  always @(*) begin : young_entries
    integer age;
    young_now = {DEPTH{1'b0}};
    for (age = 0; age < SCAN_AGE; age = age + 1) young_now = young_now | young_reg[age];
  end

  always @(posedge clk) begin : scan_age
    integer age;
    integer line;
    reg [DEPTH-1:0] taken;
    taken = {DEPTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (insert[line]) taken[take_ids[line*ENTRY_W+:ENTRY_W]] = 1'b1;
    end
    young_reg[0] <= rst ? {DEPTH{1'b0}} : taken;
    for (age = 1; age < SCAN_AGE; age = age + 1) young_reg[age] <= rst ? {DEPTH{1'b0}} : young_reg[age-1];
    front_ctx_reg <= front_ctx;
    if (rst) order_busy_reg <= {SCAN_AGE{1'b1}};
    else
      order_busy_reg <= {
        order_busy_reg[SCAN_AGE-2:0],
        init_valid || expected_moved || front_ctx != front_ctx_reg || (enabled_reg && !feed_enable)
      };
  end

  assign order_busy = order_busy_reg != {SCAN_AGE{1'b0}};

  always @(posedge clk) begin : entries
    integer line;
    integer id;
    reg [ENTRY_W-1:0] entry;
    reg [STAMP_W-1:0] stamp;
    reg ctx;
    stamp = stamp_next_reg;

    // sticky position against the expected number
    for (id = 0; id < DEPTH; id = id + 1) begin
      ctx = ctx_reg[id];
      if (!below_key(expected_key[ctx*K_W+:K_W], key_reg[id])) reached_reg[id] <= 1'b1;
      if (!below_key(run_next_key[ctx*K_W+:K_W], key_reg[id])) ready_reg[id] <= 1'b1;
      if (below_key(last_reg[id], expected_key[ctx*K_W+:K_W])) passed_reg[id] <= 1'b1;
    end

    // ends
    for (line = 0; line < LINES; line = line + 1) begin
      entry = end_id[line];
      if (close_valid[line] && line_open_reg[line]) begin
        ended_reg[entry] <= 1'b1;
        trunc_reg[entry] <= close_trunc[line];
        last_reg[entry] <= key_reg[entry] + {{(K_W - CNT_W) {1'b0}}, close_count[line*CNT_W+:CNT_W]} - 1'b1;
        slot_valid_reg[entry] <= close_slot_valid[line];
        slot_reg[entry] <= close_slot[line*SLOT_W+:SLOT_W];
        if (end_free[line]) begin
          used_reg[entry] <= 1'b0;
        end
      end
    end

    // messages
    for (line = 0; line < LINES; line = line + 1) begin
      entry = line_entry_reg[line];
      if (msg_valid_reg[line] && line_open_reg[line] && !insert[line])
        settled_reg[entry] <= key_reg[entry] + {{(K_W - CNT_W) {1'b0}}, msg_index_reg[line]};
    end

    // removal by the release step
    if (remove_valid) begin
      used_reg[remove_id] <= 1'b0;
    end

    // inserts
    for (line = 0; line < LINES; line = line + 1) begin
      entry = pick_id[line];
      if (insert[line]) begin
        used_reg[entry] <= 1'b1;
        ctx_reg[entry] <= pkt_ctx[line];
        ended_reg[entry] <= 1'b0;
        held_reg[entry] <= insert_held[line];
        trunc_reg[entry] <= 1'b0;
        reached_reg[entry] <= insert_reached[line];
        ready_reg[entry] <= !insert_held[line] || !below_key(
            run_next_key[pkt_ctx[line]*K_W+:K_W], pkt_key[line*K_W+:K_W]
        );
        passed_reg[entry] <= 1'b0;
        slot_valid_reg[entry] <= 1'b0;
        stamp_reg[entry] <= stamp;
        stamp = stamp + 1'b1;
        key_reg[entry] <= pkt_key[line*K_W+:K_W];
        last_reg[entry] <= pkt_key[line*K_W+:K_W] + {{(K_W - CNT_W) {1'b0}}, pkt_count[line*CNT_W+:CNT_W]} - 1'b1;
        settled_reg[entry] <= pkt_key[line*K_W+:K_W] - 1'b1;
        if (msg_valid_reg[line])
          settled_reg[entry] <= pkt_key[line*K_W+:K_W] + {{(K_W - CNT_W) {1'b0}}, msg_index_reg[line]};
        cell_reg[entry] <= pkt_cell[line*CELL_W+:CELL_W];
        line_reg[entry] <= line[1:0];
        tq_reg[entry] <= pkt_tq[line*TQ_W+:TQ_W];
        arrival_reg[entry] <= now_tq;
      end
    end

    // a context set up afresh starts empty
    if (init_valid) begin
      for (id = 0; id < DEPTH; id = id + 1) begin
        if ((ctx_reg[id] == init_ctx || init_other) && used_reg[id]) begin
          used_reg[id] <= 1'b0;
        end
      end
    end

    for (line = 0; line < LINES; line = line + 1) begin
      if (rst || !feed_enable) line_open_reg[line] <= 1'b0;
      else if (pkt_valid[line]) line_open_reg[line] <= insert[line];
      else if (close_valid[line]) line_open_reg[line] <= 1'b0;
      if (pkt_valid[line]) line_entry_reg[line] <= pick_id[line];
      // A packet still arriving at a disable is freed at its END.
      if (rst) line_started_reg[line] <= 1'b0;
      else if (pkt_valid[line]) line_started_reg[line] <= 1'b1;
      else if (close_late[line] || close_valid[line] && !(close_cut[line] && end_free[line]))
        line_started_reg[line] <= 1'b0;
      if (pkt_valid[line]) line_cell_reg[line] <= pkt_cell[line*CELL_W+:CELL_W];
      if (rst) cut_wait_reg[line] <= 1'b0;
      else if (close_valid[line] && close_cut[line] && line_open_reg[line] && !end_free[line])
        cut_wait_reg[line] <= 1'b1;
      else if (close_late[line] || (remove_valid && line_entry_reg[line] == remove_id)) cut_wait_reg[line] <= 1'b0;
      if (rst || close_late[line]) cut_owed_reg[line] <= 1'b0;
      else cut_owed_reg[line] <= cut_owed_now[line];
      if (pkt_valid[line]) line_held_reg[line] <= insert[line] && insert_held[line];
    end

    // feed disable
    // Ended entries stay until the release step passes them with a count of
    // zero, so the buffer frees their cells. Arriving ones leave at once and
    // get their outcome at their END.
    if (!feed_enable) begin
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (ended_reg[id] || closing_ids[id]) passed_reg[id] <= 1'b1;
        else used_reg[id] <= 1'b0;
      end
    end

    if (rst) used_reg <= {DEPTH{1'b0}};
    if (rst || !feed_enable) stamp_next_reg <= {STAMP_W{1'b0}};
    else stamp_next_reg <= stamp;
  end

  // WINDOW SLOTS
  always @(posedge clk) begin
    if (rst || !feed_enable) held_count_reg <= 7'd0;
    else held_count_reg <= slots_next;
  end

  // SCAN
  reg [DEPTH*STAMP_W-1:0] stamp_flat;

  always @(*) begin : stamps
    integer id;
    for (id = 0; id < DEPTH; id = id + 1) stamp_flat[id*STAMP_W+:STAMP_W] = stamp_reg[id];
  end

  atk_seq_scan #(
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_scan (
      .clk        (clk),
      .rst        (rst),
      .front_ctx  (front_ctx),
      .changed    (changed || init_valid || expected_moved),
      .used       (used_reg),
      .ctx        (ctx_reg),
      .reached    (reached_reg),
      .passed     (passed_reg),
      .ended      (ended_reg),
      .ready      (ready_reg),
      .keys       (entry_key),
      .stamps     (stamp_flat),
      .head_valid (head_valid),
      .head_id    (head_id),
      .above_valid(above_valid),
      .above_key  (above_key),
      .reveal_id  (reveal_id),
      .pass_valid (pass_valid),
      .pass_id    (pass_id),
      .front_empty(front_empty),
      .scan_busy  (scan_busy)
  );

endmodule
