// Hsiao SECDED check bit generator.

`include "hdc_assert.svh"

module hdc_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = hdc_secded_pkg::check_bits(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  localparam hdc_secded_pkg::matrix_t COLUMNS = hdc_secded_pkg::hsiao_columns(DATA_W);
  localparam hdc_secded_pkg::row_masks_t ROWS = hdc_secded_pkg::row_masks(COLUMNS);

  // PARITY TREES
  for (genvar row = 0; row < CHECK_W; row++) begin : gen_row
    assign check_o[row] = ^(data_i & ROWS[row][DATA_W-1:0]);
  end

  // CHECKS
  `HDC_ASSERT_INIT(data_width_a, DATA_W >= 1 && DATA_W <= hdc_secded_pkg::MAX_DATA_W)

endmodule
