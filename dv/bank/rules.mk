# Bank unit tests: the bank alone under a C++ testbench with a reference model.
BANK_TB_TIMEOUT ?= 300

BANK_TB_DIR := $(BUILD_DIR)/bank_tb
BANK_TB_LIB_PKGS := rtl/lib/hdc_secded_pkg.sv $(filter-out rtl/lib/hdc_secded_pkg.sv,$(sort $(wildcard rtl/lib/*_pkg.sv)))
BANK_TB_LIB := $(filter-out %_pkg.sv,$(sort $(wildcard rtl/lib/*.sv)))
BANK_TB_RTL := rtl/pkg/hdc_cfg_pkg.sv rtl/pkg/hdc_pkg.sv $(BANK_TB_LIB_PKGS) $(BANK_TB_LIB)
BANK_TB_CPP := dv/bank/bank_tests.cpp dv/bank/bank_ecc.cpp dv/bank/bank_pass_tests.cpp dv/bank/bank_fill_tests.cpp \
	dv/bank/bank_review_tests.cpp \
	dv/bank/bank_env.cpp \
	dv/bank/bank_engines.cpp dv/bank/bank_model.cpp \
	dv/common/hdc_check.cpp dv/common/hdc_ram_hook.cpp
BANK_TB_CPP += dv/bank/bank_park_tests.cpp dv/bank/bank_timing_tests.cpp dv/bank/bank_model_tests.cpp dv/bank/bank_hold_tests.cpp
BANK_TB_CPP += dv/bank/bank_review2_tests.cpp
BANK_TB_CPP += dv/bank/bank_free_tests.cpp
BANK_TB_CPP += dv/bank/bank_wait_key_tests.cpp
BANK_TB_CPP += dv/bank/bank_lb_wait_tests.cpp
BANK_TB_CPP += dv/bank/bank_order_tests.cpp
BANK_TB_CPP += dv/bank/bank_snoop_wake_tests.cpp
BANK_TB_CPP += dv/bank/bank_pass_buf_tests.cpp
# Protocol assertions bound into the bank, its tracker slice and trackers
BANK_TB_SVA := -f dv/formal/sva_bank.f
BANK_TB_DEPS := $(BANK_TB_RTL) $(wildcard rtl/lib/*.svh) rtl/bank/bank.f $(wildcard rtl/bank/*.sv) \
	dv/bank/hdc_bank_tb.sv $(BANK_TB_CPP) $(wildcard dv/bank/*.h dv/common/*.h) $(shell cat dv/formal/sva_bank.f)
BANK_TB_VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Irtl/lib \
	-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/bank" --top-module hdc_bank_tb -o simv

# Build parameter and bank index of each testbench build
BANK_TB_PARAMS_large := -GBUILD=0 -GBANK=5
BANK_TB_PARAMS_small := -GBUILD=1 -GBANK=1

BANK_TB_SOURCES = $(BANK_TB_VFLAGS) $(BANK_TB_PARAMS_$*) $(BANK_TB_RTL) -f rtl/bank/bank.f $(BANK_TB_SVA) dv/bank/hdc_bank_tb.sv \
	$(BANK_TB_CPP)

# The simulator's build checks itself by running the bench for a limited time, and on
# a loaded machine it can stop the build. Verilator then builds the same sources.
$(BANK_TB_DIR)/large/simv $(BANK_TB_DIR)/small/simv: $(BANK_TB_DIR)/%/simv: $(BANK_TB_DEPS)
	rm -rf $(BANK_TB_DIR)/$*
	mkdir -p $(BANK_TB_DIR)/$*
	$(SIM_VERILATE) $(BANK_TB_SOURCES) -Mdir $(BANK_TB_DIR)/$* > $(BANK_TB_DIR)/$*/build.log 2>&1 \
		|| { echo "simulator build stopped, building with Verilator ($(BANK_TB_DIR)/$*/build.log)"; \
		rm -rf $(BANK_TB_DIR)/$*/obj && $(VERILATOR) $(BANK_TB_SOURCES) -Mdir $(BANK_TB_DIR)/$*/obj \
		> $(BANK_TB_DIR)/$*/build-verilator.log 2>&1 && cp $(BANK_TB_DIR)/$*/obj/simv $@; } \
		|| (tail -n 40 $(BANK_TB_DIR)/$*/build-verilator.log; exit 1)

# Tests run in parallel share one build per size, so the build is taken under a lock.
# bank_test name, size, seed
define bank_test
TESTS += bank-$(1)-$(2)$(if $(4),-$(4))
.PHONY: test-bank-$(1)-$(2)$(if $(4),-$(4))
test-bank-$(1)-$(2)$(if $(4),-$(4)):
	@mkdir -p $(BANK_TB_DIR)
	flock $(BANK_TB_DIR)/$(2).lock $(MAKE) --no-print-directory $(BANK_TB_DIR)/$(2)/simv
	timeout $(BANK_TB_TIMEOUT) $(BANK_TB_DIR)/$(2)/simv +test=$(1) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3)
endef

BANK_DIRECTED := miss-hit write evict noalloc two-writes stride install-race merge poison \
	data-ecc ecc-granule ecc-full-wait ecc-order tag-ecc reset selftest \
	snoop-states write-snoop-same-line snoop-after-go snoop-no-go snoop-victim snoop-contain \
	snoop-poison snoop-ecc snoop-dropped-lock self-snoop self-snoop-wait self-snoop-busy self-snoop-stream \
	maint-line maint-way maint-own scrub fill-depth fill-reserve
BANK_DIRECTED += self-snoop-parked fixup-full replay-younger-write snoop-parked-lock-drop
# Wait-buffer hazards: a park with a younger operation of the line behind it, a release beside an insert, a full buffer
BANK_DIRECTED += park-next-cycle park-release-insert park-full
# Park register hazards: line order behind a delayed insert, releases beside inserts, a full buffer with replays
BANK_DIRECTED += park-order park-release park-full-replays
# A passed self-snoop that leaves while requests of its line park behind it
BANK_DIRECTED += park-leave park-leave-same-cycle
# Two self-snoops of the line, with port requests of it in their cycle and after
BANK_DIRECTED += park-leave-two park-leave-two-write
# Readers replaying from the data stages with a write and a read of their line close behind
BANK_DIRECTED += park-replay-younger
# Tracker takes of the line buffer offered a cycle ahead, beside stage-5 takes and releases
BANK_DIRECTED += line-buffer-offer
# The reference model's order of a self-snoop write among parked requests, without the design
BANK_DIRECTED += model-order
# A poisoned host fill replayed from the request it was sent for, without the design
BANK_DIRECTED += model-fill-poison
BANK_DIRECTED += hold-set-full hold-notice-full hold-dirty-full
# Second review of the bank's timing changes: younger operations of a line with an uncorrectable granule,
# wait-buffer reuse when full, the last free line buffer
BANK_DIRECTED += review2-error-younger review2-wait-reuse review2-line-buffer-last
# A stage-5 free registered by the wait buffer, with lookups, parks and inserts in the cycle after
BANK_DIRECTED += park-free-next
# Waits keyed to a tracker that lets the line go before the park, or while the entry is awake and not yet offered
BANK_DIRECTED += wait-key-lookup wait-key-offer
# The model's self-snoop write order point once a write ahead of or behind it completes
BANK_DIRECTED += model-point
# A self-snoop passing a port request that waits for a line buffer while all eight are held
BANK_DIRECTED += lb-wait-self-snoop
# Reads of a missing host line behind a RdCurr or a RdShared of the line
BANK_DIRECTED += order-curr-alloc
# A woken snoop whose set the ports keep busy
BANK_DIRECTED += snoop-wake-busy-set
# Snoops, self-snoops and maintenance passes held in their input buffers: stage 1 held for a tag write, a set
# draining for a snoop sent back, a class that went first; back-to-back passes, and a reset with a buffer full
BANK_DIRECTED += pass-buf-snoop pass-buf-self-snoop pass-buf-maint pass-buf-back-to-back pass-buf-reset

$(foreach size,large small,$(foreach name,$(BANK_DIRECTED),$(eval $(call bank_test,$(name),$(size),1))))
$(foreach size,large small,$(foreach seed,1 2 3,$(eval $(call bank_test,random,$(size),$(seed),s$(seed)))))
$(foreach size,large small,$(foreach seed,1 2 4 7,$(eval $(call bank_test,random-mix,$(size),$(seed),s$(seed)))))
