// Cover points of the bank, bound into its modules.

`include "hdc_assert.svh"

module hdc_cov_tracker (
    input logic clk_i,
    input logic rst_ni,
    input logic data_before_go_i,
    input logic three_merges_i
);

  `HDC_COVER(cp_data_before_go, data_before_go_i)
  `HDC_COVER(cp_three_merged_reads, three_merges_i)

endmodule

module hdc_cov_tracker_slice (
    input logic clk_i,
    input logic rst_ni,
    input logic all_busy_i
);

  `HDC_COVER(cp_all_trackers_busy, all_busy_i)

endmodule

module hdc_cov_wait_buf (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i
);

  `HDC_COVER(cp_wait_buffer_full, full_i)

endmodule

// Widths come from the bound module, because the cover files are read ahead of the packages.
module hdc_cov_tag_pipe #(
    parameter int unsigned LINE_W = 40
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              install_i,            // stage 5 writes the row of an install
    input logic [LINE_W-1:0] install_line_i,
    input logic              lookup_valid_i,       // stage-3 lookup
    input logic [LINE_W-1:0] lookup_line_i,
    input logic              same_set_replay_i,
    input logic              tag_single_younger_i
);

  `HDC_COVER(cp_lookup_after_install,
             $past(install_i) && lookup_valid_i && (lookup_line_i == $past(install_line_i)))
  `HDC_COVER(cp_same_set_replay, same_set_replay_i)
  `HDC_COVER(cp_tag_single_with_younger, tag_single_younger_i)

endmodule

module hdc_cov_data_path (
    input logic clk_i,
    input logic rst_ni,
    input logic clean_replay_i,
    input logic partial_over_error_i,
    input logic released_replay_i
);

  `HDC_COVER(cp_data_error_clean_replay, clean_replay_i)
  `HDC_COVER(cp_partial_write_over_error, partial_over_error_i)
  `HDC_COVER(cp_released_read_replay, released_replay_i)

endmodule

module hdc_cov_stage5 (
    input logic clk_i,
    input logic rst_ni,
    input logic dirty_mark_i,
    input logic scrub_correct_i
);

  `HDC_COVER(cp_data_error_dirty_mark, dirty_mark_i)
  `HDC_COVER(cp_scrub_correct, scrub_correct_i)

endmodule

module hdc_cov_stage5_pass (
    input logic clk_i,
    input logic rst_ni,
    input logic snoop_after_go_i,
    input logic snoop_on_lock_i,
    input logic snoop_device_bias_i,
    input logic self_snoop_passes_i,
    input logic self_snoop_fill_i,
    input logic flush_dirty_i
);

  `HDC_COVER(cp_snoop_after_go, snoop_after_go_i)
  `HDC_COVER(cp_snoop_on_write_lock, snoop_on_lock_i)
  `HDC_COVER(cp_snoop_device_bias, snoop_device_bias_i)
  `HDC_COVER(cp_self_snoop_passes, self_snoop_passes_i)
  `HDC_COVER(cp_self_snoop_fill_in_flight, self_snoop_fill_i)
  `HDC_COVER(cp_maintenance_dirty, flush_dirty_i)

endmodule

// A snoop parks in the snoop engine, so the bank marks each tracker that
// answered a snoop with a wait until the tracker is allocated again.
module hdc_cov_bank #(
    parameter int unsigned TRACKERS = 32,
    parameter int unsigned TRK_W    = 5
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             snoop_wait_i,  // stage 5 answers a snoop with a wait
    input logic [TRK_W-1:0] snoop_trk_i,
    input logic             alloc_i,
    input logic [TRK_W-1:0] alloc_trk_i,
    input logic             cancel_i,      // a write lock dropped after a data error
    input logic [TRK_W-1:0] cancel_trk_i
);

  logic [TRACKERS-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      if (alloc_i) begin
        waited_q[alloc_trk_i] <= 1'b0;
      end
      if (snoop_wait_i) begin
        waited_q[snoop_trk_i] <= 1'b1;
      end
    end
  end

  `HDC_COVER(cp_snoop_dropped_lock, cancel_i && waited_q[cancel_trk_i])

endmodule

