module atk_ring_dma_chk (
    input logic         clk,
    input logic         rst,
    input logic         axi_rst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [127:0] ring_prod,
    input logic [  3:0] ring_error,
    input logic [  3:0] ring_error_set,
    input logic [  3:0] ring_open,
    input logic [ 31:0] reserve_reg   [0:3],
    input logic [ 31:0] prod_reg      [0:3],
    input logic [ 31:0] cons_reg      [0:3],
    input logic [ 31:0] mask_reg      [0:3],
    input logic         draining,
    input logic         aw_valid,
    input logic         bursts_agree,
    input logic         core_idle,
    input logic [  5:0] inflight_reg  [0:3],
    input logic [  3:0] take_ring,
    input logic [ 31:0] dma_queued
);

  // CYCLES SINCE RESET
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

  // HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (axi_rst)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (axi_rst)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ));

  // QUIET IN AXI_RST
  a_quiet_in_axi_rst :
  assert property (@(posedge clk) axi_rst |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // The core counts the bursts the stage holds, so it can fail exactly those
  // when axi_rst removes them. The drain flag is a register, so it is sampled
  // in the antecedent rather than used to disable.
  a_bursts_agree :
  assert property (@(posedge clk) !rst && !axi_rst && !draining |-> bursts_agree);

  a_axi_rst_forgets :
  assert property (@(posedge clk) disable iff (rst) axi_rst |=> core_idle);

  // BURST SHAPE
  a_burst_len :
  assert property (@(posedge clk) disable iff (axi_rst) m_axi_awvalid |-> m_axi_awlen <= 8'd15);

  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (axi_rst)
    m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 4'd0}) < 13'h1000);

  a_strobe_whole :
  assert property (@(posedge clk) disable iff (axi_rst)
    m_axi_wvalid |-> (m_axi_wstrb == 16'hFFFF) || (m_axi_wstrb == 16'h0000));

  // WLAST against the lengths taken on AW
  logic [7:0] length_q[$];
  logic [7:0] beat;

  always @(posedge clk) begin
    if (axi_rst) begin
      length_q.delete();
      beat <= 8'd0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) length_q.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        a_w_after_aw : assert (length_q.size() > 0);
        if (length_q.size() > 0) begin
          a_wlast_place : assert (m_axi_wlast == (beat == length_q[0]));
          if (beat == length_q[0]) begin
            void'(length_q.pop_front());
            beat <= 8'd0;
          end else begin
            beat <= beat + 8'd1;
          end
        end
      end
    end
  end

  // NO NEW BURST WHILE AN OLD ONE DRAINS
  a_no_issue_in_drain :
  assert property (@(posedge clk) disable iff (axi_rst) draining |-> !$rose(aw_valid));

  // RING INDICES
  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_ring
      logic [31:0] prod_prev;

      // Records in flight never pass a consumer that trails the producer.
      a_reserve_bound :
      assert property (@(posedge clk) disable iff (rst)
        (prod_reg[r] - cons_reg[r]) <= (mask_reg[r] + 32'd1) |->
          (reserve_reg[r] - cons_reg[r]) <= (mask_reg[r] + 32'd1));

      a_prod_behind_reserve :
      assert property (@(posedge clk) disable iff (rst)
        (reserve_reg[r] - prod_reg[r]) <= (mask_reg[r] + 32'd1));

      a_error_closes :
      assert property (@(posedge clk) disable iff (rst) ring_error[r] |-> !ring_open[r]);

      a_error_set_pulse :
      assert property (@(posedge clk) disable iff (rst) ring_error_set[r] |-> ring_error[r]);

      // A ring closes when its queue fills, so a take never overflows it.
      a_queue_never_overflows :
      assert property (@(posedge clk) disable iff (rst)
        take_ring[r] |-> dma_queued[r*8+:8] < 8'd16);

      a_lost_burst_error :
      assert property (@(posedge clk) disable iff (rst)
        axi_rst && (inflight_reg[r] != '0) |=> ring_error[r]);

      // The producer moves by at most one burst a cycle.
      always @(posedge clk) begin
        // The producer drops to zero at rst, so the step from before it is not checked.
        if (!rst && since_reset >= 1) begin
          a_prod_step : assert ((ring_prod[r*32+:32] - prod_prev) <= 32'd8);
        end
        prod_prev <= ring_prod[r*32+:32];
      end
    end
  endgenerate

endmodule

bind atk_ring_dma atk_ring_dma_chk ring_dma_chk (
    .clk           (clk),
    .rst           (rst),
    .axi_rst       (axi_rst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .ring_prod     (ring_prod),
    .ring_error    (ring_error),
    .ring_error_set(ring_error_set),
    .ring_open     (ring_open),
    .reserve_reg   (reserve_reg),
    .prod_reg      (prod_reg),
    .cons_reg      (cons_reg),
    .mask_reg      (mask_reg),
    .draining      (draining),
    .aw_valid      (aw_valid),
    .bursts_agree  (outstanding_reg == axi.pending_reg + axi.b_valid_reg),
    .core_idle     (outstanding_reg == 0 && w_jobs_reg == 0 && buf_count_reg == 0),
    .inflight_reg  (inflight_reg),
    .take_ring     (take_ring),
    .dma_queued    (dma_queued)
);
