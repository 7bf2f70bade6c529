# MODELS OF BLACK BOXES
# OpenSTA writes a Liberty model of a unit's netlist, with the unit's own
# delays between its pins and its registers.
STA ?= sta

$(SYNTH_DIR)/%/model.lib: $(SYNTH_DIR)/%/netlist.v syn/timing_model.tcl
	@echo "timing model of $*"
	@grep -qx "boxes 0" $(SYNTH_DIR)/$*/summary.txt || \
	  { echo "the netlist of $* holds black boxes or has no summary"; exit 1; }
	@MODEL_TOP='$*' \
	MODEL_NETLIST='$<' \
	MODEL_SDC='$(call synth_sdc,$*)' \
	MODEL_LIBS='$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))' \
	MODEL_OUT='$@' \
	$(SYNTH_GUARD) --record $(SYNTH_DIR)/$*/model_resources.txt -- \
	  $(STA) -no_init -no_splash -exit syn/timing_model.tcl > $(SYNTH_DIR)/$*/model.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/$*/model.log; rm -f $@; exit 1; }
	@grep "^model of" $(SYNTH_DIR)/$*/model.log
	@cat $(SYNTH_DIR)/$*/model_resources.txt

# CHECK OF A MODEL
# A second model is built from the port slacks of the same netlist, and the
# two must agree on every setup time and clock-to-output delay. OpenSTA's
# model can time an output short when its net also has loads inside the unit,
# and can leave out the clock-to-output arc of an output that an input also
# reaches, so the check fails on such a unit instead of timing it short.
$(SYNTH_DIR)/%/model_check.txt: $(SYNTH_DIR)/%/model.lib syn/box_model.tcl syn/model_check.py
	@echo "check of the timing model of $*"
	@MODEL_TOP='$*' \
	MODEL_NETLIST='$(SYNTH_DIR)/$*/netlist.v' \
	MODEL_SDC='$(call synth_sdc,$*)' \
	MODEL_LIBS='$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))' \
	MODEL_OUT='$(SYNTH_DIR)/$*/model_check.lib' \
	$(SYNTH_GUARD) --record $(SYNTH_DIR)/$*/model_check_resources.txt -- \
	  $(STA) -no_init -no_splash -exit syn/box_model.tcl > $(SYNTH_DIR)/$*/model_check.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/$*/model_check.log; exit 1; }
	@$(PYTHON) syn/model_check.py $< $(SYNTH_DIR)/$*/model_check.lib > $@.tmp || \
	  { cat $@.tmp; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@
	@cat $@

synth-model-%: $(SYNTH_DIR)/%/model_check.txt
	@true

# Keep the unit netlist that a model was made from.
.PRECIOUS: $(SYNTH_DIR)/%/netlist.v $(SYNTH_DIR)/%/model.lib
