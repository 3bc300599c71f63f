# Proofs of stage 5, the trackers, the snoop engine and one bank at four trackers and two sets.

SBY ?= sby
FORMAL_BUILD := $(BUILD_DIR)/formal
# Unit and task of each run
FORMAL_RUNS := stage5-prove tracker-prove snoop-prove tracker-release lockdrop-prove
FORMAL_KNOWN := dv/formal/known_failures.txt
# Reach checks and the bounded run of the bank proof, run by hand and left out of make formal
FORMAL_COVERS := lockdrop-cover lockdrop-bmc

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_RUNS))
	python3 dv/formal/formal_report.py --known $(FORMAL_KNOWN) $(addprefix $(FORMAL_BUILD)/,$(FORMAL_RUNS))

# A run that fails still leaves its status for the report, which decides.
# The prover's ABC stalls under a long TMPDIR, so it gets a short one.
.PHONY: $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_COVERS))
$(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_COVERS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	rm -rf $(FORMAL_BUILD)/$*
	-TMPDIR=/tmp timeout 900 $(SBY) -f dv/formal/hdc_$(word 1,$(subst -, ,$*))_formal.sby \
		-d $(FORMAL_BUILD)/$* $(word 2,$(subst -, ,$*)) > $(FORMAL_BUILD)/$*.txt 2>&1
	@tail -n 1 $(FORMAL_BUILD)/$*.txt

# The prover's reader has no $onehot, so the bank proof reads the tag pipeline
# and the wait buffer from copies that count ones instead.
LOCKDROP_SRC := $(FORMAL_BUILD)/lockdrop-src
LOCKDROP_COPIES := $(addprefix $(LOCKDROP_SRC)/,hdc_tag_pipe.sv hdc_wait_buf.sv)

formal-lockdrop-prove formal-lockdrop-bmc formal-lockdrop-cover: $(LOCKDROP_COPIES)

$(LOCKDROP_COPIES): $(LOCKDROP_SRC)/%.sv: rtl/bank/%.sv
	@mkdir -p $(@D)
	sed -E 's/\$$onehot\(([^()]+)\)/($$countones(\1) == 1)/g' $< > $@
	! grep -n '\$$onehot(' $@

# The replay check reads the same bank as the lock-drop proof, through the same
# copies. Its runs are added here, so they get their own rule. The whole-bank
# induction does not close, so make formal runs the bounded check and the
# wait-buffer proof, and the whole-bank induction is run by hand.
REPLAY_RUNS := replay-bmc replay-wait replay-reach
REPLAY_COVERS := replay-cover replay-prove
FORMAL_RUNS += $(REPLAY_RUNS)
FORMAL_COVERS += $(REPLAY_COVERS)

formal: $(addprefix formal-,$(REPLAY_RUNS))

.PHONY: $(addprefix formal-,$(REPLAY_RUNS) $(REPLAY_COVERS))
$(addprefix formal-,$(REPLAY_RUNS) $(REPLAY_COVERS)): formal-%: $(LOCKDROP_COPIES)
	@mkdir -p $(FORMAL_BUILD)
	rm -rf $(FORMAL_BUILD)/$*
	-TMPDIR=/tmp timeout $(if $(filter %-cover,$*),2000,900) $(SBY) -f dv/formal/hdc_replay_formal.sby \
		-d $(FORMAL_BUILD)/$* $(word 2,$(subst -, ,$*)) > $(FORMAL_BUILD)/$*.txt 2>&1
	@tail -n 1 $(FORMAL_BUILD)/$*.txt
