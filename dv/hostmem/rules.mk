# Host memory engine unit tests: the engine alone under a C++ testbench with models of its neighbours.
HM_TB_TIMEOUT ?= 300

HM_TB_DIR := $(BUILD_DIR)/hostmem_tb
HM_TB_LIB_PKGS := rtl/lib/hdc_secded_pkg.sv $(filter-out rtl/lib/hdc_secded_pkg.sv,$(sort $(wildcard rtl/lib/*_pkg.sv)))
HM_TB_LIB := $(filter-out %_pkg.sv,$(sort $(wildcard rtl/lib/*.sv)))
HM_TB_RTL := rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv $(HM_TB_LIB_PKGS) $(HM_TB_LIB)
HM_TB_CPP := dv/hostmem/hm_tests.cpp dv/hostmem/hm_env.cpp dv/common/hdc_check.cpp dv/common/hdc_ram_hook.cpp
HM_TB_DEPS := $(HM_TB_RTL) rtl/lib/hdc_assert.svh rtl/hostmem/hostmem.f $(wildcard rtl/hostmem/*.sv) \
	dv/hostmem/hdc_hostmem_tb.sv $(HM_TB_CPP) $(wildcard dv/hostmem/*.h dv/common/*.h)
HM_TB_VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl/lib \
	-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/hostmem" --top-module hdc_hostmem_tb -o simv

HM_TB_PARAMS_large := -GBUILD=0
HM_TB_PARAMS_small := -GBUILD=1

HM_TB_SOURCES = $(HM_TB_VFLAGS) $(HM_TB_PARAMS_$*) $(HM_TB_RTL) -f rtl/hostmem/hostmem.f \
	dv/hostmem/hdc_hostmem_tb.sv $(HM_TB_CPP)

# As for the bank testbench, a simulator build that stops is retried with Verilator on the same sources.
$(HM_TB_DIR)/large/simv $(HM_TB_DIR)/small/simv: $(HM_TB_DIR)/%/simv: $(HM_TB_DEPS)
	rm -rf $(HM_TB_DIR)/$*
	mkdir -p $(HM_TB_DIR)/$*
	$(SIM_VERILATE) $(HM_TB_SOURCES) -Mdir $(HM_TB_DIR)/$* > $(HM_TB_DIR)/$*/build.log 2>&1 \
		|| { echo "simulator build stopped, building with Verilator ($(HM_TB_DIR)/$*/build.log)"; \
		rm -rf $(HM_TB_DIR)/$*/obj && $(VERILATOR) $(HM_TB_SOURCES) -Mdir $(HM_TB_DIR)/$*/obj \
		> $(HM_TB_DIR)/$*/build-verilator.log 2>&1 && cp $(HM_TB_DIR)/$*/obj/simv $@; } \
		|| (tail -n 40 $(HM_TB_DIR)/$*/build-verilator.log; exit 1)

# Tests run in parallel share one build per size, taken under a lock.
# hostmem_test name, size, seed
define hostmem_test
TESTS += hostmem-$(1)-$(2)$(if $(4),-$(4))
.PHONY: test-hostmem-$(1)-$(2)$(if $(4),-$(4))
test-hostmem-$(1)-$(2)$(if $(4),-$(4)):
	@mkdir -p $(HM_TB_DIR)
	flock $(HM_TB_DIR)/$(2).lock $(MAKE) --no-print-directory $(HM_TB_DIR)/$(2)/simv
	timeout $(HM_TB_TIMEOUT) $(HM_TB_DIR)/$(2)/simv +test=$(1) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3)
endef

HM_DIRECTED := bias merge order pair land hbm-errors hbm-logged lb-flips backpressure limits flip-contain reset window ss-credit

$(foreach size,large small,$(foreach name,$(HM_DIRECTED),$(eval $(call hostmem_test,$(name),$(size),1))))
$(foreach size,large small,$(foreach seed,1 2 3,$(eval $(call hostmem_test,random,$(size),$(seed),s$(seed)))))
