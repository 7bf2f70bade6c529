rtl/atk_seq_free_pick.v
rtl/atk_seq_coverage.v
rtl/atk_seq_cursors.v
rtl/atk_seq_run.v
rtl/atk_seq_messages.v
dv/checkers/atk_seq_coverage_chk.sv
dv/sequencer/tb_atk_seq_messages.sv
