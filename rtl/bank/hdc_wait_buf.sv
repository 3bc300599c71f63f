// Wait buffer: parked operations, released per line in arrival order.

`include "hdc_assert.svh"

module hdc_wait_buf
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned KEPT = 3,  // entries port traffic may never take
    parameter int unsigned KEPT_MAINT = 1,  // of those, entries self-snoops may not take
    parameter int unsigned VB_ENTRIES = 32,
    localparam int unsigned COUNT_W = $clog2(WAIT_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservations taken at stage 1
    output logic port_room_o,
    output logic ss_room_o,     // self-snoops may use their kept entries
    output logic maint_room_o,  // maintenance may use every entry
    input  logic reserve_i,
    input  logic unreserve_late_i,  // reservation given back at stage 5
    input  logic unreserve_data_i,  // reservation given back after the data stages

    // Same-line lookup at stage 3
    input  line_addr_t lookup_line_i,
    output logic       lookup_valid_o,
    output wait_idx_t  lookup_tail_o,
    output logic       lookup_pass_o,   // the oldest entry of the line waits for a bank resource

    // Parking at stage 5, with the predecessor found by the lookup. The entry
    // is written from the park register in the next cycle.
    input  logic       park_i,
    input  wait_park_t park_i_rec,
    input  logic       park_claim_i,       // stage 5 holds a reservation
    input  logic       park_pred_valid_i,
    input  wait_idx_t  park_pred_i,
    output wait_idx_t  park_idx_o,
    output logic       insert_valid_o,     // a new entry is written this cycle
    output line_addr_t insert_line_o,
    output wait_idx_t  insert_idx_o,

    // Parking after the data stages (replay on an uncorrectable data error)
    input  logic       park_data_i,
    input  wait_park_t park_data_rec_i,
    output wait_idx_t  park_data_idx_o,

    // Entry order seen by the tag pipeline
    output logic [WAIT_ENTRIES-1:0] pred_valid_o,  // entry waits for a predecessor
    output logic [WAIT_ENTRIES-1:0] replayed_o,    // parked by the data stages

    // A self-snoop released ahead of its predecessor leaves a cycle after its
    // free, and hands that predecessor on to the entries behind it
    output logic      free_now_o,          // free_i, except for such a self-snoop
    output logic      leave_o,
    output wait_idx_t leave_idx_o,
    output logic      leave_pred_valid_o,
    output wait_idx_t leave_pred_o,

    // A released operation leaves without parking again
    input logic      free_i,
    input wait_idx_t free_idx_i,
    input logic      free_data_i,
    input wait_idx_t free_data_idx_i,

    // Release to the arbiter
    output logic     release_valid_o,
    output bank_op_t release_op_o,
    input  logic     release_take_i,

    // Wake conditions
    input logic     [  TRACKERS-1:0] trk_busy_i,
    input logic                      trk_room_i,
    input logic                      trk_any_free_i,
    input logic                      dirty_grant_i,
    input logic                      notice_grant_i,
    input logic                      lb_room_i,
    input vb_view_t [VB_ENTRIES-1:0] vb_view_i,

    output logic [COUNT_W-1:0] used_o
);

  typedef logic [WAIT_ENTRIES-1:0] entry_mask_t;

  // Lowest and highest set bits, searched as trees of two-way choices
  typedef entry_mask_t index_mask_t;
  typedef wait_idx_t index_t;
  `include "hdc_first_index.svh"
  `include "hdc_last_index.svh"

  // Waits for a bank resource that no operation of the parked line holds
  function automatic logic wait_for_bank(wait_reason_e reason);
    return reason == WAIT_ANY_TRACKER || reason == WAIT_WAY || reason == WAIT_DIRTY_GRANT ||
        reason == WAIT_NOTICE_GRANT || reason == WAIT_LINE_BUFFER;
  endfunction

  logic        [WAIT_ENTRIES-1:0] valid_q;
  logic        [WAIT_ENTRIES-1:0] flight_q;
  logic        [WAIT_ENTRIES-1:0] pred_valid_q;
  logic        [WAIT_ENTRIES-1:0] tail_q;
  entry_mask_t                    stage5_free_q;  // freed at stage 5 in the cycle before
  entry_mask_t                    link_drop_q;  // linked to that entry
  entry_mask_t                    valid;
  entry_mask_t                    flight;
  entry_mask_t                    tail;
  entry_mask_t                    pred_valid;
  entry_mask_t                    overwrite;  // entries whose link an insert or replay writes
  logic        [WAIT_ENTRIES-1:0] replayed_q;
  wait_idx_t   [WAIT_ENTRIES-1:0] pred_q;
  wait_park_t  [WAIT_ENTRIES-1:0] park_q;
  logic        [WAIT_ENTRIES-1:0] awake_q;
  logic        [WAIT_ENTRIES-1:0] eligible;
  logic        [     COUNT_W-1:0] reserved_q;
  logic        [     COUNT_W-1:0] valid_count;
  wait_idx_t                      new_idx;
  logic                           new_valid;
  wait_idx_t                      data_idx;
  logic                           data_idx_valid;
  wait_idx_t                      offer_idx_q;
  logic                           offer_valid_q;
  logic                           offer_again_q;  // offer repeats the entry then on offer
  logic                           taken_q;
  logic                           relinked_q;  // a replaying reader was linked ahead of entries
  wait_idx_t                      offer_next;
  logic                           offer_next_valid;
  wait_idx_t                      park_data_target;
  logic        [WAIT_ENTRIES-1:0] freeing;  // leaves and data-stage frees
  entry_mask_t                    stage5_hit;  // entry a stage-5 free would free
  entry_mask_t                    data_hit;  // entry a data-stage free would free
  entry_mask_t                    data_line;  // live entries of the replaying reader's line
  logic        [WAIT_ENTRIES-1:0] data_younger;
  logic        [WAIT_ENTRIES-1:0] data_relink;
  logic                           data_new;
  logic                           data_pred_valid;
  wait_idx_t                      data_pred;
  logic                           park_new;
  logic                           park_pred_live;
  wait_idx_t                      park_pred;
  logic                           park_same_line;
  logic                           capture_pred_sub;
  wait_idx_t                      capture_pred;
  logic                           capture_pred_valid;
  logic                           first_pred_live;
  wait_idx_t                      first_pred;
  logic                           data_link;
  entry_mask_t                    free_mask;
  entry_mask_t                    data_free;  // entries freed by the data stages
  entry_mask_t [WAIT_ENTRIES-1:0] pred_hit;  // predecessor of each entry, decoded
  logic        [WAIT_ENTRIES-1:0] follows_leave;
  logic                           leave_pred_valid;
  wait_idx_t                      leave_pred;
  entry_mask_t                    leave_pred_hit;
  logic                           leave_tail;
  entry_mask_t                    insert_pred_hit;
  logic                           leave_live;
  logic                           leave_on_data;
  logic                           leave_on_stage5;
  logic        [WAIT_ENTRIES-1:0] link_held;  // link kept unless a late free names its target
  logic        [WAIT_ENTRIES-1:0] link_on_data;
  logic        [WAIT_ENTRIES-1:0] link_on_stage5;
  entry_mask_t                    park_hit;

  // PARK REGISTER
  logic                           insert_valid_q;
  logic                           insert_held_q;  // a released operation parks again
  entry_mask_t                    insert_mask_q;
  wait_park_t                     insert_rec_q;
  wait_idx_t                      insert_idx_q;
  logic                           insert_pred_valid_q;
  wait_idx_t                      insert_pred_q;
  logic                           insert_data_q;  // a reader of the line replayed with it
  wait_idx_t                      insert_data_idx_q;
  logic                           leave_q;
  wait_idx_t                      leave_idx_q;
  entry_mask_t                    leave_mask_q;  // leaving entry, decoded in the free cycle
  logic        [WAIT_ENTRIES-1:0] link_valid;
  wait_idx_t   [WAIT_ENTRIES-1:0] link;
  logic        [WAIT_ENTRIES-1:0] passed_q;  // released ahead of its predecessors
  logic        [WAIT_ENTRIES-1:0] bank_wait_q;  // reason is a bank resource of no line
  logic        [WAIT_ENTRIES-1:0] bank_wait;
  logic        [WAIT_ENTRIES-1:0] head_wait;  // oldest of its line, and a bank wait
  logic        [WAIT_ENTRIES-1:0] pass_block;  // in flight, or oldest and waiting on the line
  logic        [WAIT_ENTRIES-1:0] pass_ready;  // the oldest entry ahead is a bank wait
  logic        [WAIT_ENTRIES-1:0] may_pass;
  entry_mask_t [WAIT_ENTRIES-1:0] ahead;  // entries of the line ahead of each entry
  logic        [WAIT_ENTRIES-1:0] self_snoop;

  // FREE ENTRIES
  // Both choices read registers only. Stage 5 takes the lowest free entry and
  // a replaying reader the highest, so the reader never waits for the park
  // decision. With a reservation at stage 5 the reader needs a second free
  // entry.
  assign free_mask = ~valid & ~insert_mask_q;
  assign new_valid = |free_mask;
  assign new_idx = first_index(free_mask);
  assign data_idx_valid = |free_mask && !(park_claim_i && $onehot(free_mask));
  assign data_idx = last_index(free_mask);

  assign park_idx_o = park_i_rec.op.wait_held ? park_i_rec.op.wait_idx : new_idx;
  assign insert_valid_o = insert_valid_q && !insert_held_q;
  assign insert_line_o = insert_rec_q.op.req.addr;
  assign insert_idx_o = insert_idx_q;
  assign park_data_idx_o = data_idx;
  assign pred_valid_o = pred_valid & ~passed_q;
  assign replayed_o = replayed_q & ~insert_mask_q;
  assign free_now_o = free_i && !passed_q[free_idx_i];
  assign leave_o = leave_q;
  assign leave_idx_o = leave_idx_q;
  assign leave_pred_valid_o = leave_pred_valid;
  assign leave_pred_o = leave_pred;

  // FREES AND LINKS
  // A stage-5 free waits for the park decision, so it is only registered, as
  // the freed entry and the entries linked to it. The flags read here and
  // everywhere else are the registers with those masks applied, and the
  // registers take the masks in the next cycle. A data-stage free waits for
  // the error flags, and gates the link registers last.
  assign valid = valid_q & ~stage5_free_q;
  assign flight = flight_q & ~stage5_free_q;
  assign tail = tail_q & ~stage5_free_q;
  assign pred_valid = pred_valid_q & ~link_drop_q;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      stage5_hit[entry] = free_idx_i == wait_idx_t'(entry) && !passed_q[entry];
      data_hit[entry]   = free_data_idx_i == wait_idx_t'(entry);
      pred_hit[entry]   = entry_mask_t'(1) << pred_q[entry];
    end
    data_free = free_data_i ? data_hit : '0;
    freeing = data_free | leave_mask_q;

    // Leaving entry and its predecessor
    leave_pred_valid = |(leave_mask_q & pred_valid);
    leave_tail = |(leave_mask_q & tail & pred_valid);
    leave_pred = '0;
    leave_pred_hit = '0;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      if (leave_mask_q[entry]) begin
        leave_pred = leave_pred | pred_q[entry];
        leave_pred_hit = leave_pred_hit | pred_hit[entry];
      end
    end

    // A self-snoop that leaves ahead of its predecessor hands it on to the
    // entries behind it
    leave_live = leave_pred_valid && |(leave_pred_hit & valid & ~leave_mask_q);
    leave_on_data = |(leave_pred_hit & data_hit);
    leave_on_stage5 = |(leave_pred_hit & stage5_hit);
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      follows_leave[entry] = leave_q && pred_valid[entry] && pred_q[entry] == leave_idx_q;
      if (follows_leave[entry]) begin
        link_held[entry] = leave_live;
        link_on_data[entry] = leave_on_data;
        link_on_stage5[entry] = leave_on_stage5;
        link[entry] = leave_pred;
      end else begin
        link_held[entry] = pred_valid[entry] && |(pred_hit[entry] & valid & ~leave_mask_q);
        link_on_data[entry] = |(pred_hit[entry] & data_hit);
        link_on_stage5[entry] = |(pred_hit[entry] & stage5_hit);
        link[entry] = pred_q[entry];
      end
      link_valid[entry] = link_held[entry] && !(free_data_i && link_on_data[entry]);
    end

    // A replaying reader is placed from the line-order sets, not from the
    // links, so it does not wait for the hand-on above. A reader that replays
    // into a new entry never frees one in the same cycle, so only a leave is
    // taken out of its line. An entry that frees at stage 5 in the same cycle
    // is taken out in the next.
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      data_line[entry] = valid[entry] && !leave_mask_q[entry] &&
          park_q[entry].op.req.addr == park_data_rec_i.op.req.addr;
    end
    data_new = park_data_i && !park_data_rec_i.op.wait_held;

    // Stage-5 cycle: a predecessor that leaves now is replaced by its own
    capture_pred_sub = leave_q && park_pred_i == leave_idx_q;
    capture_pred = capture_pred_sub ? leave_pred : park_pred_i;
    capture_pred_valid = park_pred_valid_i && (!capture_pred_sub || leave_pred_valid);

    // Insert cycle: a predecessor freed in the stage-5 cycle is not valid any
    // more. A reader of the line that replayed in the stage-5 cycle is linked
    // in ahead of the entry, as it would have been had both parked together.
    // No entry leaves in the insert cycle, because the free that starts a
    // leave and the park that starts an insert are both made by the one
    // operation at stage 5.
    park_new = insert_valid_q && !insert_held_q;
    insert_pred_hit = entry_mask_t'(1) << insert_pred_q;
    first_pred = insert_pred_q;
    first_pred_live = insert_pred_valid_q && |(insert_pred_hit & valid & ~leave_mask_q) &&
        !(free_data_i && |(insert_pred_hit & data_hit));
    data_link = insert_data_q && (!first_pred_live || |(insert_pred_hit & replayed_q));
    park_pred = data_link ? insert_data_idx_q : first_pred;
    park_hit = data_link ? entry_mask_t'(1) << insert_data_idx_q : insert_pred_hit;
    park_pred_live = data_link || first_pred_live;
    park_same_line = park_new && insert_rec_q.op.req.addr == park_data_rec_i.op.req.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
      insert_held_q <= 1'b0;
      insert_mask_q <= '0;
      insert_rec_q <= '0;
      insert_idx_q <= '0;
      insert_pred_valid_q <= 1'b0;
      insert_pred_q <= '0;
      insert_data_q <= 1'b0;
      insert_data_idx_q <= '0;
    end else begin
      insert_valid_q <= park_i;
      insert_mask_q  <= (park_i && !park_i_rec.op.wait_held) ? entry_mask_t'(1) << new_idx : '0;
      if (park_i) begin
        insert_held_q <= park_i_rec.op.wait_held;
        insert_rec_q <= park_i_rec;
        insert_idx_q <= park_idx_o;
        insert_pred_valid_q <= capture_pred_valid && !park_i_rec.op.wait_held;
        insert_pred_q <= capture_pred;
        insert_data_q <= data_new && park_i_rec.op.req.addr == park_data_rec_i.op.req.addr;
        insert_data_idx_q <= data_idx;
      end
    end
  end

  // A link written by an insert or a replay this cycle is not dropped by the
  // stage-5 free of the same cycle, as the link update would not have dropped
  // it either.
  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      overwrite[entry] = (park_new && insert_idx_q == wait_idx_t'(entry)) ||
          (data_new && (data_idx == wait_idx_t'(entry) || data_relink[entry]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage5_free_q <= '0;
      link_drop_q   <= '0;
    end else begin
      stage5_free_q <= free_i ? stage5_hit : '0;
      link_drop_q   <= free_i ? link_on_stage5 & ~overwrite : '0;
    end
  end

  // RESERVATIONS
  assign valid_count = COUNT_W'($countones(valid));
  assign used_o = valid_count + reserved_q;
  assign port_room_o = (int'(used_o) + int'(KEPT)) < int'(WAIT_ENTRIES);
  assign ss_room_o = (int'(used_o) + int'(KEPT_MAINT)) < int'(WAIT_ENTRIES);
  assign maint_room_o = int'(used_o) < int'(WAIT_ENTRIES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + COUNT_W'(reserve_i) - COUNT_W'(unreserve_late_i) -
          COUNT_W'(unreserve_data_i) - COUNT_W'(insert_valid_q && insert_rec_q.op.wait_res) -
          COUNT_W'(park_data_i && park_data_rec_i.op.wait_res);
    end
  end

  // LOOKUP
  // A self-snoop passes the line when its oldest entry waits for a bank
  // resource of no line and none is in flight. A record in the park register
  // with a predecessor waits behind it, and one without is the oldest.
  logic [WAIT_ENTRIES-1:0] lookup_tails;
  logic [WAIT_ENTRIES-1:0] lookup_match;
  logic                    lookup_head_wait;
  logic                    lookup_block;
  logic                    insert_same;
  logic                    insert_head;

  always_comb begin
    lookup_valid_o = 1'b0;
    lookup_tail_o  = '0;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      lookup_match[entry] = valid[entry] && park_q[entry].op.req.addr == lookup_line_i;
      lookup_tails[entry] = lookup_match[entry] && tail[entry];
      if (lookup_tails[entry]) begin
        lookup_valid_o = 1'b1;
        lookup_tail_o  = wait_idx_t'(entry);
      end
    end

    insert_same = insert_valid_q && insert_rec_q.op.req.addr == lookup_line_i;
    insert_head = !insert_pred_valid_q || insert_held_q;
    lookup_head_wait = |(lookup_match & head_wait);
    lookup_block = |(lookup_match & pass_block);
    if (insert_same && insert_head) begin
      if (wait_for_bank(insert_rec_q.reason) && !insert_held_q) begin
        lookup_head_wait = 1'b1;
      end else begin
        lookup_block = 1'b1;
      end
    end
    lookup_pass_o = !(|lookup_match || insert_same) || (lookup_head_wait && !lookup_block);
  end

  // WAKE
  assign park_data_target = park_data_rec_i.op.wait_held ? park_data_rec_i.op.wait_idx : data_idx;

  hdc_wait_wake #(
      .VB_ENTRIES(VB_ENTRIES)
  ) u_wake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .park_i         (park_q),
      .stage5_park_i  (park_i),
      .stage5_trk_i   (park_i_rec.wake_trk),
      .insert_i       (insert_valid_q),
      .insert_idx_i   (insert_idx_q),
      .insert_reason_i(insert_rec_q.reason),
      .insert_trk_i   (insert_rec_q.wake_trk),
      .data_i         (park_data_i),
      .data_idx_i     (park_data_target),
      .data_reason_i  (park_data_rec_i.reason),
      .trk_busy_i     (trk_busy_i),
      .trk_room_i     (trk_room_i),
      .trk_any_free_i (trk_any_free_i),
      .dirty_grant_i  (dirty_grant_i),
      .notice_grant_i (notice_grant_i),
      .lb_room_i      (lb_room_i),
      .vb_view_i      (vb_view_i),
      .awake_o        (awake_q)
  );

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      eligible[entry] = valid[entry] && !flight[entry] && awake_q[entry] &&
          (!pred_valid[entry] || may_pass[entry]);
    end
  end

  // SELF-SNOOP PASSING
  // A parked self-snoop is offered ahead of the entries of its line once the
  // oldest of them waits for a bank resource that no operation of the line
  // holds (a free tracker, a way of the set, a victim grant or a line buffer)
  // and none is in flight. A wait on a tracker or victim entry of the line, or
  // on order, holds the self-snoop back. The others wait behind the oldest in
  // line order, and the self-snoop passes them all. An entry whose
  // predecessor has gone but whose link has not yet dropped is not taken for
  // the oldest, which only delays the pass. The decision reads registered
  // state only. An entry ahead that is on offer now may be taken before the
  // self-snoop's own offer, so the self-snoop waits a round.
  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      bank_wait[entry] = valid[entry] && !flight[entry] && bank_wait_q[entry];
      head_wait[entry] = bank_wait[entry] && !pred_valid[entry];
      pass_block[entry] = valid[entry] &&
          (flight[entry] || (!pred_valid[entry] && !bank_wait[entry]));
    end
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      self_snoop[entry] = park_q[entry].op.kind == BOP_SELF_SNOOP;
    end
  end

  // RELEASE
  // The entry offered to the arbiter is chosen a cycle ahead, searching round
  // from the one after the current offer. When the offer is taken and the
  // search finds the same entry again, nothing is offered for a cycle. Nothing
  // is offered either after a replaying reader is linked, because the entry
  // chosen may be one it was linked ahead of.
  always_comb begin
    entry_mask_t upper;
    upper = eligible & ~((entry_mask_t'(1) << (offer_idx_q + wait_idx_t'(1))) - entry_mask_t'(1));
    offer_next_valid = |eligible;
    offer_next = (|upper) ? first_index(upper) : first_index(eligible);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_again_q <= 1'b0;
      taken_q <= 1'b0;
      relinked_q <= 1'b0;
      offer_idx_q <= '0;
    end else begin
      offer_valid_q <= offer_next_valid;
      offer_again_q <= offer_next == offer_idx_q;
      taken_q <= release_take_i;
      relinked_q <= data_new;
      if (offer_next_valid) begin
        offer_idx_q <= offer_next;
      end
    end
  end

  always_comb begin
    release_valid_o = offer_valid_q && !(taken_q && offer_again_q) && !relinked_q;
    release_op_o = park_q[offer_idx_q].op;
    release_op_o.cls = OPC_WAIT;
    release_op_o.wait_held = 1'b1;
    release_op_o.wait_idx = offer_idx_q;
    release_op_o.wait_res = 1'b0;
    release_op_o.rsp_res = 1'b0;
  end

  // LINE ORDER SETS
  // Each entry keeps the set of entries ahead of it in its line, so that a
  // self-snoop can see what every one of them waits for.
  hdc_wait_order u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (valid),
      .replayed_i        (replayed_q),
      .freeing_i         (freeing),
      .freed_i           (stage5_free_q),
      .park_new_i        (park_new),
      .insert_idx_i      (insert_idx_q),
      .insert_pred_live_i(park_pred_live),
      .insert_data_link_i(data_link),
      .insert_pred_i     (insert_pred_q),
      .insert_data_idx_i (insert_data_idx_q),
      .insert_same_line_i(park_same_line),
      .data_new_i        (data_new),
      .data_idx_i        (data_idx),
      .data_line_i       (data_line),
      .data_younger_o    (data_younger),
      .data_relink_o     (data_relink),
      .data_pred_valid_o (data_pred_valid),
      .data_pred_o       (data_pred),
      .self_snoop_i      (self_snoop),
      .head_wait_i       (head_wait),
      .pass_block_i      (pass_block),
      .offer_valid_i     (offer_valid_q),
      .offer_idx_i       (offer_idx_q),
      .pass_ready_o      (pass_ready),
      .may_pass_o        (may_pass),
      .ahead_o           (ahead)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      leave_q <= 1'b0;
      leave_idx_q <= '0;
      leave_mask_q <= '0;
    end else begin
      leave_q <= free_i && passed_q[free_idx_i];
      leave_idx_q <= free_idx_i;
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        leave_mask_q[entry] <= free_i && free_idx_i == wait_idx_t'(entry) && passed_q[entry];
      end
      if (release_take_i) begin
        passed_q[offer_idx_q] <= pred_valid[offer_idx_q];
      end
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (freeing[entry] || (data_relink[entry] && data_new)) begin
          passed_q[entry] <= 1'b0;
        end
      end
      if (insert_valid_q) begin
        passed_q[insert_idx_q] <= 1'b0;
      end
      if (park_data_i) begin
        passed_q[park_data_target] <= 1'b0;
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      flight_q <= '0;
      pred_valid_q <= '0;
      tail_q <= '0;
      replayed_q <= '0;
      pred_q <= '0;
      park_q <= '0;
      bank_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (stage5_free_q[entry]) begin
          valid_q[entry]  <= 1'b0;
          flight_q[entry] <= 1'b0;
          tail_q[entry]   <= 1'b0;
        end
      end
      if (release_take_i) begin
        flight_q[offer_idx_q] <= 1'b1;
      end

      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (leave_tail && leave_pred_hit[entry]) begin
          tail_q[entry] <= 1'b1;
        end
        pred_valid_q[entry] <= link_valid[entry];
        pred_q[entry] <= link[entry];
      end

      if (insert_valid_q) begin
        bank_wait_q[insert_idx_q] <= wait_for_bank(insert_rec_q.reason);
        if (insert_held_q) begin
          flight_q[insert_idx_q] <= 1'b0;
          park_q[insert_idx_q]   <= insert_rec_q;
        end else begin
          valid_q[insert_idx_q] <= 1'b1;
          flight_q[insert_idx_q] <= 1'b0;
          tail_q[insert_idx_q] <= 1'b1;
          park_q[insert_idx_q] <= insert_rec_q;
          replayed_q[insert_idx_q] <= 1'b0;
          pred_q[insert_idx_q] <= park_pred;
          pred_valid_q[insert_idx_q] <= park_pred_live;
          for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
            if (park_pred_live && park_hit[entry]) begin
              tail_q[entry] <= 1'b0;
            end
          end
          if (data_new && park_same_line && (!park_pred_live || |(park_hit & replayed_q))) begin
            pred_q[insert_idx_q] <= data_idx;
            pred_valid_q[insert_idx_q] <= 1'b1;
          end
        end
      end

      if (park_data_i) begin
        bank_wait_q[park_data_target] <= 1'b0;
        if (park_data_rec_i.op.wait_held) begin
          flight_q[park_data_rec_i.op.wait_idx]   <= 1'b0;
          replayed_q[park_data_rec_i.op.wait_idx] <= 1'b1;
          park_q[park_data_rec_i.op.wait_idx]     <= park_data_rec_i;
        end else begin
          valid_q[data_idx] <= 1'b1;
          flight_q[data_idx] <= 1'b0;
          replayed_q[data_idx] <= 1'b1;
          tail_q[data_idx] <= !(|data_younger) && !park_same_line;
          park_q[data_idx] <= park_data_rec_i;
          pred_q[data_idx] <= data_pred;
          pred_valid_q[data_idx] <= data_pred_valid;
          if (data_pred_valid && !(|data_younger)) begin
            tail_q[data_pred] <= 1'b0;
          end
          for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
            if (data_relink[entry]) begin
              pred_q[entry] <= data_idx;
              pred_valid_q[entry] <= 1'b1;
            end
          end
        end
      end

      // Frees are applied last, so that the data-stage free is the last gate.
      // The writes above never set a flag of a freed entry, because an insert
      // or replay into a new entry takes a free one. The tail moves before the
      // frees, so a predecessor that leaves too is not left as a tail.
      for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
        if (freeing[entry]) begin
          valid_q[entry]  <= 1'b0;
          flight_q[entry] <= 1'b0;
          tail_q[entry]   <= 1'b0;
        end
      end
    end
  end

  // CHECKS
  `HDC_ASSERT(never_overflow_a, int'(used_o) <= int'(WAIT_ENTRIES))
  `HDC_ASSERT_NEVER(park_full_a, park_i && !park_i_rec.op.wait_held && !new_valid)
  `HDC_ASSERT_NEVER(park_data_full_a,
                    park_data_i && !park_data_rec_i.op.wait_held && !data_idx_valid)
  `HDC_ASSERT_NEVER(park_unreserved_a,
                    park_i && !park_i_rec.op.wait_held && !park_i_rec.op.wait_res)
  `HDC_ASSERT_NEVER(reserve_full_a, reserve_i && int'(used_o) >= int'(WAIT_ENTRIES))
  `HDC_ASSERT_NEVER(release_take_idle_a, release_take_i && !release_valid_o)
  `HDC_ASSERT_NEVER(
      release_stale_a,
      release_valid_o && !(valid[offer_idx_q] && !flight[offer_idx_q] && (!pred_valid[offer_idx_q] || pass_ready[offer_idx_q])))
  `HDC_ASSERT(one_tail_per_line_a, $onehot0(lookup_tails))
  `HDC_ASSERT_NEVER(data_free_on_replay_a, data_new && free_data_i)
  `HDC_ASSERT_NEVER(insert_on_stage5_free_a, insert_valid_q && stage5_free_q[insert_idx_q])
  `HDC_ASSERT_NEVER(
      write_on_free_a,
      (insert_valid_q && freeing[insert_idx_q]) || (park_data_i && freeing[park_data_target]))
  // A new reader passed stage 5 with no live entry of its line, so an entry
  // younger than it cannot have been released yet when it replays.
  `HDC_ASSERT_NEVER(replay_beside_younger_free_a,
                    data_new && free_now_o && data_younger[free_idx_i])
  `HDC_ASSERT_NEVER(
      free_behind_a,
      (free_i && pred_valid[free_idx_i] && !passed_q[free_idx_i]) || (free_data_i && pred_valid[free_data_idx_i]))
  `HDC_ASSERT_NEVER(
      pass_kind_a,
      release_take_i && pred_valid[offer_idx_q] && park_q[offer_idx_q].op.kind != BOP_SELF_SNOOP)
  `HDC_ASSERT_NEVER(
      pass_order_a,
      release_take_i && pred_valid[offer_idx_q] && !(|(ahead[offer_idx_q] & head_wait)))
  `HDC_COVER(pass_taken_c, release_take_i && pred_valid[offer_idx_q])

  // A self-snoop never parks for a bank resource itself, and once the oldest
  // entry of its line waits for one with nothing of the line in flight it is
  // awake and may pass, unless an entry ahead is on offer.
`ifndef SYNTHESIS
  logic [WAIT_ENTRIES-1:0] pass_owed;
  logic [WAIT_ENTRIES-1:0] way_head;
  logic [WAIT_ENTRIES-1:0] bank_wait_bad;
  logic                    park_bank_reason;

  assign park_bank_reason = wait_for_bank(park_i_rec.reason);

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      bank_wait_bad[entry] = valid[entry] &&
          bank_wait_q[entry] != wait_for_bank(park_q[entry].reason);
      pass_owed[entry] = valid[entry] && !flight[entry] && pred_valid[entry] &&
          park_q[entry].op.kind == BOP_SELF_SNOOP && park_q[entry].reason == WAIT_READY &&
          $onehot(ahead[entry] & valid & ~pred_valid) && |(ahead[entry] & head_wait) &&
          !(|(ahead[entry] & valid & flight)) && !(offer_valid_q && ahead[entry][offer_idx_q]);
      way_head[entry] = head_wait[entry] && park_q[entry].reason == WAIT_WAY;
    end
  end

  `HDC_ASSERT_NEVER(self_snoop_bank_wait_a,
                    park_i && park_i_rec.op.kind == BOP_SELF_SNOOP && park_bank_reason)
  `HDC_ASSERT(bank_wait_reason_a, !(|bank_wait_bad))
  `HDC_ASSERT_NEVER(pass_withheld_a, |(pass_owed & ~(awake_q & may_pass)))
  `HDC_COVER(pass_over_way_c,
             release_take_i && pred_valid[offer_idx_q] && |(ahead[offer_idx_q] & way_head))
