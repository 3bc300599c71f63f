// Tag storage and the data array left empty for the lock-drop proof, so that every row read is free.

// Any tag row and any data syndrome can then reach stage 5 and the data
// stages, which covers every line state and every data error.
module hdc_ram_sp_array #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);
endmodule

module hdc_data_array
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned SETS = 128,
    parameter int unsigned WAYS = 16,
    localparam int unsigned LINES = SETS * WAYS,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input  logic                                                 clk_i,
    input  logic                                                 req_i,
    input  logic                                                 we_i,
    input  logic          [                      LINE_IDX_W-1:0] line_i,
    input  line_data_t                                           wdata_i,
    input  granule_mask_t                                        wbad_i,
    output line_data_t                                           data_o,
    output granule_mask_t                                        corrected_o,
    output granule_mask_t                                        uncorrectable_o,
    output logic          [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_o
);
endmodule
