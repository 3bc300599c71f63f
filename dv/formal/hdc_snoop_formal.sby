[tasks]
prove

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --empty-blackboxes -D SYNTHESIS --top hdc_snoop_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_snoop_pkg.sv hdc_rr_arb.sv hdc_fifo.sv hdc_ram_1r1w.sv hdc_formal_cuts.sv hdc_snoop_data.sv hdc_snoop.sv hdc_snoop_formal.sv
hierarchy -top hdc_snoop_formal
cutpoint -blackbox
prep -top hdc_snoop_formal
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/snoop/hdc_snoop_pkg.sv
rtl/lib/hdc_rr_arb.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_ram_1r1w.sv
rtl/lib/hdc_assert.svh
rtl/snoop/hdc_snoop_data.sv
rtl/snoop/hdc_snoop.sv
dv/formal/hdc_formal_cuts.sv
dv/formal/hdc_snoop_formal.sv
