# Synthesis with gatesyn, on the flow settings of syn/config.mk.

SYNTH_SCRIPT := tools/synth.tcl
SYNTH_REPORTER := tools/synth_report.py
SYNTH_EFFORT ?= 2
SYNTH_THREADS ?= $(JOBS)
SYNTH_PATH_COUNT ?= 200000
SYNTH_UNIT_PATHS ?= 4

# SYNTH_RUN and SYNTH_REPORT take BUILD_NAME and SYNTH_DIR from the rule that calls them
SYNTH_ENV = \
	SYNTH_TOP=$(TOP) \
	SYNTH_FILELIST=rtl/hdc_$(BUILD_NAME).f \
	SYNTH_SDC=$(SDC_FILE) \
	SYNTH_OUT=$(SYNTH_DIR) \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_EFFORT=$(SYNTH_EFFORT) \
	SYNTH_PATH_COUNT=$(SYNTH_PATH_COUNT) \
	SYNTH_UNIT_PATHS=$(SYNTH_UNIT_PATHS) \
	SYNTH_LIB_FILES="$(SLOW_LIB_FILES)" \
	SYNTH_MACRO_LIB_FILES="$(ADDITIONAL_LIBS)" \
	SYNTH_LEF_FILES="$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" \
	SYNTH_RC_FILE=$(SET_RC_TCL) \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_UNITS="$(SYNTH_KEEP_MODULES)"

SYNTH_RUN = rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR) && \
	$(SYNTH_ENV) $(SYNTH) --run-record $(SYNTH_DIR)/run.json $(SYNTH_SCRIPT) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
SYNTH_REPORT = python3 $(SYNTH_REPORTER) --build $(BUILD_NAME) --dir $(SYNTH_DIR) \
	--target "make synth-$(BUILD_NAME)" --units "$(SYNTH_KEEP_MODULES)" --top $(TOP) \
	--path-count $(SYNTH_PATH_COUNT)
