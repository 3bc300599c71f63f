// Data-path modules left empty for the proofs, so that their outputs are free.

// The proofs look at control only. Stored lines, check bits and decoder flags
// reach no state that decides an answer, a release or a credit.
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

module hdc_line_pecc_enc
  import hdc_pkg::*;
(
    input  line_data_t  data_i,
    input  logic        poison_i,
    output line_check_t check_o
);
endmodule

module hdc_line_pecc_dec
  import hdc_pkg::*;
(
    input  line_data_t                                         data_i,
    input  logic                                               poison_i,
    input  line_check_t                                        check_i,
    output line_data_t                                         data_o,
    output logic                                               poison_o,
    output logic        [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_o,
    output logic        [GRANULES-1:0]                         corrected_o,
    output logic        [GRANULES-1:0]                         uncorrectable_o
);
endmodule
