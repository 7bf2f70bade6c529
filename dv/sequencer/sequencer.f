-Irtl
-Idv/sequencer
rtl/atk_seq_lines.v
rtl/atk_seq_session.v
rtl/atk_seq_free_pick.v
rtl/atk_seq_coverage.v
rtl/atk_seq_verdicts.v
rtl/atk_seq_scan.v
rtl/atk_seq_starts.v
rtl/atk_seq_window.v
rtl/atk_seq_index.v
rtl/atk_seq_run.v
rtl/atk_seq_holes.v
rtl/atk_seq_release.v
rtl/atk_seq_records.v
rtl/atk_seq_skew.v
rtl/atk_seq_outcomes.v
rtl/atk_seq_reorder.v
rtl/atk_sequencer.v
dv/checkers/atk_sequencer_chk.sv
dv/checkers/atk_seq_order_chk.sv
dv/checkers/atk_seq_window_chk.sv
dv/sequencer/tb_atk_sequencer.sv
