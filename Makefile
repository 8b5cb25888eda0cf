# Guava-NTB build and test targets

include tools/flow.mk

BUILD ?= build
JOBS ?= $(shell nproc)
ONLY ?=
SIMULATORS ?= sim,vlt

DESIGN_F := rtl/gva_bridge.f
MODELS_F := rtl/gva_sim_models.f
WAIVERS := rtl/lint/verilator_waivers.vlt

# Shipped builds: top and file list
SHIPPED := gva_bridge:$(DESIGN_F) gva_aes_ctr:rtl/aes/gva_aes_ctr.f gva_ghash:rtl/ghash/gva_ghash.f+rtl/common/gva_clock_gate.sv

.PHONY: all check lint test vectors elab synth model formal mutants clean coverage pnr gates

all: check

# Everything that CI runs
# The Verilator runs of the test list are the coverage runs, so the test step runs the simulator's tests
# only. The coverage build of the top-level testbench is one long single-threaded compile, and the
# proofs are single-threaded too, so both run beside the other steps when the machine has cores to spare.
check: tool-check lint elab
	@mkdir -p $(BUILD); status=0; coverage_pid=; formal_pid=; \
	if [ "$$(nproc)" -ge 6 ]; then \
	  echo "check: coverage and formal proofs run in the background, logs in $(BUILD)/coverage.log and $(BUILD)/formal.log"; \
	  $(MAKE) --no-print-directory coverage >$(BUILD)/coverage.log 2>&1 & coverage_pid=$$!; \
	  $(MAKE) --no-print-directory formal FORMAL_JOBS=4 >$(BUILD)/formal.log 2>&1 & formal_pid=$$!; \
	fi; \
	$(MAKE) --no-print-directory test SIMULATORS=sim || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	if [ -n "$$coverage_pid" ]; then \
	  wait $$coverage_pid || status=1; cat $(BUILD)/coverage.log; \
	  wait $$formal_pid || status=1; cat $(BUILD)/formal.log; \
	else \
	  $(MAKE) --no-print-directory coverage || status=1; \
	  $(MAKE) --no-print-directory formal || status=1; \
	fi; \
	if [ $$status -ne 0 ]; then echo "check: FAILED"; exit 1; fi; echo "check: every step passed"

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for build in $(SHIPPED); do \
	  top=$${build%%:*}; files=$${build#*:}; list=$${files%%+*}; \
	  extra=$$(echo "$$files+" | cut -d+ -f2- | tr '+' ' '); \
	  echo "lint: Verilator -Wall on $$top"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $$list $$extra -f $(MODELS_F) --top-module $$top; \
	  echo "lint: slang on $$top"; \
	  slang -q -f $$list $$extra -f $(MODELS_F) --top $$top; \
	done; echo "lint: every shipped build is clean"

# Regenerate and cross-check the sealed-record vectors
vectors:
	@mkdir -p $(BUILD)
	python3 dv/scripts/gen_gcm_vectors.py --out $(BUILD)/gcm_records.hex
	cmp $(BUILD)/gcm_records.hex dv/tests/cases/gcm_records.hex
	python3 dv/scripts/check_gcm_vectors.py dv/tests/cases/gcm_records.hex
	python3 dv/scripts/gen_gcm_small_records.py --out $(BUILD)/gcm_small_records.hex
	cmp $(BUILD)/gcm_small_records.hex dv/tests/cases/gcm_small_records.hex

# Unit and top-level tests
test: vectors
	python3 dv/scripts/regress.py --list dv/tests.list --build $(BUILD) --jobs $(JOBS) --only '$(ONLY)' --simulators $(SIMULATORS)

# Elaborate the whole design and refuse latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)
	$(ELAB_CMD) --top gva_bridge $(addprefix --ours ,$(wildcard rtl/macros/*.sv)) -f $(DESIGN_F)
	@echo "elab: gva_bridge has no unintended latch, loop, undriven or multiply driven net"

# Synthesize each unit and the whole design at the slow corner
synth:
	bash $(SYNTH_SCRIPT) $(BUILD)/synth

# Lay out the whole design and check timing, routing and equivalence
pnr:
	bash $(PNR_SCRIPT) $(BUILD)/pnr

# Simulate the synthesized netlist: top-level tests and reset from an unknown state
gates:
	bash $(SYNTH_SCRIPT) $(BUILD)/gates "gva_bridge $(DESIGN_F)"
	GATE_NETLIST=$(BUILD)/gates/gva_bridge.v SIM_CMD="$(SIM_CMD) $(SIM_GATE_OPT)" \
	  python3 dv/scripts/regress.py --list dv/gate/tests.list --build $(BUILD)/gates --jobs $(JOBS)

# Model-check the ordering protocol and the inbound record pipeline
model:
	bash dv/model/run.sh $(BUILD)/model

# Prove the ordering and read-completion properties at formal sizes
formal:
	bash dv/formal/run.sh $(BUILD)/formal

# Run the committed mutant table
mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# Measure line and branch coverage of the RTL with Verilator
coverage:
	JOBS=$(JOBS) bash dv/scripts/coverage.sh $(BUILD)/coverage
