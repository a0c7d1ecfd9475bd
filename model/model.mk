# Protocol models checked with rumur, run by hand outside CI.
MODEL_DIR := $(BUILD)/model
CREDIT_STARTS := loop resync_out resync_in forged collision
MODEL_NAMES := $(CREDIT_STARTS:%=credit_%) reseq
MODEL_LIMIT := 300

.PHONY: model $(MODEL_NAMES:%=model-%)

model: $(MODEL_NAMES:%=model-%)

$(MODEL_DIR):
	mkdir -p $@

# One copy of the credit model per start state, each run alone.
define credit_start
$(MODEL_DIR)/credit_$(1).m: model/credit.m | $(MODEL_DIR)
	sed 's/^  Start: [0-9]*;/  Start: $(2);/' $$< > $$@
	grep -q '^  Start: $(2);' $$@
endef

$(eval $(call credit_start,loop,0))
$(eval $(call credit_start,resync_out,1))
$(eval $(call credit_start,resync_in,2))
$(eval $(call credit_start,forged,3))
$(eval $(call credit_start,collision,4))

$(MODEL_DIR)/%.c: model/%.m | $(MODEL_DIR)
	rumur --threads 2 --pack-state off --deadlock-detection stuck --output $@ $<

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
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
