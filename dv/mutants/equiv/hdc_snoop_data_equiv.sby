[tasks]
large
small

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
large: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_snoop_data_equiv -G BANKS=8 -G SLOTS=32 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_line_pecc_enc_box.sv hdc_line_pecc_dec_box.sv hdc_ram_1r1w_box.sv hdc_fifo.sv hdc_rr_arb.sv hdc_snoop_pkg.sv hdc_snoop_data.sv hdc_snoop_data_mutant.sv hdc_snoop_data_equiv.sv
small: read_slang --empty-blackboxes -D SYNTHESIS -I . --top hdc_snoop_data_equiv -G BANKS=2 -G SLOTS=16 hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_line_pecc_enc_box.sv hdc_line_pecc_dec_box.sv hdc_ram_1r1w_box.sv hdc_fifo.sv hdc_rr_arb.sv hdc_snoop_pkg.sv hdc_snoop_data.sv hdc_snoop_data_mutant.sv hdc_snoop_data_equiv.sv
hierarchy -top hdc_snoop_data_equiv
cutpoint -blackbox
prep -top hdc_snoop_data_equiv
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
rtl/snoop/hdc_snoop_pkg.sv
rtl/snoop/hdc_snoop_data.sv
dv/mutants/equiv/hdc_line_pecc_dec_box.sv
dv/mutants/equiv/hdc_line_pecc_enc_box.sv
dv/mutants/equiv/hdc_ram_1r1w_box.sv
dv/mutants/equiv/hdc_snoop_data_equiv.sv
build/mutants_eq/hdc_snoop_data_mutant.sv
