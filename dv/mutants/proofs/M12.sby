[options]
mode prove

[engines]
abc scorr -F 2; pdr

[script]
read_verilog -sv -Irtl rtl/atk_buf_queue.v rtl/atk_rr_arb.v rtl/atk_ram_1r1w.v
read_verilog -sv -Irtl fault/atk_buf_queue_fault.v
read_verilog -sv -formal -Irtl M12_miter.sv
prep -top M12_miter
flatten
memory_map
setundef -zero -init
techmap
setundef -zero
opt -full

[files]
rtl
fault
M12_miter.sv
