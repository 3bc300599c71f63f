// Data stages and wait buffer against their copy whose data-stage parks claim a response slot.

module hdc_park_data_equiv
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam int unsigned VB_ENTRIES = 32,
    localparam int unsigned COUNT_W = $clog2(WAIT_ENTRIES + 1)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   contain_i,
    input data_op_t                                               data_op_i,
    input line_data_t                                             array_data_i,
    input granule_mask_t                                          array_corrected_i,
    input granule_mask_t                                          array_uncorrectable_i,
    input logic          [  GRANULES-1:0][GRANULE_CHECK_BITS-1:0] array_syndrome_i,
    input line_data_t                                             lb_rsp_data_i,
    input logic                                                   lb_rsp_poison_i,
    input logic                                                   fix_take_i,
    input logic                                                   fix_back_i,
    input logic                                                   fix_done_i,
    input fix_idx_t                                               fix_idx_i,
    input logic                                                   reserve_i,
    input logic                                                   unreserve_late_i,
    input logic                                                   unreserve_data_i,
    input line_addr_t                                             lookup_line_i,
    input logic                                                   park_i,
    input wait_park_t                                             park_i_rec,
    input logic                                                   park_pred_valid_i,
    input wait_idx_t                                              park_pred_i,
    input logic                                                   free_i,
    input wait_idx_t                                              free_idx_i,
    input logic                                                   free_data_i,
    input wait_idx_t                                              free_data_idx_i,
    input logic                                                   release_take_i,
    input logic          [  TRACKERS-1:0]                         trk_busy_i,
    input logic                                                   trk_room_i,
    input logic                                                   trk_any_free_i,
    input logic                                                   dirty_grant_i,
    input logic                                                   notice_grant_i,
    input logic                                                   lb_room_i,
    input vb_view_t      [VB_ENTRIES-1:0]                         vb_view_i
);
  data_op_t gold_dt2_o, mutant_dt2_o;
  logic [DATA_STAGES-1:0] gold_data_read_o, mutant_data_read_o;
  line_addr_t [DATA_STAGES-1:0] gold_data_line_o, mutant_data_line_o;
  logic gold_old_fill_o, mutant_old_fill_o;
  logic gold_old_poison_o, mutant_old_poison_o;
  logic gold_old_done_o, mutant_old_done_o;
  logic gold_cancel_o, mutant_cancel_o;
  logic gold_lb_release_o, mutant_lb_release_o;
  logic gold_park_data_o, mutant_park_data_o;
  logic gold_park_data_held_o, mutant_park_data_held_o;
  logic gold_unreserve_wait_data_o, mutant_unreserve_wait_data_o;
  logic gold_free_wait_data_o, mutant_free_wait_data_o;
  logic gold_rsp_push_o, mutant_rsp_push_o;
  logic gold_rsp_poison_o, mutant_rsp_poison_o;
  line_data_t gold_rsp_data_o, mutant_rsp_data_o;
  logic gold_fix_valid_o, mutant_fix_valid_o;
  bank_op_t gold_fix_op_o, mutant_fix_op_o;
  logic [FIXUPS-1:0] gold_mark_valid_o, mutant_mark_valid_o;
  line_addr_t [FIXUPS-1:0] gold_mark_line_o, mutant_mark_line_o;
  logic gold_mark_room_o, mutant_mark_room_o;
  logic gold_snp_data_valid_o, mutant_snp_data_valid_o;
  snp_data_t gold_snp_data_o, mutant_snp_data_o;
  logic gold_ss_data_valid_o, mutant_ss_data_valid_o;
  ss_data_t gold_ss_data_o, mutant_ss_data_o;
  logic gold_scrub_done_o, mutant_scrub_done_o;
  logic gold_vb_data_valid_o, mutant_vb_data_valid_o;
  vb_data_t gold_vb_data_o, mutant_vb_data_o;
  err_event_t gold_err_data_o, mutant_err_data_o;
  logic gold_port_room_o, mutant_port_room_o;
  logic gold_ss_room_o, mutant_ss_room_o;
  logic gold_maint_room_o, mutant_maint_room_o;
  logic gold_lookup_valid_o, mutant_lookup_valid_o;
  wait_idx_t gold_lookup_tail_o, mutant_lookup_tail_o;
  logic gold_lookup_pass_o, mutant_lookup_pass_o;
  wait_idx_t gold_park_idx_o, mutant_park_idx_o;
  wait_idx_t gold_park_data_idx_o, mutant_park_data_idx_o;
  logic [WAIT_ENTRIES-1:0] gold_pred_valid_o, mutant_pred_valid_o;
  logic [WAIT_ENTRIES-1:0] gold_replayed_o, mutant_replayed_o;
  logic gold_free_now_o, mutant_free_now_o;
  logic gold_leave_o, mutant_leave_o;
  wait_idx_t gold_leave_idx_o, mutant_leave_idx_o;
  logic gold_leave_pred_valid_o, mutant_leave_pred_valid_o;
  wait_idx_t gold_leave_pred_o, mutant_leave_pred_o;
  logic gold_release_valid_o, mutant_release_valid_o;
  bank_op_t gold_release_op_o, mutant_release_op_o;
  logic [COUNT_W-1:0] gold_used_o, mutant_used_o;

  hdc_park_data_chain #(
      .MUTANT(1'b0)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .contain_i(contain_i),
      .data_op_i(data_op_i),
      .array_data_i(array_data_i),
      .array_corrected_i(array_corrected_i),
      .array_uncorrectable_i(array_uncorrectable_i),
      .array_syndrome_i(array_syndrome_i),
      .lb_rsp_data_i(lb_rsp_data_i),
      .lb_rsp_poison_i(lb_rsp_poison_i),
      .fix_take_i(fix_take_i),
      .fix_back_i(fix_back_i),
      .fix_done_i(fix_done_i),
      .fix_idx_i(fix_idx_i),
      .reserve_i(reserve_i),
      .unreserve_late_i(unreserve_late_i),
      .unreserve_data_i(unreserve_data_i),
      .lookup_line_i(lookup_line_i),
      .park_i(park_i),
      .park_i_rec(park_i_rec),
      .park_pred_valid_i(park_pred_valid_i),
      .park_pred_i(park_pred_i),
      .free_i(free_i),
      .free_idx_i(free_idx_i),
      .free_data_i(free_data_i),
      .free_data_idx_i(free_data_idx_i),
      .release_take_i(release_take_i),
      .trk_busy_i(trk_busy_i),
      .trk_room_i(trk_room_i),
      .trk_any_free_i(trk_any_free_i),
      .dirty_grant_i(dirty_grant_i),
      .notice_grant_i(notice_grant_i),
      .lb_room_i(lb_room_i),
      .vb_view_i(vb_view_i),
      .dt2_o(gold_dt2_o),
      .data_read_o(gold_data_read_o),
      .data_line_o(gold_data_line_o),
      .old_fill_o(gold_old_fill_o),
      .old_poison_o(gold_old_poison_o),
      .old_done_o(gold_old_done_o),
      .cancel_o(gold_cancel_o),
      .lb_release_o(gold_lb_release_o),
      .park_data_o(gold_park_data_o),
      .park_data_held_o(gold_park_data_held_o),
      .unreserve_wait_data_o(gold_unreserve_wait_data_o),
      .free_wait_data_o(gold_free_wait_data_o),
      .rsp_push_o(gold_rsp_push_o),
      .rsp_poison_o(gold_rsp_poison_o),
      .rsp_data_o(gold_rsp_data_o),
      .fix_valid_o(gold_fix_valid_o),
      .fix_op_o(gold_fix_op_o),
      .mark_valid_o(gold_mark_valid_o),
      .mark_line_o(gold_mark_line_o),
      .mark_room_o(gold_mark_room_o),
      .snp_data_valid_o(gold_snp_data_valid_o),
      .snp_data_o(gold_snp_data_o),
      .ss_data_valid_o(gold_ss_data_valid_o),
      .ss_data_o(gold_ss_data_o),
      .scrub_done_o(gold_scrub_done_o),
      .vb_data_valid_o(gold_vb_data_valid_o),
      .vb_data_o(gold_vb_data_o),
      .err_data_o(gold_err_data_o),
      .port_room_o(gold_port_room_o),
      .ss_room_o(gold_ss_room_o),
      .maint_room_o(gold_maint_room_o),
      .lookup_valid_o(gold_lookup_valid_o),
      .lookup_tail_o(gold_lookup_tail_o),
      .lookup_pass_o(gold_lookup_pass_o),
      .park_idx_o(gold_park_idx_o),
      .park_data_idx_o(gold_park_data_idx_o),
      .pred_valid_o(gold_pred_valid_o),
      .replayed_o(gold_replayed_o),
      .free_now_o(gold_free_now_o),
      .leave_o(gold_leave_o),
      .leave_idx_o(gold_leave_idx_o),
      .leave_pred_valid_o(gold_leave_pred_valid_o),
      .leave_pred_o(gold_leave_pred_o),
      .release_valid_o(gold_release_valid_o),
      .release_op_o(gold_release_op_o),
      .used_o(gold_used_o)
  );

  hdc_park_data_chain #(
      .MUTANT(1'b1)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .contain_i(contain_i),
      .data_op_i(data_op_i),
      .array_data_i(array_data_i),
      .array_corrected_i(array_corrected_i),
      .array_uncorrectable_i(array_uncorrectable_i),
      .array_syndrome_i(array_syndrome_i),
      .lb_rsp_data_i(lb_rsp_data_i),
      .lb_rsp_poison_i(lb_rsp_poison_i),
      .fix_take_i(fix_take_i),
      .fix_back_i(fix_back_i),
      .fix_done_i(fix_done_i),
      .fix_idx_i(fix_idx_i),
      .reserve_i(reserve_i),
      .unreserve_late_i(unreserve_late_i),
      .unreserve_data_i(unreserve_data_i),
      .lookup_line_i(lookup_line_i),
      .park_i(park_i),
      .park_i_rec(park_i_rec),
      .park_pred_valid_i(park_pred_valid_i),
      .park_pred_i(park_pred_i),
      .free_i(free_i),
      .free_idx_i(free_idx_i),
      .free_data_i(free_data_i),
      .free_data_idx_i(free_data_idx_i),
      .release_take_i(release_take_i),
      .trk_busy_i(trk_busy_i),
      .trk_room_i(trk_room_i),
      .trk_any_free_i(trk_any_free_i),
      .dirty_grant_i(dirty_grant_i),
      .notice_grant_i(notice_grant_i),
      .lb_room_i(lb_room_i),
      .vb_view_i(vb_view_i),
      .dt2_o(mutant_dt2_o),
      .data_read_o(mutant_data_read_o),
      .data_line_o(mutant_data_line_o),
      .old_fill_o(mutant_old_fill_o),
      .old_poison_o(mutant_old_poison_o),
      .old_done_o(mutant_old_done_o),
      .cancel_o(mutant_cancel_o),
      .lb_release_o(mutant_lb_release_o),
      .park_data_o(mutant_park_data_o),
      .park_data_held_o(mutant_park_data_held_o),
      .unreserve_wait_data_o(mutant_unreserve_wait_data_o),
      .free_wait_data_o(mutant_free_wait_data_o),
      .rsp_push_o(mutant_rsp_push_o),
      .rsp_poison_o(mutant_rsp_poison_o),
      .rsp_data_o(mutant_rsp_data_o),
      .fix_valid_o(mutant_fix_valid_o),
      .fix_op_o(mutant_fix_op_o),
      .mark_valid_o(mutant_mark_valid_o),
      .mark_line_o(mutant_mark_line_o),
      .mark_room_o(mutant_mark_room_o),
      .snp_data_valid_o(mutant_snp_data_valid_o),
      .snp_data_o(mutant_snp_data_o),
      .ss_data_valid_o(mutant_ss_data_valid_o),
      .ss_data_o(mutant_ss_data_o),
      .scrub_done_o(mutant_scrub_done_o),
      .vb_data_valid_o(mutant_vb_data_valid_o),
      .vb_data_o(mutant_vb_data_o),
      .err_data_o(mutant_err_data_o),
      .port_room_o(mutant_port_room_o),
      .ss_room_o(mutant_ss_room_o),
      .maint_room_o(mutant_maint_room_o),
      .lookup_valid_o(mutant_lookup_valid_o),
      .lookup_tail_o(mutant_lookup_tail_o),
      .lookup_pass_o(mutant_lookup_pass_o),
      .park_idx_o(mutant_park_idx_o),
      .park_data_idx_o(mutant_park_data_idx_o),
      .pred_valid_o(mutant_pred_valid_o),
      .replayed_o(mutant_replayed_o),
      .free_now_o(mutant_free_now_o),
      .leave_o(mutant_leave_o),
      .leave_idx_o(mutant_leave_idx_o),
      .leave_pred_valid_o(mutant_leave_pred_valid_o),
      .leave_pred_o(mutant_leave_pred_o),
      .release_valid_o(mutant_release_valid_o),
      .release_op_o(mutant_release_op_o),
      .used_o(mutant_used_o)
  );

  // RESET FIRST
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // OUTPUTS
  always_comb begin
    if (started_q && rst_ni) begin
      assert (!(gold_dt2_o.valid) || gold_dt2_o == mutant_dt2_o);
      assert (gold_data_read_o == mutant_data_read_o);
      for (int stage = 0; stage < DATA_STAGES; stage++) begin
        assert (!gold_data_read_o[stage] || gold_data_line_o[stage] == mutant_data_line_o[stage]);
      end
      assert (gold_old_fill_o == mutant_old_fill_o);
      assert (!(gold_old_fill_o) || gold_old_poison_o == mutant_old_poison_o);
      assert (gold_old_done_o == mutant_old_done_o);
      assert (gold_cancel_o == mutant_cancel_o);
      assert (gold_lb_release_o == mutant_lb_release_o);
      assert (gold_park_data_o == mutant_park_data_o);
      assert (gold_park_data_held_o == mutant_park_data_held_o);
      assert (gold_unreserve_wait_data_o == mutant_unreserve_wait_data_o);
      assert (gold_free_wait_data_o == mutant_free_wait_data_o);
      assert (gold_rsp_push_o == mutant_rsp_push_o);
      assert (!(gold_rsp_push_o) || gold_rsp_poison_o == mutant_rsp_poison_o);
      assert (!(gold_rsp_push_o) || gold_rsp_data_o == mutant_rsp_data_o);
      assert (gold_fix_valid_o == mutant_fix_valid_o);
      assert (!(gold_fix_valid_o) || gold_fix_op_o == mutant_fix_op_o);
      assert (gold_mark_valid_o == mutant_mark_valid_o);
      for (int fix = 0; fix < FIXUPS; fix++) begin
        assert (!gold_mark_valid_o[fix] || gold_mark_line_o[fix] == mutant_mark_line_o[fix]);
      end
      assert (gold_mark_room_o == mutant_mark_room_o);
      assert (gold_snp_data_valid_o == mutant_snp_data_valid_o);
      assert (!(gold_snp_data_valid_o) || gold_snp_data_o == mutant_snp_data_o);
      assert (gold_ss_data_valid_o == mutant_ss_data_valid_o);
      assert (!(gold_ss_data_valid_o) || gold_ss_data_o == mutant_ss_data_o);
      assert (gold_scrub_done_o == mutant_scrub_done_o);
      assert (gold_vb_data_valid_o == mutant_vb_data_valid_o);
      assert (!(gold_vb_data_valid_o) || gold_vb_data_o == mutant_vb_data_o);
      assert (!(gold_err_data_o.valid) || gold_err_data_o == mutant_err_data_o);
      assert (gold_port_room_o == mutant_port_room_o);
      assert (gold_ss_room_o == mutant_ss_room_o);
      assert (gold_maint_room_o == mutant_maint_room_o);
      assert (gold_lookup_valid_o == mutant_lookup_valid_o);
      assert (!(gold_lookup_valid_o) || gold_lookup_tail_o == mutant_lookup_tail_o);
      assert (gold_lookup_pass_o == mutant_lookup_pass_o);
      assert (gold_park_idx_o == mutant_park_idx_o);
      assert (gold_park_data_idx_o == mutant_park_data_idx_o);
      assert (gold_pred_valid_o == mutant_pred_valid_o);
      assert (gold_replayed_o == mutant_replayed_o);
      assert (gold_free_now_o == mutant_free_now_o);
      assert (gold_leave_o == mutant_leave_o);
      assert (!(gold_leave_o) || gold_leave_idx_o == mutant_leave_idx_o);
      assert (!(gold_leave_o) || gold_leave_pred_valid_o == mutant_leave_pred_valid_o);
      assert (!(gold_leave_o && gold_leave_pred_valid_o) || gold_leave_pred_o == mutant_leave_pred_o);
      assert (gold_release_valid_o == mutant_release_valid_o);
      assert (!(gold_release_valid_o) || gold_release_op_o == mutant_release_op_o);
      assert (gold_used_o == mutant_used_o);
    end
  end

  // INDUCTIVE INVARIANT
  // Both copies start from the same state, which holds for the rows and data
  // registers that reset leaves alone, and keep every register equal except the
  // response flag of a wait-buffer record or of the park register, which the
  // release clears.
  `define HDC_SAME(name, gold, mutant) \
  always_comb begin \
    if (!started_q) assume (gold == mutant); \
    else assert (gold == mutant); \
  end

  `HDC_SAME(dt1, u_gold.g_gold.u_data_path.dt1_q, u_mutant.g_mutant.u_data_path.dt1_q)
  `HDC_SAME(dt2, u_gold.g_gold.u_data_path.dt2_q, u_mutant.g_mutant.u_data_path.dt2_q)
  `HDC_SAME(fix_issued, u_gold.g_gold.u_data_path.fix_issued_q,
            u_mutant.g_mutant.u_data_path.fix_issued_q)
  `HDC_SAME(fix_lb, u_gold.g_gold.u_data_path.fix_lb_q, u_mutant.g_mutant.u_data_path.fix_lb_q)
  `HDC_SAME(fix_line, u_gold.g_gold.u_data_path.fix_line_q,
            u_mutant.g_mutant.u_data_path.fix_line_q)
  `HDC_SAME(fix_poison, u_gold.g_gold.u_data_path.fix_poison_q,
            u_mutant.g_mutant.u_data_path.fix_poison_q)
  `HDC_SAME(fix_rewrite, u_gold.g_gold.u_data_path.fix_rewrite_q,
            u_mutant.g_mutant.u_data_path.fix_rewrite_q)
  `HDC_SAME(fix_valid, u_gold.g_gold.u_data_path.fix_valid_q,
            u_mutant.g_mutant.u_data_path.fix_valid_q)
  `HDC_SAME(fix_way, u_gold.g_gold.u_data_path.fix_way_q, u_mutant.g_mutant.u_data_path.fix_way_q)
  `HDC_SAME(wait_ahead, u_gold.u_wait_buf.u_order.ahead_q,
            u_mutant.u_wait_buf.u_order.ahead_q)
  `HDC_SAME(wait_awake, u_gold.u_wait_buf.u_wake.awake_q,
            u_mutant.u_wait_buf.u_wake.awake_q)
  `HDC_SAME(wait_trk_busy, u_gold.u_wait_buf.u_wake.trk_busy_q,
            u_mutant.u_wait_buf.u_wake.trk_busy_q)
  `HDC_SAME(wait_insert_let_go, u_gold.u_wait_buf.u_wake.insert_let_go_q,
            u_mutant.u_wait_buf.u_wake.insert_let_go_q)
  `HDC_SAME(wait_bank_wait, u_gold.u_wait_buf.bank_wait_q, u_mutant.u_wait_buf.bank_wait_q)
  `HDC_SAME(wait_flight, u_gold.u_wait_buf.flight_q, u_mutant.u_wait_buf.flight_q)
  `HDC_SAME(wait_leave_idx, u_gold.u_wait_buf.leave_idx_q, u_mutant.u_wait_buf.leave_idx_q)
  `HDC_SAME(wait_leave, u_gold.u_wait_buf.leave_q, u_mutant.u_wait_buf.leave_q)
  `HDC_SAME(wait_offer_again, u_gold.u_wait_buf.offer_again_q, u_mutant.u_wait_buf.offer_again_q)
  `HDC_SAME(wait_offer_idx, u_gold.u_wait_buf.offer_idx_q, u_mutant.u_wait_buf.offer_idx_q)
  `HDC_SAME(wait_offer_valid, u_gold.u_wait_buf.offer_valid_q, u_mutant.u_wait_buf.offer_valid_q)
  `HDC_SAME(wait_passed, u_gold.u_wait_buf.passed_q, u_mutant.u_wait_buf.passed_q)
  `HDC_SAME(wait_pred, u_gold.u_wait_buf.pred_q, u_mutant.u_wait_buf.pred_q)
  `HDC_SAME(wait_pred_valid, u_gold.u_wait_buf.pred_valid_q, u_mutant.u_wait_buf.pred_valid_q)
  `HDC_SAME(wait_relinked, u_gold.u_wait_buf.relinked_q, u_mutant.u_wait_buf.relinked_q)
  `HDC_SAME(wait_replayed, u_gold.u_wait_buf.replayed_q, u_mutant.u_wait_buf.replayed_q)
  `HDC_SAME(wait_reserved, u_gold.u_wait_buf.reserved_q, u_mutant.u_wait_buf.reserved_q)
  `HDC_SAME(wait_tail, u_gold.u_wait_buf.tail_q, u_mutant.u_wait_buf.tail_q)
  `HDC_SAME(wait_taken, u_gold.u_wait_buf.taken_q, u_mutant.u_wait_buf.taken_q)
  `HDC_SAME(wait_valid, u_gold.u_wait_buf.valid_q, u_mutant.u_wait_buf.valid_q)
  `HDC_SAME(wait_leave_mask, u_gold.u_wait_buf.leave_mask_q, u_mutant.u_wait_buf.leave_mask_q)
  `HDC_SAME(wait_stage5_free, u_gold.u_wait_buf.stage5_free_q, u_mutant.u_wait_buf.stage5_free_q)
  `HDC_SAME(wait_link_drop, u_gold.u_wait_buf.link_drop_q, u_mutant.u_wait_buf.link_drop_q)
  `HDC_SAME(insert_valid, u_gold.u_wait_buf.insert_valid_q, u_mutant.u_wait_buf.insert_valid_q)
  `HDC_SAME(insert_held, u_gold.u_wait_buf.insert_held_q, u_mutant.u_wait_buf.insert_held_q)
  `HDC_SAME(insert_mask, u_gold.u_wait_buf.insert_mask_q, u_mutant.u_wait_buf.insert_mask_q)
  `HDC_SAME(insert_idx, u_gold.u_wait_buf.insert_idx_q, u_mutant.u_wait_buf.insert_idx_q)
  `HDC_SAME(insert_pred_valid, u_gold.u_wait_buf.insert_pred_valid_q,
            u_mutant.u_wait_buf.insert_pred_valid_q)
  `HDC_SAME(insert_pred, u_gold.u_wait_buf.insert_pred_q, u_mutant.u_wait_buf.insert_pred_q)
  `HDC_SAME(insert_data, u_gold.u_wait_buf.insert_data_q, u_mutant.u_wait_buf.insert_data_q)
  `HDC_SAME(insert_data_idx, u_gold.u_wait_buf.insert_data_idx_q,
            u_mutant.u_wait_buf.insert_data_idx_q)

  // The park register holds the record on its way into the buffer, response flag included
  always_comb begin
    wait_park_t gold_insert;
    wait_park_t mutant_insert;
    gold_insert = u_gold.u_wait_buf.insert_rec_q;
    mutant_insert = u_mutant.u_wait_buf.insert_rec_q;
    gold_insert.op.rsp_res = 1'b0;
    mutant_insert.op.rsp_res = 1'b0;
    if (!started_q) assume (gold_insert == mutant_insert);
    else assert (gold_insert == mutant_insert);
  end

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      wait_park_t gold_record;
      wait_park_t mutant_record;
      gold_record = u_gold.u_wait_buf.park_q[entry];
      mutant_record = u_mutant.u_wait_buf.park_q[entry];
      gold_record.op.rsp_res = 1'b0;
      mutant_record.op.rsp_res = 1'b0;
      if (!started_q)
        assume (gold_record == mutant_record);
        else assert (gold_record == mutant_record);
    end
  end

  `undef HDC_SAME

endmodule
