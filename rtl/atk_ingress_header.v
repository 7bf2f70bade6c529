// Header capture and checks of one port, one packet descriptor per frame.
`include "atk_defs.vh"
`include "atk_ingress_desc.vh"

module atk_ingress_header #(
    parameter integer DATA_W    = 128,
    parameter integer PORT      = 0,
    parameter integer NUM_FEEDS = 32
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           beat_valid,      // beat accepted on the port
    input  wire [             DATA_W-1:0] beat_data,
    input  wire [           DATA_W/8-1:0] beat_keep,
    input  wire                           beat_last,
    input  wire [                   53:0] beat_sof,
    input  wire                           cfg_enable,      // port table enable
    input  wire [       64*`ATK_GT_W-1:0] cfg_group,
    input  wire [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output wire                           desc_valid,
    output wire [          `ATK_ID_W-1:0] desc_data,
    output wire                           adm_valid,
    output wire [                   22:0] adm_data,        // {bytes, line, feed}
    output reg                            cnt_frames,
    output reg                            cnt_ignored,
    output reg                            cnt_malformed,
    output reg                            cnt_group_miss,
    output reg                            cnt_misrouted
);

  localparam integer BYTES = DATA_W / 8;
  localparam integer HDR_BYTES = 112;
  localparam integer HDR_BEATS = HDR_BYTES / BYTES;
  localparam integer BEAT_W = $clog2(HDR_BEATS + 1);
  localparam integer L3_BYTES = 88;  // IPv4 header with options, UDP, sequenced-UDP header
  localparam integer SUM_GROUPS = 5;
  localparam integer GROUP_WORDS = 6;
  localparam integer ENTRIES = 64;
  localparam [15:0] TYPE_IPV4 = 16'h0800;
  localparam [15:0] TYPE_VLAN = 16'h8100;
  localparam [15:0] TYPE_QINQ = 16'h88A8;
  localparam [7:0] PROTO_UDP = 8'd17;
  localparam [BEAT_W-1:0] HDR_BEATS_W = HDR_BEATS[BEAT_W-1:0];

  integer i;

  function automatic [7:0] keep_bytes;
    input [BYTES-1:0] keep;
    integer k;
    begin
      keep_bytes = 8'd0;
      for (k = 0; k < BYTES; k = k + 1) begin
        keep_bytes = keep_bytes + {7'd0, keep[k]};
      end
    end
  endfunction

  // HEADER CAPTURE
  reg [HDR_BYTES*8-1:0] hdr_reg;
  reg [BEAT_W-1:0] hdr_beat_reg;
  reg [6:0] frame_bytes_reg;  // saturates at 127
  reg first_reg;
  reg pending_reg;  // frame seen, no decision yet
  reg ended_reg;
  reg [53:0] sof_reg;

  wire [7:0] beat_bytes = beat_last ? keep_bytes(beat_keep) : BYTES[7:0];
  wire [7:0] bytes_sum = (first_reg ? 8'd0 : {1'b0, frame_bytes_reg}) + beat_bytes;

  // eval reads only registered state, so a new frame may start in the same cycle
  wire [15:0] type_outer = {hdr_reg[12*8+:8], hdr_reg[13*8+:8]};
  wire [15:0] type_inner = {hdr_reg[16*8+:8], hdr_reg[17*8+:8]};
  wire [15:0] type_third = {hdr_reg[20*8+:8], hdr_reg[21*8+:8]};
  wire vlan_one = (type_outer == TYPE_VLAN) | (type_outer == TYPE_QINQ);
  wire vlan_two = vlan_one & (type_inner == TYPE_VLAN);
  wire [4:0] l2_bytes = vlan_two ? 5'd22 : (vlan_one ? 5'd18 : 5'd14);
  wire [15:0] ether_type = vlan_two ? type_third : (vlan_one ? type_inner : type_outer);
  wire [3:0] eval_ihl = hdr_reg[l2_bytes*8+:4];
  wire [7:0] need_bytes = {3'd0, l2_bytes} + {2'd0, eval_ihl, 2'd0} + 8'd28;
  wire complete = (frame_bytes_reg >= 7'd64) & ({1'b0, frame_bytes_reg} >= need_bytes);
  wire eval = pending_reg & (ended_reg | complete);

  always @(posedge clk) begin
    if (rst) begin
      hdr_beat_reg    <= {BEAT_W{1'b0}};
      frame_bytes_reg <= 7'd0;
      first_reg       <= 1'b1;
      pending_reg     <= 1'b0;
      ended_reg       <= 1'b0;
    end else begin
      if (eval) begin
        pending_reg <= 1'b0;
      end
      if (beat_valid) begin
        first_reg       <= beat_last;
        ended_reg       <= beat_last;
        frame_bytes_reg <= bytes_sum[7] ? 7'd127 : bytes_sum[6:0];
        if (first_reg) begin
          pending_reg  <= 1'b1;
          hdr_beat_reg <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
        end else if (hdr_beat_reg != HDR_BEATS_W) begin
          hdr_beat_reg <= hdr_beat_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      if (first_reg) begin
        hdr_reg[0+:DATA_W] <= beat_data;
        sof_reg            <= beat_sof;
      end else if (hdr_beat_reg != HDR_BEATS_W) begin
        hdr_reg[hdr_beat_reg*DATA_W+:DATA_W] <= beat_data;
      end
    end
  end

  // STAGE 1: LAYER 2
  reg                  s1_valid_reg;
  reg [L3_BYTES*8-1:0] s1_l3_reg;
  reg [           4:0] s1_l2_reg;
  reg [           6:0] s1_bytes_reg;
  reg                  s1_eth_seen_reg;  // ethertype inside the frame
  reg                  s1_ipv4_reg;
  reg [          53:0] s1_sof_reg;
  reg                  s1_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= eval;
    end
  end

  always @(posedge clk) begin
    s1_l3_reg       <= hdr_reg[l2_bytes*8+:L3_BYTES*8];
    s1_l2_reg       <= l2_bytes;
    s1_bytes_reg    <= frame_bytes_reg;
    s1_eth_seen_reg <= (frame_bytes_reg >= {2'd0, l2_bytes});
    s1_ipv4_reg     <= (ether_type == TYPE_IPV4);
    s1_sof_reg      <= sof_reg;
    s1_enable_reg   <= cfg_enable;
  end

  // STAGE 2: IPV4 FIELDS AND PARTIAL CHECKSUMS
  function automatic [7:0] l3_byte;
    input [L3_BYTES*8-1:0] l3;
    input integer index;
    begin
      l3_byte = l3[index*8+:8];
    end
  endfunction

  wire [              3:0] s1_version = s1_l3_reg[7:4];
  wire [              3:0] s1_ihl = s1_l3_reg[3:0];
  wire [              3:0] s1_ihl_sel = (s1_ihl < 4'd5) ? 4'd5 : s1_ihl;
  wire [              6:0] s1_l3_bytes = s1_bytes_reg - {2'd0, s1_l2_reg};
  wire [         28*8-1:0] s1_udp_block = s1_l3_reg[s1_ihl_sel*32+:28*8];

  reg  [SUM_GROUPS*19-1:0] s1_partial;

  always @* begin
    s1_partial = {(SUM_GROUPS * 19) {1'b0}};
    for (i = 0; i < SUM_GROUPS * GROUP_WORDS; i = i + 1) begin
      if (i < 2 * s1_ihl) begin
        s1_partial[(i/GROUP_WORDS)*19+:19] = s1_partial[(i/GROUP_WORDS)*19+:19] +
            {3'd0, l3_byte(s1_l3_reg, 2 * i), l3_byte(s1_l3_reg, 2 * i + 1)};
      end
    end
  end

  reg                     s2_valid_reg;
  reg [SUM_GROUPS*19-1:0] s2_partial_reg;
  reg [              3:0] s2_ihl_reg;
  reg [             15:0] s2_ip_len_reg;
  reg [             31:0] s2_dst_ip_reg;
  reg [         28*8-1:0] s2_udp_reg;
  reg [              4:0] s2_l2_reg;
  reg [             53:0] s2_sof_reg;
  reg                     s2_enable_reg;
  reg                     s2_eth_seen_reg;
  reg                     s2_ipv4_reg;
  reg                     s2_version_bad_reg;
  reg                     s2_ip_seen_reg;  // fixed IPv4 header inside the frame
  reg                     s2_udp_reg_ok;  // protocol is UDP
  reg                     s2_ip_complete_reg;  // IPv4 header with options inside the frame
  reg                     s2_complete_reg;
  reg                     s2_fragment_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_partial_reg <= s1_partial;
    s2_ihl_reg <= s1_ihl;
    s2_ip_len_reg <= {l3_byte(s1_l3_reg, 2), l3_byte(s1_l3_reg, 3)};
    s2_dst_ip_reg <= {
      l3_byte(s1_l3_reg, 16), l3_byte(s1_l3_reg, 17), l3_byte(s1_l3_reg, 18), l3_byte(s1_l3_reg, 19)
    };
    s2_udp_reg <= s1_udp_block;
    s2_l2_reg <= s1_l2_reg;
    s2_sof_reg <= s1_sof_reg;
    s2_enable_reg <= s1_enable_reg;
    s2_eth_seen_reg <= s1_eth_seen_reg;
    s2_ipv4_reg <= s1_ipv4_reg;
    s2_version_bad_reg <= (s1_version != 4'd4) | (s1_ihl < 4'd5);
    s2_ip_seen_reg <= s1_eth_seen_reg & (s1_l3_bytes >= 7'd20);
    s2_udp_reg_ok <= (l3_byte(s1_l3_reg, 9) == PROTO_UDP);
    s2_ip_complete_reg <= s1_eth_seen_reg & ({1'b0, s1_l3_bytes} >= {2'd0, s1_ihl_sel, 2'd0});
    s2_complete_reg <= s1_eth_seen_reg & ({1'b0, s1_l3_bytes} >= {2'd0, s1_ihl_sel, 2'd0} + 8'd28);
    s2_fragment_reg <= (l3_byte(s1_l3_reg, 6) & 8'h3F) != 8'd0 || l3_byte(s1_l3_reg, 7) != 8'd0;
  end

  // STAGE 3: CHECKSUM SUM, LENGTHS, GROUP COMPARE
  function automatic [7:0] udp_byte;
    input [28*8-1:0] block;
    input integer index;
    begin
      udp_byte = block[index*8+:8];
    end
  endfunction

  wire [15:0] s2_udp_port = {udp_byte(s2_udp_reg, 2), udp_byte(s2_udp_reg, 3)};
  wire [15:0] s2_udp_len = {udp_byte(s2_udp_reg, 4), udp_byte(s2_udp_reg, 5)};
  wire [15:0] s2_count = {udp_byte(s2_udp_reg, 26), udp_byte(s2_udp_reg, 27)};
  wire [16:0] s2_ip_expect = {11'd0, s2_ihl_reg, 2'd0} + {1'b0, s2_udp_len};
  wire [16:0] s2_payload_end = {12'd0, s2_l2_reg} + {1'b0, s2_ip_len_reg};
  wire        s2_length_bad = (s2_ip_expect != {1'b0, s2_ip_len_reg}) ||
                              (s2_udp_len < 16'd28) || s2_payload_end[16] ||
                              ((s2_count == 16'd0) && (s2_udp_len != 16'd28));

  reg [20:0] s2_sum;
  always @* begin
    s2_sum = 21'd0;
    for (i = 0; i < SUM_GROUPS; i = i + 1) begin
      s2_sum = s2_sum + {2'd0, s2_partial_reg[i*19+:19]};
    end
  end

  reg [ENTRIES-1:0] s2_hit;
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      s2_hit[i] = cfg_group[i*`ATK_GT_W+`ATK_GT_VALID] &&
                  (cfg_group[i*`ATK_GT_W+1+:3] == PORT[2:0]) &&
                  (cfg_group[i*`ATK_GT_W+27+:32] == s2_dst_ip_reg) &&
                  (cfg_group[i*`ATK_GT_W+11+:16] == s2_udp_port) &&
                  (cfg_group[i*`ATK_GT_W+4+:2] != 2'd3) &&
                  ({27'd0, cfg_group[i*`ATK_GT_W+6+:5]} < NUM_FEEDS);
    end
  end

  reg               s3_valid_reg;
  reg [       20:0] s3_sum_reg;
  reg [ENTRIES-1:0] s3_hit_reg;
  reg               s3_length_bad_reg;
  reg [        6:0] s3_payload_start_reg;
  reg [       15:0] s3_payload_end_reg;
  reg [       15:0] s3_payload_len_reg;
  reg [       15:0] s3_count_reg;
  reg [       63:0] s3_seq_reg;
  reg [       79:0] s3_session_reg;
  reg [       53:0] s3_sof_reg;
  reg [        5:0] s3_class_reg;  // {enable, eth_seen, ipv4, version_bad, ip_seen, udp}
  reg               s3_ip_complete_reg;
  reg               s3_complete_reg;
  reg               s3_fragment_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_sum_reg           <= s2_sum;
    s3_hit_reg           <= s2_hit;
    s3_length_bad_reg    <= s2_length_bad;
    s3_payload_start_reg <= {2'd0, s2_l2_reg} + {1'b0, s2_ihl_reg, 2'd0} + 7'd8;
    s3_payload_end_reg   <= s2_payload_end[15:0];
    s3_payload_len_reg   <= s2_udp_len - 16'd8;
    s3_count_reg         <= s2_count;
    for (i = 0; i < 8; i = i + 1) begin
      s3_seq_reg[(7-i)*8+:8] <= udp_byte(s2_udp_reg, 18 + i);
    end
    for (i = 0; i < 10; i = i + 1) begin
      s3_session_reg[(9-i)*8+:8] <= udp_byte(s2_udp_reg, 8 + i);
    end
    s3_sof_reg <= s2_sof_reg;
    s3_class_reg <= {
      s2_enable_reg, s2_eth_seen_reg, s2_ipv4_reg, s2_version_bad_reg, s2_ip_seen_reg, s2_udp_reg_ok
    };
    s3_ip_complete_reg <= s2_ip_complete_reg;
    s3_complete_reg <= s2_complete_reg;
    s3_fragment_reg <= s2_fragment_reg;
  end

  // STAGE 4: CHECKSUM FOLD, GROUP PRIORITY
  // One fold of the 21-bit sum leaves at most 0x1001E, and the ones' complement
  // result is 0xFFFF exactly when that fold is 0xFFFF.
  wire [16:0] s3_fold = {1'b0, s3_sum_reg[15:0]} + {12'd0, s3_sum_reg[20:16]};

  reg  [ 5:0] s3_index;
  reg         s3_any;
  always @* begin
    s3_index = 6'd0;
    s3_any   = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (s3_hit_reg[i]) begin
        s3_index = i[5:0];
        s3_any   = 1'b1;
      end
    end
  end

  wire [ 4:0] s3_feed = cfg_group[s3_index*`ATK_GT_W+6+:5];
  wire [ 1:0] s3_line = cfg_group[s3_index*`ATK_GT_W+4+:2];

  reg         s4_valid_reg;
  reg         s4_checksum_ok_reg;
  reg         s4_hit_reg;
  reg  [ 4:0] s4_feed_reg;
  reg  [ 1:0] s4_line_reg;
  reg         s4_length_bad_reg;
  reg  [ 6:0] s4_payload_start_reg;
  reg  [15:0] s4_payload_end_reg;
  reg  [15:0] s4_payload_len_reg;
  reg  [15:0] s4_count_reg;
  reg  [63:0] s4_seq_reg;
  reg  [79:0] s4_session_reg;
  reg  [53:0] s4_sof_reg;
  reg  [ 5:0] s4_class_reg;
  reg         s4_ip_complete_reg;
  reg         s4_complete_reg;
  reg         s4_fragment_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_checksum_ok_reg   <= (s3_fold == 17'h0FFFF);
    s4_hit_reg           <= s3_any;
    s4_feed_reg          <= s3_feed;
    s4_line_reg          <= s3_line;
    s4_length_bad_reg    <= s3_length_bad_reg;
    s4_payload_start_reg <= s3_payload_start_reg;
    s4_payload_end_reg   <= s3_payload_end_reg;
    s4_payload_len_reg   <= s3_payload_len_reg;
    s4_count_reg         <= s3_count_reg;
    s4_seq_reg           <= s3_seq_reg;
    s4_session_reg       <= s3_session_reg;
    s4_sof_reg           <= s3_sof_reg;
    s4_class_reg         <= s3_class_reg;
    s4_ip_complete_reg   <= s3_ip_complete_reg;
    s4_complete_reg      <= s3_complete_reg;
    s4_fragment_reg      <= s3_fragment_reg;
  end

  // STAGE 5: FEED TABLE AND VERDICT
  wire [12:0] s4_feed_entry = cfg_feed[s4_feed_reg*`ATK_FT_W+:13];  // enable, lines, ports
  reg  [ 2:0] s4_line_port;
  always @* begin
    case (s4_line_reg)
      `ATK_LINE_A: s4_line_port = s4_feed_entry[`ATK_FT_PORT_A];
      `ATK_LINE_B: s4_line_port = s4_feed_entry[`ATK_FT_PORT_B];
      default:     s4_line_port = s4_feed_entry[`ATK_FT_PORT_R];
    endcase
  end

  wire       s4_port_enable = s4_class_reg[5];
  wire       s4_eth_seen = s4_class_reg[4];
  wire       s4_ipv4 = s4_class_reg[3];
  wire       s4_version_bad = s4_class_reg[2];
  wire       s4_ip_seen = s4_class_reg[1];
  wire       s4_udp = s4_class_reg[0];
  wire [2:0] s4_lines = s4_feed_entry[`ATK_FT_LINE_EN];
  reg        s4_line_on;
  always @* begin
    case (s4_line_reg)
      `ATK_LINE_A: s4_line_on = s4_lines[0];
      `ATK_LINE_B: s4_line_on = s4_lines[1];
      `ATK_LINE_R: s4_line_on = s4_lines[2];
      default:     s4_line_on = 1'b0;
    endcase
  end
  wire s4_line_enable = s4_feed_entry[`ATK_FT_ENABLE] & s4_line_on;

  reg  s4_ignored;
  reg  s4_malformed;
  reg  s4_miss;
  reg  s4_misrouted;

  // Drop classes in order of precedence; a frame counts in one class only.
  always @* begin
    s4_ignored   = 1'b0;
    s4_malformed = 1'b0;
    s4_miss      = 1'b0;
    s4_misrouted = 1'b0;
    if (!s4_port_enable) begin
      s4_ignored = 1'b1;
    end else if (!s4_eth_seen) begin
      s4_malformed = 1'b1;
    end else if (!s4_ipv4) begin
      s4_ignored = 1'b1;
    end else if (s4_version_bad || !s4_ip_seen || !s4_ip_complete_reg) begin
      s4_malformed = 1'b1;
    end else if (!s4_checksum_ok_reg || s4_fragment_reg) begin
      s4_malformed = 1'b1;
    end else if (!s4_udp) begin
      s4_ignored = 1'b1;
    end else if (!s4_complete_reg || s4_length_bad_reg) begin
      s4_malformed = 1'b1;
    end else if (!s4_hit_reg) begin
      s4_miss = 1'b1;
    end else if (s4_line_port != PORT[2:0]) begin
      s4_misrouted = 1'b1;
    end else if (!s4_line_enable) begin
      s4_ignored = 1'b1;
    end
  end

  wire s4_good = ~(s4_ignored | s4_malformed | s4_miss | s4_misrouted);
  wire s4_heartbeat = s4_good & (s4_count_reg == 16'd0);
  wire s4_admit = s4_good & (s4_count_reg != 16'd0);

  assign desc_valid = s4_valid_reg;
  assign desc_data = {
    s4_admit,
    s4_heartbeat,
    s4_feed_reg,
    s4_line_reg,
    s4_payload_start_reg,
    s4_payload_end_reg,
    s4_count_reg,
    s4_seq_reg,
    s4_session_reg,
    s4_sof_reg
  };
  assign adm_valid = s4_valid_reg & s4_admit;
  assign adm_data = {s4_payload_len_reg, s4_line_reg, s4_feed_reg};

  // COUNTERS
  always @(posedge clk) begin
    if (rst) begin
      cnt_frames     <= 1'b0;
      cnt_ignored    <= 1'b0;
      cnt_malformed  <= 1'b0;
      cnt_group_miss <= 1'b0;
      cnt_misrouted  <= 1'b0;
    end else begin
      cnt_frames     <= s4_valid_reg;
      cnt_ignored    <= s4_valid_reg & s4_ignored;
      cnt_malformed  <= s4_valid_reg & s4_malformed;
      cnt_group_miss <= s4_valid_reg & s4_miss;
      cnt_misrouted  <= s4_valid_reg & s4_misrouted;
    end
  end

endmodule
