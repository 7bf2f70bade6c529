// Decide stage of one feed's event engine: starts, ends and loss steps, one a cycle.
`include "atk_seq_defs.vh"

module atk_seq_engine #(
    parameter integer DEPTH   = `ATK_SEQ_ENTRIES,
    parameter integer ENTRY_W = `ATK_SEQ_ENTRY_W
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 feed_enable,
    input  wire [                        6:0]   window,
    input  wire                                 draining,        // a drain or flush runs
    input  wire                                 current_ctx,
    input  wire [             `ATK_SQS_W-1:0]   start_data,      // the start in the issue stage
    input  wire                                 issue_valid,
    input  wire [                        1:0]   issue_kind,
    input  wire [             `ATK_SQX_W-1:0]   issue_event,
    input  wire [                  DEPTH-1:0]   issue_match,
    input  wire [                  DEPTH-1:0]   issue_above,
    input  wire [       2*`ATK_SEQ_KEY_W-1:0]   run_key,         // R of each context, read in the issue stage
    input  wire                                 loss_room,
    input  wire [             `ATK_SQM_W-1:0]   lowest_data,
    input  wire [     2*`ATK_SEQ_SLOTS_W-1:0]   slots_taken,
    input  wire [                  DEPTH-1:0]   arriving_front,  // ready and not ended, front context
    input  wire [                  DEPTH-1:0]   entry_ready,
    input  wire [                  DEPTH-1:0]   entry_slot,
    input  wire [            DEPTH*DEPTH-1:0]   entry_older,
    input  wire [                        1:0]   free_valid,
    input  wire [              2*ENTRY_W-1:0]   free_entry,
    input  wire [       `ATK_SEQ_COUNT_W-1:0]   count,
    input  wire                                 remove_valid,    // the release step frees an entry
    input  wire [                ENTRY_W-1:0]   remove_entry,
    output reg                                  insert_valid,
    output reg  [             `ATK_SQI_W-1:0]   insert_data,
    output reg                                  close_valid,
    output reg  [             `ATK_SQW_W-1:0]   close_data,
    output reg  [           3*`ATK_SQP_W-1:0]   line_data,       // each line's open packet
    output reg                                  decision_valid,
    output reg  [             `ATK_SQD_W-1:0]   decision_data,
    output reg  [             `ATK_SQS_W-1:0]   decision_start,
    output reg                                  loss_valid,
    output reg  [             `ATK_SQL_W-1:0]   loss_data,
    output reg                                  trunc_valid,
    output reg  [             `ATK_SQU_W-1:0]   trunc_data,
    output reg                                  outcome_valid,   // count-0 outcome at an END
    output reg  [             `ATK_SQF_W-1:0]   outcome_data,
    output reg  [           3*`ATK_SQO_W-1:0]   open_data        // packets at the run still arriving
);

  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer YOUNG = 4;
  localparam integer FREED = 6;
  localparam integer SLOTS_W = `ATK_SEQ_SLOTS_W;
  localparam [`ATK_SEQ_COUNT_W-1:0] FULL = DEPTH[`ATK_SEQ_COUNT_W-1:0];

  `include "atk_seq_key.vh"

  // Entry and first key at or below R + 1, from the sign of first - R.
  function at_run;
    input [K_W-1:0] first;
    input [K_W-1:0] run;
    reg [K_W-1:0] distance;
    begin
      distance = first - run;
      at_run   = distance[K_W-1] || distance[K_W-1:1] == {(K_W - 1) {1'b0}};
    end
  endfunction

  // Oldest entry of a set, from the start order matrix.
  function [ENTRY_W:0] oldest;
    input [DEPTH-1:0] set;
    input [DEPTH*DEPTH-1:0] older;
    integer entry;
    integer other;
    reg beaten;
    begin
      oldest = {(ENTRY_W + 1) {1'b0}};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        beaten = 1'b0;
        for (other = 0; other < DEPTH; other = other + 1) begin
          if (other != entry) beaten = beaten | set[other] & older[other*DEPTH+entry];
        end
        if (set[entry] && !beaten) oldest = oldest | {1'b1, entry[ENTRY_W-1:0]};
      end
    end
  endfunction

  // RECENT DECISIONS
  // The index shows an insert at once, the window slots three cycles later
  // and L four cycles later. Young entry 0 is the decision of the last cycle.
  reg [YOUNG-1:0] young_valid_reg;
  reg [YOUNG-1:0] young_ctx_reg;
  reg [YOUNG-1:0] young_held_reg;
  reg [YOUNG-1:0] young_slot_reg;
  reg [YOUNG*K_W-1:0] young_key_reg;
  reg [ENTRY_W-1:0] young_entry_reg;
  reg [YOUNG*ENTRY_W-1:0] young_entries_reg;
  reg [K_W-1:0] young_end_reg;  // first key minus one of young entry 0
  reg closed_valid_reg;  // the last cycle's END
  reg freed_reg;  // and it freed its entry
  reg [ENTRY_W-1:0] closed_entry_reg;
  reg [LINES-1:0] owed_reg;  // a cut packet's count-0 outcome waits for its END
  reg [LINES-1:0] kept_reg;  // a cut left the line's entry waiting in the index
  reg [ENTRY_W-1:0] kept_entry_reg[0:LINES-1];

  // FREED ENTRIES
  // L reaches the decide stage four cycles after the END that frees it, and a
  // window-full or quota loss decided meanwhile would name the freed entry.
  // The ENDs of the last six cycles are kept with their heirs, and such a
  // loss names the heir, which has the same first number. An END that frees
  // a kept heir passes its own heir to the older records as well.
  reg [FREED-1:0] freed_valid_reg;
  reg [FREED*ENTRY_W-1:0] freed_entry_reg;
  reg [FREED*K_W-1:0] freed_first_reg;
  reg [FREED-1:0] freed_heir_reg;
  reg [FREED*ENTRY_W-1:0] freed_heir_entry_reg;

  // ISSUE STAGE
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_SQS_W-1:0] next = start_data;
  wire [`ATK_SQX_W-1:0] event_bus = issue_event;
  wire [`ATK_SQM_W-1:0] lowest = lowest_data;
  // verilator lint_on UNUSEDSIGNAL
  wire next_ctx = next[`ATK_SQS_CTX];
  wire [K_W-1:0] next_key = next[`ATK_SQS_KEY];
  wire [K_W-1:0] next_last = next[`ATK_SQS_LAST];
  wire [K_W-1:0] next_run = run_key[next_ctx*K_W+:K_W];
  wire [K_W-1:0] lowest_key = lowest[`ATK_SQM_KEY];
  wire lowest_valid = lowest[`ATK_SQM_VALID];
  wire lowest_ended = lowest[`ATK_SQM_ENDED];
  wire [K_W-1:0] current_key = event_bus[`ATK_SQS_KEY];
  wire next_loss = loss_valid && loss_data[`ATK_SQL_CTX] == next_ctx;
  wire [YOUNG-2:0] next_young = young_valid_reg[YOUNG-2:0] & young_held_reg[YOUNG-2:0] &
      (next_ctx ? young_ctx_reg[YOUNG-2:0] : ~young_ctx_reg[YOUNG-2:0]);

  reg run_reached_reg;  // first key at or below R + 1 as the decision sees R
  reg all_settled_reg;  // last key at or below R
  reg first_settled_reg;
  reg below_lowest_reg;  // first key below L
  reg [YOUNG-1:0] below_young_reg;  // below each young insert, entry 0 the one in decide
  reg [YOUNG-1:0] young_below_lowest_reg;
  reg same_current_reg;
  reg room_reg;  // a slot is left, the insert in decide not counted
  reg room_after_reg;  // a slot is left after the insert in decide
  reg partial_valid_reg;  // lowest of L and the young inserts before the one in decide
  reg [K_W-1:0] partial_key_reg;
  reg [1:0] partial_source_reg;  // 0: L, else the young insert it is
  reg [ENTRY_W-1:0] lowest_entry_reg;
  reg lowest_valid_reg;  // L as the issue stage read it
  reg lowest_ended_reg;
  reg [K_W-1:0] lowest_key_reg;
  reg lowest_run_reg;  // L at or below R + 1, so a loss below it is empty
  reg open_risk_reg;  // a packet at the run can still receive a number above R

  always @(posedge clk) begin : issue_compares
    integer young;
    reg [SLOTS_W+1:0] taken;
    reg [K_W-1:0] key;
    reg [K_W-1:0] loss_end;
    // verilator lint_off UNUSEDSIGNAL
    reg [`ATK_SQO_W-1:0] packet;
    // verilator lint_on UNUSEDSIGNAL
    reg pair_valid_0;
    reg pair_valid_1;
    reg [K_W-1:0] pair_key_0;
    reg [K_W-1:0] pair_key_1;
    reg [1:0] pair_source_0;
    reg [1:0] pair_source_1;
    loss_end = loss_data[`ATK_SQL_TO];
    run_reached_reg <= at_run(next_key, next_run) || next_loss && at_run(next_key, loss_end);
    all_settled_reg <= !below_key(next_run, next_last) || next_loss && !below_key(loss_end, next_last);
    first_settled_reg <= !below_key(next_run, next_key) || next_loss && !below_key(loss_end, next_key);
    below_lowest_reg <= !lowest_valid || below_key(next_key, lowest_key);
    lowest_valid_reg <= lowest_valid;
    lowest_ended_reg <= lowest_ended;
    lowest_key_reg <= lowest_key;
    lowest_entry_reg <= lowest[`ATK_SQM_ENTRY];
    lowest_run_reg <= at_run(lowest_key, next_run) || next_loss && at_run(lowest_key, loss_end);
    open_risk_reg <= 1'b0;
    for (young = 0; young < LINES; young = young + 1) begin
      packet = open_data[young*`ATK_SQO_W+:`ATK_SQO_W];
      if (packet[`ATK_SQO_VALID] && !packet[`ATK_SQO_HELD] && packet[`ATK_SQO_CTX] == next_ctx &&
          below_key(next_run, packet[`ATK_SQO_LAST]))
        open_risk_reg <= 1'b1;
    end
    below_young_reg[0] <= below_key(next_key, current_key);
    young_below_lowest_reg[0] <= !lowest_valid || below_key(current_key, lowest_key);
    same_current_reg <= next_key == current_key;
    taken = {2'b00, slots_taken[0+:SLOTS_W]} + {2'b00, slots_taken[SLOTS_W+:SLOTS_W]};
    for (young = 1; young < YOUNG; young = young + 1) begin
      key = young_key_reg[(young-1)*K_W+:K_W];
      below_young_reg[young] <= below_key(next_key, key);
      young_below_lowest_reg[young] <= !lowest_valid || below_key(key, lowest_key);
      if (young < YOUNG - 1) begin
        taken = taken + {{(SLOTS_W + 1) {1'b0}}, young_valid_reg[young-1] && young_slot_reg[young-1]};
      end
    end
    room_reg <= taken < {2'b00, window};
    room_after_reg <= taken + 1'b1 < {2'b00, window};

    // lowest of L and the young inserts, for a refusal or a loss below L.
    // L is paired with the oldest young insert, so a tie goes to the entry
    // that started first.
    pair_valid_0 = lowest_valid || next_young[2];
    pair_source_0 = next_young[2] && (!lowest_valid || below_key(young_key_reg[2*K_W+:K_W], lowest_key)) ? 2'd3 :
        2'd0;
    pair_key_0 = pair_source_0 == 2'd3 ? young_key_reg[2*K_W+:K_W] : lowest_key;
    pair_valid_1 = next_young[1] || next_young[0];
    pair_source_1 = next_young[0] && (!next_young[1] || below_key(young_key_reg[0+:K_W], young_key_reg[K_W+:K_W])) ?
        2'd1 : 2'd2;
    pair_key_1 = pair_source_1 == 2'd1 ? young_key_reg[0+:K_W] : young_key_reg[K_W+:K_W];
    partial_valid_reg <= pair_valid_0 || pair_valid_1;
    partial_key_reg <= pair_valid_1 && (!pair_valid_0 || below_key(pair_key_1, pair_key_0)) ? pair_key_1 :
        pair_key_0;
    partial_source_reg <= pair_valid_1 && (!pair_valid_0 || below_key(pair_key_1, pair_key_0)) ? pair_source_1 :
        pair_source_0;
  end

  // DECIDE STAGE
  wire is_start = issue_valid && issue_kind == `ATK_SQK_START;
  wire is_end = issue_valid && issue_kind == `ATK_SQK_END;
  wire is_step = issue_valid && issue_kind == `ATK_SQK_STEP;

  wire start_ctx = event_bus[`ATK_SQS_CTX];
  wire [1:0] start_line = event_bus[`ATK_SQS_LINE];
  wire [K_W-1:0] start_key = event_bus[`ATK_SQS_KEY];
  wire [K_W-1:0] start_last = event_bus[`ATK_SQS_LAST];
  wire loss_ahead = loss_valid && loss_data[`ATK_SQL_CTX] == start_ctx;
  wire [K_W-1:0] loss_to = loss_data[`ATK_SQL_TO];

  // R as the decision sees it, raised by the losses of the two cycles before
  wire run_reached = run_reached_reg || loss_ahead && at_run(start_key, loss_to);
  wire all_settled = all_settled_reg || loss_ahead && !below_key(loss_to, start_last);
  wire first_settled = first_settled_reg || loss_ahead && !below_key(loss_to, start_key);

  wire [YOUNG-1:0] young_early = young_valid_reg & young_held_reg &
      (start_ctx ? young_ctx_reg : ~young_ctx_reg);
  wire young_ready = young_valid_reg[0] && !young_held_reg[0] && young_ctx_reg[0] == start_ctx;
  wire [DEPTH-1:0] closed_mask = closed_valid_reg ? {{(DEPTH - 1) {1'b0}}, 1'b1} << closed_entry_reg :
      {DEPTH{1'b0}};
  wire [DEPTH-1:0] freed_mask = freed_reg ? closed_mask : {DEPTH{1'b0}};

  wire copy = |(issue_match & ~freed_mask) || young_valid_reg[0] && young_ctx_reg[0] == start_ctx &&
      same_current_reg;
  wire room = young_valid_reg[0] && young_slot_reg[0] ? room_after_reg : room_reg;
  wire ready_arriving = |(arriving_front & ~closed_mask) || young_ready;
  wire below_all = below_lowest_reg && &(below_young_reg | ~young_early);
  wire lowest_first = lowest_valid_reg && !(|(young_below_lowest_reg & young_early));
  wire lowest_empty = lowest_run_reg || loss_ahead && at_run(lowest_key_reg, loss_to);
  wire index_full = count >= FULL;
  wire refused_young = young_early[0] &&
      (!partial_valid_reg || below_key(young_key_reg[0+:K_W], partial_key_reg));
  // The subtract runs beside the compare, so the loss end is only a select.
  wire [K_W-1:0] partial_end = partial_key_reg - 1'b1;
  wire [K_W-1:0] refused_end = refused_young ? young_end_reg : partial_end;

  // L as a loss names it, the heir of a recent END that freed it
  reg [ENTRY_W-1:0] lowest_named;

  always @(*) begin : lowest_heir
    integer age;
    lowest_named = lowest_entry_reg;
    for (age = FREED - 1; age >= 0; age = age - 1) begin
      if (freed_valid_reg[age] && freed_heir_reg[age] &&
          freed_entry_reg[age*ENTRY_W+:ENTRY_W] == lowest_entry_reg &&
          freed_first_reg[age*K_W+:K_W] == lowest_key_reg)
        lowest_named = freed_heir_entry_reg[age*ENTRY_W+:ENTRY_W];
    end
  end

  // L of a loss below it, named to the holes unit for the reveal of the records
  wire below_named = refused_young || partial_valid_reg;
  wire [1:0] below_source = refused_young ? 2'd0 : partial_source_reg;
  wire [ENTRY_W-1:0] below_entry = !refused_young && partial_source_reg == 2'd0 ? lowest_named :
      young_entries_reg[below_source*ENTRY_W+:ENTRY_W];

  wire [ENTRY_W-1:0] free_low = free_entry[0+:ENTRY_W];
  wire [ENTRY_W-1:0] free_high = free_entry[ENTRY_W+:ENTRY_W];
  wire low_taken = young_valid_reg[0] && young_entry_reg == free_low;
  wire entry_free = low_taken ? free_valid[1] : free_valid[0];
  wire [ENTRY_W-1:0] entry_pick = low_taken ? free_high : free_low;

  reg take;  // the start takes an entry
  reg held;
  reg slot;
  reg drop;
  reg reorder;
  reg duplicate;
  reg loss;
  reg [2:0] loss_reason;
  reg [K_W-1:0] loss_end;
  reg loss_declarer;
  reg loss_named;
  reg [ENTRY_W-1:0] loss_entry;

  always @(*) begin : decide_start
    take = 1'b0;
    held = 1'b0;
    slot = 1'b0;
    drop = 1'b0;
    reorder = 1'b0;
    duplicate = 1'b0;
    loss = 1'b0;
    loss_reason = `ATK_LR_WINDOW;
    loss_end = start_key - 1'b1;
    loss_declarer = 1'b0;
    loss_named = below_named;
    loss_entry = below_entry;
    if (event_bus[`ATK_SQS_CLASS] != `ATK_SQC_SEQUENCED) begin
      drop = 1'b1;
    end else if (event_bus[`ATK_SQS_KIND] == `ATK_EV_REFUSED) begin
      if (!draining && start_ctx == current_ctx && !ready_arriving && (partial_valid_reg || refused_young) &&
          loss_room) begin
        loss = 1'b1;
        loss_reason = `ATK_LR_QUOTA;
        loss_end = refused_end;
      end
    end else if (event_bus[`ATK_SQS_HEARTBEAT]) begin
      take = 1'b0;
    end else if (event_bus[`ATK_SQS_FAR] || all_settled) begin
      duplicate = 1'b1;
    end else if (index_full || !entry_free) begin
      reorder = 1'b1;
    end else if (run_reached) begin
      take = 1'b1;
    end else if (copy) begin
      take = 1'b1;
      held = 1'b1;
    end else if (room) begin
      take = 1'b1;
      held = 1'b1;
      slot = 1'b1;
    end else if ((draining && start_ctx == current_ctx) || ready_arriving) begin
      // A new-session start stops here while the old context is open, because L and the arriving
      // entries can still be the old context's.
      reorder = 1'b1;
    end else if (below_all && loss_room) begin
      take = 1'b1;
      loss = 1'b1;
      loss_declarer = 1'b1;
    end else if (!below_all && lowest_first && lowest_ended_reg && !open_risk_reg &&
                 (lowest_empty || loss_room)) begin
      // A loss that an earlier decision has already posted up to L is empty
      // and needs no room. The start takes L's slot, so its loss must not be
      // held back at the R stage by a packet at the run that still arrives.
      take = 1'b1;
      held = 1'b1;
      slot = 1'b1;
      loss = !lowest_empty;
      loss_declarer = 1'b1;
      loss_end = lowest_key_reg - 1'b1;
      loss_named = 1'b1;
      loss_entry = lowest_named;
    end else begin
      reorder = 1'b1;
    end
    if (!is_start) begin
      take = 1'b0;
      loss = 1'b0;
    end
  end

  // revealing entry of a held insert, from the entries the issue stage compared
  wire [ENTRY_W:0] reveal_oldest = oldest(issue_above & ~entry_ready, entry_older);

  // ENDS
  // An END frees its entry when nothing was received or the feed is disabled.
  // A cut frees it the same way, and its count-0 outcome waits for the END.
  wire [`ATK_SQP_W-1:0] end_packet = event_bus[`ATK_SQQ_PACKET];
  wire [1:0] end_line = event_bus[`ATK_SQQ_LINE];
  wire end_has_entry = end_packet[`ATK_SQP_ENTRY_VALID];
  wire [ENTRY_W-1:0] end_entry = end_packet[`ATK_SQP_ENTRY];
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_SQE_W-1:0] close = event_bus[`ATK_SQQ_CLOSE];
  // verilator lint_on UNUSEDSIGNAL
  wire end_cut = close[`ATK_SQE_CUT];
  wire end_late = close[`ATK_SQE_LATE];
  wire end_trunc = close[`ATK_SQE_TRUNC] && !end_cut;
  // A cut reveals the numbers its packet announced beyond it, as a truncated
  // END does, although the outcome keeps TRUNC clear.
  wire end_reveal = end_trunc || end_cut;
  wire end_free = !end_late && (!close[`ATK_SQE_RECEIVED] || !feed_enable);

  wire [DEPTH-1:0] end_mask = {{(DEPTH - 1) {1'b0}}, 1'b1} << end_entry;
  wire [ENTRY_W:0] heir_oldest = oldest(issue_match & ~end_mask & ~freed_mask, entry_older);
  wire young_heir = young_valid_reg[0] && young_held_reg[0] && young_ctx_reg[0] == close[`ATK_SQE_CTX] &&
      young_key_reg[0+:K_W] == close[`ATK_SQE_FIRST];
  wire heir_found = heir_oldest[ENTRY_W] || young_heir;
  wire [ENTRY_W-1:0] heir_entry = heir_oldest[ENTRY_W] ? heir_oldest[ENTRY_W-1:0] : young_entry_reg;
  wire heir_needed = end_free && |(entry_slot & end_mask);
  wire [LINES:0] owed_lines = {1'b0, owed_reg};
  wire end_outcome = is_end && (end_late ? owed_lines[end_line] : !end_cut && (!end_has_entry || end_free));
  wire end_owes = is_end && end_cut && (!end_has_entry || end_free);

  // A cut entry can leave the index before its packet's END, freed by the cut
  // or released by the flush, and be taken by a later start. The END then
  // writes the index only while the cut's entry is still there.
  wire [LINES:0] kept_lines = {1'b0, kept_reg};
  wire end_keeps = is_end && end_cut && end_has_entry && !end_free;

  // INDEX WRITES
  always @(*) begin : writes
    insert_valid = take;
    insert_data = {`ATK_SQI_W{1'b0}};
    insert_data[`ATK_SQI_ENTRY] = entry_pick;
    insert_data[`ATK_SQI_CTX] = start_ctx;
    insert_data[`ATK_SQI_FIRST] = start_key;
    insert_data[`ATK_SQI_LAST] = start_last;
    insert_data[`ATK_SQI_SLOT] = slot;
    insert_data[`ATK_SQI_HELD] = held;

    close_valid = is_end && end_has_entry && (!end_late || kept_lines[end_line]);
    close_data = {`ATK_SQW_W{1'b0}};
    close_data[`ATK_SQW_ENTRY] = end_entry;
    close_data[`ATK_SQW_LAST] = close[`ATK_SQE_LAST];
    close_data[`ATK_SQW_FREE] = end_free;
    close_data[`ATK_SQW_TRUNC] = end_trunc;
    close_data[`ATK_SQW_CUT] = end_cut;
    close_data[`ATK_SQW_LATE] = end_late;
    close_data[`ATK_SQW_HEIR_VALID] = heir_needed && heir_found;
    close_data[`ATK_SQW_HEIR_ENTRY] = heir_entry;
  end

  // the END's line as the last start left it
  // verilator lint_off UNUSEDSIGNAL
  reg [`ATK_SQP_W-1:0] line_now;

  always @(*) begin : line_select
    integer line;
    line_now = {`ATK_SQP_W{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (end_line == line[1:0]) line_now = line_data[line*`ATK_SQP_W+:`ATK_SQP_W];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // REGISTERS OF THE DECIDE STAGE
  // A close takes its line's packet when it enters the queue, before the
  // line's next start can be decided, so an END never reads this register.
  wire opens = is_start && event_bus[`ATK_SQS_KIND] == `ATK_EV_PKT && !event_bus[`ATK_SQS_HEARTBEAT];

  always @(posedge clk) begin : state
    integer line;
    integer age;
    if (rst) begin
      young_valid_reg <= {YOUNG{1'b0}};
      freed_valid_reg <= {FREED{1'b0}};
      closed_valid_reg <= 1'b0;
      owed_reg <= {LINES{1'b0}};
      kept_reg <= {LINES{1'b0}};
      open_data <= {LINES * `ATK_SQO_W{1'b0}};
      line_data <= {LINES * `ATK_SQP_W{1'b0}};
    end else begin
      young_valid_reg <= {young_valid_reg[YOUNG-2:0], take};
      freed_valid_reg <= {freed_valid_reg[FREED-2:0], close_valid && end_free};
      closed_valid_reg <= close_valid && !end_late;
      // A packet with an entry counts as arriving until its END is decided. The
      // R stage declares no number that such a packet can still receive once
      // its entry is ready, because the summaries show it arriving only some
      // cycles late.
      if (opens) begin
        open_data[start_line*`ATK_SQO_W+:`ATK_SQO_W] <= {held, start_key, start_last, start_ctx, take};
      end else if (is_end && end_has_entry && !end_late && line_now[`ATK_SQP_ENTRY_VALID] &&
                   line_now[`ATK_SQP_ENTRY] == end_entry) begin
        for (line = 0; line < LINES; line = line + 1) begin
          if (end_line == line[1:0]) open_data[line*`ATK_SQO_W+`ATK_SQO_VALID] <= 1'b0;
        end
      end
      if (is_end && end_late) owed_reg[end_line] <= 1'b0;
      else if (end_owes) owed_reg[end_line] <= 1'b1;
      for (line = 0; line < LINES; line = line + 1) begin
        if (is_end && end_line == line[1:0] && (end_late || end_keeps)) kept_reg[line] <= end_keeps;
        else if (remove_valid && remove_entry == kept_entry_reg[line]) kept_reg[line] <= 1'b0;
      end
      if (opens) begin
        line_data[start_line*`ATK_SQP_W+:`ATK_SQP_W] <= {
          held, event_bus[`ATK_SQS_PACKET_TQ], start_last, event_bus[`ATK_SQS_CELL], entry_pick, take
        };
      end
    end
    young_ctx_reg <= {young_ctx_reg[YOUNG-2:0], start_ctx};
    young_held_reg <= {young_held_reg[YOUNG-2:0], held};
    young_slot_reg <= {young_slot_reg[YOUNG-2:0], slot};
    young_key_reg <= {young_key_reg[(YOUNG-1)*K_W-1:0], start_key};
    young_entry_reg <= entry_pick;
    young_entries_reg <= {young_entries_reg[(YOUNG-1)*ENTRY_W-1:0], entry_pick};
    young_end_reg <= start_key - 1'b1;
    freed_reg <= end_free;
    freed_entry_reg <= {freed_entry_reg[(FREED-1)*ENTRY_W-1:0], end_entry};
    freed_first_reg <= {freed_first_reg[(FREED-1)*K_W-1:0], close[`ATK_SQE_FIRST]};
    freed_heir_reg <= {freed_heir_reg[FREED-2:0], heir_found};
    freed_heir_entry_reg <= {freed_heir_entry_reg[(FREED-1)*ENTRY_W-1:0], heir_entry};
    for (age = 0; age < FREED - 1; age = age + 1) begin
      if (close_valid && end_free && freed_heir_reg[age] &&
          freed_heir_entry_reg[age*ENTRY_W+:ENTRY_W] == end_entry) begin
        freed_heir_reg[age+1] <= heir_found;
        freed_heir_entry_reg[(age+1)*ENTRY_W+:ENTRY_W] <= heir_entry;
      end
    end
    closed_entry_reg <= end_entry;
    for (line = 0; line < LINES; line = line + 1) begin
      if (end_keeps && end_line == line[1:0]) kept_entry_reg[line] <= end_entry;
    end
  end

  // OUTPUTS OF THE WRITE STAGE
  always @(posedge clk) begin : outputs
    if (rst) begin
      decision_valid <= 1'b0;
      loss_valid <= 1'b0;
      trunc_valid <= 1'b0;
      outcome_valid <= 1'b0;
    end else begin
      decision_valid <= is_start;
      loss_valid <= loss || is_step;
      trunc_valid <= is_end && end_has_entry && end_reveal && !end_late && feed_enable;
      outcome_valid <= end_outcome;
    end

    decision_start <= event_bus[`ATK_SQS_W-1:0];
    decision_data <= {`ATK_SQD_W{1'b0}};
    decision_data[`ATK_SQD_LINE] <= start_line;
    decision_data[`ATK_SQD_CTX] <= start_ctx;
    decision_data[`ATK_SQD_KIND] <= event_bus[`ATK_SQS_KIND];
    decision_data[`ATK_SQD_HEARTBEAT] <= event_bus[`ATK_SQS_HEARTBEAT];
    decision_data[`ATK_SQD_DROP] <= drop || reorder;
    decision_data[`ATK_SQD_HELD] <= held;
    decision_data[`ATK_SQD_ENTRY_VALID] <= take;
    decision_data[`ATK_SQD_ENTRY] <= entry_pick;
    decision_data[`ATK_SQD_REORDER] <= reorder;
    decision_data[`ATK_SQD_DUPLICATE] <= duplicate;
    decision_data[`ATK_SQD_LATE_RECOVERY] <= duplicate && start_line == `ATK_LINE_R;
    decision_data[`ATK_SQD_COPY] <= copy;
    decision_data[`ATK_SQD_SETTLED] <= first_settled;
    decision_data[`ATK_SQD_LOSS] <= loss;
    decision_data[`ATK_SQD_REVEAL_VALID] <= held && reveal_oldest[ENTRY_W];
    decision_data[`ATK_SQD_REVEAL_ENTRY] <= reveal_oldest[ENTRY_W-1:0];

    loss_data <= {`ATK_SQL_W{1'b0}};
    if (is_step) begin
      loss_data[`ATK_SQL_CTX] <= event_bus[`ATK_SQT_CTX];
      loss_data[`ATK_SQL_REASON] <= event_bus[`ATK_SQT_REASON];
      loss_data[`ATK_SQL_TO] <= event_bus[`ATK_SQT_TO];
    end else begin
      loss_data[`ATK_SQL_CTX] <= start_ctx;
      loss_data[`ATK_SQL_REASON] <= loss_reason;
      loss_data[`ATK_SQL_TO] <= loss_end;
      loss_data[`ATK_SQL_DECLARER] <= loss_declarer;
      loss_data[`ATK_SQL_LINE] <= start_line;
      loss_data[`ATK_SQL_PACKET_TQ] <= event_bus[`ATK_SQS_PACKET_TQ];
      loss_data[`ATK_SQL_START_TQ] <= event_bus[`ATK_SQS_START_TQ];
      loss_data[`ATK_SQL_LOWEST_SENT] <= 1'b1;
      loss_data[`ATK_SQL_LOWEST_VALID] <= loss_named;
      loss_data[`ATK_SQL_LOWEST_ENTRY] <= loss_entry;
    end

    trunc_data <= {`ATK_SQU_W{1'b0}};
    trunc_data[`ATK_SQU_CTX] <= close[`ATK_SQE_CTX];
    trunc_data[`ATK_SQU_LINE] <= end_line;
    trunc_data[`ATK_SQU_KEY] <= end_packet[`ATK_SQP_LAST] + 1'b1;
    trunc_data[`ATK_SQU_TQ] <= close[`ATK_SQE_TQ];
    trunc_data[`ATK_SQU_PACKET_TQ] <= end_packet[`ATK_SQP_PACKET_TQ];

    outcome_data <= {`ATK_SQF_W{1'b0}};
    outcome_data[`ATK_SQF_LINE] <= end_line;
    outcome_data[`ATK_SQF_CELL] <= end_packet[`ATK_SQP_CELL];
    outcome_data[`ATK_SQF_TRUNC] <= close[`ATK_SQE_TRUNC] && !end_cut && !end_late;
    outcome_data[`ATK_SQF_HELD] <= end_has_entry && end_packet[`ATK_SQP_HELD];
  end

endmodule
