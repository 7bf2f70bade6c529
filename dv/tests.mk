# Unit testbenches: name, file list and defines; every testbench top is tb.
UNIT_TESTS := lib sequencer seq_random seq_release seq_session seq_skew xbar bank join buffer buffer_large records stats csr

UNIT_F_lib       := dv/lib/lib.f
UNIT_F_sequencer := dv/sequencer/sequencer.f
UNIT_F_seq_random := dv/sequencer/seq_random.f
UNIT_F_seq_release := dv/sequencer/seq_release.f
UNIT_F_seq_session := dv/sequencer/seq_session.f
UNIT_F_seq_skew := dv/sequencer/seq_skew.f
UNIT_DEFS_seq_random = -DSEQ_CASES='"$(BUILD)/unit/seq_random/cases/cases.lst"'
UNIT_F_xbar      := dv/join/xbar.f
UNIT_F_bank      := dv/join/bank.f
UNIT_F_join      := dv/join/join.f
UNIT_F_buffer    := dv/buffer/buffer.f
UNIT_F_buffer_large := dv/buffer/buffer.f
UNIT_DEFS_buffer_large := -DATK_BUF_LARGE
UNIT_F_records   := dv/records/rec.f
UNIT_F_stats     := dv/records/stats.f
UNIT_F_csr       := dv/csr/csr.f

# The message path alone: cursors, coverage list and R stage against a model of the settled numbers.
UNIT_TESTS += seq_messages
UNIT_F_seq_messages := dv/sequencer/seq_messages.f

# Holes and records: directed cases of both timeouts, cuts at the mark, immediate losses and L's reveal.
UNIT_TESTS += seq_holes
UNIT_F_seq_holes := dv/sequencer/seq_holes.f

.PHONY: test test-unit test-top test-header test-ingress test-model $(addprefix test-,$(UNIT_TESTS))
test: test-header test-model test-unit test-top test-throughput

test-unit: $(addprefix test-,$(UNIT_TESTS)) test-ingress

# The register header must compile on its own and agree with the map's addresses.
test-header:
	$(CC) -std=c11 -Wall -Wextra -Werror -pedantic -fsyntax-only -Isw dv/csr/regs_check.c
	@echo "test header: PASS"

# Hand-worked cases of the reference model.
test-model:
	$(PYTHON) dv/model/test_atk_model.py
	$(PYTHON) dv/model/test_atk_seq_model.py

# Each unit testbench runs with its fixed seed in the simulator, or in Verilator with SIMULATOR=verilator.
# Its log must hold a PASS line and no FAIL line.
SIMULATOR ?= team

$(addprefix test-,$(UNIT_TESTS)): test-%:
	mkdir -p $(BUILD)/unit/$*
ifeq ($(SIMULATOR),verilator)
	$(VERILATOR_SIM) $(UNIT_DEFS_$*) -f $(UNIT_F_$*) --top-module tb -Mdir $(BUILD)/unit/$*/obj \
	  -o sim > $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/obj/sim +seed=$(SEED) $(UNIT_ARGS_$*) > $(BUILD)/unit/$*/run.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
