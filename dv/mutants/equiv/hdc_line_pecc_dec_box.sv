// Line decoder as an empty box, since the proof reader cannot take its $onehot.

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
