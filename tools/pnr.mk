# Layout with laypnr in the OpenROAD flow, on the settings of pnr/config.mk

PNR_FLOW ?= $(FLOW_HOME)/Makefile
PNR_EXE ?= $(shell command -v $(PNR))
PNR_THREADS ?= 3
PLACE_REPORTER := pnr/place_report.py
PNR_SLOW_CORNER := WC

# PNR_PLACE and PLACE_REPORT take UNIT, BUILD_NAME, PNR_DIR and PNR_NETLIST
# from the rule that calls them. The flow's own step copies the netlist in,
# and the second call gets -o on the copies so that it does not copy again.
# Layout settings given on the command line of make reach the flow.
PNR_SETTINGS := LAYOUT_TIMING CORE_UTILIZATION PLACE_DENSITY
PNR_OVERRIDES = $(foreach name,$(PNR_SETTINGS),$(if $(filter command line,$(origin $(name))),$(name)=$($(name))))

PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/$(UNIT)/base
PNR_FLOW_RUN = MAKEFLAGS= MAKEOVERRIDES= make --no-print-directory -f $(PNR_FLOW) \
	DESIGN_CONFIG=$(abspath pnr/config.mk) \
	DESIGN_NAME=$(UNIT) \
	WORK_HOME=$(abspath $(PNR_DIR)) \
	SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	OPENROAD_EXE=$(PNR_EXE) \
	NUM_CORES=$(PNR_THREADS) \
	$(PNR_OVERRIDES)

PNR_PLACE = test -x "$(PNR_EXE)" || { echo "router not found: $(PNR)"; exit 1; }; \
	test -f "$(PNR_FLOW)" || { echo "layout flow not found: $(PNR_FLOW)"; exit 1; }; \
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR) && \
	start=$$(date +%s) && \
	{ $(PNR_FLOW_RUN) do-yosys && \
	  $(PNR_FLOW_RUN) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc place_repair_timing; \
	} > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/seconds.txt

PLACE_REPORT = python3 $(PLACE_REPORTER) --dir $(PNR_DIR) --corner $(PNR_SLOW_CORNER) \
	--synth $(dir $(PNR_NETLIST))report.md --target "$(PLACE_TARGET)"
