[tasks]
own
drain

[options]
mode bmc
own: depth 40
drain: depth 57

[engines]
smtbmc bitwuzla

[script]
own: read_slang -I. --top buffer_fv -G ABANDON=1 atk_ram_1r1w.v atk_ram_1rw.v atk_fifo.v atk_rr_arb.v atk_buf_alloc.v atk_buf_writer.v atk_buf_queue.v atk_out_window.v atk_out_stream.v atk_out_lane.v atk_pkt_buffer.v buffer_props.sv buffer_fv.sv
drain: read_slang -I. --top buffer_fv -G ABANDON=1 -G SHORT=1 -G STOP_CYCLE=20 -G PROBE_CYCLE=50 atk_ram_1r1w.v atk_ram_1rw.v atk_fifo.v atk_rr_arb.v atk_buf_alloc.v atk_buf_writer.v atk_buf_queue.v atk_out_window.v atk_out_stream.v atk_out_lane.v atk_pkt_buffer.v buffer_props.sv buffer_fv.sv
prep -top buffer_fv
memory_map t:$mem_v2 n:*g_array.mem %d
opt -fast

[files]
rtl/atk_defs.vh
rtl/atk_ram_pick.vh
rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
rtl/atk_fifo.v
rtl/atk_rr_arb.v
rtl/atk_buf_alloc.v
rtl/atk_buf_writer.v
rtl/atk_buf_queue.v
rtl/atk_out_window.v
rtl/atk_out_stream.v
rtl/atk_out_lane.v
rtl/atk_pkt_buffer.v
formal/buffer/buffer_props.sv
formal/buffer/buffer_fv.sv
