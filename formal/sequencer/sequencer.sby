[tasks]
bmc
records
cover

[options]
bmc: mode bmc
bmc: depth 12
records: mode bmc
records: depth 18
~cover: vcd_sim on
cover: mode cover
cover: depth 21

[engines]
bmc: abc &get; &scorr; &put; dc2; bmc3
records: abc &get; &scorr; &put; dc2; bmc3
cover: smtbmc yices

[script]
records: read_slang -D ATK_FORMAL_RECORDS atk_seq_measure.v atk_seq_skew.v atk_seq_verdicts.v atk_seq_counters.v atk_seq_outcome.v atk_seq_records.v atk_ram_1r1w.v atk_seq_hole_timer.v atk_seq_holes.v atk_seq_insert.v atk_seq_index.v atk_seq_held.v atk_seq_decide_held.v atk_seq_decide.v atk_seq_feed.v atk_seq_release.v atk_sequencer.v seq_formal.sv --top seq_formal
~records: read_slang atk_seq_measure.v atk_seq_skew.v atk_seq_verdicts.v atk_seq_counters.v atk_seq_outcome.v atk_seq_records.v atk_ram_1r1w.v atk_seq_hole_timer.v atk_seq_holes.v atk_seq_insert.v atk_seq_index.v atk_seq_held.v atk_seq_decide_held.v atk_seq_decide.v atk_seq_feed.v atk_seq_release.v atk_sequencer.v seq_formal.sv --top seq_formal
prep -top seq_formal
memory_map
opt -fast
~cover: flatten
~cover: opt -full
~cover: techmap
~cover: opt -fast
~cover: setundef -undriven -anyseq
~cover: setundef -anyseq
~cover: opt -fast

[files]
rtl/atk_defs.vh
rtl/atk_ram_pick.vh
rtl/atk_seq_widen.vh
rtl/atk_seq_key.vh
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
rtl/atk_seq_decide_held.v
rtl/atk_seq_decide.v
rtl/atk_seq_feed.v
rtl/atk_seq_release.v
rtl/atk_sequencer.v
formal/sequencer/seq_formal.sv
