[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -Irtl rtl/atk_out_window.v
read_verilog -sv -Irtl fault/atk_out_window_fault.v
read_verilog -sv -formal M14_miter.sv
prep -top M14_miter
flatten
memory_map
setundef -zero -init
techmap t:$shiftx
setundef -zero

[files]
rtl
fault
M14_miter.sv
