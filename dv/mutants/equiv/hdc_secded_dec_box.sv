// Granule decoder as an empty box, since the proof reader cannot take its $onehot.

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
endmodule
