# Horntail-DCOH build, lint, test and elaboration.

include tools/tools.mk

BUILDS := large small
BUILD_DIR := build
TOP := hdc_top
JOBS ?= $(shell nproc)

TESTS :=
KNOWN_FAILURES := dv/known_failures.txt

.PHONY: all lint test regress elab model clean

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f rtl/hdc_$*.f
	$(SLANG) -q --top $(TOP) -f rtl/hdc_$*.f

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_DIR)/elab-$*
	$(ELAB_CHECK) --top $(TOP) -f rtl/hdc_$*.f > $(BUILD_DIR)/elab-$*/check.txt 2>&1 || (cat $(BUILD_DIR)/elab-$*/check.txt; exit 1)
	@tail -n 3 $(BUILD_DIR)/elab-$*/check.txt

# SYNTHESIS
# Each build goes through synthesis at the slow corner, with its report in $(BUILD_DIR)/synth/<build>.
include syn/config.mk
include tools/synth.mk

.PHONY: synth
synth: $(addprefix synth-,$(BUILDS))

synth-%:
	$(SYNTH_RUN)
	$(SYNTH_REPORT)

synth-%: BUILD_NAME = $*
synth-%: SYNTH_DIR = $(BUILD_DIR)/synth/$*

# PLACEMENT
# One unit of one build through synthesis and the layout flow up to placement
# and its timing repair, with the placed slack at the slow corner in
# $(BUILD_DIR)/pnr/unit/<build>/<module>/report.md (outside CI).
include tools/pnr.mk

.PHONY: place-unit
place-unit: PNR_DIR = $(BUILD_DIR)/pnr/unit/$(BUILD_NAME)/$(UNIT)
place-unit: PNR_NETLIST = $(BUILD_DIR)/synth/unit/$(BUILD_NAME)/$(UNIT)/netlist.v
place-unit: PLACE_TARGET = $(strip make place-unit UNIT=$(UNIT) BUILD_NAME=$(BUILD_NAME) $(PNR_OVERRIDES))
place-unit: synth-unit
	$(PNR_PLACE)
	$(PLACE_REPORT)

# LAYOUT
# The small build is laid out unit by unit, each unit of the top once for
# every distinct set of parameters the top gives it, from the same config and
# constraints. Each layout is named by its module, with the instance's index
# where the module has several, and lands in $(BUILD_DIR)/pnr/small/<name>
# (outside CI). The largest go first, so parallel runs end together.
# PNR_ONLY runs some of them, and the summary then fails on the others.
PNR_BUILD := small
PNR_BASE := $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_CORNERS := WC BC
PNR_UNITS := hdc_bank_0 hdc_bank_1 hdc_ingress_0 hdc_ingress_1 hdc_dmi hdc_xbar hdc_hostmem \
	hdc_victim_buf hdc_snoop hdc_bias hdc_link hdc_err_log hdc_maint hdc_regs hdc_rst_sync
PNR_ONLY ?= $(PNR_UNITS)

# Instances that differ by an index build to different logic, because the
# index is a constant of the unit's outputs (error source numbers, bank
# address bits, request port numbers).
PNR_MODULE_hdc_bank_0 := hdc_bank
PNR_MODULE_hdc_bank_1 := hdc_bank
PNR_MODULE_hdc_ingress_0 := hdc_ingress
PNR_MODULE_hdc_ingress_1 := hdc_ingress
PNR_PARAMS_hdc_bank_0 := $(UNIT_PARAMS_small) BANK=0
PNR_PARAMS_hdc_bank_1 := $(UNIT_PARAMS_small) BANK=1
PNR_PARAMS_hdc_ingress_0 := $(UNIT_PARAMS_small) PORT=0
PNR_PARAMS_hdc_ingress_1 := $(UNIT_PARAMS_small) PORT=1

# The error log counts 2 * BANKS + PORTS + 7 sources in the top, 13 for two
# banks and two ports. The reset synchronizer has no parameters.
PNR_PARAMS_hdc_err_log := SOURCES=13
PNR_PARAMS_hdc_rst_sync :=

pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_params = $(if $(filter undefined,$(origin PNR_PARAMS_$(1))),$(UNIT_PARAMS_small),$(PNR_PARAMS_$(1)))

