# Each routed netlist is proved against the RTL of its unit, read at the same
# parameters. eqcheck refuses a path through a symbolic link and inputs in its
# working folder, so it runs in the real folder with its inputs in in/.

EQUIV_TOOL       ?= eqcheck
EQUIV_REF        ?= gatesyn ref
EQUIV_WALL_S     ?= 3600
EQUIV_THREADS    ?= 2
EQUIV_RESET_CYCLES ?= 2
EQUIV_LIBS        = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

equiv_dir = $(PNR_DIR)/$(1)/equiv

comma := ,
space := $(empty) $(empty)

equiv_job = \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files:" $(foreach lib,$(EQUIV_LIBS),"  - '$(lib)'") \
  "mode: replace" \
  "golden_x: $$golden_x" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "reset: {$(subst :,: ,$(subst $(space),$(comma) ,$(foreach reset,$(call synth_resets,$(1)),$(reset):1)))}" \
  "reset_cycles: $(EQUIV_RESET_CYCLES)" \
  "hints: ['in/stages']" \
  "threads: $(EQUIV_THREADS)" \
  "budget_wall_s: $(EQUIV_WALL_S)" \
  "report_json: 'report.json'" \
  "log_file: 'check.log'"

.PHONY: equiv-unit-%

# Where the reference holds an x (a read past the end of a memory, say), the
# netlist may give any value there, as synthesis was free to choose one.
# Exit 0 alone is a pass. 1 is a difference, 2 no answer within the budget,
# and the others a refused input or a tool that could not run.
equiv-unit-%: pnr-unit-%
	@rm -rf $(call equiv_dir,$*)
	@mkdir -p $(call equiv_dir,$*)/in
	@echo "equivalence of $*"
	@$(EQUIV_REF) --top $* -Irtl $(addprefix -D,$(SYNTH_DEFINES)) $(call synth_params,$*) \
	  $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) --findings $(call equiv_dir,$*)/in/findings.txt \
	  -o $(call equiv_dir,$*)/in/ref.v $(SYNTH_SOURCES) > $(call equiv_dir,$*)/ref.log 2>&1 || \
	  { tail -n 20 $(call equiv_dir,$*)/ref.log; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(call equiv_dir,$*)/in/net.v
	@cp -r $(SYNTH_DIR)/$*/stages $(call equiv_dir,$*)/in/stages
	@golden_x=free; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(call equiv_dir,$*)/in/findings.txt; then \
	    golden_x=dont_care; fi; \
	  printf '%s\n' $(call equiv_job,$*) > $(call equiv_dir,$*)/job.yaml
	@cd $$(realpath $(call equiv_dir,$*)); \
	  status=0; $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
	  echo "equivalence $* exit $$status" | tee status.txt; \
	  test $$status -eq 0 || { tail -n 20 run.log; exit 1; }
