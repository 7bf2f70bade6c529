+incdir+rtl
+define+ATK_SMALL
-f rtl/atk_fh_small.f
dv/tb/tb_atk_fh.sv
dv/tb/tb_bank_monitor.sv
