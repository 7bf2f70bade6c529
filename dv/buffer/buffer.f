-Irtl
rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
rtl/atk_fifo.v
rtl/atk_rr_arb.v
rtl/atk_buf_alloc.v
rtl/atk_buf_writer.v
rtl/atk_buf_queue.v
rtl/atk_out_lane.v
rtl/atk_out_stream.v
rtl/atk_out_window.v
rtl/atk_pkt_buffer.v
dv/checkers/atk_pkt_buffer_chk.sv
dv/checkers/atk_out_stream_chk.sv
dv/buffer/tb_buffer.sv
