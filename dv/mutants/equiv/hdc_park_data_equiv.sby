[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . --top hdc_park_data_equiv hdc_cfg_pkg.sv hdc_pkg.sv hdc_bank_pkg.sv hdc_bank_data_path.sv hdc_bank_data_path_mutant.sv hdc_wait_order.sv hdc_wait_wake.sv hdc_wait_buf.sv hdc_park_data_chain.sv hdc_park_data_equiv.sv
prep -top hdc_park_data_equiv
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/bank/hdc_bank_pkg.sv
rtl/bank/hdc_bank_data_path.sv
rtl/bank/hdc_wait_order.sv
rtl/bank/hdc_wait_wake.sv
build/mutants_eq/hdc_wait_buf.sv
rtl/lib/hdc_assert.svh
rtl/lib/hdc_first_index.svh
rtl/lib/hdc_last_index.svh
dv/mutants/equiv/hdc_park_data_chain.sv
dv/mutants/equiv/hdc_park_data_equiv.sv
build/mutants_eq/hdc_bank_data_path_mutant.sv
