# Line, branch and cover-point coverage, run on Verilator builds of the same benches as make test.

COV_BUILD := $(BUILD_DIR)/coverage
COV_DATA := $(COV_BUILD)/data
COV_LOGS := $(COV_BUILD)/logs
COV_STATUS := $(COV_BUILD)/status
COV_JOBS ?= $(JOBS)
COV_TOP_TIMEOUT ?= 3600
COV_UNIT_TIMEOUT ?= 1800
VERILATOR_COVERAGE ?= verilator_coverage
COV_GOALS := dv/coverage/goals.txt

# The models of the C++ benches are compiled at -O1 for their evaluation and
# at -O0 for their initial values and constructors, and the benches' own C++
# at -O2. The SystemVerilog benches run for seconds, so their models are
# compiled at -O0 throughout (Coverage, Build options). COV_OPT, COV_SV_OPT,
# COV_SLOW_OPT, COV_BENCH_OPT and COV_SPLIT try other settings.
COV_OPT ?= -O1
COV_SV_OPT ?= -O0
COV_SLOW_OPT ?= -O0
COV_BENCH_OPT ?= -O2
COV_SPLIT ?=
COV_BUILD_JOBS ?= $(COV_JOBS)
COV_FLAGS := --coverage-line --coverage-user $(COV_SPLIT) -j $(COV_BUILD_JOBS)
# The C++ compiler cache, where installed, serves a build made again from
# unchanged files, such as a bench rebuilt after an edit of one unit.
COV_CCACHE := $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache \
  CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1)
COV_WRITER := $(abspath dv/coverage/hdc_cov_writer.sv dv/coverage/hdc_cov_dump.cpp)

# Verilator's runtime is compiled once for the builds with the timing
# scheduler and once for the others, and copied into every later build.
cov_verilate = sh $(abspath dv/coverage/cov_verilate.sh) $(abspath $(COV_BUILD))/runtime $(VERILATOR) \
  $(1) $(COV_SLOW_OPT) $(COV_BENCH_OPT)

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
$(COV_CCACHE) HDC_COV_FILE=$(abspath $(COV_DATA))/$(1) $(MAKE) --no-print-directory test-$(1) $(COV_OVERRIDES) \
  'SIM_VERILATE=$(call cov_verilate,$(COV_OPT)) $(COV_FLAGS) $(call cov_harness_binds,$(1)) $(COV_WRITER)'
endef

# SystemVerilog benches: one build per bench and parameters, shared by the tests
# that differ only in their seed. Tests run in parallel, so the build is made
# under a lock and marked done only when it finished. Each test runs with random
# start values from its own seed and keeps its own logs and counts.
cov_sv_build = $(COV_BUILD)/sv/build/$(call cov_sv_field,$(1),2)$(subst =,_,$(call cov_sv_field,$(1),3))

