-Irtl
-Idv/sequencer
rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_seq_free_pick.v
rtl/atk_seq_index.v
rtl/atk_seq_summary.v
rtl/atk_seq_release.v
rtl/atk_seq_outcomes.v
dv/checkers/atk_fifo_chk.sv
dv/sequencer/tb_atk_seq_release.sv
