// Round-robin arbiter for the wide request sets of the port ingress.

`include "hdc_assert.svh"

// Grants the same requester as the library round-robin arbiter: the first one
// at or above the pointer, else the first one. Both cases are one search over
// the masked requests followed by all requests, so no wide select waits for
// the masked result. The search runs in groups of eight.
module hdc_ingress_arb #(
    parameter  int unsigned N       = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [      N-1:0] req_i,
    output logic [      N-1:0] gnt_o,
    output logic [INDEX_W-1:0] gnt_index_o,
    input  logic               advance_i
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned HALF_GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned HALF = HALF_GROUPS * GROUP;
  localparam int unsigned GROUPS = 2 * HALF_GROUPS;
  localparam int unsigned WIDE = 2 * HALF;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  logic [          HALF-1:0] priority_q;  // requesters at or above the pointer
  logic [          WIDE-1:0] search;  // masked requests, then all requests
  logic [        GROUPS-1:0] group_any;
  logic [        GROUPS-1:0] group_first;
  logic [        GROUPS-1:0] group_above;
  logic [GROUPS-1:0][GROUP-1:0] local_first;
  logic [GROUPS-1:0][GROUP-1:0] local_above;
  logic [          WIDE-1:0] first;
  logic [          WIDE-1:0] above;
  logic [       GROUP_W-1:0] group_index;
  logic [       LOCAL_W-1:0] local_index;
  logic                      masked_hit;
  logic [          HALF-1:0] above_grant;

  assign search = {HALF'(req_i), HALF'(req_i) & priority_q};

  // GROUPS
  // First set bit of each group and of the groups with a set bit, and the
  // bits above each, from prefix ORs
  always_comb begin
    logic [GROUPS-1:0] group_upto;
    for (int group = 0; group < int'(GROUPS); group++) begin
      logic [GROUP-1:0] bits;
      logic [GROUP-1:0] upto;
      bits = search[group*GROUP+:GROUP];
      upto = bits;
      for (int span = 1; span < int'(GROUP); span = span * 2) begin
        upto = upto | (upto << span);
      end
      group_any[group]   = |bits;
      local_above[group] = upto << 1;
      local_first[group] = bits & ~(upto << 1);
    end
    group_upto = group_any;
    for (int span = 1; span < int'(GROUPS); span = span * 2) begin
      group_upto = group_upto | (group_upto << span);
    end
    group_above = group_upto << 1;
    group_first = group_any & ~group_above;
  end

  always_comb begin
    group_index = '0;
    local_index = '0;
    for (int group = 0; group < int'(GROUPS); group++) begin
      first[group*GROUP+:GROUP] = group_first[group] ? local_first[group] : '0;
      above[group*GROUP+:GROUP] = group_above[group] ? '1 :
          (group_first[group] ? local_above[group] : '0);
      if (group_first[group]) begin
        group_index = GROUP_W'(group);
      end
      for (int slot = 0; slot < int'(GROUP); slot++) begin
        if (group_first[group] && local_first[group][slot]) begin
          local_index = LOCAL_W'(slot);
        end
      end
    end
  end

  // GRANT
  // Exactly one half holds the first set bit; the group count of a half is a
  // power of two, so the index drops the half bit
  assign gnt_o = first[N-1:0] | first[HALF+:N];
  assign gnt_index_o = INDEX_W'({group_index, local_index});
  assign masked_hit = |group_any[HALF_GROUPS-1:0];
  assign above_grant = masked_hit ? above[HALF-1:0] : above[HALF+:HALF];

  // POINTER
  // All ones after a grant of the last index, so that index 0 leads again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && (|req_i)) begin
      priority_q <= gnt_o[N-1] ? '1 : above_grant;
    end
  end

  // CHECKS
  logic [N-1:0] masked_reference;
  assign masked_reference = req_i & priority_q[N-1:0];

  `HDC_ASSERT_INIT(size_a, N >= 2 && HALF_GROUPS == (1 << $clog2(HALF_GROUPS)) && HALF == N)
  `HDC_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `HDC_ASSERT(grant_requested_a, (gnt_o & ~req_i) == '0)
  `HDC_ASSERT(grant_given_a, (|req_i) |-> (|gnt_o))
  `HDC_ASSERT(grant_index_a, (|gnt_o) |-> gnt_o[gnt_index_o])
  `HDC_ASSERT(grant_order_a,
              gnt_o == ((|masked_reference) ? (masked_reference & (~masked_reference + 1'b1)) :
                                              (req_i & (~req_i + 1'b1))))
  `HDC_ASSERT(advance_granted_a, advance_i |-> (|gnt_o))

endmodule
