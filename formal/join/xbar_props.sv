// Crossbar proof harness at two ports and two banks.
`include "atk_defs.vh"

module xbar_props (
    input logic       clk,
    input logic [1:0] s_jop_valid,
    input logic [1:0] want_bank,  // bank of the next op
    input logic [1:0] m_jop_ready,
    input logic       all_ready_in  // taken once: banks never hold back
);
  localparam int NUM_PORTS = 2;
  localparam int NUM_BANKS = 2;
  localparam int JOP_W = `ATK_JOP_W;
  localparam int WAIT_BOUND = NUM_PORTS + 2;

  logic all_ready;

  logic                       rst = 1'b1;
  logic [      NUM_PORTS-1:0] s_jop_ready;
  logic [NUM_PORTS*JOP_W-1:0] s_jop_data;
  logic [      NUM_BANKS-1:0] m_jop_valid;
  logic [NUM_BANKS*JOP_W-1:0] m_jop_data;

  always_ff @(posedge clk) begin
    rst <= 1'b0;
    if (rst) all_ready <= all_ready_in;
  end

  atk_join_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
      .clk        (clk),
      .rst        (rst),
      .s_jop_valid(s_jop_valid),
      .s_jop_ready(s_jop_ready),
      .s_jop_data (s_jop_data),
      .m_jop_valid(m_jop_valid),
      .m_jop_ready(m_jop_ready),
      .m_jop_data (m_jop_data)
  );

  // TAGGED SOURCES
  // Every operation carries its port and its number among the operations
  // that port sent to the same bank, so the bank side can check order, loss
  // and duplication exactly.
  logic [7:0] sent[NUM_PORTS][NUM_BANKS];
  logic [7:0] seen[NUM_PORTS][NUM_BANKS];
  logic [NUM_PORTS-1:0] held_valid;
  logic [NUM_PORTS-1:0] held_bank;
  logic [NUM_PORTS-1:0] live_bank;
  logic [3:0] wait_count[NUM_PORTS];  // stops at 15
  logic [JOP_W-1:0] out_op[NUM_BANKS];

  always_comb for (int b = 0; b < NUM_BANKS; b++) out_op[b] = m_jop_data[b*JOP_W+:JOP_W];

  function automatic logic [JOP_W-1:0] tag(int port, int bank, logic [7:0] number);
    logic [JOP_W-1:0] op = '0;
    op[7:0] = number;
    op[9] = port[0];
    op[`ATK_JOP_BANK] = 3'(bank);
    return op;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      live_bank[p] = held_valid[p] ? held_bank[p] : want_bank[p];
      s_jop_data[p*JOP_W+:JOP_W] = tag(p, live_bank[p], sent[p][live_bank[p]]);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst) begin
        held_valid[p] <= 1'b0;
        wait_count[p] <= 4'd0;
        for (int b = 0; b < NUM_BANKS; b++) sent[p][b] <= 8'd0;
      end else begin
        held_valid[p] <= s_jop_valid[p] && !s_jop_ready[p];
        held_bank[p] <= live_bank[p];
        if (s_jop_valid[p] && s_jop_ready[p]) sent[p][live_bank[p]] <= sent[p][live_bank[p]] + 8'd1;
        if (!s_jop_valid[p] || s_jop_ready[p]) wait_count[p] <= 4'd0;
        else if (wait_count[p] != 4'd15) wait_count[p] <= wait_count[p] + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rst) begin
          seen[p][b] <= 8'd0;
        end else if (m_jop_valid[b] && m_jop_ready[b] && out_op[b][9] == p[0]) begin
          seen[p][b] <= seen[p][b] + 8'd1;
        end
      end
    end
  end

  // ASSUMPTIONS
  // Sources keep valid until ready, as AXI-Stream requires.
  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (held_valid[p]) assume (s_jop_valid[p]);
      end
      if (all_ready) assume (&m_jop_ready);
    end
  end

  // PROPERTIES
  // Checked every step on the values of that step.
  always_comb begin
    if (!rst) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (m_jop_valid[b]) begin
          // right bank, next number of its port: in order, none lost or doubled
          assert (out_op[b][`ATK_JOP_BANK] == 3'(b));
          assert (out_op[b][7:0] == seen[out_op[b][9]][b]);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (all_ready) assert (wait_count[p] <= 4'(WAIT_BOUND));
      end
    end
  end
endmodule
