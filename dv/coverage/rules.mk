# Line, branch and cover-point coverage: every test of make test, run on Verilator builds of the same benches.

COV_BUILD := $(BUILD_DIR)/coverage
COV_DATA := $(COV_BUILD)/data
COV_LOGS := $(COV_BUILD)/logs
COV_STATUS := $(COV_BUILD)/status
COV_JOBS ?= 3
COV_TOP_TIMEOUT ?= 3600
COV_UNIT_TIMEOUT ?= 1800
VERILATOR_COVERAGE ?= verilator_coverage

# The generated models are compiled at -O0 with Verilator's default splitting,
# the one setting whose top-level build was seen to finish (Coverage, Build
# options). The benches ask for -O2 through -CFLAGS, which the generated
# makefile places ahead of the standard flag variable, so the level is set
# there. COV_OPT and COV_SPLIT try other settings.
COV_OPT ?= -O0
COV_SPLIT ?=
COV_BUILD_JOBS ?= 4
COV_FLAGS := --coverage-line --coverage-user $(COV_SPLIT) \
  -j $(COV_BUILD_JOBS) -MAKEFLAGS "CFG_CXXFLAGS_STD=$(COV_OPT)"
COV_WRITER := $(abspath dv/coverage/hdc_cov_writer.sv dv/coverage/hdc_cov_dump.cpp)

# Cover modules each bench can elaborate, from the packages it compiles
COV_SV_common := $(abspath dv/coverage/hdc_cov_common.sv)
COV_SV_bank := $(COV_SV_common) $(abspath dv/coverage/hdc_cov_bank.sv)
COV_SV_ports := $(COV_SV_common) $(abspath dv/coverage/hdc_cov_ports.sv)
COV_SV_link := $(COV_SV_ports) $(abspath dv/coverage/hdc_cov_link.sv)
COV_SV_top := $(COV_SV_link) $(abspath dv/coverage/hdc_cov_bank.sv)

# Area of a test by its name: bench built by the simulator's make rule, or a SystemVerilog bench
COV_SV_AREAS := LINK SNOOP MAINT ERRLOG
COV_BINDS_LINK := $(COV_SV_link)
COV_BINDS_SNOOP := $(COV_SV_ports)
COV_BINDS_MAINT := $(COV_SV_common)
COV_BINDS_ERRLOG := $(COV_SV_common)

cov_sv_area = $(firstword $(foreach area,$(COV_SV_AREAS),$(if $(filter $(1):%,$($(area)_RUNS)),$(area))))
cov_sv_field = $(word $(2),$(subst :, ,$(filter $(1):%,$($(call cov_sv_area,$(1))_RUNS))))
cov_harness_binds = $(strip \
  $(if $(filter bank-%,$(1)),$(COV_SV_bank), \
  $(if $(filter hostmem-% ingress_%,$(1)),$(COV_SV_ports), \
  $(if $(filter lib_%,$(1)),$(COV_SV_common), \
  $(if $(filter top_%,$(1)),$(COV_SV_top),NONE)))))

# The make test rule of a harness bench runs with its build folder moved and
# the simulator's build command replaced by a Verilator build with coverage.
COV_OVERRIDES = BANK_TB_TIMEOUT=$(COV_UNIT_TIMEOUT) HM_TB_TIMEOUT=$(COV_UNIT_TIMEOUT) BANK_TB_DIR=$(abspath $(COV_BUILD))/bank HM_TB_DIR=$(abspath $(COV_BUILD))/hostmem \
  INGRESS_BUILD=$(COV_BUILD)/ingress LIB_BUILD=$(COV_BUILD)/lib TOP_BUILD=$(COV_BUILD)/top \
  TOP_TIMEOUT=$(COV_TOP_TIMEOUT)

define cov_harness_command
HDC_COV_FILE=$(abspath $(COV_DATA))/$(1) $(MAKE) --no-print-directory test-$(1) $(COV_OVERRIDES) \
  'SIM_VERILATE=$(VERILATOR) $(COV_FLAGS) $(call cov_harness_binds,$(1)) $(COV_WRITER)'
endef

