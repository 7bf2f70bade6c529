`verilator_config
// No unit waits on the block time being loaded; timeouts and aging compare differences only.
lint_off -rule UNUSEDSIGNAL -file "*/atk_fh.v" -match "*'now_valid'*"
// Each sequencer step reads only the event fields of its own kind.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_lines.v" -match "*'event_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_session.v" -match "*'event_data'*"
// Outcome fields are 16 bits; a run and its offset in a packet never exceed the packet's count.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_release.v" -match "*'release_skip'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_release.v" -match "*'release_count'*"
// A skew sample carries the low 32 bits of the difference, as the sample format states.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_skew.v" -match "*'skew'*"
// Every line keeps a spare slot while the list has room; the bound checker tests that it does.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_verdicts.v" -match "*'spare_valid'*"
