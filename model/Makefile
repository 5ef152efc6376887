# ==============================================================================
# Makefile : check the Murphi models with rumur
# ==============================================================================

BUILD   ?= ../build/model
THREADS ?= 2
MODELS  := inr_protocol inr_pipeline

.PHONY: model
model: $(MODELS:%=$(BUILD)/%.log)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	rumur --threads $(THREADS) --deadlock-detection stuck --pack-state off --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	cc -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

# The verifier exits non-zero on any error, so a failed check fails the target.
$(BUILD)/%.log: $(BUILD)/%.bin
	$< > $@.tmp 2>&1 || { tail -n 40 $@.tmp; exit 1; }
	mv $@.tmp $@
	grep -A3 '^State Space Explored' $@