// BINDS
bind hdc_tracker hdc_cov_tracker u_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .data_before_go_i(busy_q && note_i && !go_q && !go_i),
    .three_merges_i  (busy_q && (merges_q == 2'd3))
);

bind hdc_tracker_slice hdc_cov_tracker_slice u_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .all_busy_i(&busy_o)
);

bind hdc_wait_buf hdc_cov_wait_buf u_cov (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(int'(used_o) == int'(WAIT_ENTRIES))
);

bind hdc_tag_pipe hdc_cov_tag_pipe #(
    .LINE_W(LINE_ADDR_W)
) u_cov (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .install_i           (tag_we_i && st5_o.valid && !st5_o.replay && !st5_o.row_fixed &&
                          !(|st5_o.row_bad) && (st5_o.op.kind == BOP_INSTALL)),
    .install_line_i      (st5_o.op.req.addr),
    .lookup_valid_i      (st3_q.valid),
    .lookup_line_i       (lookup_line_o),
    .same_set_replay_i   (replay_i &&
                          ((st1_q.valid && (st1_q.set == replay_set_i)) ||
                           (st2_q.valid && (st2_q.set == replay_set_i)) ||
                           (st3_q.valid && (st3_q.set == replay_set_i)) ||
                           (st4_q.valid && (st4_q.set == replay_set_i)))),
    .tag_single_younger_i(st5_o.valid && !st5_o.replay && st5_o.row_fixed && !(|st5_o.row_bad) &&
                          ((st2_q.valid && (st2_q.set == st5_o.set)) ||
                           (st3_q.valid && (st3_q.set == st5_o.set)) ||
                           (st4_q.valid && (st4_q.set == st5_o.set))))
);

bind hdc_bank_data_path hdc_cov_data_path u_cov (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .clean_replay_i      (dt2_q.valid && replay_data),
    .partial_over_error_i(dt2_q.valid && (dt2_q.kind == DT_OLD) && bad_data),
    .released_replay_i   (dt2_q.valid && (dt2_q.kind == DT_READ) && park_data_o && dt2_q.op.wait_held)
);

bind hdc_bank_stage5 hdc_cov_stage5 u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dirty_mark_i   (st5_i.valid && !st5_i.replay && !tag_error && (op.kind == BOP_FIXUP) &&
                     !op.fix_rewrite && op.fix_poison && st5_i.hit &&
                     (hit_word.state == MESI_M) && tag_we_o),
    .scrub_correct_i(st5_i.valid && !st5_i.replay && st5_i.row_fixed && !(|st5_i.row_bad) &&
                     tag_we_o && (op.kind == BOP_MAINT) && (op.pass.maint_op == MOP_SCRUB))
);

bind hdc_bank_stage5_pass hdc_cov_stage5_pass u_cov (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .snoop_after_go_i   (active_i && (op.kind == BOP_SNOOP) && (snp_rsp_o.result == SNR_WAIT) &&
                         (view_i.kind != TRK_WRITE_LOCK)),
    .snoop_on_lock_i    (active_i && (op.kind == BOP_SNOOP) && (snp_rsp_o.result == SNR_WAIT) &&
                         (view_i.kind == TRK_WRITE_LOCK)),
    .snoop_device_bias_i(active_i && (op.kind == BOP_SNOOP) && st5_i.hit && !hit_host_owned),
    .self_snoop_passes_i(active_i && (op.kind == BOP_SELF_SNOOP) && st5_i.pred_valid &&
                         st5_i.wait_pass),
    .self_snoop_fill_i  (active_i && (op.kind == BOP_SELF_SNOOP) && line_locked &&
                         (view_i.kind == TRK_FILL_HBM)),
    .flush_dirty_i      (active_i && (op.kind == BOP_MAINT) && (pass.maint_op == MOP_FLUSH) &&
                         vb_alloc_o && data_op_o.valid && (data_op_o.kind == DT_VICTIM))
);

bind hdc_bank hdc_cov_bank #(
    .TRACKERS(TRACKERS),
    .TRK_W   (TRK_IDX_W)
) u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .snoop_wait_i(snp_rsp_valid && (snp_rsp.result == SNR_WAIT)),
    .snoop_trk_i (snp_rsp.trk),
    .alloc_i     (alloc),
    .alloc_trk_i (trk_free),
    .cancel_i    (cancel),
    .cancel_trk_i(dt2.trk)
);
