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

# LAYOUT
# Each unit of PNR_UNITS in the pnr build: synthesis, the stock OpenROAD-flow-scripts
# with laypnr at the slow and fast corners, and eqcheck of the routed netlist against
# the RTL, PNR_JOBS units at a time. The target fails unless every unit passes. By
# default every module that the top instantiates is laid out, the longest first.
PNR_BUILD ?= $(BUILD)/pnr
PNR_CORES ?= 4
PNR_JOBS ?= 2
PNR_PROOF_SECONDS ?= 5400
PNR_ALL_UNITS := $(shell grep -oP '^\s+\Kchb_\w+(?=\s+(\#|u_))' rtl/$(TOP).sv | sort -u)
PNR_LONGEST := chb_reasm chb_segmenter chb_spray chb_egress_credit chb_egress_sched \
  chb_req_credit chb_ctrl_engine
PNR_UNITS ?= $(filter $(PNR_ALL_UNITS),$(PNR_LONGEST)) \
  $(filter-out $(PNR_LONGEST),$(PNR_ALL_UNITS))

.PHONY: pnr gate-sim

# The netlist test of the top (gate-sim, below) runs after the layouts on the netlist of
# make synth, and the target fails if it fails.
pnr:
	bash tools/pnr.sh $(PNR_BUILD) $(SYN_UNIT_LIST) $(PLATFORM_DIR) $(SYN_THREADS) $(PNR_CORES) \
	  $(PNR_PROOF_SECONDS) $(PNR_JOBS) $(PNR_UNITS); status=$$?; \
	  $(MAKE) --no-print-directory gate-sim && exit $$status

# NETLIST SIMULATION
# A netlist from unknown state in Poppy. By default the netlist of make synth runs
# syn/tb_gate.sv; GATE_NETLIST, GATE_TOP and GATE_SOURCES run another.
GATE_NETLIST ?= $(SYN_BUILD)/$(TOP)/$(TOP).v
GATE_TOP ?= tb_gate
GATE_SOURCES ?= rtl/chb_pkg.sv syn/tb_gate.sv

gate-sim:
	bash tools/gate_sim.sh $(BUILD)/gate $(PLATFORM_DIR) $(GATE_NETLIST) $(GATE_TOP) $(GATE_SOURCES)
