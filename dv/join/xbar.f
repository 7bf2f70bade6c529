rtl/atk_skid.v
rtl/atk_join_xbar.v
dv/checkers/atk_join_xbar_chk.sv
dv/join/tb_xbar.sv
