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
GATE_CHECK_CYCLES ?= 400
GATE_SIM       = poppy sim --cache $(BUILD)/sim-cache --timescale 1ns/1ps -nospecify $(GATE_CELLS) $(GATE_NETLIST)

.PHONY: gate-small gate-small-reset gate-small-scenario
gate-small: gate-small-reset gate-small-scenario

# Control outputs known in every cycle after reset, from unknown state.
gate-small-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(GATE_SIM) -f dv/gate/gate_reset.f --top tb --seed $(SEED) +check_cycles=$(GATE_CHECK_CYCLES) \
	  > $(GATE_DIR)/reset.log 2>&1 || { tail -40 $(GATE_DIR)/reset.log; exit 1; }
	grep -qx "PASS" $(GATE_DIR)/reset.log || { tail -40 $(GATE_DIR)/reset.log; exit 1; }
	@grep "^control outputs checked" $(GATE_DIR)/reset.log

# One top-level scenario on the netlist, checked against the reference model.
gate-small-scenario: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	$(PYTHON) dv/tb/run_scenario.py --netlist --out $(GATE_DIR)/$(GATE_SCENARIO) --seed $(SEED) \
	  --sim-cmd "$(GATE_SIM) -f dv/gate/gate_small.f --top tb --seed {seed}" \
	  dv/tests/cases/$(GATE_SCENARIO).* > $(GATE_DIR)/$(GATE_SCENARIO).log 2>&1 || \
	  { tail -40 $(GATE_DIR)/$(GATE_SCENARIO).log; exit 1; }
	tail -1 $(GATE_DIR)/$(GATE_SCENARIO).log
