// Tag pipeline stage 5: way select and the action of every operation kind.

`include "hdc_assert.svh"

module hdc_bank_stage5
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic    clk_i,  // checks only
    input logic    rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields each operation kind needs are read
    input stage5_t st5_i,
    // verilator lint_on UNUSEDSIGNAL

    // Trackers
    input logic                       trk_room_i,
    input logic                       trk_any_free_i,
    input trk_idx_t                   trk_free_i,
    input vb_view_t  [VB_ENTRIES-1:0] vb_view_i,
    input logic      [  TRACKERS-1:0] mergeable_i,
    input logic      [  TRACKERS-1:0] curr_mergeable_i,  // only no-allocate reads merge into a RdCurr
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields a pass needs are read
    input trk_view_t                  view_i,          // tracker of a pass or a lookup
    // verilator lint_on UNUSEDSIGNAL

    // Line buffers
    input  logic          lb_free_valid_i,
    input  lb_idx_t       lb_free_i,
    output lb_idx_t       lb_read_o,
    input  logic          lb_poison_i,
    input  granule_mask_t lb_bad_i,

    // Room for a poison mark in the fix-up queue
    input logic mark_room_i,

    // Victim buffer grants
    input vb_grant_t dirty_grant_i,
    input vb_grant_t notice_grant_i,

    output logic    lb_release_fix_o,
    output lb_idx_t lb_release_fix_lb_o,

    // Tag row
    output logic                     tag_we_o,
    output tag_word_t [MAX_WAYS-1:0] tag_row_o,
    output logic                     replay_o,

    // Wait buffer and slots
    output logic       park_o,
    output wait_park_t park_rec_o,
    output logic       unreserve_wait_o,
    output logic       free_wait_o,
    output logic       unreserve_rsp_o,

    // Tracker actions
    output logic       alloc_o,
    output trk_alloc_t alloc_rec_o,
    output logic       lb_take_o,
    output logic       merge_o,
    output merge_t     merge_target_o,
    output logic       pass_back_o,
    output logic       pass_done_o,
    output logic       fix_back_o,
    output logic       fix_done_o,

    // Victim buffer
    output logic      vb_alloc_o,
    output vb_alloc_t vb_alloc_rec_o,

    // Pseudo-LRU and data array
    output logic          plru_update_o,
    output way_t          plru_way_o,
    output logic          data_req_o,
    output logic          data_we_o,
    output way_t          data_way_o,
    output granule_mask_t data_wbad_o,
    output data_op_t      data_op_o,

    // Answers to the engines around the bank
    output logic          snp_rsp_valid_o,
    output bank_snp_rsp_t snp_rsp_o,
    output logic          ss_rsp_valid_o,
    output bank_ss_rsp_t  ss_rsp_o,
    output logic          maint_done_o,

    // Errors
    output err_event_t err_tag_o,
    output logic       fatal_o
);

  localparam int unsigned TAG_BITS = CFG.tag_bits;
  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SET_BITS = CFG.set_bits;

  bank_op_t op;
  logic is_port;
  logic is_pass;
  logic parks;  // holds a wait-buffer reservation or entry
  logic tag_error;
  // verilator lint_off UNUSEDSIGNAL
  // Only state, poison and bias of the hit word are read
  tag_word_t hit_word;
  // verilator lint_on UNUSEDSIGNAL
  tag_word_t victim_word;
  logic hit_host_owned;
  logic victim_host_owned;
  logic victim_valid;
  logic victim_dirty;
  logic victim_notice;
  logic keeps_data_slot;
  line_addr_t victim_line;
  logic upgrade;
  logic no_alloc;
  logic line_held;

  assign op = st5_i.op;
  assign is_port = (op.kind == BOP_READ) || (op.kind == BOP_WRITE);
  assign is_pass = op.kind inside {BOP_SNOOP, BOP_SELF_SNOOP, BOP_MAINT};
  assign parks = is_port || (op.kind inside {BOP_SELF_SNOOP, BOP_MAINT});
  assign tag_error = st5_i.row_fixed || (|st5_i.row_bad);
  assign hit_word = st5_i.hit_word;
  assign victim_word = st5_i.victim_word;
  assign hit_host_owned = !st5_i.devmem || hit_word.bias == BIAS_HOST;
  assign victim_host_owned = !st5_i.victim_devmem || victim_word.bias == BIAS_HOST;
  assign victim_valid = victim_word.state != MESI_I;
  assign victim_dirty = victim_word.state == MESI_M;
  assign victim_notice = victim_word.state == MESI_E && victim_host_owned;
  assign victim_line = {victim_word.tag[TAG_BITS-1:0], st5_i.set[SET_BITS-1:0], BANK_BITS'(BANK)};
  assign lb_read_o = op.fix_lb;
  assign lb_release_fix_lb_o = op.fix_lb;
  assign upgrade = st5_i.hit;
  assign no_alloc = op.kind == BOP_READ && !op.req.alloc && !st5_i.devmem;

  // The tracker seen at stage 3 may have freed since, or been taken for another line
  assign line_held = view_i.busy && view_i.req.addr == op.req.addr;

  // PASSES FROM THE ENGINES
  logic          pass_tag_we;
  way_t          pass_tag_way;
  mesi_e         pass_tag_state;
  logic          pass_replay;
  logic          pass_park;
  wait_park_t    pass_park_rec;
  logic          pass_alloc;
  trk_alloc_t    pass_alloc_rec;
  logic          pass_vb_alloc;
  vb_alloc_t     pass_vb_alloc_rec;
  logic          pass_data_req;
  data_op_t      pass_data_op;
  logic          pass_snp_valid;
  logic          pass_lb_take;
  bank_snp_rsp_t pass_snp_rsp;

  hdc_bank_stage5_pass #(
      .CFG       (CFG),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (st5_i.valid && !st5_i.replay && !tag_error && is_pass),
      .st5_i          (st5_i),
      .view_i         (view_i),
      .trk_room_i     (trk_room_i),
      .trk_any_free_i (trk_any_free_i),
      .trk_free_i     (trk_free_i),
      .vb_view_i      (vb_view_i),
      .dirty_grant_i  (dirty_grant_i),
      .notice_grant_i (notice_grant_i),
      .lb_free_valid_i(lb_free_valid_i),
      .lb_free_i      (lb_free_i),
      .mark_room_i    (mark_room_i),
      .lb_take_o      (pass_lb_take),
      .tag_we_o       (pass_tag_we),
      .tag_way_o      (pass_tag_way),
      .tag_state_o    (pass_tag_state),
      .replay_o       (pass_replay),
      .park_o         (pass_park),
      .park_rec_o     (pass_park_rec),
      .alloc_o        (pass_alloc),
      .alloc_rec_o    (pass_alloc_rec),
      .vb_alloc_o     (pass_vb_alloc),
      .vb_alloc_rec_o (pass_vb_alloc_rec),
      .data_req_o     (pass_data_req),
      .data_op_o      (pass_data_op),
      .snp_rsp_valid_o(pass_snp_valid),
      .snp_rsp_o      (pass_snp_rsp),
      .ss_rsp_valid_o (ss_rsp_valid_o),
      .ss_rsp_o       (ss_rsp_o),
      .maint_done_o   (maint_done_o)
  );

  always_comb begin
    tag_we_o = 1'b0;
    tag_row_o = st5_i.row;
    replay_o = 1'b0;
    park_o = 1'b0;
    park_rec_o = '{op: op, reason: WAIT_READY, wake_trk: '0, wake_vb: '0};
    alloc_o = 1'b0;
    alloc_rec_o = '0;
    alloc_rec_o.req = op.req;
    lb_take_o = 1'b0;
    merge_o = 1'b0;
    merge_target_o = '{port: op.req.port, rob: op.req.rob};
    pass_back_o = 1'b0;
    pass_done_o = 1'b0;
    fix_back_o = 1'b0;
    fix_done_o = 1'b0;
    lb_release_fix_o = 1'b0;
    vb_alloc_o = 1'b0;
    vb_alloc_rec_o = '{idx: '0, kind: VB_CLEAN_NOTICE, addr: victim_line};
    plru_update_o = 1'b0;
    plru_way_o = st5_i.hit_way;
    data_req_o = 1'b0;
    data_we_o = 1'b0;
    // The way is chosen at stage 4, ahead of the decision to access the array
    data_way_o = (op.kind inside {BOP_INSTALL, BOP_WRITE_PASS}) ? view_i.way : st5_i.data_way;
    // The granules to poison matter only on a write, which takes them from the buffer
    data_wbad_o = lb_bad_i;
    data_op_o = '0;
    data_op_o.op = op;
    data_op_o.clean = (hit_word.state == MESI_S) || (hit_word.state == MESI_E);
    data_op_o.host_owned = hit_host_owned;
    data_op_o.tag_poison = hit_word.poison;
    data_op_o.trk = op.trk;
    err_tag_o = '0;
    fatal_o = 1'b0;
    snp_rsp_valid_o = pass_snp_valid;
    snp_rsp_o = pass_snp_rsp;

    if (st5_i.valid) begin
      if (st5_i.replay || tag_error) begin
        // REPLAY
        // A corrected row is written back first, and the operation runs again.
        // Parking needs no replay of younger operations, because the tail of
        // each line is passed to stages 3 and 4 directly.
        if (tag_error && !st5_i.replay && st5_i.tag_slot) begin
          tag_we_o = 1'b1;
          err_tag_o = '{
              valid: 1'b1,
              cls: (|st5_i.row_bad) ? ERR_FATAL : ERR_CORRECTABLE,
              src: ESRC_TAG,
              unit: 4'(BANK),
              syndrome: st5_i.syndrome,
              addr: op.req.addr
          };
          fatal_o = |st5_i.row_bad;
        end
        replay_o = tag_we_o;
        if (parks) begin
          park_o = 1'b1;
          park_rec_o.op = op;
        end else if (op.kind == BOP_SNOOP) begin
          snp_rsp_valid_o  = 1'b1;
          snp_rsp_o.result = SNR_RETRY;
        end else if (op.kind == BOP_FIXUP) begin
          fix_back_o = 1'b1;
        end else begin
          pass_back_o = 1'b1;
        end
      end else begin
        unique case (op.kind)
          BOP_SNOOP, BOP_SELF_SNOOP, BOP_MAINT: begin
            tag_we_o = pass_tag_we;
            if (pass_tag_we) begin
              if (pass_tag_state == MESI_I) begin
                tag_row_o[pass_tag_way] = '0;
              end else begin
                tag_row_o[pass_tag_way].state = pass_tag_state;
              end
            end
            replay_o = pass_replay;
            park_o = pass_park;
            park_rec_o = pass_park_rec;
            alloc_o = pass_alloc;
            alloc_rec_o = pass_alloc_rec;
            vb_alloc_o = pass_vb_alloc;
            vb_alloc_rec_o = pass_vb_alloc_rec;
            data_req_o = pass_data_req;
            data_op_o = pass_data_op;
            lb_take_o = pass_lb_take;
          end

          BOP_INSTALL, BOP_WRITE_PASS: begin
            // INSTALL AND WRITE PASS
            pass_done_o = 1'b1;
            replay_o = 1'b1;
            if (view_i.install) begin
              tag_we_o = 1'b1;
              if (op.kind == BOP_WRITE_PASS) begin
                tag_row_o[view_i.way].state = MESI_M;
              end else begin
                tag_row_o[view_i.way] = '0;
                tag_row_o[view_i.way].tag[TAG_BITS-1:0] = op.req.addr[LINE_ADDR_W-1-:TAG_BITS];
                tag_row_o[view_i.way].state = view_i.state;
                tag_row_o[view_i.way].bias = view_i.bias;
              end
              tag_row_o[view_i.way].poison = lb_poison_i;
              plru_update_o = 1'b1;
              plru_way_o = view_i.way;
              data_req_o = 1'b1;
              data_we_o = 1'b1;
            end
            data_op_o.valid = 1'b1;
            data_op_o.kind = DT_PASS;
            data_op_o.lb = view_i.lb;
            if (view_i.is_write) begin
              data_op_o.rsp.kind = PRSP_WRITE;
              data_op_o.rsp.last = '0;
              data_op_o.rsp.target[0] = '{
                  port: view_i.req.port,
                  slot: rob_slot_t'(view_i.req.wslot)
              };
            end else begin
              data_op_o.rsp.kind = PRSP_READ;
              data_op_o.rsp.last = view_i.merges;
              data_op_o.rsp.target[0] = '{port: view_i.req.port, slot: view_i.req.rob};
              for (int merge = 0; merge < MERGES; merge++) begin
                data_op_o.rsp.target[merge+1] = '{
                    port: view_i.merge[merge].port,
                    slot: view_i.merge[merge].rob
                };
              end
            end
          end

          BOP_FIXUP: begin
            // FIX-UP AFTER AN UNCORRECTABLE DATA ERROR
            fix_done_o = 1'b1;
            if (op.fix_rewrite) begin
              // The line is written back only where the scrub found it
              lb_release_fix_o = 1'b1;
              if (st5_i.hit && st5_i.hit_way == op.pass.way) begin
                data_req_o  = 1'b1;
                data_we_o   = 1'b1;
              end
            end else if (st5_i.hit && op.fix_poison && hit_word.state == MESI_M) begin
              tag_we_o = 1'b1;
              tag_row_o[st5_i.hit_way].poison = 1'b1;
            end else if (st5_i.hit && !op.fix_poison && hit_word.state != MESI_M) begin
              if (hit_word.state == MESI_E && hit_host_owned) begin
                if (notice_grant_i.valid) begin
                  tag_we_o = 1'b1;
                  tag_row_o[st5_i.hit_way] = '0;
                  vb_alloc_o = 1'b1;
                  vb_alloc_rec_o = '{
                      idx: notice_grant_i.idx,
                      kind: VB_CLEAN_NOTICE,
                      addr: op.req.addr
                  };
                end else begin
                  fix_done_o = 1'b0;
                  fix_back_o = 1'b1;
                end
              end else begin
                tag_we_o = 1'b1;
                tag_row_o[st5_i.hit_way] = '0;
              end
            end
            replay_o = tag_we_o;
          end

          default: begin
            // PORT READ OR WRITE
            if (st5_i.pred_valid) begin
              park_o = 1'b1;
            end else if (st5_i.vb_hit) begin
              park_o = 1'b1;
              park_rec_o.reason = WAIT_VICTIM;
              park_rec_o.wake_vb = st5_i.vb_idx;
            end else if (st5_i.trk_hit && !line_held) begin
              // A lock released by the host memory engine replays no younger
              // lookup, so the request parks on order alone and looks again.
              park_o = 1'b1;
            end else if (st5_i.trk_hit) begin
              if (op.kind == BOP_READ &&
                  (mergeable_i[st5_i.trk_idx] || (no_alloc && curr_mergeable_i[st5_i.trk_idx]))) begin
                merge_o = 1'b1;
              end else begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_TRACKER;
                park_rec_o.wake_trk = st5_i.trk_idx;
              end
            end else if (st5_i.hit && op.kind == BOP_READ) begin
              // Read hit
              plru_update_o = 1'b1;
              data_req_o = 1'b1;
              data_op_o.valid = 1'b1;
              data_op_o.kind = DT_READ;
              data_op_o.rsp.kind = PRSP_READ;
              data_op_o.rsp.target[0] = '{port: op.req.port, slot: op.req.rob};
            end else if (st5_i.hit && hit_word.state != MESI_S) begin
              // Write hit in E or M: the tracker locks the line
              if (!trk_room_i) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_ANY_TRACKER;
              end else if (!lb_free_valid_i) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_LINE_BUFFER;
              end else begin
                alloc_o = 1'b1;
                alloc_rec_o.kind = TRK_WRITE_LOCK;
                alloc_rec_o.way = st5_i.hit_way;
                alloc_rec_o.has_way = 1'b1;
                alloc_rec_o.partial_hit = op.req.partial;
                alloc_rec_o.has_lb = 1'b1;
                alloc_rec_o.lb = lb_free_i;
                lb_take_o = 1'b1;
                replay_o = 1'b1;
                if (op.req.partial) begin
                  data_req_o = 1'b1;
                  data_op_o.valid = 1'b1;
                  data_op_o.kind = DT_OLD;
                  data_op_o.lb = lb_free_i;
                  data_op_o.trk = trk_free_i;
                end
              end
            end else begin
              // Miss, or a write to an S line
              if (!trk_room_i) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_ANY_TRACKER;
              end else if (!upgrade && !no_alloc && !st5_i.victim_ok) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_WAY;
                park_rec_o.wake_trk = st5_i.set_trk;
              end else if (!upgrade && !no_alloc && victim_dirty && !dirty_grant_i.valid) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_DIRTY_GRANT;
              end else if (!upgrade && !no_alloc && victim_notice && !notice_grant_i.valid) begin
                park_o = 1'b1;
                park_rec_o.reason = WAIT_NOTICE_GRANT;
              end else begin
                alloc_o  = 1'b1;
                replay_o = 1'b1;
                if (st5_i.devmem) begin
                  alloc_rec_o.kind = TRK_FREE;
                end else if (op.kind == BOP_WRITE) begin
                  alloc_rec_o.kind = TRK_RD_OWN;
                end else if (no_alloc) begin
                  alloc_rec_o.kind = TRK_RD_CURR;
                end else begin
                  alloc_rec_o.kind = TRK_RD_SHARED;
                end
                alloc_rec_o.has_way = !no_alloc;
                alloc_rec_o.way = upgrade ? st5_i.hit_way : st5_i.victim_way;

                // Victim leaves the set now, dirty data through the data stages
                if (!upgrade && !no_alloc && victim_valid) begin
                  tag_we_o = 1'b1;
                  tag_row_o[st5_i.victim_way] = '0;
                  if (victim_dirty) begin
                    vb_alloc_o = 1'b1;
                    vb_alloc_rec_o.idx = dirty_grant_i.idx;
                    vb_alloc_rec_o.kind = victim_host_owned ? VB_DIRTY_HOST : VB_DIRTY_DEVICE;
                    data_req_o = 1'b1;
                    data_op_o.valid = 1'b1;
                    data_op_o.kind = DT_VICTIM;
                    data_op_o.vb = dirty_grant_i.idx;
                    data_op_o.tag_poison = victim_word.poison;
                  end else if (victim_notice) begin
                    vb_alloc_o = 1'b1;
                    vb_alloc_rec_o.idx = notice_grant_i.idx;
                  end
                end
              end
            end

          end
        endcase
      end
    end

    // SLOTS
    // A read or a partial write hit keeps its wait slot until the data stages
    // show that no replay is needed.
    keeps_data_slot = data_op_o.valid && (data_op_o.kind == DT_READ || data_op_o.kind == DT_OLD);
    unreserve_wait_o = st5_i.valid && op.wait_res && !park_o && !keeps_data_slot;
    free_wait_o = st5_i.valid && op.wait_held && !park_o && !keeps_data_slot;
    unreserve_rsp_o = st5_i.valid && op.rsp_res &&
                      !(data_op_o.valid && (data_op_o.kind == DT_READ || data_op_o.kind == DT_PASS));
    park_rec_o.op.rsp_res = 1'b0;
  end

  // CHECKS
  `HDC_ASSERT_NEVER(write_without_slot_a, tag_we_o && !st5_i.tag_slot)
  `HDC_ASSERT_NEVER(alloc_and_park_a, alloc_o && park_o)
  `HDC_ASSERT_NEVER(pass_lb_a, st5_i.valid && (op.kind inside {BOP_INSTALL, BOP_WRITE_PASS}) &&
                                   view_i.install && op.fix_lb != view_i.lb)
  `HDC_ASSERT_NEVER(victim_without_grant_a,
                    vb_alloc_o && !(dirty_grant_i.valid || notice_grant_i.valid))
  `HDC_ASSERT_NEVER(park_pass_a, park_o && !parks)
  `HDC_ASSERT_NEVER(port_takes_kept_a, alloc_o && is_port && !trk_room_i)
  `HDC_ASSERT_NEVER(snoop_without_answer_a, st5_i.valid && op.kind == BOP_SNOOP && !snp_rsp_valid_o)
  `HDC_ASSERT_NEVER(ss_answer_or_park_a,
                    st5_i.valid && op.kind == BOP_SELF_SNOOP && (ss_rsp_valid_o == park_o))

endmodule
