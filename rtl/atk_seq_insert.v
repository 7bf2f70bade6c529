// Registered insert stage of the held index, one entry per line.
`include "atk_defs.vh"

module atk_seq_insert (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    input  wire                      age,
    input  wire [               2:0] new_valid,     // the decision holds the line's packet
    // line ends, and arriving packets that left the index as a passed head
    input  wire [               2:0] end_valid,
    input  wire [3*`ATK_CNT16_W-1:0] end_count,
    input  wire [               2:0] end_trunc,
    input  wire [               2:0] close,
    // line counts, from the cycle after the packet start
    input  wire [3*`ATK_CNT16_W-1:0] line_count,
    // entries for the sorting stage, with this cycle's ends applied
    output wire [               2:0] ins_valid,
    output wire [               2:0] ins_old,
    output wire [3*`ATK_CNT16_W-1:0] ins_count,
    output wire [               2:0] ins_arriving,
    output wire [               2:0] ins_trunc,
    // arriving packet of each line in this stage, the sorting stage or the index
    output wire [               2:0] line_open,
    output wire [               2:0] line_old
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;

  // ENTRIES AND LINES
  // An entry stays one cycle, so it is old only under a session change of
  // that cycle. Its fields are the line's packet registers, which hold from
  // the cycle after the packet start until the line's next start, so only
  // the valid bit comes from the decision.
  reg [LINES-1:0] valid_reg;
  reg [LINES-1:0] open_reg;
  reg [LINES-1:0] old_reg;

  always @(posedge clk) begin : control
    integer l;
    if (rst || clear) begin
      valid_reg <= {LINES{1'b0}};
      open_reg  <= {LINES{1'b0}};
      old_reg   <= {LINES{1'b0}};
    end else begin
      valid_reg <= new_valid;
      for (l = 0; l < LINES; l = l + 1) begin
        if (new_valid[l]) begin
          open_reg[l] <= 1'b1;
          old_reg[l]  <= 1'b0;
        end else begin
          if (end_valid[l] || close[l]) open_reg[l] <= 1'b0;
          if (age) old_reg[l] <= 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      assign ins_valid[g] = valid_reg[g];
      assign ins_old[g] = age;
      assign ins_count[g*CNT_W+:CNT_W] = end_valid[g] ? end_count[g*CNT_W+:CNT_W] :
          line_count[g*CNT_W+:CNT_W];
      assign ins_arriving[g] = !end_valid[g];
      assign ins_trunc[g] = end_valid[g] && end_trunc[g];
      assign line_open[g] = open_reg[g];
      assign line_old[g] = old_reg[g];
    end
  endgenerate

endmodule
