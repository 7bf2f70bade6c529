-Irtl
rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_rr_arb.v
rtl/atk_rec_filter.v
rtl/atk_rec_source.v
rtl/atk_record_writer.v
rtl/atk_ring_dma_axi.v
rtl/atk_ring_dma.v
dv/checkers/atk_record_writer_chk.sv
dv/checkers/atk_ring_dma_chk.sv
dv/records/tb_axi_mem.sv
dv/records/tb_rec.sv
