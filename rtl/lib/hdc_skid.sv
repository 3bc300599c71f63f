// Skid buffer: registered ready and data, one item a cycle.

`include "hdc_assert.svh"

module hdc_skid #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic skid_valid_q;
  T out_data_q;
  T skid_data_q;
  logic push;
  logic load;

  assign in_ready_o = !skid_valid_q;
  assign push = in_valid_i && in_ready_o;
  assign load = out_ready_i || !out_valid_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (push && !load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // CHECKS
  `HDC_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `HDC_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `HDC_ASSERT_STABLE(in_stable_a, in_valid_i, in_ready_o, in_data_i)
  `HDC_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, out_data_o)
  `HDC_ASSERT_NEVER(skid_alone_a, skid_valid_q && !out_valid_q)
  `HDC_COVER(skid_used_c, skid_valid_q)

endmodule
