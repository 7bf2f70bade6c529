SHELL      := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
RUMUR      ?= rumur
CC         ?= cc
JOBS       ?= $(shell nproc)
SEED       ?= 1

include tools/tools.mk
include tools/synth.mk

BUILDS     := large small
INC        := -Irtl

VERILATOR_SIM := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j $(JOBS) $(INC)

.PHONY: all ci lint elab test model clean
all: ci
ci: lint test elab mutants-ci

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

# MODELS
model:
	$(MAKE) -C dv/murphi RUMUR=$(RUMUR) CC=$(CC) BUILD=$(abspath $(BUILD))/murphi

clean:
	rm -rf $(BUILD)
