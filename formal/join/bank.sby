[tasks]
bmc
[options]
mode bmc
depth 22
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top bank_props atk_ram_1r1w.v atk_fifo.v atk_join_decide.v atk_join_bank.v bank_props.sv
prep -top bank_props
memory_map t:$mem_v2 n:*g_array.mem %d
opt -fast

[files]
rtl/atk_defs.vh
rtl/atk_ram_pick.vh
rtl/atk_ram_1r1w.v
rtl/atk_fifo.v
rtl/atk_join_decide.v
rtl/atk_join_bank.v
formal/join/bank_props.sv
