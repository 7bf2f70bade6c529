-Irtl
-Idv/sequencer
rtl/atk_seq_skew.v
dv/sequencer/tb_atk_seq_skew.sv
