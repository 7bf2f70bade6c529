// First-word fall-through FIFO on a RAM wrapper with a registered output stage.
module atk_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // Entries sit in the two output registers, in one read in flight, or in
  // the RAM. The RAM only fills while the output registers and the read in
  // flight hold two entries, so it needs DEPTH-2 words. A FIFO of depth 2
  // has no RAM at all.
  localparam integer RAM_DEPTH = (DEPTH > 4) ? DEPTH - 2 : 2;
  localparam integer RAM_AW = $clog2(RAM_DEPTH);
  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = RAM_DEPTH - 1;
  localparam [RAM_AW-1:0] LAST_ADDR = LAST_INDEX[RAM_AW-1:0];
  localparam [CW-1:0] FULL_COUNT = DEPTH[CW-1:0];

  // STATE
  reg  [RAM_AW-1:0] wr_ptr_reg;
  reg  [RAM_AW-1:0] rd_ptr_reg;
  reg  [    CW-1:0] ram_count_reg;
  reg               rd_pending_reg;
  reg  [       1:0] out_count_reg;
  reg               m_valid_reg;
  reg  [ WIDTH-1:0] head_reg;
  reg  [ WIDTH-1:0] tail_reg;
  reg  [    CW-1:0] count_reg;
  reg               s_ready_reg;

  wire [ WIDTH-1:0] ram_rd_data;

  wire              push = s_valid & s_ready_reg;
  wire              pop = m_valid_reg & m_ready;

  // Output occupancy after the pop, counting the read that lands now.
  wire [       1:0] out_held = out_count_reg - {1'b0, pop} + {1'b0, rd_pending_reg};

  wire              ram_empty = (ram_count_reg == {CW{1'b0}});
  wire              issue = ~ram_empty & (out_held < 2'd2);
  wire              bypass = push & ram_empty & (out_held < 2'd2);
  wire              ram_write = push & ~bypass;

  // STORAGE
  generate
    if (DEPTH > 2) begin : g_ram
      atk_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(RAM_DEPTH)
      ) ram (
          .clk    (clk),
          .wr_en  (ram_write),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data),
          .rd_en  (issue),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );
    end else begin : g_no_ram
      // Every push bypasses to the output registers.
      assign ram_rd_data = {WIDTH{1'b0}};
    end
  endgenerate

  // OUTPUT REGISTERS
  reg [WIDTH-1:0] head_next;
  reg [WIDTH-1:0] tail_next;
  reg [      1:0] out_count_next;

  always @* begin
    head_next      = head_reg;
    tail_next      = tail_reg;
    out_count_next = out_count_reg;

    if (pop) begin
      head_next      = tail_reg;
      out_count_next = out_count_next - 2'd1;
    end

    if (rd_pending_reg) begin
      if (out_count_next == 2'd0) begin
        head_next = ram_rd_data;
      end else begin
        tail_next = ram_rd_data;
      end
      out_count_next = out_count_next + 2'd1;
    end

    if (bypass) begin
      if (out_count_next == 2'd0) begin
        head_next = s_data;
      end else begin
        tail_next = s_data;
      end
      out_count_next = out_count_next + 2'd1;
    end
  end

  // COUNTS
  reg [CW-1:0] count_next;
  reg [CW-1:0] ram_count_next;

  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end

    ram_count_next = ram_count_reg;
    if (ram_write && !issue) begin
      ram_count_next = ram_count_reg + 1'b1;
    end else if (issue && !ram_write) begin
      ram_count_next = ram_count_reg - 1'b1;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {RAM_AW{1'b0}};
      rd_ptr_reg     <= {RAM_AW{1'b0}};
      ram_count_reg  <= {CW{1'b0}};
      rd_pending_reg <= 1'b0;
      out_count_reg  <= 2'd0;
      m_valid_reg    <= 1'b0;
      count_reg      <= {CW{1'b0}};
      s_ready_reg    <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ADDR) ? {RAM_AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (issue) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ADDR) ? {RAM_AW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      ram_count_reg  <= ram_count_next;
      rd_pending_reg <= issue;
      out_count_reg  <= out_count_next;
      m_valid_reg    <= (out_count_next != 2'd0);
      count_reg      <= count_next;
      s_ready_reg    <= (count_next != FULL_COUNT);
    end
  end

  always @(posedge clk) begin
    head_reg <= head_next;
    tail_reg <= tail_next;
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = head_reg;
  assign count   = count_reg;

endmodule
