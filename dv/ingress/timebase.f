rtl/atk_timebase.v
dv/checkers/atk_timebase_chk.sv
dv/ingress/tb_timebase.sv
