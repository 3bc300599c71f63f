# Unit tests of the port ingress and the crossbar.

INGRESS_BUILD := $(BUILD_DIR)/ingress
INGRESS_CPP := dv/ingress/test_ingress.cpp dv/ingress/ingress_model.cpp dv/ingress/bank_model.cpp \
	dv/common/hdc_axi.cpp dv/common/hdc_check.cpp dv/common/hdc_ram_hook.cpp
INGRESS_DEPS := $(INGRESS_CPP) $(wildcard dv/ingress/*.h dv/ingress/*.sv dv/ingress/*.f rtl/ingress/*.sv \
	rtl/ingress/*.f rtl/lib/*.sv rtl/pkg/*.sv dv/common/*.h)
INGRESS_VFLAGS := --cc --exe --build --assert -Wno-fatal -j 4 --x-assign unique --x-initial unique \
	-CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/ingress"

INGRESS_TESTS := ingress_random_large ingress_random_small ingress_reset_large ingress_reset_small \
	ingress_latency_large ingress_latency_small ingress_ecc_large ingress_ecc_small \
	ingress_hold_large ingress_hold_small ingress_poison_large ingress_poison_small \
	ingress_bank_block_large ingress_bank_block_small ingress_id_order_large ingress_id_order_small \
	ingress_raw_block_large ingress_raw_block_small \
	ingress_ar_rate_large ingress_ar_rate_small ingress_one_bank_large ingress_one_bank_small \
	ingress_rob_order_large ingress_rob_order_small ingress_b_order_large ingress_b_order_small
TESTS += $(INGRESS_TESTS)

# One simulator build per build of the design, shared by its tests. Tests run
# in parallel, so the builds are made one at a time under a lock and checked
# again inside it.
.PHONY: ingress-simv-large ingress-simv-small
ingress-simv-large ingress-simv-small: ingress-simv-%:
	mkdir -p $(INGRESS_BUILD)
	flock $(INGRESS_BUILD)/simv.lock $(MAKE) --no-print-directory $(INGRESS_BUILD)/$*/simv

$(INGRESS_BUILD)/large/simv: $(INGRESS_DEPS)
	rm -rf $(INGRESS_BUILD)/large
	$(SIM_VERILATE) $(INGRESS_VFLAGS) -GBUILD=0 -Mdir $(INGRESS_BUILD)/large -f dv/ingress/tb_ingress.f \
		$(addprefix $(CURDIR)/,$(INGRESS_CPP)) --top-module tb_ingress -o simv

$(INGRESS_BUILD)/small/simv: $(INGRESS_DEPS)
	rm -rf $(INGRESS_BUILD)/small
	$(SIM_VERILATE) $(INGRESS_VFLAGS) -GBUILD=1 -CFLAGS -DHDC_BUILD_SMALL -Mdir $(INGRESS_BUILD)/small \
		-f dv/ingress/tb_ingress.f $(addprefix $(CURDIR)/,$(INGRESS_CPP)) --top-module tb_ingress -o simv

INGRESS_RUN = +verilator+rand+reset+2 +verilator+seed+$(2) +test=$(1) +seed=$(2)

# Test name, build, test of the harness, seed
define INGRESS_TEST
.PHONY: test-$(1)
test-$(1): ingress-simv-$(2)
	$(INGRESS_BUILD)/$(2)/simv $(call INGRESS_RUN,$(3),$(4))
endef

$(eval $(call INGRESS_TEST,ingress_random_large,large,random,11))
$(eval $(call INGRESS_TEST,ingress_random_small,small,random,12))
$(eval $(call INGRESS_TEST,ingress_reset_large,large,reset,23))
$(eval $(call INGRESS_TEST,ingress_reset_small,small,reset,24))
$(eval $(call INGRESS_TEST,ingress_latency_large,large,latency,5))
$(eval $(call INGRESS_TEST,ingress_latency_small,small,latency,5))
$(eval $(call INGRESS_TEST,ingress_ecc_large,large,ecc,7))
$(eval $(call INGRESS_TEST,ingress_ecc_small,small,ecc,8))
$(eval $(call INGRESS_TEST,ingress_hold_large,large,hold,31))
$(eval $(call INGRESS_TEST,ingress_hold_small,small,hold,32))
$(eval $(call INGRESS_TEST,ingress_poison_large,large,poison,41))
$(eval $(call INGRESS_TEST,ingress_poison_small,small,poison,42))
$(eval $(call INGRESS_TEST,ingress_bank_block_large,large,bank_block,51))
$(eval $(call INGRESS_TEST,ingress_bank_block_small,small,bank_block,52))
$(eval $(call INGRESS_TEST,ingress_id_order_large,large,id_order,53))
$(eval $(call INGRESS_TEST,ingress_id_order_small,small,id_order,54))
$(eval $(call INGRESS_TEST,ingress_raw_block_large,large,raw_block,55))
$(eval $(call INGRESS_TEST,ingress_raw_block_small,small,raw_block,56))
$(eval $(call INGRESS_TEST,ingress_ar_rate_large,large,ar_rate,59))
$(eval $(call INGRESS_TEST,ingress_ar_rate_small,small,ar_rate,60))
$(eval $(call INGRESS_TEST,ingress_one_bank_large,large,one_bank,61))
$(eval $(call INGRESS_TEST,ingress_one_bank_small,small,one_bank,62))
$(eval $(call INGRESS_TEST,ingress_rob_order_large,large,rob_order,63))
$(eval $(call INGRESS_TEST,ingress_rob_order_small,small,rob_order,64))
$(eval $(call INGRESS_TEST,ingress_b_order_large,large,b_order,65))
$(eval $(call INGRESS_TEST,ingress_b_order_small,small,b_order,66))
