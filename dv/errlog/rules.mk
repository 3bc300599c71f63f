# Unit tests of the error log.

ERRLOG_BUILD := $(BUILD_DIR)/errlog
ERRLOG_SOURCES := +incdir+rtl/lib rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv \
	$(shell cat rtl/errlog/errlog.f) dv/errlog/tb_err_log.sv
ERRLOG_SEED ?= 1

# Each test runs the testbench with one number of sources: NAME, sources, seed.
# 25 and 11 are the source counts of the large and small builds.
define errlog_test
TESTS += $(1)
ERRLOG_RUNS += $(1):tb_err_log:-GSOURCES=$(2):$(3)
.PHONY: test-$(1)
test-$(1):
	mkdir -p $(ERRLOG_BUILD)/$(1)
	$(SIM_RUN) $(ERRLOG_SOURCES) --top tb_err_log -GSOURCES=$(2) --seed $(3) $(call SIM_RANDOM_START,hdc_err_log,$(3)) \
		--cache $(ERRLOG_BUILD)/$(1) > $(ERRLOG_BUILD)/$(1)/run.log 2>&1; \
		status=$$$$?; tail -n 5 $(ERRLOG_BUILD)/$(1)/run.log; \
		grep -q "^tb_err_log: PASS" $(ERRLOG_BUILD)/$(1)/run.log && test $$$$status -eq 0
endef

$(eval $(call errlog_test,errlog_large,25,$(ERRLOG_SEED)))
$(eval $(call errlog_test,errlog_small,11,$(ERRLOG_SEED)))
