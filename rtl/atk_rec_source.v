// Source FIFO of the record writer for records that wait as well as records that drop.
module atk_rec_source #(
    parameter integer WIDTH     = 259,
    parameter integer DEPTH     = 2,  // two shared entries plus those kept for waiting records
    parameter integer HANDSHAKE = 0   // the source holds every record until s_ready
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire             s_wait,   // may use the entries above the first two
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_drop,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam integer PTR_W = (DEPTH > 2) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] SHARED = 2;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg  [  WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [COUNT_W-1:0] count_reg;

  // ADMISSION
  // A record that cannot wait sees the FIFO as two entries, as it did before
  // the waiting entries were added. A handshake source sees the same two
  // entries through a ready that depends on the count alone.
  wire               pop = m_valid && m_ready;
  wire [COUNT_W-1:0] count_after_pop = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};
  wire               shared_room = (count_after_pop < SHARED);
  wire               wait_room = (count_after_pop < FULL);
  wire               ready_now = (count_reg < SHARED);
  wire               push = s_valid &&
      ((HANDSHAKE != 0) ? ready_now : (s_wait ? wait_room : shared_room));

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) tail_reg <= (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      if (pop) head_reg <= (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      count_reg <= count_after_pop + {{(COUNT_W - 1) {1'b0}}, push};
    end
  end

  always @(posedge clk) begin
    if (push) entry_reg[tail_reg] <= s_data;
  end

  assign s_ready = ready_now;
  assign s_drop  = s_valid && !push && (HANDSHAKE == 0);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = entry_reg[head_reg];

endmodule
