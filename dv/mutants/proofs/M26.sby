[options]
mode prove

[engines]
abc scorr -F 2; pdr

[script]
read_verilog -sv -Irtl rtl/atk_ingress_header.v
read_verilog -sv -Irtl fault/atk_ingress_header_fault.v
read_verilog -sv -formal -Irtl M26_miter.sv
chparam -set DATA_W 64 -set NUM_FEEDS 8 M26_miter
prep -top M26_miter
flatten
memory_map
setundef -zero -init
techmap t:$shiftx
setundef -zero

[files]
rtl
fault
M26_miter.sv
