module atk_seq_coverage_chk (
    input logic       clk,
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

endmodule

bind atk_seq_coverage atk_seq_coverage_chk u_atk_seq_coverage_chk (
    .clk        (clk),
    .rst        (rst),
    .feed_enable(feed_enable),
    .full       (full),
    .spare_valid(spare_valid),
    .make       (make),
    .crossing   (crossing),
    .first_valid(first_valid_reg)
);
