[tasks]
small
large

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
small: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_hostmem_ask_equiv -G BUILD=1 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_secded_enc.sv hdc_secded_dec_box.sv hdc_line_ecc_enc.sv hdc_line_ecc_dec.sv hdc_ram_1r1w_box.sv hdc_fifo.sv hdc_rr_arb.sv hdc_rr_arb_tree.sv hdc_hostmem_pkg.sv hdc_hostmem_buf.sv hdc_hostmem_alloc.sv hdc_hostmem_issue.sv hdc_hostmem_order.sv hdc_hostmem_trk.sv hdc_hostmem.sv hdc_hostmem_mutant.sv hdc_hostmem_ask_equiv.sv
large: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_hostmem_ask_equiv -G BUILD=0 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_secded_enc.sv hdc_secded_dec_box.sv hdc_line_ecc_enc.sv hdc_line_ecc_dec.sv hdc_ram_1r1w_box.sv hdc_fifo.sv hdc_rr_arb.sv hdc_rr_arb_tree.sv hdc_hostmem_pkg.sv hdc_hostmem_buf.sv hdc_hostmem_alloc.sv hdc_hostmem_issue.sv hdc_hostmem_order.sv hdc_hostmem_trk.sv hdc_hostmem.sv hdc_hostmem_mutant.sv hdc_hostmem_ask_equiv.sv
hierarchy -top hdc_hostmem_ask_equiv
cutpoint -blackbox
setundef -undriven -anyseq
prep -top hdc_hostmem_ask_equiv
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/lib/hdc_secded_pkg.sv
rtl/lib/hdc_ram_pkg.sv
rtl/lib/hdc_secded_enc.sv
rtl/lib/hdc_line_ecc_enc.sv
rtl/lib/hdc_line_ecc_dec.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_rr_arb.sv
rtl/lib/hdc_rr_arb_tree.sv
rtl/lib/hdc_assert.svh
rtl/lib/hdc_first_index.svh
rtl/hostmem/hdc_hostmem_pkg.sv
rtl/hostmem/hdc_hostmem_buf.sv
rtl/hostmem/hdc_hostmem_alloc.sv
rtl/hostmem/hdc_hostmem_issue.sv
rtl/hostmem/hdc_hostmem_order.sv
rtl/hostmem/hdc_hostmem_trk.sv
rtl/hostmem/hdc_hostmem.sv
dv/mutants/equiv/hdc_secded_dec_box.sv
dv/mutants/equiv/hdc_ram_1r1w_box.sv
dv/mutants/equiv/hdc_hostmem_ask_equiv.sv
build/mutants_eq/hdc_hostmem_mutant.sv
