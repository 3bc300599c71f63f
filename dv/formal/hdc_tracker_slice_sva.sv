// Protocol rules of the tracker slice as concurrent assertions, bound into every slice.

`include "hdc_assert.svh"

module hdc_tracker_slice_sva
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned TRACKER_COUNT = 32,
    localparam int unsigned RELEASE_BOUND = 2 * TRACKER_COUNT  // free to its release pulse
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [TRACKER_COUNT-1:0] busy,
    input trk_view_t [TRACKER_COUNT-1:0] view,
    input line_addr_t                    lookup_line_i,
    input logic                          lookup_hit_o,
    input trk_idx_t                      lookup_idx_o,
    input logic                          release_valid_o,
    input trk_idx_t                      release_o
);

  typedef logic [7:0] age_t;

  logic [TRACKER_COUNT-1:0] busy_last_q;
  logic [TRACKER_COUNT-1:0] freed_q;  // freed since its last release pulse
  age_t [TRACKER_COUNT-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_last_q <= '0;
      freed_q     <= '0;
      age_q       <= '0;
    end else begin
      busy_last_q <= busy;
      for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
        if (freed_q[trk]) age_q[trk] <= age_q[trk] + 8'd1;
        if (busy_last_q[trk] && !busy[trk]) freed_q[trk] <= 1'b1;
        if (release_valid_o && int'(release_o) == trk) begin
          freed_q[trk] <= busy_last_q[trk] && !busy[trk];
          age_q[trk]   <= '0;
        end
      end
    end
  end

  // HP-T-10: every free is reported on the release output within the bound, and only a free
  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_trk
    `HDC_ASSERT_NEVER(hp_t_10_release_bound_a, freed_q[trk] && age_q[trk] >= age_t'(RELEASE_BOUND))
    `HDC_ASSERT_NEVER(hp_t_10_release_of_free_a, release_valid_o && int'(release_o) == trk && !freed_q[trk])

    // HP-T-03: a lookup matches the busy tracker of its line
    `HDC_ASSERT_NEVER(hp_t_03_lookup_sees_tracker_a,
                      busy[trk] && view[trk].req.addr == lookup_line_i && !lookup_hit_o)

    // HP-E-04: one tracker per line
    for (genvar other = trk + 1; other < TRACKER_COUNT; other++) begin : gen_pair
      `HDC_ASSERT_NEVER(hp_e_04_one_tracker_per_line_a,
                        busy[trk] && busy[other] && view[trk].req.addr == view[other].req.addr)
    end
  end

  `HDC_ASSERT_NEVER(hp_t_03_lookup_exact_a,
                    lookup_hit_o && !(int'(lookup_idx_o) < TRACKER_COUNT && busy[lookup_idx_o] &&
                                      view[lookup_idx_o].req.addr == lookup_line_i))

endmodule
