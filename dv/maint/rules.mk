# Unit tests of the maintenance engine.

MAINT_BUILD := $(BUILD_DIR)/maint_unit
MAINT_SOURCES := +incdir+rtl/lib rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv \
	$(shell cat rtl/maint/maint.f) dv/maint/tb_maint.sv
MAINT_SEED ?= 1

# Each test runs the testbench in one build: NAME, build (0 large, 1 small), seed
define maint_test
TESTS += $(1)
MAINT_RUNS += $(1):tb_maint:-GBUILD=$(2):$(3)
.PHONY: test-$(1)
test-$(1):
	mkdir -p $(MAINT_BUILD)/$(1)
	$(SIM_RUN) $(MAINT_SOURCES) --top tb_maint -GBUILD=$(2) --seed $(3) $(call SIM_RANDOM_START,hdc_maint,$(3)) \
		--cache $(MAINT_BUILD)/$(1) > $(MAINT_BUILD)/$(1)/run.log 2>&1; \
		status=$$$$?; tail -n 5 $(MAINT_BUILD)/$(1)/run.log; \
		grep -q "^tb_maint: PASS" $(MAINT_BUILD)/$(1)/run.log && test $$$$status -eq 0
endef

$(eval $(call maint_test,maint_large,0,$(MAINT_SEED)))
$(eval $(call maint_test,maint_small,1,$(MAINT_SEED)))
