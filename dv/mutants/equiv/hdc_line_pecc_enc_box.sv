// Line encoder as an empty box, so a proof that does not need its XOR trees leaves them out.

module hdc_line_pecc_enc
  import hdc_pkg::*;
(
    input  line_data_t  data_i,
    input  logic        poison_i,
    output line_check_t check_o
);
endmodule
