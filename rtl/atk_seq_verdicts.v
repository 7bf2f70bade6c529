// Message verdicts of one feed's sequencer against the state at the start of the cycle.
`include "atk_defs.vh"

module atk_seq_verdicts #(
    parameter integer REL_W  = 20,
    parameter integer WIDE_W = 24
) (
    input wire [2:0] msg,
    input wire [3*`ATK_CNT16_W-1:0] index,
    input wire [3*REL_W-1:0] base,  // first number minus expected, per line
    input wire [9*REL_W-1:0] distance,  // first number of a line minus another's
    input wire [2:0] current,
    input wire [2:0] open,
    input wire [3*`ATK_CNT16_W-1:0] count,
    input wire owner_valid,
    input wire [1:0] owner_line,
    input wire [REL_W-1:0] held_span,  // numbers from expected carried by the held head
    input wire [2:0] claim,  // the owner's message is in the range the held head claims
    input wire [2:0] carried,  // an entry carries the live copy's message
    output reg [5:0] verdict,
    output reg win_valid,
    output reg [1:0] win_line,
    output reg owner_open,
    output reg live_at_expected,
    output reg [2:0] past,  // a live copy runs past the owner or the held head at E
    output reg [3*WIDE_W-1:0] seq_dist  // message number minus expected
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;

  `include "atk_seq_widen.vh"

  reg signed [REL_W-1:0] base_line[0:LINES-1];
  reg signed [REL_W-1:0] dist_line[0:LINES*LINES-1];
  reg [CNT_W-1:0] index_line[0:LINES-1];
  reg [CNT_W-1:0] count_line[0:LINES-1];
  reg signed [WIDE_W-1:0] number[0:LINES-1];
  reg signed [WIDE_W-1:0] owner_margin[0:LINES-1];  // message number minus owner end
  reg less_than[0:LINES*LINES-1];
  reg cand[0:LINES-1];
  reg [1:0] line_verdict[0:LINES-1];

  always @(*) begin : decide
    integer i, j;

    for (i = 0; i < LINES; i = i + 1) begin
      base_line[i] = base[i*REL_W+:REL_W];
      index_line[i] = index[i*CNT_W+:CNT_W];
      count_line[i] = count[i*CNT_W+:CNT_W];
      number[i] = widen(base_line[i]) + widen_count({1'b0, index_line[i]});
      seq_dist[i*WIDE_W+:WIDE_W] = number[i];
    end
    for (i = 0; i < LINES * LINES; i = i + 1) dist_line[i] = distance[i*REL_W+:REL_W];

    owner_open = owner_valid &&
        widen(base_line[owner_line]) + widen_count({1'b0, count_line[owner_line]}) > 0;

    // a hole is not open while a live packet of the current session carries expected
    live_at_expected = 1'b0;
    for (i = 0; i < LINES; i = i + 1) begin
      if (current[i] && open[i] && base_line[i] <= 0 && widen(
              base_line[i]
          ) + widen_count(
              {1'b0, count_line[i]}
          ) > 0)
        live_at_expected = 1'b1;
    end

    for (i = 0; i < LINES; i = i + 1) begin
      owner_margin[i] = widen(dist_line[i*LINES+{30'd0, owner_line}]) +
          widen_count({1'b0, index_line[i]}) - widen_count({1'b0, count_line[owner_line]}) + 1;
      for (j = 0; j < LINES; j = j + 1) begin
        less_than[i*LINES+j] = (i != j) && widen(dist_line[i*LINES+j]) +
            widen_count({1'b0, index_line[i]}) - widen_count({1'b0, index_line[j]}) < 0;
      end
    end

    // candidates
    past = 3'b000;
    for (i = 0; i < LINES; i = i + 1) begin
      cand[i] = 1'b0;
      line_verdict[i] = `ATK_VD_DROP;
      if (msg[i]) begin
        if (!current[i]) begin
          line_verdict[i] = `ATK_VD_DROP;
        end else if (owner_open && {30'd0, owner_line} != i && owner_margin[i] <= 0) begin
          line_verdict[i] = `ATK_VD_DUP;
        end else if (number[i] < 0) begin
          line_verdict[i] = `ATK_VD_DUP;
        end else if (!(owner_open && {30'd0, owner_line} == i) && (number[i] < widen(
                held_span
            ) || carried[i])) begin
          line_verdict[i] = `ATK_VD_DUP;
        end else if (owner_open && {30'd0, owner_line} != i) begin
          line_verdict[i] = `ATK_VD_DROP;
          past[i] = 1'b1;
        end else if (!owner_open && held_span != {REL_W{1'b0}}) begin
          line_verdict[i] = `ATK_VD_DROP;
          past[i] = 1'b1;
        end else begin
          cand[i] = 1'b1;
        end
      end
    end

    // the lowest number wins, the lower line on a tie
    win_valid = cand[0] || cand[1] || cand[2];
    if (cand[0] && (!cand[1] || !less_than[1*LINES+0]) && (!cand[2] || !less_than[2*LINES+0]))
      win_line = 2'd0;
    else if (cand[1] && (!cand[2] || !less_than[2*LINES+1])) win_line = 2'd1;
    else win_line = 2'd2;

    for (i = 0; i < LINES; i = i + 1) begin
      if (cand[i]) begin
        if ({30'd0, win_line} == i) begin
          line_verdict[i] = claim[i] ? `ATK_VD_DUP : `ATK_VD_DELIVER;
        end else if (widen(
                dist_line[i*LINES+{30'd0, win_line}]
            ) + widen_count(
                {1'b0, index_line[i]}
            ) - widen_count(
                {1'b0, count_line[win_line]}
            ) + 1 <= 0) begin
          line_verdict[i] = `ATK_VD_DUP;
        end else begin
          line_verdict[i] = `ATK_VD_DROP;
        end
      end
      verdict[i*2+:2] = line_verdict[i];
    end
  end

endmodule
