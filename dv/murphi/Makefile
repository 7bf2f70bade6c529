RUMUR   ?= rumur
CC      ?= cc
BUILD   ?= ../../build/murphi
THREADS ?= 1

MODELS := seq_engine coverage_list feed_protocol bank_pipeline

.PHONY: all $(MODELS)
all: $(MODELS)

# A model passes only when the checker reports no error and exits with 0. A
# cover that is never reached counts as an error.
$(MODELS): %:
	mkdir -p $(BUILD)
	$(RUMUR) --threads $(THREADS) --output $(BUILD)/$*.c $*.m
	$(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	$(BUILD)/$* > $(BUILD)/$*.log 2>&1 || { tail -60 $(BUILD)/$*.log; exit 1; }
	tail -8 $(BUILD)/$*.log
