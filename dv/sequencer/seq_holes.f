rtl/atk_seq_holes.v
rtl/atk_seq_records.v
dv/checkers/atk_seq_holes_chk.sv
dv/checkers/atk_seq_records_chk.sv
dv/sequencer/tb_atk_seq_holes.sv