define cov_sv_command
rm -rf $(COV_BUILD)/sv/$(1) && mkdir -p $(COV_BUILD)/sv/build $(COV_BUILD)/sv/$(1) && \
( flock 9; [ -f $(call cov_sv_build,$(1))/done ] || { \
  rm -rf $(call cov_sv_build,$(1)) && mkdir -p $(call cov_sv_build,$(1)) && \
  $(COV_CCACHE) $(call cov_verilate,$(COV_SV_OPT)) --binary --timing --assert $(COV_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique $(COV_SOURCES_$(call cov_sv_area,$(1))) \
  $(call COV_TB_$(call cov_sv_area,$(1)),$(call cov_sv_field,$(1),2)) $(COV_BINDS_$(call cov_sv_area,$(1))) $(COV_WRITER) \
  --top-module $(call cov_sv_field,$(1),2) $(call cov_sv_field,$(1),3) -Mdir $(call cov_sv_build,$(1)) -o simv \
  > $(call cov_sv_build,$(1))/build.log 2>&1 && touch $(call cov_sv_build,$(1))/done; } ) 9> $(call cov_sv_build,$(1)).lock \
  || { tail -n 40 $(call cov_sv_build,$(1))/build.log; exit 1; }; \
HDC_RAM_SEED=$(call cov_sv_field,$(1),4) HDC_COV_FILE=$(abspath $(COV_DATA))/$(1) \
  timeout $(COV_UNIT_TIMEOUT) $(call cov_sv_build,$(1))/simv \
  +verilator+seed+$(call cov_sv_field,$(1),4) +verilator+rand+reset+2 \
  +verilator+coverage+file+$(COV_BUILD)/sv/$(1)/main.dat > $(COV_BUILD)/sv/$(1)/run.log 2>&1; \
status=$$?; tail -n 5 $(COV_BUILD)/sv/$(1)/run.log; \
grep -q "^$(call cov_sv_field,$(1),2): PASS" $(COV_BUILD)/sv/$(1)/run.log && test $$status -eq 0
endef

# Sources of each SystemVerilog area
COV_SOURCES_LINK = $(LINK_SOURCES)
COV_SOURCES_SNOOP = $(SNOOP_SOURCES)
COV_SOURCES_MAINT = $(MAINT_SOURCES)
COV_SOURCES_ERRLOG = $(ERRLOG_SOURCES)

# Testbench file of each SystemVerilog area, where its sources leave it out
COV_TB_LINK = dv/link/$(1).sv
COV_TB_SNOOP = dv/snoop/$(1).sv
COV_TB_MAINT =
COV_TB_ERRLOG =

cov_command = $(if $(call cov_sv_area,$(1)),$(call cov_sv_command,$(1)),\
  $(if $(filter NONE,$(call cov_harness_binds,$(1))),echo "no coverage rule for $(1)"; exit 1,\
  $(call cov_harness_command,$(1))))

# TEST LIST
# CI's run takes every unit test of both builds and every small top-level test
# of CI's tier, which make test runs on the coverage builds but for the few it
# runs in the simulator (below), which make coverage then runs itself. The large
# top level is left out, because its coverage build is the longest of all, and
# code that only it reaches is excluded. COV_SET=regress takes every test of
# make regress, and COV_TESTS names a list of its own.
COV_SET ?= ci
COV_TIER = $(if $(TESTS_CI),$(TESTS_CI),$(filter-out top_%_large,$(TESTS)))
COV_CI_LIST = $(filter-out top_%_large top_selftest,$(COV_TIER))
COV_SELECTED = $(if $(COV_TESTS),$(COV_TESTS),$(if $(filter regress,$(COV_SET)),$(TESTS),$(COV_CI_LIST)))

# The first test of each shared build starts first, the small top level's
# ahead, so that the builds overlap and no job waits on another's build lock.
COV_SHARED = top_%_small bank-%-large bank-%-small hostmem-%-large hostmem-%-small ingress_%_large ingress_%_small
COV_FIRST = $(foreach pattern,$(COV_SHARED),$(firstword $(filter $(pattern),$(COV_SELECTED))))
COV_LIST = $(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_SELECTED))

# TESTS OF MAKE TEST ON THE COVERAGE BUILDS
# make test runs the unit tests and the small top-level tests of its list on
# the coverage builds, so that one run gives both the verdict and the counts,
# and make coverage then runs only the tests that have no result yet. The large
# top level runs in the simulator, and so do the tests below. make regress and
# make test-NAME run every test in the simulator.
# The testbench models' self-test holds no design.
COV_TEST_SIMULATOR := top_selftest
# The protocol properties bound into the snoop engine, the trackers and stage 5
# also run in the simulator in CI: the snoop engine's bench, and a small-build
# random mix with snoops and host memory traffic and one with flips. make
# coverage runs these again on their coverage builds for their counts.
COV_TEST_SIMULATOR += snoop_engine_large snoop_engine_small top_random_stall_mixed_seed41_small \
  top_random_stall_flips_seed31_small
cov_test_list = $(filter-out top_%_large $(COV_TEST_SIMULATOR),$(1))

