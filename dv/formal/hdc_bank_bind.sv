// Binds of the protocol assertions into the bank, its tracker slice and its trackers.

bind hdc_bank hdc_bank_sva #(
    .VB_ENTRIES(VB_ENTRIES)
) u_bank_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .decide_valid   (snp_rsp_valid),
    .decide         (snp_rsp),
    .snp_rsp_valid_o(snp_rsp_valid_o),
    .snp_rsp_o      (snp_rsp_o),
    .release_valid_o(release_valid_o),
    .release_o      (release_o),
    .trk_busy       (trk_busy),
    .release_pending(u_trackers.release_pending),
    .views          (u_trackers.view),
    .cancel         (cancel),
    .cancel_idx     (dt2.trk),
    .vb_view_i      (vb_view_i)
);

bind hdc_tracker_slice hdc_tracker_slice_sva #(
    .TRACKER_COUNT(TRACKER_COUNT)
) u_slice_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .busy           (busy),
    .view           (view),
    .lookup_line_i  (lookup_line_i),
    .lookup_hit_o   (lookup_hit_o),
    .lookup_idx_o   (lookup_idx_o),
    .release_valid_o(release_valid_o),
    .release_o      (release_o)
);

bind hdc_tracker hdc_tracker_sva u_tracker_sva (.*);

bind hdc_bank_stage5_pass hdc_stage5_pass_sva #(
    .VB_ENTRIES(VB_ENTRIES)
) u_stage5_pass_sva (.*);
