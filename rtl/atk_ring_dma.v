// Record queues, ring indices and AXI4 write bursts of the ring DMA.
`include "atk_defs.vh"

module atk_ring_dma #(
    parameter integer QUEUE_DEPTH = 16,  // records per ring, power of two
    parameter integer MAX_BURSTS  = 4
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   axi_rst,
    // records from the writer
    input  wire                   s_rec_valid,
    input  wire [`ATK_RING_W-1:0] s_rec_ring,
    input  wire [ `ATK_REC_W-1:0] s_rec_data,
    output wire [            3:0] ring_open,
    output reg  [        4*4-1:0] dma_written,
    output reg  [        4*8-1:0] dma_dropped,
    output reg  [        4*8-1:0] dma_queued,   // records in each ring's queue
    // ring registers
    input  wire [       4*64-1:0] cfg_ring_base,
    input  wire [        4*5-1:0] cfg_ring_size_log2,
    input  wire [            3:0] cfg_ring_enable,
    input  wire [            3:0] cfg_ring_restart,
    input  wire [       4*32-1:0] cfg_ring_cons,
    output wire [       4*32-1:0] ring_prod,
    output wire [            3:0] ring_error,
    output reg  [            3:0] ring_error_set,
    // AXI4 master write channels
    output wire [            3:0] m_axi_awid,
    output wire [           63:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [          127:0] m_axi_wdata,
    output wire [           15:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [            3:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready
);

  localparam integer QW = $clog2(QUEUE_DEPTH);
  localparam integer PW = QW + 1;
  localparam [PW-1:0] QUEUE_FULL = QUEUE_DEPTH[PW-1:0];
  localparam integer JOB_AW = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1;
  localparam integer OUT_W = $clog2(MAX_BURSTS + 1);
  localparam [OUT_W-1:0] OUT_LIMIT = MAX_BURSTS[OUT_W-1:0];
  localparam integer JOB_LAST_INDEX = MAX_BURSTS - 1;
  localparam [JOB_AW-1:0] JOB_LAST = JOB_LAST_INDEX[JOB_AW-1:0];
  localparam [4:0] SIZE_MIN = 5'd4;
  localparam [4:0] SIZE_MAX = 5'd20;
  localparam [3:0] BURST_RECORDS = 4'd8;
  localparam [1:0] SETTLE_CYCLES = 2'd3;
  localparam integer FLIGHT_W = $clog2(MAX_BURSTS * BURST_RECORDS + 1);

  integer         r;

  // AXI STAGE
  wire            aw_valid;
  wire            aw_ready;
  wire    [ 63:0] aw_addr;
  wire    [  7:0] aw_len;
  wire            w_valid;
  wire            w_ready;
  wire    [127:0] w_data;
  wire            b_valid;
  wire    [  1:0] b_resp;
  wire            draining;

  atk_ring_dma_axi #(
      .MAX_BURSTS(MAX_BURSTS)
  ) axi (
      .clk          (clk),
      .rst          (rst),
      .axi_rst      (axi_rst),
      .s_aw_valid   (aw_valid),
      .s_aw_ready   (aw_ready),
      .s_aw_addr    (aw_addr),
      .s_aw_len     (aw_len),
      .s_w_valid    (w_valid),
      .s_w_ready    (w_ready),
      .s_w_data     (w_data),
      .m_b_valid    (b_valid),
      .m_b_resp     (b_resp),
      .draining     (draining),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // RING STATE
  reg [      PW-1:0] wr_ptr_reg   [0:3];  // next free queue entry
  reg [      PW-1:0] issue_ptr_reg[0:3];  // first record not yet in a burst
  reg [      PW-1:0] rd_ptr_reg   [0:3];  // next record to send on W
  reg [        31:0] reserve_reg  [0:3];
  reg [        31:0] prod_reg     [0:3];
  reg [        31:0] issue_idx_reg[0:3];  // ring index of the first unissued record
  reg [        31:0] cons_reg     [0:3];
  reg [        31:0] mask_reg     [0:3];  // size - 1
  reg [FLIGHT_W-1:0] inflight_reg [0:3];  // records in bursts not yet answered
  reg [         3:0] error_reg;
  reg [         3:0] restart_reg;
  reg [         3:0] open_reg;
  reg [         1:0] settle_reg   [0:3];

  // SIZE MASKS
  reg [         4:0] size_log2    [0:3];
  always @* begin
    for (r = 0; r < 4; r = r + 1) begin
      size_log2[r] = cfg_ring_size_log2[r*5+:5];
      if (size_log2[r] < SIZE_MIN) begin
        size_log2[r] = SIZE_MIN;
      end else if (size_log2[r] > SIZE_MAX) begin
        size_log2[r] = SIZE_MAX;
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < 4; r = r + 1) begin
      mask_reg[r] <= ~(32'hFFFF_FFFF << size_log2[r]);
      cons_reg[r] <= cfg_ring_cons[r*32+:32];
    end
  end

  // SLOT ADDRESS
  // base + slot * 32 in two halves with a registered carry, recomputed every
  // cycle. A ring waits SETTLE_CYCLES after its issue index moves.
  reg [24:0] offset_reg      [0:3];
  reg [31:0] addr_lo_reg     [0:3];
  reg        carry_reg       [0:3];
  reg [31:0] addr_hi_reg     [0:3];
  reg [31:0] addr_lo_hold_reg[0:3];

  always @(posedge clk) begin
    for (r = 0; r < 4; r = r + 1) begin
      offset_reg[r] <= {issue_idx_reg[r][19:0] & mask_reg[r][19:0], 5'd0};
      {carry_reg[r], addr_lo_reg[r]} <= {1'b0, cfg_ring_base[r*64+:32] & 32'hFFFF_FFE0} +
          {8'd0, offset_reg[r]};
      addr_hi_reg[r] <= cfg_ring_base[r*64+32+:32] + {31'd0, carry_reg[r]};
      addr_lo_hold_reg[r] <= addr_lo_reg[r];
    end
  end

  // BURST SELECTION
  reg  [      3:0] eligible;
  reg  [      3:0] burst_n                             [0:3];
  reg  [   PW-1:0] unissued;
  reg  [      2:0] slot_low;
  reg  [      2:0] page_low;
  reg  [      3:0] limit;

  reg              sel_valid_reg;
  reg  [      1:0] sel_ring_reg;
  reg  [      3:0] sel_n_reg;
  reg  [     63:0] sel_addr_reg;

  reg  [OUT_W-1:0] outstanding_reg;
  wire             aw_fire = sel_valid_reg && aw_ready;

  always @* begin
    for (r = 0; r < 4; r = r + 1) begin
      unissued = wr_ptr_reg[r] - issue_ptr_reg[r];
      limit = BURST_RECORDS;
      if (unissued < {{(PW - 4) {1'b0}}, limit}) begin
        limit = unissued[3:0];
      end
      slot_low = issue_idx_reg[r][2:0];
      if (((issue_idx_reg[r] | 32'd7) & mask_reg[r]) == mask_reg[r]) begin
        if ({1'b0, BURST_RECORDS[2:0] - slot_low} < limit && slot_low != 3'd0) begin
          limit = {1'b0, BURST_RECORDS[2:0] - slot_low};
        end
      end
      page_low = addr_lo_hold_reg[r][7:5];
      if (addr_lo_hold_reg[r][11:8] == 4'hF && page_low != 3'd0) begin
        if ({1'b0, BURST_RECORDS[2:0] - page_low} < limit) begin
          limit = {1'b0, BURST_RECORDS[2:0] - page_low};
        end
      end
      burst_n[r] = limit;
      eligible[r] = (unissued != {PW{1'b0}}) && !error_reg[r] && (settle_reg[r] == 2'd0) &&
          !(sel_valid_reg && (sel_ring_reg == r[1:0]));
    end
  end

  wire [3:0] ring_grant;
  wire ring_grant_valid;
  wire select = !sel_valid_reg && !draining && (outstanding_reg < OUT_LIMIT) && ring_grant_valid;

  atk_rr_arb #(
      .N(4)
  ) ring_arbiter (
      .clk        (clk),
      .rst        (rst),
      .req        (eligible),
      .advance    (select),
      .grant      (ring_grant),
      .grant_valid(ring_grant_valid)
  );

  reg [1:0] grant_index;
  always @* begin
    grant_index = 2'd0;
    for (r = 0; r < 4; r = r + 1) begin
      if (ring_grant[r]) begin
        grant_index = r[1:0];
      end
    end
  end

  // RESPONSES
  reg [1:0] job_ring_mem[0:MAX_BURSTS-1];
  reg [3:0] job_n_mem[0:MAX_BURSTS-1];
  reg [JOB_AW-1:0] out_head_reg;
  reg [JOB_AW-1:0] out_tail_reg;
  wire [1:0] resp_ring = job_ring_mem[out_head_reg];
  wire [3:0] resp_n = job_n_mem[out_head_reg];
  wire resp_ok = (b_resp == 2'b00);
  reg [3:0] fail;

  // A burst chosen for a ring that fails in the same cycle is dropped before
  // it reaches the bus, because its records are discarded with the queue.
  wire sel_cancel = sel_valid_reg && !aw_fire && fail[sel_ring_reg];
  wire sel_blocked = fail[grant_index];

  always @(posedge clk) begin
    if (rst) begin
      sel_valid_reg <= 1'b0;
    end else if (aw_fire || sel_cancel) begin
      sel_valid_reg <= 1'b0;
    end else if (select && !sel_blocked) begin
      sel_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (select && !aw_fire) begin
      sel_ring_reg <= grant_index;
      sel_n_reg    <= burst_n[grant_index];
      sel_addr_reg <= {addr_hi_reg[grant_index], addr_lo_hold_reg[grant_index]};
    end
  end

  assign aw_valid = sel_valid_reg;
  assign aw_addr  = sel_addr_reg;
  assign aw_len   = {3'd0, sel_n_reg, 1'b0} - 8'd1;

  // W DATA
  // The W job list is a second read pointer over the same entries as the
  // response list, so W can run ahead of responses.
  reg [JOB_AW-1:0] w_head_reg;
  reg [3:0] w_count_reg;  // records already read for the head job
  reg [OUT_W-1:0] w_jobs_reg;

  reg [`ATK_REC_W-1:0] buf_mem[0:1];
  reg buf_head_reg;
  reg buf_tail_reg;
  reg [1:0] buf_count_reg;
  reg half_reg;
  reg read_pending_reg;

  wire [1:0] job_ring = job_ring_mem[w_head_reg];
  wire [3:0] job_n = job_n_mem[w_head_reg];
  wire beat_fire = w_valid && w_ready;
  wire buf_pop = beat_fire && half_reg;
  wire              read_issue = (w_jobs_reg != {OUT_W{1'b0}}) &&
      ({1'b0, buf_count_reg} + {2'b0, read_pending_reg} < 3'd2) && !rst;
  wire job_done = read_issue && (w_count_reg + 4'd1 == job_n);

  wire [`ATK_REC_W-1:0] queue_rd_data;
  wire take = s_rec_valid && open_reg[s_rec_ring];

  atk_ram_1r1w #(
      .WIDTH(`ATK_REC_W),
      .DEPTH(4 * QUEUE_DEPTH)
  ) queue (
      .clk    (clk),
      .wr_en  (take),
      .wr_addr({s_rec_ring, wr_ptr_reg[s_rec_ring][QW-1:0]}),
      .wr_data(s_rec_data),
      .rd_en  (read_issue),
      .rd_addr({job_ring, rd_ptr_reg[job_ring][QW-1:0]}),
      .rd_data(queue_rd_data)
  );

  // A read issued in an axi_rst cycle returns after the W state is cleared and
  // is dropped there. read_issue itself is left ungated so that
  // read_pending_reg stays equal to the RAM's read-valid flop, which lets
  // synthesis remove the RAM's 256-bit hold register.
  reg  read_stale_reg;
  wire read_arrive = read_pending_reg && !read_stale_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
      read_stale_reg   <= 1'b0;
    end else begin
      read_pending_reg <= read_issue;
      read_stale_reg   <= axi_rst;
    end
  end

  // axi_rst empties the AXI stage, so every burst handed to it is forgotten
  // here as well, and the beats still owed are never read.
  always @(posedge clk) begin
    if (rst || axi_rst) begin
      w_head_reg    <= {JOB_AW{1'b0}};
      w_count_reg   <= 4'd0;
      buf_head_reg  <= 1'b0;
      buf_tail_reg  <= 1'b0;
      buf_count_reg <= 2'd0;
      half_reg      <= 1'b0;
    end else begin
      if (read_issue) begin
        if (job_done) begin
          w_count_reg <= 4'd0;
          w_head_reg  <= (w_head_reg == JOB_LAST) ? {JOB_AW{1'b0}} : w_head_reg + 1'b1;
        end else begin
          w_count_reg <= w_count_reg + 4'd1;
        end
      end
      if (read_arrive) begin
        buf_tail_reg <= ~buf_tail_reg;
      end
      if (buf_pop) begin
        buf_head_reg <= ~buf_head_reg;
      end
      buf_count_reg <= buf_count_reg + {1'b0, read_arrive} - {1'b0, buf_pop};
      if (beat_fire) begin
        half_reg <= ~half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (read_arrive) begin
      buf_mem[buf_tail_reg] <= queue_rd_data;
    end
  end

  assign w_valid = (buf_count_reg != 2'd0);
  assign w_data  = half_reg ? buf_mem[buf_head_reg][255:128] : buf_mem[buf_head_reg][127:0];

  // JOB LISTS AND OUTSTANDING COUNT
  always @(posedge clk) begin
    if (rst || axi_rst) begin
      out_head_reg    <= {JOB_AW{1'b0}};
      out_tail_reg    <= {JOB_AW{1'b0}};
      outstanding_reg <= {OUT_W{1'b0}};
      w_jobs_reg      <= {OUT_W{1'b0}};
    end else begin
      if (aw_fire) begin
        out_tail_reg <= (out_tail_reg == JOB_LAST) ? {JOB_AW{1'b0}} : out_tail_reg + 1'b1;
      end
      if (b_valid) begin
        out_head_reg <= (out_head_reg == JOB_LAST) ? {JOB_AW{1'b0}} : out_head_reg + 1'b1;
      end
      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, aw_fire} -
          {{(OUT_W - 1) {1'b0}}, b_valid};
      w_jobs_reg <= w_jobs_reg + {{(OUT_W - 1) {1'b0}}, aw_fire} - {{(OUT_W - 1) {1'b0}}, job_done};
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      job_ring_mem[out_tail_reg] <= sel_ring_reg;
      job_n_mem[out_tail_reg]    <= sel_n_reg;
    end
  end

  // RING UPDATE
  reg [      PW-1:0] wr_ptr_next     [0:3];
  reg [      PW-1:0] issue_ptr_next  [0:3];
  reg [      PW-1:0] rd_ptr_next     [0:3];
  reg [         3:0] error_next;
  reg [         3:0] restart_next;
  reg [         3:0] restart_apply;
  reg [         3:0] open_next;
  reg [         7:0] discard         [0:3];
  reg [         3:0] lost;
  reg [FLIGHT_W-1:0] flight_drop;
  reg [         3:0] take_ring;
  reg [         3:0] fire_ring;
  reg [         3:0] resp_ring_hit;
  reg [      PW-1:0] queue_next      [0:3];
  reg [        31:0] fill;
  reg [        31:0] high_mask;
  reg                full_now;
  reg                full_after_take;
  reg                space_ok;

  always @* begin
    for (r = 0; r < 4; r = r + 1) begin
      take_ring[r] = take && (s_rec_ring == r[1:0]);
      fire_ring[r] = aw_fire && (sel_ring_reg == r[1:0]);
      resp_ring_hit[r] = b_valid && (resp_ring == r[1:0]);

      wr_ptr_next[r] = wr_ptr_reg[r] + {{(PW - 1) {1'b0}}, take_ring[r]};
      issue_ptr_next[r] = issue_ptr_reg[r] +
          (fire_ring[r] ? {{(PW - 4) {1'b0}}, sel_n_reg} : {PW{1'b0}});
      rd_ptr_next[r] = rd_ptr_reg[r] + {{(PW - 1) {1'b0}}, read_issue && (job_ring == r[1:0])};

      // An error response stops the ring. Records not yet in a burst are
      // discarded at once, later responses of the ring are only counted.
      // Bursts removed by axi_rst fail together. No response or burst
      // reaches the core in an axi_rst cycle, so the two never meet.
      lost[r] = axi_rst && (inflight_reg[r] != {FLIGHT_W{1'b0}});
      fail[r] = !error_reg[r] && ((resp_ring_hit[r] && !resp_ok) || lost[r]);
      flight_drop = {FLIGHT_W{1'b0}};
      if (lost[r]) begin
        flight_drop = inflight_reg[r];
      end else if (resp_ring_hit[r] && (error_reg[r] || !resp_ok)) begin
        flight_drop = {{(FLIGHT_W - 4) {1'b0}}, resp_n};
      end
      if (axi_rst) begin
        rd_ptr_next[r] = issue_ptr_next[r];
      end

      error_next[r] = error_reg[r];
      discard[r] = {{(8 - FLIGHT_W) {1'b0}}, flight_drop};
      if (fail[r]) begin
        error_next[r] = 1'b1;
        discard[r] = discard[r] + {{(8 - PW) {1'b0}}, wr_ptr_next[r] - issue_ptr_next[r]};
        wr_ptr_next[r] = issue_ptr_next[r];
      end

      // A restart waits until the ring has nothing queued or in flight.
      restart_next[r] = restart_reg[r] || cfg_ring_restart[r];
      restart_apply[r] = restart_reg[r] && (inflight_reg[r] == {FLIGHT_W{1'b0}}) &&
          (wr_ptr_reg[r] == issue_ptr_reg[r]) && !resp_ring_hit[r] && !fire_ring[r] &&
          !take_ring[r] && !(sel_valid_reg && (sel_ring_reg == r[1:0]));
      if (restart_apply[r]) begin
        restart_next[r] = cfg_ring_restart[r];
        error_next[r]   = 1'b0;
      end

      // Room for one more record after this cycle. The consumer copy lags the
      // register by a cycle, which only makes the ring look fuller.
      fill = reserve_reg[r] - cons_reg[r];
      high_mask = ~mask_reg[r];
      full_now = |(fill & high_mask);
      full_after_take = full_now || (&(fill | high_mask));
      space_ok = take_ring[r] ? !full_after_take : !full_now;
      queue_next[r] = wr_ptr_next[r] - rd_ptr_next[r];
      open_next[r] = cfg_ring_enable[r] && !error_next[r] && !restart_next[r] && space_ok &&
          (queue_next[r] < QUEUE_FULL);
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < 4; r = r + 1) begin
      if (rst) begin
        wr_ptr_reg[r]       <= {PW{1'b0}};
        issue_ptr_reg[r]    <= {PW{1'b0}};
        rd_ptr_reg[r]       <= {PW{1'b0}};
        reserve_reg[r]      <= 32'd0;
        prod_reg[r]         <= 32'd0;
        issue_idx_reg[r]    <= 32'd0;
        inflight_reg[r]     <= {FLIGHT_W{1'b0}};
        settle_reg[r]       <= SETTLE_CYCLES;
        dma_written[r*4+:4] <= 4'd0;
        dma_dropped[r*8+:8] <= 8'd0;
        dma_queued[r*8+:8]  <= 8'd0;
      end else begin
        wr_ptr_reg[r] <= wr_ptr_next[r];
        issue_ptr_reg[r] <= issue_ptr_next[r];
        rd_ptr_reg[r] <= rd_ptr_next[r];
        if (axi_rst) begin
          inflight_reg[r] <= {FLIGHT_W{1'b0}};
        end else begin
          inflight_reg[r] <= inflight_reg[r] +
              (fire_ring[r] ? {{(FLIGHT_W - 4) {1'b0}}, sel_n_reg} : {FLIGHT_W{1'b0}}) -
              (resp_ring_hit[r] ? {{(FLIGHT_W - 4) {1'b0}}, resp_n} : {FLIGHT_W{1'b0}});
        end
        dma_written[r*4+:4] <= (resp_ring_hit[r] && resp_ok && !error_reg[r]) ? resp_n : 4'd0;
        dma_dropped[r*8+:8] <= discard[r];
        dma_queued[r*8+:8]  <= {{(8 - PW) {1'b0}}, queue_next[r]};

        if (restart_apply[r]) begin
          reserve_reg[r]   <= prod_reg[r];
          issue_idx_reg[r] <= prod_reg[r];
          settle_reg[r]    <= SETTLE_CYCLES;
        end else begin
          reserve_reg[r] <= reserve_reg[r] + (take_ring[r] ? 32'd1 : 32'd0);
          if (fire_ring[r]) begin
            issue_idx_reg[r] <= issue_idx_reg[r] + {28'd0, sel_n_reg};
            settle_reg[r]    <= SETTLE_CYCLES;
          end else if (settle_reg[r] != 2'd0) begin
            settle_reg[r] <= settle_reg[r] - 2'd1;
          end
        end
        if (resp_ring_hit[r] && resp_ok && !error_reg[r]) begin
          prod_reg[r] <= prod_reg[r] + {28'd0, resp_n};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      error_reg      <= 4'd0;
      restart_reg    <= 4'd0;
      open_reg       <= 4'd0;
      ring_error_set <= 4'd0;
    end else begin
      error_reg      <= error_next;
      restart_reg    <= restart_next;
      open_reg       <= open_next;
      ring_error_set <= error_next & ~error_reg;
    end
  end

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_out
      assign ring_prod[q*32+:32] = prod_reg[q];
    end
  endgenerate

  assign ring_error = error_reg;
  assign ring_open  = open_reg;

endmodule
