[tasks]
prove
release

[options]
prove: mode prove
prove: depth 2
release: mode prove
release: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
release: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top hdc_tracker_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_bank_pkg.sv hdc_rr_arb.sv hdc_tracker.sv hdc_tracker_slice.sv hdc_tracker_formal.sv
release: read_slang -D SYNTHESIS -D HDC_RELEASE_BOUND -D HDC_RELEASE_ONLY --top hdc_tracker_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_bank_pkg.sv hdc_rr_arb.sv hdc_tracker.sv hdc_tracker_slice.sv hdc_tracker_formal.sv
prep -top hdc_tracker_formal
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/bank/hdc_bank_pkg.sv
rtl/lib/hdc_assert.svh
rtl/lib/hdc_first_index.svh
rtl/lib/hdc_rr_arb.sv
rtl/bank/hdc_tracker.sv
rtl/bank/hdc_tracker_slice.sv
dv/formal/hdc_tracker_formal.sv
