-Irtl
-Idv/sequencer
rtl/atk_seq_session.v
rtl/atk_seq_open.v
dv/sequencer/tb_atk_seq_session.sv
