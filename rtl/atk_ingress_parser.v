// Ingress parser of one port: input buffering, header checks, admission and the message walker.
`include "atk_defs.vh"
`include "atk_ingress_desc.vh"

module atk_ingress_parser #(
    parameter integer DATA_W    = 128,
    parameter integer PORT      = 0,
    parameter integer NUM_FEEDS = 32
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           enable,
    input  wire [             DATA_W-1:0] s_axis_tdata,
    input  wire [           DATA_W/8-1:0] s_axis_tkeep,
    input  wire                           s_axis_tvalid,
    output wire                           s_axis_tready,
    input  wire                           s_axis_tlast,
    input  wire [                   63:0] s_axis_tuser,
    input  wire [          `ATK_PT_W-1:0] cfg_port,
    input  wire [       64*`ATK_GT_W-1:0] cfg_group,
    input  wire [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output reg                            m_sof_valid,
    output reg  [                   63:0] m_sof_ts,
    output wire                           m_ev_valid,
    output wire [          `ATK_EV_W-1:0] m_ev_data,
    output wire                           m_adm_valid,
    input  wire                           m_adm_ready,
    output wire [        `ATK_FEED_W-1:0] m_adm_feed,
    output wire [        `ATK_LINE_W-1:0] m_adm_line,
    output wire [                   15:0] m_adm_bytes,
    input  wire                           s_admr_valid,
    input  wire                           s_admr_ok,
    input  wire                           s_admr_quota,
    input  wire [        `ATK_CELL_W-1:0] s_admr_cell,
    output wire                           start_request,
    input  wire                           start_grant,
    output wire                           m_pl_valid,
    input  wire                           m_pl_ready,
    output wire [             DATA_W-1:0] m_pl_data,
    output wire [           DATA_W/8-1:0] m_pl_keep,
    output wire                           m_pl_last,
    output wire                           m_rec_valid,
    output wire [         `ATK_REC_W-1:0] m_rec_data,
    output wire                           m_abandon_valid,
    output wire [        `ATK_CELL_W-1:0] m_abandon_cell,
    output wire [        `ATK_FEED_W-1:0] m_abandon_feed,
    output wire [          NUM_FEEDS-1:0] abandoning,
    // key path
    input  wire                           msg_allow,
    output wire                           msg_issue,
    output wire                           step_valid,
    output wire                           step_first,
    output wire                           step_last,
    output wire [                   15:0] step_msg_ptr,
    output wire [                   15:0] step_len,
    output wire [                   15:0] step_base,
    output wire [           2*DATA_W-1:0] step_window,
    output wire [        `ATK_FEED_W-1:0] step_feed,
    output wire [          `ATK_CP_W-1:0] cnt_port
);

  localparam integer BEAT_DEPTH = 24;
  localparam integer DESC_DEPTH = 8;
  localparam integer PL_DEPTH = 6;
  localparam integer BEAT_CW = $clog2(BEAT_DEPTH + 1);
  localparam integer DESC_CW = $clog2(DESC_DEPTH + 1);
  localparam [BEAT_CW-1:0] BEAT_LIMIT = BEAT_DEPTH[BEAT_CW-1:0];
  localparam [DESC_CW-1:0] DESC_LIMIT = DESC_DEPTH[DESC_CW-1:0];
  localparam integer SLOT_W = $clog2(DESC_DEPTH);
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;

  integer i;

  // INPUT CONTROL
  // tready is registered and counts beats and frames that are buffered or in
  // the header pipeline, so neither the beat FIFO nor the descriptor FIFO can
  // overflow. Every frame gets exactly one descriptor.
  reg tready_reg;
  reg first_reg;
  reg [BEAT_CW-1:0] beats_held_reg;
  reg [DESC_CW-1:0] frames_held_reg;

  wire tready = tready_reg & ~rst;  // the register clears a cycle after rst rises
  wire accept = s_axis_tvalid & tready;
  wire sof_accept = accept & first_reg;
  wire beat_pop;
  wire desc_pop;

  wire [BEAT_CW-1:0] beats_next = beats_held_reg + {{(BEAT_CW - 1) {1'b0}}, accept} -
                                  {{(BEAT_CW - 1) {1'b0}}, beat_pop};
  wire [DESC_CW-1:0] frames_next = frames_held_reg + {{(DESC_CW - 1) {1'b0}}, sof_accept} -
                                   {{(DESC_CW - 1) {1'b0}}, desc_pop};

  always @(posedge clk) begin
    if (rst) begin
      tready_reg      <= 1'b0;
      first_reg       <= 1'b1;
      beats_held_reg  <= {BEAT_CW{1'b0}};
      frames_held_reg <= {DESC_CW{1'b0}};
      m_sof_valid     <= 1'b0;
    end else begin
      beats_held_reg  <= beats_next;
      frames_held_reg <= frames_next;
      tready_reg      <= enable && (beats_next < BEAT_LIMIT) && (frames_next < DESC_LIMIT);
      if (accept) begin
        first_reg <= s_axis_tlast;
      end
      m_sof_valid <= sof_accept;
    end
  end

  always @(posedge clk) begin
    if (sof_accept) begin
      m_sof_ts <= s_axis_tuser;
    end
  end

  assign s_axis_tready = tready;

  // HEADER CHECKS
  wire                 desc_push;
  wire [`ATK_ID_W-1:0] desc_push_data;
  wire                 adm_push;
  wire [         22:0] adm_push_data;
  wire                 cnt_frames;
  wire                 cnt_ignored;
  wire                 cnt_malformed;
  wire                 cnt_group_miss;
  wire                 cnt_misrouted;

  atk_ingress_header #(
      .DATA_W   (DATA_W),
      .PORT     (PORT),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_header (
      .clk           (clk),
      .rst           (rst),
      .beat_valid    (accept),
      .beat_data     (s_axis_tdata),
      .beat_keep     (s_axis_tkeep),
      .beat_last     (s_axis_tlast),
      .beat_sof      (s_axis_tuser[53:0]),
      .cfg_enable    (cfg_port[`ATK_PT_ENABLE]),
      .cfg_group     (cfg_group),
      .cfg_feed      (cfg_feed),
      .desc_valid    (desc_push),
      .desc_data     (desc_push_data),
      .adm_valid     (adm_push),
      .adm_data      (adm_push_data),
      .cnt_frames    (cnt_frames),
      .cnt_ignored   (cnt_ignored),
      .cnt_malformed (cnt_malformed),
      .cnt_group_miss(cnt_group_miss),
      .cnt_misrouted (cnt_misrouted)
  );

  // BUFFERS
  // The beat and payload FIFOs are inside the walker.
  wire                   desc_valid;
  wire [  `ATK_ID_W-1:0] desc_data;
  wire                   admr_valid;
  wire [`ATK_CELL_W+1:0] admr_entry;
  wire                   admr_pop;
  wire [           22:0] adm_entry;

  // verilator lint_off PINCONNECTEMPTY
  // occupancy is tracked by the input control, so the FIFO ready and count
  // outputs are not needed
  atk_fifo #(
      .WIDTH(`ATK_ID_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_push),
      .s_ready(),
      .s_data (desc_push_data),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc_data),
      .count  ()
  );

  // At most one request per buffered descriptor is outstanding, so the
  // request and response FIFOs never fill.
  atk_fifo #(
      .WIDTH(23),
      .DEPTH(DESC_DEPTH)
  ) u_adm_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(adm_push),
      .s_ready(),
      .s_data (adm_push_data),
      .m_valid(m_adm_valid),
      .m_ready(m_adm_ready),
      .m_data (adm_entry),
      .count  ()
  );

  atk_fifo #(
      .WIDTH(`ATK_CELL_W + 2),
      .DEPTH(DESC_DEPTH)
  ) u_admr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_admr_valid),
      .s_ready(),
      .s_data ({s_admr_quota, s_admr_ok, s_admr_cell}),
      .m_valid(admr_valid),
      .m_ready(admr_pop),
      .m_data (admr_entry),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign m_adm_feed  = adm_entry[4:0];
  assign m_adm_line  = adm_entry[6:5];
  assign m_adm_bytes = adm_entry[22:7];

  // FEED ENABLES
  wire [31:0] feed_enable;  // padded to the feed field range

  genvar g;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_feed_enable
      if (g < NUM_FEEDS) begin : g_used
        assign feed_enable[g] = cfg_feed[g*`ATK_FT_W+`ATK_FT_ENABLE];
      end else begin : g_unused
        assign feed_enable[g] = 1'b0;
      end
    end
  endgenerate

  // WAITING PACKETS
  // A copy of the descriptor queue's order holds the feed of every packet or
  // heartbeat waiting for the walker, and whether its feed was disabled since
  // its header was decided.
  reg slot_live_reg[0:DESC_DEPTH-1];
  reg slot_track_reg[0:DESC_DEPTH-1];
  reg slot_cut_reg[0:DESC_DEPTH-1];
  reg [`ATK_FEED_W-1:0] slot_feed_reg[0:DESC_DEPTH-1];
  reg [SLOT_W-1:0] slot_wr_reg;
  reg [SLOT_W-1:0] slot_rd_reg;

  wire push_track = desc_push_data[`ATK_ID_ADMIT] | desc_push_data[`ATK_ID_HEARTBEAT];
  wire [`ATK_FEED_W-1:0] head_feed = slot_feed_reg[slot_rd_reg];
  wire desc_abandon = slot_cut_reg[slot_rd_reg] |
      (slot_track_reg[slot_rd_reg] & ~feed_enable[head_feed]);

  always @(posedge clk) begin
    if (rst) begin
      slot_wr_reg <= {SLOT_W{1'b0}};
      slot_rd_reg <= {SLOT_W{1'b0}};
      for (i = 0; i < DESC_DEPTH; i = i + 1) begin
        slot_live_reg[i] <= 1'b0;
        slot_cut_reg[i]  <= 1'b0;
      end
    end else begin
      for (i = 0; i < DESC_DEPTH; i = i + 1) begin
        if (slot_live_reg[i] && slot_track_reg[i] && !feed_enable[slot_feed_reg[i]]) begin
          slot_cut_reg[i] <= 1'b1;
        end
      end
      if (desc_pop) begin
        slot_live_reg[slot_rd_reg] <= 1'b0;
        slot_rd_reg <= slot_rd_reg + 1'b1;
      end
      if (desc_push) begin
        slot_live_reg[slot_wr_reg] <= 1'b1;
        slot_cut_reg[slot_wr_reg] <= 1'b0;
        slot_wr_reg <= slot_wr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_push) begin
      slot_track_reg[slot_wr_reg] <= push_track;
      slot_feed_reg[slot_wr_reg]  <= desc_push_data[`ATK_ID_FEED];
    end
  end

  // MESSAGE WALKER
  wire              cnt_packets;
  wire              cnt_heartbeats;
  wire              cnt_messages;
  wire              cnt_truncated;
  wire              cnt_refused;
  // verilator lint_off UNUSEDSIGNAL
  // Bits above NUM_FEEDS stay zero.
  wire [      31:0] walker_abandoning;
  // verilator lint_on UNUSEDSIGNAL

  atk_ingress_walker #(
      .DATA_W    (DATA_W),
      .PORT      (PORT),
      .PL_DEPTH  (PL_DEPTH),
      .BEAT_DEPTH(BEAT_DEPTH)
  ) u_walker (
      .clk            (clk),
      .rst            (rst),
      .cfg_byte_time  (cfg_port[`ATK_PT_BYTE_TIME]),
      .feed_enable    (feed_enable),
      .s_beat_valid   (accept),
      .s_beat_data    (s_axis_tdata),
      .s_beat_keep    (s_axis_tkeep),
      .s_beat_last    (s_axis_tlast),
      .beat_pop       (beat_pop),
      .desc_valid     (desc_valid),
      .desc_data      (desc_data),
      .desc_abandon   (desc_abandon),
      .desc_ready     (desc_pop),
      .admr_valid     (admr_valid),
      .admr_ok        (admr_entry[`ATK_CELL_W]),
      .admr_quota     (admr_entry[`ATK_CELL_W+1]),
      .admr_cell      (admr_entry[`ATK_CELL_W-1:0]),
      .admr_ready     (admr_pop),
      .start_request  (start_request),
      .start_grant    (start_grant),
      .msg_allow      (msg_allow),
      .m_ev_valid     (m_ev_valid),
      .m_ev_data      (m_ev_data),
      .msg_issue      (msg_issue),
      .step_valid     (step_valid),
      .step_first     (step_first),
      .step_last      (step_last),
      .step_msg_ptr   (step_msg_ptr),
      .step_len       (step_len),
      .step_base      (step_base),
      .step_window    (step_window),
      .step_feed      (step_feed),
      .m_pl_valid     (m_pl_valid),
      .m_pl_ready     (m_pl_ready),
      .m_pl_data      (m_pl_data),
      .m_pl_keep      (m_pl_keep),
      .m_pl_last      (m_pl_last),
      .m_rec_valid    (m_rec_valid),
      .m_rec_data     (m_rec_data),
      .cnt_packets    (cnt_packets),
      .cnt_heartbeats (cnt_heartbeats),
      .cnt_messages   (cnt_messages),
      .cnt_truncated  (cnt_truncated),
      .cnt_refused    (cnt_refused),
      .m_abandon_valid(m_abandon_valid),
      .m_abandon_cell (m_abandon_cell),
      .m_abandon_feed (m_abandon_feed),
      .abandoning     (walker_abandoning)
  );

  // ABANDONED PACKETS PER FEED
  reg [NUM_FEEDS-1:0] waiting_cut;
  reg [NUM_FEEDS-1:0] abandoning_reg;

  always @* begin
    waiting_cut = {NUM_FEEDS{1'b0}};
    for (i = 0; i < DESC_DEPTH; i = i + 1) begin
      if (slot_live_reg[i] && (slot_cut_reg[i] ||
          (slot_track_reg[i] && !feed_enable[slot_feed_reg[i]]))) begin
        waiting_cut[slot_feed_reg[i][FEED_IW-1:0]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      abandoning_reg <= {NUM_FEEDS{1'b0}};
    end else begin
      abandoning_reg <= waiting_cut | walker_abandoning[NUM_FEEDS-1:0];
    end
  end

  assign abandoning = abandoning_reg;

  // COUNTERS
  // A truncated packet also counts as malformed. Its pulse waits for a cycle
  // in which the header checks do not pulse the same counter.
  reg  [2:0] trunc_owed_reg;
  wire       trunc_malformed = (trunc_owed_reg != 3'd0) & ~cnt_malformed;

  always @(posedge clk) begin
    if (rst) begin
      trunc_owed_reg <= 3'd0;
    end else begin
      trunc_owed_reg <= trunc_owed_reg + {2'd0, cnt_truncated} - {2'd0, trunc_malformed};
    end
  end

  assign cnt_port[`ATK_CP_FRAMES]      = cnt_frames;
  assign cnt_port[`ATK_CP_PACKETS]     = cnt_packets;
  assign cnt_port[`ATK_CP_MESSAGES]    = cnt_messages;
  assign cnt_port[`ATK_CP_HEARTBEATS]  = cnt_heartbeats;
  assign cnt_port[`ATK_CP_IGNORED]     = cnt_ignored;
  assign cnt_port[`ATK_CP_MALFORMED]   = cnt_malformed | trunc_malformed;
  assign cnt_port[`ATK_CP_GROUP_MISS]  = cnt_group_miss;
  assign cnt_port[`ATK_CP_MISROUTED]   = cnt_misrouted;
  assign cnt_port[`ATK_CP_TRUNCATED]   = cnt_truncated;
  assign cnt_port[`ATK_CP_REFUSED]     = cnt_refused;
  assign cnt_port[`ATK_CP_NO_TEMPLATE] = 1'b0;
  assign cnt_port[`ATK_CP_JOINED]      = 1'b0;

endmodule
