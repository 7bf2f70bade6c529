rtl/atk_csr_counter.v
rtl/atk_csr_counters.v
rtl/atk_csr_tables.v
rtl/atk_csr_occupancy.v
rtl/atk_csr.v
dv/checkers/atk_csr_chk.sv
dv/csr/tb_csr.sv
