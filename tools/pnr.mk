# Layout with laypnr in the OpenROAD flow, on the settings of pnr/config.mk

PNR_FLOW ?= $(FLOW_HOME)/Makefile
PNR_EXE ?= $(shell command -v $(PNR))
PNR_THREADS ?= 3
PLACE_REPORTER := pnr/place_report.py
LAYOUT_REPORTER := pnr/layout_report.py
LAYOUT_CHECK := pnr/final_timing.tcl
PNR_SLOW_CORNER := WC

# PNR_PLACE and PLACE_REPORT take UNIT, BUILD_NAME, PNR_DIR and PNR_NETLIST
# from the rule that calls them. The flow's own step copies the netlist in,
# and the second call gets -o on the copies so that it does not copy again.
# Layout settings given on the command line of make reach the flow.
PNR_SETTINGS := LAYOUT_TIMING CORE_UTILIZATION PLACE_DENSITY
PNR_OVERRIDES = $(foreach name,$(PNR_SETTINGS),$(if $(filter command line,$(origin $(name))),$(name)=$($(name))))
PNR_FLOW_SETTINGS = $(PNR_OVERRIDES)

# The module laid out and the name of its layout, which differ where the
# module has several instances
PNR_MODULE = $(UNIT)
PNR_NAME = $(UNIT)

# laypnr's tree builder spends skew on the data paths unless -max_skew bounds
# it, and left up to 280 ps between registers of one unit, which the unit's
# inputs then had to make up for hold. The bound holds the tree within
# 50 ps; the other two options are the flow's own defaults.
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 50

PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/$(PNR_NAME)/base
PNR_FLOW_RUN = MAKEFLAGS= MAKEOVERRIDES= make --no-print-directory -f $(PNR_FLOW) \
	DESIGN_CONFIG=$(abspath pnr/config.mk) \
	DESIGN_NAME=$(PNR_MODULE) \
	DESIGN_NICKNAME=$(PNR_NAME) \
	WORK_HOME=$(abspath $(PNR_DIR)) \
	SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	OPENROAD_EXE=$(PNR_EXE) \
	NUM_CORES=$(PNR_THREADS) \
	CTS_ARGS="$(PNR_CTS_ARGS)" \
	$(PNR_FLOW_SETTINGS)

PNR_TOOLS_PRESENT = test -x "$(PNR_EXE)" || { echo "router not found: $(PNR)"; exit 1; }; \
	test -f "$(PNR_FLOW)" || { echo "layout flow not found: $(PNR_FLOW)"; exit 1; }

PNR_PLACE = $(PNR_TOOLS_PRESENT); \
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR) && \
	start=$$(date +%s) && \
	{ $(PNR_FLOW_RUN) do-yosys && \
	  $(PNR_FLOW_RUN) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc place_repair_timing; \
	} > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/seconds.txt

PLACE_REPORT = python3 $(PLACE_REPORTER) --dir $(PNR_DIR) --corner $(PNR_SLOW_CORNER) \
	--synth $(dir $(PNR_NETLIST))report.md --target "$(PLACE_TARGET)"

# LAYOUT TO THE END
# The same two calls run through the final stage, and a third runs the
# check of the finished layout in the router with the flow's settings.
PNR_ROUTE = $(PNR_TOOLS_PRESENT); \
	{ $(PNR_FLOW_RUN) do-yosys && \
	  $(PNR_FLOW_RUN) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish; \
	} > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }

PNR_FINAL_CHECK = $(PNR_TOOLS_PRESENT); \
	$(PNR_FLOW_RUN) RUN_SCRIPT=$(abspath $(LAYOUT_CHECK)) RUN_LOG_NAME_STEM=6_final_check run \
	  > $(PNR_DIR)/check.log 2>&1 || { tail -n 40 $(PNR_DIR)/check.log; exit 1; }

# Each step of a unit runs only if none before it failed, and adds its
# outcome and seconds to steps.txt for the report.
PNR_STEPS = $(PNR_DIR)/steps.txt
pnr_step = @if ! grep -q ' failed ' $(PNR_STEPS); then \
	  echo "$(1) of $(PNR_NAME)"; start=$$(date +%s); \
	  if ( $(2) ); then outcome=passed; else outcome=failed; fi; \
	  echo "$(1) $$outcome $$(( $$(date +%s) - start ))" >> $(PNR_STEPS); \
	fi

# The router's DRC report holds at most this many violations of its last
# iteration, drawn evenly from all of them.
PNR_DRC_LISTED := 20000

LAYOUT_REPORT = python3 $(LAYOUT_REPORTER) unit --dir $(PNR_DIR) --name $(PNR_NAME) \
	--module $(PNR_MODULE) --params "$(SYNTH_PARAMS)" --corners "$(PNR_CORNERS)" \
	--target "$(LAYOUT_TARGET)" --drc-listed-max $(PNR_DRC_LISTED)
