// Verdict delay line of one port: joins each message's hash with its sequencer verdict.
`include "atk_defs.vh"

module atk_verdict_delay #(
    parameter integer NUM_FEEDS   = 32,
    parameter integer KEY_LAT     = 4,   // MSG event to hash result, at most ATK_SEQ_LAT
    parameter integer QUEUE_DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     ev_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only MSG kind, feed, line and time are kept
    input  wire [    `ATK_EV_W-1:0] ev_data,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                     hash_valid,
    input  wire                     hash_ok,
    input  wire [    `ATK_FP_W-1:0] hash_fp,
    input  wire [  `ATK_BANK_W-1:0] hash_bank,
    input  wire [`ATK_BUCKET_W-1:0] hash_bucket0,
    input  wire [`ATK_BUCKET_W-1:0] hash_bucket1,
    input  wire [`ATK_DOMAIN_W-1:0] hash_domain,
    input  wire [  `ATK_SLOT_W-1:0] hash_slot,
    input  wire [  NUM_FEEDS*3-1:0] s_vd_valid,
    input  wire [NUM_FEEDS*3*2-1:0] s_vd_data,
    input  wire                     msg_issue,
    output wire                     msg_allow,
    output wire                     m_jop_valid,
    input  wire                     m_jop_ready,
    output wire [   `ATK_JOP_W-1:0] m_jop_data,
    output reg                      cnt_joined
);

  localparam integer SEQ_LAT = `ATK_SEQ_LAT;
  localparam integer HASH_HOLD = SEQ_LAT - KEY_LAT;
  localparam integer MSG_W = 1 + `ATK_FEED_W + `ATK_LINE_W + `ATK_TQ_W;
  localparam integer KEY_W = 1 + 1 + `ATK_FP_W + `ATK_BANK_W + 2 * `ATK_BUCKET_W +
                             `ATK_DOMAIN_W + `ATK_SLOT_W;
  localparam integer CW = $clog2(QUEUE_DEPTH + 1);
  localparam [CW-1:0] QUEUE_LIMIT = QUEUE_DEPTH[CW-1:0];

  genvar stage;

  // MESSAGE DELAY
  wire ev_msg = ev_valid & (ev_data[`ATK_EV_KIND] == `ATK_EV_MSG);
  wire [MSG_W-1:0] msg_in = {
    ev_msg, ev_data[`ATK_EV_FEED], ev_data[`ATK_EV_LINE], ev_data[`ATK_EV_TQ]
  };
  wire [(SEQ_LAT+1)*MSG_W-1:0] msg_chain;

  assign msg_chain[0+:MSG_W] = msg_in;

  generate
    for (stage = 0; stage < SEQ_LAT; stage = stage + 1) begin : g_msg
      reg             valid_reg;
      reg [MSG_W-2:0] data_reg;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= msg_chain[stage*MSG_W+MSG_W-1];
        end
      end

      always @(posedge clk) begin
        data_reg <= msg_chain[stage*MSG_W+:MSG_W-1];
      end

      assign msg_chain[(stage+1)*MSG_W+:MSG_W] = {valid_reg, data_reg};
    end
  endgenerate

  // HASH DELAY
  wire [KEY_W-1:0] key_in = {
    hash_valid, hash_ok, hash_fp, hash_bank, hash_bucket1, hash_bucket0, hash_domain, hash_slot
  };
  wire [(HASH_HOLD+1)*KEY_W-1:0] key_chain;

  assign key_chain[0+:KEY_W] = key_in;

  generate
    for (stage = 0; stage < HASH_HOLD; stage = stage + 1) begin : g_key
      reg             valid_reg;
      reg [KEY_W-2:0] data_reg;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= key_chain[stage*KEY_W+KEY_W-1];
        end
      end

      always @(posedge clk) begin
        data_reg <= key_chain[stage*KEY_W+:KEY_W-1];
      end

      assign key_chain[(stage+1)*KEY_W+:KEY_W] = {valid_reg, data_reg};
    end
  endgenerate

  // VERDICT PICK-UP
  wire [MSG_W-1:0] msg_out = msg_chain[SEQ_LAT*MSG_W+:MSG_W];
  wire [KEY_W-1:0] key_out = key_chain[HASH_HOLD*KEY_W+:KEY_W];
  wire msg_due = msg_out[MSG_W-1];
  wire [`ATK_FEED_W-1:0] msg_feed = msg_out[`ATK_LINE_W+`ATK_TQ_W+:`ATK_FEED_W];
  wire [`ATK_LINE_W-1:0] msg_line = msg_out[`ATK_TQ_W+:`ATK_LINE_W];
  wire [`ATK_TQ_W-1:0] msg_tq = msg_out[0+:`ATK_TQ_W];
  // verilator lint_off UNUSEDSIGNAL
  // the hash strobe only matters to the alignment checker
  wire key_strobe = key_out[KEY_W-1];
  // verilator lint_on UNUSEDSIGNAL
  wire key_ok = key_out[KEY_W-2];

  // verdict vectors padded to 128 lines so every index is inside
  wire [127:0] vd_valid_all = {{(128 - NUM_FEEDS * 3) {1'b0}}, s_vd_valid};
  wire [255:0] vd_data_all = {{(256 - NUM_FEEDS * 6) {1'b0}}, s_vd_data};
  wire [6:0] verdict_index = {2'd0, msg_feed} * 7'd3 + {5'd0, msg_line};
  wire verdict_valid = vd_valid_all[verdict_index];
  wire [1:0] verdict = vd_data_all[verdict_index*2+:2];
  wire live_line = (msg_line == `ATK_LINE_A) | (msg_line == `ATK_LINE_B);
  // a held message is a first copy too and is joined at its arrival
  wire first_copy = (verdict == `ATK_VD_DELIVER) | (verdict == `ATK_VD_HELD);
  wire join_push = msg_due & verdict_valid & first_copy & live_line & key_ok;
  wire release_slot = msg_due & ~join_push;

  wire [`ATK_JOP_W-1:0] jop;
  assign jop[`ATK_JOP_FP]     = key_out[`ATK_FP_W+`ATK_BANK_W+2*`ATK_BUCKET_W+`ATK_DOMAIN_W+`ATK_SLOT_W-1 -: `ATK_FP_W];
  assign jop[`ATK_JOP_BANK]   = key_out[`ATK_BANK_W+2*`ATK_BUCKET_W+`ATK_DOMAIN_W+`ATK_SLOT_W-1 -: `ATK_BANK_W];
  assign jop[`ATK_JOP_BKT1] = key_out[2*`ATK_BUCKET_W+`ATK_DOMAIN_W+`ATK_SLOT_W-1-:`ATK_BUCKET_W];
  assign jop[`ATK_JOP_BKT0] = key_out[`ATK_BUCKET_W+`ATK_DOMAIN_W+`ATK_SLOT_W-1-:`ATK_BUCKET_W];
  assign jop[`ATK_JOP_DOMAIN] = key_out[`ATK_DOMAIN_W+`ATK_SLOT_W-1-:`ATK_DOMAIN_W];
  assign jop[`ATK_JOP_SLOT] = key_out[`ATK_SLOT_W-1:0];
  assign jop[`ATK_JOP_TQ] = msg_tq;
  assign jop[`ATK_JOP_FEED] = msg_feed;
  assign jop[`ATK_JOP_REPLAY] = 1'b0;

  // JOIN QUEUE
  // A message is admitted by the walker only while the queue has a slot for
  // it, so a crossbar stall holds messages back instead of losing them.
  reg  [CW-1:0] pending_reg;
  wire          queue_pop = m_jop_valid & m_jop_ready;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {CW{1'b0}};
      cnt_joined  <= 1'b0;
    end else begin
      pending_reg <= pending_reg + {{(CW - 1) {1'b0}}, msg_issue} -
                     {{(CW - 1) {1'b0}}, release_slot} - {{(CW - 1) {1'b0}}, queue_pop};
      cnt_joined <= join_push;
    end
  end

  assign msg_allow = (pending_reg < QUEUE_LIMIT);

  // verilator lint_off PINCONNECTEMPTY
  // room is guaranteed by the pending count
  atk_fifo #(
      .WIDTH(`ATK_JOP_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(join_push),
      .s_ready(),
      .s_data (jop),
      .m_valid(m_jop_valid),
      .m_ready(m_jop_ready),
      .m_data (m_jop_data),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
