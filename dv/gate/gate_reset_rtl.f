-f rtl/atk_fh_small.f
dv/gate/tb_gate_reset.sv
