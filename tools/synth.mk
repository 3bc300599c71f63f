# Synthesis with gatesyn, on the flow settings of syn/config.mk.

SYNTH_SCRIPT := tools/synth.tcl
SYNTH_REPORTER := tools/synth_report.py
SYNTH_EFFORT ?= 2
SYNTH_THREADS ?= $(JOBS)
SYNTH_PATH_COUNT ?= 200000
SYNTH_UNIT_PATHS ?= 4

# SYNTH_LAYOUT=1 keeps constant and equal registers and writes the stages
# that the equivalence checker needs, into stages/ of the synthesis folder.
SYNTH_LAYOUT ?=

# SYNTH_RUN and SYNTH_REPORT take BUILD_NAME and SYNTH_DIR from the rule that calls them
SYNTH_ENV = \
	SYNTH_TOP=$(SYNTH_TOP) \
	SYNTH_FILELIST=$(SYNTH_FILELIST) \
	SYNTH_PARAMS="$(SYNTH_PARAMS)" \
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
	SYNTH_UNITS="$(SYNTH_KEPT)" \
	SYNTH_LAYOUT=$(SYNTH_LAYOUT)

SYNTH_RUN = rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR) && \
	$(SYNTH_ENV) $(SYNTH) --run-record $(SYNTH_DIR)/run.json $(SYNTH_SCRIPT) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
SYNTH_REPORT = python3 $(SYNTH_REPORTER) --build $(BUILD_NAME) --dir $(SYNTH_DIR) \
	--target "$(SYNTH_TARGET)" --units "$(SYNTH_KEPT)" --top $(SYNTH_TOP) \
	--path-count $(SYNTH_PATH_COUNT)

# The whole block of one build
SYNTH_TOP = $(TOP)
SYNTH_FILELIST = rtl/hdc_$(BUILD_NAME).f
SYNTH_PARAMS =
SYNTH_KEPT = $(SYNTH_KEEP_MODULES)
SYNTH_TARGET = make synth-$(BUILD_NAME)

# UNIT RUN
# One unit of one build, with the block's script, libraries and constraints,
# its ports budgeted as the block's. The unit takes the build's parameters
# from syn/config.mk and is flattened, and its paths are told by instance.
UNIT ?= hdc_ingress
BUILD_NAME ?= small
UNIT_PATHS ?= 8

.PHONY: synth-unit
synth-unit: SYNTH_TOP = $(UNIT)
synth-unit: SYNTH_FILELIST = rtl/hdc.f
synth-unit: SYNTH_PARAMS = $(UNIT_PARAMS_$(BUILD_NAME))
synth-unit: SYNTH_KEPT =
synth-unit: SYNTH_UNIT_PATHS = $(UNIT_PATHS)
synth-unit: SYNTH_TARGET = make synth-unit UNIT=$(UNIT) BUILD_NAME=$(BUILD_NAME)
synth-unit: SYNTH_DIR = $(BUILD_DIR)/synth/unit/$(BUILD_NAME)/$(UNIT)
synth-unit:
	@test -n "$(UNIT_PARAMS_$(BUILD_NAME))" || { echo "no unit parameters for build '$(BUILD_NAME)'"; exit 1; }
	$(SYNTH_RUN)
	$(SYNTH_REPORT)
