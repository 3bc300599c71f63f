// Two-level round-robin arbiter for many requesters, in groups of a few.

`include "hdc_assert.svh"

// A round-robin among the groups with requests picks the group, and each group's own
// round-robin picks within it, in parallel. Every requester is served within one turn of its
// group, but the order differs from a one-level round-robin over all requesters.
module hdc_rr_arb_tree #(
    parameter  int unsigned N      = 64,
    parameter  int unsigned GROUP  = 8,
    localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP,
    localparam int unsigned PADDED = GROUPS * GROUP
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  logic [PADDED-1:0] req_padded;
  logic [PADDED-1:0] gnt_padded;
  logic [GROUPS-1:0] group_req;
  logic [GROUPS-1:0] group_gnt;

  assign req_padded = PADDED'(req_i);

  // GROUP PICK
  for (genvar group = 0; group < GROUPS; group++) begin : gen_group_req
    assign group_req[group] = |req_padded[group*GROUP+:GROUP];
  end

  hdc_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (group_req),
      .gnt_o    (group_gnt),
      .advance_i(advance_i)
  );

  // MEMBER PICKS
  for (genvar group = 0; group < GROUPS; group++) begin : gen_member
    logic [GROUP-1:0] member_gnt;

    hdc_rr_arb #(
        .N(GROUP)
    ) u_member_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_padded[group*GROUP+:GROUP]),
        .gnt_o    (member_gnt),
        .advance_i(advance_i && group_gnt[group])
    );

    assign gnt_padded[group*GROUP+:GROUP] = member_gnt & {GROUP{group_gnt[group]}};
  end

  assign gnt_o = gnt_padded[N-1:0];

  // The padding requesters never ask
  logic unused_padding;
  assign unused_padding = ^gnt_padded;

  // CHECKS
  `HDC_ASSERT_INIT(size_a, N >= 2 && GROUP >= 2)
  `HDC_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `HDC_ASSERT(grant_requested_a, (gnt_o & ~req_i) == '0)
  `HDC_ASSERT(grant_given_a, (|req_i) |-> (|gnt_o))
  `HDC_ASSERT(advance_granted_a, advance_i |-> (|gnt_o))

endmodule
