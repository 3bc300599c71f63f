// One-entry input buffer of a bank pass port, whose ready comes from a register.

`include "hdc_assert.svh"

module hdc_bank_pass_buf #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // tag initialization done
    input logic close_i,   // keep the port closed from the next cycle

    // Engine side
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_i,

    // Arbiter side: the held entry, else the port
    output logic out_valid_o,
    output T     out_o,
    input  logic out_take_i,
    output logic full_o
);

  logic full_q;
  logic full_d;
  logic ready_q;
  T     entry_q;
  logic accept;

  assign accept = in_valid_i && ready_q;
  assign out_valid_o = full_q || accept;
  assign out_o = full_q ? entry_q : in_i;
  assign full_d = out_valid_o && !out_take_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q  <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      full_q  <= full_d;
      ready_q <= enable_i && !full_d && !close_i;
    end
  end

  // DATA
  // An empty buffer loads the port every cycle, so the arbiter's grant
  // reaches only the full flag and the ready, not the entry's enables.
  always_ff @(posedge clk_i) begin
    if (!full_q) begin
      entry_q <= in_i;
    end
  end

  assign in_ready_o = ready_q;
  assign full_o = full_q;

  // CHECKS
  `HDC_ASSERT_NEVER(overwrite_a, in_valid_i && in_ready_o && full_q)
  `HDC_ASSERT_NEVER(ready_before_enable_a, in_ready_o && !enable_i)
  `HDC_ASSERT_NEVER(take_empty_a, out_take_i && !out_valid_o)
  `HDC_ASSERT_STABLE(held_stable_a, out_valid_o, out_take_i, out_o)
  `HDC_ASSERT_KNOWN(ready_known_a, in_ready_o)
  `HDC_ASSERT_KNOWN(full_known_a, full_q)
  `HDC_COVER(held_c, full_q)
  `HDC_COVER(held_taken_c, full_q && out_take_i)
  `HDC_COVER(bypass_taken_c, accept && out_take_i)

endmodule
