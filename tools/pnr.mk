# The layout runs the stock OpenROAD flow scripts with laypnr in place of
# openroad, on the netlist of the unit's own synthesis run.

PNR_FLOW_HOME  ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR_EXE        ?= /usr/local/bin/laypnr
PNR_DIR        ?= $(BUILD)/pnr
PNR_CONFIG     ?= syn/pnr/config.mk
PNR_CORES      ?= 3
PNR_TIME_LIMIT_MIN ?= 120

# The flow is called by name, not as $(MAKE), so that make -n does not start it.
PNR_FLOW_MAKE ?= make

# Every unit of the synthesis list is laid out. make pnr runs PNR_JOBS layouts
# at a time and goes on past a failed unit, so that the table shows them all.
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_JOBS  ?= 2

# CLOCK TREE
# The packet buffer's tree reached 383 ps of skew among its RAM macros, and the
# hold buffers that this asked for on its inputs cost setup at the slow corner,
# so its tree is bounded. CTS_ARGS replaces the flow's own two arguments, both
# of which laypnr applies always.
PNR_CTS_ARGS_atk_pkt_buffer ?= -max_skew 40

pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base

.PHONY: pnr pnr-table

# SYNTHESIS FOR LAYOUT
# The layout's netlist comes with the stages that the equivalence check reads.
$(SYNTH_DIR)/%/stages/ladder.txt: SYNTH_KEEP_STAGES := 1
.PRECIOUS: $(SYNTH_DIR)/%/stages/ladder.txt
$(SYNTH_DIR)/%/stages/ladder.txt: $(SYNTH_SOURCES) $(wildcard rtl/*.vh) $(SYNTH_SCRIPT) syn/units.mk syn/atk_fh.sdc
	$(call synth_run_boxes,$*,)

# ONE UNIT
# Every run starts from an empty folder, because the flow does not see a change
# of its configuration. The flow would also run its own synthesis on each call,
# so the netlist and the constraints are put in place as its synthesis results,
# and make is told with -o that these are up to date.
pnr-unit-%: $(SYNTH_DIR)/%/stages/ladder.txt
	@echo "layout of $*"
	@rm -rf $(addprefix $(PNR_DIR)/$*/,results logs reports objects flow.log equiv)
	@mkdir -p $(call pnr_results,$*)
	cp -p $(SYNTH_DIR)/$*/netlist.v $(call pnr_results,$*)/1_2_yosys.v
	cp -p syn/atk_fh.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  timeout $$(( $(PNR_TIME_LIMIT_MIN) * 60 )) \
	  $(PNR_FLOW_MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	    OPENROAD_EXE=$(PNR_EXE) \
	    NUM_CORES=$(PNR_CORES) \
	    PNR_UNIT=$* \
	    PNR_NETLIST=$(abspath $(SYNTH_DIR)/$*/netlist.v) \
	    PNR_SOURCE_DIR=$(CURDIR) \
	    $(if $(PNR_CTS_ARGS_$*),CTS_ARGS='$(PNR_CTS_ARGS_$*)') \
	    -o $(abspath $(call pnr_results,$*))/1_2_yosys.v \
	    -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc \
	    finish > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { status=$$?; tail -n 40 $(PNR_DIR)/$*/flow.log; \
	    if [ $$status -eq 124 ]; then echo "layout of $* stopped after $(PNR_TIME_LIMIT_MIN) minutes"; fi; \
	    exit 1; }
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_DIR) $*

# EVERY UNIT
# The table is written whether or not every unit passed, and the target fails
# when a layout or a proof failed or a unit has no report.
.PHONY: pnr-units
pnr-units: $(addprefix equiv-unit-,$(PNR_UNITS))

# Reports of an earlier run are removed first, so that a unit whose synthesis
# fails has no figures in the table.
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -rf $(foreach unit,$(PNR_UNITS),$(addprefix $(PNR_DIR)/$(unit)/,reports logs equiv))
	@status=0; \
	  $(MAKE) -k -j$(PNR_JOBS) pnr-units || status=1; \
	  $(PYTHON) syn/pnr/pnr_report.py --table $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/table.rst || status=1; \
	  cat $(PNR_DIR)/table.rst; \
	  exit $$status

pnr-table:
	$(PYTHON) syn/pnr/pnr_report.py --table $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/table.rst
	@cat $(PNR_DIR)/table.rst
