-Irtl
rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_rr_arb.v
rtl/atk_rec_fifo.v
rtl/atk_stats_lane.v
rtl/atk_delay_stats.v
dv/checkers/atk_delay_stats_chk.sv
dv/records/tb_stats.sv
