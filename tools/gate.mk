# Gate-level runs of the small build. Its netlist runs in Poppy with the cell
# models of the kit and our macro models, from unknown state and with the
# specify blocks off. The netlist has no hierarchy, so no checker or monitor is
# bound. These runs are started by hand and are not part of CI.

GATE_TOP      := atk_fh_small
GATE_DIR       = $(BUILD)/gate
GATE_NETLIST   = $(SYNTH_DIR)/$(GATE_TOP)/netlist.v
GATE_CELLS     = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*_$(SYNTH_VTS)_*.v)) \
                 $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATE_SCENARIO ?= smoke_small
GATE_THREADS  ?= 3
GATE_SIM       = poppy sim --cache $(BUILD)/sim-cache --threads $(GATE_THREADS) --timescale 1ns/1ps -nospecify \
                 $(GATE_CELLS) $(GATE_NETLIST)

# The reset check runs until STATUS.INIT_DONE, which the small build reaches about 4,600 cycles after
# reset, then configures the block and checks GATE_CHECK_CYCLES more. A run that has not seen
# INIT_DONE by GATE_INIT_LIMIT fails.
GATE_RESET_CYCLES ?= 8
GATE_CHECK_CYCLES ?= 400
GATE_INIT_LIMIT   ?= 20000
GATE_RESET_ARGS    = +reset_cycles=$(GATE_RESET_CYCLES) +check_cycles=$(GATE_CHECK_CYCLES) \
                     +init_limit=$(GATE_INIT_LIMIT)

.PHONY: gate-small gate-small-reset gate-small-reset-rtl gate-small-scenario
gate-small: gate-small-reset gate-small-scenario

# Control outputs known in every cycle after reset, from unknown state.
gate-small-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(GATE_SIM) -f dv/gate/gate_reset.f --top tb --seed $(SEED) $(GATE_RESET_ARGS) \
	  > $(GATE_DIR)/reset.log 2>&1 || { tail -40 $(GATE_DIR)/reset.log; exit 1; }
	grep -qx "PASS" $(GATE_DIR)/reset.log || { tail -40 $(GATE_DIR)/reset.log; exit 1; }
	@grep "^control outputs checked\|^init_done" $(GATE_DIR)/reset.log

# The same testbench on the RTL from unknown state, in four states, to debug it without a netlist.
gate-small-reset-rtl:
	mkdir -p $(GATE_DIR)
	$(SIM_RUN) $(INC) --timescale 1ns/1ps -f dv/gate/gate_reset_rtl.f --top tb --seed $(SEED) $(GATE_RESET_ARGS) \
	  > $(GATE_DIR)/reset_rtl.log 2>&1 || { tail -40 $(GATE_DIR)/reset_rtl.log; exit 1; }
	grep -qx "PASS" $(GATE_DIR)/reset_rtl.log || { tail -40 $(GATE_DIR)/reset_rtl.log; exit 1; }
	@grep "^control outputs checked\|^init_done" $(GATE_DIR)/reset_rtl.log

# One top-level scenario on the netlist, checked against the reference model.
gate-small-scenario: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(PYTHON) dv/tb/run_scenario.py --netlist --out $(GATE_DIR)/$(GATE_SCENARIO) --seed $(SEED) \
	  --sim-cmd "$(GATE_SIM) -f dv/gate/gate_small.f --top tb --seed {seed}" \
	  dv/tests/cases/$(GATE_SCENARIO).* > $(GATE_DIR)/$(GATE_SCENARIO).log 2>&1 || \
	  { tail -40 $(GATE_DIR)/$(GATE_SCENARIO).log; exit 1; }
	tail -1 $(GATE_DIR)/$(GATE_SCENARIO).log
