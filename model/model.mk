# Protocol models checked with rumur, run by hand outside CI.
MODEL_DIR := $(BUILD)/model
MODEL_NAMES := credit reseq
MODEL_LIMIT := 300

.PHONY: model $(MODEL_NAMES:%=model-%)

model: $(MODEL_NAMES:%=model-%)

$(MODEL_DIR):
	mkdir -p $@

$(MODEL_DIR)/%.c: model/%.m | $(MODEL_DIR)
	rumur --threads 2 --pack-state off --deadlock-detection stuck --output $@ $<

# The generated verifier needs 16-byte compare-and-swap.
$(MODEL_DIR)/%.run: $(MODEL_DIR)/%.c
	gcc -O2 -mcx16 -std=c11 -w -o $@ $< -lpthread

# A run fails on any error, and on a time-out, which means the model must be cut down.
$(MODEL_NAMES:%=model-%): model-%: $(MODEL_DIR)/%.run
	@start=$$(date +%s); rc=0; \
	timeout $(MODEL_LIMIT) $< > $(MODEL_DIR)/$*.log 2>&1 || rc=$$?; \
	end=$$(date +%s); \
	grep -E 'states, .* rules fired' $(MODEL_DIR)/$*.log || true; \
	echo "model $*: exit $$rc after $$((end - start)) s, log in $(MODEL_DIR)/$*.log"; \
	if [ $$rc -eq 124 ]; then echo "model $*: over $(MODEL_LIMIT) s"; fi; \
	[ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$*.log