else
	$(SIM_RUN) $(INC) $(UNIT_DEFS_$*) -f $(UNIT_F_$*) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED) +seed=$(SEED) \
	  $(UNIT_ARGS_$*) > $(BUILD)/unit/$*/run.log 2>&1 || { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
endif
	grep -qx "PASS" $(BUILD)/unit/$*/run.log && ! grep -q "^FAIL" $(BUILD)/unit/$*/run.log || \
	  { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
	@echo "test $* ($(SIMULATOR)): PASS"

# Sequencer cases: the generator writes each case's events and, for the exact and directed cases, the
# model's verdicts, outcomes, records, skew samples and counters. Cases that fail on a listed known issue
# run in known-seq_random, which reports and does not stop the build. SEQ_RANDOM_ONLY=name runs one case
# (or several) alone, SEQ_RANDOM_ARGS=+trace lists its events, verdicts, outcomes and records,
# SEQ_RANDOM_ARGS=+rec_ready=50 holds the sequencer's m_rec_ready high in only half the cycles, and
# `$(PYTHON) dv/sequencer/gen_seq_random.py --out DIR --list` names every case.
SEQ_RANDOM_GEN   = $(PYTHON) dv/sequencer/gen_seq_random.py
# Cases that fail against the sequencer for a known issue of the README are listed here, and leave the list as
# they pass.
SEQ_RANDOM_KNOWN ?=
SEQ_RANDOM_ONLY  ?=
UNIT_ARGS_seq_random = $(SEQ_RANDOM_ARGS)

.PHONY: seq-random-cases known-seq_random
test-seq_random: seq-random-cases

# The random testbench must build the same sequencer as the directed one.
seq-random-cases:
	diff <(grep -v '^dv/sequencer/tb_' dv/sequencer/sequencer.f) <(grep -v '^dv/sequencer/tb_' $(UNIT_F_seq_random)) || \
	  { echo "dv/sequencer/seq_random.f lists other design files than dv/sequencer/sequencer.f"; exit 1; }
	$(SEQ_RANDOM_GEN) --out $(BUILD)/unit/seq_random/cases \
	  $(if $(strip $(SEQ_RANDOM_ONLY)),--only $(SEQ_RANDOM_ONLY),$(if $(strip $(SEQ_RANDOM_KNOWN)),--skip $(SEQ_RANDOM_KNOWN)))

known-seq_random:
ifneq ($(strip $(SEQ_RANDOM_KNOWN)),)
	mkdir -p $(BUILD)/unit/seq_random_known
	@$(SEQ_RANDOM_GEN) --out $(BUILD)/unit/seq_random_known/cases --only $(SEQ_RANDOM_KNOWN) --keep-going || \
	  echo "seq_random known cases: FAIL (known issues, model differs from the worked case)"
	@if $(SIM_RUN) $(INC) -DSEQ_CASES='"$(BUILD)/unit/seq_random_known/cases/cases.lst"' \
	  -f $(UNIT_F_seq_random) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED) +seed=$(SEED) $(SEQ_RANDOM_ARGS) \
	  > $(BUILD)/unit/seq_random_known/run.log 2>&1 && grep -qx "PASS" $(BUILD)/unit/seq_random_known/run.log; \
	then echo "seq_random known cases: PASS (listed as known failures)"; \
	else grep -E " errors$$" $(BUILD)/unit/seq_random_known/run.log || true; \
	echo "seq_random known cases: FAIL (known issues)"; fi
else
	@echo "seq_random known cases: none listed"
endif

# Sequencer probe: every random kind at seeds the suite does not run, outside `make test`. Cases in
# SEQ_PROBE_KNOWN fail for a reason in the README's known issues; they run apart, report, and do not stop the
# build. Other seeds need their own known list.
# SEQ_PROBE_ONLY=name runs one probe case (or several) alone.
SEQ_PROBE_SEEDS ?= 101..120
SEQ_PROBE_KNOWN ?=
SEQ_PROBE_ONLY  ?=
SEQ_PROBE_DIR    = $(BUILD)/unit/seq_probe
SEQ_PROBE_SIM    = $(SIM_RUN) $(INC) -DSEQ_CASES='"$(1)/cases/cases.lst"' -f $(UNIT_F_seq_random) $(SIM_TOP_FLAG) tb \
                   $(SIM_SEED_FLAG) $(SEED) +seed=$(SEED) $(SEQ_RANDOM_ARGS) > $(1)/run.log 2>&1

.PHONY: test-seq_probe known-seq_probe
test-seq_probe: $(if $(strip $(SEQ_PROBE_ONLY)),,known-seq_probe)
	mkdir -p $(SEQ_PROBE_DIR)
	$(SEQ_RANDOM_GEN) --seeds $(SEQ_PROBE_SEEDS) --out $(SEQ_PROBE_DIR)/cases \
	  $(if $(strip $(SEQ_PROBE_ONLY)),--only $(SEQ_PROBE_ONLY),$(if $(strip $(SEQ_PROBE_KNOWN)),--skip $(SEQ_PROBE_KNOWN)))
	$(call SEQ_PROBE_SIM,$(SEQ_PROBE_DIR)) || { grep -E "^ERROR| errors$$" $(SEQ_PROBE_DIR)/run.log | head -60; exit 1; }
	grep -qx "PASS" $(SEQ_PROBE_DIR)/run.log && ! grep -q "^FAIL" $(SEQ_PROBE_DIR)/run.log || \
	  { tail -40 $(SEQ_PROBE_DIR)/run.log; exit 1; }
	@echo "test seq_probe (seeds $(SEQ_PROBE_SEEDS)): PASS"

known-seq_probe:
ifneq ($(strip $(SEQ_PROBE_KNOWN)),)
	mkdir -p $(SEQ_PROBE_DIR)_known
	$(SEQ_RANDOM_GEN) --seeds $(SEQ_PROBE_SEEDS) --out $(SEQ_PROBE_DIR)_known/cases --only $(SEQ_PROBE_KNOWN)
	@if $(call SEQ_PROBE_SIM,$(SEQ_PROBE_DIR)_known) && grep -qx "PASS" $(SEQ_PROBE_DIR)_known/run.log; \
	then echo "seq_probe known cases: PASS (listed as known failures)"; \
	else grep -E " errors$$" $(SEQ_PROBE_DIR)_known/run.log || true; \
	echo "seq_probe known cases: FAIL (known issues: $(strip $(SEQ_PROBE_KNOWN)))"; fi
else
	@echo "seq_probe known cases: none listed"
endif

# The port testbench runs vectors that its generator writes for each case, in both builds.
test-ingress:
	mkdir -p $(BUILD)/unit/ingress
ifeq ($(SIMULATOR),verilator)
	$(PYTHON) dv/ingress/run_ingress.py --out $(BUILD)/unit/ingress --seed $(SEED) --verilator
else
	$(PYTHON) dv/ingress/run_ingress.py --out $(BUILD)/unit/ingress --seed $(SEED) \
	  --sim "$(SIM_RUN) $(INC) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED)"
endif
	@echo "test ingress ($(SIMULATOR)): PASS"

# Top-level scenarios: pcap, model, simulation of the whole block and comparison. Scenarios in
# TOP_KNOWN_FAIL fail for a reason listed in the README's known issues; they run and report, and do not stop
# the build.
TOP_SCENARIOS  ?= smoke smoke_small three_feed window_edge wrap tick_fast heartbeat session refusal ring_full \
                 axi_error reset_mid headers stalled_feed reset_core_alone reset_axi_alone ro_heartbeat_idle \
                 ro_aging_boundary_long ro_t2_heartbeat_below_head ro_r6_truncated_head ro_recovery_after_b \
                 ro_window_full_above ro_session_two_holes ro_t5_same_cycle ring_wrap filter_threshold \
                 filter_sampling snapshot_traffic snapshot_scrub hist_two_lanes hist_back_to_back \
                 hist_peak_lane csr_first_cycle ro_t1_truncated_coverer ro_t4_straddle ro_random_5 ro_random_6 \
                 ro_random_7 ro_flush_window_full ro_reorder_drop_partway ro_hole_age_flush ro_t4_two_held \
                 ro_session_long ro_heartbeat_far ro_a_truncated_b_intact ro_recovery_four_held \
                 ro_recovery_alternate_held ro_s4_disable_mid_write ro_feed_disable ro_session_arriving \
                 ro_quota_held ro_recovery_before_b ro_t3_window1 ro_t3_window64 ro_timeouts_zero \
                 ro_hole_age_falling ro_timeouts_zero_handover ro_held_copies_w1 ro_held_copies_w2 \
                 ro_loss_at_arrival ro_session_past_2_32 ro_heartbeat_2_30 ro_s1_session_drain \
                 ro_s2_flush_heartbeat ro_s3_takeback_above ro_s3_takeback_below ro_s4_disable_reenable \
                 ro_s5_skew_leads ab_zero_skew_vlan ro_random_1 ro_random_4 ro_takeover_truncated_owner \
                 ro_takeover_truncated_head ro_m2_carried ro_b_overtakes_a ro_random_2 ro_random_3 \
                 ro_three_starts heartbeat_grant ro_drain_cut_announced ro_drain_cut_announced_large \
                 sweep_records_burst sweep_records_burst_2 reset_one_cycle reset_two_cycles reset_three_cycles \
                 ro_disable_at_header ro_disable_at_header_large ro_disable_in_decision ro_disable_after_decision \
                 ro_drain_lagging_window_full ro_drain_lagging_window_full_large ro_drain_lagging_below \
                 ro_drain_lagging_unended ro_drain_new_window_full ro_session_entry_reuse \
                 ro_session_entry_reuse_large ro_session_entry_reuse_third ro_session_entry_reuse_timeout \
                 ro_session_entry_reuse_window_full
# Known failures and their reasons are in the README's known issues.
TOP_KNOWN_FAIL ?=
TOP_SIM_CMD    := $(SIM_RUN) $(INC) -f {flist} $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) {seed} \
                  $(call SIM_RANDOM_INIT,{seed},atk_fh_{build})
