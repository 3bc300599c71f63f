// Front of a bank pipeline: arbiter, tag stages and wait buffer.

`include "hdc_assert.svh"

module hdc_bank_front
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned VB_ENTRIES = 32,
    localparam int unsigned USED_W = $clog2(WAIT_ENTRIES + 1)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  csr_cfg_t csr_i,
    output logic     init_done_o,

    // Candidates of the arbiter
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  line_req_t req_i,
    input  logic      rsp_room_i,
    input  logic      fix_valid_i,
    input  bank_op_t  fix_op_i,
    output logic      fix_take_o,
    input  logic      pass_valid_i,
    input  bank_op_t  pass_op_i,
    output logic      pass_take_o,
    input  logic      snp_valid_i,
    input  bank_op_t  snp_op_i,
    output logic      snp_take_o,
    input  logic      ss_valid_i,
    input  bank_op_t  ss_op_i,
    output logic      ss_take_o,
    input  logic      maint_valid_i,
    input  bank_op_t  maint_op_i,
    output logic      maint_take_o,
    output logic      s1_rsp_reserve_o,

    // Stage-5 actions
    input logic                      tag_we_i,
    input tag_word_t  [MAX_WAYS-1:0] tag_row_i,
    input logic                      replay_i,
    input logic                      park_i,
    input wait_park_t                park_rec_i,
    input logic                      unreserve_wait_i,
    input logic                      free_wait_i,
    input logic                      plru_update_i,
    input way_t                      plru_way_i,

    // Data-stage actions and the lines that younger changes must not pass
    input logic                         park_data_i,
    input wait_park_t                   park_data_rec_i,
    input logic                         unreserve_wait_data_i,
    input logic                         free_wait_data_i,
    input wait_idx_t                    dt2_wait_idx_i,
    input line_addr_t                   dt2_line_i,
    input logic       [DATA_STAGES-1:0] data_read_i,
    input line_addr_t [DATA_STAGES-1:0] data_line_i,
    input logic       [     FIXUPS-1:0] mark_valid_i,
    input line_addr_t [     FIXUPS-1:0] mark_line_i,

    // Tracker lookups at stage 3
    output line_addr_t                lookup_line_o,
    input  logic                      trk_hit_i,
    input  trk_idx_t                  trk_idx_i,
    input  logic       [MAX_WAYS-1:0] trk_reserved_i,
    input  logic                      set_busy_i,
    input  trk_idx_t                  set_trk_i,

    // Wake conditions of parked operations
    input logic     [  TRACKERS-1:0] trk_busy_i,
    input logic                      trk_room_i,
    input logic                      trk_any_free_i,
    input logic                      dirty_grant_i,
    input logic                      notice_grant_i,
    input logic                      lb_room_i,
    input vb_view_t [VB_ENTRIES-1:0] vb_view_i,

    // To stage 5
    output stage5_t st5_o,
    output lb_idx_t st4_lb_o
);

  localparam int unsigned WAIT_KEPT = CFG.wait_self_snoop + CFG.wait_maint;

  // STAGE 1
  logic                  s1_valid;
  bank_op_t              s1_op;
  logic                  s1_wait_reserve;
  logic                  s1_held;
  logic                  port_room;
  logic                  ss_room;
  logic                  maint_room;
  logic                  release_valid;
  bank_op_t              release_op;
  logic                  release_take;
  logic     [USED_W-1:0] wait_used;

  // SNOOPS SENT BACK
  // A snoop that stage 5 sends back for a replay is marked by its engine
  // slot until it next leaves stage 5 without one. The arbiter lets a marked
  // snoop in only behind no operation of its set, so a snoop that wakes into
  // a busy set is sent back at most once for it.
  localparam int unsigned SNOOP_SLOTS = 1 << SNP_SLOT_W;

  logic [SNOOP_SLOTS-1:0] snp_marked_q;
  logic                   snp_back;
  logic                   snp_line_busy;

  assign snp_back = st5_o.replay || st5_o.row_fixed || (|st5_o.row_bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_marked_q <= '0;
    end else if (st5_o.valid && st5_o.op.kind == BOP_SNOOP) begin
      snp_marked_q[st5_o.op.pass.slot] <= snp_back;
    end
  end

  // A read or poison mark of the snoop's line would replay it at stage 4
  always_comb begin
    snp_line_busy = 1'b0;
    for (int stage = 0; stage < DATA_STAGES; stage++) begin
      if (data_read_i[stage] && data_line_i[stage] == snp_op_i.req.addr) snp_line_busy = 1'b1;
    end
    for (int entry = 0; entry < FIXUPS; entry++) begin
      if (mark_valid_i[entry] && mark_line_i[entry] == snp_op_i.req.addr) snp_line_busy = 1'b1;
    end
  end

  hdc_bank_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (init_done_o),
      .block_i          (s1_held),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .port_room_i      (port_room),
      .rsp_room_i       (rsp_room_i),
      .fix_valid_i      (fix_valid_i),
      .fix_op_i         (fix_op_i),
      .fix_take_o       (fix_take_o),
      .pass_valid_i     (pass_valid_i),
      .pass_op_i        (pass_op_i),
      .pass_take_o      (pass_take_o),
      .release_valid_i  (release_valid),
      .release_op_i     (release_op),
      .release_take_o   (release_take),
      .snp_valid_i      (snp_valid_i),
      .snp_op_i         (snp_op_i),
      .snp_marked_i     (snp_marked_q[snp_op_i.pass.slot]),
      .snp_line_busy_i  (snp_line_busy),
      .snp_take_o       (snp_take_o),
      .ss_valid_i       (ss_valid_i),
      .ss_op_i          (ss_op_i),
      .ss_room_i        (ss_room),
      .ss_take_o        (ss_take_o),
      .maint_valid_i    (maint_valid_i),
      .maint_op_i       (maint_op_i),
      .maint_room_i     (maint_room),
      .maint_take_o     (maint_take_o),
      .st5_valid_i      (st5_o.valid),
      .st5_set_i        (st5_o.set),
      .s1_valid_o       (s1_valid),
      .s1_op_o          (s1_op),
      .s1_wait_reserve_o(s1_wait_reserve),
      .s1_rsp_reserve_o (s1_rsp_reserve_o)
  );

  // STAGES 2 TO 4
  wait_idx_t                     park_idx;
  logic                          wait_insert;
  line_addr_t                    wait_insert_line;
  wait_idx_t                     wait_insert_idx;
  logic                          wait_hit;
  wait_idx_t                     wait_tail;
  logic                          wait_pass;
  wait_idx_t                     park_data_idx;
  logic       [WAIT_ENTRIES-1:0] wait_pred;
  logic       [WAIT_ENTRIES-1:0] wait_replayed;
  logic                          free_wait_now;
  logic                          wait_leave;
  wait_idx_t                     wait_leave_idx;
  logic                          wait_leave_pred_valid;
  wait_idx_t                     wait_leave_pred;

  hdc_tag_pipe #(
      .CFG       (CFG),
      .BANK      (BANK),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_tag_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .csr_i             (csr_i),
      .init_done_o       (init_done_o),
      .s1_valid_i        (s1_valid),
      .s1_op_i           (s1_op),
      .s1_held_o         (s1_held),
      .tag_we_i          (tag_we_i),
      .tag_row_i         (tag_row_i),
      .replay_i          (replay_i),
      .replay_set_i      (st5_o.set),
      .park_new_i        (park_i && !park_rec_i.op.wait_held),
      .park_line_i       (st5_o.op.req.addr),
      .park_idx_i        (park_idx),
      .insert_valid_i    (wait_insert),
      .insert_line_i     (wait_insert_line),
      .insert_idx_i      (wait_insert_idx),
      .free_i            (free_wait_now),
      .free_idx_i        (st5_o.op.wait_idx),
      .free_data_i       (free_wait_data_i),
      .free_data_idx_i   (dt2_wait_idx_i),
      .park_data_new_i   (park_data_i && !park_data_rec_i.op.wait_held),
      .park_data_line_i  (dt2_line_i),
      .park_data_idx_i   (park_data_idx),
      .data_read_i       (data_read_i),
      .data_line_i       (data_line_i),
      .mark_valid_i      (mark_valid_i),
      .mark_line_i       (mark_line_i),
      .wait_pred_i       (wait_pred),
      .wait_replayed_i   (wait_replayed),
      .leave_i           (wait_leave),
      .leave_idx_i       (wait_leave_idx),
      .leave_pred_valid_i(wait_leave_pred_valid),
      .leave_pred_i      (wait_leave_pred),
      .lookup_line_o     (lookup_line_o),
      .trk_hit_i         (trk_hit_i),
      .trk_idx_i         (trk_idx_i),
      .reserved_i        (trk_reserved_i),
      .set_busy_i        (set_busy_i),
      .set_trk_i         (set_trk_i),
      .wait_valid_i      (wait_hit),
      .wait_tail_i       (wait_tail),
      .wait_pass_i       (wait_pass),
      .vb_view_i         (vb_view_i),
      .plru_update_i     (plru_update_i),
      .plru_set_i        (st5_o.set),
      .plru_way_i        (plru_way_i),
      .st5_o             (st5_o),
      .st4_lb_o          (st4_lb_o)
  );

  // WAIT BUFFER
  hdc_wait_buf #(
      .KEPT      (WAIT_KEPT),
      .KEPT_MAINT(CFG.wait_maint),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_wait_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_room_o       (port_room),
      .ss_room_o         (ss_room),
      .maint_room_o      (maint_room),
      .reserve_i         (s1_wait_reserve),
      .unreserve_late_i  (unreserve_wait_i),
      .unreserve_data_i  (unreserve_wait_data_i),
      .lookup_line_i     (lookup_line_o),
      .lookup_valid_o    (wait_hit),
      .lookup_tail_o     (wait_tail),
      .lookup_pass_o     (wait_pass),
      .park_i            (park_i),
      .park_i_rec        (park_rec_i),
      .park_claim_i      (st5_o.valid && st5_o.op.wait_res),
      .park_pred_valid_i (st5_o.pred_valid && !st5_o.op.wait_held),
      .park_pred_i       (st5_o.pred),
      .park_idx_o        (park_idx),
      .insert_valid_o    (wait_insert),
      .insert_line_o     (wait_insert_line),
      .insert_idx_o      (wait_insert_idx),
      .park_data_i       (park_data_i),
      .park_data_rec_i   (park_data_rec_i),
      .park_data_idx_o   (park_data_idx),
      .pred_valid_o      (wait_pred),
      .replayed_o        (wait_replayed),
      .free_now_o        (free_wait_now),
      .leave_o           (wait_leave),
      .leave_idx_o       (wait_leave_idx),
      .leave_pred_valid_o(wait_leave_pred_valid),
      .leave_pred_o      (wait_leave_pred),
      .free_i            (free_wait_i),
      .free_idx_i        (st5_o.op.wait_idx),
      .free_data_i       (free_wait_data_i),
      .free_data_idx_i   (dt2_wait_idx_i),
      .release_valid_o   (release_valid),
      .release_op_o      (release_op),
      .release_take_i    (release_take),
      .trk_busy_i        (trk_busy_i),
      .trk_room_i        (trk_room_i),
      .trk_any_free_i    (trk_any_free_i),
      .dirty_grant_i     (dirty_grant_i),
      .notice_grant_i    (notice_grant_i),
      .lb_room_i         (lb_room_i),
      .vb_view_i         (vb_view_i),
      .used_o            (wait_used)
  );

  // CHECKS
  // A marked snoop goes back again only for an error in its own tag row
  `HDC_ASSERT_NEVER(snoop_set_replay_a, st5_o.valid && st5_o.op.kind == BOP_SNOOP && st5_o.replay &&
                                        snp_marked_q[st5_o.op.pass.slot])
  `HDC_COVER(snoop_marked_c, snp_valid_i && snp_marked_q[snp_op_i.pass.slot])
  `HDC_ASSERT(wait_never_overflows_a, int'(wait_used) <= WAIT_ENTRIES)
  `HDC_ASSERT_NEVER(ready_before_init_a, req_ready_o && !init_done_o)

endmodule
