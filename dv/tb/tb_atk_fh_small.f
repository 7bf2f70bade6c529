+incdir+rtl
+define+ATK_SMALL
-f rtl/atk_fh_small.f
dv/tb/tb_atk_fh.sv
dv/tb/tb_bank_monitor.sv
dv/tb/tb_event_monitor.sv
dv/tb/tb_hold_monitor.sv
dv/checkers/atk_csr_chk.sv
dv/checkers/atk_delay_stats_chk.sv
dv/checkers/atk_fh_chk.sv
dv/checkers/atk_fifo_chk.sv
dv/checkers/atk_ingress_parser_chk.sv
dv/checkers/atk_ingress_walker_chk.sv
dv/checkers/atk_join_bank_chk.sv
dv/checkers/atk_join_xbar_chk.sv
dv/checkers/atk_out_stream_chk.sv
dv/checkers/atk_pkt_buffer_chk.sv
dv/checkers/atk_ram_chk.sv
dv/checkers/atk_record_writer_chk.sv
dv/checkers/atk_ring_dma_chk.sv
dv/checkers/atk_rr_arb_chk.sv
dv/checkers/atk_sequencer_chk.sv
dv/checkers/atk_seq_order_chk.sv
dv/checkers/atk_seq_coverage_chk.sv
dv/checkers/atk_seq_holes_chk.sv
dv/checkers/atk_seq_records_chk.sv
dv/checkers/atk_skid_chk.sv
dv/checkers/atk_timebase_chk.sv
dv/checkers/atk_verdict_delay_chk.sv
