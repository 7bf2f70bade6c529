# Unit testbenches: name, file list and defines; every testbench top is tb.
UNIT_TESTS := lib sequencer seq_index seq_random xbar bank join buffer buffer_large records stats csr

UNIT_F_lib       := dv/lib/lib.f
UNIT_F_sequencer := dv/sequencer/sequencer.f
UNIT_F_seq_index := dv/sequencer/seq_index.f
UNIT_F_seq_random := dv/sequencer/seq_random.f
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
	$(BUILD)/unit/$*/obj/sim +seed=$(SEED) > $(BUILD)/unit/$*/run.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
else
	$(SIM_RUN) $(INC) $(UNIT_DEFS_$*) -f $(UNIT_F_$*) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED) +seed=$(SEED) \
	  > $(BUILD)/unit/$*/run.log 2>&1 || { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
endif
	grep -qx "PASS" $(BUILD)/unit/$*/run.log && ! grep -q "^FAIL" $(BUILD)/unit/$*/run.log || \
	  { tail -40 $(BUILD)/unit/$*/run.log; exit 1; }
	@echo "test $* ($(SIMULATOR)): PASS"

# Random sequencer traffic: the generator writes each case's events and, for the cases whose timing
# the model follows exactly, the model's verdicts, outcomes, records and counters. Cases and directed
# cases that fail on a listed known issue run in known-seq_random, which reports and does not stop
# the build. One case runs alone with SEQ_RANDOM_KNOWN=name, and SEQ_RANDOM_ARGS=+trace lists its
# events, verdicts, outcomes and records.
SEQ_RANDOM_GEN   = $(PYTHON) dv/sequencer/gen_seq_random.py
# Directed cases from the generator in the known list, each for a rule the sequencer does not yet follow:
#   t4_two_held_ranges          the owner delivers the second held range with DELIVER (joined twice)
#   takeover_truncated_owner    no takeover after a truncated owner, the hole is declared lost instead
#   takeover_truncated_head     no takeover after a truncated head is released, the hole is declared lost
#   m2_past_head_entry_carries  a live copy past the head is held where an entry carries the number
#   flush_held_still_arriving   the flush waits for the held packet's END and releases its cut message
#   hole_age_falling_times      the hole ages from the earlier arrival, not the earlier packet time
# The random cases exact_w8_fall_* (falling packet times) fail on the hole-age rule as well, and like
# exact_w8_span_* (recovery through several held ranges) on the faults of the other exact cases.
# exact_w8_takeover_* (truncated owners and heads with a copy past them) fail on the missing takeover.
SEQ_RANDOM_KNOWN ?= exact_w1_s1 exact_w1_s2 exact_w1_s3 exact_w2_s1 exact_w2_s2 exact_w2_s3 exact_w8_s2 \
                    exact_w8_s3 exact_w8_session_s1 exact_w8_session_s2 exact_w2_session_s3 \
                    t4_two_held_ranges takeover_truncated_owner takeover_truncated_head \
                    m2_past_head_entry_carries flush_held_still_arriving hole_age_falling_times \
                    exact_w8_fall_s1 exact_w8_fall_s2 exact_w8_span_s1 exact_w8_span_s2 \
                    exact_w8_takeover_s1 exact_w8_takeover_s2

.PHONY: seq-random-cases known-seq_random
test-seq_random: seq-random-cases

# The random testbench must build the same sequencer as the directed one.
seq-random-cases:
	diff <(grep -v '^dv/sequencer/tb_' dv/sequencer/sequencer.f) <(grep -v '^dv/sequencer/tb_' $(UNIT_F_seq_random)) || \
	  { echo "dv/sequencer/seq_random.f lists other design files than dv/sequencer/sequencer.f"; exit 1; }
	$(SEQ_RANDOM_GEN) --out $(BUILD)/unit/seq_random/cases --skip $(SEQ_RANDOM_KNOWN)

known-seq_random:
	mkdir -p $(BUILD)/unit/seq_random_known
	$(SEQ_RANDOM_GEN) --out $(BUILD)/unit/seq_random_known/cases --only $(SEQ_RANDOM_KNOWN)
	@if $(SIM_RUN) $(INC) -DSEQ_DIRECTED_KNOWN -DSEQ_CASES='"$(BUILD)/unit/seq_random_known/cases/cases.lst"' \
	  -f $(UNIT_F_seq_random) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED) +seed=$(SEED) $(SEQ_RANDOM_ARGS) \
	  > $(BUILD)/unit/seq_random_known/run.log 2>&1 && grep -qx "PASS" $(BUILD)/unit/seq_random_known/run.log; \
	then echo "seq_random known cases: PASS (listed as known failures)"; \
	else grep -E " errors$$" $(BUILD)/unit/seq_random_known/run.log || true; \
	echo "seq_random known cases: FAIL (known issues)"; fi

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
TOP_SCENARIOS  ?= smoke smoke_small ab_zero_skew_vlan three_feed window_edge wrap tick_fast heartbeat \
                  session refusal ring_full axi_error reset_mid headers stalled_feed reset_core_alone \
                  reset_axi_alone ro_heartbeat_idle ro_timeouts_zero ro_aging_boundary_long \
                  ro_t3_window1 ro_t3_window64 ro_t2_heartbeat_below_head ro_r6_truncated_head \
                  ro_recovery_after_b ro_recovery_before_b ro_quota_held ro_window_full_above \
                  ro_session_two_holes ro_random_1 ro_t5_same_cycle ro_feed_disable \
                  ring_wrap filter_threshold filter_sampling snapshot_traffic snapshot_scrub \
                  hist_two_lanes \
                  hist_back_to_back hist_peak_lane csr_first_cycle ro_t1_truncated_coverer ro_t4_straddle \
                  ro_random_2 ro_random_3 ro_timeouts_zero_handover ro_random_4 ro_random_5 ro_random_6 \
                  ro_random_7 ro_flush_window_full ro_reorder_drop_partway ro_hole_age_flush \
                  ro_s4_disable_mid_write
# Known failures and their reasons are in the reorder table of doc/verification.rst.
TOP_KNOWN_FAIL ?= ro_t4_two_held ro_takeover_truncated_owner ro_takeover_truncated_head ro_m2_carried \
                  ro_session_arriving ro_hole_age_falling ro_heartbeat_far ro_session_long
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
