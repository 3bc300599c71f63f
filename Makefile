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

# EQUIVALENCE
# The routed netlist of one unit of the small build, from its layout in
# $(BUILD_DIR)/pnr/small/<module>, proved equal to the unit's RTL (outside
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
