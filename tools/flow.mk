# Tool commands of the flow

# Simulation
SIM_CMD ?= poppy sim
SIM_TOP_OPT := --top
SIM_SEED_OPT := --seed
SIM_RANDOM_INIT_OPT := --two-state=random:{seed} --two-state-module {dut}

# Synthesis and elaboration
SYNTH_CMD ?= gatesyn
ELAB_CMD = $(SYNTH_CMD) lint --rules chip --no-latches --blackbox gva_clock_gate
SYNTH_SCRIPT := tools/synth.sh

# Equivalence
EQUIV_CMD ?= eqcheck
EQUIV_SCRIPT := tools/equiv.sh

# Layout and sign-off
PNR_SCRIPT := tools/pnr.sh

# Gate-level simulation with the kit's cell models, whose timing blocks stay off
SIM_GATE_OPT := -nospecify

export SIM_CMD SIM_TOP_OPT SIM_SEED_OPT SIM_RANDOM_INIT_OPT SYNTH_CMD SIM_GATE_OPT

# Check that the flow's tools are installed
.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "tool-check: $$tool is missing"; exit 1; }; \
	done; echo "tool-check: simulator and synthesis found"
