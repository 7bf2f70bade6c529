// Message walker of one port: packet events, message steps for the key path and the realigned payload.
`include "atk_defs.vh"
`include "atk_ingress_desc.vh"

module atk_ingress_walker #(
    parameter integer DATA_W     = 128,
    parameter integer PORT       = 0,
    parameter integer PL_DEPTH   = 6,
    parameter integer BEAT_DEPTH = 24
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           23:0] cfg_byte_time,
    input  wire [           31:0] feed_enable,      // ENABLE of every feed
    // accepted beats, into the beat FIFO
    input  wire                   s_beat_valid,
    input  wire [     DATA_W-1:0] s_beat_data,
    input  wire [   DATA_W/8-1:0] s_beat_keep,
    input  wire                   s_beat_last,
    output wire                   beat_pop,
    // descriptors and admission responses, both first-word fall-through
    input  wire                   desc_valid,
    input  wire [  `ATK_ID_W-1:0] desc_data,
    input  wire                   desc_abandon,     // the feed was disabled while it waited
    output wire                   desc_ready,
    input  wire                   admr_valid,
    input  wire                   admr_ok,
    input  wire                   admr_quota,
    input  wire [`ATK_CELL_W-1:0] admr_cell,
    output wire                   admr_ready,
    // one packet start a cycle for the whole block
    output wire                   start_request,
    input  wire                   start_grant,
    // room downstream
    input  wire                   msg_allow,
    // events
    output reg                    m_ev_valid,
    output reg  [  `ATK_EV_W-1:0] m_ev_data,
    output wire                   msg_issue,
    // message steps
    output reg                    step_valid,
    output reg                    step_first,
    output reg                    step_last,
    output reg  [           15:0] step_msg_ptr,
    output reg  [           15:0] step_len,
    output reg  [           15:0] step_base,
    output reg  [   2*DATA_W-1:0] step_window,
    output reg  [`ATK_FEED_W-1:0] step_feed,
    // realigned payload, from the payload FIFO
    output wire                   m_pl_valid,
    input  wire                   m_pl_ready,
    output wire [     DATA_W-1:0] m_pl_data,
    output wire [   DATA_W/8-1:0] m_pl_keep,
    output wire                   m_pl_last,
    // refusal records
    output reg                    m_rec_valid,
    output reg  [ `ATK_REC_W-1:0] m_rec_data,
    output reg                    cnt_packets,
    output reg                    cnt_heartbeats,
    output reg                    cnt_messages,
    output reg                    cnt_truncated,
    output reg                    cnt_refused,
    // abandoned packets
    output reg                    m_abandon_valid,
    output reg  [`ATK_CELL_W-1:0] m_abandon_cell,
    output reg  [`ATK_FEED_W-1:0] m_abandon_feed,
    output wire [           31:0] abandoning
);

  localparam integer BYTES = DATA_W / 8;
  localparam integer BYTE_W = $clog2(BYTES);
  localparam integer WIN_W = BYTE_W + 1;
  localparam integer OFF_W = 18;
  localparam integer PL_CW = $clog2(PL_DEPTH + 1);
  localparam [OFF_W-1:0] BYTES_OFF = BYTES[OFF_W-1:0];
  localparam [OFF_W-1:0] FIRST_HDR_END = 18'd42;  // no payload starts before byte 42

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ADM = 2'd1;
  localparam [1:0] ST_WALK = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  function automatic [BYTE_W:0] keep_bytes;
    input [BYTES-1:0] keep;
    integer k;
    begin
      keep_bytes = {(BYTE_W + 1) {1'b0}};
      for (k = 0; k < BYTES; k = k + 1) begin
        keep_bytes = keep_bytes + {{BYTE_W{1'b0}}, keep[k]};
      end
    end
  endfunction

  function automatic [BYTES-1:0] bytes_keep;
    input [OFF_W-1:0] count;
    integer k;
    begin
      for (k = 0; k < BYTES; k = k + 1) begin
        bytes_keep[k] = (count > k[OFF_W-1:0]);
      end
    end
  endfunction

  wire pl_space;
  wire [PL_CW-1:0] pl_count;

  // PACKET CONTEXT
  reg [1:0] state_reg;
  reg [4:0] feed_reg;
  reg [1:0] line_reg;
  reg [6:0] pl_start_reg;
  reg [OFF_W-1:0] pl_end_reg;
  reg [15:0] count_reg;
  reg [63:0] seq_reg;
  reg [79:0] session_reg;
  reg [53:0] sof_reg;
  reg admitted_reg;
  reg [`ATK_CELL_W-1:0] cell_reg;
  reg cut_reg;  // the feed was disabled while the packet was open

  // BEAT FIFO
  // The FIFO sits inside the walker so that the pop decision, which reads the
  // head, runs between registers of this block.
  wire              beat_valid;
  wire [DATA_W-1:0] beat_data;
  wire [ BYTES-1:0] beat_keep;
  wire              beat_last;
  wire              beat_ready;

  // verilator lint_off PINCONNECTEMPTY
  // the parser counts the beats held, so s_ready and count are not needed
  atk_fifo #(
      .WIDTH(DATA_W + BYTES + 1),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_beat_valid),
      .s_ready(),
      .s_data ({s_beat_last, s_beat_keep, s_beat_data}),
      .m_valid(beat_valid),
      .m_ready(beat_ready),
      .m_data ({beat_last, beat_keep, beat_data}),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign beat_pop = beat_ready;

  // BEAT WINDOW
  // The walker looks at the current beat and the FIFO head behind it, so a
  // message that ends in the next beat still takes one cycle. The last byte
  // of the beat before is kept for a length field split across beats.
  reg cur_valid_reg;
  reg [DATA_W-1:0] cur_data_reg;
  reg [BYTE_W:0] cur_bytes_reg;  // bytes of the beat, from keep on the last beat
  reg cur_last_reg;
  reg [OFF_W-1:0] beat_base_reg;  // frame offset of the current beat
  reg [7:0] prev_byte_reg;
  wire pop;

  wire next_usable = cur_valid_reg & ~cur_last_reg & beat_valid;
  wire [BYTE_W:0] next_bytes = beat_last ? keep_bytes(beat_keep) : BYTES[BYTE_W:0];
  wire [OFF_W-1:0] cur_end = beat_base_reg + {{(OFF_W - BYTE_W - 1) {1'b0}}, cur_bytes_reg};
  wire [     OFF_W-1:0] avail_end = next_usable ?
                                    beat_base_reg + BYTES_OFF + {{(OFF_W - BYTE_W - 1) {1'b0}}, next_bytes} :
                                    cur_end;
  wire frame_ends = cur_last_reg | (next_usable & beat_last);
  wire [2*DATA_W-1:0] window = {beat_data, cur_data_reg};

  assign beat_ready = beat_valid & (~cur_valid_reg | pop);

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
    end else if (!cur_valid_reg || pop) begin
      cur_valid_reg <= beat_valid;
    end
  end

  always @(posedge clk) begin
    if (!cur_valid_reg || pop) begin
      cur_data_reg  <= beat_data;
      cur_bytes_reg <= next_bytes;
      cur_last_reg  <= beat_last;
    end
    if (pop) begin
      prev_byte_reg <= cur_data_reg[DATA_W-8+:8];
    end
  end

  // WALK STATE
  reg [OFF_W-1:0] msg_ptr_reg;
  reg [15:0] index_reg;
  reg [15:0] len_reg;
  reg len_known_reg;

  // padded to a power of two bytes so every index is inside
  wire [4*DATA_W-1:0] len_window = {
    {(2 * DATA_W - 8) {1'b0}}, beat_data, cur_data_reg, prev_byte_reg
  };
  wire [WIN_W:0] len_index = msg_ptr_reg[WIN_W:0] - beat_base_reg[WIN_W:0] + 1'b1;
  wire [WIN_W:0] len_index_low = len_index + 1'b1;
  wire [15:0] len_field = {len_window[len_index*8+:8], len_window[len_index_low*8+:8]};
  wire [15:0] len_now = len_known_reg ? len_reg : len_field;
  wire [OFF_W-1:0] len_end = msg_ptr_reg + 18'd2;
  wire len_ready = len_known_reg | (len_end <= avail_end);
  wire [OFF_W-1:0] msg_end = len_end + {2'd0, len_now};
  wire done_count = (index_reg == count_reg);

  // A packet cut off before its first message ends at once and releases none.
  // One that has released messages goes on to its end as before.
  wire act_cut = (state_reg == ST_WALK) && cut_reg && (index_reg == 16'd0);

  // WALK DECISION
  reg act_end;
  reg act_trunc;
  reg act_msg;
  reg act_step;
  reg act_pop;

  always @* begin
    act_end   = 1'b0;
    act_trunc = 1'b0;
    act_msg   = 1'b0;
    act_step  = 1'b0;
    act_pop   = 1'b0;
    if (state_reg == ST_WALK) begin
      if (act_cut) begin
        act_end   = 1'b1;
        act_trunc = 1'b1;
      end else if (done_count) begin
        act_end   = 1'b1;
        act_trunc = (msg_ptr_reg != pl_end_reg);
      end else if (len_end > pl_end_reg) begin
        act_end   = 1'b1;
        act_trunc = 1'b1;
      end else if (cur_valid_reg && pl_space) begin
        if (!len_ready) begin
          if (frame_ends) begin
            act_end   = 1'b1;
            act_trunc = 1'b1;
          end else begin
            act_pop = 1'b1;
          end
        end else if (msg_end > pl_end_reg) begin
          act_end   = 1'b1;
          act_trunc = 1'b1;
        end else if (msg_end <= avail_end) begin
          if (msg_allow) begin
            act_msg  = 1'b1;
            act_step = 1'b1;
            act_pop  = (msg_end + 18'd1 >= cur_end) && !cur_last_reg;
          end
        end else if (frame_ends) begin
          act_end   = 1'b1;
          act_trunc = 1'b1;
        end else if (next_usable) begin
          act_step = 1'b1;
          act_pop  = 1'b1;
        end
      end
    end
  end

  // PACKET CONTROL
  // A heartbeat and the response of an admitted or refused packet wait for the
  // start grant, which every port shares, so that no two PKT, heartbeat or
  // REFUSED events of the block meet in one cycle.
  wire desc_admit = desc_data[`ATK_ID_ADMIT];
  wire desc_heartbeat = desc_data[`ATK_ID_HEARTBEAT];
  wire heartbeat_wait = (state_reg == ST_IDLE) && desc_valid && desc_heartbeat;
  wire adm_wait = (state_reg == ST_ADM) && admr_valid;
  assign start_request = heartbeat_wait | adm_wait;

  wire idle_load = (state_reg == ST_IDLE) && desc_valid && (!desc_heartbeat || start_grant);
  wire adm_take = adm_wait & start_grant;
  wire pkt_emit = adm_take & admr_ok;
  wire refuse = adm_take & ~admr_ok;
  wire heartbeat_emit = idle_load & desc_heartbeat;

  // Header beats ahead of the payload can leave before the packet is decided.
  wire early_limit_ok = (state_reg == ST_IDLE) ? (cur_end <= FIRST_HDR_END) :
                        (cur_end <= {11'd0, pl_start_reg});
  wire early_pop = ((state_reg == ST_IDLE) || (state_reg == ST_ADM)) && cur_valid_reg &&
                   !cur_last_reg && pl_space && early_limit_ok;
  wire drain_pop = (state_reg == ST_DRAIN) && cur_valid_reg && pl_space;
  assign pop = early_pop | drain_pop | act_pop;

  assign desc_ready = idle_load;
  assign admr_ready = adm_take;
  assign msg_issue = act_msg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      admitted_reg  <= 1'b0;
      beat_base_reg <= {OFF_W{1'b0}};
      msg_ptr_reg   <= {OFF_W{1'b0}};
      index_reg     <= 16'd0;
      len_known_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (idle_load) begin
            state_reg <= desc_admit ? ST_ADM : ST_DRAIN;
            msg_ptr_reg <= {11'd0, desc_data[`ATK_ID_PL_START]} + 18'd20;
            index_reg <= 16'd0;
            len_known_reg <= 1'b0;
          end
        end
        ST_ADM: begin
          if (adm_take) begin
            state_reg    <= admr_ok ? ST_WALK : ST_DRAIN;
            admitted_reg <= admr_ok;
          end
        end
        ST_WALK: begin
          if (act_end) begin
            state_reg <= ST_DRAIN;
          end
          if (act_msg) begin
            msg_ptr_reg   <= msg_end;
            index_reg     <= index_reg + 16'd1;
            len_known_reg <= 1'b0;
          end else if (act_step) begin
            len_known_reg <= 1'b1;
          end
        end
        default: begin
          if (drain_pop && cur_last_reg) begin
            state_reg    <= ST_IDLE;
            admitted_reg <= 1'b0;
          end
        end
      endcase
      if (pop) begin
        beat_base_reg <= cur_last_reg ? {OFF_W{1'b0}} : beat_base_reg + BYTES_OFF;
      end
    end
  end

  // CUT OFF
  wire feed_off = ~feed_enable[feed_reg];
  wire packet_open = (state_reg == ST_ADM) || (state_reg == ST_WALK);

  always @(posedge clk) begin
    if (rst) begin
      cut_reg <= 1'b0;
    end else if (idle_load) begin
      cut_reg <= desc_abandon;
    end else if (packet_open && feed_off) begin
      cut_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (adm_take) begin
      cell_reg <= admr_cell;
    end
  end

  always @(posedge clk) begin
    if (idle_load) begin
      feed_reg     <= desc_data[`ATK_ID_FEED];
      line_reg     <= desc_data[`ATK_ID_LINE];
      pl_start_reg <= desc_data[`ATK_ID_PL_START];
      pl_end_reg   <= {2'd0, desc_data[`ATK_ID_PL_END]};
      count_reg    <= desc_data[`ATK_ID_COUNT];
      seq_reg      <= desc_data[`ATK_ID_SEQ];
      session_reg  <= desc_data[`ATK_ID_SESSION];
      sof_reg      <= desc_data[`ATK_ID_SOF];
    end
    if (act_step && !len_known_reg) begin
      len_reg <= len_field;
    end
  end

  // MESSAGE STEPS
  always @(posedge clk) begin
    if (rst) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= act_step;
    end
  end

  always @(posedge clk) begin
    step_first   <= ~len_known_reg;
    step_last    <= act_msg;
    step_msg_ptr <= msg_ptr_reg[15:0];
    step_len     <= len_now;
    step_base    <= beat_base_reg[15:0];
    step_window  <= window;
    step_feed    <= feed_reg;
  end

  // REALIGNER
  // Payload beat k is the upper part of raw beat j and the lower part of raw
  // beat j + 1, so a beat is held until the next one arrives or the frame ends.
  reg pending_reg;
  reg [DATA_W-1:0] held_reg;
  reg pl_push;
  reg [DATA_W-1:0] pl_data;
  reg [BYTES-1:0] pl_keep;
  reg pl_last;
  reg flush_reg;
  reg [DATA_W-1:0] flush_data_reg;
  reg [OFF_W-1:0] flush_bytes_reg;

  wire [BYTE_W-1:0] shift = pl_start_reg[BYTE_W-1:0];
  wire cut_short = cur_last_reg && (cur_end < pl_end_reg);
  wire [OFF_W-1:0] region_end = cut_short ? cur_end : pl_end_reg;

  // Bytes from the output beat's start (beat base - BYTES + shift) to the
  // region end. The base cancels on the short side, and both differences form
  // beside the compare rather than after it.
  wire [OFF_W-1:0] out_lead = BYTES_OFF - {{(OFF_W - BYTE_W) {1'b0}}, shift};
  wire [OFF_W-1:0] left_frame = {{(OFF_W - BYTE_W - 1) {1'b0}}, cur_bytes_reg} + out_lead;
  wire [OFF_W-1:0] left_payload = pl_end_reg - beat_base_reg + out_lead;
  wire [OFF_W-1:0] out_left = cut_short ? left_frame : left_payload;
  wire out_last = (out_left <= BYTES_OFF);
  // verilator lint_off UNUSEDSIGNAL
  // the upper half of the shifted pair is the next beat's share
  wire [2*DATA_W-1:0] joined_wide = {cur_data_reg, held_reg} >> (shift * 8);
  // verilator lint_on UNUSEDSIGNAL
  wire [DATA_W-1:0] joined = joined_wide[DATA_W-1:0];
  wire [DATA_W-1:0] tail_data = cur_data_reg >> (shift * 8);
  wire [OFF_W-1:0] tail_start = beat_base_reg + {{(OFF_W - BYTE_W) {1'b0}}, shift};
  wire               start_beat = ({11'd0, pl_start_reg} >= beat_base_reg) &&
                                  ({11'd0, pl_start_reg} < beat_base_reg + BYTES_OFF);
  wire realign = pop & admitted_reg;

  // A popped beat can push two payload beats, one a cycle later and a flush
  // one cycle after that, so room is counted with the pushes in flight.
  wire [4:0] pl_booked = {{(5 - PL_CW) {1'b0}}, pl_count} + {4'd0, pl_push} + {4'd0, flush_reg};
  assign pl_space = (pl_booked + 5'd2 <= PL_DEPTH[4:0]);

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
      flush_reg   <= 1'b0;
      pl_push     <= 1'b0;
    end else begin
      pl_push   <= 1'b0;
      flush_reg <= 1'b0;
      if (flush_reg) begin
        pl_push <= 1'b1;
      end
      if (realign) begin
        if (pending_reg) begin
          pl_push     <= 1'b1;
          pending_reg <= !out_last && !cur_last_reg;
          flush_reg   <= !out_last && cur_last_reg;
        end else if (start_beat) begin
          pending_reg <= !cur_last_reg;
          flush_reg   <= cur_last_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (flush_reg) begin
      pl_data <= flush_data_reg;
      pl_keep <= bytes_keep(flush_bytes_reg);
      pl_last <= 1'b1;
    end else begin
      pl_data <= joined;
      pl_keep <= bytes_keep(out_left);
      pl_last <= out_last;
    end
    if (realign) begin
      held_reg        <= cur_data_reg;
      flush_data_reg  <= tail_data;
      flush_bytes_reg <= region_end - tail_start;
    end
  end

  // PAYLOAD FIFO
  // Kept beside the realigner because its count gates every beat pop.
  // verilator lint_off PINCONNECTEMPTY
  // the walker checks the count before every pop, so s_ready is not needed
  atk_fifo #(
      .WIDTH(DATA_W + BYTES + 1),
      .DEPTH(PL_DEPTH)
  ) u_pl_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pl_push),
      .s_ready(),
      .s_data ({pl_last, pl_keep, pl_data}),
      .m_valid(m_pl_valid),
      .m_ready(m_pl_ready),
      .m_data ({m_pl_last, m_pl_keep, m_pl_data}),
      .count  (pl_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // EVENT PIPELINE
  // The message time is sof + offset * byte_time. The 16 x 24 product is split
  // in two 16 x 12 halves, then summed with the low 40 bits of sof, and the
  // carry goes into the upper bits in the last stage.
  reg  [`ATK_EV_W-1:0] ev_now;
  reg                  ev_now_valid;
  wire [         15:0] time_offset = act_msg ? msg_ptr_reg[15:0] : 16'd0;

  always @* begin
    ev_now       = {`ATK_EV_W{1'b0}};
    ev_now_valid = 1'b0;
    if (heartbeat_emit) begin
      ev_now_valid              = 1'b1;
      ev_now[`ATK_EV_KIND]      = `ATK_EV_PKT;
      ev_now[`ATK_EV_FEED]      = desc_data[`ATK_ID_FEED];
      ev_now[`ATK_EV_LINE]      = desc_data[`ATK_ID_LINE];
      ev_now[`ATK_EV_HEARTBEAT] = 1'b1;
      ev_now[`ATK_EV_SEQ]       = desc_data[`ATK_ID_SEQ];
      ev_now[`ATK_EV_SESSION]   = desc_data[`ATK_ID_SESSION];
    end else if (pkt_emit) begin
      ev_now_valid            = 1'b1;
      ev_now[`ATK_EV_KIND]    = `ATK_EV_PKT;
      ev_now[`ATK_EV_FEED]    = feed_reg;
      ev_now[`ATK_EV_LINE]    = line_reg;
      ev_now[`ATK_EV_CELL]    = admr_cell;
      ev_now[`ATK_EV_COUNT]   = count_reg;
      ev_now[`ATK_EV_SEQ]     = seq_reg;
      ev_now[`ATK_EV_SESSION] = session_reg;
    end else if (refuse && admr_quota) begin
      ev_now_valid            = 1'b1;
      ev_now[`ATK_EV_KIND]    = `ATK_EV_REFUSED;
      ev_now[`ATK_EV_FEED]    = feed_reg;
      ev_now[`ATK_EV_LINE]    = line_reg;
      ev_now[`ATK_EV_COUNT]   = count_reg;
      ev_now[`ATK_EV_SEQ]     = seq_reg;
      ev_now[`ATK_EV_SESSION] = session_reg;
    end else if (act_msg) begin
      ev_now_valid          = 1'b1;
      ev_now[`ATK_EV_KIND]  = `ATK_EV_MSG;
      ev_now[`ATK_EV_FEED]  = feed_reg;
      ev_now[`ATK_EV_LINE]  = line_reg;
      ev_now[`ATK_EV_INDEX] = index_reg;
    end else if (act_end) begin
      ev_now_valid          = 1'b1;
      ev_now[`ATK_EV_KIND]  = `ATK_EV_END;
      ev_now[`ATK_EV_FEED]  = feed_reg;
      ev_now[`ATK_EV_LINE]  = line_reg;
      ev_now[`ATK_EV_TRUNC] = act_trunc;
      ev_now[`ATK_EV_INDEX] = index_reg;
    end
  end

  // the heartbeat takes its time from the descriptor being loaded
  wire [53:0] ev_sof = heartbeat_emit ? desc_data[`ATK_ID_SOF] : sof_reg;
  wire ev_timed = heartbeat_emit | adm_take | act_msg;

  wire ev_cut = heartbeat_emit ? desc_abandon : cut_reg;

  reg t1_valid_reg;
  reg t1_cut_reg;
  reg t2_cut_reg;
  reg ev_cut_reg;
  reg [`ATK_EV_W-1:0] t1_data_reg;
  reg t1_timed_reg;
  reg [53:0] t1_sof_reg;
  reg [27:0] t1_product_hi_reg;
  reg [27:0] t1_product_lo_reg;

  reg t2_valid_reg;
  reg [`ATK_EV_W-1:0] t2_data_reg;
  reg t2_timed_reg;
  reg [13:0] t2_sof_hi_reg;
  reg [41:14] t2_sum_reg;

  // verilator lint_off UNUSEDSIGNAL
  // bits below the tq resolution only feed the carries
  wire [         41:0] t1_sum = {2'd0, t1_sof_reg[39:0]} + {14'd0, t1_product_lo_reg} +
                                {2'd0, t1_product_hi_reg, 12'd0};
  // verilator lint_on UNUSEDSIGNAL
  wire [13:0] t2_tq_hi = t2_sof_hi_reg + {12'd0, t2_sum_reg[41:40]};

  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
      m_ev_valid   <= 1'b0;
    end else begin
      t1_valid_reg <= ev_now_valid;
      t2_valid_reg <= t1_valid_reg;
      m_ev_valid   <= t2_valid_reg;
    end
  end

  always @(posedge clk) begin
    t1_cut_reg <= ev_cut;
    t2_cut_reg <= t1_cut_reg;
    ev_cut_reg <= t2_cut_reg;
  end

  always @(posedge clk) begin
    t1_data_reg       <= ev_now;
    t1_timed_reg      <= ev_timed;
    t1_sof_reg        <= ev_sof;
    t1_product_hi_reg <= time_offset * cfg_byte_time[23:12];
    t1_product_lo_reg <= time_offset * cfg_byte_time[11:0];

    t2_data_reg       <= t1_data_reg;
    t2_timed_reg      <= t1_timed_reg;
    t2_sof_hi_reg     <= t1_sof_reg[53:40];
    t2_sum_reg        <= t1_sum[41:14];

    m_ev_data         <= t2_data_reg;
    if (t2_timed_reg) begin
      m_ev_data[`ATK_EV_TQ] <= {t2_tq_hi, t2_sum_reg[39:14]};
    end
  end

  // REFUSAL RECORDS AND COUNTERS
  always @(posedge clk) begin
    if (rst) begin
      m_rec_valid    <= 1'b0;
      cnt_packets    <= 1'b0;
      cnt_heartbeats <= 1'b0;
      cnt_messages   <= 1'b0;
      cnt_truncated  <= 1'b0;
      cnt_refused    <= 1'b0;
    end else begin
      m_rec_valid    <= refuse;
      cnt_packets    <= adm_take;
      cnt_heartbeats <= heartbeat_emit;
      cnt_messages   <= act_msg;
      cnt_truncated  <= act_end & act_trunc & ~act_cut;
      cnt_refused    <= refuse;
    end
  end

  // ABANDONED PACKETS
  // The mark leaves two cycles before the END reaches a sequencer, so the
  // buffer has it before any outcome. Events of cut packets still in the
  // pipeline keep the feed marked until the sequencers have taken them.
  always @(posedge clk) begin
    if (rst) begin
      m_abandon_valid <= 1'b0;
    end else begin
      m_abandon_valid <= act_end & act_cut;
    end
  end

  always @(posedge clk) begin
    m_abandon_cell <= cell_reg;
    m_abandon_feed <= feed_reg;
  end

  reg [31:0] abandoning_any;
  integer f;

  // The open packet's bit reads its own ENABLE after the feed decode, so that
  // feed_enable reaches abandoning without passing the 32-way feed select.
  always @* begin
    abandoning_any = 32'd0;
    for (f = 0; f < 32; f = f + 1) begin
      if (packet_open && (feed_reg == f[4:0]) && (cut_reg || !feed_enable[f])) begin
        abandoning_any[f] = 1'b1;
      end
    end
    if (t1_valid_reg && t1_cut_reg) abandoning_any[t1_data_reg[`ATK_EV_FEED]] = 1'b1;
    if (t2_valid_reg && t2_cut_reg) abandoning_any[t2_data_reg[`ATK_EV_FEED]] = 1'b1;
    if (m_ev_valid && ev_cut_reg) abandoning_any[m_ev_data[`ATK_EV_FEED]] = 1'b1;
  end

  assign abandoning = abandoning_any;

  always @(posedge clk) begin
    m_rec_data                       <= {`ATK_REC_W{1'b0}};
    m_rec_data[`ATK_REC_KIND]        <= `ATK_RK_REFUSED;
    m_rec_data[`ATK_RF_REFUSE_QUOTA] <= admr_quota;
    m_rec_data[`ATK_REC_FEED]        <= {3'd0, feed_reg};
    m_rec_data[`ATK_REC_FEED2]       <= {6'd0, line_reg};
    m_rec_data[`ATK_REC_PORT]        <= PORT[7:0];
    m_rec_data[`ATK_REC_SEQ_FIRST]   <= seq_reg;
    m_rec_data[143:128]              <= count_reg;
    m_rec_data[`ATK_REC_TQ_EVENT]    <= sof_reg[53:14];
  end

endmodule
