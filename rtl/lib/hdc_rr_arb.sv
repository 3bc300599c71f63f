// Round-robin arbiter with a one-hot combinational grant, for a few requesters.

`include "hdc_assert.svh"

// The priority moves past the granted requester only in a cycle with
// advance_i, so a grant that is not taken keeps its place.
module hdc_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  logic [N-1:0] priority_q;  // requesters at or above the pointer
  logic [N-1:0] masked;
  logic [N-1:0] masked_first;
  logic [N-1:0] plain_first;

  // Prefix OR in log steps rather than a carry chain
  function automatic logic [N-1:0] fill_up(logic [N-1:0] vector);
    logic [N-1:0] filled;
    filled = vector;
    for (int unsigned step = 1; step < N; step = step * 2) filled = filled | (filled << step);
    return filled;
  endfunction

  // Lowest set bit
  function automatic logic [N-1:0] lowest_of(logic [N-1:0] vector);
    logic [N-1:0] below;
    below = fill_up(vector << 1);
    return vector & ~below;
  endfunction

  // GRANT
  assign masked = req_i & priority_q;
  assign masked_first = lowest_of(masked);
  assign plain_first = lowest_of(req_i);
  assign gnt_o = (|masked) ? masked_first : plain_first;

  // POINTER
  // The new mask holds every index above the grant, and all ones after the
  // last requester so that index 0 leads again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && (|gnt_o)) begin
      priority_q <= gnt_o[N-1] ? '1 : fill_up(gnt_o << 1);
    end
  end

  // CHECKS
  `HDC_ASSERT_INIT(size_a, N >= 1)
  `HDC_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `HDC_ASSERT(grant_requested_a, (gnt_o & ~req_i) == '0)
  `HDC_ASSERT(grant_given_a, (|req_i) |-> (|gnt_o))
  `HDC_ASSERT(advance_granted_a, advance_i |-> (|gnt_o))
  `HDC_ASSERT_KNOWN(request_known_a, req_i)

endmodule
