[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --empty-blackboxes -D SYNTHESIS --top hdc_lockdrop_formal -I . hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_bank_pkg.sv hdc_ram_sp.sv hdc_ram_1r1w.sv hdc_fifo.sv hdc_rr_arb.sv hdc_formal_cuts.sv hdc_lockdrop_cuts.sv hdc_line_buf.sv hdc_plru.sv hdc_wait_order.sv hdc_wait_wake.sv hdc_wait_buf.sv hdc_tracker.sv hdc_tracker_slice.sv hdc_tag_pipe.sv hdc_bank_stage5_pass.sv hdc_bank_stage5.sv hdc_bank_rsp.sv hdc_bank_arb.sv hdc_bank_pass_buf.sv hdc_bank_pass_io.sv hdc_bank_data_path.sv hdc_bank_err.sv hdc_bank_front.sv hdc_bank_back.sv hdc_bank.sv hdc_lockdrop_formal.sv
hierarchy -top hdc_lockdrop_formal
cutpoint -blackbox
prep -top hdc_lockdrop_formal
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/lib/hdc_secded_pkg.sv
rtl/lib/hdc_ram_pkg.sv
rtl/bank/hdc_bank_pkg.sv
rtl/lib/hdc_assert.svh
rtl/lib/hdc_first_index.svh
rtl/lib/hdc_last_index.svh
rtl/lib/hdc_ram_sp.sv
rtl/lib/hdc_ram_1r1w.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_rr_arb.sv
dv/formal/hdc_formal_cuts.sv
dv/formal/hdc_lockdrop_cuts.sv
rtl/bank/hdc_line_buf.sv
rtl/bank/hdc_plru.sv
rtl/bank/hdc_wait_order.sv
rtl/bank/hdc_wait_wake.sv
hdc_wait_buf.sv build/formal/lockdrop-src/hdc_wait_buf.sv
rtl/bank/hdc_tracker.sv
rtl/bank/hdc_tracker_slice.sv
hdc_tag_pipe.sv build/formal/lockdrop-src/hdc_tag_pipe.sv
rtl/bank/hdc_bank_stage5_pass.sv
rtl/bank/hdc_bank_stage5.sv
rtl/bank/hdc_bank_rsp.sv
rtl/bank/hdc_bank_arb.sv
rtl/bank/hdc_bank_pass_buf.sv
rtl/bank/hdc_bank_pass_io.sv
rtl/bank/hdc_bank_data_path.sv
rtl/bank/hdc_bank_err.sv
rtl/bank/hdc_bank_front.sv
rtl/bank/hdc_bank_back.sv
rtl/bank/hdc_bank.sv
dv/formal/hdc_lockdrop_formal.sv
