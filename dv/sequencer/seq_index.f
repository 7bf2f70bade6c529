-Irtl
rtl/atk_seq_index.v
dv/sequencer/tb_atk_seq_index.sv