TOP_RUN         = $(PYTHON) dv/tb/run_scenario.py --out $(BUILD)/top/$(1) --seed $(SEED) \
                  --sim-cmd "$(TOP_SIM_CMD)" dv/tests/cases/$(1).* > $(BUILD)/top/$(1).log 2>&1

.PHONY: test-top test-known-fail test-throughput
test-top: $(addprefix test-top-,$(TOP_SCENARIOS)) test-known-fail

test-top-%:
	mkdir -p $(BUILD)/top
	$(call TOP_RUN,$*) || { tail -40 $(BUILD)/top/$*.log; exit 1; }
	tail -1 $(BUILD)/top/$*.log

test-known-fail: $(addprefix known-top-,$(TOP_KNOWN_FAIL)) known-seq_random

# A known failure runs and reports like any scenario, and does not stop the build.
known-top-%:
	mkdir -p $(BUILD)/top
	@if $(call TOP_RUN,$*); then echo "$*: PASS (listed as a known failure)"; \
	else echo "$*: FAIL (known issue)"; fi

# Throughput, delay accuracy and latency targets: eight ports at line rate, 200,000 messages.
test-throughput:
	mkdir -p $(BUILD)/top
	$(call TOP_RUN,throughput) || { tail -40 $(BUILD)/top/throughput.log; exit 1; }
	grep -E "latency|tready|PASS" $(BUILD)/top/throughput.log
