[tasks]
large
small

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
large: read_slang --empty-blackboxes -D SYNTHESIS -G BUILD=0 --top hdc_wdata_path_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_ingress_pkg.sv hdc_rr_arb.sv hdc_fifo.sv hdc_ram_1r1w.sv hdc_ram_1r1w_cut.sv hdc_secded_enc.sv hdc_line_ecc_enc.sv hdc_xbar_queue.sv hdc_xbar.sv hdc_wlb.sv hdc_wdata_path_formal.sv
small: read_slang --empty-blackboxes -D SYNTHESIS -G BUILD=1 --top hdc_wdata_path_formal hdc_cfg_pkg.sv hdc_pkg.sv hdc_secded_pkg.sv hdc_ram_pkg.sv hdc_ingress_pkg.sv hdc_rr_arb.sv hdc_fifo.sv hdc_ram_1r1w.sv hdc_ram_1r1w_cut.sv hdc_secded_enc.sv hdc_line_ecc_enc.sv hdc_xbar_queue.sv hdc_xbar.sv hdc_wlb.sv hdc_wdata_path_formal.sv
hierarchy -top hdc_wdata_path_formal
cutpoint -blackbox
prep -top hdc_wdata_path_formal
async2sync
dffunmap

[files]
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/lib/hdc_secded_pkg.sv
rtl/lib/hdc_ram_pkg.sv
rtl/ingress/hdc_ingress_pkg.sv
rtl/lib/hdc_rr_arb.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_ram_1r1w.sv
rtl/lib/hdc_secded_enc.sv
rtl/lib/hdc_line_ecc_enc.sv
rtl/ingress/hdc_xbar_queue.sv
rtl/ingress/hdc_xbar.sv
rtl/ingress/hdc_wlb.sv
rtl/lib/hdc_assert.svh
dv/ingress/hdc_wdata_path_formal.sv

# The buffer rows and the decoders are cut, so the read data is free. Only the
# pull and write data handshakes matter here, and they never look at the data.
[file hdc_ram_1r1w_cut.sv]
module hdc_ram_1r1w_array #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);
endmodule

module hdc_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = hdc_secded_pkg::check_bits(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic [CHECK_W-1:0] syndrome_o,
    output logic               corrected_o,
    output logic               uncorrectable_o
);
endmodule

module hdc_line_ecc_dec
  import hdc_pkg::*;
(
    input  line_data_t                                         data_i,
    input  line_check_t                                        check_i,
    output line_data_t                                         data_o,
    output logic        [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_o,
    output logic        [GRANULES-1:0]                         corrected_o,
    output logic        [GRANULES-1:0]                         uncorrectable_o
);
endmodule
