# Commands of the proprietary tools, included by the top-level Makefile.

# Event-driven simulator: compile and run one test
SIM_SCRIPT := tools/sim.sh

# Design read by synthesis: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches -f $(1)

.PHONY: tool-versions
tool-versions:
	@gatesyn --version | head -1
	@poppy --version | head -1
	@laypnr -version | head -1
	@eqcheck --version | head -1

# SYNTHESIS
# Each unit of the top alone in the pnr build (synth-units), or the whole top in the
# full build (synth). Either target fails unless every run meets the clock.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_BUILD ?= $(BUILD)/syn
SYN_THREADS ?= 4
SYN_UNIT_LIST ?= rtl/chb_pnr.f
SYN_TOP_LIST ?= rtl/chb_full.f

.PHONY: synth synth-units

synth-units:
	bash tools/synth.sh units $(SYN_BUILD) $(TOP) $(SYN_UNIT_LIST) $(PLATFORM_DIR) $(SYN_THREADS) CHB_MACROS

synth:
	bash tools/synth.sh top $(SYN_BUILD) $(TOP) $(SYN_TOP_LIST) $(PLATFORM_DIR) $(SYN_THREADS) CHB_MACROS
