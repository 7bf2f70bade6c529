// Two-entry FIFO of one source, with a drop flag in place of a ready.
module atk_rec_fifo #(
    parameter integer WIDTH = 258
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_drop,   // s_valid found the FIFO full
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg  [      1:0] count_reg;
  reg  [WIDTH-1:0] head_reg;
  reg  [WIDTH-1:0] tail_reg;

  wire             pop = m_valid && m_ready;
  wire             full = (count_reg == 2'd2) && !pop;
  wire             push = s_valid && !full;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 2'd0;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      head_reg <= (count_reg == 2'd2) ? tail_reg : s_data;
    end else if (push && (count_reg == 2'd0)) begin
      head_reg <= s_data;
    end
    if (push && ((count_reg == 2'd2) || ((count_reg == 2'd1) && !pop))) begin
      tail_reg <= s_data;
    end
  end

  assign s_drop  = s_valid && full;
  assign m_valid = (count_reg != 2'd0);
  assign m_data  = head_reg;

endmodule
