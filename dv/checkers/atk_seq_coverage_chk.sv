module atk_seq_coverage_chk #(
    parameter int DEPTH  = 80,
    parameter int SLOT_W = 7,
    parameter int K_W    = 33
) (
    input logic              clk,
    input logic [DEPTH-1:0]  listed,
    input logic [DEPTH-1:0]  link_valid,
    input logic [SLOT_W-1:0] link [DEPTH],
    input logic [K_W-1:0]    lo   [DEPTH],
    input logic [K_W-1:0]    ends [DEPTH],
    input logic       rst,
    input logic       feed_enable,
    input logic       full,
    input logic [2:0] spare_valid,
    input logic [2:0] make,
    input logic [1:0] crossing,
    input logic [1:0] first_valid
);

  // SLOTS
  // Every interval holds a received number of an early entry, so 80 slots
  // leave each line a spare.
  a_spare_kept :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      rst, 2
  ) && feed_enable && $past(
      feed_enable
  ) && $past(
      feed_enable, 2
  ) |-> !full)
  else $error("atk_seq_coverage_chk: a line has no spare slot");

  a_make_spare :
  assert property (@(posedge clk) disable iff (rst) (make & ~spare_valid) == 3'b000)
  else $error("atk_seq_coverage_chk: a new interval without a spare slot");

  // CROSSINGS
  a_cross_first :
  assert property (@(posedge clk) disable iff (rst) (crossing & ~first_valid) == 2'b00)
  else $error("atk_seq_coverage_chk: R crossed a first interval that is not there");

  // JOINS
  // An interval that reaches the next one has absorbed it.
  always @(posedge clk) begin
    if (!rst) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (listed[slot] && link_valid[slot] && listed[link[slot]] && ends[slot] == lo[link[slot]])
          $error("atk_seq_coverage_chk: slot %0d touches the interval after it", slot);
      end
    end
  end

endmodule

bind atk_seq_coverage atk_seq_coverage_chk #(
    .DEPTH (DEPTH),
    .SLOT_W(SLOT_W),
    .K_W   (K_W)
) u_atk_seq_coverage_chk (
    .clk        (clk),
    .listed     (listed_reg),
    .link_valid (link_valid_reg),
    .link       (link_reg),
    .lo         (lo_reg),
    .ends       (end_reg),
    .rst        (rst),
    .feed_enable(feed_enable),
    .full       (full),
    .spare_valid(spare_valid),
    .make       (make),
    .crossing   (crossing),
    .first_valid(first_valid_reg)
);
