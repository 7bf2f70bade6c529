`verilator_config
// No unit waits on the block time being loaded; timeouts and aging compare differences only.
lint_off -rule UNUSEDSIGNAL -file "*/atk_fh.v" -match "*'now_valid'*"