# SystemVerilog benches: one build per test, run with random start values from the test's seed
define cov_sv_command
rm -rf $(COV_BUILD)/sv/$(1) && mkdir -p $(COV_BUILD)/sv/$(1) && \
$(VERILATOR) --binary --timing --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique $($(call cov_sv_area,$(1))_SOURCES) \
  $(call COV_TB_$(call cov_sv_area,$(1)),$(call cov_sv_field,$(1),2)) $(COV_BINDS_$(call cov_sv_area,$(1))) $(COV_WRITER) \
  --top-module $(call cov_sv_field,$(1),2) $(call cov_sv_field,$(1),3) -Mdir $(COV_BUILD)/sv/$(1) -o simv \
  > $(COV_BUILD)/sv/$(1)/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/sv/$(1)/build.log; exit 1; }; \
HDC_COV_FILE=$(abspath $(COV_DATA))/$(1) timeout $(COV_UNIT_TIMEOUT) $(COV_BUILD)/sv/$(1)/simv \
  +verilator+seed+$(call cov_sv_field,$(1),4) +verilator+rand+reset+2 \
  +verilator+coverage+file+$(COV_BUILD)/sv/$(1)/main.dat > $(COV_BUILD)/sv/$(1)/run.log 2>&1; \
status=$$?; tail -n 5 $(COV_BUILD)/sv/$(1)/run.log; \
grep -q "^$(call cov_sv_field,$(1),2): PASS" $(COV_BUILD)/sv/$(1)/run.log && test $$status -eq 0
endef

# Testbench file of each SystemVerilog area, where its sources leave it out
COV_TB_LINK = dv/link/$(1).sv
COV_TB_SNOOP = dv/snoop/$(1).sv
COV_TB_MAINT =
COV_TB_ERRLOG =

cov_command = $(if $(call cov_sv_area,$(1)),$(call cov_sv_command,$(1)),\
  $(if $(filter NONE,$(call cov_harness_binds,$(1))),echo "no coverage rule for $(1)"; exit 1,\
  $(call cov_harness_command,$(1))))

# The two top-level builds start first, each with its first test, and the
# other top-level tests then alternate with the unit tests, so that a run cut
# short still holds tests of every area.
COV_TESTS ?=
COV_TOP = $(join $(addsuffix |,$(filter top_%_large,$(TESTS))),$(filter top_%_small,$(TESTS)))
COV_UNITS = $(filter-out top_%,$(TESTS))
COV_LIST = $(if $(COV_TESTS),$(COV_TESTS),$(subst |, ,$(join $(addsuffix |,$(COV_TOP)),$(COV_UNITS))) \
  $(filter top_selftest,$(TESTS)))

.PHONY: coverage coverage-run coverage-report
coverage:
	rm -rf $(COV_BUILD)
	$(MAKE) --no-print-directory coverage-run
	$(MAKE) --no-print-directory coverage-report

coverage-run:
	@mkdir -p $(COV_BUILD)
	@printf '%s\n' $(COV_LIST) > $(COV_BUILD)/tests.txt
	$(MAKE) --no-print-directory -j $(COV_JOBS) $(addprefix cov-run-,$(COV_LIST))

coverage-report:
	@mkdir -p $(COV_DATA)
	find $(COV_DATA) -name '*.dat' | sort > $(COV_BUILD)/data-files.txt
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$(cat $(COV_BUILD)/data-files.txt)
	python3 dv/coverage/cov_report.py --merged $(COV_BUILD)/merged.dat --tests $(COV_BUILD)/tests.txt \
	  --status $(COV_STATUS) --data $(COV_DATA) --known $(KNOWN_FAILURES) \
	  --exclusions dv/coverage/exclusions.txt --points dv/coverage/cover_points.txt

# A test always leaves its exit status and time, so the whole list runs.
cov-run-%:
	@mkdir -p $(COV_LOGS) $(COV_STATUS) $(COV_DATA)/$* $(addprefix $(COV_BUILD)/,bank hostmem ingress lib top sv)
	@start=$$(date +%s); ( $(call cov_command,$*) ) > $(COV_LOGS)/$*.txt 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); echo "$$status $$seconds" > $(COV_STATUS)/$*; \
	  echo "$$( [ $$status -eq 0 ] && echo PASS || echo FAIL ) $* $$seconds s"
