// Join crossbar from every port to every bank queue, in exact arrival order per bank.
`include "atk_defs.vh"

module atk_join_xbar #(
    parameter integer NUM_PORTS = 8,
    parameter integer NUM_BANKS = 8
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [           NUM_PORTS-1:0] s_jop_valid,
    output wire [           NUM_PORTS-1:0] s_jop_ready,
    input  wire [NUM_PORTS*`ATK_JOP_W-1:0] s_jop_data,
    input  wire [           NUM_PORTS-1:0] s_rjop_valid,
    output wire [           NUM_PORTS-1:0] s_rjop_ready,
    input  wire [NUM_PORTS*`ATK_JOP_W-1:0] s_rjop_data,
    output wire [           NUM_BANKS-1:0] m_jop_valid,
    input  wire [           NUM_BANKS-1:0] m_jop_ready,
    output wire [NUM_BANKS*`ATK_JOP_W-1:0] m_jop_data
);

  localparam integer JOP_W = `ATK_JOP_W;
  localparam integer PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam integer QUEUE_AW = $clog2(2 * NUM_PORTS);
  localparam integer QUEUE_DEPTH = 1 << QUEUE_AW;  // per bank
  localparam integer COUNT_W = QUEUE_AW + 1;
  localparam [COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[COUNT_W-1:0];
  localparam [PORT_W:0] PORT_COUNT = NUM_PORTS[PORT_W:0];

  genvar p;
  integer i;
  integer j;
  integer b;

  // SOURCE MERGE AND INPUT SLICE
  // Live is offered first. Replay is taken only in a cycle without a live
  // operation, because a held copy carries an older time and must not delay
  // the live path.
  wire [NUM_PORTS-1:0] in_valid;
  wire [NUM_PORTS-1:0] in_ready;
  wire [NUM_PORTS-1:0] src_valid;
  wire [NUM_PORTS*JOP_W-1:0] src_data;
  reg [NUM_PORTS-1:0] src_take;  // admitted this cycle

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_src
      wire [JOP_W-1:0] merged_data;

      assign in_valid[p] = s_jop_valid[p] | s_rjop_valid[p];
      assign merged_data = s_jop_valid[p] ? s_jop_data[p*JOP_W+:JOP_W] : s_rjop_data[p*JOP_W+:JOP_W];
      assign s_jop_ready[p] = in_ready[p];
      assign s_rjop_ready[p] = in_ready[p] & ~s_jop_valid[p];

      atk_skid #(
          .WIDTH(JOP_W)
      ) u_slice (
          .clk    (clk),
          .rst    (rst),
          .s_valid(in_valid[p]),
          .s_ready(in_ready[p]),
          .s_data (merged_data),
          .m_valid(src_valid[p]),
          .m_ready(src_take[p]),
          .m_data (src_data[p*JOP_W+:JOP_W])
      );
    end
  endgenerate

  // BANK QUEUE STATE
  reg [JOP_W-1:0] queue_mem[0:NUM_BANKS*QUEUE_DEPTH-1];
  reg [QUEUE_AW-1:0] wr_ptr_reg[0:NUM_BANKS-1];
  reg [QUEUE_AW-1:0] rd_ptr_reg[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_BANKS-1];
  reg [PORT_W-1:0] priority_reg[0:NUM_BANKS-1];

  // ADMISSION
  // Every source asks for the bank in its operation. A bank admits as many
  // requesters as it has free entries, counting from its priority pointer
  // round the ring of sources. The admitted ones are written in ascending
  // source order, so two copies of one key in one cycle keep source order.
  // verilator lint_off UNUSEDSIGNAL
  reg [JOP_W-1:0] src_op;  // only the bank field is read here
  reg [`ATK_BANK_W-1:0] bank_field;  // upper bits zero in smaller builds
  // verilator lint_on UNUSEDSIGNAL
  reg [BANK_W-1:0] src_bank[0:NUM_PORTS-1];
  reg [QUEUE_AW-1:0] src_slot[0:NUM_PORTS-1];
  reg [NUM_PORTS-1:0] request[0:NUM_BANKS-1];
  reg [NUM_PORTS-1:0] admit[0:NUM_BANKS-1];
  reg [PORT_W-1:0] priority_next[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] admit_count[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] free_count;
  reg [COUNT_W-1:0] rank;
  reg [PORT_W:0] distance_i;
  reg [PORT_W:0] distance_j;
  reg [PORT_W:0] denied_distance;

  always @* begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      src_op = src_data[i*JOP_W+:JOP_W];
      bank_field = src_op[`ATK_JOP_BANK];
      src_bank[i] = bank_field[BANK_W-1:0];
    end

    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        request[b][i] = src_valid[i] & (src_bank[i] == b[BANK_W-1:0]);
      end
    end

    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      free_count = QUEUE_FULL - count_reg[b];
      admit[b] = {NUM_PORTS{1'b0}};
      priority_next[b] = priority_reg[b];
      denied_distance = PORT_COUNT;
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        distance_i = {1'b0, i[PORT_W-1:0]} - {1'b0, priority_reg[b]};
        if (i[PORT_W-1:0] < priority_reg[b]) distance_i = distance_i + PORT_COUNT;
        rank = {COUNT_W{1'b0}};
        for (j = 0; j < NUM_PORTS; j = j + 1) begin
          distance_j = {1'b0, j[PORT_W-1:0]} - {1'b0, priority_reg[b]};
          if (j[PORT_W-1:0] < priority_reg[b]) distance_j = distance_j + PORT_COUNT;
          if (request[b][j] && distance_j < distance_i) rank = rank + 1'b1;
        end
        admit[b][i] = request[b][i] & (rank < free_count);
        if (request[b][i] && !admit[b][i] && distance_i < denied_distance) begin
          denied_distance  = distance_i;
          priority_next[b] = i[PORT_W-1:0];
        end
      end
    end

    // queue positions in ascending source order
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      admit_count[b] = {COUNT_W{1'b0}};
    end
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      src_slot[i] = {QUEUE_AW{1'b0}};
      src_take[i] = 1'b0;
    end
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (admit[b][i]) begin
          src_take[i] = 1'b1;
          src_slot[i] = wr_ptr_reg[b] + admit_count[b][QUEUE_AW-1:0];
          admit_count[b] = admit_count[b] + 1'b1;
        end
      end
    end
  end

  // QUEUE UPDATE
  wire [NUM_BANKS-1:0] pop = m_jop_valid & m_jop_ready;

  always @(posedge clk) begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (src_take[i]) begin
        queue_mem[{src_bank[i], src_slot[i]}] <= src_data[i*JOP_W+:JOP_W];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (rst) begin
        wr_ptr_reg[b]   <= {QUEUE_AW{1'b0}};
        rd_ptr_reg[b]   <= {QUEUE_AW{1'b0}};
        count_reg[b]    <= {COUNT_W{1'b0}};
        priority_reg[b] <= {PORT_W{1'b0}};
      end else begin
        wr_ptr_reg[b]   <= wr_ptr_reg[b] + admit_count[b][QUEUE_AW-1:0];
        rd_ptr_reg[b]   <= rd_ptr_reg[b] + {{(QUEUE_AW - 1) {1'b0}}, pop[b]};
        count_reg[b]    <= count_reg[b] + admit_count[b] - {{(COUNT_W - 1) {1'b0}}, pop[b]};
        priority_reg[b] <= priority_next[b];
      end
    end
  end

  // BANK OUTPUTS
  genvar q;
  generate
    for (q = 0; q < NUM_BANKS; q = q + 1) begin : g_out
      localparam [BANK_W-1:0] BANK_ID = q;

      assign m_jop_valid[q] = (count_reg[q] != {COUNT_W{1'b0}});
      assign m_jop_data[q*JOP_W+:JOP_W] = queue_mem[{BANK_ID, rd_ptr_reg[q]}];
    end
  endgenerate

endmodule
