// Bank data array: full-line reads and writes, syndrome, then correction.

`include "hdc_assert.svh"

module hdc_data_array
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned SETS = 128,
    parameter int unsigned WAYS = 16,
    localparam int unsigned LINES = SETS * WAYS,
    localparam int unsigned LINE_IDX_W = $clog2(LINES),
    localparam int unsigned ENTRY_W = LINE_BITS + LINE_CHECK_BITS
) (
    input logic clk_i,

    // Access from stage 5
    input logic                           req_i,
    input logic                           we_i,
    input logic          [LINE_IDX_W-1:0] line_i,
    input line_data_t                     wdata_i,
    input granule_mask_t                  wbad_i,   // granules written to decode as uncorrectable

    // Second data stage
    output line_data_t                                           data_o,
    output granule_mask_t                                        corrected_o,
    output granule_mask_t                                        uncorrectable_o,
    output logic          [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_o
);

  localparam hdc_secded_pkg::matrix_t COLUMNS = hdc_secded_pkg::GRANULE_COLUMNS;

  line_check_t wcheck;
  line_check_t wcheck_final;
  logic [ENTRY_W-1:0] wentry;
  logic [ENTRY_W-1:0] rdata;
  line_data_t read_data;
  line_check_t read_check;
  line_check_t expected_check;
  line_data_t data_q;
  logic [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_d;
  logic [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome_q;
  granule_mask_t corrected_d;
  granule_mask_t corrected_q;
  granule_mask_t uncorrectable_d;
  granule_mask_t uncorrectable_q;

  // WRITE ENCODE
  hdc_line_ecc_enc u_write_encode (
      .data_i (wdata_i),
      .check_o(wcheck)
  );

  always_comb begin
    wcheck_final = wcheck;
    for (int granule = 0; granule < GRANULES; granule++) begin
      if (wbad_i[granule]) begin
        wcheck_final[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] =
            wcheck[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] ^
            hdc_secded_pkg::GRANULE_POISON_SYNDROME;
      end
    end
  end

  // Each granule sits with its check bits above it
  always_comb begin
    for (int granule = 0; granule < GRANULES; granule++) begin
      wentry[granule*(GRANULE_BITS+GRANULE_CHECK_BITS)+:GRANULE_BITS+GRANULE_CHECK_BITS] = {
        wcheck_final[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS],
        wdata_i[granule*GRANULE_BITS+:GRANULE_BITS]
      };
      read_data[granule*GRANULE_BITS+:GRANULE_BITS] =
          rdata[granule*(GRANULE_BITS+GRANULE_CHECK_BITS)+:GRANULE_BITS];
      read_check[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] =
          rdata[granule*(GRANULE_BITS+GRANULE_CHECK_BITS)+GRANULE_BITS+:GRANULE_CHECK_BITS];
    end
  end

  // RAM
  hdc_ram_sp #(
      .DEPTH(LINES),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (line_i),
      .wdata_i(wentry),
      .rdata_o(rdata)
  );

  // SYNDROME STAGE
  hdc_line_ecc_enc u_read_encode (
      .data_i (read_data),
      .check_o(expected_check)
  );

  // The error flags are decoded here and registered, because the
  // uncorrectable flag decides a replay into the wait buffer in the next stage.
  always_comb begin
    for (int granule = 0; granule < GRANULES; granule++) begin
      logic column;
      syndrome_d[granule] = expected_check[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] ^
          read_check[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS];
      column = 1'b0;
      for (int bit_index = 0; bit_index < GRANULE_BITS; bit_index++) begin
        if (syndrome_d[granule] == COLUMNS[bit_index][GRANULE_CHECK_BITS-1:0]) begin
          column = 1'b1;
        end
      end
      corrected_d[granule] = column || $onehot(syndrome_d[granule]);
      uncorrectable_d[granule] = (|syndrome_d[granule]) && !corrected_d[granule];
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= read_data;
    syndrome_q <= syndrome_d;
    corrected_q <= corrected_d;
    uncorrectable_q <= uncorrectable_d;
  end

  // CORRECTION STAGE
  always_comb begin
    data_o = data_q;
    for (int granule = 0; granule < GRANULES; granule++) begin
      for (int bit_index = 0; bit_index < GRANULE_BITS; bit_index++) begin
        if (syndrome_q[granule] == COLUMNS[bit_index][GRANULE_CHECK_BITS-1:0]) begin
          data_o[granule*GRANULE_BITS+bit_index] = !data_q[granule*GRANULE_BITS+bit_index];
        end
      end
    end
  end

  assign corrected_o = corrected_q;
  assign uncorrectable_o = uncorrectable_q;

  assign syndrome_o = syndrome_q;

  // CHECKS
  `HDC_ASSERT_INIT(granule_code_a, hdc_secded_pkg::check_bits(GRANULE_BITS) == GRANULE_CHECK_BITS)
  `HDC_ASSERT_INIT(shape_a, LINES == (1 << LINE_IDX_W))

endmodule
