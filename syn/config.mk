# ASAP7 at the slow corner, with the platform's SRAM macros
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SLOW_LIB_FILES := \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

MACRO_NAMES := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
	fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ADDITIONAL_LIBS := $(foreach macro,$(MACRO_NAMES),$(LIB_DIR)/$(macro).lib)

TECH_LEF := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF := $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
ADDITIONAL_LEFS := $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
SET_RC_TCL := $(PLATFORM_DIR)/setRC.tcl

DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SDC_FILE := syn/hdc_top.sdc

# Top-level units, each kept as a module so that its area and paths are told apart
SYNTH_KEEP_MODULES := hdc_rst_sync hdc_regs hdc_ingress hdc_xbar hdc_bank hdc_link \
	hdc_victim_buf hdc_bias hdc_dmi hdc_hostmem hdc_snoop hdc_maint hdc_err_log

# Parameters of a unit synthesized alone, by build. A unit without a CFG
# parameter takes its own with UNIT_PARAMS_<build>=NAME=VALUE on the command line.
UNIT_PARAMS_large ?= CFG=hdc_cfg_pkg::CFG_LARGE
UNIT_PARAMS_small ?= CFG=hdc_cfg_pkg::CFG_SMALL
