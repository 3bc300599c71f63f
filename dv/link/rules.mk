# Unit tests of the host link interface, victim buffer, device memory interface and bias lookup.

LINK_BUILD := $(BUILD_DIR)/link
LINK_SOURCES := +incdir+rtl/lib +incdir+dv/common rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv \
	rtl/lib/hdc_secded_pkg.sv rtl/lib/hdc_ram_pkg.sv rtl/lib/hdc_secded_enc.sv \
	rtl/lib/hdc_secded_dec.sv rtl/lib/hdc_line_ecc_enc.sv rtl/lib/hdc_line_ecc_dec.sv \
	rtl/lib/hdc_line_pecc_enc.sv rtl/lib/hdc_line_pecc_dec.sv rtl/lib/hdc_ram_1r1w.sv \
	rtl/lib/hdc_ram_1r1w_array.sv rtl/lib/hdc_ram_sp.sv rtl/lib/hdc_ram_sp_array.sv \
	rtl/lib/hdc_rr_arb.sv rtl/lib/hdc_fifo.sv rtl/lib/hdc_skid.sv \
	$(shell cat rtl/link/link.f) dv/common/hdc_ram_hook.cpp
LINK_SEED ?= 1
# Unit of each testbench, which starts from a random state drawn from the seed
LINK_DUT_tb_link := hdc_link
LINK_DUT_tb_victim_buf := hdc_victim_buf
LINK_DUT_tb_victim_queue := hdc_victim_buf
LINK_DUT_tb_victim_hbm_queue := hdc_victim_buf
LINK_DUT_tb_victim_err_wait := hdc_victim_buf
LINK_DUT_tb_dmi := hdc_dmi
LINK_DUT_tb_dmi_ecc := hdc_dmi
LINK_DUT_tb_bias := hdc_bias

# Each test runs one testbench in one build: NAME, testbench, build (0 large, 1 small), seed
# LINK_RUNS lists each test as NAME:testbench:parameter:seed.
define link_test
TESTS += $(1)
LINK_RUNS += $(1):$(2):-GBUILD=$(3):$(4)
.PHONY: test-$(1)
test-$(1):
	mkdir -p $(LINK_BUILD)/$(1)
	HDC_RAM_SEED=$(4) $(SIM_RUN) $(LINK_SOURCES) dv/link/$(2).sv --top $(2) -GBUILD=$(3) --seed $(4) \
		$(call SIM_RANDOM_START,$(LINK_DUT_$(2)),$(4)) \
		--cache $(LINK_BUILD)/$(1) > $(LINK_BUILD)/$(1)/run.log 2>&1; \
		status=$$$$?; tail -n 5 $(LINK_BUILD)/$(1)/run.log; \
		grep -q "^$(2): PASS" $(LINK_BUILD)/$(1)/run.log && test $$$$status -eq 0
endef

$(eval $(call link_test,link_credits_large,tb_link,0,$(LINK_SEED)))
$(eval $(call link_test,link_credits_small,tb_link,1,$(LINK_SEED)))
$(eval $(call link_test,link_victim_large,tb_victim_buf,0,$(LINK_SEED)))
$(eval $(call link_test,link_victim_small,tb_victim_buf,1,$(LINK_SEED)))
$(eval $(call link_test,link_victim_queue_large,tb_victim_queue,0,$(LINK_SEED)))
$(eval $(call link_test,link_victim_queue_small,tb_victim_queue,1,$(LINK_SEED)))
$(eval $(call link_test,link_victim_hbm_queue_large,tb_victim_hbm_queue,0,$(LINK_SEED)))
$(eval $(call link_test,link_victim_hbm_queue_small,tb_victim_hbm_queue,1,$(LINK_SEED)))
$(eval $(call link_test,link_victim_err_wait_large,tb_victim_err_wait,0,$(LINK_SEED)))
$(eval $(call link_test,link_victim_err_wait_small,tb_victim_err_wait,1,$(LINK_SEED)))
$(eval $(call link_test,link_dmi_large,tb_dmi,0,$(LINK_SEED)))
$(eval $(call link_test,link_dmi_small,tb_dmi,1,$(LINK_SEED)))
$(eval $(call link_test,link_dmi_ecc_large,tb_dmi_ecc,0,$(LINK_SEED)))
$(eval $(call link_test,link_dmi_ecc_small,tb_dmi_ecc,1,$(LINK_SEED)))
$(eval $(call link_test,link_bias_large,tb_bias,0,$(LINK_SEED)))
$(eval $(call link_test,link_bias_small,tb_bias,1,$(LINK_SEED)))
