// Bound assertions of the join crossbar.
`include "atk_defs.vh"
module atk_join_xbar_chk #(
    parameter integer NUM_PORTS = 8,
    parameter integer NUM_BANKS = 8,
    parameter integer JOP_W = 127
) (
    input logic                       clk,
    input logic                       rst,
    input logic [      NUM_PORTS-1:0] s_jop_valid,
    input logic [      NUM_PORTS-1:0] s_jop_ready,
    input logic [NUM_PORTS*JOP_W-1:0] s_jop_data,
    input logic [      NUM_BANKS-1:0] m_jop_valid,
    input logic [      NUM_BANKS-1:0] m_jop_ready,
    input logic [NUM_BANKS*JOP_W-1:0] m_jop_data,
    input logic [      NUM_PORTS-1:0] src_valid,
    input logic [      NUM_PORTS-1:0] src_take
);

  // A source at the head of its slice is admitted within NUM_PORTS cycles
  // while every bank takes an op each cycle.
  int unsigned wait_count[NUM_PORTS];
  int unsigned ready_wait[NUM_PORTS];
  logic all_ready;

  assign all_ready = &m_jop_ready;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst || !src_valid[p] || src_take[p] || !all_ready) wait_count[p] <= 0;
      else wait_count[p] <= wait_count[p] + 1;
      if (rst || !s_jop_valid[p] || s_jop_ready[p] || !all_ready) ready_wait[p] <= 0;
      else ready_wait[p] <= ready_wait[p] + 1;
    end
  end

  // PER-BANK ORDER
  // Every operation a bank hands out must be the oldest one still owed to
  // that bank by some port, so each port's operations to a bank leave in
  // their order, none twice and none made up.
  typedef logic [JOP_W-1:0] jop_t;

  jop_t owed[NUM_PORTS][NUM_BANKS][$];
  logic [NUM_BANKS-1:0] out_known;

  function automatic int bank_of(jop_t op);
    return int'(op[`ATK_JOP_BANK]) % NUM_BANKS;
  endfunction

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      out_known[b] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (owed[p][b].size() != 0 && owed[p][b][0] == m_jop_data[b*JOP_W+:JOP_W]) out_known[b] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) owed[p][b].delete();
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (m_jop_valid[b] && m_jop_ready[b]) begin
          automatic bit done = 1'b0;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (!done && owed[p][b].size() != 0 && owed[p][b][0] == m_jop_data[b*JOP_W+:JOP_W]) begin
              void'(owed[p][b].pop_front());
              done = 1'b1;
            end
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_jop_valid[p] && s_jop_ready[p]) begin
          owed[p][bank_of(s_jop_data[p*JOP_W+:JOP_W])].push_back(s_jop_data[p*JOP_W+:JOP_W]);
        end
      end
    end
  end

  genvar p;
  genvar b;
  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_source
      a_input_held :
      assert property (@(posedge clk) disable iff (rst)
          s_jop_valid[p] && !s_jop_ready[p] |=> s_jop_valid[p]);

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (rst) wait_count[p] <= NUM_PORTS);

      // The wait for s_jop_ready itself, two cycles more than at the slice head.
      a_ready_wait :
      assert property (@(posedge clk) disable iff (rst) ready_wait[p] <= NUM_PORTS + 2);

      a_take_needs_valid :
      assert property (@(posedge clk) disable iff (rst) src_take[p] |-> src_valid[p]);
    end

    for (b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_output_held :
      assert property (@(posedge clk) disable iff (rst)
          m_jop_valid[b] && !m_jop_ready[b] |=> m_jop_valid[b] && $stable(m_jop_data[b*JOP_W+:JOP_W]));

      a_bank_order :
      assert property (@(posedge clk) disable iff (rst) m_jop_valid[b] |-> out_known[b]);
    end
  endgenerate

endmodule

bind atk_join_xbar atk_join_xbar_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_BANKS(NUM_BANKS),
    .JOP_W    (`ATK_JOP_W)
) u_join_xbar_chk (
    .clk        (clk),
    .rst        (rst),
    .s_jop_valid(s_jop_valid),
    .s_jop_ready(s_jop_ready),
    .s_jop_data (s_jop_data),
    .m_jop_valid(m_jop_valid),
    .m_jop_ready(m_jop_ready),
    .m_jop_data (m_jop_data),
    .src_valid  (src_valid),
    .src_take   (src_take)
);
