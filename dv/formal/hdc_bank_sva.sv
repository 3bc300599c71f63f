// Protocol rules that span the stages of one bank, as concurrent assertions bound into every bank.

`include "hdc_assert.svh"

module hdc_bank_sva
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoop answers at stage 5 and at the bank's output
    input logic          decide_valid,
    input bank_snp_rsp_t decide,
    input logic          snp_rsp_valid_o,
    input bank_snp_rsp_t snp_rsp_o,
    input logic          release_valid_o,
    input trk_idx_t      release_o,

    // Trackers
    input logic      [TRACKERS-1:0] trk_busy,
    input logic      [TRACKERS-1:0] release_pending,
    input trk_view_t [TRACKERS-1:0] views,
    input logic                     cancel,
    input trk_idx_t                 cancel_idx,

    input vb_view_t [VB_ENTRIES-1:0] vb_view_i
);

  // SNOOPS PARKED ON A WRITE LOCK
  // From the stage-5 WAIT until the release pulse of its tracker, a snoop of a
  // locked line is parked on that lock.
  logic [TRACKERS-1:0] parked_on_lock_q;
  logic [TRACKERS-1:0] parks_on_lock;

  always_comb begin
    for (int trk = 0; trk < TRACKERS; trk++) begin
      parks_on_lock[trk] = decide_valid && decide.result == SNR_WAIT && int'(decide.trk) == trk &&
                           views[trk].busy && views[trk].kind == TRK_WRITE_LOCK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_on_lock_q <= '0;
    end else begin
      for (int trk = 0; trk < TRACKERS; trk++) begin
        if (release_valid_o && int'(release_o) == trk) parked_on_lock_q[trk] <= 1'b0;
        if (parks_on_lock[trk]) parked_on_lock_q[trk] <= 1'b1;
      end
    end
  end

  // HP-T-10: a WAIT answer leaves the bank no later than the release pulse of its tracker
  `HDC_ASSERT_NEVER(hp_t_10_wait_not_early_a,
                    snp_rsp_valid_o && snp_rsp_o.result == SNR_WAIT &&
                    !(trk_busy[snp_rsp_o.trk] || release_pending[snp_rsp_o.trk] ||
                      (release_valid_o && release_o == snp_rsp_o.trk)))

  // HP-X-10, HP-T-10: a write lock given up after a data error has no snoop parked on it
  `HDC_ASSERT_NEVER(hp_x_10_lock_drop_unparked_a,
                    cancel && (parked_on_lock_q[cancel_idx] || parks_on_lock[cancel_idx]))

  // HP-E-04: no tracker and victim entry hold one line
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_trk
    for (genvar entry = 0; entry < VB_ENTRIES; entry++) begin : gen_entry
      `HDC_ASSERT_NEVER(hp_e_04_tracker_or_victim_a,
                        trk_busy[trk] && vb_view_i[entry].valid && views[trk].req.addr == vb_view_i[entry].addr)
    end
  end

endmodule
