# Unit tests of the snoop engine.

SNOOP_BUILD := $(BUILD_DIR)/snoop
SNOOP_SOURCES := +incdir+rtl/lib +incdir+dv/common rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv \
	rtl/lib/hdc_secded_pkg.sv rtl/lib/hdc_ram_pkg.sv rtl/lib/hdc_secded_enc.sv \
	rtl/lib/hdc_secded_dec.sv rtl/lib/hdc_line_pecc_enc.sv rtl/lib/hdc_line_pecc_dec.sv \
	rtl/lib/hdc_ram_1r1w.sv rtl/lib/hdc_ram_1r1w_array.sv rtl/lib/hdc_rr_arb.sv rtl/lib/hdc_fifo.sv \
	$(shell cat rtl/snoop/snoop.f) dv/common/hdc_ram_hook.cpp
SNOOP_SEED ?= 1
# Protocol assertions bound into the engine
SNOOP_SOURCES += -f dv/formal/sva_snoop.f
# The testbench's banks answer at any time, so the engine's wake bound is left out
SNOOP_SOURCES += +define+HDC_SNOOP_MODEL_BANKS

# Each test runs one testbench in one build: NAME, testbench, build (0 large, 1 small), seed
define snoop_test
TESTS += $(1)
SNOOP_RUNS += $(1):$(2):-GBUILD=$(3):$(4)
.PHONY: test-$(1)
test-$(1):
	mkdir -p $(SNOOP_BUILD)/$(1)
	HDC_RAM_SEED=$(4) $(SIM_RUN) $(SNOOP_SOURCES) dv/snoop/$(2).sv --top $(2) -GBUILD=$(3) --seed $(4) \
		$(call SIM_RANDOM_START,hdc_snoop,$(4)) \
		--cache $(SNOOP_BUILD)/$(1) > $(SNOOP_BUILD)/$(1)/run.log 2>&1; \
		status=$$$$?; tail -n 5 $(SNOOP_BUILD)/$(1)/run.log; \
		grep -q "^$(2): PASS" $(SNOOP_BUILD)/$(1)/run.log && test $$$$status -eq 0
endef

$(eval $(call snoop_test,snoop_engine_large,tb_snoop,0,$(SNOOP_SEED)))
$(eval $(call snoop_test,snoop_engine_small,tb_snoop,1,$(SNOOP_SEED)))
