BUILD ?= build
FORMAL_OUT ?= $(BUILD)/formal
FORMAL_RUNS := $(foreach f,$(wildcard formal/*.sby),$(addprefix \
  $(basename $(notdir $(f)))-,$(shell awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF {print $$1}' $(f))))

.PHONY: formal formal-long $(FORMAL_RUNS:%=formal-%) props-faults

# Tasks too long for CI. They run by their own targets or by make formal-long.
FORMAL_LONG := spray_progress-bmc spray_progress-prove spray_progress-bound_cover
FORMAL_CI := $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS))

# PROOFS
# Each task of each formal/*.sby runs in its own folder. The summary fails on anything
# but PASS, since an undecided proof or a time-out is not a pass. A counterexample or a
# time-out listed in the README's known issues is reported as such.
formal: $(FORMAL_CI:%=formal-%)
	@bash formal/summary.sh $(FORMAL_CI:%=$(FORMAL_OUT)/%.result)

formal-long: $(FORMAL_LONG:%=formal-%)
	@bash formal/summary.sh $(FORMAL_LONG:%=$(FORMAL_OUT)/%.result)

# Wall-clock limit of a task in seconds. The induction query of credit-prove stayed
# open for 15 minutes with Yices and Bitwuzla and 30 with abc pdr, so the task is given
# the time of its base case and ends as a TIMEOUT rather than spend the whole limit.
FORMAL_TIMEOUT ?= 600
BUDGET_credit-prove := 120
BUDGET_spray_progress-bmc := 3600
BUDGET_spray_progress-prove := 1200
BUDGET_spray_progress-bound_cover := 1800

$(FORMAL_RUNS:%=formal-%): formal-%:
	@rm -f $(FORMAL_OUT)/$*.result
	@FORMAL_TIMEOUT=$(or $(BUDGET_$*),$(FORMAL_TIMEOUT)) bash formal/run_sby.sh $* $(FORMAL_OUT)

# PLANTED FAULTS
props-faults:
	bash dv/unit/props/run_faults.sh $(FORMAL_OUT)/faults
