[tasks]
bmc gates zero
joins gates zero
past gates zero
reset1
cover zero

[options]
timeout 3600
bmc: mode bmc
bmc: depth 20
joins: mode bmc
joins: depth 14
past: mode bmc
past: depth 20
reset1: mode bmc
reset1: depth 8
cover: mode cover
cover: depth 30
bmc: vcd_sim on
joins: vcd_sim on
past: vcd_sim on

[engines]
bmc: abc &get; &scorr; &put; dc2; bmc3
joins: abc &get; &scorr; &put; dc2; bmc3
past: abc &get; &scorr; &put; dc2; bmc3
reset1: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -D ATK_FORMAL_RESET1 -D ATK_FORMAL_STREAM_ONLY atk_fifo.v atk_ram_1r1w.v atk_ram_1rw.v atk_seq_lines.v atk_seq_session.v atk_seq_open.v atk_seq_free_pick.v atk_seq_coverage.v atk_seq_events.v atk_seq_engine.v atk_seq_index.v atk_seq_summary.v atk_seq_slots.v atk_seq_run.v atk_seq_cursors.v atk_seq_messages.v atk_seq_holes.v atk_seq_release.v atk_seq_records.v atk_seq_skew.v atk_seq_outcomes.v atk_sequencer.v seq_formal.sv --top seq_formal
joins: read_slang -D ATK_FORMAL_RESET1 -D ATK_FORMAL_JOINS_ONLY atk_fifo.v atk_ram_1r1w.v atk_ram_1rw.v atk_seq_lines.v atk_seq_session.v atk_seq_open.v atk_seq_free_pick.v atk_seq_coverage.v atk_seq_events.v atk_seq_engine.v atk_seq_index.v atk_seq_summary.v atk_seq_slots.v atk_seq_run.v atk_seq_cursors.v atk_seq_messages.v atk_seq_holes.v atk_seq_release.v atk_seq_records.v atk_seq_skew.v atk_seq_outcomes.v atk_sequencer.v seq_formal.sv --top seq_formal
past: read_slang -D ATK_FORMAL_RESET1 -D ATK_FORMAL_PAST -D ATK_FORMAL_STREAM_ONLY atk_fifo.v atk_ram_1r1w.v atk_ram_1rw.v atk_seq_lines.v atk_seq_session.v atk_seq_open.v atk_seq_free_pick.v atk_seq_coverage.v atk_seq_events.v atk_seq_engine.v atk_seq_index.v atk_seq_summary.v atk_seq_slots.v atk_seq_run.v atk_seq_cursors.v atk_seq_messages.v atk_seq_holes.v atk_seq_release.v atk_seq_records.v atk_seq_skew.v atk_seq_outcomes.v atk_sequencer.v seq_formal.sv --top seq_formal
reset1: read_slang -D ATK_FORMAL_RESET1 atk_fifo.v atk_ram_1r1w.v atk_ram_1rw.v atk_seq_lines.v atk_seq_session.v atk_seq_open.v atk_seq_free_pick.v atk_seq_coverage.v atk_seq_events.v atk_seq_engine.v atk_seq_index.v atk_seq_summary.v atk_seq_slots.v atk_seq_run.v atk_seq_cursors.v atk_seq_messages.v atk_seq_holes.v atk_seq_release.v atk_seq_records.v atk_seq_skew.v atk_seq_outcomes.v atk_sequencer.v seq_formal.sv --top seq_formal
cover: read_slang -D ATK_FORMAL_RESET1 atk_fifo.v atk_ram_1r1w.v atk_ram_1rw.v atk_seq_lines.v atk_seq_session.v atk_seq_open.v atk_seq_free_pick.v atk_seq_coverage.v atk_seq_events.v atk_seq_engine.v atk_seq_index.v atk_seq_summary.v atk_seq_slots.v atk_seq_run.v atk_seq_cursors.v atk_seq_messages.v atk_seq_holes.v atk_seq_release.v atk_seq_records.v atk_seq_skew.v atk_seq_outcomes.v atk_sequencer.v seq_formal.sv --top seq_formal
prep -top seq_formal
memory_map
opt -fast
zero: setundef -zero -init
gates: flatten
gates: opt -full
gates: techmap
gates: opt -fast
gates: setundef -undriven -anyseq
gates: setundef -anyseq
gates: opt -fast

[files]
rtl/atk_defs.vh
rtl/atk_seq_defs.vh
rtl/atk_seq_key.vh
rtl/atk_seq_list.vh
rtl/atk_fifo.v
rtl/atk_ram_1r1w.v
rtl/atk_ram_1rw.v
rtl/atk_seq_lines.v
rtl/atk_seq_session.v
rtl/atk_seq_open.v
rtl/atk_seq_free_pick.v
rtl/atk_seq_coverage.v
rtl/atk_seq_events.v
rtl/atk_seq_engine.v
rtl/atk_seq_index.v
rtl/atk_seq_summary.v
rtl/atk_seq_slots.v
rtl/atk_seq_run.v
rtl/atk_seq_cursors.v
rtl/atk_seq_messages.v
rtl/atk_seq_holes.v
rtl/atk_seq_release.v
rtl/atk_seq_records.v
rtl/atk_seq_skew.v
rtl/atk_seq_outcomes.v
rtl/atk_sequencer.v
formal/sequencer/seq_formal.sv
