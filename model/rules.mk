# Protocol models, run by hand outside CI.

MODEL_DIR := $(BUILD_DIR)/model
MODELS := host_port bank_pipe
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_THREADS ?= 4

.PHONY: $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# The bank model ends idle with no rule enabled, so its hangs are caught by the liveness property instead.
RUMUR_FLAGS_bank_pipe := --deadlock-detection off

$(MODEL_DIR)/%.c: model/%.m
	mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads $(MODEL_THREADS) $(RUMUR_FLAGS_$*) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# The checker exits non-zero on any failed invariant, liveness property, deadlock or missed cover.
$(addprefix model-,$(MODELS)): model-%: $(MODEL_DIR)/%
	@echo "model $*"
	@start=$$(date +%s); \
	timeout 300 ./$< > $(MODEL_DIR)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -v 'states explored in' $(MODEL_DIR)/$*.log | tail -n 12; \
	echo "model $* took $$((end - start)) s, exit status $$status"; \
	exit $$status
