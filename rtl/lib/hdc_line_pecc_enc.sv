// Check bits of a 512-bit line with its poison bit as the 65th data bit of granule 0.

`include "hdc_assert.svh"

module hdc_line_pecc_enc
  import hdc_pkg::*;
(
    input  line_data_t  data_i,
    input  logic        poison_i,
    output line_check_t check_o
);

  localparam int unsigned FIRST_BITS = GRANULE_BITS + 1;  // granule 0 and the poison bit

  logic [FIRST_BITS-1:0] first_in;

  // GRANULE 0 WITH POISON
  assign first_in = {poison_i, data_i[GRANULE_BITS-1:0]};

  hdc_secded_enc #(
      .DATA_W(FIRST_BITS)
  ) u_encode_first (
      .data_i (first_in),
      .check_o(check_o[GRANULE_CHECK_BITS-1:0])
  );

  // GRANULES 1 TO 7
  for (genvar granule = 1; granule < GRANULES; granule++) begin : gen_granule
    hdc_secded_enc #(
        .DATA_W(GRANULE_BITS)
    ) u_encode (
        .data_i (data_i[granule*GRANULE_BITS+:GRANULE_BITS]),
        .check_o(check_o[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS])
    );
  end

  // CHECKS
  `HDC_ASSERT_INIT(granule_code_a, hdc_secded_pkg::check_bits(GRANULE_BITS) == GRANULE_CHECK_BITS)
  `HDC_ASSERT_INIT(first_code_a, hdc_secded_pkg::check_bits(FIRST_BITS) == GRANULE_CHECK_BITS)

endmodule
