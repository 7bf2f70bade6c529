`verilator_config
// The replay inputs of the crossbar are tied off until the replay pass is built, so its ready is unread.
lint_off -rule UNUSEDSIGNAL -file "*/atk_fh.v" -match "*'rjop_ready'*"
// No unit waits on the block time being loaded; timeouts and aging compare differences only.
lint_off -rule UNUSEDSIGNAL -file "*/atk_fh.v" -match "*'now_valid'*"
