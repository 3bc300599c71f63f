// Order of a tag-pipeline operation behind older operations of its line, at stages 3 and 4.

`include "hdc_assert.svh"

module hdc_tag_order
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operations in stages 3 and 4, and the line that stage 5 reads
    input line_addr_t st3_line_i,
    input logic       st3_held_i,      // released from the wait buffer
    input logic       st4_valid_i,
    input bank_op_e   st4_kind_i,
    input line_addr_t st4_line_i,
    input logic       st4_held_i,
    input wait_idx_t  st4_wait_idx_i,
    input logic       read5_i,
    input line_addr_t read5_line_i,

    // Stage-5 actions seen by younger operations
    input logic       park_new_i,
    input line_addr_t park_line_i,
    input wait_idx_t  park_idx_i,
    input logic       insert_valid_i,
    input line_addr_t insert_line_i,
    input wait_idx_t  insert_idx_i,
    input logic       free_i,
    input wait_idx_t  free_idx_i,
    input logic       free_data_i,
    input wait_idx_t  free_data_idx_i,
    input logic       park_data_new_i,
    input line_addr_t park_data_line_i,
    input wait_idx_t  park_data_idx_i,

    // Lines younger changes must not pass
    input logic       [ DATA_STAGES-1:0] data_read_i,
    input line_addr_t [ DATA_STAGES-1:0] data_line_i,
    input logic       [      FIXUPS-1:0] mark_valid_i,
    input line_addr_t [      FIXUPS-1:0] mark_line_i,
    input logic       [WAIT_ENTRIES-1:0] wait_pred_i,
    input logic       [WAIT_ENTRIES-1:0] wait_replayed_i,

    // Wait-buffer entry that leaves, handing its predecessor on
    input logic      leave_i,
    input wait_idx_t leave_idx_i,
    input logic      leave_pred_valid_i,
    input wait_idx_t leave_pred_i,

    // Stage-3 tail lookup of the wait buffer
    input logic      wait_valid_i,
    input wait_idx_t wait_tail_i,

    // Stage 4
    output logic      pred_valid_o,
    output wait_idx_t pred_o,
    output logic      pred_kept_o,   // a predecessor that no action of this cycle can clear
    output logic      order_hold_o
);

  // PREDECESSOR OF A NEW OPERATION
  // A released operation heads its line, so only new operations look for a
  // predecessor. An operation parking now becomes the tail of its line.
  //
  // The wait buffer's tail lookup arrives late in stage 3, so it is registered
  // as it comes and the predecessor is selected at the start of stage 4. What
  // the stage-3 leaves and inserts do to each entry as a tail is worked out
  // here from inputs that do not depend on the lookup, and is registered beside
  // it. The frees and the park of stage 5 are late as well, so they are
  // registered as they come and applied at stage 4.
  logic [WAIT_ENTRIES-1:0] tail_live3;  // entry as tail still gives a predecessor
  logic [WAIT_ENTRIES-1:0] tail_replayed3;
  logic new3;
  logic insert3;
  logic park3;
  logic park_data3;
  logic fixed3;  // the predecessor does not depend on the lookup
  logic data3;  // the replaying reader is the predecessor if it may link
  wait_idx_t other3;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      if (leave_i && leave_idx_i == wait_idx_t'(entry)) begin
        tail_live3[entry] = leave_pred_valid_i;
        tail_replayed3[entry] = wait_replayed_i[leave_pred_i];
      end else begin
        tail_live3[entry] = 1'b1;
        tail_replayed3[entry] = wait_replayed_i[entry];
      end
    end
  end

  // Line compares against stage-5 and insert records
  assign new3 = !st3_held_i;
  assign insert3 = insert_valid_i && insert_line_i == st3_line_i && new3;
  assign park3 = park_new_i && park_line_i == st3_line_i && new3;
  assign park_data3 = park_data_new_i && park_data_line_i == st3_line_i && new3;

  // The entry being written is not in the lookup yet, and is the newest of its line
  always_comb begin
    fixed3 = 1'b0;
    data3  = 1'b0;
    other3 = park_data_idx_i;
    if (insert3) begin
      fixed3 = 1'b1;
      if (park_data3 && wait_replayed_i[insert_idx_i]) begin
        data3 = 1'b1;
      end else begin
        other3 = insert_idx_i;
      end
    end else begin
      data3 = park_data3;
    end
  end

  // STAGE-4 REGISTERS
  logic wait_valid_q;
  wait_idx_t wait_tail_q;
  logic new_q;
  logic [WAIT_ENTRIES-1:0] tail_live_q;
  logic [WAIT_ENTRIES-1:0] tail_replayed_q;
  logic free_q;
  wait_idx_t free_idx_q;
  logic free_data_q;
  wait_idx_t free_data_idx_q;
  logic park_q;
  wait_idx_t park_idx_q;
  logic leave_q;
  wait_idx_t leave_idx_q;
  wait_idx_t leave_pred_q;
  logic fixed_q;
  logic data_q;
  wait_idx_t other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_tail_q <= '0;
      new_q <= 1'b0;
      tail_live_q <= '0;
      tail_replayed_q <= '0;
      free_q <= 1'b0;
      free_idx_q <= '0;
      free_data_q <= 1'b0;
      free_data_idx_q <= '0;
      park_q <= 1'b0;
      park_idx_q <= '0;
      leave_q <= 1'b0;
      leave_idx_q <= '0;
      leave_pred_q <= '0;
      fixed_q <= 1'b0;
      data_q <= 1'b0;
      other_q <= '0;
    end else begin
      wait_valid_q <= wait_valid_i;
      wait_tail_q <= wait_tail_i;
      new_q <= new3;
      tail_live_q <= tail_live3;
      tail_replayed_q <= tail_replayed3;
      free_q <= free_i;
      free_idx_q <= free_idx_i;
      free_data_q <= free_data_i;
      free_data_idx_q <= free_data_idx_i;
      park_q <= park3;
      park_idx_q <= park_idx_i;
      leave_q <= leave_i;
      leave_idx_q <= leave_idx_i;
      leave_pred_q <= leave_pred_i;
      fixed_q <= fixed3;
      data_q <= data3;
      other_q <= other3;
    end
  end

  // STAGE-4 PREDECESSOR
  // The tail's flags are selected from flops while the registered frees are
  // compared with the tail, so the frees add no depth behind the select.
  logic tail_leaving4;
  logic tail_freed4;
  logic tail_live4;
  logic tail_link4;  // a replaying reader may link behind the tail
  logic lookup_valid4;
  wait_idx_t lookup_pred4;
  logic lookup_replayed4;
  logic from_data4;
  logic left_valid4;
  wait_idx_t left_pred4;
  logic left_replayed4;

  always_comb begin
    logic leave_freed;
    logic tail_freeing;
    leave_freed = (free_q && free_idx_q == leave_pred_q) ||
        (free_data_q && free_data_idx_q == leave_pred_q);
    tail_freeing = (free_q && free_idx_q == wait_tail_q) ||
        (free_data_q && free_data_idx_q == wait_tail_q);
    tail_leaving4 = leave_q && leave_idx_q == wait_tail_q;
    tail_freed4 = tail_leaving4 ? leave_freed : tail_freeing;
    tail_live4 = tail_live_q[wait_tail_q] && !tail_freed4;
    tail_link4 = !tail_live4 || tail_replayed_q[wait_tail_q];
  end

  // The replayed flag of each candidate is read beside the choice
  always_comb begin
    logic take_other;
    lookup_pred4 = tail_leaving4 ? leave_pred_q : wait_tail_q;
    lookup_replayed4 = wait_replayed_i[lookup_pred4];
    lookup_valid4 = wait_valid_q && new_q && tail_live4;
    take_other = fixed_q || (data_q && (!(wait_valid_q && new_q) || tail_link4));
    from_data4 = data_q && take_other && !park_q;
    if (park_q) begin
      lookup_valid4 = 1'b1;
      lookup_pred4 = park_idx_q;
      lookup_replayed4 = wait_replayed_i[park_idx_q];
    end else if (take_other) begin
      lookup_valid4 = 1'b1;
      lookup_pred4 = other_q;
      lookup_replayed4 = wait_replayed_i[other_q];
    end
  end

  // The frees of this cycle come late from stage 5 and the data stages. The
  // kept predecessor treats an entry whose index matches either as freed, so
  // the tag write slot does not wait for their valid bits.
  always_comb begin
    left_valid4 = lookup_valid4;
    left_pred4 = lookup_pred4;
    left_replayed4 = lookup_replayed4;
    if (leave_i && leave_idx_i == lookup_pred4) begin
      left_valid4 = lookup_valid4 && leave_pred_valid_i;
      left_pred4 = leave_pred_i;
      left_replayed4 = wait_replayed_i[leave_pred_i];
    end
  end

  assign pred_kept_o = left_valid4 && free_idx_i != left_pred4 && free_data_idx_i != left_pred4;

  always_comb begin
    logic left_freed;
    left_freed = (free_i && free_idx_i == left_pred4) ||
        (free_data_i && free_data_idx_i == left_pred4);
    pred_valid_o = left_valid4 && !left_freed;
    pred_o = left_pred4;
    if (park_new_i && park_line_i == st4_line_i && !st4_held_i) begin
      pred_valid_o = 1'b1;
      pred_o = park_idx_i;
    end else if (park_data_new_i && park_data_line_i == st4_line_i && !st4_held_i &&
                 (!left_valid4 || left_freed || left_replayed4)) begin
      pred_valid_o = 1'b1;
      pred_o = park_data_idx_i;
    end
  end

  // LINE ORDER BEHIND THE DATA STAGES
  // A read in stage 5 or the data stages can still replay, or mark its dirty line
  // poisoned, after younger operations have passed stage 5. An operation that
  // would change the line or its tag therefore replays until the read has left
  // the correct stage and its poison mark is written. Reads go on, because they
  // read the same granules and find the same error. A released operation that
  // a replaying reader was linked ahead of replays too.
  logic line_busy4;

  always_comb begin
    line_busy4 = read5_i && st4_line_i == read5_line_i;
    for (int stage = 0; stage < DATA_STAGES; stage++) begin
      if (data_read_i[stage] && data_line_i[stage] == st4_line_i) begin
        line_busy4 = 1'b1;
      end
    end
    for (int entry = 0; entry < FIXUPS; entry++) begin
      if (mark_valid_i[entry] && mark_line_i[entry] == st4_line_i) begin
        line_busy4 = 1'b1;
      end
    end
  end

  assign order_hold_o = st4_valid_i &&
      ((st4_held_i && wait_pred_i[st4_wait_idx_i]) ||
       (line_busy4 && st4_kind_i != BOP_READ && st4_kind_i != BOP_FIXUP));

  // CHECKS
  `HDC_COVER(order_hold_new_c, order_hold_o && !st4_held_i)
  `HDC_COVER(order_hold_released_c, order_hold_o && st4_held_i)
  `HDC_COVER(pred_from_data_park_c, st4_valid_i && from_data4)
  `HDC_ASSERT_NEVER(kept_pred_lost_a, pred_kept_o && !pred_valid_o)

endmodule
