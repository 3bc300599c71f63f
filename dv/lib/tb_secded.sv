// SECDED codes under test, one encoder and decoder per width in use.

module tb_secded
  import hdc_pkg::*;
(
    input  logic [35:0] data36_i,
    input  logic [ 6:0] check36_i,
    output logic [ 6:0] enc36_o,
    output logic [35:0] dec36_data_o,
    output logic [ 6:0] dec36_syndrome_o,
    output logic        dec36_corrected_o,
    output logic        dec36_uncorrectable_o,

    input  logic [37:0] data38_i,
    input  logic [ 6:0] check38_i,
    output logic [ 6:0] enc38_o,
    output logic [37:0] dec38_data_o,
    output logic [ 6:0] dec38_syndrome_o,
    output logic        dec38_corrected_o,
    output logic        dec38_uncorrectable_o,

    input  logic [63:0] data64_i,
    input  logic [ 7:0] check64_i,
    output logic [ 7:0] enc64_o,
    output logic [ 7:0] poison64_o,
    output logic [63:0] dec64_data_o,
    output logic [ 7:0] dec64_syndrome_o,
    output logic        dec64_corrected_o,
    output logic        dec64_uncorrectable_o,

    input  line_data_t                                         line_data_i,
    input  line_check_t                                        line_check_i,
    output line_check_t                                        line_enc_o,
    output line_data_t                                         line_dec_data_o,
    output logic        [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] line_syndrome_o,
    output logic        [GRANULES-1:0]                         line_corrected_o,
    output logic        [GRANULES-1:0]                         line_uncorrectable_o,

    input  line_data_t                                         pline_data_i,
    input  logic                                               pline_poison_i,
    input  line_check_t                                        pline_check_i,
    output line_check_t                                        pline_enc_o,
    output line_data_t                                         pline_dec_data_o,
    output logic                                               pline_dec_poison_o,
    output logic        [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] pline_syndrome_o,
    output logic        [GRANULES-1:0]                         pline_corrected_o,
    output logic        [GRANULES-1:0]                         pline_uncorrectable_o
);

  // TAG WORD, LARGE BUILD
  hdc_secded_enc #(
      .DATA_W(36)
  ) u_enc36 (
      .data_i (data36_i),
      .check_o(enc36_o)
  );

  hdc_secded_dec #(
      .DATA_W(36)
  ) u_dec36 (
      .data_i         (data36_i),
      .check_i        (check36_i),
      .data_o         (dec36_data_o),
      .syndrome_o     (dec36_syndrome_o),
      .corrected_o    (dec36_corrected_o),
      .uncorrectable_o(dec36_uncorrectable_o)
  );

  // TAG WORD, SMALL BUILD
  hdc_secded_enc #(
      .DATA_W(38)
  ) u_enc38 (
      .data_i (data38_i),
      .check_o(enc38_o)
  );

  hdc_secded_dec #(
      .DATA_W(38)
  ) u_dec38 (
      .data_i         (data38_i),
      .check_i        (check38_i),
      .data_o         (dec38_data_o),
      .syndrome_o     (dec38_syndrome_o),
      .corrected_o    (dec38_corrected_o),
      .uncorrectable_o(dec38_uncorrectable_o)
  );

  // DATA GRANULE
  hdc_secded_enc #(
      .DATA_W(64)
  ) u_enc64 (
      .data_i (data64_i),
      .check_o(enc64_o)
  );

  hdc_secded_dec #(
      .DATA_W(64)
  ) u_dec64 (
      .data_i         (data64_i),
      .check_i        (check64_i),
      .data_o         (dec64_data_o),
      .syndrome_o     (dec64_syndrome_o),
      .corrected_o    (dec64_corrected_o),
      .uncorrectable_o(dec64_uncorrectable_o)
  );

  assign poison64_o = hdc_secded_pkg::granule_poison_check(data64_i);

  // LINE
  hdc_line_ecc_enc u_line_enc (
      .data_i (line_data_i),
      .check_o(line_enc_o)
  );

  hdc_line_ecc_dec u_line_dec (
      .data_i         (line_data_i),
      .check_i        (line_check_i),
      .data_o         (line_dec_data_o),
      .syndrome_o     (line_syndrome_o),
      .corrected_o    (line_corrected_o),
      .uncorrectable_o(line_uncorrectable_o)
  );

  // LINE WITH POISON
  hdc_line_pecc_enc u_pline_enc (
      .data_i  (pline_data_i),
      .poison_i(pline_poison_i),
      .check_o (pline_enc_o)
  );

  hdc_line_pecc_dec u_pline_dec (
      .data_i         (pline_data_i),
      .poison_i       (pline_poison_i),
      .check_i        (pline_check_i),
      .data_o         (pline_dec_data_o),
      .poison_o       (pline_dec_poison_o),
      .syndrome_o     (pline_syndrome_o),
      .corrected_o    (pline_corrected_o),
      .uncorrectable_o(pline_uncorrectable_o)
  );

endmodule
