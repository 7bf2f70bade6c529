`verilator_config
// No unit waits on the block time being loaded; timeouts and aging compare differences only.
lint_off -rule UNUSEDSIGNAL -file "*/atk_fh.v" -match "*'now_valid'*"
// Each sequencer step reads only the event fields of its own kind.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_lines.v" -match "*'event_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_session.v" -match "*'event_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_cursors.v" -match "*'decision_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_messages.v" -match "*'start_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_holes.v" -match "*'decision_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_records.v" -match "*'decision_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_holes.v" -match "*'lowest'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_holes.v" -match "*'read_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_holes.v" -match "*'lost_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_open.v" -match "*'ev_data'*"
// Outcome fields are 16 bits; a run and its offset in a packet never exceed the packet's count.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_release.v" -match "*'release_skip'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_release.v" -match "*'release_count'*"
// The release step takes only the outcome fields of a slot row.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_release.v" -match "*'read_data'*"
// The skew history reads only its own fields of the decision buses, and keeps the low 32 bits of the
// packet times, as the sample format states.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_skew.v" -match "*'decision_start'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_skew.v" -match "*'decision_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_skew.v" -match "*'packet_tq'*"
// Every line keeps a spare slot while the list has room; the bound checker tests that it does.
lint_off -rule UNUSEDSIGNAL -file "*/atk_seq_cursors.v" -match "*'spare_valid'*"
