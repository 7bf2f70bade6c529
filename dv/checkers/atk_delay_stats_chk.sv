module atk_delay_stats_chk #(
    parameter int NUM_BANKS = 8,
    parameter int NUM_FEEDS = 32,
    parameter int JS_W      = 40
) (
    input logic                      clk,
    input logic                      rst,
    input logic [     NUM_BANKS-1:0] s_js_valid,
    input logic [     NUM_BANKS-1:0] s_js_ready,
    input logic [NUM_BANKS*JS_W-1:0] s_js_data,
    input logic [     NUM_FEEDS-1:0] s_sk_valid,
    input logic [     NUM_FEEDS-1:0] skew_drop,
    input logic [     NUM_FEEDS-1:0] skew_valid,
    input logic [     NUM_FEEDS-1:0] skew_pop,
    input logic                      s_hrd_valid,
    input logic                      s_hrd_ready,
    input logic                      m_hrd_valid,
    input logic                      init_done,
    input logic                      snapshot,
    input logic                      swap_ready,
    input logic                      swap_idle,
    input logic                      swap,
    input logic                      scrub_active_reg,
    input logic                      scrub_check_reg,
    input logic                      read_busy,
    input logic                      scrub_issue,
    input logic                      host_accept,
    input logic [               2:0] drain_reg
);

  // CYCLES SINCE RESET
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

  a_skew_kept :
  assert property (@(posedge clk) disable iff (rst) skew_drop == '0);

  // The skew grant is registered, so it must still find its FIFO holding a sample.
  a_skew_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (skew_pop & ~skew_valid) == '0);

  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) s_hrd_valid && s_hrd_ready |-> ##3 m_hrd_valid);

  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_hrd_ready);

  // SWAP
  a_swap_after_scrub :
  assert property (@(posedge clk) disable iff (rst)
      swap |-> init_done && !scrub_active_reg && !scrub_check_reg && !read_busy && drain_reg == 3'd0);

  // The histograms swap in the pulse's own cycle, the one the counters take their shadows in.
  a_swap_on_pulse :
  assert property (@(posedge clk) disable iff (rst) swap == snapshot);

  a_pulse_after_ready :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 && snapshot |-> $past(swap_ready));

  a_ready_kept :
  assert property (@(posedge clk) disable iff (rst) swap_ready |=> swap_idle);

  c_ready_dropped_by_read :
  cover property (@(posedge clk) disable iff (rst) swap_idle && host_accept);

  a_frozen_side_after_drain :
  assert property (@(posedge clk) disable iff (rst) (scrub_issue || host_accept) |->
      drain_reg == 3'd0);

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      a_join_hold :
      assert property (@(posedge clk) disable iff (rst)
        s_js_valid[b] && !s_js_ready[b] |=> s_js_valid[b] &&
          $stable(
          s_js_data[b*JS_W+:JS_W]
      ));
    end
  endgenerate

endmodule

bind atk_delay_stats atk_delay_stats_chk #(
    .NUM_BANKS(NUM_BANKS),
    .NUM_FEEDS(NUM_FEEDS),
    .JS_W     (`ATK_JS_W)
) delay_stats_chk (
    .clk             (clk),
    .rst             (rst),
    .s_js_valid      (s_js_valid),
    .s_js_ready      (s_js_ready),
    .s_js_data       (s_js_data),
    .s_sk_valid      (s_sk_valid),
    .skew_drop      (skew_drop),
    .skew_valid      (skew_valid),
    .skew_pop        (skew_pop),
    .s_hrd_valid     (s_hrd_valid),
    .s_hrd_ready     (s_hrd_ready),
    .m_hrd_valid     (m_hrd_valid),
    .init_done       (init_done),
    .snapshot        (snapshot),
    .swap_ready      (swap_ready),
    .swap_idle       (swap_idle),
    .swap            (swap),
    .scrub_active_reg(scrub_active_reg),
    .scrub_check_reg (scrub_check_reg),
    .read_busy       (read_busy),
    .scrub_issue     (scrub_issue),
    .host_accept     (host_accept),
    .drain_reg       (drain_reg)
);