# Results are kept only for the sources they were made from. A change to any
# file of rtl, dv, sw or tools, or to the Makefile, clears the coverage folder.
COV_SOURCES_DIGEST = find rtl dv sw tools Makefile -type f ! -name '*.pyc' | LC_ALL=C sort | xargs sha1sum | sha1sum

.PHONY: cov-prepare
cov-prepare:
	@mkdir -p $(COV_BUILD)
	@digest=$$($(COV_SOURCES_DIGEST)); \
	  if [ "$$(cat $(COV_BUILD)/sources 2>/dev/null)" != "$$digest" ]; then \
	    rm -rf $(COV_BUILD); mkdir -p $(COV_BUILD); echo "$$digest" > $(COV_BUILD)/sources; \
	  fi

# One test on the coverage build, for the test runner: the test's output, then its exit status
cov-test-%:
	@$(MAKE) --no-print-directory cov-run-$*
	@cat $(COV_LOGS)/$*.txt
	@exit $$(cut -d ' ' -f 1 $(COV_STATUS)/$*)

COV_DONE = $(foreach name,$(COV_LIST),$(if $(wildcard $(COV_STATUS)/$(name)),$(name)))
COV_TODO = $(filter-out $(COV_DONE),$(COV_LIST))

.PHONY: coverage coverage-run coverage-report
coverage:
	@$(MAKE) --no-print-directory cov-prepare
	@date +%s > $(COV_BUILD)/start
	$(MAKE) --no-print-directory coverage-run
	@echo "coverage: $$(cat $(COV_BUILD)/todo-count) tests on $(COV_JOBS) jobs in $$(( $$(date +%s) - $$(cat $(COV_BUILD)/start) )) s"
	$(MAKE) --no-print-directory coverage-report

coverage-run:
	@mkdir -p $(COV_BUILD)
	@printf '%s\n' $(COV_LIST) > $(COV_BUILD)/tests.txt
	@echo $(words $(COV_TODO)) > $(COV_BUILD)/todo-count
	@echo "coverage: $(words $(COV_LIST)) tests, $(words $(COV_DONE)) with results on these sources, $(words $(COV_TODO)) to run"
	$(if $(COV_TODO),$(MAKE) --no-print-directory -j $(COV_JOBS) $(addprefix cov-run-,$(COV_TODO)))

coverage-report:
	@mkdir -p $(COV_DATA)
	find $(COV_DATA) -name '*.dat' | sort > $(COV_BUILD)/data-files.txt
	test -s $(COV_BUILD)/data-files.txt
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$(cat $(COV_BUILD)/data-files.txt)
	python3 dv/coverage/cov_report.py --merged $(COV_BUILD)/merged.dat --tests $(COV_BUILD)/tests.txt \
	  --status $(COV_STATUS) --data $(COV_DATA) --known $(KNOWN_FAILURES) \
	  --exclusions dv/coverage/exclusions.txt --points dv/coverage/cover_points.txt \
	  --point-exclusions dv/coverage/point_exclusions.txt --goals $(COV_GOALS) \
	  $(if $(COV_TESTS),--partial)

# A test always leaves its exit status, wall seconds and CPU seconds (its
# children's user and system time, from the shell's times), so the whole list
# runs and the report can give the run's cost.
cov-run-%:
	@rm -rf $(COV_DATA)/$* $(COV_STATUS)/$*
	@mkdir -p $(COV_LOGS) $(COV_STATUS) $(COV_DATA)/$* $(addprefix $(COV_BUILD)/,bank hostmem ingress lib top sv)
	@start=$$(date +%s); ( $(call cov_command,$*) ) > $(COV_LOGS)/$*.txt 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); times > $(COV_STATUS)/$*.times; \
	  cpu=$$(tail -n 1 $(COV_STATUS)/$*.times | sed 's/[ms]/ /g' | awk '{print $$1 * 60 + $$2 + $$3 * 60 + $$4}'); \
	  echo "$$status $$seconds $$cpu" > $(COV_STATUS)/$*; \
	  echo "$$( [ $$status -eq 0 ] && echo PASS || echo FAIL ) $* $$seconds s, $$cpu s CPU"
