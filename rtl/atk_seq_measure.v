// Line selection, event pipeline and number measures of one feed's sequencer.
`include "atk_defs.vh"

module atk_seq_measure #(
    parameter integer FEED      = 0,
    parameter integer NUM_PORTS = 8,
    parameter integer SEQ_W     = 64,
    parameter integer REFS      = 9,
    parameter integer REL_W     = 20
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [          NUM_PORTS-1:0] s_ev_valid,
    input  wire [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data,
    input  wire                           feed_enable,
    input  wire [                    2:0] line_enable,
    input  wire [      3*`ATK_PORT_W-1:0] line_ports,
    input  wire [              SEQ_W-1:0] expected,
    input  wire [              SEQ_W-1:0] prev_expected,
    input  wire [              SEQ_W-1:0] start_seq,
    output wire [                    2:0] early_pkt,
    output wire [            3*SEQ_W-1:0] early_seq,
    output wire [                    2:0] near_pkt,
    output wire [                    2:0] dec_valid,
    output wire [        3*`ATK_EV_W-1:0] dec_data,
    output wire [       3*REFS*REL_W-1:0] dec_rel,
    output wire [            3*SEQ_W-1:0] dec_seq,
    output wire [            3*SEQ_W-1:0] dec_seq_next
);

  // PARAMETERS
  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer LO_W = SEQ_W / 2;
  localparam integer HI_W = SEQ_W - LO_W;
  localparam integer MEAS_W = SEQ_W + 2;
  localparam integer DIFF_W = (MEAS_W > 21) ? MEAS_W : 21;

  localparam signed [REL_W-1:0] REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};
  localparam signed [REL_W-1:0] REL_MIN = -REL_MAX;
  localparam signed [DIFF_W-1:0] DIFF_MAX = {{(DIFF_W - REL_W) {1'b0}}, REL_MAX};
  localparam signed [DIFF_W-1:0] DIFF_MIN = {{(DIFF_W - REL_W) {1'b1}}, REL_MIN};

  // reference slots, in the order the decision reads them
  localparam integer REF_EXPECTED = 0;
  localparam integer REF_START = 1;
  localparam integer REF_PREV = 2;
  localparam integer REF_LINE = 3;
  localparam integer REF_OLD = 5;
  localparam integer REF_SELF = 7;
  localparam integer REF_FIRST = 8;

  function automatic signed [REL_W-1:0] clamp_diff;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > DIFF_MAX) clamp_diff = REL_MAX;
      else if (value < DIFF_MIN) clamp_diff = REL_MIN;
      else clamp_diff = value[REL_W-1:0];
    end
  endfunction

  reg [`ATK_PORT_W-1:0] line_port[0:LINES-1];

  always @(*) begin : unpack
    integer i;
    for (i = 0; i < LINES; i = i + 1) line_port[i] = line_ports[i*`ATK_PORT_W+:`ATK_PORT_W];
  end

  // LINE INPUT
  reg            sel_valid     [0:LINES-1];
  reg            taken_open_reg[0:LINES-1];
  reg [EV_W-1:0] sel_data      [0:LINES-1];

  always @(*) begin : select_lines
    integer i, p;
    for (i = 0; i < LINES; i = i + 1) begin
      sel_valid[i] = 1'b0;
      sel_data[i]  = {EV_W{1'b0}};
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if ({29'd0, line_port[i]} == p) begin
          sel_valid[i] = s_ev_valid[p];
          sel_data[i]  = s_ev_data[p*EV_W+:EV_W];
        end
      end
      sel_valid[i] = sel_valid[i] && {27'd0, sel_data[i][`ATK_EV_FEED]} == FEED
          && {30'd0, sel_data[i][`ATK_EV_LINE]} == i && ((feed_enable && line_enable[i])
          || (sel_data[i][`ATK_EV_KIND] == `ATK_EV_PKT && !sel_data[i][`ATK_EV_HEARTBEAT])
          || (taken_open_reg[i] && (sel_data[i][`ATK_EV_KIND] ==
      `ATK_EV_MSG
      || sel_data[i][`ATK_EV_KIND] == `ATK_EV_END)));
    end
  end

  // A packet that was taken is followed to its END after its line or feed is
  // disabled, so that it still gets its outcome and its cells are freed. The
  // ports admit no packet of a disabled feed, so a packet start that comes
  // while the feed is disabled belongs to a packet admitted before, and is
  // taken for the same reason.
  always @(posedge clk) begin : taken_packets
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (rst) taken_open_reg[i] <= 1'b0;
      else if (sel_valid[i] && sel_data[i][`ATK_EV_KIND] == `ATK_EV_PKT)
        taken_open_reg[i] <= !sel_data[i][`ATK_EV_HEARTBEAT];
      else if (sel_valid[i] && sel_data[i][`ATK_EV_KIND] == `ATK_EV_END) taken_open_reg[i] <= 1'b0;
    end
  end

  reg            in1_valid_reg[0:LINES-1];
  reg [EV_W-1:0] in1_data_reg [0:LINES-1];
  reg            in2_valid_reg[0:LINES-1];
  reg [EV_W-1:0] in2_data_reg [0:LINES-1];
  reg            in3_valid_reg[0:LINES-1];
  reg [EV_W-1:0] in3_data_reg [0:LINES-1];

  always @(posedge clk) begin : event_pipe
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in1_data_reg[i] <= sel_data[i];
      in2_data_reg[i] <= in1_data_reg[i];
      in3_data_reg[i] <= in2_data_reg[i];
      if (rst) begin
        in1_valid_reg[i] <= 1'b0;
        in2_valid_reg[i] <= 1'b0;
        in3_valid_reg[i] <= 1'b0;
      end else begin
        in1_valid_reg[i] <= sel_valid[i];
        in2_valid_reg[i] <= in1_valid_reg[i];
        in3_valid_reg[i] <= in2_valid_reg[i];
      end
    end
  end

  reg             in1_pkt      [0:LINES-1];
  reg             in2_pkt      [0:LINES-1];
  reg [SEQ_W-1:0] in1_seq      [0:LINES-1];
  reg [CNT_W-1:0] in1_index    [0:LINES-1];
  // Narrow builds keep only the low SEQ_W bits of a number.
  // verilator lint_off UNUSEDSIGNAL
  reg [     63:0] in1_seq_full;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : stage_one_fields
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      in1_pkt[i]   = in1_valid_reg[i] && in1_data_reg[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      in2_pkt[i]   = in2_valid_reg[i] && in2_data_reg[i][`ATK_EV_KIND] == `ATK_EV_PKT;
      in1_seq_full = in1_data_reg[i][`ATK_EV_SEQ];
      in1_seq[i]   = in1_seq_full[SEQ_W-1:0];
      in1_index[i] = in1_data_reg[i][`ATK_EV_INDEX];
    end
  end

  reg [SEQ_W-1:0] early_first_reg[0:LINES-1];  // loaded one cycle after the PKT event

  always @(posedge clk) begin : early_first
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (in1_pkt[i]) early_first_reg[i] <= in1_seq[i];
    end
  end

  // PACKET MEASURE
  // A packet start is measured against expected, the session start, the
  // previous session and the other lines, in two stages of half width. The
  // result is two cycles old when the packet reaches the decision, so the
  // decision applies again the changes of expected made in between.
  reg [SEQ_W-1:0] measure_ref[0:LINES*REFS-1];

  // Before the first session, the oldest packet start in the pipeline opens
  // it at its own number, and a packet measured meanwhile is rebased on it.
  reg [SEQ_W-1:0] session_first[0:LINES-1];
  reg [63:0] in2_seq_full[0:LINES-1];
  reg [63:0] in3_seq_full[0:LINES-1];

  always @(*) begin : first_of_session
    integer i, j;
    for (i = 0; i < LINES; i = i + 1) begin
      in2_seq_full[i] = in2_data_reg[i][`ATK_EV_SEQ];
      in3_seq_full[i] = in3_data_reg[i][`ATK_EV_SEQ];
    end
    for (i = 0; i < LINES; i = i + 1) begin
      session_first[i] = early_first_reg[i];
      for (j = LINES - 1; j >= 0; j = j - 1) begin
        if (j != i && in1_pkt[j]) session_first[i] = in1_seq[j];
      end
      for (j = LINES - 1; j >= 0; j = j - 1) begin
        if (in2_pkt[j]) session_first[i] = in2_seq_full[j][SEQ_W-1:0];
      end
      for (j = LINES - 1; j >= 0; j = j - 1) begin
        if (in3_valid_reg[j] && in3_data_reg[j][`ATK_EV_KIND] == `ATK_EV_PKT)
          session_first[i] = in3_seq_full[j][SEQ_W-1:0];
      end
    end
  end

  always @(*) begin : measure_refs
    integer i, j;
    for (i = 0; i < LINES; i = i + 1) begin
      measure_ref[i*REFS+REF_EXPECTED] = expected;
      measure_ref[i*REFS+REF_START] = start_seq;
      measure_ref[i*REFS+REF_PREV] = prev_expected;
      for (j = 0; j < LINES - 1; j = j + 1) begin
        measure_ref[i*REFS+REF_LINE+j] = in1_pkt[(i+1+j)%LINES] ? in1_seq[(i+1+j)%LINES]
            : early_first_reg[(i+1+j)%LINES];
        measure_ref[i*REFS+REF_OLD+j] = early_first_reg[(i+1+j)%LINES];
      end
      // the line's previous packet may still move expected while this one is measured
      measure_ref[i*REFS+REF_SELF]  = early_first_reg[i];
      measure_ref[i*REFS+REF_FIRST] = session_first[i];
    end
  end

  reg [LO_W:0] pm1_lo_reg[0:LINES*REFS-1];
  reg [HI_W-1:0] pm1_hi_ref_reg[0:LINES*REFS-1];
  reg [HI_W-1:0] pm1_hi_reg[0:LINES-1];

  always @(posedge clk) begin : measure_low
    integer i, j;
    for (i = 0; i < LINES; i = i + 1) begin
      pm1_hi_reg[i] <= in1_seq[i][SEQ_W-1:LO_W];
      for (j = 0; j < REFS; j = j + 1) begin
        pm1_lo_reg[i*REFS+j] <= {1'b0, in1_seq[i][LO_W-1:0]} - {1'b0, measure_ref[i*REFS+j][LO_W-1:0]};
        pm1_hi_ref_reg[i*REFS+j] <= measure_ref[i*REFS+j][SEQ_W-1:LO_W];
      end
    end
  end

  reg signed [DIFF_W-1:0] measure_diff[0:LINES*REFS-1];

  always @(*) begin : measure_high
    integer i;
    reg signed [HI_W+1:0] high;
    for (i = 0; i < LINES * REFS; i = i + 1) begin
      high = $signed({2'b00, pm1_hi_reg[i/REFS]}) - $signed({2'b00, pm1_hi_ref_reg[i]}) -
          $signed({{(HI_W + 1) {1'b0}}, pm1_lo_reg[i][LO_W]});
      measure_diff[i] = {{(DIFF_W - MEAS_W) {high[HI_W+1]}}, high, pm1_lo_reg[i][LO_W-1:0]};
    end
  end

  reg signed [REL_W-1:0] pm2_rel_reg[0:LINES*REFS-1];

  always @(posedge clk) begin : measure_clamp
    integer i;
    for (i = 0; i < LINES * REFS; i = i + 1) pm2_rel_reg[i] <= clamp_diff(measure_diff[i]);
  end

  // MESSAGE NUMBERS
  reg [LO_W:0] ms1_lo_reg[0:LINES-1];
  reg [LO_W:0] ms1_lo_next_reg[0:LINES-1];
  reg [HI_W-1:0] ms1_hi_reg[0:LINES-1];
  reg [CNT_W-1:0] ms1_up_reg[0:LINES-1];
  reg [CNT_W+LO_W-1:0] index_wide[0:LINES-1];

  always @(*) begin : message_index
    integer i;
    for (i = 0; i < LINES; i = i + 1) index_wide[i] = {{LO_W{1'b0}}, in1_index[i]};
  end

  always @(posedge clk) begin : message_low
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      ms1_lo_reg[i] <= {1'b0, early_first_reg[i][LO_W-1:0]} + {1'b0, index_wide[i][LO_W-1:0]};
      ms1_lo_next_reg[i] <= {1'b0, early_first_reg[i][LO_W-1:0]}
          + {1'b0, index_wide[i][LO_W-1:0]} + {{LO_W{1'b0}}, 1'b1};
      ms1_hi_reg[i] <= early_first_reg[i][SEQ_W-1:LO_W];
      ms1_up_reg[i] <= index_wide[i][CNT_W+LO_W-1:LO_W];
    end
  end

  reg [HI_W+CNT_W-1:0] hi_sum[0:LINES-1];
  reg [HI_W+CNT_W-1:0] hi_sum_next[0:LINES-1];

  always @(*) begin : message_high
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      hi_sum[i] = {{CNT_W{1'b0}}, ms1_hi_reg[i]} + {{HI_W{1'b0}}, ms1_up_reg[i]}
          + {{(HI_W + CNT_W - 1) {1'b0}}, ms1_lo_reg[i][LO_W]};
      hi_sum_next[i] = {{CNT_W{1'b0}}, ms1_hi_reg[i]} + {{HI_W{1'b0}}, ms1_up_reg[i]}
          + {{(HI_W + CNT_W - 1) {1'b0}}, ms1_lo_next_reg[i][LO_W]};
    end
  end

  reg [SEQ_W-1:0] ms2_seq_reg [0:LINES-1];
  reg [SEQ_W-1:0] ms2_next_reg[0:LINES-1];

  always @(posedge clk) begin : message_full
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      ms2_seq_reg[i]  <= {hi_sum[i][HI_W-1:0], ms1_lo_reg[i][LO_W-1:0]};
      ms2_next_reg[i] <= {hi_sum_next[i][HI_W-1:0], ms1_lo_next_reg[i][LO_W-1:0]};
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_out
      assign early_pkt[g] = in1_pkt[g];
      assign early_seq[g*SEQ_W+:SEQ_W] = in1_seq[g];
      assign near_pkt[g] = in2_pkt[g];
      assign dec_valid[g] = in3_valid_reg[g];
      assign dec_data[g*EV_W+:EV_W] = in3_data_reg[g];
      assign dec_seq[g*SEQ_W+:SEQ_W] = ms2_seq_reg[g];
      assign dec_seq_next[g*SEQ_W+:SEQ_W] = ms2_next_reg[g];
    end
    for (g = 0; g < LINES * REFS; g = g + 1) begin : g_rel
      assign dec_rel[g*REL_W+:REL_W] = pm2_rel_reg[g];
    end
  endgenerate

endmodule
