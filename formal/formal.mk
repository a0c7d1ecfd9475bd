BUILD ?= build
FORMAL_OUT ?= $(BUILD)/formal
FORMAL_RUNS := $(foreach f,$(wildcard formal/*.sby),$(addprefix \
  $(basename $(notdir $(f)))-,$(shell awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $$1}' $(f))))

.PHONY: formal $(FORMAL_RUNS:%=formal-%) props-faults

# PROOFS
# Each task of each formal/*.sby runs in its own folder. The summary fails on anything
# but PASS, since an undecided proof or a time-out is not a pass. A counterexample listed
# in the README's known issues is reported as expected.
formal: $(FORMAL_RUNS:%=formal-%)
	@bash formal/summary.sh $(FORMAL_RUNS:%=$(FORMAL_OUT)/%.result)

$(FORMAL_RUNS:%=formal-%): formal-%:
	@rm -f $(FORMAL_OUT)/$*.result
	@bash formal/run_sby.sh $* $(FORMAL_OUT)

# PLANTED FAULTS
props-faults:
	bash dv/unit/props/run_faults.sh $(FORMAL_OUT)/faults
