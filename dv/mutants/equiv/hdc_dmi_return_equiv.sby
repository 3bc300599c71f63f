[tasks]
small
large

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
small: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_dmi_return_equiv -G BUILD=1 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_line_pecc_enc_box.sv hdc_line_pecc_dec_box.sv hdc_ram_1r1w_free.sv hdc_fifo.sv hdc_rr_arb.sv hdc_dmi_return.sv hdc_dmi_return_mutant.sv hdc_dmi_return_equiv.sv
large: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_dmi_return_equiv -G BUILD=0 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_line_pecc_enc_box.sv hdc_line_pecc_dec_box.sv hdc_ram_1r1w_free.sv hdc_fifo.sv hdc_rr_arb.sv hdc_dmi_return.sv hdc_dmi_return_mutant.sv hdc_dmi_return_equiv.sv
hierarchy -top hdc_dmi_return_equiv
cutpoint -blackbox
setundef -undriven -anyseq
prep -top hdc_dmi_return_equiv
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/lib/hdc_secded_pkg.sv
rtl/lib/hdc_ram_pkg.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_rr_arb.sv
rtl/lib/hdc_assert.svh
rtl/link/hdc_dmi_return.sv
dv/mutants/equiv/hdc_line_pecc_dec_box.sv
dv/mutants/equiv/hdc_line_pecc_enc_box.sv
dv/mutants/equiv/hdc_ram_1r1w_free.sv
dv/mutants/equiv/hdc_dmi_return_equiv.sv
build/mutants_eq/hdc_dmi_return_mutant.sv
