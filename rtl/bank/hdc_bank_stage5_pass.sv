// Stage-5 action of a snoop, self-snoop or maintenance pass on a clean lookup.

`include "hdc_assert.svh"

module hdc_bank_stage5_pass
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned VB_ENTRIES = 32,
    localparam int unsigned VB_VIEW_W = (VB_ENTRIES > 1) ? $clog2(VB_ENTRIES) : 1
) (
    input logic clk_i,  // checks only
    input logic rst_ni,
    input logic active_i,  // a pass in stage 5 without replay or tag error
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields each pass kind needs are read
    input stage5_t st5_i,
    input trk_view_t view_i,  // tracker found by the lookup
    // verilator lint_on UNUSEDSIGNAL

    // Resources
    input  logic                       trk_room_i,
    input  logic                       trk_any_free_i,
    input  trk_idx_t                   trk_free_i,
    input  vb_view_t  [VB_ENTRIES-1:0] vb_view_i,
    input  vb_grant_t                  dirty_grant_i,
    input  vb_grant_t                  notice_grant_i,
    input  logic                       lb_free_valid_i,
    input  lb_idx_t                    lb_free_i,
    output logic                       lb_take_o,

    // Room for a poison mark in the fix-up queue
    input logic mark_room_i,

    // Tag row: one way changes state, or is cleared when the state is I
    output logic  tag_we_o,
    output way_t  tag_way_o,
    output mesi_e tag_state_o,
    output logic  replay_o,

    // Wait buffer and trackers
    output logic       park_o,
    output wait_park_t park_rec_o,
    output logic       alloc_o,
    output trk_alloc_t alloc_rec_o,

    // Victim buffer and data array
    output logic      vb_alloc_o,
    output vb_alloc_t vb_alloc_rec_o,
    output logic      data_req_o,
    output data_op_t  data_op_o,

    // Answers
    output logic          snp_rsp_valid_o,
    output bank_snp_rsp_t snp_rsp_o,
    output logic          ss_rsp_valid_o,
    output bank_ss_rsp_t  ss_rsp_o,
    output logic          maint_done_o
);

  bank_op_t op;
  pass_info_t pass;
  logic line_locked;
  logic victim_held;
  logic hit_host_owned;
  tag_word_t hit_word;
  tag_word_t way_word;
  way_t way;
  logic evict_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The line address comes from the lookup
  tag_word_t evict_word;
  // verilator lint_on UNUSEDSIGNAL
  way_t evict_way;
  line_addr_t evict_line;
  logic evict_host_owned;
  logic ss_m_line;
  logic ss_lock;

  assign op = st5_i.op;
  assign pass = st5_i.op.pass;
  assign hit_word = st5_i.hit_word;
  assign hit_host_owned = !st5_i.devmem || hit_word.bias == BIAS_HOST;

  // A self-snoop write locks the line until its HBM write is answered, and a
  // read that must read HBM locks it until that data has arrived, so that no
  // device write it passed reaches HBM ahead of it.
  assign ss_m_line = st5_i.hit && hit_word.state == MESI_M;
  assign ss_lock = pass.ss_write || !ss_m_line;

  // The tracker seen at stage 3 may have freed since, or been taken for another line
  assign line_locked = st5_i.trk_hit && view_i.busy && view_i.req.addr == op.req.addr;

  // The entry seen at stage 3 may have retired since, and then the line is not cached.
  // A view position is below VB_ENTRIES, so the index is cut to the view's width.
  logic [VB_VIEW_W-1:0] view_place;

  assign view_place = st5_i.vb_idx[VB_VIEW_W-1:0];
  assign victim_held = st5_i.vb_hit && vb_view_i[view_place].valid &&
                       vb_view_i[view_place].addr == op.req.addr;

  // The way a maintenance pass removes
  assign way = pass.way;
  assign way_word = st5_i.row[way];
  assign evict_valid = pass.by_way ? (way_word.state != MESI_I) : st5_i.hit;
  assign evict_word = pass.by_way ? way_word : hit_word;
  assign evict_way = pass.by_way ? way : st5_i.hit_way;
  assign evict_line = pass.by_way ? st5_i.way_line : op.req.addr;
  assign evict_host_owned = !(pass.by_way ? st5_i.way_devmem : st5_i.devmem) ||
                            evict_word.bias == BIAS_HOST;

  always_comb begin
    tag_we_o = 1'b0;
    tag_way_o = st5_i.hit_way;
    tag_state_o = MESI_I;
    replay_o = 1'b0;
    park_o = 1'b0;
    park_rec_o = '{op: op, reason: WAIT_READY, wake_trk: '0, wake_vb: '0};
    alloc_o = 1'b0;
    alloc_rec_o = '0;
    alloc_rec_o.req = op.req;
    vb_alloc_o = 1'b0;
    vb_alloc_rec_o = '{idx: '0, kind: VB_CLEAN_NOTICE, addr: evict_line};
    data_req_o = 1'b0;
    data_op_o = '0;
    data_op_o.op = op;
    data_op_o.tag_poison = hit_word.poison;
    data_op_o.host_owned = hit_host_owned;
    data_op_o.trk = op.trk;
    snp_rsp_valid_o = 1'b0;
    snp_rsp_o = '{
        slot: pass.slot,
        result: SNR_ANSWER,
        rsp: RSP_I_HIT_I,
        data: 1'b0,
        vb: st5_i.vb_idx,
        trk: st5_i.trk_idx
    };
    ss_rsp_valid_o = 1'b0;
    ss_rsp_o = '{trk: pass.hm_trk, m_data: 1'b0, locked: 1'b0, lock: trk_free_i};
    maint_done_o = 1'b0;
    lb_take_o = 1'b0;

    if (active_i) begin
      unique case (op.kind)
        BOP_SNOOP: begin
          // SNOOP
          snp_rsp_valid_o = 1'b1;
          if (st5_i.hit && !hit_host_owned) begin
            snp_rsp_o.rsp = RSP_I_HIT_I;
          end else if (line_locked && view_i.holds_snoop) begin
            snp_rsp_o.result = SNR_WAIT;
          end else if (victim_held) begin
            snp_rsp_o.result = SNR_VICTIM;
          end else if (st5_i.hit && hit_host_owned) begin
            unique case (hit_word.state)
              // An M line kept after SnpCur may owe a poison mark, so the
              // snoop is sent again while the fix-up queue has no room.
              MESI_M: begin
                if (pass.snp_op == SNP_CUR && !hit_word.poison && !mark_room_i) begin
                  snp_rsp_o.result = SNR_RETRY;
                end else begin
                  snp_rsp_o.rsp = (pass.snp_op == SNP_CUR) ? RSP_V_FWD_V : RSP_I_FWD_M;
                  snp_rsp_o.data = 1'b1;
                  tag_we_o = (pass.snp_op != SNP_CUR);
                  data_req_o = 1'b1;
                  data_op_o.valid = 1'b1;
                  data_op_o.kind = DT_SNOOP;
                end
              end
              MESI_E, MESI_S: begin
                unique case (pass.snp_op)
                  SNP_DATA: begin
                    snp_rsp_o.rsp = RSP_S_HIT_SE;
                    tag_we_o = (hit_word.state == MESI_E);
                    tag_state_o = MESI_S;
                  end
                  SNP_INV: begin
                    snp_rsp_o.rsp = RSP_I_HIT_SE;
                    tag_we_o = 1'b1;
                  end
                  default: snp_rsp_o.rsp = RSP_V_HIT_V;
                endcase
              end
              default: ;
            endcase
          end
        end

        BOP_SELF_SNOOP: begin
          // SELF-SNOOP
          // Parked device requests of the line are passed only while the
          // oldest of them waits for a bank resource of no line.
          if (st5_i.pred_valid && !st5_i.wait_pass) begin
            park_o = 1'b1;
          end else if (st5_i.vb_hit) begin
            park_o = 1'b1;
            park_rec_o.reason = WAIT_VICTIM;
            park_rec_o.wake_vb = st5_i.vb_idx;
          end else if (line_locked) begin
            park_o = 1'b1;
            park_rec_o.reason = WAIT_TRACKER;
            park_rec_o.wake_trk = st5_i.trk_idx;
          end else if (ss_lock && !trk_any_free_i) begin
            park_o = 1'b1;
            park_rec_o.reason = WAIT_FREE_TRACKER;
          end else if (!pass.ss_write && ss_m_line && !hit_word.poison &&
                       !mark_room_i) begin
            park_o = 1'b1;
          end else begin
            ss_rsp_valid_o  = 1'b1;
            ss_rsp_o.m_data = ss_m_line;
            if (ss_rsp_o.m_data) begin
              data_req_o = 1'b1;
              data_op_o.valid = 1'b1;
              data_op_o.kind = DT_SS;
            end
            if (ss_lock) begin
              ss_rsp_o.locked = 1'b1;
              alloc_o = 1'b1;
              alloc_rec_o.kind = TRK_SELF_SNOOP;
              alloc_rec_o.req.op = pass.ss_write ? LOP_WRITE : LOP_READ;
              replay_o = 1'b1;
              tag_we_o = st5_i.hit && pass.ss_write;
            end
          end
        end

        BOP_MAINT: begin
          // MAINTENANCE, FLIP AND SCRUB
          if (pass.by_way) begin
            if (pass.maint_op != MOP_SCRUB && st5_i.reserved[way]) begin
              park_o = 1'b1;
              park_rec_o.reason = WAIT_TRACKER;
              park_rec_o.wake_trk = st5_i.set_trk;
            end
          end else if (st5_i.pred_valid) begin
            park_o = 1'b1;
          end else if (line_locked) begin
            park_o = 1'b1;
            park_rec_o.reason = WAIT_TRACKER;
            park_rec_o.wake_trk = st5_i.trk_idx;
          end

          if (!park_o) begin
            unique case (pass.maint_op)
              MOP_OWN: begin
                if (!trk_room_i) begin
                  park_o = 1'b1;
                  park_rec_o.reason = WAIT_ANY_TRACKER;
                end else begin
                  alloc_o = 1'b1;
                  alloc_rec_o.kind = TRK_FLIP;
                  replay_o = 1'b1;
                end
              end

              // A line buffer is taken for the corrected line, in case the
              // read finds a single-bit error.
              MOP_SCRUB: begin
                if (evict_valid && !lb_free_valid_i) begin
                  park_o = 1'b1;
                  park_rec_o.reason = WAIT_LINE_BUFFER;
                end else if (evict_valid && evict_word.state == MESI_M && !evict_word.poison &&
                             !mark_room_i) begin
                  park_o = 1'b1;
                end else if (evict_valid) begin
                  lb_take_o = 1'b1;
                  data_op_o.lb = lb_free_i;
                  data_req_o = 1'b1;
                  data_op_o.valid = 1'b1;
                  data_op_o.kind = DT_SCRUB;
                  data_op_o.op.req.addr = evict_line;
                  data_op_o.clean = (evict_word.state == MESI_S) || (evict_word.state == MESI_E);
                  data_op_o.tag_poison = evict_word.poison;
                  data_op_o.host_owned = evict_host_owned;
                end else begin
                  maint_done_o = 1'b1;
                end
              end

              default: begin
                // Flush or invalidate
                if (!evict_valid || pass.maint_op == MOP_INVAL ||
                    evict_word.state == MESI_S ||
                    (evict_word.state == MESI_E && !evict_host_owned)) begin
                  tag_we_o = evict_valid;
                end else if (evict_word.state == MESI_E) begin
                  if (!notice_grant_i.valid) begin
                    park_o = 1'b1;
                    park_rec_o.reason = WAIT_NOTICE_GRANT;
                  end else begin
                    tag_we_o = 1'b1;
                    vb_alloc_o = 1'b1;
                    vb_alloc_rec_o.idx = notice_grant_i.idx;
                  end
                end else if (!dirty_grant_i.valid) begin
                  park_o = 1'b1;
                  park_rec_o.reason = WAIT_DIRTY_GRANT;
                end else begin
                  tag_we_o = 1'b1;
                  vb_alloc_o = 1'b1;
                  vb_alloc_rec_o.idx = dirty_grant_i.idx;
                  vb_alloc_rec_o.kind = evict_host_owned ? VB_DIRTY_HOST : VB_DIRTY_DEVICE;
                  data_req_o = 1'b1;
                  data_op_o.valid = 1'b1;
                  data_op_o.kind = DT_VICTIM;
                  data_op_o.vb = dirty_grant_i.idx;
                  data_op_o.tag_poison = evict_word.poison;
                end
                tag_way_o = evict_way;
                maint_done_o = !park_o;
              end
            endcase
          end
        end

        default: ;
      endcase
    end

    if (tag_we_o) begin
      replay_o = 1'b1;
    end
  end

  // CHECKS
  `HDC_ASSERT_NEVER(snoop_parks_a, park_o && op.kind == BOP_SNOOP)
  `HDC_ASSERT_NEVER(
      snoop_waits_on_device_line_a,
      snp_rsp_valid_o && snp_rsp_o.result == SNR_WAIT && view_i.kind == TRK_SELF_SNOOP)
  `HDC_ASSERT_NEVER(answer_and_park_a,
                    (snp_rsp_valid_o || ss_rsp_valid_o || maint_done_o) && park_o)
  `HDC_ASSERT_NEVER(port_kind_a,
                    active_i && !(op.kind inside {BOP_SNOOP, BOP_SELF_SNOOP, BOP_MAINT}))
  `HDC_ASSERT_NEVER(ss_lock_without_tracker_a,
                    alloc_o && op.kind == BOP_SELF_SNOOP && !trk_any_free_i)
  `HDC_ASSERT_NEVER(flip_takes_kept_a, alloc_o && op.kind == BOP_MAINT && !trk_room_i)
  `HDC_ASSERT_NEVER(
      mark_without_room_a,
      data_req_o && !mark_room_i && !data_op_o.tag_poison && !data_op_o.clean && ((data_op_o.kind == DT_SNOOP && pass.snp_op == SNP_CUR) || (data_op_o.kind == DT_SS && !pass.ss_write) || data_op_o.kind == DT_SCRUB))
  `HDC_ASSERT_INIT(kept_trackers_a, CFG.self_snoop_trackers >= 1)
  `HDC_ASSERT_INIT(view_width_a, (1 << VB_VIEW_W) == VB_ENTRIES && VB_VIEW_W <= VB_IDX_W)
  `HDC_ASSERT_NEVER(view_place_range_a,
                    st5_i.valid && st5_i.vb_hit && int'(st5_i.vb_idx) >= VB_ENTRIES)

endmodule
