// Check bits of a 512-bit line, one (72,64) Hsiao code per granule.

`include "hdc_assert.svh"

module hdc_line_ecc_enc
  import hdc_pkg::*;
(
    input  line_data_t  data_i,
    output line_check_t check_o
);

  for (genvar granule = 0; granule < GRANULES; granule++) begin : gen_granule
    hdc_secded_enc #(
        .DATA_W(GRANULE_BITS)
    ) u_encode (
        .data_i (data_i[granule*GRANULE_BITS+:GRANULE_BITS]),
        .check_o(check_o[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS])
    );
  end

  // CHECKS
  `HDC_ASSERT_INIT(granule_code_a, hdc_secded_pkg::check_bits(GRANULE_BITS) == GRANULE_CHECK_BITS)

endmodule
