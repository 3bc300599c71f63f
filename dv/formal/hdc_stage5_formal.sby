[tasks]
prove

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top hdc_stage5_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_bank_pkg.sv hdc_bank_stage5_pass.sv hdc_stage5_pass_sva.sv hdc_stage5_formal.sv
prep -top hdc_stage5_formal

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/bank/hdc_bank_pkg.sv
rtl/lib/hdc_assert.svh
rtl/bank/hdc_bank_stage5_pass.sv
dv/formal/hdc_stage5_pass_sva.sv
dv/formal/hdc_stage5_formal.sv
