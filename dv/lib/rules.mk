# Unit tests of the shared library and the register block.

LIB_BUILD := $(BUILD_DIR)/lib
LIB_PKGS := rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv rtl/lib/hdc_secded_pkg.sv
LIB_VFLAGS := --cc --exe --build --assert -Wno-fatal --x-assign unique --x-initial unique -Irtl/lib -Idv/lib \
	-CFLAGS -I$(CURDIR)/dv/lib -CFLAGS -I$(CURDIR)/dv/common
# Flops start from values drawn from the seed of the run
LIB_RANDOM = +verilator+rand+reset+2 +verilator+seed+$(1)

TESTS += lib_secded

# SECDED
LIB_SECDED_RTL := $(LIB_PKGS) rtl/lib/hdc_secded_enc.sv rtl/lib/hdc_secded_dec.sv \
	rtl/lib/hdc_line_ecc_enc.sv rtl/lib/hdc_line_ecc_dec.sv rtl/lib/hdc_line_pecc_enc.sv \
	rtl/lib/hdc_line_pecc_dec.sv dv/lib/tb_secded.sv

.PHONY: test-lib_secded
test-lib_secded:
	rm -rf $(LIB_BUILD)/secded
	$(SIM_VERILATE) $(LIB_VFLAGS) -Mdir $(LIB_BUILD)/secded $(LIB_SECDED_RTL) \
		dv/lib/test_secded.cpp --top-module tb_secded -o simv
	$(LIB_BUILD)/secded/simv +seed=1 $(call LIB_RANDOM,1)

# RAM WRAPPERS
# lib_ram runs the simulation models through the RAM hook, then checks that
# the start state repeats for one seed and changes with the seed.
# lib_ram_tiled builds the synthesis arrays on behavioural macro models and
# runs the same traffic.
TESTS += lib_ram lib_ram_tiled

LIB_RAM_RTL := $(LIB_PKGS) rtl/lib/hdc_ram_pkg.sv rtl/lib/hdc_ram_sp.sv rtl/lib/hdc_ram_1r1w.sv
LIB_RAM_ARRAYS := rtl/lib/hdc_ram_sp_array.sv rtl/lib/hdc_ram_1r1w_array.sv \
	dv/lib/asap7_macro_models.sv
LIB_RAM_HARNESS := dv/lib/test_ram.cpp dv/common/hdc_ram_hook.cpp
LIB_RAM_SIM := $(LIB_BUILD)/ram/simv

.PHONY: test-lib_ram test-lib_ram_tiled
test-lib_ram:
	rm -rf $(LIB_BUILD)/ram
	$(SIM_VERILATE) $(LIB_VFLAGS) -Mdir $(LIB_BUILD)/ram $(LIB_RAM_RTL) dv/lib/tb_ram.sv \
		$(LIB_RAM_HARNESS) --top-module tb_ram -o simv
	$(LIB_RAM_SIM) +seed=1 $(call LIB_RANDOM,1)
	$(LIB_RAM_SIM) +seed=7 $(call LIB_RANDOM,7) | grep 'start state digest' > $(LIB_BUILD)/ram/seed7a.txt
	$(LIB_RAM_SIM) +seed=7 $(call LIB_RANDOM,7) | grep 'start state digest' > $(LIB_BUILD)/ram/seed7b.txt
	$(LIB_RAM_SIM) +seed=8 $(call LIB_RANDOM,8) | grep 'start state digest' > $(LIB_BUILD)/ram/seed8.txt
	cmp $(LIB_BUILD)/ram/seed7a.txt $(LIB_BUILD)/ram/seed7b.txt
	! cmp -s $(LIB_BUILD)/ram/seed7a.txt $(LIB_BUILD)/ram/seed8.txt

test-lib_ram_tiled:
	rm -rf $(LIB_BUILD)/ram_tiled
	$(SIM_VERILATE) $(LIB_VFLAGS) +define+HDC_RAM_TILED -Mdir $(LIB_BUILD)/ram_tiled $(LIB_RAM_RTL) \
		$(LIB_RAM_ARRAYS) dv/lib/tb_ram.sv $(LIB_RAM_HARNESS) --top-module tb_ram -o simv
	$(LIB_BUILD)/ram_tiled/simv +seed=1 +tiled $(call LIB_RANDOM,1)

# FIFO, SKID BUFFER, ARBITER, RESET SYNCHRONIZER
TESTS += lib_flow

LIB_FLOW_RTL := $(LIB_PKGS) rtl/lib/hdc_fifo.sv rtl/lib/hdc_skid.sv rtl/lib/hdc_rr_arb.sv \
	rtl/lib/hdc_rst_sync.sv dv/lib/tb_flow.sv

.PHONY: test-lib_flow
test-lib_flow:
	rm -rf $(LIB_BUILD)/flow
	$(SIM_VERILATE) $(LIB_VFLAGS) -Mdir $(LIB_BUILD)/flow $(LIB_FLOW_RTL) dv/lib/test_flow.cpp \
		--top-module tb_flow -o simv
	$(LIB_BUILD)/flow/simv +seed=1 $(call LIB_RANDOM,1)

# REGISTER BLOCK
TESTS += lib_regs lib_regs_small

LIB_REGS_RTL := $(LIB_PKGS) rtl/regs/hdc_regs.sv dv/lib/tb_regs.sv

.PHONY: test-lib_regs test-lib_regs_small
test-lib_regs:
	rm -rf $(LIB_BUILD)/regs
	$(SIM_VERILATE) $(LIB_VFLAGS) -CFLAGS -I$(CURDIR)/sw -Mdir $(LIB_BUILD)/regs $(LIB_REGS_RTL) \
		dv/lib/test_regs.cpp --top-module tb_regs -GBUILD=0 -o simv
	$(LIB_BUILD)/regs/simv +seed=1 $(call LIB_RANDOM,1)

test-lib_regs_small:
	rm -rf $(LIB_BUILD)/regs_small
	$(SIM_VERILATE) $(LIB_VFLAGS) -CFLAGS -I$(CURDIR)/sw -Mdir $(LIB_BUILD)/regs_small $(LIB_REGS_RTL) \
		dv/lib/test_regs.cpp --top-module tb_regs -GBUILD=1 -o simv
	$(LIB_BUILD)/regs_small/simv +seed=2 +small $(call LIB_RANDOM,2)
