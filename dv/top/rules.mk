# Top-level testbench: one simulator build per design build, tests run it by name and seed.

TOP_BUILD := $(BUILD_DIR)/top
TOP_SOURCES := $(sort $(wildcard dv/common/*.cpp dv/model/*.cpp dv/top/*.cpp))
TOP_HEADERS := $(sort $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h sw/*.h))
TOP_RTL := $(sort $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh))
# Protocol assertions bound into the banks, trackers and snoop engine. The top level runs them in the small
# build only, because in the large build's eight banks they double the simulator's time per cycle.
TOP_SVA := dv/formal/sva.f $(shell cat dv/formal/sva_bank.f dv/formal/sva_snoop.f)
TOP_SVA_FLAGS_large :=
TOP_SVA_FLAGS_small := -f dv/formal/sva.f
TOP_CXXFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top -I$(CURDIR)/sw
TOP_VFLAGS := --cc --exe --build -j 4 --assert -Wno-fatal --x-assign unique --x-initial unique --top-module $(TOP) -o simv \
  -CFLAGS "$(TOP_CXXFLAGS)"
# Seconds per test run. The eviction drain of a large random test reads about 800 sets one miss per set at a time,
# near 27,000 cycles, which takes over 300 s when make test runs one test per core. Hangs are caught sooner by the
# testbench watchdog.
TOP_TIMEOUT := 1800

# Tests of both builds, then tests of the large build only, each with its seed
TOP_TESTS := read_miss_hit:1 idle_read_hit_latency:1 write_miss_hit:1 evictions:1 no_allocate_read:1 \
  device_miss_device_bias:1 device_miss_host_bias:1 poison_host_fill:1 poison_hbm_read:1 poison_write_rules:1 \
  first_access_after_init:1 reset_mid_traffic:5 random_light:11 random_light:12 random_stall:21 random_stall:22 \
  tag_single_bit_replay:1 tag_uncorrectable:1 data_single_bit_clean:1 data_single_bit_dirty:1 \
  data_uncorrectable_clean:1 data_uncorrectable_dirty:1 partial_write_uncorrectable_clean:1 \
  partial_write_uncorrectable_dirty:1 model_case_05:1 read_then_write_error:1 one_d2h_credit:1 random_light:20 \
  random_stall:20 random_harsh:1 random_harsh:3
TOP_TESTS_LARGE := host_bandwidth:1 host_bandwidth_data_first:1 host_bandwidth_two_share:1 host_bandwidth_four_share:1

# Snoop and host memory port tests, both builds and large only
TOP_TESTS_SNOOP_HM := snoop_line_states:1 snoop_device_bias_line:1 snoop_after_go_read_miss:1 \
  snoop_after_go_write_miss:1 snoop_rdownnodata_hbm_read:1 snoop_rdownnodata_write:1 snoop_dirty_victim:1 \
  snoop_dirty_victim_poisoned:1 snoop_dirty_victim_host_bias:1 snoop_clean_evict_notice:1 write_snoop_m_line:1 \
  snoop_poisoned_line:1 snoop_containment:1 snoop_data_error:1 snoop_latency_idle:1 partial_write_s_line_host_bias:1 \
  self_snoop_line_states:1 host_write_merge_modified:1 host_write_poisoned_line:1 host_read_write_same_line:1 \
  host_read_write_same_cycle:1 host_write_racing_device_miss:1 host_hbm_errors:1 host_access_first_cycle:1 \
  host_reset_mid_traffic:3 host_access_after_evict:1 self_snoop_behind_port_requests:1 \
  self_snoop_between_merged_reads:1 random_light_mixed:31 random_light_mixed:32 random_stall_mixed:41 \
  random_stall_mixed:42 random_harsh_mixed:5 random_harsh_mixed:7 buffer_upsets_host_memory_snoop:1
TOP_TESTS_SNOOP_HM_LARGE := snoop_latency_loaded:1 stress_host_bias_ownership:1
# Flip, maintenance, scrubber and error log tests, both builds and large only
TOP_TESTS_FLIP_MAINT := flip_idle_page:1 flip_time:1 flip_cached_lines:1 flip_window_ends:1 flip_queue_full:1 \
  flip_device_traffic:1 flip_device_traffic:2 flip_drain_split_burst:1 flip_drain_input_queue:1 flip_drain_r_stall:1 \
  flip_to_device_host_reads:1 flip_to_device_host_reads_stalled:1 flip_to_host_host_reads:1 flip_host_recache_during_own:1 \
  flip_host_write_in_flight:1 flip_to_host_prior_victim:1 flip_bias_entry_pinned:1 snoop_flip_tracker_go:1 \
  flip_round_trip_rdownnodata:1 flip_during_containment:1 random_stall_flips:31 random_harsh_flips:33 \
  maint_flush_range:1 maint_flush_whole:1 maint_invalidate_range:1 maint_invalidate_whole:1 scrub_tag_patrol:1 \
  scrub_data_patrol:1 scrub_gating:1 reset_units_alone:1 reset_mid_flip_maint_scrub:3 reset_first_cycle_unit_access:1 \
  errlog_poison_inputs:1 errlog_hbm_errors:1 errlog_data_single:1 errlog_data_uncorrectable_clean:1 \
  errlog_data_uncorrectable_dirty:1 errlog_tag_single:1 errlog_fatal:1 errlog_bias_table_write_failed:1 \
  errlog_two_sources:1 errlog_saturation:1 errlog_clear:1 tag_uncorrectable_containment_time:1
TOP_TESTS_FLIP_MAINT_LARGE := random_stall_flips:32
TOP_TESTS += $(TOP_TESTS_SNOOP_HM) $(TOP_TESTS_FLIP_MAINT)
# Device memory bandwidth and bank backlog tests, both builds
TOP_TESTS_DEVMEM := devmem_read_bandwidth:1 devmem_one_bank_backlog:1
TOP_TESTS += $(TOP_TESTS_DEVMEM)
# Error log, scrubber and error class cases, both builds
TOP_TESTS_ERRLOG_CASES := tag_single_bit_logged:1 snoop_data_error_logged:1 scrub_tag_uncorrectable:1 errlog_host_read_hbm_error:1
TOP_TESTS += $(TOP_TESTS_ERRLOG_CASES)
# Host link duties of the design review, both builds
TOP_TESTS_LINK_REVIEW := snoop_overtakes_go_flagged:1 snoops_behind_delayed_responses:1 h2d_one_queue_flagged:1 \
  h2d_pool_full_before_go:1
TOP_TESTS += $(TOP_TESTS_LINK_REVIEW)
# Review rows and replays of the protocol-model cases, both builds
TOP_TESTS_REVIEW := two_port_partial_writes:1 write_slow_wdata:1 line_ram_poison_upsets:1 model_case_01:1 model_case_02:1 \
  model_case_03:1 model_case_04:1
TOP_TESTS += $(TOP_TESTS_REVIEW)
# Flip drain beside slow operations on other pages, both builds
TOP_TESTS_FLIP_DRAIN := flip_drain_other_page:1
TOP_TESTS += $(TOP_TESTS_FLIP_DRAIN)
# Port admission to a congested bank and random traffic with one hot bank, both builds
TOP_TESTS_ADMISSION := admission_device_misses_other_port:1 admission_device_misses_same_port:1 \
  admission_host_misses_other_port:1 admission_host_misses_same_port:1 random_hot_bank:51
TOP_TESTS += $(TOP_TESTS_ADMISSION)
# Error path: victim write-back errors while the log is busy, the device memory interface's return RAM, both builds
TOP_TESTS_ERRPATH := errpath_victim_address_log_busy:1 errpath_dmi_return_ram_logged_once:1
TOP_TESTS += $(TOP_TESTS_ERRPATH)
# Host memory accesses meeting device requests of their line parked for a free tracker, both builds
TOP_TESTS_SELF_SNOOP_ORDER := self_snoop_order_parked_reads:1 self_snoop_order_back_to_back:1 \
  self_snoop_order_written_before_read:1
TOP_TESTS += $(TOP_TESTS_SELF_SNOOP_ORDER)
# Host memory accesses of device-bias lines with device writes of the line in flight, and a host read whose HBM read
# follows the eviction of a write it passed, both builds
TOP_TESTS_SELF_SNOOP_OPEN := random_stall_mixed_open_writes:43 self_snoop_read_passed_write_evicted:1
TOP_TESTS += $(TOP_TESTS_SELF_SNOOP_OPEN)
# Cover points that random traffic seldom reaches, both builds
TOP_TESTS_COVER_REACH := snoop_with_go_same_cycle:1 dirty_evictions_pulled_at_once:1 containment_under_held_read_beat:1 \
  wait_buffer_full_behind_fills:1
TOP_TESTS += $(TOP_TESTS_COVER_REACH)
# Transfers around the release of reset, both builds
TOP_TESTS_RESET_EDGES := reset_edge_apb_held_low:1 reset_edge_apb_write:1 reset_edge_apb_read:1 reset_edge_devmem_window:1
TOP_TESTS += $(TOP_TESTS_RESET_EDGES)
# A window and a range that end at the top of the address space, an allocating read behind a RdCurr, and a
# whole-cache command after a range flush, both builds
TOP_TESTS_SMALL_DEFECTS := devmem_window_at_top:1 maint_range_at_top:1 rdcurr_then_allocating_read:1 maint_whole_after_range:7
TOP_TESTS += $(TOP_TESTS_SMALL_DEFECTS)
# Host memory accesses and port requests with a host that holds its answers while its host memory accesses are
# open, both builds
TOP_TESTS_HOLD_HOST := hold_host_write_at_12:1 hold_host_write_at_18:1 hold_host_sweep:1 hold_host_random:3 hold_host_random:7
TOP_TESTS += $(TOP_TESTS_HOLD_HOST)
# Snoops woken by an install in a set kept busy by port traffic, both builds
TOP_TESTS_SNOOP_WAKE := snoop_wake_busy_set:1
TOP_TESTS += $(TOP_TESTS_SNOOP_WAKE)
TOP_TESTS_LARGE += $(TOP_TESTS_SNOOP_HM_LARGE) $(TOP_TESTS_FLIP_MAINT_LARGE)

# Tests that end with the eviction drain instead of the whole-cache flush, in both builds, so that the write-back
# of every victim kind by eviction stays checked
TOP_EVICTION_DRAIN := device_miss_device_bias:1 device_miss_host_bias:1 random_light:11 random_harsh:1 \
  random_light_mixed:31 random_stall_flips:31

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

$(TOP_BUILD)/%/simv: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_SVA) dv/top/rules.mk
	$(SIM_VERILATE) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/$* -f rtl/hdc_$*.f $(TOP_SVA_FLAGS_$*) $(abspath $(TOP_SOURCES)) > $(TOP_BUILD)/$*.build.txt 2>&1 \
	  || (tail -n 40 $(TOP_BUILD)/$*.build.txt; exit 1)

# Test name from test, seed and build; seed 1 is left out of the name
top_test_name = top_$(1)$(if $(filter-out 1,$(2)),_seed$(2))_$(3)

define top_test_rule
TESTS += $(call top_test_name,$(1),$(2),$(3))
.PHONY: test-$(call top_test_name,$(1),$(2),$(3))
test-$(call top_test_name,$(1),$(2),$(3)): top-simv-$(3)
	cd $(TOP_BUILD)/$(3) && timeout $(TOP_TIMEOUT) ./simv $(1) --seed $(2) $(if $(filter $(1):$(2),$(TOP_EVICTION_DRAIN)),--eviction-drain) \
	  +verilator+rand+reset+2 +verilator+seed+$(2)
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

# The longest tests start first, so that the parallel run does not end on one of them. The runner orders the tests
# by their times in the last full run, and this order stands for a test that has no time yet.
TOP_EVICTION_DRAIN_NAMES := $(foreach entry,$(TOP_EVICTION_DRAIN),\
  $(call top_test_name,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),large))
TESTS_FIRST += $(TOP_EVICTION_DRAIN_NAMES) $(foreach entry,$(TOP_TESTS_LARGE),\
  $(call top_test_name,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),large)) \
  $(filter top_random_%_large,$(TESTS)) $(filter top_%_large,$(TESTS)) $(filter top_random_%_small,$(TESTS))
# Directed tests of the small build that run several minutes, so that a run without recorded times does not end on
# one of them alone. The error-log saturation test writes about 65,000 poisoned events.
TESTS_FIRST += top_errlog_saturation_small top_write_snoop_m_line_small top_flip_device_traffic_seed2_small \
  top_flip_device_traffic_small

# Every top-level test of both builds, for a run of the top level alone
.PHONY: print-top-tests
print-top-tests:
	@echo $(filter top_%,$(TESTS))
