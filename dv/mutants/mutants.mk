# PLANTED FAULTS
# Units whose own tests pass and whose rows are all killed or waived. The units left out have survivors
# listed in the README's known issues.
MUTANT_CI_UNITS ?= lib sequencer xbar bank records stats csr
MUTANT_JOBS     ?= 3
MUTANT_ARGS     ?=

# A test log line that marks a simulator build error, set next to the simulator variables.
MUTANT_BUILD_ERROR ?=

MUTANT_RUN = $(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) \
             $(if $(SIMULATOR),--make-var SIMULATOR=$(SIMULATOR)) --make-var JOBS=2 \
             $(if $(MUTANT_BUILD_ERROR),--build-error-pattern '$(MUTANT_BUILD_ERROR)') \
             $(MUTANT_ARGS)

.PHONY: mutants mutants-ci

mutants:
	$(MUTANT_RUN) --ci-units "$(MUTANT_CI_UNITS)" --results dv/mutants/results.tsv

mutants-ci:
	$(MUTANT_RUN) --units "$(MUTANT_CI_UNITS)" --ci-units "$(MUTANT_CI_UNITS)" \
	  --results $(BUILD)/mutants/results-ci.tsv