# One layout: synthesis with the registers kept for the proof, the flow
# through its final stage with the layout's constraints, the check of the
# finished layout, and its report, which fails on any miss.
.PHONY: pnr-unit
pnr-unit: BUILD_NAME = $(PNR_BUILD)
pnr-unit: PNR_DIR = $(PNR_BASE)/$(UNIT)
pnr-unit: PNR_NETLIST = $(PNR_DIR)/synth/netlist.v
pnr-unit: PNR_MODULE = $(call pnr_module,$(UNIT))
pnr-unit: PNR_FLOW_SETTINGS = LAYOUT_TIMING=1 $(filter-out LAYOUT_TIMING=%,$(PNR_OVERRIDES))
pnr-unit: LAYOUT_TARGET = $(strip make pnr-unit UNIT=$(UNIT) $(filter-out LAYOUT_TIMING=%,$(PNR_OVERRIDES)))
pnr-unit: SYNTH_DIR = $(PNR_DIR)/synth
pnr-unit: SYNTH_TOP = $(PNR_MODULE)
pnr-unit: SYNTH_FILELIST = rtl/hdc.f
pnr-unit: SYNTH_PARAMS = $(call pnr_params,$(UNIT))
pnr-unit: SYNTH_KEPT =
pnr-unit: SYNTH_UNIT_PATHS = $(UNIT_PATHS)
pnr-unit: SYNTH_THREADS = $(PNR_THREADS)
pnr-unit: SYNTH_TARGET = $(LAYOUT_TARGET)
pnr-unit: export SYNTH_LAYOUT = 1
pnr-unit:
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || \
	  { echo "'$(UNIT)' is not a layout of the $(PNR_BUILD) build, which has: $(PNR_UNITS)"; exit 1; }
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR) && touch $(PNR_STEPS)
	$(call pnr_step,synthesis,$(SYNTH_RUN) && $(SYNTH_REPORT) > /dev/null)
	$(call pnr_step,layout,$(PNR_ROUTE))
	$(call pnr_step,check,$(PNR_FINAL_CHECK))
	$(LAYOUT_REPORT)

# Every layout of the build, then the proof of each routed unit against its
# RTL, the gate-level checks of the whole block's netlist and the summary in
# $(PNR_BASE)/report.md. Every step runs even after one fails, and each
# leaves its exit code in $(PNR_BASE)/status for the summary, which fails
# the target on any failure or missing result. PNR_JOBS layouts run at once,
# each on PNR_THREADS threads.
PNR_JOBS ?= 3
PNR_STATUS := $(PNR_BASE)/status

.PHONY: pnr
pnr:
	rm -rf $(PNR_STATUS) $(PNR_BASE)/report.md && mkdir -p $(PNR_STATUS) && touch $(PNR_STATUS)/started
	-$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_ONLY))
	-$(MAKE) --no-print-directory -k -j 1 $(addprefix pnr-prove-,$(PNR_ONLY))
	$(MAKE) --no-print-directory gate-level; echo $$? > $(PNR_STATUS)/gate-level
	$(LAYOUT_SUMMARY)

pnr-layout-%:
	$(MAKE) --no-print-directory pnr-unit UNIT=$*; status=$$?; echo $$status > $(PNR_STATUS)/layout-$*; exit $$status

# The proof takes the layout's name, its module and its parameters. A unit
# whose flow left no routed netlist gets no proof, which the summary fails.
pnr-prove-%:
	test -f $(PNR_BASE)/$*/results/asap7/$*/base/6_final.v || { echo "no routed netlist of $*"; exit 1; }
	$(MAKE) --no-print-directory equiv-unit UNIT=$* PNR_MODULE=$(call pnr_module,$*) \
	  UNIT_PARAMS_$(PNR_BUILD)='$(call pnr_params,$*)'; status=$$?; echo $$status > $(PNR_STATUS)/equiv-$*; exit $$status

LAYOUT_SUMMARY = python3 $(LAYOUT_REPORTER) summary --dir $(PNR_BASE) --units "$(PNR_UNITS)" \
	--corners "$(PNR_CORNERS)" --target "make pnr"
# EQUIVALENCE
# The routed netlist of one layout of the small build, from
# $(BUILD_DIR)/pnr/small/<name>, proved equal to its module's RTL (outside
# CI). The result and report are written to the unit's equiv/ folder, and the
# target fails unless the proof passed.
include tools/equiv.mk

.PHONY: equiv-unit
equiv-unit:
	@$(EQUIV_RUN)

