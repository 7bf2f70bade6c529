rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_ingress_header.v
rtl/atk_ingress_walker.v
rtl/atk_ingress_parser.v
rtl/atk_key_extract.v
rtl/atk_key_hash.v
rtl/atk_verdict_delay.v
rtl/atk_port_ingress.v
dv/checkers/atk_fifo_chk.sv
dv/checkers/atk_ingress_parser_chk.sv
dv/checkers/atk_ingress_walker_chk.sv
dv/checkers/atk_verdict_delay_chk.sv
dv/ingress/tb_ingress.sv
