-Irtl
-Idv/sequencer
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
dv/checkers/atk_sequencer_chk.sv
dv/checkers/atk_seq_feed_chk.sv
dv/sequencer/tb_atk_seq_random.sv
