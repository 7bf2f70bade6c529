[tasks]
bmc

[options]
mode bmc
depth 13
multiclock off

[engines]
abc bmc3

[script]
read_slang -I. --top xbar_props atk_skid.v atk_join_xbar.v xbar_props.sv
prep -top xbar_props

[files]
rtl/atk_defs.vh
rtl/atk_skid.v
rtl/atk_join_xbar.v
formal/join/xbar_props.sv
