# Tool commands of the flow; everything that names a tool stays in this folder.

# SIMULATION
SIM_VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim
# Random start state of a unit in the simulator's own runs: module, seed. The
# unit runs in two states, its flops drawn from the seed; the testbench keeps four.
SIM_RANDOM_START = --two-state=random:$(2) --two-state-module $(1)

# OPEN TOOLS
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
RUMUR ?= rumur

# SYNTHESIS AND ELABORATION CHECKS
SYNTH ?= gatesyn
ELAB_CHECK = $(SYNTH) lint --rules chip --no-latches --ours dv/lib/asap7_macro_models.sv
EQUIV ?= eqcheck
PNR ?= laypnr

# Every tool the CI targets call
CI_TOOLS := poppy gatesyn verilator slang yosys sby bitwuzla

.PHONY: check-tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools present: $(CI_TOOLS)"
