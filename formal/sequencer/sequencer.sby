[tasks]
bmc
immediate
cover

[options]
bmc: mode bmc
bmc: depth 20
immediate: mode bmc
immediate: depth 20
cover: mode cover
cover: depth 22

[engines]
smtbmc yices

[script]
immediate: read_slang -D ATK_FORMAL_IMMEDIATE atk_seq_measure.v atk_seq_skew.v atk_seq_verdicts.v atk_seq_counters.v atk_seq_outcome.v atk_seq_records.v atk_ram_1r1w.v atk_seq_hole_timer.v atk_seq_holes.v atk_seq_insert.v atk_seq_index.v atk_seq_held.v atk_seq_decide.v atk_seq_feed.v atk_seq_release.v atk_sequencer.v seq_formal.sv --top seq_formal
~immediate: read_slang atk_seq_measure.v atk_seq_skew.v atk_seq_verdicts.v atk_seq_counters.v atk_seq_outcome.v atk_seq_records.v atk_ram_1r1w.v atk_seq_hole_timer.v atk_seq_holes.v atk_seq_insert.v atk_seq_index.v atk_seq_held.v atk_seq_decide.v atk_seq_feed.v atk_seq_release.v atk_sequencer.v seq_formal.sv --top seq_formal
prep -top seq_formal
memory_map
opt -fast

[files]
rtl/atk_defs.vh
rtl/atk_seq_measure.v
rtl/atk_seq_skew.v
rtl/atk_seq_verdicts.v
rtl/atk_seq_counters.v
rtl/atk_seq_outcome.v
rtl/atk_seq_records.v
rtl/atk_ram_1r1w.v
rtl/atk_seq_hole_timer.v
rtl/atk_seq_holes.v
rtl/atk_seq_insert.v
rtl/atk_seq_index.v
rtl/atk_seq_held.v
rtl/atk_seq_decide.v
rtl/atk_seq_feed.v
rtl/atk_seq_release.v
rtl/atk_sequencer.v
formal/sequencer/seq_formal.sv
