// Template match and key capture from the message steps of one port.
`include "atk_defs.vh"

module atk_key_extract #(
    parameter integer DATA_W        = 128,
    parameter integer NUM_DOMAINS   = 64,
    parameter integer NUM_TEMPLATES = 64
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               step_valid,
    input  wire                               step_first,
    input  wire                               step_last,
    input  wire [                       15:0] step_msg_ptr,
    input  wire [                       15:0] step_len,
    input  wire [                       15:0] step_base,
    input  wire [               2*DATA_W-1:0] step_window,
    input  wire [            `ATK_FEED_W-1:0] step_feed,
    input  wire [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template,
    input  wire [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    output reg                                key_valid,
    output reg                                key_ok,
    output reg  [                      255:0] key_data,
    output reg  [          `ATK_DOMAIN_W-1:0] key_domain,
    output reg  [            `ATK_SLOT_W-1:0] key_slot,
    output reg  [                       63:0] key_seed,
    output reg                                cnt_no_template
);

  localparam integer WIN_BYTES = DATA_W / 4;
  localparam integer WIN_W = $clog2(WIN_BYTES);
  localparam integer KEY_BYTES = 32;
  localparam integer FIELDS = 4;
  localparam integer TMPL_INDEX_W = (NUM_TEMPLATES > 1) ? $clog2(NUM_TEMPLATES) : 1;
  localparam integer DOMAIN_INDEX_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam [15:0] WIN_BYTES_W = WIN_BYTES[15:0];

  integer                     i;
  integer                     f;

  // STAGE 1: TYPE BYTE AND TEMPLATE COMPARE
  // The type byte can sit one beat past the length field, so it is looked for
  // at every step until found. Key bytes never precede it.
  reg                         type_found_reg;
  wire    [             15:0] type_rel = step_msg_ptr + 16'd2 - step_base;
  wire                        type_seen = (step_len != 16'd0) && (type_rel < WIN_BYTES_W);
  wire    [              7:0] type_byte = step_window[type_rel[WIN_W-1:0]*8+:8];
  wire                        type_step = type_seen & (step_first | ~type_found_reg);
  wire                        capture_now = step_first ? type_seen : (type_found_reg | type_seen);

  reg     [NUM_TEMPLATES-1:0] hit;
  always @* begin
    for (i = 0; i < NUM_TEMPLATES; i = i + 1) begin
      hit[i] = cfg_template[i*`ATK_TT_W+`ATK_TT_VALID] &&
               (cfg_template[i*`ATK_TT_W+1+:5] == step_feed) &&
               (cfg_template[i*`ATK_TT_W+6+:8] == type_byte);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      type_found_reg <= 1'b0;
    end else if (step_valid) begin
      type_found_reg <= capture_now;
    end
  end

  reg                     s1_valid_reg;
  reg [NUM_TEMPLATES-1:0] s1_hit_reg;
  reg                     s1_type_step_reg;
  reg                     s1_capture_reg;
  reg                     s1_last_reg;
  reg [             15:0] s1_len_reg;
  reg [             15:0] s1_type_rel_reg;
  reg [     2*DATA_W-1:0] s1_window_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= step_valid;
    end
  end

  always @(posedge clk) begin
    s1_hit_reg       <= hit;
    s1_type_step_reg <= type_step;
    s1_capture_reg   <= capture_now;
    s1_last_reg      <= step_last;
    s1_len_reg       <= step_len;
    s1_type_rel_reg  <= type_rel;
    s1_window_reg    <= step_window;
  end

  // STAGE 2: TEMPLATE SELECT
  reg [TMPL_INDEX_W-1:0] s1_index;
  reg                    s1_any;
  always @* begin
    s1_index = {TMPL_INDEX_W{1'b0}};
    s1_any   = 1'b0;
    for (i = NUM_TEMPLATES - 1; i >= 0; i = i - 1) begin
      if (s1_hit_reg[i]) begin
        s1_index = i[TMPL_INDEX_W-1:0];
        s1_any   = 1'b1;
      end
    end
  end

  wire [`ATK_TT_W-1:14] s1_entry = cfg_template[s1_index*`ATK_TT_W+14+:`ATK_TT_W-14];

  // held for every step of the message
  reg                   tmpl_found_reg;
  reg  [          31:0] tmpl_offset_reg;  // four 8-bit offsets
  reg  [          23:0] tmpl_length_reg;  // four 6-bit lengths
  reg  [           5:0] tmpl_domain_reg;
  reg  [           1:0] tmpl_slot_reg;

  reg                   s2_valid_reg;
  reg                   s2_capture_reg;
  reg                   s2_last_reg;
  reg  [          15:0] s2_len_reg;
  reg  [          15:0] s2_type_rel_reg;
  reg  [  2*DATA_W-1:0] s2_window_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg   <= 1'b0;
      tmpl_found_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      if (s1_valid_reg && s1_type_step_reg) begin
        tmpl_found_reg <= s1_any;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s1_type_step_reg) begin
      tmpl_offset_reg <= {
        s1_entry[`ATK_TT_OFF3],
        s1_entry[`ATK_TT_OFF2],
        s1_entry[`ATK_TT_OFF1],
        s1_entry[`ATK_TT_OFF0]
      };
      tmpl_length_reg <= {
        s1_entry[`ATK_TT_LEN3],
        s1_entry[`ATK_TT_LEN2],
        s1_entry[`ATK_TT_LEN1],
        s1_entry[`ATK_TT_LEN0]
      };
      tmpl_domain_reg <= s1_entry[`ATK_TT_DOMAIN];
      tmpl_slot_reg <= s1_entry[`ATK_TT_SLOT];
    end
    s2_capture_reg  <= s1_capture_reg;
    s2_last_reg     <= s1_last_reg;
    s2_len_reg      <= s1_len_reg;
    s2_type_rel_reg <= s1_type_rel_reg;
    s2_window_reg   <= s1_window_reg;
  end

  // STAGE 3: FIELD PLACEMENT
  // Field f fills key bytes prefix[f] .. end[f] - 1. Its key byte q sits at
  // window byte delta[f] + q, so stage 4 needs one add per key byte.
  reg [ 4*7-1:0] s2_prefix;
  reg [ 4*7-1:0] s2_end;
  reg [4*16-1:0] s2_delta;
  reg            s2_short;
  reg [     6:0] running;

  always @* begin
    running  = 7'd0;
    s2_short = 1'b0;
    for (f = 0; f < FIELDS; f = f + 1) begin
      s2_prefix[f*7+:7] = running;
      running = running + {1'b0, tmpl_length_reg[f*6+:6]};
      s2_end[f*7+:7] = running;
      s2_delta[f*16+:16] = s2_type_rel_reg + {8'd0, tmpl_offset_reg[f*8+:8]} -
                           {9'd0, s2_prefix[f*7+:7]};
      if ((tmpl_length_reg[f*6+:6] != 6'd0) &&
          ({7'd0, tmpl_offset_reg[f*8+:8]} + {10'd0, tmpl_length_reg[f*6+:6]} > s2_len_reg)) begin
        s2_short = 1'b1;
      end
    end
  end

  wire [DOMAIN_INDEX_W-1:0] s2_domain_index = tmpl_domain_reg[DOMAIN_INDEX_W-1:0];
  wire [              63:0] s2_seed = cfg_domain[s2_domain_index*`ATK_DT_W+73+:64];

  reg                       s3_valid_reg;
  reg                       s3_capture_reg;
  reg                       s3_last_reg;
  reg                       s3_ok_reg;
  reg  [           4*7-1:0] s3_prefix_reg;
  reg  [           4*7-1:0] s3_end_reg;
  reg  [          4*16-1:0] s3_delta_reg;
  reg  [      2*DATA_W-1:0] s3_window_reg;
  reg  [               5:0] s3_domain_reg;
  reg  [               1:0] s3_slot_reg;
  reg  [              63:0] s3_seed_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_capture_reg <= s2_capture_reg;
    s3_last_reg    <= s2_last_reg;
    s3_ok_reg      <= s2_capture_reg & tmpl_found_reg & ~s2_short;
    s3_prefix_reg  <= s2_prefix;
    s3_end_reg     <= s2_end;
    s3_delta_reg   <= s2_delta;
    s3_window_reg  <= s2_window_reg;
    s3_domain_reg  <= tmpl_domain_reg;
    s3_slot_reg    <= tmpl_slot_reg;
    s3_seed_reg    <= s2_seed;
  end

  // STAGE 4: BYTE CAPTURE
  reg [KEY_BYTES*8-1:0] key_reg;
  reg [KEY_BYTES*8-1:0] key_next;
  reg [KEY_BYTES*8-1:0] key_out;
  reg [           15:0] rel;
  reg                   in_field;

  always @* begin
    key_next = key_reg;
    key_out  = {(KEY_BYTES * 8) {1'b0}};
    for (i = 0; i < KEY_BYTES; i = i + 1) begin
      rel      = 16'd0;
      in_field = 1'b0;
      for (f = 0; f < FIELDS; f = f + 1) begin
        if ((i >= s3_prefix_reg[f*7+:7]) && (i < s3_end_reg[f*7+:7])) begin
          rel      = s3_delta_reg[f*16+:16] + i[15:0];
          in_field = 1'b1;
        end
      end
      if (s3_capture_reg && in_field && (rel < WIN_BYTES_W)) begin
        key_next[i*8+:8] = s3_window_reg[rel[WIN_W-1:0]*8+:8];
      end
      if (in_field) begin
        key_out[i*8+:8] = key_next[i*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      key_valid       <= 1'b0;
      cnt_no_template <= 1'b0;
    end else begin
      key_valid       <= s3_valid_reg & s3_last_reg;
      cnt_no_template <= s3_valid_reg & s3_last_reg & ~s3_ok_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      key_reg <= key_next;
    end
    key_ok     <= s3_ok_reg;
    key_data   <= key_out;
    key_domain <= s3_domain_reg;
    key_slot   <= s3_slot_reg;
    key_seed   <= s3_seed_reg;
  end

endmodule
