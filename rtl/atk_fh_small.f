rtl/atk_buf_alloc.v
rtl/atk_buf_queue.v
rtl/atk_buf_writer.v
rtl/atk_csr.v
rtl/atk_csr_counter.v
rtl/atk_csr_counters.v
rtl/atk_csr_tables.v
rtl/atk_csr_occupancy.v
rtl/atk_delay_stats.v
rtl/atk_fifo.v
rtl/atk_ingress_header.v
rtl/atk_ingress_parser.v
rtl/atk_ingress_walker.v
rtl/atk_join_bank.v
rtl/atk_join_decide.v
rtl/atk_join_xbar.v
rtl/atk_key_extract.v
rtl/atk_key_hash.v
rtl/atk_out_lane.v
rtl/atk_out_stream.v
rtl/atk_out_window.v
rtl/atk_pkt_buffer.v
rtl/atk_port_ingress.v
rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
rtl/atk_rec_fifo.v
rtl/atk_rec_filter.v
rtl/atk_rec_source.v
rtl/atk_record_writer.v
rtl/atk_ring_dma.v
rtl/atk_ring_dma_axi.v
rtl/atk_rr_arb.v
rtl/atk_seq_lines.v
rtl/atk_seq_session.v
rtl/atk_seq_open.v
rtl/atk_seq_free_pick.v
rtl/atk_seq_coverage.v
rtl/atk_seq_cursors.v
rtl/atk_seq_messages.v
rtl/atk_seq_events.v
rtl/atk_seq_engine.v
rtl/atk_seq_index.v
rtl/atk_seq_summary.v
rtl/atk_seq_slots.v
rtl/atk_seq_run.v
rtl/atk_seq_holes.v
rtl/atk_seq_release.v
rtl/atk_seq_records.v
rtl/atk_seq_skew.v
rtl/atk_seq_outcomes.v
rtl/atk_sequencer.v
rtl/atk_skid.v
rtl/atk_stats_lane.v
rtl/atk_timebase.v
rtl/atk_verdict_delay.v
rtl/atk_fh.v
rtl/atk_fh_small.v
