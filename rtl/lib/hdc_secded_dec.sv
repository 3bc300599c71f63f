// Hsiao SECDED syndrome, single-bit correction and double-bit detection.

`include "hdc_assert.svh"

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

  localparam hdc_secded_pkg::matrix_t COLUMNS = hdc_secded_pkg::hsiao_columns(DATA_W);

  logic [CHECK_W-1:0] expected_check;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;

  // SYNDROME
  hdc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encode (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome_o = expected_check ^ check_i;

  // CORRECTION
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : gen_flip
    assign flip[bit_index] = (syndrome_o == COLUMNS[bit_index][CHECK_W-1:0]);
  end

  assign check_bit_error = $onehot(syndrome_o);
  assign data_o = data_i ^ flip;
  assign corrected_o = (|flip) || check_bit_error;
  assign uncorrectable_o = (|syndrome_o) && !corrected_o;

  // CHECKS
  `HDC_ASSERT_INIT(data_width_a, DATA_W >= 1 && DATA_W <= hdc_secded_pkg::MAX_DATA_W)

endmodule
