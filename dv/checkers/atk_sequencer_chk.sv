`include "atk_seq_defs.vh"

module atk_sequencer_chk (
    input logic                          clk,
    input logic                          rst,
    input logic [         `ATK_FT_W-1:0] cfg_reg,
    // events at the line stage
    input logic [                   2:0] ev_valid,
    input logic [       3*`ATK_EV_W-1:0] ev_data,
    // session stage and decisions
    input logic                          start_valid,
    input logic [        `ATK_SQS_W-1:0] start_data,
    input logic                          decision_valid,
    input logic [        `ATK_SQD_W-1:0] decision_data,
    input logic                          init_valid,
    input logic                          init_ctx,
    input logic                          step_valid,
    input logic                          step_ready,
    input logic                          step_ctx,
    input logic [                   2:0] msg_valid,
    input logic [                   2:0] msg_ctx,
    input logic [  3*`ATK_SEQ_KEY_W-1:0] msg_key,
    input logic [                   2:0] close_valid,
    input logic [  3*`ATK_SQE_W-1:0] close_data,
    input logic [                   2:0] closed_valid,
    // index
    input logic                          insert_valid,
    input logic [        `ATK_SQI_W-1:0] insert_data,
    input logic                          close_write_valid,
    input logic [        `ATK_SQW_W-1:0] close_write_data,
    input logic [                   1:0] close_write_line,
    input logic                          remove_valid,
    input logic [  `ATK_SEQ_ENTRY_W-1:0] remove_entry,
    input logic [  `ATK_SEQ_COUNT_W-1:0] count,
    input logic [2*`ATK_SEQ_SLOTS_W-1:0] slots_taken,
    input logic                          takeover,  // the insert takes the slot of an ended L
    input logic [  `ATK_SEQ_QUEUE_W-1:0] queue_count,
    input logic                          queue_overflow,
    // release step
    input logic                          release_read_valid,
    input logic                          slot_read_valid,
    input logic                          slot_read_owner,
    input logic                          skip_valid,
    input logic                          skip_ctx,
    input logic [    `ATK_SEQ_KEY_W-1:0] skip_from,
    input logic [    `ATK_SEQ_KEY_W-1:0] skip_to,
    input logic                          release_push,
    input logic                          release_full,
    input logic [                   2:0] line_push,
    input logic [                   2:0] line_full,
    // outputs
    input logic [                   2:0] m_vd_valid,
    input logic [                   5:0] m_vd_data,
    input logic                          m_po_valid,
    input logic                          m_po_ready,
    input logic [         `ATK_PO_W-1:0] m_po_data
);

  localparam int K_W = `ATK_SEQ_KEY_W;
  localparam int N = `ATK_SEQ_ENTRIES;
  localparam int LAT = `ATK_SEQ_LAT;
  localparam int SLOTS_W = `ATK_SEQ_SLOTS_W;

  // CYCLES SINCE RESET
  // A property that looks back N cycles is checked only from the Nth cycle
  // after rst. Earlier, $past still shows messages and starts from before the
  // reset, whose verdicts and decisions the reset removed.
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < LAT) since_reset <= since_reset + 1;
  end

  // VERDICT LATENCY
  // A MSG at the line stage, a cycle after its port, gets its verdict
  // ATK_SEQ_LAT cycles after the port.
  logic [2:0] msg_taken;
  logic [2:0] start_taken;

  always_comb begin
    for (int line = 0; line < 3; line++) begin
      msg_taken[line] = ev_valid[line] && ev_data[line*`ATK_EV_W+:2] == `ATK_EV_MSG;
      start_taken[line] = ev_valid[line] &&
          (ev_data[line*`ATK_EV_W+:2] == `ATK_EV_PKT || ev_data[line*`ATK_EV_W+:2] == `ATK_EV_REFUSED);
    end
  end

  a_verdict_latency :
  assert property (@(posedge clk) disable iff (rst) since_reset >= LAT - 1 |-> m_vd_valid == $past(
      msg_taken, LAT - 1
  ))
  else $error("verdict not ATK_SEQ_LAT cycles after its message");

  // ONE START A CYCLE
  // The admission grant passes one PKT, heartbeat or REFUSED event a cycle
  // for the block, and a start never waits: it is decided three cycles after
  // its session stage (start lane, issue, decide).
  a_one_start :
  assert property (@(posedge clk) disable iff (rst) $onehot0(start_taken))
  else $error("two packet starts of the feed in one cycle");

  a_start_decided :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 3 |-> decision_valid == $past(
      start_valid, 3
  ))
  else $error("start decision not three cycles after its session stage");

  // The received flag of a close comes with the close. The END of a packet
  // cut at the drain end has no verdict stage of its own.
  logic [2:0] close_judged;

  always_comb begin
    for (int line = 0; line < 3; line++)
    close_judged[line] = close_valid[line] && !close_data[line*`ATK_SQE_W+`ATK_SQE_LATE];
  end

  a_close_received :
  assert property (@(posedge clk) disable iff (rst) close_judged == closed_valid)
  else $error("close of a line without the verdict stage's received flag");

  // OUTCOME HANDSHAKE
  a_po_hold :
  assert property (@(posedge clk) disable iff (rst) m_po_valid && !m_po_ready |=> m_po_valid)
  else $error("outcome withdrawn before it was taken");

  a_po_stable :
  assert property (@(posedge clk) disable iff (rst) m_po_valid && !m_po_ready |=> $stable(
      m_po_data
  ))
  else $error("outcome changed before it was taken");

  // QUEUES AND BOUNDS
  a_end_queue :
  assert property (@(posedge clk) disable iff (rst) !queue_overflow && int'(queue_count) <= `ATK_SEQ_QUEUE)
  else $error("END queue overflow");

  a_release_queue :
  assert property (@(posedge clk) disable iff (rst) release_push |-> !release_full)
  else $error("release outcome pushed into a full queue");

  a_line_queue :
  assert property (@(posedge clk) disable iff (rst) (line_push & line_full) == 3'b000)
  else $error("count-0 outcome of a line pushed into a full queue");

  a_index_count :
  assert property (@(posedge clk) disable iff (rst) int'(count) <= N)
  else $error("index count %0d above %0d", count, N);

  // The slots of both contexts count together. A window-full start above an
  // ended L takes L's slot while L still holds it, until the loss it posted
  // has made L ready. L as a decision sees it can be stale, so later starts
  // may take the same slot again, and the window can then hold one number
  // more for every entry that came in by a takeover. The count is the most
  // of the last cycles, because the summary shows a slot three cycles late.
  localparam int TAKEOVER_LAG = 5;
  bit taken_over[N];
  int takeovers_now;
  int takeovers_recent[TAKEOVER_LAG];
  int takeovers_bound;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < N; entry++) taken_over[entry] = 1'b0;
    end else begin
      if (remove_valid) taken_over[remove_entry] = 1'b0;
      if (close_write_valid && !close_write_data[`ATK_SQW_LATE] && close_write_data[`ATK_SQW_FREE]) begin
        if (close_write_data[`ATK_SQW_HEIR_VALID] && taken_over[close_write_data[`ATK_SQW_ENTRY]])
          taken_over[close_write_data[`ATK_SQW_HEIR_ENTRY]] = 1'b1;
        taken_over[close_write_data[`ATK_SQW_ENTRY]] = 1'b0;
      end
      if (insert_valid) taken_over[insert_data[`ATK_SQI_ENTRY]] = takeover;
    end
    takeovers_now = 0;
    for (int entry = 0; entry < N; entry++) takeovers_now += int'(taken_over[entry]);
    for (int age = TAKEOVER_LAG - 1; age > 0; age--) takeovers_recent[age] <= rst ? 0 : takeovers_recent[age-1];
    takeovers_recent[0] <= rst ? 0 : takeovers_now;
  end

  always_comb begin
    takeovers_bound = 0;
    for (int age = 0; age < TAKEOVER_LAG; age++)
      if (takeovers_recent[age] > takeovers_bound) takeovers_bound = takeovers_recent[age];
  end

  a_window :
  assert property (@(posedge clk) disable iff (rst)
      int'(slots_taken[0+:SLOTS_W]) + int'(slots_taken[SLOTS_W+:SLOTS_W]) <=
      int'(cfg_reg[`ATK_FT_WINDOW]) + takeovers_bound)
  else $error("window slots taken past the window and the takeovers of a stale L");

  // The row of a release or pass comes two cycles after its read.
  a_release_row :
  assert property (@(posedge clk) disable iff (rst) release_read_valid |-> ##2 slot_read_valid && !slot_read_owner)
  else $error("slot row of a release or pass not two cycles after its read");

  // ENTRIES
  // An entry is inserted only when free and leaves exactly once, freed at
  // its END or released or passed by the release step.
  bit live[N];
  bit insert_used;
  bit leave_free;
  bit close_free;

  always_ff @(posedge clk) begin
    insert_used <= 1'b0;
    leave_free  <= 1'b0;
    close_free  <= 1'b0;
    if (rst) begin
      for (int entry = 0; entry < N; entry++) live[entry] = 1'b0;
    end else begin
      if (remove_valid) begin
        if (!live[remove_entry]) leave_free <= 1'b1;
        live[remove_entry] = 1'b0;
      end
      if (close_write_valid && !close_write_data[`ATK_SQW_LATE]) begin
        if (!live[close_write_data[`ATK_SQW_ENTRY]]) close_free <= 1'b1;
        if (close_write_data[`ATK_SQW_FREE]) live[close_write_data[`ATK_SQW_ENTRY]] = 1'b0;
      end
      if (insert_valid) begin
        if (live[insert_data[`ATK_SQI_ENTRY]]) insert_used <= 1'b1;
        live[insert_data[`ATK_SQI_ENTRY]] = 1'b1;
      end
    end
  end

  a_insert_free :
  assert property (@(posedge clk) disable iff (rst) !insert_used)
  else $error("entry inserted while in use");

  a_close_live :
  assert property (@(posedge clk) disable iff (rst) !close_free)
  else $error("END written into a free entry");

  a_leave_once :
  assert property (@(posedge clk) disable iff (rst) !leave_free)
  else $error("entry released, passed or freed while not in use");

  // The END of a packet cut at the drain end writes the index only while the
  // entry that its cut left waiting there is still in use. A cut that freed
  // the entry, or a flush that released it, leaves the END nothing to write.
  bit cut_held[3];
  logic [`ATK_SEQ_ENTRY_W-1:0] cut_entry[3];
  bit late_stray;

  always_ff @(posedge clk) begin
    late_stray <= 1'b0;
    if (rst) begin
      for (int line = 0; line < 3; line++) cut_held[line] = 1'b0;
    end else begin
      if (close_write_valid && close_write_data[`ATK_SQW_LATE]) begin
        if (!cut_held[close_write_line] || cut_entry[close_write_line] != close_write_data[`ATK_SQW_ENTRY])
          late_stray <= 1'b1;
        cut_held[close_write_line] = 1'b0;
      end
      if (close_write_valid && close_write_data[`ATK_SQW_CUT] && !close_write_data[`ATK_SQW_FREE]) begin
        cut_held[close_write_line]  = 1'b1;
        cut_entry[close_write_line] = close_write_data[`ATK_SQW_ENTRY];
      end
      if (remove_valid) begin
        for (int line = 0; line < 3; line++) if (cut_entry[line] == remove_entry) cut_held[line] = 1'b0;
      end
    end
  end

  a_late_end_held :
  assert property (@(posedge clk) disable iff (rst) !late_stray)
  else $error("END of a cut packet written to an entry its cut no longer holds");

  // NUMBERS
  // Numbers are tracked as keys of a context and its set-up count. A number
  // is joined (DELIVER or HELD on A or B) at most once; a streamed run starts
  // above the previous one; no number is both streamed and skipped as lost,
  // or either twice.
  int epoch[2];
  bit joined[string];
  bit settled[string];  // streamed or skipped as lost
  typedef struct {
    int epoch;
    bit ctx;
    logic [K_W-1:0] key;
  } packet_t;
  packet_t cells[int];
  logic [K_W-1:0] stream_end[2];
  bit stream_seen[2];
  bit joined_twice;
  bit settled_twice;
  bit stream_back;

  function automatic string name_of(bit ctx, int era, logic [K_W-1:0] key);
    return $sformatf("%0d.%0d.%0h", ctx, era, key);
  endfunction

  // message keys of the session stage, brought to the verdict
  logic [2:0] msg_ctx_pipe[LAT-2];
  logic [3*K_W-1:0] msg_key_pipe[LAT-2];

  always_ff @(posedge clk) begin
    msg_ctx_pipe[0] <= msg_ctx;
    msg_key_pipe[0] <= msg_key;
    for (int stage = 1; stage < LAT - 2; stage++) begin
      msg_ctx_pipe[stage] <= msg_ctx_pipe[stage-1];
      msg_key_pipe[stage] <= msg_key_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    joined_twice  <= 1'b0;
    settled_twice <= 1'b0;
    stream_back   <= 1'b0;
    if (rst) begin
      joined.delete();
      settled.delete();
      cells.delete();
      epoch[0] <= 0;
      epoch[1] <= 0;
      stream_seen[0] <= 1'b0;
      stream_seen[1] <= 1'b0;
    end else begin
      if (init_valid) begin
        epoch[init_ctx] <= epoch[init_ctx] + 1;
        stream_seen[init_ctx] <= 1'b0;
      end
      if (start_valid && start_data[`ATK_SQS_KIND] == `ATK_EV_PKT && !start_data[`ATK_SQS_HEARTBEAT] &&
          start_data[`ATK_SQS_CLASS] == `ATK_SQC_SEQUENCED) begin
        packet_t item;
        item.epoch = epoch[start_data[`ATK_SQS_CTX]];
        item.ctx = start_data[`ATK_SQS_CTX];
        item.key = start_data[`ATK_SQS_KEY];
        cells[int'(start_data[`ATK_SQS_CELL])] = item;
      end
      for (int line = 0; line < 2; line++) begin
        if (m_vd_valid[line] && (m_vd_data[line*2+:2] == `ATK_VD_DELIVER ||
                                 m_vd_data[line*2+:2] == `ATK_VD_HELD)) begin
          automatic bit ctx = msg_ctx_pipe[LAT-3][line];
          automatic string number = name_of(ctx, epoch[ctx], msg_key_pipe[LAT-3][line*K_W+:K_W]);
          if (joined.exists(number)) joined_twice <= 1'b1;
          joined[number] = 1'b1;
        end
      end
      if (skip_valid) begin
        automatic logic [K_W-1:0] key = skip_from;
        while (key != skip_to) begin
          automatic string number = name_of(skip_ctx, epoch[skip_ctx], key);
          if (settled.exists(number)) settled_twice <= 1'b1;
          settled[number] = 1'b1;
          key = key + 1'b1;
          if (key - skip_from > K_W'(4096)) break;
        end
      end
      if (m_po_valid && m_po_ready && m_po_data[`ATK_PO_COUNT] != 0 && cells.exists(
              int'(m_po_data[`ATK_PO_CELL])
          )) begin
        automatic packet_t item = cells[int'(m_po_data[`ATK_PO_CELL])];
        automatic logic [K_W-1:0] first = item.key + K_W'(m_po_data[`ATK_PO_FIRST]);
        automatic logic [K_W-1:0] last = first + K_W'(m_po_data[`ATK_PO_COUNT]) - 1'b1;
        automatic logic [K_W-1:0] difference = first - stream_end[item.ctx];
        if (item.epoch == epoch[item.ctx]) begin
          if (stream_seen[item.ctx] && (difference[K_W-1] || difference == 0)) stream_back <= 1'b1;
          stream_seen[item.ctx] <= 1'b1;
          stream_end[item.ctx]  <= last;
          for (logic [K_W-1:0] key = first; key != last + 1'b1; key++) begin
            automatic string number = name_of(item.ctx, item.epoch, key);
            if (settled.exists(number)) settled_twice <= 1'b1;
            settled[number] = 1'b1;
          end
        end
      end
    end
  end

  a_joined_once :
  assert property (@(posedge clk) disable iff (rst) !joined_twice)
  else $error("a number joined twice");

  a_settled_once :
  assert property (@(posedge clk) disable iff (rst) !settled_twice)
  else $error("a number streamed or skipped as lost twice");

  a_stream_order :
  assert property (@(posedge clk) disable iff (rst) !stream_back)
  else $error("a streamed run not above the previous one");

  // A loss step of the holes is decided before its context opens again for
  // another session.
  bit step_waits;
  int step_epoch;
  bit step_stale;

  always_ff @(posedge clk) begin
    step_stale <= 1'b0;
    if (rst || !step_valid) begin
      step_waits <= 1'b0;
    end else begin
      if (!step_waits) step_epoch <= epoch[step_ctx];
      else if (step_ready && step_epoch != epoch[step_ctx]) step_stale <= 1'b1;
      step_waits <= !step_ready;
    end
  end

  a_step_context :
  assert property (@(posedge clk) disable iff (rst) !step_stale)
  else $error("loss step decided after its context opened for another session");

endmodule

bind atk_sequencer atk_sequencer_chk u_atk_sequencer_chk (
    .clk               (clk),
    .rst               (rst),
    .cfg_reg           (cfg_reg),
    .ev_valid          (ev_valid),
    .ev_data           (ev_data),
    .start_valid       (start_valid),
    .start_data        (start_data),
    .decision_valid    (decision_valid),
    .decision_data     (decision_data),
    .init_valid        (init_valid),
    .init_ctx          (init_ctx),
    .step_valid        (step_valid),
    .step_ready        (step_ready),
    .step_ctx          (step_data[`ATK_SQT_CTX]),
    .msg_valid         (msg_valid),
    .msg_ctx           (msg_ctx),
    .msg_key           (msg_key),
    .close_valid       (close_valid),
    .close_data        (close_data),
    .closed_valid      (closed_valid),
    .insert_valid      (insert_valid),
    .insert_data       (insert_data),
    .close_write_valid (close_write_valid),
    .close_write_data  (close_write_data),
    .close_write_line  (u_engine.end_line),
    .remove_valid      (remove_valid),
    .remove_entry      (remove_entry),
    .count             (count),
    .slots_taken       (slots_taken),
    .takeover          (u_engine.insert_valid && u_engine.slot && u_engine.loss_declarer),
    .queue_count       (queue_count),
    .queue_overflow    (queue_overflow),
    .release_read_valid(release_read_valid),
    .slot_read_valid   (slot_read_valid),
    .slot_read_owner   (slot_read_owner),
    .skip_valid        (u_release.do_skip),
    .skip_ctx          (release_ctx),
    .skip_from         (u_release.front_key),
    .skip_to           (u_release.new_key),
    .release_push      (release_out_valid),
    .release_full      (!u_outcomes.u_release_queue.s_ready),
    .line_push         ({
      u_outcomes.g_line[2].u_line_queue.s_valid,
      u_outcomes.g_line[1].u_line_queue.s_valid,
      u_outcomes.g_line[0].u_line_queue.s_valid
    }),
    .line_full         ({
      !u_outcomes.g_line[2].u_line_queue.s_ready,
      !u_outcomes.g_line[1].u_line_queue.s_ready,
      !u_outcomes.g_line[0].u_line_queue.s_ready
    }),
    .m_vd_valid        (m_vd_valid),
    .m_vd_data         (m_vd_data),
    .m_po_valid        (m_po_valid),
    .m_po_ready        (m_po_ready),
    .m_po_data         (m_po_data)
);
