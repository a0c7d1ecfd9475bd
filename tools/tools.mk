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
