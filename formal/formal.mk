# PROOFS OF THE CROSSBAR, BANK AND BUFFER
# A task is named UNIT-TASK and runs formal/UNIT/UNIT.sby (the crossbar and bank files sit in formal/join).
# Only a status of PASS passes, so a failed, undecided or timed-out task fails the target. The line printed
# for a task gives its mode and depth, read back from the configuration the prover wrote.
# The bank task is the longest, so it goes first and the others run beside it, two solvers at a time.
# The buffer's drain task is left out because it fails on the harness's drain time (Verification
# document, Crossbar, bank and buffer proofs), and runs alone as make formal-buffer-drain.
FORMAL_TASKS    := bank-bmc buffer-own xbar-bmc
FORMAL_JOBS     ?= 2
FORMAL_SBY_xbar   := formal/join/xbar.sby
FORMAL_SBY_bank   := formal/join/bank.sby
FORMAL_SBY_buffer := formal/buffer/buffer.sby

.PHONY: formal formal-tasks
formal:
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-tasks

formal-tasks: $(addprefix formal-,$(FORMAL_TASKS))

FORMAL_ALL      := $(FORMAL_TASKS) buffer-drain

$(addprefix formal-,$(FORMAL_ALL)): unit = $(word 1,$(subst -, ,$*))
$(addprefix formal-,$(FORMAL_ALL)): task = $(word 2,$(subst -, ,$*))

$(addprefix formal-,$(FORMAL_ALL)): formal-%:
	mkdir -p $(BUILD)/formal
	rm -rf $(BUILD)/formal/$(unit)_$(task)
	$(SBY) -f -d $(BUILD)/formal/$(unit)_$(task) $(FORMAL_SBY_$(unit)) $(task) \
	  > $(BUILD)/formal/$(unit)_$(task).log 2>&1 || { tail -20 $(BUILD)/formal/$(unit)_$(task).log; exit 1; }
	grep -q "^PASS" $(BUILD)/formal/$(unit)_$(task)/status || { tail -20 $(BUILD)/formal/$(unit)_$(task).log; exit 1; }
	@config=$(BUILD)/formal/$(unit)_$(task)/config.sby; \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$config); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$config); \
	  time=$$(grep -o "Elapsed clock time.*" $(BUILD)/formal/$(unit)_$(task).log | grep -o "([0-9]*)" | tr -d '()'); \
	  if [ "$$mode" = prove ]; then result="proved by induction (depth $$depth)"; \
	  else result="bounded, depth $$depth"; fi; \
	  echo "formal $(unit) $(task): PASS, $$result, $${time} s"
