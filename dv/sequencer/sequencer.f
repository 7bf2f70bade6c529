-Irtl
rtl/atk_seq_measure.v
rtl/atk_seq_skew.v
rtl/atk_seq_outcome.v
rtl/atk_seq_records.v
rtl/atk_sequencer.v
dv/checkers/atk_sequencer_chk.sv
dv/sequencer/tb_atk_sequencer.sv
