// FIFOs, skid buffer, arbiter and reset synchronizer under test.

module tb_flow #(
    localparam int unsigned FIFOS = 5,
    localparam int unsigned ARB_N = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // fifos 0..3 have depths 1, 2, 3 and 4; entry 4 is the skid buffer
    input  logic [FIFOS-1:0]       in_valid_i,
    output logic [FIFOS-1:0]       in_ready_o,
    input  logic [FIFOS-1:0][15:0] in_data_i,
    output logic [FIFOS-1:0]       out_valid_o,
    input  logic [FIFOS-1:0]       out_ready_i,
    output logic [FIFOS-1:0][15:0] out_data_o,
    output logic [FIFOS-1:0][ 2:0] count_o,

    input  logic [ARB_N-1:0] req_i,
    output logic [ARB_N-1:0] gnt_o,
    input  logic             advance_i,

    input  logic sync_rst_ni,
    output logic sync_rst_no
);

  typedef logic [15:0] item_t;

  localparam int unsigned FIFO_DEPTH[4] = '{1, 2, 3, 4};

  for (genvar index = 0; index < 4; index++) begin : gen_fifo
    localparam int unsigned DEPTH = FIFO_DEPTH[index];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic [COUNT_W-1:0] count;

    hdc_fifo #(
        .T    (item_t),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i[index]),
        .in_ready_o (in_ready_o[index]),
        .in_data_i  (in_data_i[index]),
        .out_valid_o(out_valid_o[index]),
        .out_ready_i(out_ready_i[index]),
        .out_data_o (out_data_o[index]),
        .count_o    (count)
    );

    assign count_o[index] = 3'(count);
  end

  hdc_skid #(
      .T(item_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i[4]),
      .in_ready_o (in_ready_o[4]),
      .in_data_i  (in_data_i[4]),
      .out_valid_o(out_valid_o[4]),
      .out_ready_i(out_ready_i[4]),
      .out_data_o (out_data_o[4])
  );

  assign count_o[4] = '0;

  hdc_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt_o),
      .advance_i(advance_i)
  );

  hdc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_ni),
      .rst_no(sync_rst_no)
  );

endmodule
