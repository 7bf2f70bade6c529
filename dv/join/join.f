rtl/atk_skid.v
rtl/atk_join_xbar.v
rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_join_decide.v
rtl/atk_join_bank.v
dv/checkers/atk_join_xbar_chk.sv
dv/checkers/atk_join_bank_chk.sv
dv/join/tb_join.sv
