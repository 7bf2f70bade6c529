+incdir+rtl
-f rtl/atk_fh_large.f
dv/tb/tb_atk_fh.sv
dv/tb/tb_bank_monitor.sv
