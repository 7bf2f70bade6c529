SHELL      := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
RUMUR      ?= rumur
SBY        ?= sby
CC         ?= cc
JOBS       ?= $(shell nproc)
SEED       ?= 1

include tools/tools.mk
include tools/synth.mk
include tools/gate.mk
include tools/pnr.mk
include tools/equiv.mk

BUILDS     := large small
INC        := -Irtl

VERILATOR_SIM := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j $(JOBS) $(INC)

.PHONY: all ci lint elab test model clean
all: ci
ci: lint test elab mutants-ci formal

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall $(INC) rtl/atk_lint.vlt -f rtl/atk_fh_$*.f --top-module atk_fh_$*
	$(SLANG) --quiet $(INC) -f rtl/atk_fh_$*.f --top atk_fh_$*

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	$(ELAB_RUN) --top atk_fh_$* $(INC) -f rtl/atk_fh_$*.f > $(BUILD)/elab/$*.log 2>&1 || \
	  { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# TESTS
include dv/tests.mk
include dv/mutants/mutants.mk
include formal/formal.mk

# MODELS
# Two checkers run at a time on one thread each.
model:
	$(MAKE) -j2 -C dv/murphi RUMUR=$(RUMUR) CC=$(CC) BUILD=$(abspath $(BUILD))/murphi

# PROOFS
# The crossbar, bank and buffer proofs (make formal) run in CI from formal/formal.mk. The sequencer's proof is
# run by hand and not in CI. Each task must end in PASS, so a failed, undecided or timed-out task fails the
# target. The task past keeps away the triggers of the faults that bmc finds first and is run alone
# (make formal-sequencer-past) to look deeper.
FORMAL_SEQ_TASKS := bmc joins reset1 cover

.PHONY: formal-sequencer
formal-sequencer: $(addprefix formal-sequencer-,$(FORMAL_SEQ_TASKS))

formal-sequencer-%:
	mkdir -p $(BUILD)/formal
	rm -rf $(BUILD)/formal/sequencer_$*
	$(SBY) -f -d $(BUILD)/formal/sequencer_$* formal/sequencer/sequencer.sby $* \
	  > $(BUILD)/formal/sequencer_$*.log 2>&1 || { tail -20 $(BUILD)/formal/sequencer_$*.log; exit 1; }
	grep -q "^PASS" $(BUILD)/formal/sequencer_$*/status || { tail -20 $(BUILD)/formal/sequencer_$*.log; exit 1; }
	@echo "formal sequencer $*: PASS"

clean:
	rm -rf $(BUILD)
