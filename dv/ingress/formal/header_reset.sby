[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -I. atk_ingress_header.v
read_verilog -sv -I. atk_ingress_header_fault.v
read_verilog -sv -formal -I. header_reset_miter.sv
prep -top header_reset_miter
flatten
setundef -zero -init

[files]
header_reset_miter.sv
../../../rtl/atk_ingress_header.v
../../../rtl/atk_defs.vh
../../../rtl/atk_ingress_desc.vh
atk_ingress_header_fault.v
