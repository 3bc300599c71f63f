[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hdc_ingress_b_equiv hdc_cfg_pkg.sv hdc_pkg.sv hdc_ingress_pkg.sv hdc_order_list.sv hdc_ingress_arb.sv hdc_ingress_b.sv hdc_ingress_b_mutant.sv hdc_ingress_b_equiv.sv
prep -top hdc_ingress_b_equiv
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/ingress/hdc_ingress_pkg.sv
rtl/ingress/hdc_order_list.sv
rtl/ingress/hdc_ingress_arb.sv
rtl/ingress/hdc_ingress_b.sv
rtl/lib/hdc_assert.svh
build/mutants_eq/hdc_ingress_b_mutant.sv
dv/ingress/hdc_ingress_b_equiv.sv
