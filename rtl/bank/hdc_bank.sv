// One cache bank: arbiter, tag pipeline, wait buffer, trackers and data array.

`include "hdc_assert.svh"

module hdc_bank
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  csr_cfg_t csr_i,
    input  logic     contain_i,
    output logic     init_done_o, // every tag row written invalid

    // Port side, through the crossbar
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  line_req_t req_i,
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output port_rsp_t rsp_o,
    output logic      pull_valid_o,
    input  logic      pull_ready_i,
    output wr_pull_t  pull_o,
    input  logic      wdata_valid_i,
    input  wr_data_t  wdata_i,

    // Host link: requests out, responses and data in
    output logic       d2h_req_valid_o,
    input  logic       d2h_req_ready_i,
    output d2h_req_t   d2h_req_o,
    input  logic       h2d_rsp_valid_i,    // routed by tracker tag
    input  h2d_rsp_t   h2d_rsp_i,
    input  logic       rx_note_valid_i,
    input  rx_note_t   rx_note_i,
    output logic       pool_rd_valid_o,
    input  logic       pool_rd_ready_i,
    output pool_rd_t   pool_rd_o,
    input  logic       pool_data_valid_i,
    input  pool_data_t pool_data_i,

    // Device memory reads for fills
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,         // id is the tracker index
    input  logic        hbm_rsp_valid_i,
    output logic        hbm_rsp_ready_o,
    input  hbm_rd_rsp_t hbm_rsp_i,
    input  logic        hbm_rsp_logged_i, // poison already logged by the device memory interface

    // Bias lookups on device-memory misses and upgrades
    output logic      bias_req_valid_o,
    input  logic      bias_req_ready_i,
    output bias_req_t bias_req_o,
    input  logic      bias_rsp_valid_i,
    input  bias_rsp_t bias_rsp_i,

    // Victim buffer
    input  vb_grant_t                   vb_dirty_grant_i,   // entry granted in advance
    input  vb_grant_t                   vb_notice_grant_i,
    output logic                        vb_alloc_valid_o,
    output vb_alloc_t                   vb_alloc_o,
    output logic                        vb_data_valid_o,
    output vb_data_t                    vb_data_o,
    input  vb_view_t   [VB_ENTRIES-1:0] vb_view_i,
    // verilator lint_off UNUSEDSIGNAL
    // Parked operations watch vb_view_i, so the retire event is not needed
    input  logic                        vb_retire_valid_i,
    input  line_addr_t                  vb_retire_addr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Snoops from the snoop engine
    input  logic          snp_valid_i,
    output logic          snp_ready_o,
    input  bank_snp_req_t snp_i,
    output logic          snp_rsp_valid_o,
    output bank_snp_rsp_t snp_rsp_o,
    output logic          snp_data_valid_o,
    output snp_data_t     snp_data_o,
    output logic          release_valid_o,   // a tracker has installed, freed or released its lock
    output trk_idx_t      release_o,

    // Self-snoops from the host memory engine
    input  logic         ss_valid_i,
    output logic         ss_ready_o,
    input  bank_ss_req_t ss_i,
    output logic         ss_rsp_valid_o,
    output bank_ss_rsp_t ss_rsp_o,
    output logic         ss_data_valid_o,
    output ss_data_t     ss_data_o,
    input  logic         ss_unlock_valid_i,
    input  trk_idx_t     ss_unlock_i,

    // Maintenance, flip and scrub passes, one at a time
    input  logic            maint_valid_i,
    output logic            maint_ready_o,
    input  bank_maint_req_t maint_i,
    output logic            maint_done_o,

    // Errors
    output err_event_t err_tag_o,
    output err_event_t err_data_o,
    output logic       fatal_o      // uncorrectable tag error
);

  // GRANTS AND DATA STAGES
  vb_grant_t  dirty_grant;
  vb_grant_t  notice_grant;
  logic       dirty_used_q;
  vb_idx_t    dirty_used_idx_q;
  logic       notice_used_q;
  vb_idx_t    notice_used_idx_q;
  // verilator lint_off UNUSEDSIGNAL
  // Each unit reads only the fields of the last data stage it needs
  data_op_t   dt2;
  // verilator lint_on UNUSEDSIGNAL

  // STAGE 1
  logic       s1_rsp_reserve;
  logic       rsp_room;
  logic       fix_valid;
  bank_op_t   fix_op;
  logic       fix_take;
  logic       pass_valid;
  bank_op_t   pass_op;
  logic       pass_take;
  trk_idx_t   pass_trk;
  bank_op_e   pass_kind;
  line_addr_t pass_line;
  lb_idx_t    pass_lb;
  stage5_t    st5;
  bank_op_t   snp_op;
  bank_op_t   ss_op;
  bank_op_t   maint_op;

  always_comb begin
    pass_op = '0;
    pass_op.cls = OPC_TRACKER;
    pass_op.kind = pass_kind;
    pass_op.req.addr = pass_line;
    pass_op.trk = pass_trk;
    pass_op.fix_lb = pass_lb;
    pass_op.rsp_res = 1'b1;
  end

  // PASSES FROM THE ENGINES
  logic          snp_rsp_valid;
  bank_snp_rsp_t snp_rsp;
  logic          ss_rsp_valid;
  bank_ss_rsp_t  ss_rsp;
  logic          snp_valid;
  logic          snp_take;
  logic          ss_valid;
  logic          ss_take;
  logic          maint_valid;
  logic          maint_take;
  logic          flip_done;
  logic          maint_done;
  logic          scrub_done;

  hdc_bank_pass_io #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_pass_io (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (init_done_o),
      .snp_valid_i     (snp_valid_i),
      .snp_ready_o     (snp_ready_o),
      .snp_i           (snp_i),
      .ss_valid_i      (ss_valid_i),
      .ss_ready_o      (ss_ready_o),
      .ss_i            (ss_i),
      .maint_valid_i   (maint_valid_i),
      .maint_ready_o   (maint_ready_o),
      .maint_i         (maint_i),
      .snp_valid_o     (snp_valid),
      .snp_op_o        (snp_op),
      .snp_take_i      (snp_take),
      .ss_valid_o      (ss_valid),
      .ss_op_o         (ss_op),
      .ss_take_i       (ss_take),
      .maint_valid_o   (maint_valid),
      .maint_op_o      (maint_op),
      .maint_take_i    (maint_take),
      .snp_rsp_valid_i (snp_rsp_valid),
      .snp_rsp_i       (snp_rsp),
      .snp_data_valid_i(snp_data_valid_o),
      .ss_rsp_valid_i  (ss_rsp_valid),
      .ss_rsp_i        (ss_rsp),
      .ss_data_valid_i (ss_data_valid_o),
      .maint_done_i    (maint_done || scrub_done || flip_done),
      .snp_rsp_valid_o (snp_rsp_valid_o),
      .snp_rsp_o       (snp_rsp_o),
      .ss_rsp_valid_o  (ss_rsp_valid_o),
      .ss_rsp_o        (ss_rsp_o),
      .maint_done_o    (maint_done_o)
  );


  // STAGE 5 INTERFACE
  logic                         tag_we;
  tag_word_t  [   MAX_WAYS-1:0] tag_row;
  logic                         replay;
  logic                         park;
  wait_park_t                   park_rec;
  lb_idx_t                      st4_lb;
  logic                         unreserve_wait;
  logic                         free_wait;
  logic                         park_data;
  wait_park_t                   park_data_rec;
  logic                         unreserve_wait_data;
  logic                         free_wait_data;
  line_addr_t                   lookup_line;
  logic                         trk_hit;
  trk_idx_t                     trk_idx;
  logic       [   MAX_WAYS-1:0] trk_reserved;
  logic                         set_busy;
  trk_idx_t                     set_trk;
  logic                         plru_update;
  way_t                         plru_way;
  logic       [DATA_STAGES-1:0] data_read;
  line_addr_t [DATA_STAGES-1:0] data_line;
  logic       [     FIXUPS-1:0] mark_valid;
  line_addr_t [     FIXUPS-1:0] mark_line;


  // STAGE 5 AND LINE BUFFERS
  logic                         trk_room;
  logic                         trk_any_free;
  trk_idx_t                     trk_free;
  logic       [   TRACKERS-1:0] trk_mergeable;
  logic       [   TRACKERS-1:0] trk_curr_mergeable;
  logic       [   TRACKERS-1:0] trk_busy;
  trk_view_t                    trk_view;
  logic                         lb_low_valid;
  logic                         lb_high_valid;
  lb_idx_t                      lb_high;
  logic                         lb_take_high;
  logic                         alloc;
  trk_alloc_t                   alloc_rec;
  logic                         merge;
  merge_t                       merge_target;
  logic                         pass_back;
  logic                         pass_done;
  logic                         vb_alloc;
  vb_alloc_t                    vb_alloc_rec;

  // VICTIM BUFFER GRANTS
  // A grant stays up for a cycle or two after the registered allocation names
  // it, so the entry just used is masked until the grant changes.

  always_comb begin
    dirty_grant  = vb_dirty_grant_i;
    notice_grant = vb_notice_grant_i;
    if (dirty_used_q && vb_dirty_grant_i.idx == dirty_used_idx_q) begin
      dirty_grant.valid = 1'b0;
    end
    if (notice_used_q && vb_notice_grant_i.idx == notice_used_idx_q) begin
      notice_grant.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_used_q <= 1'b0;
      dirty_used_idx_q <= '0;
      notice_used_q <= 1'b0;
      notice_used_idx_q <= '0;
    end else begin
      if (vb_alloc && vb_alloc_rec.kind != VB_CLEAN_NOTICE) begin
        dirty_used_q <= 1'b1;
        dirty_used_idx_q <= vb_alloc_rec.idx;
      end else if (!vb_dirty_grant_i.valid || vb_dirty_grant_i.idx != dirty_used_idx_q) begin
        dirty_used_q <= 1'b0;
      end
      if (vb_alloc && vb_alloc_rec.kind == VB_CLEAN_NOTICE) begin
        notice_used_q <= 1'b1;
        notice_used_idx_q <= vb_alloc_rec.idx;
      end else if (!vb_notice_grant_i.valid || vb_notice_grant_i.idx != notice_used_idx_q) begin
        notice_used_q <= 1'b0;
      end
    end
  end


  // ARBITER, TAG STAGES AND WAIT BUFFER
  hdc_bank_front #(
      .CFG       (CFG),
      .BANK      (BANK),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_front (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .csr_i                (csr_i),
      .init_done_o          (init_done_o),
      .req_valid_i          (req_valid_i),
      .req_ready_o          (req_ready_o),
      .req_i                (req_i),
      .rsp_room_i           (rsp_room),
      .fix_valid_i          (fix_valid),
      .fix_op_i             (fix_op),
      .fix_take_o           (fix_take),
      .pass_valid_i         (pass_valid),
      .pass_op_i            (pass_op),
      .pass_take_o          (pass_take),
      .snp_valid_i          (snp_valid),
      .snp_op_i             (snp_op),
      .snp_take_o           (snp_take),
      .ss_valid_i           (ss_valid),
      .ss_op_i              (ss_op),
      .ss_take_o            (ss_take),
      .maint_valid_i        (maint_valid),
      .maint_op_i           (maint_op),
      .maint_take_o         (maint_take),
      .s1_rsp_reserve_o     (s1_rsp_reserve),
      .tag_we_i             (tag_we),
      .tag_row_i            (tag_row),
      .replay_i             (replay),
      .park_i               (park),
      .park_rec_i           (park_rec),
      .unreserve_wait_i     (unreserve_wait),
      .free_wait_i          (free_wait),
      .plru_update_i        (plru_update),
      .plru_way_i           (plru_way),
      .park_data_i          (park_data),
      .park_data_rec_i      (park_data_rec),
      .unreserve_wait_data_i(unreserve_wait_data),
      .free_wait_data_i     (free_wait_data),
      .dt2_wait_idx_i       (dt2.op.wait_idx),
      .dt2_line_i           (dt2.op.req.addr),
      .data_read_i          (data_read),
      .data_line_i          (data_line),
      .mark_valid_i         (mark_valid),
      .mark_line_i          (mark_line),
      .lookup_line_o        (lookup_line),
      .trk_hit_i            (trk_hit),
      .trk_idx_i            (trk_idx),
      .trk_reserved_i       (trk_reserved),
      .set_busy_i           (set_busy),
      .set_trk_i            (set_trk),
      .trk_busy_i           (trk_busy),
      .trk_room_i           (trk_room),
      .trk_any_free_i       (trk_any_free),
      .dirty_grant_i        (dirty_grant.valid),
      .notice_grant_i       (notice_grant.valid),
      .lb_room_i            (lb_low_valid),
      .vb_view_i            (vb_view_i),
      .st5_o                (st5),
      .st4_lb_o             (st4_lb)
  );

  // TRACKERS
  logic             old_done;
  logic             cancel;
  lb_idx_t          hbm_fill_lb;
  logic             lb_spare;
  logic       [5:0] trk_count;
  trk_idx_t         view_idx;
  err_event_t       hbm_poison;

  // Passes and port requests look at the tracker that their lookup found
  assign view_idx = (st5.op.kind inside {BOP_READ, BOP_WRITE, BOP_SNOOP, BOP_SELF_SNOOP, BOP_MAINT}) ?
      st5.trk_idx : st5.op.trk;

  hdc_tracker_slice #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_trackers (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_i            (csr_i),
      .lookup_line_i    (lookup_line),
      .lookup_hit_o     (trk_hit),
      .lookup_idx_o     (trk_idx),
      .lookup_reserved_o(trk_reserved),
      .lookup_set_busy_o(set_busy),
      .lookup_set_trk_o (set_trk),
      .room_o           (trk_room),
      .free_idx_o       (trk_free),
      .alloc_i          (alloc),
      .alloc_rec_i      (alloc_rec),
      .alloc_devmem_i   (st5.devmem),
      .merge_i          (merge),
      .merge_idx_i      (st5.trk_idx),
      .merge_target_i   (merge_target),
      .view_idx_i       (view_idx),
      .view_o           (trk_view),
      .busy_o           (trk_busy),
      .mergeable_o      (trk_mergeable),
      .curr_mergeable_o (trk_curr_mergeable),
      .pass_valid_o     (pass_valid),
      .pass_trk_o       (pass_trk),
      .pass_kind_o      (pass_kind),
      .pass_line_o      (pass_line),
      .pass_lb_o        (pass_lb),
      .pass_take_i      (pass_take),
      .pass_back_i      (pass_back),
      .pass_back_idx_i  (st5.op.trk),
      .pass_done_i      (pass_done),
      .pass_done_idx_i  (st5.op.trk),
      .old_done_i       (old_done),
      .old_done_idx_i   (dt2.trk),
      .cancel_i         (cancel),
      .cancel_idx_i     (dt2.trk),
      .unlock_valid_i   (ss_unlock_valid_i),
      .unlock_i         (ss_unlock_i),
      .any_free_o       (trk_any_free),
      .flip_done_o      (flip_done),
      .release_valid_o  (release_valid_o),
      .release_o        (release_o),
      .lb_free_valid_i  (lb_high_valid),
      .lb_free_i        (lb_high),
      .lb_spare_i       (lb_spare),
      .lb_take_o        (lb_take_high),
      .d2h_req_valid_o  (d2h_req_valid_o),
      .d2h_req_ready_i  (d2h_req_ready_i),
      .d2h_req_o        (d2h_req_o),
      .h2d_rsp_valid_i  (h2d_rsp_valid_i),
      .h2d_rsp_i        (h2d_rsp_i),
      .rx_note_valid_i  (rx_note_valid_i),
      .rx_note_i        (rx_note_i),
      .pool_rd_valid_o  (pool_rd_valid_o),
      .pool_rd_ready_i  (pool_rd_ready_i),
      .pool_rd_o        (pool_rd_o),
      .pool_data_valid_i(pool_data_valid_i),
      .pool_data_i      (pool_data_i),
      .hbm_rd_valid_o   (hbm_rd_valid_o),
      .hbm_rd_ready_i   (hbm_rd_ready_i),
      .hbm_rd_o         (hbm_rd_o),
      .hbm_rsp_valid_i  (hbm_rsp_valid_i),
      .hbm_rsp_ready_o  (hbm_rsp_ready_o),
      .hbm_rsp_i        (hbm_rsp_i),
      .hbm_rsp_logged_i (hbm_rsp_logged_i),
      .hbm_fill_lb_o    (hbm_fill_lb),
      .bias_req_valid_o (bias_req_valid_o),
      .bias_req_ready_i (bias_req_ready_i),
      .bias_req_o       (bias_req_o),
      .bias_rsp_valid_i (bias_rsp_valid_i),
      .bias_rsp_i       (bias_rsp_i),
      .pull_valid_o     (pull_valid_o),
      .pull_ready_i     (pull_ready_i),
      .pull_o           (pull_o),
      .wdata_valid_i    (wdata_valid_i),
      .wdata_i          (wdata_i),
      .busy_count_o     (trk_count),
      .hbm_poison_o     (hbm_poison)
  );

  // STAGE 5, DATA ARRAY AND DATA STAGES
  hdc_bank_back #(
      .CFG       (CFG),
      .BANK      (BANK),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_back (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .contain_i            (contain_i),
      .st5_i                (st5),
      .st4_lb_i             (st4_lb),
      .trk_room_i           (trk_room),
      .trk_any_free_i       (trk_any_free),
      .trk_free_i           (trk_free),
      .trk_mergeable_i      (trk_mergeable),
      .trk_curr_mergeable_i (trk_curr_mergeable),
      .trk_view_i           (trk_view),
      .vb_view_i            (vb_view_i),
      .dirty_grant_i        (dirty_grant),
      .notice_grant_i       (notice_grant),
      .tag_we_o             (tag_we),
      .tag_row_o            (tag_row),
      .replay_o             (replay),
      .park_o               (park),
      .park_rec_o           (park_rec),
      .unreserve_wait_o     (unreserve_wait),
      .free_wait_o          (free_wait),
      .alloc_o              (alloc),
      .alloc_rec_o          (alloc_rec),
      .merge_o              (merge),
      .merge_target_o       (merge_target),
      .pass_back_o          (pass_back),
      .pass_done_o          (pass_done),
      .vb_alloc_o           (vb_alloc),
      .vb_alloc_rec_o       (vb_alloc_rec),
      .plru_update_o        (plru_update),
      .plru_way_o           (plru_way),
      .snp_rsp_valid_o      (snp_rsp_valid),
      .snp_rsp_o            (snp_rsp),
      .ss_rsp_valid_o       (ss_rsp_valid),
      .ss_rsp_o             (ss_rsp),
      .maint_done_o         (maint_done),
      .scrub_done_o         (scrub_done),
      .snp_data_valid_o     (snp_data_valid_o),
      .snp_data_o           (snp_data_o),
      .ss_data_valid_o      (ss_data_valid_o),
      .ss_data_o            (ss_data_o),
      .vb_data_valid_o      (vb_data_valid_o),
      .vb_data_o            (vb_data_o),
      .lb_free_valid_o      (lb_low_valid),
      .lb_high_valid_o      (lb_high_valid),
      .lb_high_o            (lb_high),
      .lb_take_high_i       (lb_take_high),
      .lb_spare_o           (lb_spare),
      .pool_data_valid_i    (pool_data_valid_i),
      .pool_data_i          (pool_data_i),
      .hbm_fill_valid_i     (hbm_rsp_valid_i && hbm_rsp_ready_o),
      .hbm_fill_lb_i        (hbm_fill_lb),
      .hbm_fill_poison_i    (hbm_rsp_i.poison),
      .hbm_fill_data_i      (hbm_rsp_i.data),
      .wdata_valid_i        (wdata_valid_i),
      .wdata_i              (wdata_i),
      .dt2_o                (dt2),
      .data_read_o          (data_read),
      .data_line_o          (data_line),
      .old_done_o           (old_done),
      .cancel_o             (cancel),
      .park_data_o          (park_data),
      .park_data_rec_o      (park_data_rec),
      .unreserve_wait_data_o(unreserve_wait_data),
      .free_wait_data_o     (free_wait_data),
      .fix_valid_o          (fix_valid),
      .fix_op_o             (fix_op),
      .fix_take_i           (fix_take),
      .mark_valid_o         (mark_valid),
      .mark_line_o          (mark_line),
      .rsp_room_o           (rsp_room),
      .rsp_reserve_i        (s1_rsp_reserve),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_ready_i          (rsp_ready_i),
      .rsp_o                (rsp_o),
      .hbm_poison_i         (hbm_poison),
      .err_tag_o            (err_tag_o),
      .err_data_o           (err_data_o),
      .fatal_o              (fatal_o)
  );

  // VICTIM BUFFER ALLOCATIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_alloc_valid_o <= 1'b0;
      vb_alloc_o <= '0;
    end else begin
      vb_alloc_valid_o <= vb_alloc;
      if (vb_alloc) begin
        vb_alloc_o <= vb_alloc_rec;
      end
    end
  end

  // CHECKS

  `HDC_ASSERT(tracker_count_a, int'(trk_count) <= TRACKERS)
  `HDC_ASSERT_NEVER(ready_before_init_a, req_ready_o && !init_done_o)
  `HDC_ASSERT_NEVER(pass_ready_before_init_a, (snp_ready_o || ss_ready_o || maint_ready_o) && !init_done_o)
  `HDC_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `HDC_ASSERT_STABLE(pull_stable_a, pull_valid_o, pull_ready_i, pull_o)
  `HDC_ASSERT_STABLE(d2h_stable_a, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o)
  `HDC_ASSERT_STABLE(pool_stable_a, pool_rd_valid_o, pool_rd_ready_i, pool_rd_o)
  `HDC_ASSERT_STABLE(hbm_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd_o)
  `HDC_ASSERT_STABLE(bias_stable_a, bias_req_valid_o, bias_req_ready_i, bias_req_o)
  `HDC_ASSERT_KNOWN(outputs_known_a, {init_done_o, req_ready_o, rsp_valid_o, pull_valid_o,
                                      d2h_req_valid_o, pool_rd_valid_o, hbm_rd_valid_o,
                                      hbm_rsp_ready_o, bias_req_valid_o, vb_alloc_valid_o,
                                      vb_data_valid_o, err_tag_o.valid, err_data_o.valid, fatal_o})
  `HDC_ASSERT_KNOWN(pass_ready_known_a, {snp_ready_o, ss_ready_o, maint_ready_o})
  `HDC_ASSERT_KNOWN(rsp_known_a, rsp_valid_o ? rsp_o : '0)
  `HDC_ASSERT_KNOWN(d2h_known_a, d2h_req_valid_o ? d2h_req_o : '0)
  `HDC_ASSERT_INIT(vb_entries_a, VB_ENTRIES <= (1 << VB_IDX_W))
  `HDC_ASSERT_INIT(bank_a, BANK < CFG.banks)

endmodule
