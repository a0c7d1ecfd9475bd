# Build, lint and test of the Chambeshi-FA fabric adapter.
SHELL := bash
BUILD ?= build
TOP := chb_fabric_adapter
BUILDS := full nopack nomc nopack_nomc pnr proof
TESTS ?=

include tools/tools.mk
-include model/model.mk
-include formal/formal.mk

.PHONY: all lint test test-system elab mutants clean $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

# LINT
lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/chb_$*.f --top-module $(TOP)
	slang -q -f rtl/chb_$*.f --top $(TOP)

# TESTS (TESTS=dv/unit/NAME runs one folder)
# The event-driven simulator may keep compiled designs in SIM_WORK for later runs.
export SIM_WORK := $(abspath $(BUILD))/sim_work

test:
	bash dv/run_tests.sh $(BUILD)/test $(SIM_SCRIPT) $(TESTS)

# SYSTEM TESTS (the full-length runs of dv/sys and every short run of dv/sys_*, in both simulators)
SYSTEM_JOBS ?= 3
test-system:
	BOTH_SIMS=1 JOBS=$(SYSTEM_JOBS) bash dv/run_tests.sh $(BUILD)/test-system $(SIM_SCRIPT) \
	  dv/sys $(wildcard dv/sys_*)

# ELABORATION FOR SYNTHESIS
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	$(call ELAB_CMD,rtl/chb_$*.f)

# COVERAGE of the last make test, which builds with coverage on
.PHONY: coverage
coverage:
	@[ -f $(BUILD)/test/results.txt ] || $(MAKE) test
	bash dv/coverage/report.sh $(BUILD)/coverage $(BUILD)/test

# MUTANTS (the table is dv/mutants/mutants.tsv, deliberate test faults)
MUTANT_JOBS ?= 2
mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
