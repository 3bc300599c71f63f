// Line order of the wait buffer: the entries ahead of each entry in its line.

`include "hdc_assert.svh"

module hdc_wait_order
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input wait_mask_t valid_i,
    input wait_mask_t replayed_i,
    input wait_mask_t freeing_i,
    input wait_mask_t freed_i,  // freed in the cycle before, still in the registers

    // Insert from the park register
    input logic      park_new_i,
    input wait_idx_t insert_idx_i,
    input logic      insert_pred_live_i,  // the predecessor is linked
    input logic      insert_data_link_i,  // linked behind the reader replayed in the stage-5 cycle
    input wait_idx_t insert_pred_i,
    input wait_idx_t insert_data_idx_i,
    input logic      insert_same_line_i,  // a reader of the line replays in the insert cycle

    // Replaying reader
    input  logic       data_new_i,
    input  wait_idx_t  data_idx_i,
    input  wait_mask_t data_line_i,        // live entries of the reader's line
    output wait_mask_t data_younger_o,
    output wait_mask_t data_relink_o,      // younger entries linked behind the reader
    output logic       data_pred_valid_o,
    output wait_idx_t  data_pred_o,

    // Self-snoop pass
    input  wait_mask_t self_snoop_i,
    input  wait_mask_t head_wait_i,
    input  wait_mask_t pass_block_i,
    input  logic       offer_valid_i,
    input  wait_idx_t  offer_idx_i,
    output wait_mask_t pass_ready_o,
    output wait_mask_t may_pass_o,

    output wait_mask_t [WAIT_ENTRIES-1:0] ahead_o
);

  wait_mask_t [WAIT_ENTRIES-1:0] ahead_q;
  wait_mask_t [WAIT_ENTRIES-1:0] ahead;
  wait_mask_t [WAIT_ENTRIES-1:0] ahead_d;
  wait_mask_t                    ahead_of_pred;
  wait_mask_t                    data_older;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      ahead[entry] = ahead_q[entry] & ~freed_i;
    end
  end

  assign ahead_o = ahead;

  // REPLAY PLACEMENT
  // The replayed readers of a line come first in it, so the reader goes behind
  // the older reader that no other is behind, and ahead of the younger entry
  // that has no younger entry ahead of it.
  always_comb begin
    data_older = data_line_i & replayed_i;
    data_younger_o = data_line_i & ~replayed_i;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      data_relink_o[entry] = data_younger_o[entry] && !(|(ahead[entry] & data_younger_o));
    end

    data_pred_valid_o = 1'b0;
    data_pred_o = '0;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      logic followed;
      followed = 1'b0;
      for (int other = 0; other < WAIT_ENTRIES; other++) begin
        if (data_older[other] && ahead[other][entry]) begin
          followed = 1'b1;
        end
      end
      if (data_older[entry] && !followed) begin
        data_pred_valid_o = 1'b1;
        data_pred_o = wait_idx_t'(entry);
      end
    end
  end

  // SET UPDATE
  always_comb begin
    ahead_of_pred = insert_data_link_i ?
        ahead[insert_data_idx_i] | (wait_mask_t'(1) << insert_data_idx_i) :
        ahead[insert_pred_i] | (wait_mask_t'(1) << insert_pred_i);

    ahead_d = ahead;
    if (park_new_i) begin
      ahead_d[insert_idx_i] = '0;
      if (insert_pred_live_i) begin
        ahead_d[insert_idx_i] = ahead_of_pred;
      end
      if (data_new_i && insert_same_line_i) begin
        ahead_d[insert_idx_i] = ahead_d[insert_idx_i] | data_older |
            (wait_mask_t'(1) << data_idx_i);
      end
    end
    if (data_new_i) begin
      ahead_d[data_idx_i] = data_older;
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (data_younger_o[entry]) begin
          ahead_d[entry][data_idx_i] = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      ahead_d[entry] = ahead_d[entry] & ~freeing_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // SELF-SNOOP PASS
  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      pass_ready_o[entry] = self_snoop_i[entry] && (|(ahead[entry] & head_wait_i)) &&
          !(|(ahead[entry] & pass_block_i));
      may_pass_o[entry] = pass_ready_o[entry] && !(offer_valid_i && ahead[entry][offer_idx_i]);
    end
  end

  // CHECKS
  // The set of a live entry names only other live entries
`ifndef SYNTHESIS
  wait_mask_t stale;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      stale[entry] = valid_i[entry] && (ahead[entry][entry] || |(ahead[entry] & ~valid_i));
    end
  end

  `HDC_ASSERT(ahead_live_a, !(|stale))
`endif
  `HDC_COVER(replay_behind_older_c, data_new_i && data_pred_valid_o)
  `HDC_COVER(replay_ahead_of_younger_c, data_new_i && (|data_relink_o))

endmodule
