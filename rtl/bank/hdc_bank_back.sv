// Back half of a bank: stage 5, line buffers, data array, data stages and responses.

`include "hdc_assert.svh"

module hdc_bank_back
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Stage 5 and the state it reads
    input stage5_t                    st5_i,
    input lb_idx_t                    st4_lb_i,         // buffer of the operation in stage 4
    input logic                       trk_room_i,
    input logic                       trk_any_free_i,
    input trk_idx_t                   trk_free_i,
    input logic      [  TRACKERS-1:0] trk_mergeable_i,
    input logic      [  TRACKERS-1:0] trk_curr_mergeable_i,
    input trk_view_t                  trk_view_i,
    input vb_view_t  [VB_ENTRIES-1:0] vb_view_i,
    input vb_grant_t                  dirty_grant_i,
    input vb_grant_t                  notice_grant_i,

    // Stage-5 actions on the tag pipeline, wait buffer, trackers and victims
    output logic                      tag_we_o,
    output tag_word_t  [MAX_WAYS-1:0] tag_row_o,
    output logic                      replay_o,
    output logic                      park_o,
    output wait_park_t                park_rec_o,
    output logic                      unreserve_wait_o,
    output logic                      free_wait_o,
    output logic                      alloc_o,
    output trk_alloc_t                alloc_rec_o,
    output logic                      merge_o,
    output merge_t                    merge_target_o,
    output logic                      pass_back_o,
    output logic                      pass_done_o,
    output logic                      vb_alloc_o,
    output vb_alloc_t                 vb_alloc_rec_o,
    output logic                      plru_update_o,
    output way_t                      plru_way_o,

    // Answers and data to the engines around the bank
    output logic          snp_rsp_valid_o,
    output bank_snp_rsp_t snp_rsp_o,
    output logic          ss_rsp_valid_o,
    output bank_ss_rsp_t  ss_rsp_o,
    output logic          maint_done_o,
    output logic          scrub_done_o,
    output logic          snp_data_valid_o,
    output snp_data_t     snp_data_o,
    output logic          ss_data_valid_o,
    output ss_data_t      ss_data_o,
    output logic          vb_data_valid_o,
    output vb_data_t      vb_data_o,

    // Line buffers
    output logic       lb_free_valid_o,    // a buffer stage 5 may take
    output logic       lb_high_valid_o,    // a buffer the trackers may take
    output lb_idx_t    lb_high_o,
    input  logic       lb_take_high_i,
    output logic       lb_spare_o,
    input  logic       pool_data_valid_i,
    input  pool_data_t pool_data_i,
    input  logic       hbm_fill_valid_i,
    input  lb_idx_t    hbm_fill_lb_i,
    input  logic       hbm_fill_poison_i,
    input  line_data_t hbm_fill_data_i,
    input  logic       wdata_valid_i,
    input  wr_data_t   wdata_i,

    // Data stages
    output data_op_t                     dt2_o,
    output logic       [DATA_STAGES-1:0] data_read_o,
    output line_addr_t [DATA_STAGES-1:0] data_line_o,
    output logic                         old_done_o,
    output logic                         cancel_o,
    output logic                         park_data_o,
    output wait_park_t                   park_data_rec_o,
    output logic                         unreserve_wait_data_o,
    output logic                         free_wait_data_o,
    output logic                         fix_valid_o,
    output bank_op_t                     fix_op_o,
    input  logic                         fix_take_i,
    output logic       [     FIXUPS-1:0] mark_valid_o,
    output line_addr_t [     FIXUPS-1:0] mark_line_o,

    // Responses
    output logic      rsp_room_o,
    input  logic      rsp_reserve_i,
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output port_rsp_t rsp_o,

    // Errors
    input  err_event_t hbm_poison_i,
    output err_event_t err_tag_o,
    output err_event_t err_data_o,
    output logic       fatal_o
);

  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SETS = CFG.sets_per_bank;
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned SET_BITS = CFG.set_bits;

  // STAGE 5
  lb_idx_t       lb_low;
  logic          lb_take_low;
  lb_idx_t       lb_read;
  line_data_t    lb_read_data;
  logic          lb_read_poison;
  granule_mask_t lb_read_bad;
  logic          lb_release_fix;
  lb_idx_t       lb_release_fix_lb;
  logic          unreserve_rsp;
  logic          fix_back;
  logic          fix_done;
  logic          mark_room;
  logic          data_req;
  logic          data_we;
  // verilator lint_off UNUSEDSIGNAL
  // The top bit is unused when a set has eight ways
  way_t          data_way;
  // verilator lint_on UNUSEDSIGNAL
  granule_mask_t data_wbad;
  data_op_t      data_op;
  err_event_t    err_tag;
  logic          fatal_set;

  hdc_bank_stage5 #(
      .CFG       (CFG),
      .BANK      (BANK),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_stage5 (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .st5_i              (st5_i),
      .trk_room_i         (trk_room_i),
      .trk_any_free_i     (trk_any_free_i),
      .trk_free_i         (trk_free_i),
      .vb_view_i          (vb_view_i),
      .mergeable_i        (trk_mergeable_i),
      .curr_mergeable_i   (trk_curr_mergeable_i),
      .view_i             (trk_view_i),
      .lb_free_valid_i    (lb_free_valid_o),
      .lb_free_i          (lb_low),
      .lb_read_o          (lb_read),
      .lb_poison_i        (lb_read_poison),
      .lb_bad_i           (lb_read_bad),
      .mark_room_i        (mark_room),
      .dirty_grant_i      (dirty_grant_i),
      .notice_grant_i     (notice_grant_i),
      .tag_we_o           (tag_we_o),
      .tag_row_o          (tag_row_o),
      .replay_o           (replay_o),
      .park_o             (park_o),
      .park_rec_o         (park_rec_o),
      .unreserve_wait_o   (unreserve_wait_o),
      .free_wait_o        (free_wait_o),
      .unreserve_rsp_o    (unreserve_rsp),
      .alloc_o            (alloc_o),
      .alloc_rec_o        (alloc_rec_o),
      .lb_take_o          (lb_take_low),
      .lb_release_fix_o   (lb_release_fix),
      .lb_release_fix_lb_o(lb_release_fix_lb),
      .merge_o            (merge_o),
      .merge_target_o     (merge_target_o),
      .pass_back_o        (pass_back_o),
      .pass_done_o        (pass_done_o),
      .fix_back_o         (fix_back),
      .fix_done_o         (fix_done),
      .vb_alloc_o         (vb_alloc_o),
      .vb_alloc_rec_o     (vb_alloc_rec_o),
      .plru_update_o      (plru_update_o),
      .plru_way_o         (plru_way_o),
      .data_req_o         (data_req),
      .data_we_o          (data_we),
      .data_way_o         (data_way),
      .data_wbad_o        (data_wbad),
      .data_op_o          (data_op),
      .snp_rsp_valid_o    (snp_rsp_valid_o),
      .snp_rsp_o          (snp_rsp_o),
      .ss_rsp_valid_o     (ss_rsp_valid_o),
      .ss_rsp_o           (ss_rsp_o),
      .maint_done_o       (maint_done_o),
      .err_tag_o          (err_tag),
      .fatal_o            (fatal_set)
  );

  // LINE BUFFERS
  data_op_t                                             dt2;
  line_data_t                                           array_data;
  granule_mask_t                                        array_corrected;
  granule_mask_t                                        array_uncorrectable;
  logic          [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] array_syndrome;
  logic                                                 lb_release;
  line_data_t                                           lb_rsp_data;
  logic                                                 lb_rsp_poison;
  logic                                                 old_fill;
  logic                                                 old_poison;
  logic          [         3:0]                         lb_free_count;
  logic                                                 buf_high_valid;
  lb_idx_t                                              buf_high;
  logic                                                 buf_spare;

  assign dt2_o = dt2;

  hdc_line_buf u_line_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .free_low_valid_o (lb_free_valid_o),
      .free_low_o       (lb_low),
      .free_high_valid_o(buf_high_valid),
      .free_high_o      (buf_high),
      .take_low_i       (lb_take_low),
      .take_high_i      (lb_take_high_i),
      .release_i        (lb_release),
      .release_lb_i     (dt2.lb),
      .release_fix_i    (lb_release_fix),
      .release_fix_lb_i (lb_release_fix_lb),
      .free_count_o     (lb_free_count),
      .free_spare_o     (buf_spare),
      .pool_valid_i     (pool_data_valid_i),
      .pool_i           (pool_data_i),
      .hbm_valid_i      (hbm_fill_valid_i),
      .hbm_lb_i         (hbm_fill_lb_i),
      .hbm_poison_i     (hbm_fill_poison_i),
      .hbm_data_i       (hbm_fill_data_i),
      .old_valid_i      (old_fill),
      .old_lb_i         (dt2.lb),
      .old_poison_i     (old_poison),
      .old_data_i       (array_data),
      .old_bad_i        (array_uncorrectable),
      .wdata_valid_i    (wdata_valid_i),
      .wdata_i          (wdata_i),
      .read_next_lb_i   (st4_lb_i),
      .read_data_o      (lb_read_data),
      .read_poison_o    (lb_read_poison),
      .read_bad_o       (lb_read_bad),
      .rsp_lb_i         (dt2.lb),
      .rsp_data_o       (lb_rsp_data),
      .rsp_poison_o     (lb_rsp_poison)
  );

  // TRACKER OFFER
  // The trackers' buffer and its flags are chosen a cycle ahead from a copy of
  // the busy flags, so a tracker take starts at flops. The stage-5 take is
  // late and only selects between the two next offers.
  typedef logic [LINE_BUFFERS-1:0] lb_mask_t;

  function automatic lb_idx_t highest_free(lb_mask_t free);
    lb_idx_t high;
    high = '0;
    for (int lb = 0; lb < LINE_BUFFERS; lb++) begin
      if (free[lb]) begin
        high = lb_idx_t'(lb);
      end
    end
    return high;
  endfunction

  lb_mask_t lb_busy_q;
  lb_mask_t lb_offer_q;  // one-hot, the buffer offered to the trackers
  lb_idx_t  lb_offer_idx_q;
  logic     lb_offer_valid_q;
  logic     lb_offer_spare_q;
  lb_mask_t lb_low_mask;
  lb_mask_t lb_freed;
  lb_mask_t lb_free_next;
  lb_idx_t  lb_high_keep;
  lb_idx_t  lb_high_low;
  lb_idx_t  lb_high_next;
  logic [3:0] lb_count_next;

  always_comb begin
    lb_low_mask = '0;
    for (int lb = LINE_BUFFERS - 1; lb >= 0; lb--) begin
      if (!lb_busy_q[lb]) begin
        lb_low_mask = lb_mask_t'(1) << lb;
      end
    end
  end

  for (genvar lb = 0; lb < LINE_BUFFERS; lb++) begin : gen_freed
    assign lb_freed[lb] = (lb_release && dt2.lb == lb_idx_t'(lb)) ||
                          (lb_release_fix && lb_release_fix_lb == lb_idx_t'(lb));
  end

  assign lb_free_next = (~lb_busy_q | lb_freed) & ~(lb_take_high_i ? lb_offer_q : '0);
  assign lb_count_next = 4'($countones(lb_free_next));
  assign lb_high_keep = highest_free(lb_free_next);
  assign lb_high_low = highest_free(lb_free_next & ~lb_low_mask);
  assign lb_high_next = lb_take_low ? lb_high_low : lb_high_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_busy_q        <= '0;
      lb_offer_q       <= lb_mask_t'(1) << (LINE_BUFFERS - 1);
      lb_offer_idx_q   <= lb_idx_t'(LINE_BUFFERS - 1);
      lb_offer_valid_q <= 1'b1;
      lb_offer_spare_q <= 1'b1;
    end else begin
      lb_busy_q        <= ~lb_free_next | (lb_take_low ? lb_low_mask : '0);
      lb_offer_q       <= lb_mask_t'(1) << lb_high_next;
      lb_offer_idx_q   <= lb_high_next;
      lb_offer_valid_q <= lb_take_low ? (lb_count_next >= 4'd3) : (lb_count_next >= 4'd2);
      lb_offer_spare_q <= lb_take_low ? (lb_count_next >= 4'd4) : (lb_count_next >= 4'd3);
    end
  end

  assign lb_high_valid_o = lb_offer_valid_q;
  assign lb_high_o = lb_offer_idx_q;
  assign lb_spare_o = lb_offer_spare_q;

  // The buffer read for a data write was chosen from stage 4
`ifndef SYNTHESIS
  lb_idx_t early_lb_q;

  always_ff @(posedge clk_i) begin
    early_lb_q <= st4_lb_i;
  end

  `HDC_ASSERT_NEVER(early_read_lb_a, st5_i.valid && (data_we || tag_we_o) && lb_read != early_lb_q)
`endif

  // DATA ARRAY
  hdc_data_array #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_data (
      .clk_i          (clk_i),
      .req_i          (st5_i.data_ce),
      .we_i           (data_we),
      .line_i         ({st5_i.data_set[SET_BITS-1:0], data_way[WAY_BITS-1:0]}),
      .wdata_i        (lb_read_data),
      .wbad_i         (data_wbad),
      .data_o         (array_data),
      .corrected_o    (array_corrected),
      .uncorrectable_o(array_uncorrectable),
      .syndrome_o     (array_syndrome)
  );

  // DATA STAGES
  logic       rsp_push;
  logic       rsp_poison;
  line_data_t rsp_data;
  err_event_t err_data;

  hdc_bank_data_path #(
      .BANK(BANK)
  ) u_data_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .contain_i            (contain_i),
      .data_op_i            (data_op),
      .array_data_i         (array_data),
      .array_corrected_i    (array_corrected),
      .array_uncorrectable_i(array_uncorrectable),
      .array_syndrome_i     (array_syndrome),
      .dt2_o                (dt2),
      .data_read_o          (data_read_o),
      .data_line_o          (data_line_o),
      .lb_rsp_data_i        (lb_rsp_data),
      .lb_rsp_poison_i      (lb_rsp_poison),
      .old_fill_o           (old_fill),
      .old_poison_o         (old_poison),
      .old_done_o           (old_done_o),
      .cancel_o             (cancel_o),
      .lb_release_o         (lb_release),
      .park_data_o          (park_data_o),
      .park_data_rec_o      (park_data_rec_o),
      .unreserve_wait_data_o(unreserve_wait_data_o),
      .free_wait_data_o     (free_wait_data_o),
      .rsp_push_o           (rsp_push),
      .rsp_poison_o         (rsp_poison),
      .rsp_data_o           (rsp_data),
      .fix_valid_o          (fix_valid_o),
      .fix_op_o             (fix_op_o),
      .fix_take_i           (fix_take_i),
      .fix_back_i           (fix_back),
      .fix_done_i           (fix_done),
      .fix_idx_i            (st5_i.op.fix),
      .mark_valid_o         (mark_valid_o),
      .mark_line_o          (mark_line_o),
      .mark_room_o          (mark_room),
      .snp_data_valid_o     (snp_data_valid_o),
      .snp_data_o           (snp_data_o),
      .ss_data_valid_o      (ss_data_valid_o),
      .ss_data_o            (ss_data_o),
      .scrub_done_o         (scrub_done_o),
      .vb_data_valid_o      (vb_data_valid_o),
      .vb_data_o            (vb_data_o),
      .err_data_o           (err_data)
  );

  // DATA ERRORS AND POISONED FILLS
  // An HBM read answered SLVERR or DECERR reaches the bank only as poison, so
  // it is logged as poisoned input.
  hdc_bank_err #(
      .SOURCES(2)
  ) u_err (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i({hbm_poison_i, err_data}),
      .err_o  (err_data_o)
  );

  // RESPONSES
  hdc_bank_rsp u_rsp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .room_o          (rsp_room_o),
      .reserve_i       (rsp_reserve_i),
      .unreserve_late_i(unreserve_rsp),
      .unreserve_data_i(park_data_o && dt2.kind == DT_READ),
      .push_i          (rsp_push),
      .push_head_i     (dt2.rsp),
      .push_poison_i   (rsp_poison),
      .push_data_i     (rsp_data),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_o           (rsp_o)
  );

  // TAG ERRORS
  logic fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_tag_o <= '0;
      fatal_q   <= 1'b0;
    end else begin
      err_tag_o <= err_tag;
      if (fatal_set) begin
        fatal_q <= 1'b1;
      end
    end
  end

  assign fatal_o = fatal_q;

  // CHECKS
  `HDC_ASSERT(offer_valid_a, lb_high_valid_o == buf_high_valid)
  `HDC_ASSERT(offer_spare_a, lb_spare_o == buf_spare)
  `HDC_ASSERT_NEVER(offer_index_a, lb_high_valid_o && lb_high_o != buf_high)
  `HDC_ASSERT_NEVER(offer_low_a, lb_free_valid_o && !lb_low_mask[lb_low])
  `HDC_ASSERT(offer_one_hot_a, lb_offer_q == lb_mask_t'(1) << lb_high_o)
  `HDC_ASSERT(line_buffer_count_a, int'(lb_free_count) <= LINE_BUFFERS)
  `HDC_ASSERT_NEVER(
      data_and_tag_write_a,
      data_we && !tag_we_o && trk_view_i.install && st5_i.valid && !st5_i.replay && (st5_i.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS}))
  `HDC_ASSERT_NEVER(data_enable_a, data_req && !st5_i.data_ce)
  `HDC_ASSERT_NEVER(fatal_cleared_a, $past(fatal_o) && !fatal_o)

endmodule
