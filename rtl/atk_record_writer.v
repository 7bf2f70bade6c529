// Record sources merged into one stream towards the ring DMA, with per-ring drop accounting.
`include "atk_defs.vh"

module atk_record_writer #(
    parameter integer NUM_PORTS   = 8,
    parameter integer NUM_FEEDS   = 32,
    parameter integer NUM_BANKS   = 8,
    parameter integer NUM_DOMAINS   = 64,
    parameter integer SWEEP_CREDITS = 2,   // waiting records a bank may have on the way
    parameter integer QUEUE_DEPTH   = 16   // records per ring in the DMA
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [            NUM_BANKS-1:0] s_brec_valid,
    input  wire [NUM_BANKS*`ATK_RING_W-1:0] s_brec_ring,
    input  wire [ NUM_BANKS*`ATK_REC_W-1:0] s_brec_data,
    input  wire [            NUM_BANKS-1:0] s_brec_wait,
    output reg  [            NUM_BANKS-1:0] m_brec_credit,
    input  wire [            NUM_FEEDS-1:0] s_frec_valid,
    output wire [            NUM_FEEDS-1:0] s_frec_ready,
    input  wire [NUM_FEEDS*`ATK_RING_W-1:0] s_frec_ring,
    input  wire [ NUM_FEEDS*`ATK_REC_W-1:0] s_frec_data,
    input  wire [            NUM_FEEDS-1:0] s_frec_drop,
    input  wire [            NUM_PORTS-1:0] s_prec_valid,
    input  wire [ NUM_PORTS*`ATK_REC_W-1:0] s_prec_data,
    input  wire [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    output wire                             m_rec_valid,
    output wire [          `ATK_RING_W-1:0] m_rec_ring,
    output wire [           `ATK_REC_W-1:0] m_rec_data,
    input  wire [                      3:0] ring_open,
    input  wire [                  4*8-1:0] dma_queued,
    input  wire [                  4*4-1:0] dma_written,
    input  wire [                  4*8-1:0] dma_dropped,
    output wire [          4*`ATK_CR_W-1:0] cnt_ring
);

  localparam integer NUM_SOURCES = NUM_BANKS + NUM_FEEDS + NUM_PORTS;
  localparam integer GROUP_SIZE = 8;
  localparam integer NUM_GROUPS = (NUM_SOURCES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer PADDED = NUM_GROUPS * GROUP_SIZE;
  localparam integer ENTRY_W = 1 + `ATK_RING_W + `ATK_REC_W;  // wait flag, ring, record
  localparam integer RING_LSB = `ATK_REC_W;
  localparam integer WAIT_BIT = `ATK_REC_W + `ATK_RING_W;
  localparam integer BANK_DEPTH = 2 + SWEEP_CREDITS;
  localparam integer ROOM_LIMIT = QUEUE_DEPTH - NUM_GROUPS - 2;
  localparam integer SOURCE_CW = $clog2(NUM_SOURCES + 2);
  localparam integer FILTER_CW = $clog2(NUM_BANKS + 1);
  localparam integer PENDING_W = 32;

  // MATCH FILTER
  wire [NUM_BANKS-1:0] bank_valid;
  wire [NUM_BANKS*`ATK_RING_W-1:0] bank_ring;
  wire [NUM_BANKS*`ATK_REC_W-1:0] bank_data;
  wire [NUM_BANKS-1:0] bank_filtered;
  wire [NUM_BANKS-1:0] bank_wait;

  atk_rec_filter #(
      .NUM_BANKS  (NUM_BANKS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) filter (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_brec_valid),
      .s_ring    (s_brec_ring),
      .s_data    (s_brec_data),
      .s_wait    (s_brec_wait),
      .cfg_domain(cfg_domain),
      .m_valid   (bank_valid),
      .m_ring    (bank_ring),
      .m_data    (bank_data),
      .m_wait    (bank_wait),
      .m_filtered(bank_filtered)
  );

  // SOURCE VECTORS
  // Banks first, then sequencers, then ports. Port records always go to the
  // overflow ring. Every sequencer record is held until its FIFO takes it, so
  // it carries the wait flag like a bank's sweep record.
  wire [NUM_SOURCES-1:0] source_valid;
  wire [NUM_SOURCES*ENTRY_W-1:0] source_entry;

  genvar s;
  generate
    for (s = 0; s < NUM_BANKS; s = s + 1) begin : g_bank_src
      assign source_valid[s] = bank_valid[s];
      assign source_entry[s*ENTRY_W+:ENTRY_W] = {
        bank_wait[s], bank_ring[s*`ATK_RING_W+:`ATK_RING_W], bank_data[s*`ATK_REC_W+:`ATK_REC_W]
      };
    end
    for (s = 0; s < NUM_FEEDS; s = s + 1) begin : g_feed_src
      assign source_valid[NUM_BANKS+s] = s_frec_valid[s];
      assign source_entry[(NUM_BANKS+s)*ENTRY_W+:ENTRY_W] = {
        1'b1, s_frec_ring[s*`ATK_RING_W+:`ATK_RING_W], s_frec_data[s*`ATK_REC_W+:`ATK_REC_W]
      };
    end
    for (s = 0; s < NUM_PORTS; s = s + 1) begin : g_port_src
      assign source_valid[NUM_BANKS+NUM_FEEDS+s] = s_prec_valid[s];
      assign source_entry[(NUM_BANKS+NUM_FEEDS+s)*ENTRY_W+:ENTRY_W] = {
        1'b0, `ATK_RING_OVERFLOW, s_prec_data[s*`ATK_REC_W+:`ATK_REC_W]
      };
    end
  endgenerate

  // SOURCE FIFOS
  // A bank FIFO keeps SWEEP_CREDITS entries for the sweeper's records, which
  // the bank sends only against a credit. Sequencer FIFOs hand out a ready
  // and never drop.
  wire [PADDED-1:0] fifo_valid;
  wire [NUM_SOURCES-1:0] fifo_ready;
  wire [PADDED*ENTRY_W-1:0] fifo_entry;
  wire [NUM_SOURCES-1:0] source_drop;
  wire [NUM_SOURCES-1:0] source_ready;

  generate
    for (s = 0; s < NUM_SOURCES; s = s + 1) begin : g_fifo
      atk_rec_source #(
          .WIDTH    (ENTRY_W),
          .DEPTH    ((s < NUM_BANKS) ? BANK_DEPTH : 2),
          .HANDSHAKE((s >= NUM_BANKS && s < NUM_BANKS + NUM_FEEDS) ? 1 : 0)
      ) fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(source_valid[s]),
          .s_wait (source_entry[s*ENTRY_W+WAIT_BIT]),
          .s_ready(source_ready[s]),
          .s_data (source_entry[s*ENTRY_W+:ENTRY_W]),
          .s_drop (source_drop[s]),
          .m_valid(fifo_valid[s]),
          .m_ready(fifo_ready[s]),
          .m_data (fifo_entry[s*ENTRY_W+:ENTRY_W])
      );
    end
    for (s = NUM_SOURCES; s < PADDED; s = s + 1) begin : g_pad
      assign fifo_valid[s] = 1'b0;
      assign fifo_entry[s*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
    end
    for (s = 0; s < NUM_FEEDS; s = s + 1) begin : g_feed_ready
      assign s_frec_ready[s] = source_ready[NUM_BANKS+s];
    end
  endgenerate

  // QUEUE ROOM
  // A waiting head is merged only while its queue holds at most ROOM_LIMIT
  // records. From its merge to its take the DMA takes at most G + 1 records of
  // any kind (the output register and one a group in round-robin order), so it
  // meets at most 15 queued records. Other heads are merged at once and can be
  // dropped at a full queue.
  reg [3:0] ring_room;
  reg [PADDED-1:0] fifo_request;
  reg [`ATK_RING_W-1:0] head_ring;
  reg head_wait;
  integer n;

  always @* begin
    for (n = 0; n < 4; n = n + 1) begin
      ring_room[n] = (dma_queued[n*8+:8] <= ROOM_LIMIT[7:0]);
    end
    for (n = 0; n < PADDED; n = n + 1) begin
      head_ring = fifo_entry[n*ENTRY_W+RING_LSB+:`ATK_RING_W];
      head_wait = fifo_entry[n*ENTRY_W+WAIT_BIT];
      fifo_request[n] = fifo_valid[n] && (!head_wait || ring_room[head_ring]);
    end
  end

  // CREDITS
  // A bank gets its credit back when its waiting record leaves the FIFO.
  always @(posedge clk) begin
    if (rst) begin
      m_brec_credit <= {NUM_BANKS{1'b0}};
    end else begin
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        m_brec_credit[n] <= fifo_ready[n] && fifo_entry[n*ENTRY_W+WAIT_BIT];
      end
    end
  end

  // GROUP MERGE
  reg  [   NUM_GROUPS-1:0] group_valid_reg;
  reg  [   ENTRY_W-1:0] group_entry_reg   [0:NUM_GROUPS-1];
  wire [   NUM_GROUPS-1:0] group_take;

  genvar g;
  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      wire [GROUP_SIZE-1:0] grant;
      wire grant_valid;
      wire load = !group_valid_reg[g] || group_take[g];
      reg [ENTRY_W-1:0] picked;
      integer i;

      atk_rr_arb #(
          .N(GROUP_SIZE)
      ) arbiter (
          .clk        (clk),
          .rst        (rst),
          .req        (fifo_request[g*GROUP_SIZE+:GROUP_SIZE]),
          .advance    (load && grant_valid),
          .grant      (grant),
          .grant_valid(grant_valid)
      );

      genvar m;
      for (m = 0; m < GROUP_SIZE; m = m + 1) begin : g_ready
        if (g * GROUP_SIZE + m < NUM_SOURCES) begin : g_used
          assign fifo_ready[g*GROUP_SIZE+m] = grant[m] && load;
        end
      end

      always @* begin
        picked = {ENTRY_W{1'b0}};
        for (i = 0; i < GROUP_SIZE; i = i + 1) begin
          if (grant[i]) begin
            picked = picked | fifo_entry[(g*GROUP_SIZE+i)*ENTRY_W+:ENTRY_W];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          group_valid_reg[g] <= 1'b0;
        end else if (load) begin
          group_valid_reg[g] <= grant_valid;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          group_entry_reg[g] <= picked;
        end
      end
    end
  endgenerate

  // OUTPUT STAGE
  // The output register is loaded every cycle. A record is either taken by
  // the DMA or dropped there, so nothing back-pressures the groups here.
  reg out_valid_reg;
  // verilator lint_off UNUSEDSIGNAL
  reg [ENTRY_W-1:0] out_entry_reg;  // the wait flag ends here
  // verilator lint_on UNUSEDSIGNAL
  reg [ENTRY_W-1:0] out_picked;
  wire group_any;
  integer j;

  generate
    if (NUM_GROUPS > 1) begin : g_top_arb
      atk_rr_arb #(
          .N(NUM_GROUPS)
      ) arbiter (
          .clk        (clk),
          .rst        (rst),
          .req        (group_valid_reg),
          .advance    (group_any),
          .grant      (group_take),
          .grant_valid(group_any)
      );
    end else begin : g_single
      assign group_take = group_valid_reg;
      assign group_any  = group_valid_reg[0];
    end
  endgenerate

  always @* begin
    out_picked = {ENTRY_W{1'b0}};
    for (j = 0; j < NUM_GROUPS; j = j + 1) begin
      if (group_take[j]) begin
        out_picked = out_picked | group_entry_reg[j];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= group_any;
    end
  end

  always @(posedge clk) begin
    out_entry_reg <= out_picked;
  end

  assign m_rec_valid = out_valid_reg;
  assign m_rec_ring  = out_entry_reg[RING_LSB+:`ATK_RING_W];
  assign m_rec_data  = out_entry_reg[`ATK_REC_W-1:0];

  wire ring_full_drop = out_valid_reg && !ring_open[m_rec_ring];

  // DROP AND FILTER COUNTS
  // Several sources can lose a record in one cycle while a counter pulse
  // carries one event, so increments are summed into a pending count per ring
  // that is paid out one pulse a cycle.
  reg [NUM_SOURCES-1:0] source_drop_reg;
  reg [NUM_SOURCES*`ATK_RING_W-1:0] source_ring_reg;
  reg ring_drop_reg;
  reg [`ATK_RING_W-1:0] ring_drop_ring_reg;
  reg [NUM_BANKS-1:0] filtered_reg;
  reg [NUM_FEEDS-1:0] feed_drop_reg;
  reg [4*4-1:0] written_reg;
  reg [4*8-1:0] dma_dropped_reg;

  always @(posedge clk) begin
    if (rst) begin
      source_drop_reg <= {NUM_SOURCES{1'b0}};
      ring_drop_reg   <= 1'b0;
      filtered_reg    <= {NUM_BANKS{1'b0}};
      feed_drop_reg   <= {NUM_FEEDS{1'b0}};
      written_reg     <= {4 * 4{1'b0}};
      dma_dropped_reg <= {4 * 8{1'b0}};
    end else begin
      source_drop_reg <= source_drop;
      ring_drop_reg   <= ring_full_drop;
      filtered_reg    <= bank_filtered;
      feed_drop_reg   <= s_frec_drop;
      written_reg     <= dma_written;
      dma_dropped_reg <= dma_dropped;
    end
  end

  integer k;
  always @(posedge clk) begin
    ring_drop_ring_reg <= m_rec_ring;
    for (k = 0; k < NUM_SOURCES; k = k + 1) begin
      source_ring_reg[k*`ATK_RING_W+:`ATK_RING_W] <= source_entry[k*ENTRY_W+RING_LSB+:`ATK_RING_W];
    end
  end

  reg [SOURCE_CW-1:0] drop_sum[0:3];
  reg [FILTER_CW-1:0] filter_sum;

  integer r;
  always @* begin
    for (r = 0; r < 4; r = r + 1) begin
      drop_sum[r] = {SOURCE_CW{1'b0}};
      for (k = 0; k < NUM_SOURCES; k = k + 1) begin
        if (source_drop_reg[k] && (source_ring_reg[k*`ATK_RING_W+:`ATK_RING_W] == r[1:0])) begin
          drop_sum[r] = drop_sum[r] + 1'b1;
        end
      end
      if (ring_drop_reg && (ring_drop_ring_reg == r[1:0])) begin
        drop_sum[r] = drop_sum[r] + 1'b1;
      end
    end
    // reorder drops of the sequencers
    for (k = 0; k < NUM_FEEDS; k = k + 1) begin
      drop_sum[3] = drop_sum[3] + {{(SOURCE_CW - 1) {1'b0}}, feed_drop_reg[k]};
    end
    filter_sum = {FILTER_CW{1'b0}};
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      filter_sum = filter_sum + filtered_reg[k];
    end
  end

  reg [SOURCE_CW-1:0] drop_step_reg[0:3];
  reg [FILTER_CW-1:0] filter_step_reg;
  reg [4*4-1:0] written_step_reg;
  reg [4*8-1:0] dma_step_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < 4; r = r + 1) begin
        drop_step_reg[r] <= {SOURCE_CW{1'b0}};
      end
      filter_step_reg  <= {FILTER_CW{1'b0}};
      written_step_reg <= {4 * 4{1'b0}};
      dma_step_reg     <= {4 * 8{1'b0}};
    end else begin
      for (r = 0; r < 4; r = r + 1) begin
        drop_step_reg[r] <= drop_sum[r];
      end
      filter_step_reg  <= filter_sum;
      written_step_reg <= written_reg;
      dma_step_reg     <= dma_dropped_reg;
    end
  end

  // PENDING COUNTS
  reg [PENDING_W-1:0] written_pending_reg [0:3];
  reg [PENDING_W-1:0] dropped_pending_reg [0:3];
  reg [PENDING_W-1:0] filtered_pending_reg[0:3];

  always @(posedge clk) begin
    for (r = 0; r < 4; r = r + 1) begin
      if (rst) begin
        written_pending_reg[r]  <= {PENDING_W{1'b0}};
        dropped_pending_reg[r]  <= {PENDING_W{1'b0}};
        filtered_pending_reg[r] <= {PENDING_W{1'b0}};
      end else begin
        written_pending_reg[r] <= written_pending_reg[r] +
            {{(PENDING_W - 4) {1'b0}}, written_step_reg[r*4+:4]} -
            {{(PENDING_W - 1) {1'b0}}, (written_pending_reg[r] != {PENDING_W{1'b0}})};
        dropped_pending_reg[r] <= dropped_pending_reg[r] +
            {{(PENDING_W - SOURCE_CW) {1'b0}}, drop_step_reg[r]} +
            {{(PENDING_W - 8) {1'b0}}, dma_step_reg[r*8+:8]} -
            {{(PENDING_W - 1) {1'b0}}, (dropped_pending_reg[r] != {PENDING_W{1'b0}})};
        filtered_pending_reg[r] <= filtered_pending_reg[r] +
            ((r[1:0] == `ATK_RING_MATCH) ?
             {{(PENDING_W - FILTER_CW) {1'b0}}, filter_step_reg} : {PENDING_W{1'b0}}) -
            {{(PENDING_W - 1) {1'b0}}, (filtered_pending_reg[r] != {PENDING_W{1'b0}})};
      end
    end
  end

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_cnt
      assign cnt_ring[q*`ATK_CR_W+`ATK_CR_WRITTEN]  = written_pending_reg[q] != {PENDING_W{1'b0}};
      assign cnt_ring[q*`ATK_CR_W+`ATK_CR_DROPPED]  = dropped_pending_reg[q] != {PENDING_W{1'b0}};
      assign cnt_ring[q*`ATK_CR_W+`ATK_CR_FILTERED] = filtered_pending_reg[q] != {PENDING_W{1'b0}};
    end
  endgenerate

endmodule
