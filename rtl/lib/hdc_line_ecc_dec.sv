// Correction of a 512-bit line, one (72,64) Hsiao code per granule.

`include "hdc_assert.svh"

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

  for (genvar granule = 0; granule < GRANULES; granule++) begin : gen_granule
    hdc_secded_dec #(
        .DATA_W(GRANULE_BITS)
    ) u_decode (
        .data_i         (data_i[granule*GRANULE_BITS+:GRANULE_BITS]),
        .check_i        (check_i[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS]),
        .data_o         (data_o[granule*GRANULE_BITS+:GRANULE_BITS]),
        .syndrome_o     (syndrome_o[granule]),
        .corrected_o    (corrected_o[granule]),
        .uncorrectable_o(uncorrectable_o[granule])
    );
  end

  // CHECKS
  `HDC_ASSERT_INIT(granule_code_a, hdc_secded_pkg::check_bits(GRANULE_BITS) == GRANULE_CHECK_BITS)

endmodule
