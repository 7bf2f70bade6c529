# PLANTED FAULTS
# Every unit's rows run in CI. A survivor fails the target unless its proof passes in the same run or it
# is one of the two waived rows.
MUTANT_CI_UNITS ?= lib sequencer xbar bank buffer buffer_large records stats csr ingress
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

# EQUIVALENCE PROOFS
# One miter a proved row, in dv/mutants/proofs/. The checks plant a killed row of the same file in
# the faulty copy instead, and pass only when the miter then fails.
MUTANT_PROOFS       := $(sort $(basename $(notdir $(wildcard dv/mutants/proofs/*.sby))))
MUTANT_PROOF_CHECKS := M12:M13 M14:M15 M26:M27

.PHONY: mutant-proofs mutant-proof-checks $(addprefix mutant-proof-,$(MUTANT_PROOFS))

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

$(addprefix mutant-proof-,$(MUTANT_PROOFS)): mutant-proof-%:
	$(PYTHON) dv/mutants/prove.py $* --build $(BUILD) --sby $(SBY)

mutant-proof-checks:
	$(foreach pair,$(MUTANT_PROOF_CHECKS),\
	  $(PYTHON) dv/mutants/prove.py $(word 1,$(subst :, ,$(pair))) --plant $(word 2,$(subst :, ,$(pair))) \
	    --build $(BUILD) --sby $(SBY) &&) true
