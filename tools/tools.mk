# Tool commands of the flow; everything that names a tool stays in this folder.

# SIMULATION
SIM_VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim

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
CI_TOOLS := poppy gatesyn verilator slang

.PHONY: check-tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools present: $(CI_TOOLS)"