# TESTS
# Each dv area adds its test names to TESTS and a rule test-NAME that exits non-zero on failure.
include $(sort $(wildcard dv/*/rules.mk))
include dv/tiers.mk

# make test runs CI's tier, or the list given as TESTS on the command line, with
# its unit tests and small top-level tests on the coverage builds
# (dv/coverage/rules.mk), so that make coverage takes their counts instead of
# running them again. make regress runs every test in the simulator. The runner gets the whole list as well, so a
# known failure outside the tier being run is not taken for a stale entry.
# SAVE_TIMES names a file for the seconds of each test of the run, such as
# dv/test_times.txt, with TIMES_NOTE saying which run it was.
TESTS_LIST_FILE := $(BUILD_DIR)/tests-all.txt
COV_TESTS_LIST_FILE := $(BUILD_DIR)/tests-coverage.txt
TEST_LIST = $(if $(filter command line,$(origin TESTS)),$(TESTS),$(TESTS_CI))

# The first test of each shared build leads the list, so that parallel jobs
# build different benches instead of waiting on one build's lock.
SHARED_BUILDS := top_%_large top_%_small bank-%-large bank-%-small ingress_%_large ingress_%_small \
  hostmem-%-large hostmem-%-small
build_leads = $(foreach pattern,$(SHARED_BUILDS),$(firstword $(filter $(pattern),$(1))))
ordered_tests = $(call build_leads,$(filter $(1),$(TESTS_FIRST)) $(1)) $(filter $(1),$(TESTS_FIRST)) $(1)

# RUN_TESTS list, tests of the list to run on the coverage builds
RUN_TESTS = $(TIER_CHECK)$(file >$(TESTS_LIST_FILE),$(TESTS))$(file >$(COV_TESTS_LIST_FILE),$(2)) \
	python3 dv/run_tests.py --jobs $(JOBS) --logs $(BUILD_DIR)/logs --known $(KNOWN_FAILURES) --all $(TESTS_LIST_FILE) \
	--coverage-tests $(COV_TESTS_LIST_FILE) $(if $(filter command line,$(origin TESTS)),--subset) \
	$(if $(SAVE_TIMES),--save-times $(SAVE_TIMES) --times-note "$(TIMES_NOTE)") $(call ordered_tests,$(1))

test: | $(BUILD_DIR)/.dir
	$(if $(call cov_test_list,$(TEST_LIST)),@$(MAKE) --no-print-directory cov-prepare)
	$(call RUN_TESTS,$(TEST_LIST),$(call cov_test_list,$(TEST_LIST)))

regress: | $(BUILD_DIR)/.dir
	$(call RUN_TESTS,$(TESTS),)

$(BUILD_DIR)/.dir:
	mkdir -p $(BUILD_DIR)
	touch $@

# GATE-LEVEL
# The small block's netlist runs one top-level random test against the
# reference model, compared with the same test on the RTL, and a reset from
# unknown state (dv/gate), with report in $(BUILD_DIR)/gate/report.md (outside
# CI). The netlist of make synth-small is taken while it is newer than the RTL,
# its file lists and the synthesis settings, and is made again otherwise.
include tools/gate.mk

GATE_DIR := $(BUILD_DIR)/gate
GATE_NETLIST := $(BUILD_DIR)/synth/small/netlist.v
GATE_SIMV_DIR := $(GATE_DIR)/netlist
GATE_TEST := random_light_mixed
GATE_SEED := 32
GATE_TIMEOUT := 3600
GATE_INPUTS := $(sort $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh)) syn/config.mk syn/hdc_top.sdc \
	tools/synth.tcl tools/synth.mk
GATE_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACRO_MODELS := dv/lib/asap7_macro_models.sv
GATE_RESET_TB := dv/gate/hdc_gate_reset_tb.sv

$(GATE_NETLIST): $(GATE_INPUTS)
	$(MAKE) --no-print-directory synth-small

$(GATE_SIMV_DIR)/simv: $(GATE_NETLIST) $(GATE_MACRO_MODELS) $(TOP_SOURCES) $(TOP_HEADERS)
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	mkdir -p $(GATE_DIR)
	rm -rf $(GATE_SIMV_DIR)
	$(GATE_BUILD_NETLIST)

.PHONY: gate-level
gate-level: $(GATE_SIMV_DIR)/simv top-simv-small
	python3 dv/gate/gate_level.py --dir $(GATE_DIR) --test $(GATE_TEST) --seed $(GATE_SEED) \
	  --timeout $(GATE_TIMEOUT) --netlist $(GATE_NETLIST) --netlist-simv $(GATE_SIMV_DIR)/simv \
	  --rtl-simv $(TOP_BUILD)/small/simv --run-args "+verilator+rand+reset+2 +verilator+seed+$(GATE_SEED)" \
	  --reset-command '$(GATE_RESET_RUN)' --target "make gate-level"

# PROTOCOL MODELS, outside CI
include $(wildcard model/rules.mk)

clean:
	rm -rf $(BUILD_DIR)

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy of the tree.
# Units whose own tests pass; their mutants run in CI.
CI_MUTANT_UNITS := secded ram flow regs bank ingress xbar link victim dmi bias snoop hostmem flip maint errlog
MUTANT_UNITS ?= $(CI_MUTANT_UNITS)

mutants:
	python3 dv/mutants/mutate.py run --jobs $(JOBS) --units $(MUTANT_UNITS)

# A mutant in one area is elaborated with that area alone under the top level, the other
# areas' instances left unknown, since a one-line fault can break only its own module.
# A mutant of the library, the packages or the top level is elaborated whole.
MUTANT_AREAS := ingress bank link snoop hostmem maint errlog regs
MUTANT_AREA = $(filter $(word 2,$(subst /, ,$(MUTANT_FILE))),$(MUTANT_AREAS))
MUTANT_OTHERS = $(subst $(eval) ,|,$(filter-out $(MUTANT_AREA),$(MUTANT_AREAS)))

mutant-build-check:
	@mkdir -p $(BUILD_DIR)/mutant
	$(if $(MUTANT_AREA),grep -v -E '^(-f )?rtl/($(MUTANT_OTHERS))/' rtl/hdc.f,cat rtl/hdc.f) > $(BUILD_DIR)/mutant/design.f
	$(SLANG) -q --ignore-unknown-modules --top $(TOP) -f $(BUILD_DIR)/mutant/design.f -GBUILD=0
	$(SLANG) -q --ignore-unknown-modules --top $(TOP) -f $(BUILD_DIR)/mutant/design.f -GBUILD=1
