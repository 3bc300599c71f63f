// Wake conditions of the parked entries of the wait buffer.

`include "hdc_assert.svh"

module hdc_wait_wake
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Parked records, and records written this cycle
    input wait_park_t   [WAIT_ENTRIES-1:0] park_i,
    input logic                            stage5_park_i,  // stage 5 parks, the insert follows
    input trk_idx_t                        stage5_trk_i,
    input logic                            insert_i,
    input wait_idx_t                       insert_idx_i,
    input wait_reason_e                    insert_reason_i,
    input trk_idx_t                        insert_trk_i,
    input logic                            data_i,
    input wait_idx_t                       data_idx_i,
    input wait_reason_e                    data_reason_i,

    // Bank resources
    input logic     [  TRACKERS-1:0] trk_busy_i,
    input logic                      trk_room_i,
    input logic                      trk_any_free_i,
    input logic                      dirty_grant_i,
    input logic                      notice_grant_i,
    input logic                      lb_room_i,
    input vb_view_t [VB_ENTRIES-1:0] vb_view_i,

    output wait_mask_t awake_o
);

  vb_view_t   [(1<<VB_IDX_W)-1:0] vb_views;
  wait_mask_t                     victim_held;
  wait_mask_t                     awake;
  wait_mask_t                     awake_q;
  wait_mask_t                     keyed;  // waits on one tracker
  logic       [     TRACKERS-1:0] trk_busy_q;
  logic                           stage5_let_go;
  logic                           insert_let_go_q;
  logic                           insert_let_go;

  assign awake_o = awake_q;

  // VICTIM COMPARE
  // The victim-buffer entry is selected before the compare, so that each
  // parked line address feeds one comparator.
  always_comb begin
    vb_views = '0;
    for (int vb = 0; vb < VB_ENTRIES; vb++) begin
      vb_views[vb] = vb_view_i[vb];
    end
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      victim_held[entry] = vb_views[park_i[entry].wake_vb].valid &&
          vb_views[park_i[entry].wake_vb].addr == park_i[entry].op.req.addr;
    end
  end

  // CONDITIONS
  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      unique case (park_i[entry].reason)
        WAIT_READY: awake[entry] = 1'b1;
        WAIT_TRACKER, WAIT_WAY: awake[entry] = !trk_busy_i[park_i[entry].wake_trk];
        WAIT_ANY_TRACKER: awake[entry] = trk_room_i;
        WAIT_VICTIM: awake[entry] = !victim_held[entry];
        WAIT_DIRTY_GRANT: awake[entry] = dirty_grant_i;
        WAIT_NOTICE_GRANT: awake[entry] = notice_grant_i;
        WAIT_LINE_BUFFER: awake[entry] = lb_room_i;
        WAIT_FREE_TRACKER: awake[entry] = trk_any_free_i;
        default: awake[entry] = 1'b1;
      endcase
    end
  end

  // TRACKER LET GO
  // A wait on a tracker ends when that tracker's hold on the line ends. The
  // index can be taken for another line a cycle after its free, before the
  // entry is offered or even written, so the end is latched. The lookup saw
  // the tracker busy two cycles before stage 5, and a free since then shows
  // as a cycle with the tracker idle: in the stage-5 cycle or the one before
  // it, in the insert cycle, or in any cycle after.
  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      keyed[entry] = park_i[entry].reason inside {WAIT_TRACKER, WAIT_WAY};
    end
  end

  assign stage5_let_go = !trk_busy_i[stage5_trk_i] || !trk_busy_q[stage5_trk_i];
  assign insert_let_go = insert_let_go_q || !trk_busy_i[insert_trk_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_busy_q <= '0;
      insert_let_go_q <= 1'b0;
    end else begin
      trk_busy_q <= trk_busy_i;
      if (stage5_park_i) begin
        insert_let_go_q <= stage5_let_go;
      end
    end
  end

  // Wake conditions are sampled, so an entry is offered a cycle after its
  // condition holds. A stale wake costs only a pass, because stage 5 checks
  // the condition again and parks the operation anew. An entry parked this
  // cycle wakes from its new record only, and only when it waits on order or
  // its tracker has let go. Once awake, an entry keyed to a tracker stays
  // awake until it parks again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= '0;
    end else begin
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (insert_i && insert_idx_i == wait_idx_t'(entry)) begin
          awake_q[entry] <= insert_reason_i == WAIT_READY ||
              (insert_reason_i inside {WAIT_TRACKER, WAIT_WAY} && insert_let_go);
        end else if (data_i && data_idx_i == wait_idx_t'(entry)) begin
          awake_q[entry] <= data_reason_i == WAIT_READY;
        end else begin
          awake_q[entry] <= awake[entry] || (keyed[entry] && awake_q[entry]);
        end
      end
    end
  end

  // CHECKS
  `HDC_ASSERT_INIT(vb_entries_a, VB_ENTRIES <= (1 << VB_IDX_W))
  `HDC_ASSERT_NEVER(written_twice_a, insert_i && data_i && insert_idx_i == data_idx_i)
  `HDC_ASSERT_NEVER(data_keyed_a, data_i && data_reason_i inside {WAIT_TRACKER, WAIT_WAY})
  `HDC_COVER(insert_let_go_c,
             insert_i && insert_reason_i inside {WAIT_TRACKER, WAIT_WAY} && insert_let_go)
  `HDC_COVER(keyed_taken_again_c, |(keyed & awake_q & ~awake))

endmodule
