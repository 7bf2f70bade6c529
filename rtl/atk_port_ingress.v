// Ingress group of one port: parser, key extractor, hasher and verdict delay line.
`include "atk_defs.vh"

module atk_port_ingress #(
    parameter integer DATA_W        = 128,
    parameter integer PORT          = 0,
    parameter integer NUM_FEEDS     = 32,
    parameter integer NUM_BANKS     = 8,
    parameter integer NUM_BUCKETS   = 2048,
    parameter integer NUM_DOMAINS   = 64,
    parameter integer NUM_TEMPLATES = 64
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               enable,
    input  wire [                 DATA_W-1:0] s_axis_tdata,
    input  wire [               DATA_W/8-1:0] s_axis_tkeep,
    input  wire                               s_axis_tvalid,
    output wire                               s_axis_tready,
    input  wire                               s_axis_tlast,
    input  wire [                       63:0] s_axis_tuser,
    input  wire [              `ATK_PT_W-1:0] cfg_port,
    input  wire [           64*`ATK_GT_W-1:0] cfg_group,
    input  wire [    NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    input  wire [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template,
    input  wire [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    // verilator lint_off UNUSEDSIGNAL
    // the live path carries packet and message times, not block time
    input  wire [                       63:0] now_ts,
    // verilator lint_on UNUSEDSIGNAL
    output wire                               m_sof_valid,
    output wire [                       63:0] m_sof_ts,
    output wire                               m_ev_valid,
    output wire [              `ATK_EV_W-1:0] m_ev_data,
    input  wire [            NUM_FEEDS*3-1:0] s_vd_valid,
    input  wire [          NUM_FEEDS*3*2-1:0] s_vd_data,
    output wire                               m_adm_valid,
    input  wire                               m_adm_ready,
    output wire [                        4:0] m_adm_feed,
    output wire [                        1:0] m_adm_line,
    output wire [                       15:0] m_adm_bytes,
    input  wire                               s_admr_valid,
    input  wire                               s_admr_ok,
    input  wire                               s_admr_quota,
    input  wire [                        9:0] s_admr_cell,
    output wire                               start_request,
    input  wire                               start_grant,
    output wire                               m_pl_valid,
    input  wire                               m_pl_ready,
    output wire [                 DATA_W-1:0] m_pl_data,
    output wire [               DATA_W/8-1:0] m_pl_keep,
    output wire                               m_pl_last,
    output wire                               m_jop_valid,
    input  wire                               m_jop_ready,
    output wire [             `ATK_JOP_W-1:0] m_jop_data,
    output wire                               m_rec_valid,
    output wire [                      255:0] m_rec_data,
    output wire                               m_abandon_valid,
    output wire [            `ATK_CELL_W-1:0] m_abandon_cell,
    output wire [            `ATK_FEED_W-1:0] m_abandon_feed,
    output wire [              NUM_FEEDS-1:0] abandoning,
    output wire [              `ATK_CP_W-1:0] cnt_port
);

  // The MSG event leaves the parser three cycles after the walker step and
  // the hash four cycles after that, which is when the verdict arrives.
  localparam integer KEY_LAT = 4;

  // PARSER
  wire                   msg_allow;
  wire                   msg_issue;
  wire                   step_valid;
  wire                   step_first;
  wire                   step_last;
  wire [           15:0] step_msg_ptr;
  wire [           15:0] step_len;
  wire [           15:0] step_base;
  wire [   2*DATA_W-1:0] step_window;
  wire [`ATK_FEED_W-1:0] step_feed;
  wire [  `ATK_CP_W-1:0] parser_cnt;

  atk_ingress_parser #(
      .DATA_W   (DATA_W),
      .PORT     (PORT),
      .NUM_FEEDS(NUM_FEEDS)
  ) u_parser (
      .clk            (clk),
      .rst            (rst),
      .enable         (enable),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .cfg_port       (cfg_port),
      .cfg_group      (cfg_group),
      .cfg_feed       (cfg_feed),
      .m_sof_valid    (m_sof_valid),
      .m_sof_ts       (m_sof_ts),
      .m_ev_valid     (m_ev_valid),
      .m_ev_data      (m_ev_data),
      .m_adm_valid    (m_adm_valid),
      .m_adm_ready    (m_adm_ready),
      .m_adm_feed     (m_adm_feed),
      .m_adm_line     (m_adm_line),
      .m_adm_bytes    (m_adm_bytes),
      .s_admr_valid   (s_admr_valid),
      .s_admr_ok      (s_admr_ok),
      .s_admr_quota   (s_admr_quota),
      .s_admr_cell    (s_admr_cell),
      .start_request  (start_request),
      .start_grant    (start_grant),
      .m_pl_valid     (m_pl_valid),
      .m_pl_ready     (m_pl_ready),
      .m_pl_data      (m_pl_data),
      .m_pl_keep      (m_pl_keep),
      .m_pl_last      (m_pl_last),
      .m_rec_valid    (m_rec_valid),
      .m_rec_data     (m_rec_data),
      .m_abandon_valid(m_abandon_valid),
      .m_abandon_cell (m_abandon_cell),
      .m_abandon_feed (m_abandon_feed),
      .abandoning     (abandoning),
      .msg_allow      (msg_allow),
      .msg_issue      (msg_issue),
      .step_valid     (step_valid),
      .step_first     (step_first),
      .step_last      (step_last),
      .step_msg_ptr   (step_msg_ptr),
      .step_len       (step_len),
      .step_base      (step_base),
      .step_window    (step_window),
      .step_feed      (step_feed),
      .cnt_port       (parser_cnt)
  );

  // KEY EXTRACTION
  wire                     key_valid;
  wire                     key_ok;
  wire [            255:0] key_data;
  wire [`ATK_DOMAIN_W-1:0] key_domain;
  wire [  `ATK_SLOT_W-1:0] key_slot;
  wire [             63:0] key_seed;
  wire                     cnt_no_template;

  atk_key_extract #(
      .DATA_W       (DATA_W),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TEMPLATES(NUM_TEMPLATES)
  ) u_key_extract (
      .clk            (clk),
      .rst            (rst),
      .step_valid     (step_valid),
      .step_first     (step_first),
      .step_last      (step_last),
      .step_msg_ptr   (step_msg_ptr),
      .step_len       (step_len),
      .step_base      (step_base),
      .step_window    (step_window),
      .step_feed      (step_feed),
      .cfg_template   (cfg_template),
      .cfg_domain     (cfg_domain),
      .key_valid      (key_valid),
      .key_ok         (key_ok),
      .key_data       (key_data),
      .key_domain     (key_domain),
      .key_slot       (key_slot),
      .key_seed       (key_seed),
      .cnt_no_template(cnt_no_template)
  );

  // HASH
  wire                     hash_valid;
  wire                     hash_ok;
  wire [    `ATK_FP_W-1:0] hash_fp;
  wire [  `ATK_BANK_W-1:0] hash_bank;
  wire [`ATK_BUCKET_W-1:0] hash_bucket0;
  wire [`ATK_BUCKET_W-1:0] hash_bucket1;
  wire [`ATK_DOMAIN_W-1:0] hash_domain;
  wire [  `ATK_SLOT_W-1:0] hash_slot;

  atk_key_hash #(
      .NUM_BANKS  (NUM_BANKS),
      .NUM_BUCKETS(NUM_BUCKETS)
  ) u_key_hash (
      .clk         (clk),
      .rst         (rst),
      .key_valid   (key_valid),
      .key_ok      (key_ok),
      .key_data    (key_data),
      .key_domain  (key_domain),
      .key_slot    (key_slot),
      .key_seed    (key_seed),
      .hash_valid  (hash_valid),
      .hash_ok     (hash_ok),
      .hash_fp     (hash_fp),
      .hash_bank   (hash_bank),
      .hash_bucket0(hash_bucket0),
      .hash_bucket1(hash_bucket1),
      .hash_domain (hash_domain),
      .hash_slot   (hash_slot)
  );

  // VERDICT DELAY
  wire cnt_joined;

  atk_verdict_delay #(
      .NUM_FEEDS(NUM_FEEDS),
      .KEY_LAT  (KEY_LAT)
  ) u_verdict_delay (
      .clk         (clk),
      .rst         (rst),
      .ev_valid    (m_ev_valid),
      .ev_data     (m_ev_data),
      .hash_valid  (hash_valid),
      .hash_ok     (hash_ok),
      .hash_fp     (hash_fp),
      .hash_bank   (hash_bank),
      .hash_bucket0(hash_bucket0),
      .hash_bucket1(hash_bucket1),
      .hash_domain (hash_domain),
      .hash_slot   (hash_slot),
      .s_vd_valid  (s_vd_valid),
      .s_vd_data   (s_vd_data),
      .msg_issue   (msg_issue),
      .msg_allow   (msg_allow),
      .m_jop_valid (m_jop_valid),
      .m_jop_ready (m_jop_ready),
      .m_jop_data  (m_jop_data),
      .cnt_joined  (cnt_joined)
  );

  // COUNTERS
  assign cnt_port = parser_cnt |
                    ({{(`ATK_CP_W - 1) {1'b0}}, cnt_no_template} << `ATK_CP_NO_TEMPLATE) |
                    ({{(`ATK_CP_W - 1) {1'b0}}, cnt_joined} << `ATK_CP_JOINED);

endmodule
