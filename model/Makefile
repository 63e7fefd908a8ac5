# Murphi models of the downlink ring protocol, run with rumur.

BUILD ?= ../build/model
RUMUR_FLAGS ?= --threads 2
CFLAGS ?= -O2 -mcx16
VARIANTS := EARLY_FROM_PLAY SWEEP_BEHIND_PLAY

.PHONY: all check variants

all: check variants

$(BUILD):
	mkdir -p $(BUILD)

check: | $(BUILD)
	rumur $(RUMUR_FLAGS) --output $(BUILD)/dl_ring.c dl_ring.m
	cc $(CFLAGS) -o $(BUILD)/dl_ring $(BUILD)/dl_ring.c -lpthread
	timeout 300 $(BUILD)/dl_ring > $(BUILD)/dl_ring.log 2>&1 || { tail -40 $(BUILD)/dl_ring.log; exit 1; }
	grep -q "No error found" $(BUILD)/dl_ring.log
	grep "states, " $(BUILD)/dl_ring.log | tail -1

# Each variant restores a rule that the model rejected; it must fail.
variants: | $(BUILD)
	@for variant in $(VARIANTS); do \
	  sed "s/  $$variant: false;/  $$variant: true;/" dl_ring.m > $(BUILD)/$$variant.m; \
	  rumur $(RUMUR_FLAGS) --output $(BUILD)/$$variant.c $(BUILD)/$$variant.m || exit 1; \
	  cc $(CFLAGS) -o $(BUILD)/$$variant $(BUILD)/$$variant.c -lpthread || exit 1; \
	  if timeout 300 $(BUILD)/$$variant > $(BUILD)/$$variant.log 2>&1; then \
	    echo "$$variant: no counterexample"; exit 1; \
	  fi; \
	  grep -q "error trace" $(BUILD)/$$variant.log || { echo "$$variant: no trace"; exit 1; }; \
	  echo "$$variant: $$(grep -m1 -E 'failed|violated' $(BUILD)/$$variant.log | sed 's/^[[:space:]]*//')"; \
	done
