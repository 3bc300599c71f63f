# Top-level testbench: one simulator build per design build, tests run it by name and seed.

TOP_BUILD := $(BUILD_DIR)/top
TOP_SOURCES := $(sort $(wildcard dv/common/*.cpp dv/model/*.cpp dv/top/*.cpp))
TOP_HEADERS := $(sort $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h sw/*.h))
TOP_RTL := $(sort $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh))
TOP_CXXFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top -I$(CURDIR)/sw
TOP_VFLAGS := --cc --exe --build --assert -Wno-fatal --top-module $(TOP) -o simv -CFLAGS "$(TOP_CXXFLAGS)"
# Seconds per test run. The large random tests drain about 800 sets one miss per set at a time, near 50,000 cycles,
# which takes over 300 s when make test runs one test per core. Hangs are caught sooner by the testbench watchdog.
TOP_TIMEOUT := 900

# Tests of both builds, then tests of the large build only, each with its seed
TOP_TESTS := read_miss_hit:1 idle_read_hit_latency:1 write_miss_hit:1 evictions:1 no_allocate_read:1 \
  device_miss_device_bias:1 device_miss_host_bias:1 poison_host_fill:1 poison_hbm_read:1 poison_write_rules:1 \
  first_access_after_init:1 reset_mid_traffic:5 random_light:11 random_light:12 random_stall:21 random_stall:22 \
  tag_single_bit_replay:1 tag_uncorrectable:1 data_single_bit_clean:1 data_single_bit_dirty:1 \
  data_uncorrectable_clean:1 data_uncorrectable_dirty:1 partial_write_uncorrectable_clean:1 \
  partial_write_uncorrectable_dirty:1 model_case_05:1 read_then_write_error:1 one_d2h_credit:1 random_light:20 \
  random_stall:20 random_harsh:1 random_harsh:3
TOP_TESTS_LARGE := host_bandwidth:1 host_bandwidth_data_first:1 host_bandwidth_two_share:1 host_bandwidth_four_share:1

# The plain Verilator build of the same testbench serves coverage runs.
# The build is serialized by a lock, because make test runs one make per test in parallel.
define top_build_rule
.PHONY: top-simv-$(1) top-verilator-$(1)
top-simv-$(1):
	@mkdir -p $(TOP_BUILD)
	@flock $(TOP_BUILD)/$(1).lock $(MAKE) --no-print-directory $(TOP_BUILD)/$(1)/simv

top-verilator-$(1):
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/$(1)-verilator.lock $(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/$(1)-verilator -f rtl/hdc_$(1).f \
	  $(abspath $(TOP_SOURCES))
endef
$(foreach build,large small,$(eval $(call top_build_rule,$(build))))

$(TOP_BUILD)/%/simv: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) dv/top/rules.mk
	$(SIM_VERILATE) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/$* -f rtl/hdc_$*.f $(abspath $(TOP_SOURCES)) > $(TOP_BUILD)/$*.build.txt 2>&1 \
	  || (tail -n 40 $(TOP_BUILD)/$*.build.txt; exit 1)

define top_test_rule
TESTS += top_$(1)$(if $(filter-out 1,$(2)),_seed$(2))_$(3)
.PHONY: test-top_$(1)$(if $(filter-out 1,$(2)),_seed$(2))_$(3)
test-top_$(1)$(if $(filter-out 1,$(2)),_seed$(2))_$(3): top-simv-$(3)
	cd $(TOP_BUILD)/$(3) && timeout $(TOP_TIMEOUT) ./simv $(1) --seed $(2)
endef

$(foreach build,large small,$(foreach entry,$(TOP_TESTS),\
  $(eval $(call top_test_rule,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(build)))))
$(foreach entry,$(TOP_TESTS_LARGE),\
  $(eval $(call top_test_rule,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),large)))

# SELF-TESTS OF THE TESTBENCH MODELS, without the design
TOP_SELFTEST_SOURCES := $(sort $(wildcard dv/top/selftest/*.cpp)) dv/common/hdc_axi.cpp dv/common/hdc_check.cpp \
  dv/common/hdc_hbm.cpp dv/common/hdc_host_link.cpp dv/common/hdc_apb.cpp dv/common/hdc_hm_driver.cpp dv/model/hdc_ref_model.cpp

$(TOP_BUILD)/selftest: $(TOP_SELFTEST_SOURCES) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)
	$(CXX) $(TOP_CXXFLAGS) -Wall -o $@ $(TOP_SELFTEST_SOURCES)

TESTS += top_selftest
.PHONY: test-top_selftest
test-top_selftest: $(TOP_BUILD)/selftest
	timeout 120 $(TOP_BUILD)/selftest
