# Equivalence of a routed unit of the small build against its RTL, with eqcheck.

EQUIV_DRIVER := tools/equiv.py
EQUIV_CLOCK := clk_i
EQUIV_WALL_S ?= 3600
EQUIV_MEM_GB ?= 16
EQUIV_THREADS ?= 2

# EQUIV_RUN takes UNIT, the layout's name, from the rule that calls it, and
# PNR_MODULE, its module, where the two differ. The layout's synthesis
# (SYNTH_LAYOUT=1) leaves its file list and stages in synth/, and the layout
# flow its routed netlist in results/.
EQUIV_UNIT_DIR = $(BUILD_DIR)/pnr/small/$(UNIT)
EQUIV_MODULE = $(or $(PNR_MODULE),$(UNIT))
EQUIV_RUN = python3 $(EQUIV_DRIVER) \
	--unit $(EQUIV_MODULE) \
	--dir $(EQUIV_UNIT_DIR)/equiv \
	--synth-dir $(EQUIV_UNIT_DIR)/synth \
	--netlist $(EQUIV_UNIT_DIR)/results/asap7/$(UNIT)/base/6_final.v \
	--cell-libs $(SLOW_LIB_FILES) \
	--macro-libs $(ADDITIONAL_LIBS) \
	--clock $(EQUIV_CLOCK) \
	--ref-tool $(SYNTH) \
	--checker $(EQUIV) \
	--wall $(EQUIV_WALL_S) \
	--mem-gb $(EQUIV_MEM_GB) \
	--threads $(EQUIV_THREADS) \
	--target "make equiv-unit UNIT=$(UNIT)"
