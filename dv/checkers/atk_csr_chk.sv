// AXI4-Lite and output pulse properties of the CSR block.
module atk_csr_chk (
    input logic        clk,
    input logic        rst,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [ 3:0] cfg_ring_restart,
    input logic        m_hrd_valid,
    input logic        m_hrd_ready,
    input logic [ 6:0] m_hrd_hist,
    input logic [ 6:0] m_hrd_word,
    input logic        snapshot,
    input logic        stats_swap_ready,
    input logic        take_snapshot,
    input logic        snapshot_pending_reg
);

  // OUTSTANDING TRANSFERS
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_count <= aw_count + 1;
      if (s_axil_wvalid && s_axil_wready) w_count <= w_count + 1;
      if (s_axil_bvalid && s_axil_bready) b_count <= b_count + 1;
      if (s_axil_arvalid && s_axil_arready) ar_count <= ar_count + 1;
      if (s_axil_rvalid && s_axil_rready) r_count <= r_count + 1;
    end
  end

  // CYCLES SINCE RESET
  // The snapshot properties look a cycle back, so they wait a cycle after rst.
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1) since_reset <= since_reset + 1;
  end

  // RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_response_idle_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_bvalid && !s_axil_rvalid);

  // SLAVE RESPONSES
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_after_write :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid |-> aw_count > b_count && w_count > b_count);
  a_r_after_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_count > r_count);
  a_one_response :
  assert property (@(posedge clk) disable iff (rst) !(s_axil_bvalid && s_axil_rvalid));
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> s_axil_bresp != 2'b01);
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> s_axil_rresp != 2'b01);
  a_decerr_zero :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && s_axil_rresp == 2'b11 |-> s_axil_rdata == 32'd0);

  // HOST RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // PULSES AND HISTOGRAM REQUEST
  a_snapshot_pulse :
  assert property (@(posedge clk) disable iff (rst) snapshot |=> !snapshot);
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (rst) |cfg_ring_restart |=> cfg_ring_restart == 4'd0);
  a_restart_in_b :
  assert property (@(posedge clk) disable iff (rst) |cfg_ring_restart |-> s_axil_bvalid);
  a_hrd_held :
  assert property (@(posedge clk) disable iff (rst)
      m_hrd_valid && !m_hrd_ready |=> m_hrd_valid && $stable(
      m_hrd_hist
  ) && $stable(
      m_hrd_word
  ));

  // SNAPSHOT HOLD
  a_snapshot_after_ready :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 && snapshot |-> $past(stats_swap_ready));
  a_snapshot_asked :
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 && snapshot |-> snapshot_pending_reg || $past(
      take_snapshot
  ));
  a_take_in_b_or_held :
  assert property (@(posedge clk) disable iff (rst)
      take_snapshot |=> s_axil_bvalid && (snapshot || snapshot_pending_reg));
  a_pending_kept :
  assert property (@(posedge clk) disable iff (rst)
      snapshot_pending_reg && !snapshot |=> snapshot_pending_reg);
  a_pending_first_chance :
  assert property (@(posedge clk) disable iff (rst)
      snapshot_pending_reg && !snapshot && stats_swap_ready |=> snapshot);
  a_pending_ends :
  assert property (@(posedge clk) disable iff (rst)
      snapshot && !take_snapshot |=> !snapshot_pending_reg);

  // COVERAGE
  c_read_write_wait :
  cover property (@(posedge clk) disable iff (rst) s_axil_arvalid && s_axil_awvalid && s_axil_wvalid);
  c_slverr :
  cover property (@(posedge clk) disable iff (rst) s_axil_bvalid && s_axil_bresp == 2'b10);
  c_decerr :
  cover property (@(posedge clk) disable iff (rst) s_axil_rvalid && s_axil_rresp == 2'b11);
  c_snapshot_held :
  cover property (@(posedge clk) disable iff (rst) take_snapshot && !stats_swap_ready);
  c_snapshot_merged :
  cover property (@(posedge clk) disable iff (rst)
      take_snapshot && snapshot_pending_reg && !snapshot);

endmodule

bind atk_csr atk_csr_chk u_atk_csr_chk (
    .clk                 (clk),
    .rst                 (rst),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .cfg_ring_restart    (cfg_ring_restart),
    .m_hrd_valid         (m_hrd_valid),
    .m_hrd_ready         (m_hrd_ready),
    .m_hrd_hist          (m_hrd_hist),
    .m_hrd_word          (m_hrd_word),
    .snapshot            (snapshot),
    .stats_swap_ready    (stats_swap_ready),
    .take_snapshot       (take_snapshot),
    .snapshot_pending_reg(snapshot_pending_reg)
);