`endif
  `HDC_COVER(pass_spliced_c, leave_q && tail[leave_idx_q] && pred_valid[leave_idx_q])
  `HDC_ASSERT_NEVER(leave_twice_a, leave_q && free_i && free_idx_i == leave_idx_q)
  `HDC_COVER(pass_held_by_offer_c,
             |(valid & ~flight & awake_q & pred_valid & pass_ready & ~may_pass))
  `HDC_ASSERT_NEVER(free_idle_a, free_i && !(valid[free_idx_i] && flight[free_idx_i]))
  `HDC_ASSERT_NEVER(
      park_held_idle_a,
      park_i && park_i_rec.op.wait_held && !(valid[park_i_rec.op.wait_idx] && flight[park_i_rec.op.wait_idx]))
  `HDC_ASSERT_NEVER(insert_taken_a, insert_valid_q && !insert_held_q && valid[insert_idx_q])
  `HDC_ASSERT_NEVER(
      insert_held_idle_a,
      insert_valid_q && insert_held_q && !(valid[insert_idx_q] && flight[insert_idx_q]))
  `HDC_ASSERT_NEVER(park_unclaimed_a, park_i && !park_i_rec.op.wait_held && !park_claim_i)
  `HDC_ASSERT_NEVER(data_on_insert_a, data_new && insert_mask_q[data_idx])
  `HDC_ASSERT_NEVER(data_on_park_a, data_new && park_claim_i && data_idx == new_idx)
  `HDC_COVER(
      free_meets_replay_c,
      data_new && free_now_o && valid[free_idx_i] && park_q[free_idx_i].op.req.addr == park_data_rec_i.op.req.addr)
  `HDC_ASSERT_NEVER(
      free_meets_insert_link_a,
      park_new && insert_data_q && free_now_o && free_idx_i == first_pred && first_pred_live)
  `HDC_ASSERT_NEVER(replay_lost_a, insert_data_q && park_new && !valid[insert_data_idx_q])
  `HDC_COVER(insert_behind_replay_c, park_new && data_link)
  `HDC_COVER(insert_with_replay_c, park_new && data_new && park_same_line)
  `HDC_ASSERT_NEVER(leave_meets_insert_a, leave_q && insert_valid_q)
  `HDC_COVER(park_pred_left_c, park_i && capture_pred_sub && park_pred_valid_i)
  `HDC_COVER(insert_pred_freed_c, park_new && insert_pred_valid_q && !first_pred_live)
  `HDC_COVER(
      insert_pred_freeing_c,
      park_new && first_pred_live && (freeing[first_pred] || (free_i && stage5_hit[first_pred])))
  `HDC_COVER(insert_while_full_c, insert_valid_q && !insert_held_q && !new_valid)

  // The predecessor of an entry is in its set. The replay order reads the
  // sets in place of the links, so each set must be exactly its predecessor's
  // set and the predecessor, and the replayed readers of a line must come
  // first in it.
`ifndef SYNTHESIS
  logic [WAIT_ENTRIES-1:0] ahead_bad;
  logic [WAIT_ENTRIES-1:0] chain_bad;
  logic [WAIT_ENTRIES-1:0] prefix_bad;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      logic linked;
      linked = valid[entry] && pred_valid[entry] && valid[pred_q[entry]];
      ahead_bad[entry] = linked && !ahead[entry][pred_q[entry]];
      chain_bad[entry] = linked &&
          ahead[entry] != (ahead[pred_q[entry]] | (entry_mask_t'(1) << pred_q[entry]));
      prefix_bad[entry] = linked && replayed_q[entry] && !replayed_q[pred_q[entry]];
    end
  end

  `HDC_ASSERT(ahead_consistent_a, !(|ahead_bad))
  `HDC_ASSERT(ahead_chain_a, !(|chain_bad))
  `HDC_ASSERT(replay_prefix_a, !(|prefix_bad))

  // A passing self-snoop has exactly one oldest entry ahead of it
  logic offer_one_head;

  assign offer_one_head = $onehot(ahead[offer_idx_q] & ~pred_valid);

  `HDC_ASSERT_NEVER(pass_two_heads_a, release_take_i && pred_valid[offer_idx_q] && !offer_one_head)
`endif

endmodule
