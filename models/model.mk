MODEL_DIR ?= build/model
MODEL_NAMES := migration qm_pipeline
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16 -pthread

.PHONY: model
.SECONDARY: $(MODEL_NAMES:%=$(MODEL_DIR)/%.c) $(MODEL_NAMES:%=$(MODEL_DIR)/%.bin)
model: $(MODEL_NAMES:%=$(MODEL_DIR)/%.pass)

$(MODEL_DIR)/%.c: models/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

# a verifier that errs, deadlocks or runs out of time fails the target
$(MODEL_DIR)/%.pass: $(MODEL_DIR)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(abspath $<) > $(MODEL_DIR)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	if [ $$rc -eq 124 ]; then echo "model $*: did not finish in $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$*.log; then \
	  echo "model $*: failed, see $(MODEL_DIR)/$*.log"; \
	  grep -A2 "error trace for" $(MODEL_DIR)/$*.log; exit 1; \
	fi; \
	grep -E "^[[:space:]]*[0-9]+ states" $(MODEL_DIR)/$*.log | sed "s/^[[:space:]]*/model $*: /"; \
	echo "model $*: passed in $$((end - start)) s"
	@touch $@
