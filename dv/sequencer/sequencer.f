-Irtl
-Idv/sequencer
rtl/atk_fifo.v
rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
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
dv/checkers/atk_sequencer_chk.sv
dv/checkers/atk_seq_order_chk.sv
dv/checkers/atk_seq_coverage_chk.sv
dv/checkers/atk_seq_holes_chk.sv
dv/checkers/atk_seq_records_chk.sv
dv/sequencer/tb_atk_sequencer.sv
