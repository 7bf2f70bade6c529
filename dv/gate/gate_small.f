-f dv/gate/macros.f
+define+ATK_SMALL
dv/tb/tb_atk_fh.sv
