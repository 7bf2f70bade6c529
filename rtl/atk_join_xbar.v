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
    output wire [           NUM_BANKS-1:0] m_jop_valid,
    input  wire [           NUM_BANKS-1:0] m_jop_ready,
    output wire [NUM_BANKS*`ATK_JOP_W-1:0] m_jop_data
);

  localparam integer JOP_W = `ATK_JOP_W;
  localparam integer BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam integer QUEUE_AW = $clog2(2 * NUM_PORTS);
  localparam integer QUEUE_DEPTH = 1 << QUEUE_AW;  // per bank
  localparam integer COUNT_W = QUEUE_AW + 1;
  localparam [COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[COUNT_W-1:0];

  genvar p;
  genvar q;

  // INPUT SLICES
  // The bank is decoded ahead of the slice and travels beside the operation
  // as a one-hot select, which keeps the decode out of the admission path.
  wire [NUM_PORTS-1:0] src_valid;
  wire [NUM_PORTS*JOP_W-1:0] src_data;
  wire [NUM_PORTS*NUM_BANKS-1:0] src_select;
  wire [NUM_PORTS-1:0] src_take;  // admitted this cycle

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_src
      // verilator lint_off UNUSEDSIGNAL
      wire [JOP_W-1:0] op = s_jop_data[p*JOP_W+:JOP_W];  // only the bank field is read here
      wire [`ATK_BANK_W-1:0] bank_field = op[`ATK_JOP_BANK];  // upper bits zero in smaller builds
      // verilator lint_on UNUSEDSIGNAL
      wire [BANK_W-1:0] bank = bank_field[BANK_W-1:0];
      wire [NUM_BANKS-1:0] select = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << bank;

      atk_skid #(
          .WIDTH(NUM_BANKS + JOP_W)
      ) u_slice (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_jop_valid[p]),
          .s_ready(s_jop_ready[p]),
          .s_data ({select, op}),
          .m_valid(src_valid[p]),
          .m_ready(src_take[p]),
          .m_data ({src_select[p*NUM_BANKS+:NUM_BANKS], src_data[p*JOP_W+:JOP_W]})
      );
    end
  endgenerate

  // BANK QUEUES
  // Each bank owns its queue array, so no array holds more than
  // 2 x NUM_PORTS operations.
  wire [NUM_BANKS*NUM_PORTS-1:0] admit_flat;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_take
      wire [NUM_BANKS-1:0] admit_by_bank;
      for (q = 0; q < NUM_BANKS; q = q + 1) begin : g_bit
        assign admit_by_bank[q] = admit_flat[q*NUM_PORTS+p];
      end
      assign src_take[p] = |admit_by_bank;
    end

    for (q = 0; q < NUM_BANKS; q = q + 1) begin : g_bank
      reg [JOP_W-1:0] queue_mem[0:QUEUE_DEPTH-1];
      reg [QUEUE_AW-1:0] wr_ptr_reg;
      reg [QUEUE_AW-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] free_reg;
      reg [NUM_PORTS-1:0] lead_reg;  // sources at or after the priority pointer

      reg [NUM_PORTS-1:0] request;
      reg [NUM_PORTS-1:0] admit;
      reg [NUM_PORTS-1:0] denied;
      reg [NUM_PORTS-1:0] first_denied;
      reg [NUM_PORTS-1:0] lead_next;
      reg [COUNT_W-1:0] rank;
      reg [COUNT_W-1:0] below_count;
      reg [COUNT_W-1:0] admit_count;
      reg [QUEUE_AW*NUM_PORTS-1:0] slot;
      reg [COUNT_W-1:0] count_next;
      reg [COUNT_W-1:0] free_next;
      wire pop = m_jop_valid[q] & m_jop_ready[q];
      integer i;
      integer j;
      integer e;

      // ADMISSION
      // The bank admits as many requesters as it has free entries, counting
      // round the ring of sources from its priority pointer. The pointer is
      // kept as a mask of the sources at or after it, so the ring order of
      // two sources is a few gates instead of two subtractions.
      always @* begin
        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          request[i] = src_valid[i] & src_select[i*NUM_BANKS+q];
        end

        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          rank = {COUNT_W{1'b0}};
          for (j = 0; j < NUM_PORTS; j = j + 1) begin
            if (j != i && request[j] &&
                ((lead_reg[j] && !lead_reg[i]) || (lead_reg[j] == lead_reg[i] && j < i))) begin
              rank = rank + 1'b1;
            end
          end
          admit[i] = request[i] & (rank < free_reg);
        end

        // next pointer: the first refused source in ring order
        denied = request & ~admit;
        first_denied = ((denied & lead_reg) != {NUM_PORTS{1'b0}}) ? (denied & lead_reg) : denied;
        lead_next = lead_reg;
        if (denied != {NUM_PORTS{1'b0}}) begin
          for (i = 0; i < NUM_PORTS; i = i + 1) begin
            lead_next[i] = |(first_denied & ({NUM_PORTS{1'b1}} >> (NUM_PORTS - 1 - i)));
          end
        end

        // queue positions in ascending source order, each count on its own
        // so they form a tree rather than a chain
        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          below_count = {COUNT_W{1'b0}};
          for (j = 0; j < i; j = j + 1) begin
            below_count = below_count + {{(COUNT_W - 1) {1'b0}}, admit[j]};
          end
          slot[i*QUEUE_AW+:QUEUE_AW] = wr_ptr_reg + below_count[QUEUE_AW-1:0];
        end
        admit_count = {COUNT_W{1'b0}};
        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          admit_count = admit_count + {{(COUNT_W - 1) {1'b0}}, admit[i]};
        end
        count_next = count_reg + admit_count - {{(COUNT_W - 1) {1'b0}}, pop};
        free_next  = free_reg - admit_count + {{(COUNT_W - 1) {1'b0}}, pop};
      end

      assign admit_flat[q*NUM_PORTS+:NUM_PORTS] = admit;

      // QUEUE UPDATE
      always @(posedge clk) begin
        for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
          for (i = 0; i < NUM_PORTS; i = i + 1) begin
            if (admit[i] && slot[i*QUEUE_AW+:QUEUE_AW] == e[QUEUE_AW-1:0]) begin
              queue_mem[e] <= src_data[i*JOP_W+:JOP_W];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {QUEUE_AW{1'b0}};
          rd_ptr_reg <= {QUEUE_AW{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
          free_reg   <= QUEUE_FULL;
          lead_reg   <= {NUM_PORTS{1'b1}};
        end else begin
          wr_ptr_reg <= wr_ptr_reg + admit_count[QUEUE_AW-1:0];
          rd_ptr_reg <= rd_ptr_reg + {{(QUEUE_AW - 1) {1'b0}}, pop};
          count_reg  <= count_next;
          free_reg   <= free_next;
          lead_reg   <= lead_next;
        end
      end

      // OUTPUT
      assign m_jop_valid[q] = (count_reg != {COUNT_W{1'b0}});
      assign m_jop_data[q*JOP_W+:JOP_W] = queue_mem[rd_ptr_reg];
    end
  endgenerate

endmodule
