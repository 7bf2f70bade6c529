# Team tools behind the generic make variables used by the Makefile.

# SIMULATOR
SIM_RUN        = poppy sim --cache $(BUILD)/sim-cache
SIM_SEED_FLAG  = --seed
SIM_TOP_FLAG   = --top
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# ELABORATION CHECK
ELAB_RUN = gatesyn lint --rules chip --no-latches --check-all

# SYNTHESIS
SYNTH_RUN = gatesyn

# A simulator log line that marks a build error rather than a failed test
MUTANT_BUILD_ERROR = ^[^ ]+\.s?v:[0-9]+: error: 
