// Correction of a 512-bit line and its poison bit, which is the 65th data bit of granule 0.

`include "hdc_assert.svh"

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

  localparam int unsigned FIRST_BITS = GRANULE_BITS + 1;  // granule 0 and the poison bit

  logic [FIRST_BITS-1:0] first_in;
  logic [FIRST_BITS-1:0] first_out;

  // GRANULE 0 WITH POISON
  assign first_in = {poison_i, data_i[GRANULE_BITS-1:0]};

  hdc_secded_dec #(
      .DATA_W(FIRST_BITS)
  ) u_decode_first (
      .data_i         (first_in),
      .check_i        (check_i[GRANULE_CHECK_BITS-1:0]),
      .data_o         (first_out),
      .syndrome_o     (syndrome_o[0]),
      .corrected_o    (corrected_o[0]),
      .uncorrectable_o(uncorrectable_o[0])
  );

  assign data_o[GRANULE_BITS-1:0] = first_out[GRANULE_BITS-1:0];
  assign poison_o = first_out[GRANULE_BITS];

  // GRANULES 1 TO 7
  for (genvar granule = 1; granule < GRANULES; granule++) begin : gen_granule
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
  `HDC_ASSERT_INIT(first_code_a, hdc_secded_pkg::check_bits(FIRST_BITS) == GRANULE_CHECK_BITS)

endmodule
