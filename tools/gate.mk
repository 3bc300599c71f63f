# Gate-level simulation with Poppy: the synthesized netlist on the platform's cell models.

GATE_BUILD_JOBS ?= $(JOBS)

# GATE_BUILD_NETLIST builds the top-level harness on the netlist in GATE_SIMV_DIR,
# with the options of the RTL bench and no assertions to bind. Flops start from
# values drawn from the run's seed, as in the RTL tests.
GATE_BUILD_NETLIST = $(SIM_VERILATE) --cc --exe --build -j $(GATE_BUILD_JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique --top-module $(TOP) -o simv -CFLAGS "$(TOP_CXXFLAGS)" \
	-Mdir $(GATE_SIMV_DIR) $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) $(abspath $(TOP_SOURCES)) \
	> $(GATE_SIMV_DIR).build.txt 2>&1 || { tail -n 40 $(GATE_SIMV_DIR).build.txt; exit 1; }

# GATE_RESET_RUN compiles and runs the reset testbench in four states, every
# register and memory bit unknown at the start, with the cells' timing off. It
# exits non-zero on $error.
GATE_RESET_RUN = $(SIM_RUN) -nospecify --top hdc_gate_reset_tb --timescale 1ns/1ps \
	$(GATE_RESET_TB) $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS)
