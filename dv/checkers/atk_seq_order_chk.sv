`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_order_chk #(
    parameter int FEED      = 0,
    parameter int NUM_PORTS = 8,
    parameter int SEQ_W     = 64
) (
    input logic                           clk,
    input logic                           rst,
    input logic [          NUM_PORTS-1:0] s_ev_valid,
    input logic [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data,
    input logic [          `ATK_FT_W-1:0] cfg_feed,
    input logic [                    2:0] m_vd_valid,
    input logic [                    5:0] m_vd_data,
    input logic                           m_po_valid,
    input logic                           m_po_ready,
    input logic [          `ATK_PO_W-1:0] m_po_data,
    input logic                           m_rec_valid,
    input logic                           m_rec_ready,
    input logic [                    1:0] m_rec_ring,
    input logic [         `ATK_REC_W-1:0] m_rec_data,
    input logic                           init_valid,    // a context is set up, session decided
    input logic [                   63:0] init_full,     // its expected number
    input logic [     `ATK_SESSION_W-1:0] cur_session,
    input logic [     `ATK_SESSION_W-1:0] prev_session,
    input logic                           prev_valid,
    input logic                           old_open,      // the old session is the front
    input logic                           lost_push      // a lost range enters the record queue
);

  localparam int LAT = `ATK_SEQ_LAT;
  localparam int SLOTS = 4;
  localparam int SES_W = `ATK_SESSION_W;
  localparam logic [63:0] MASK = (SEQ_W >= 64) ? 64'hffff_ffff_ffff_ffff : (64'd1 << SEQ_W) - 64'd1;

  typedef longint unsigned number_t;

  // SESSION SLOTS
  // Numbers are kept as distances from the expected number the session
  // started at. A session that starts afresh, not by a takeback, clears its
  // slot, because its numbers begin again at START_SEQ.
  logic [SLOTS-1:0] slot_valid;
  logic [SES_W-1:0] slot_session[SLOTS];
  number_t slot_begin[SLOTS];
  number_t run_next[SLOTS];  // one past the last streamed distance
  number_t lost_next[SLOTS];
  number_t settled_next[SLOTS];  // lowest distance neither streamed nor lost
  number_t runs[SLOTS][number_t];  // streamed ranges, low to high
  number_t losses[SLOTS][number_t];
  bit received[SLOTS][number_t];
  bit joined[SLOTS][number_t];
  int slot_turn;

  function automatic int find_slot(logic [SES_W-1:0] session);
    for (int s = 0; s < SLOTS; s++) if (slot_valid[s] && slot_session[s] == session) return s;
    return -1;
  endfunction

  function automatic number_t distance(int slot, logic [63:0] number);
    return (number - slot_begin[slot]) & MASK;
  endfunction

  // a range that meets one of a map of disjoint ranges
  function automatic bit overlaps(ref number_t ranges[number_t], input number_t low, input number_t high);
    number_t key;
    if (ranges.exists(high)) return 1'b1;
    key = high;
    if (ranges.prev(key) == 1 && ranges[key] >= low) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit holds(ref number_t ranges[number_t], input number_t value);
    return overlaps(ranges, value, value);
  endfunction

  // LINES
  // The feed entry reaches the sequencer a cycle late, and so it does here.
  logic [`ATK_FT_W-1:0] cfg_reg;
  logic [2:0] line_open;
  logic [63:0] line_first[3];
  logic [SES_W-1:0] line_session[3];
  logic [2:0] take_msg;
  logic [63:0] msg_number[3];
  logic [SES_W-1:0] msg_session[3];
  logic [2:0] take_pkt;
  logic [2:0] take_end;
  logic [`ATK_EV_W-1:0] line_event[3];

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      logic [`ATK_PORT_W-1:0] port;
      logic ours;
      port = (l == 0) ? cfg_reg[`ATK_FT_PORT_A] : (l == 1) ? cfg_reg[`ATK_FT_PORT_B] : cfg_reg[`ATK_FT_PORT_R];
      line_event[l] = s_ev_data[port*`ATK_EV_W+:`ATK_EV_W];
      ours = s_ev_valid[port] && line_event[l][`ATK_EV_FEED] == FEED[`ATK_FEED_W-1:0] &&
          line_event[l][`ATK_EV_LINE] == 2'(l);
      // A packet admitted before a disable sends its PKT after it, and that
      // PKT still gives the packet its outcome, so ENABLE and LINE_EN are not
      // asked here.
      take_pkt[l] = ours && line_event[l][`ATK_EV_KIND] == `ATK_EV_PKT && !line_event[l][`ATK_EV_HEARTBEAT];
      take_msg[l] = ours && line_event[l][`ATK_EV_KIND] == `ATK_EV_MSG && line_open[l];
      take_end[l] = ours && line_event[l][`ATK_EV_KIND] == `ATK_EV_END && line_open[l];
      msg_number[l] = (line_first[l] + 64'(line_event[l][`ATK_EV_INDEX])) & MASK;
      msg_session[l] = line_session[l];
    end
  end

  logic [2:0] pipe_valid[LAT];
  logic [63:0] pipe_number[LAT][3];
  logic [SES_W-1:0] pipe_session[LAT][3];

  always_ff @(posedge clk) begin
    cfg_reg <= rst ? '0 : cfg_feed;
    for (int l = 0; l < 3; l++) begin
      if (rst) line_open[l] <= 1'b0;
      else if (take_pkt[l]) line_open[l] <= 1'b1;
      else if (take_end[l]) line_open[l] <= 1'b0;
      if (take_pkt[l]) begin
        line_first[l] <= line_event[l][`ATK_EV_SEQ] & MASK;
        line_session[l] <= line_event[l][`ATK_EV_SESSION];
      end
      pipe_valid[0][l] <= !rst && take_msg[l];
      pipe_number[0][l] <= msg_number[l];
      pipe_session[0][l] <= msg_session[l];
    end
    for (int s = 1; s < LAT; s++) begin
      pipe_valid[s] <= rst ? 3'b000 : pipe_valid[s-1];
      pipe_number[s] <= pipe_number[s-1];
      pipe_session[s] <= pipe_session[s-1];
    end
  end

  // PACKETS BY HEAD CELL
  // A cell can carry a new packet before the outcome of the one before, so
  // each cell keeps its packets in start order.
  typedef struct {
    logic [63:0] first;
    logic [SES_W-1:0] session;
    int count;
  } packet_t;

  packet_t packets[int][$];

  // LOSSES WAITING FOR THEIR RECORD
  // A lost record belongs to the session that was the front when its loss
  // was made, and records leave in that order.
  logic [SES_W-1:0] loss_sessions[$];
  logic [SES_W-1:0] front_session_reg;

  // ERRORS
  logic err_stream_once;
  logic err_stream_order;
  logic err_stream_lost;
  logic err_stream_unreceived;
  logic err_run_shape;
  logic err_gap_flag;
  logic err_outcome_due;
  int err_cell;
  logic err_lost_once;
  logic err_lost_order;
  logic err_lost_shape;
  logic err_lost_streamed;
  logic err_lost_received;
  logic err_settled;
  logic err_join_once;
  logic err_receive_once;
  logic err_receive_lost;

  // settled distances run up to the first one neither stream has given
  task automatic settle(int slot);
    forever begin
      if (runs[slot].exists(settled_next[slot])) settled_next[slot] = runs[slot][settled_next[slot]] + 1;
      else if (losses[slot].exists(settled_next[slot]))
        settled_next[slot] = losses[slot][settled_next[slot]] + 1;
      else break;
    end
  endtask

  task automatic open_slot(logic [SES_W-1:0] session, logic [63:0] begin_number);
    int slot;
    slot = find_slot(session);
    if (slot < 0) begin
      slot = slot_turn;
      slot_turn = (slot_turn + 1) % SLOTS;
    end
    slot_valid[slot] = 1'b1;
    slot_session[slot] = session;
    slot_begin[slot] = begin_number & MASK;
    run_next[slot] = 0;
    lost_next[slot] = 0;
    settled_next[slot] = 0;
    runs[slot].delete();
    losses[slot].delete();
    received[slot].delete();
    joined[slot].delete();
  endtask

  // TOTALS
  int total_runs;
  int total_losses;
  int total_received;

  final
    $display("atk_seq_order_chk: feed %0d checked %0d runs, %0d lost records and %0d received messages",
             FEED, total_runs, total_losses, total_received);

  // A context is set up in the cycle that classifies the start, and the
  // session registers show the change a cycle later.
  logic init_reg;
  logic [63:0] init_full_reg;

  always_ff @(posedge clk) begin : shadow
    logic [SES_W-1:0] prev_session_reg;
    logic prev_valid_reg;
    err_stream_once <= 1'b0;
    err_stream_order <= 1'b0;
    err_stream_lost <= 1'b0;
    err_stream_unreceived <= 1'b0;
    err_run_shape <= 1'b0;
    err_gap_flag <= 1'b0;
    err_outcome_due <= 1'b0;
    err_lost_once <= 1'b0;
    err_lost_order <= 1'b0;
    err_lost_shape <= 1'b0;
    err_lost_streamed <= 1'b0;
    err_lost_received <= 1'b0;
    err_settled <= 1'b0;
    err_join_once <= 1'b0;
    err_receive_once <= 1'b0;
    err_receive_lost <= 1'b0;
    if (rst) begin
      slot_valid = '0;
      slot_turn = 0;
      packets.delete();
      loss_sessions.delete();
      prev_valid_reg = 1'b0;
    end else begin
      // sessions that start afresh
      if (init_reg && !(prev_valid_reg && prev_session_reg == cur_session)) open_slot(cur_session, init_full_reg);

      // packets
      for (int l = 0; l < 3; l++) begin
        if (take_pkt[l]) begin
          packet_t packet;
          packet.first = line_event[l][`ATK_EV_SEQ] & MASK;
          packet.session = line_event[l][`ATK_EV_SESSION];
          packet.count = int'(line_event[l][`ATK_EV_COUNT]);
          packets[int'(line_event[l][`ATK_EV_CELL])].push_back(packet);
        end
      end

      // verdicts, A before B before R
      for (int l = 0; l < 3; l++) begin
        int slot;
        number_t number;
        if (m_vd_valid[l] && (m_vd_data[l*2+:2] == `ATK_VD_DELIVER || m_vd_data[l*2+:2] == `ATK_VD_HELD)) begin
          slot = find_slot(pipe_session[LAT-1][l]);
          if (slot >= 0) begin
            number = distance(slot, pipe_number[LAT-1][l]);
            if (received[slot].exists(number)) err_receive_once <= 1'b1;
            if (holds(losses[slot], number)) err_receive_lost <= 1'b1;
            received[slot][number] = 1'b1;
            total_received++;
            if (2'(l) != `ATK_LINE_R) begin
              if (joined[slot].exists(number)) err_join_once <= 1'b1;
              joined[slot][number] = 1'b1;
            end
          end
        end
      end

      // outcomes
      if (m_po_valid && m_po_ready) begin
        int head;
        int slot;
        int first;
        int count;
        number_t low;
        number_t high;
        head = int'(m_po_data[`ATK_PO_CELL]);
        first = int'(m_po_data[`ATK_PO_FIRST]);
        count = int'(m_po_data[`ATK_PO_COUNT]);
        if (!packets.exists(head) || packets[head].size() == 0) begin
          err_outcome_due <= 1'b1;
          err_cell <= head;
        end else begin
          packet_t packet;
          packet = packets[head].pop_front();
          if (count != 0) begin
            if (first + count > packet.count) err_run_shape <= 1'b1;
            slot = find_slot(packet.session);
            if (slot >= 0) begin
              low = distance(slot, packet.first + 64'(first));
              high = distance(slot, packet.first + 64'(first) + 64'(count) - 64'd1);
              if (overlaps(runs[slot], low, high)) err_stream_once <= 1'b1;
              if (low < run_next[slot]) err_stream_order <= 1'b1;
              if (low > run_next[slot] && !m_po_data[`ATK_PO_GAP]) err_gap_flag <= 1'b1;
              if (overlaps(losses[slot], low, high)) err_stream_lost <= 1'b1;
              for (number_t number = low; number <= high; number++)
                if (!received[slot].exists(number)) err_stream_unreceived <= 1'b1;
              if (!overlaps(runs[slot], low, high)) runs[slot][low] = high;
              total_runs++;
              if (high + 1 > run_next[slot]) run_next[slot] = high + 1;
              settle(slot);
            end
          end
        end
      end

      // lost records
      if (lost_push) loss_sessions.push_back(front_session_reg);
      if (m_rec_valid && m_rec_ready && m_rec_ring == `ATK_RING_GAP && m_rec_data[`ATK_REC_KIND] == `ATK_RK_LOST &&
          loss_sessions.size() != 0) begin
        int slot;
        number_t low;
        number_t high;
        slot = find_slot(loss_sessions.pop_front());
        if (slot >= 0) begin
          low  = distance(slot, m_rec_data[`ATK_REC_SEQ_FIRST]);
          high = distance(slot, m_rec_data[`ATK_REC_SEQ_LAST]);
          if (high < low) begin
            err_lost_shape <= 1'b1;
          end else begin
            number_t key;
            if (overlaps(losses[slot], low, high)) err_lost_once <= 1'b1;
            if (low < lost_next[slot]) err_lost_order <= 1'b1;
            if (overlaps(runs[slot], low, high)) err_lost_streamed <= 1'b1;
            key = low;
            if (received[slot].exists(low) || (received[slot].next(key) == 1 && key <= high)) err_lost_received <= 1'b1;
            if (!overlaps(losses[slot], low, high)) losses[slot][low] = high;
            total_losses++;
            if (high + 1 > lost_next[slot]) lost_next[slot] = high + 1;
            settle(slot);
          end
        end
      end

      // completeness below both frontiers
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid[s] && settled_next[s] < run_next[s] && settled_next[s] < lost_next[s]) err_settled <= 1'b1;
      end

      prev_session_reg = prev_session;
      prev_valid_reg = prev_valid;
    end
    front_session_reg <= old_open ? prev_session : cur_session;
    init_reg <= !rst && init_valid;
    init_full_reg <= init_full;
  end

  // PROPERTIES
  a_stream_once :
  assert property (@(posedge clk) disable iff (rst) !err_stream_once)
  else $error("atk_seq_order_chk: feed %0d streamed a number twice", FEED);

  a_stream_order :
  assert property (@(posedge clk) disable iff (rst) !err_stream_order)
  else $error("atk_seq_order_chk: feed %0d run not above the previous run of its session", FEED);

  a_stream_not_lost :
  assert property (@(posedge clk) disable iff (rst) !err_stream_lost)
  else $error("atk_seq_order_chk: feed %0d streamed a number inside a lost record", FEED);

  a_stream_received :
  assert property (@(posedge clk) disable iff (rst) !err_stream_unreceived)
  else $error("atk_seq_order_chk: feed %0d streamed a number that no line received", FEED);

  a_run_shape :
  assert property (@(posedge clk) disable iff (rst) !err_run_shape)
  else $error("atk_seq_order_chk: feed %0d run past its packet's announced count", FEED);

  a_gap_flag :
  assert property (@(posedge clk) disable iff (rst) !err_gap_flag)
  else $error("atk_seq_order_chk: feed %0d run skips numbers without the gap flag", FEED);

  a_outcome_due :
  assert property (@(posedge clk) disable iff (rst) !err_outcome_due)
  else $error("atk_seq_order_chk: feed %0d outcome for cell %0d with no admitted packet", FEED, err_cell);

  a_lost_once :
  assert property (@(posedge clk) disable iff (rst) !err_lost_once)
  else $error("atk_seq_order_chk: feed %0d number inside two lost records", FEED);

  a_lost_order :
  assert property (@(posedge clk) disable iff (rst) !err_lost_order)
  else $error("atk_seq_order_chk: feed %0d lost record not above the previous one of its session", FEED);

  a_lost_shape :
  assert property (@(posedge clk) disable iff (rst) !err_lost_shape)
  else $error("atk_seq_order_chk: feed %0d lost record ends below its first number", FEED);

  a_lost_not_streamed :
  assert property (@(posedge clk) disable iff (rst) !err_lost_streamed)
  else $error("atk_seq_order_chk: feed %0d lost record holds a streamed number", FEED);

  a_lost_not_received :
  assert property (@(posedge clk) disable iff (rst) !err_lost_received)
  else $error("atk_seq_order_chk: feed %0d lost record holds a received number", FEED);

  a_settled :
  assert property (@(posedge clk) disable iff (rst) !err_settled)
  else $error("atk_seq_order_chk: feed %0d number below both frontiers neither streamed nor lost", FEED);

  a_join_once :
  assert property (@(posedge clk) disable iff (rst) !err_join_once)
  else $error("atk_seq_order_chk: feed %0d number joined twice", FEED);

  a_receive_once :
  assert property (@(posedge clk) disable iff (rst) !err_receive_once)
  else $error("atk_seq_order_chk: feed %0d number received twice", FEED);

  a_receive_not_lost :
  assert property (@(posedge clk) disable iff (rst) !err_receive_lost)
  else $error("atk_seq_order_chk: feed %0d received a number inside a lost record", FEED);

  a_verdict_delay :
  assert property (@(posedge clk) disable iff (rst) m_vd_valid == pipe_valid[LAT-1])
  else $error("atk_seq_order_chk: feed %0d verdict not ATK_SEQ_LAT cycles after its message", FEED);

endmodule

bind atk_sequencer atk_seq_order_chk #(
    .FEED     (FEED),
    .NUM_PORTS(NUM_PORTS),
    .SEQ_W    (SEQ_W)
) u_atk_seq_order_chk (
    .clk         (clk),
    .rst         (rst),
    .s_ev_valid  (s_ev_valid),
    .s_ev_data   (s_ev_data),
    .cfg_feed    (cfg_feed),
    .m_vd_valid  (m_vd_valid),
    .m_vd_data   (m_vd_data),
    .m_po_valid  (m_po_valid),
    .m_po_ready  (m_po_ready),
    .m_po_data   (m_po_data),
    .m_rec_valid (m_rec_valid),
    .m_rec_ready (m_rec_ready),
    .m_rec_ring  (m_rec_ring),
    .m_rec_data  (m_rec_data),
    .init_valid  (init_valid),
    .init_full   (init_full),
    .cur_session (u_session.cur_session_reg),
    .prev_session(u_session.prev_session_reg),
    .prev_valid  (u_session.prev_valid_reg),
    .old_open    (old_open),
    .lost_push   (hole_valid && hole_data[`ATK_SQLH_LOST])
);
