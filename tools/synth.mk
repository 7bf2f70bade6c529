include syn/units.mk

SYNTH_TOOL     ?= $(or $(SYNTH_RUN),gatesyn)
SYNTH_SCRIPT   ?= tools/synth.tcl
SYNTH_DIR      ?= $(BUILD)/syn
SYNTH_THREADS  ?= 4
SYNTH_EFFORT   ?= medium
SYNTH_PLATFORM ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
SYNTH_VTS      ?= RVT
SYNTH_SOURCES  ?= $(sort $(wildcard rtl/*.v))
SYNTH_DEFINES  ?= ATK_SYNTH_MACROS
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Flop arrays above this size are refused, as in the layout flow. The limit is
# fixed, so a run cannot raise it.
override SYNTH_MEM_MAX_BITS := 4096

# Every run stops once it holds more than SYNTH_MEM_LIMIT_GB or leaves less
# than SYNTH_MEM_FLOOR_GB free, because the machine is shared and has no swap.
# It also stops after SYNTH_TIME_LIMIT_MIN of wall time.
SYNTH_MEM_LIMIT_GB   ?= 14
SYNTH_MEM_FLOOR_GB   ?= 2
SYNTH_TIME_LIMIT_MIN ?= 180
SYNTH_GUARD           = $(PYTHON) syn/mem_guard.py --limit-gb $(SYNTH_MEM_LIMIT_GB) --floor-gb $(SYNTH_MEM_FLOOR_GB) \
                          --time-limit-min $(SYNTH_TIME_LIMIT_MIN)

# LIBRARIES
# Standard cells come first because the first file sets the time unit.
SYNTH_LIB_DIR    = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS  = $(foreach vt,$(SYNTH_VTS), \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(vt)_SS_nldm_220123.lib \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_$(vt)_SS_nldm_220122.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_$(vt)_SS_nldm_211120.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_$(vt)_SS_nldm_211120.lib.gz \
                     $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_$(vt)_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib $(SYNTH_LIB_DIR)/fakeregfile*.lib))
SYNTH_LEFS       = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                   $(foreach vt,$(SYNTH_VTS),$(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_$(patsubst %VT,%,$(vt))_1x_220121a.lef) \
                   $(sort $(wildcard $(SYNTH_PLATFORM)/lef/fakeram*.lef $(SYNTH_PLATFORM)/lef/fakeregfile*.lef))

# With SYNTH_KEEP_STAGES set, a run also writes its inner stages into
# stages/ for the equivalence check. The netlist is the same either way.

# PER-UNIT CHOICES
# A unit may name its own effort as UNIT_EFFORT_<unit>; none does now. An
# effort given on the command line applies to every unit. UNIT_PATHS_<unit>
# (or PATHS) names endpoint groups whose worst register path the run reports.

synth_params = $(if $(PARAMS),$(PARAMS),$(UNIT_PARAMS_$(1)))
synth_effort = $(if $(filter command line,$(origin SYNTH_EFFORT)),$(SYNTH_EFFORT), \
                 $(or $(UNIT_EFFORT_$(1)),$(SYNTH_EFFORT)))
synth_resets = $(if $(UNIT_RESETS_$(1)),$(UNIT_RESETS_$(1)),rst)
synth_paths  = $(if $(PATHS),$(PATHS),$(UNIT_PATHS_$(1)))
synth_sdc    = $(if $(SDC),$(SDC),$(if $(wildcard syn/$(1).sdc),syn/$(1).sdc,syn/atk_fh.sdc))

# BLACK BOXES
# A build may take units as black boxes, each timed by the model of its own
# netlist (syn/boxes.mk). BOXES on the command line overrides the list, and an
# empty BOXES builds the design flat. A unit is never a box of its own run,
# and the run that makes a box's netlist builds that unit flat.
synth_boxes      = $(filter-out $(1),$(if $(filter command line,$(origin BOXES)),$(BOXES),$(UNIT_BOXES_$(1))))
synth_box_libs   = $(foreach box,$(2),$(SYNTH_DIR)/$(box)/model.lib)
synth_box_units  = $(foreach box,$(2),$(SYNTH_DIR)/$(box))
synth_box_checks = $(foreach box,$(call synth_boxes,$(1)),$(SYNTH_DIR)/$(box)/model_check.txt)

synth_run = $(call synth_run_boxes,$(1),$(call synth_boxes,$(1)))

define synth_run_boxes
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "$(strip synthesis of $(1) $(call synth_params,$(1)))$(if $(strip $(2)), with black boxes $(strip $(2)))"
	@SYNTH_TOP='$(1)' \
	SYNTH_OUT='$(SYNTH_DIR)/$(1)' \
	SYNTH_SDC='$(call synth_sdc,$(1))' \
	SYNTH_PARAMS='$(call synth_params,$(1))' \
	SYNTH_RESETS='$(call synth_resets,$(1))' \
	SYNTH_SOURCES='$(SYNTH_SOURCES)' \
	SYNTH_INCLUDES='rtl' \
	SYNTH_DEFINES='$(SYNTH_DEFINES)' \
	SYNTH_LIBS='$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(call synth_box_libs,$(1),$(2)))' \
	SYNTH_BOXES='$(strip $(2))' \
	SYNTH_BOX_UNITS='$(call synth_box_units,$(1),$(2))' \
	SYNTH_LEFS='$(strip $(SYNTH_LEFS))' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' \
	SYNTH_EFFORT='$(strip $(call synth_effort,$(1)))' \
	SYNTH_MEM_MAX_BITS='$(SYNTH_MEM_MAX_BITS)' \
	SYNTH_PATHS='$(call synth_paths,$(1))' \
	SYNTH_STAGES='$(if $(SYNTH_KEEP_STAGES),$(SYNTH_DIR)/$(1)/stages)' \
	$(SYNTH_GUARD) --record $(SYNTH_DIR)/$(1)/resources.txt -- \
	  $(SYNTH_TOOL) $(SYNTH_SCRIPT) > $(SYNTH_DIR)/$(1)/run.log 2>&1 || \
	  { tail -n 40 $(SYNTH_DIR)/$(1)/run.log; cat $(SYNTH_DIR)/$(1)/resources.txt; \
	    rm -f $(SYNTH_DIR)/$(1)/netlist.v $(SYNTH_DIR)/$(1)/summary.txt; exit 1; }
	@cat $(SYNTH_DIR)/$(1)/resources.txt >> $(SYNTH_DIR)/$(1)/summary.txt
	@cat $(SYNTH_DIR)/$(1)/summary.txt
endef

.PHONY: synth synth-unit synth-units synth-table synth-lint

# A run waits for the checked model of each of its boxes.
.SECONDEXPANSION:

synth-unit: $$(call synth_box_checks,$$(UNIT))
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	$(call synth_run,$(UNIT))

synth-unit-%: $$(call synth_box_checks,$$*)
	$(call synth_run,$*)

# A unit's netlist as a file, for the models of black boxes, built flat. It is
# made again when a source, the script or the unit list changes.
$(SYNTH_DIR)/%/netlist.v: $(SYNTH_SOURCES) $(wildcard rtl/*.vh) $(SYNTH_SCRIPT) syn/units.mk
	$(call synth_run_boxes,$*,)

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
	$(PYTHON) syn/synth_table.py $(SYNTH_DIR) $(SYNTH_UNITS) atk_fh_large > $(SYNTH_DIR)/table.rst
	@cat $(SYNTH_DIR)/table.rst

synth: $(call synth_box_checks,atk_fh_large)
	$(call synth_run,atk_fh_large)

synth-table:
	$(PYTHON) syn/synth_table.py $(SYNTH_DIR) $(SYNTH_UNITS) atk_fh_large > $(SYNTH_DIR)/table.rst
	@cat $(SYNTH_DIR)/table.rst

# LINT OF EACH UNIT
# The checks of the elaboration target, at the unit's large-build parameters.
SYNTH_LINT ?= $(or $(ELAB_RUN),gatesyn lint --rules chip --no-latches --check-all)

synth-lint: $(addprefix synth-lint-,$(SYNTH_UNITS))

synth-lint-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@$(SYNTH_LINT) --top $* -Irtl $(call synth_params,$*) $(SYNTH_SOURCES) > $(SYNTH_DIR)/$*/lint.log 2>&1; \
	  status=$$?; \
	  echo "lint $* exit $$status, $$(grep -c '^Warning' $(SYNTH_DIR)/$*/lint.log || true) warnings," \
	       "$$(grep -c '^ERROR' $(SYNTH_DIR)/$*/lint.log || true) errors"; \
	  exit $$status

include syn/boxes.mk
