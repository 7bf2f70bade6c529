-Irtl
rtl/atk_seq_insert.v
rtl/atk_seq_index.v
dv/checkers/atk_sequencer_chk.sv
dv/sequencer/tb_atk_seq_index.sv
