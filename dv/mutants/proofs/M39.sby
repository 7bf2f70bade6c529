[options]
mode prove

[engines]
abc scorr -F 2; pdr

[script]
read_verilog -sv -Irtl rtl/atk_join_decide.v rtl/atk_fifo.v rtl/atk_ram_1r1w.v
read_verilog -sv -Irtl fault/atk_join_decide_fault.v
read_verilog -sv -formal -Irtl M39_miter.sv
prep -top M39_miter
flatten
memory_map
setundef -zero -init
techmap t:$shiftx
setundef -zero

[files]
rtl
fault
M39_miter.sv
