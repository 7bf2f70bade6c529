rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
rtl/atk_fifo.v
rtl/atk_skid.v
rtl/atk_rr_arb.v
dv/checkers/atk_ram_chk.sv
dv/checkers/atk_fifo_chk.sv
dv/checkers/atk_skid_chk.sv
dv/checkers/atk_rr_arb_chk.sv
dv/lib/tb_lib.sv
