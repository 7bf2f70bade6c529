module atk_record_writer_chk #(
    parameter int NUM_SOURCES = 16,
    parameter int NUM_GROUPS  = 2,
    parameter int NUM_BANKS   = 4,
    parameter int NUM_FEEDS   = 8,
    parameter int QUEUE_DEPTH = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   m_rec_valid,
    input logic [            1:0] m_rec_ring,
    input logic [NUM_SOURCES-1:0] source_valid,
    input logic [NUM_SOURCES-1:0] source_drop,
    input logic [ NUM_GROUPS-1:0] group_take,
    input logic [ NUM_GROUPS-1:0] group_valid_reg,
    input logic [  NUM_BANKS-1:0] bank_valid,
    input logic [  NUM_BANKS-1:0] bank_filtered,
    input logic [  NUM_BANKS-1:0] bank_wait,
    input logic [  NUM_FEEDS-1:0] s_frec_drop,
    input logic                   out_valid_reg,
    input logic                   out_wait,
    input logic [           31:0] dma_queued
);

  a_output_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      m_rec_valid
  ) && (!m_rec_valid || !$isunknown(
      m_rec_ring
  )));

  a_drop_needs_record :
  assert property (@(posedge clk) disable iff (rst) (source_drop & ~source_valid) == '0);

  a_one_group :
  assert property (@(posedge clk) disable iff (rst) $onehot0(group_take));

  a_take_valid :
  assert property (@(posedge clk) disable iff (rst) (group_take & ~group_valid_reg) == '0);

  // A bank sends a sweep record only against a credit, so it always finds a
  // kept entry.
  a_waiting_record_kept :
  assert property (@(posedge clk) disable iff (rst)
      (source_drop[NUM_BANKS-1:0] & bank_valid & bank_wait) == '0);

  // A waiting record at the output always finds room in its DMA queue, so
  // only a disabled, stopped or full ring can drop it.
  a_waiting_record_room :
  assert property (@(posedge clk) disable iff (rst)
      out_valid_reg && out_wait |-> dma_queued[m_rec_ring*8+:8] < QUEUE_DEPTH);

  // Sequencer starts are granted one a cycle for the whole block.
  a_one_reorder_drop :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_frec_drop));

  a_filter_exclusive :
  assert property (@(posedge clk) disable iff (rst) (bank_valid & bank_filtered) == '0);

endmodule

bind atk_record_writer atk_record_writer_chk #(
    .NUM_SOURCES(NUM_SOURCES),
    .NUM_GROUPS (NUM_GROUPS),
    .NUM_BANKS  (NUM_BANKS),
    .NUM_FEEDS  (NUM_FEEDS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) record_writer_chk (
    .clk            (clk),
    .rst            (rst),
    .m_rec_valid    (m_rec_valid),
    .m_rec_ring     (m_rec_ring),
    .source_valid   (source_valid),
    .source_drop    (source_drop),
    .group_take     (group_take),
    .group_valid_reg(group_valid_reg),
    .bank_valid     (bank_valid),
    .bank_filtered  (bank_filtered),
    .bank_wait      (bank_wait),
    .s_frec_drop    (s_frec_drop),
    .out_valid_reg  (out_valid_reg),
    .out_wait       (out_entry_reg[WAIT_BIT]),
    .dma_queued     (dma_queued)
);
