// Whole bank at four trackers and two sets, for snoops parked on a write lock that is dropped.

package hdc_lockdrop_formal_pkg;

  // The tag word holds at most 34 tag bits, so the bank cannot be built with
  // the 40 that two sets leave. Lines that differ only above them share a tag,
  // which takes no case away, because the cut tag RAM returns any row.
  function automatic hdc_cfg_pkg::hdc_cfg_t bank_cfg();
    hdc_cfg_pkg::hdc_cfg_t cfg;
    cfg = hdc_cfg_pkg::CFG_FORMAL;
    cfg.tag_bits = 34;
    return cfg;
  endfunction

endpackage

module hdc_lockdrop_formal
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_lockdrop_formal_pkg::bank_cfg(),
    localparam int unsigned BANK = 0,
    localparam int unsigned COUNT = CFG.trackers_per_bank,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices,
    localparam int unsigned LINE_W = 3  // eight lines of bank 0, four in each set
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,
    input logic     contain_i,

    input logic      req_valid_i,
    input line_req_t req_i,
    input logic      rsp_ready_i,
    input logic      pull_ready_i,
    input logic      wdata_valid_i,
    input wr_data_t  wdata_i,

    input logic       d2h_req_ready_i,
    input logic       h2d_rsp_valid_i,
    input h2d_rsp_t   h2d_rsp_i,
    input logic       rx_note_valid_i,
    input rx_note_t   rx_note_i,
    input logic       pool_rd_ready_i,
    input logic       pool_data_valid_i,
    input pool_data_t pool_data_i,

    input logic        hbm_rd_ready_i,
    input logic        hbm_rsp_valid_i,
    input hbm_rd_rsp_t hbm_rsp_i,
    input logic        hbm_rsp_logged_i,
    input logic        bias_req_ready_i,
    input logic        bias_rsp_valid_i,
    input bias_rsp_t   bias_rsp_i,

    input vb_grant_t                  vb_dirty_grant_i,
    input vb_grant_t                  vb_notice_grant_i,
    input vb_view_t  [VB_ENTRIES-1:0] vb_view_i,

    input logic          snp_valid_i,
    input bank_snp_req_t snp_i,

    input logic         ss_valid_i,
    input bank_ss_req_t ss_i,
    input logic         ss_unlock_valid_i,
    input trk_idx_t     ss_unlock_i,

    input logic            maint_valid_i,
    input bank_maint_req_t maint_i
);

  logic            init_done;
  logic            req_ready;
  logic            rsp_valid;
  port_rsp_t       rsp;
  logic            pull_valid;
  wr_pull_t        pull;
  logic            d2h_req_valid;
  d2h_req_t        d2h_req;
  logic            pool_rd_valid;
  pool_rd_t        pool_rd;
  logic            hbm_rd_valid;
  hbm_rd_req_t     hbm_rd;
  logic            hbm_rsp_ready;
  logic            bias_req_valid;
  bias_req_t       bias_req;
  logic            vb_alloc_valid;
  vb_alloc_t       vb_alloc;
  logic            vb_data_valid;
  vb_data_t        vb_data;
  logic            snp_ready;
  logic            snp_rsp_valid;
  bank_snp_rsp_t   snp_rsp;
  logic            snp_data_valid;
  snp_data_t       snp_data;
  logic            release_valid;
  trk_idx_t        release_idx;
  logic            ss_ready;
  logic            ss_rsp_valid;
  bank_ss_rsp_t    ss_rsp;
  logic            ss_data_valid;
  ss_data_t        ss_data;
  logic            maint_ready;
  logic            maint_done;
  err_event_t      err_tag;
  err_event_t      err_data;
  logic            fatal;

  hdc_bank #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_i            (csr_i),
      .contain_i        (contain_i),
      .init_done_o      (init_done),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_o            (rsp),
      .pull_valid_o     (pull_valid),
      .pull_ready_i     (pull_ready_i),
      .pull_o           (pull),
      .wdata_valid_i    (wdata_valid_i),
      .wdata_i          (wdata_i),
      .d2h_req_valid_o  (d2h_req_valid),
      .d2h_req_ready_i  (d2h_req_ready_i),
      .d2h_req_o        (d2h_req),
      .h2d_rsp_valid_i  (h2d_rsp_valid_i),
      .h2d_rsp_i        (h2d_rsp_i),
      .rx_note_valid_i  (rx_note_valid_i),
      .rx_note_i        (rx_note_i),
      .pool_rd_valid_o  (pool_rd_valid),
      .pool_rd_ready_i  (pool_rd_ready_i),
      .pool_rd_o        (pool_rd),
      .pool_data_valid_i(pool_data_valid_i),
      .pool_data_i      (pool_data_i),
      .hbm_rd_valid_o   (hbm_rd_valid),
      .hbm_rd_ready_i   (hbm_rd_ready_i),
      .hbm_rd_o         (hbm_rd),
      .hbm_rsp_valid_i  (hbm_rsp_valid_i),
      .hbm_rsp_ready_o  (hbm_rsp_ready),
      .hbm_rsp_i        (hbm_rsp_i),
      .hbm_rsp_logged_i (hbm_rsp_logged_i),
      .bias_req_valid_o (bias_req_valid),
      .bias_req_ready_i (bias_req_ready_i),
      .bias_req_o       (bias_req),
      .bias_rsp_valid_i (bias_rsp_valid_i),
      .bias_rsp_i       (bias_rsp_i),
      .vb_dirty_grant_i (vb_dirty_grant_i),
      .vb_notice_grant_i(vb_notice_grant_i),
      .vb_alloc_valid_o (vb_alloc_valid),
      .vb_alloc_o       (vb_alloc),
      .vb_data_valid_o  (vb_data_valid),
      .vb_data_o        (vb_data),
      .vb_view_i        (vb_view_i),
      .vb_retire_valid_i(1'b0),
      .vb_retire_addr_i ('0),
      .snp_valid_i      (snp_valid_i),
      .snp_ready_o      (snp_ready),
      .snp_i            (snp_i),
      .snp_rsp_valid_o  (snp_rsp_valid),
      .snp_rsp_o        (snp_rsp),
      .snp_data_valid_o (snp_data_valid),
      .snp_data_o       (snp_data),
      .release_valid_o  (release_valid),
      .release_o        (release_idx),
      .ss_valid_i       (ss_valid_i),
      .ss_ready_o       (ss_ready),
      .ss_i             (ss_i),
      .ss_rsp_valid_o   (ss_rsp_valid),
      .ss_rsp_o         (ss_rsp),
      .ss_data_valid_o  (ss_data_valid),
      .ss_data_o        (ss_data),
      .ss_unlock_valid_i(ss_unlock_valid_i),
      .ss_unlock_i      (ss_unlock_i),
      .maint_valid_i    (maint_valid_i),
      .maint_ready_o    (maint_ready),
      .maint_i          (maint_i),
      .maint_done_o     (maint_done),
      .err_tag_o        (err_tag),
      .err_data_o       (err_data),
      .fatal_o          (fatal)
  );

  // INTERNAL SIGNALS
  logic                       decide_valid;
  bank_snp_rsp_t              decide;
  logic                       cancel;
  trk_idx_t                   cancel_idx;

  assign decide_valid = u_bank.snp_rsp_valid;
  assign decide = u_bank.snp_rsp;
  assign cancel = u_bank.cancel;
  assign cancel_idx = u_bank.dt2.trk;

  // TRACKER STATE
  logic      [COUNT-1:0] busy;
  trk_kind_e [COUNT-1:0] trk_kind;

  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_trk
    assign busy[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.busy_q;
    assign trk_kind[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.kind_q;
  end

  // RESET
  logic started_q;
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
  always_comb if (started_q) assume (rst_ni);

  // SELF-SNOOP UNLOCKS
  // The host memory engine unlocks only the self-snoop lock it was given.
  always_comb begin
    if (rst_ni && ss_unlock_valid_i) begin
      assume (32'(ss_unlock_i) < COUNT && busy[ss_unlock_i[1:0]] &&
              trk_kind[ss_unlock_i[1:0]] == TRK_SELF_SNOOP);
    end
  end

  // LINE DATA ONLY WHEN ASKED FOR
  // Write data answers a pull, HBM data an HBM read and pool data a pool
  // read, each once. Left free, they let a write lock issue its pass while its
  // old line is still being read, and the drop then leaves that pass to free
  // the tracker's next owner.
  logic    [COUNT-1:0] trk_has_lb;
  lb_idx_t [COUNT-1:0] trk_lb;
  logic    [COUNT-1:0] trk_pull_sent;
  logic    [COUNT-1:0] trk_wdata;
  logic    [COUNT-1:0] trk_hbm_sent;
  logic    [COUNT-1:0] trk_pool_sent;
  logic    [COUNT-1:0] trk_fill;

  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_data
    assign trk_has_lb[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.has_lb_q;
    assign trk_lb[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.lb_q;
    assign trk_pull_sent[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.pull_sent_q;
    assign trk_wdata[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.wdata_q;
    assign trk_hbm_sent[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.hbm_sent_q;
    assign trk_pool_sent[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.pool_sent_q;
    assign trk_fill[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.fill_q;

    always_comb begin
      if (rst_ni && busy[trk] && trk_has_lb[trk]) begin
        if (wdata_valid_i && trk_lb[trk] == wdata_i.lb) assume (trk_pull_sent[trk] && !trk_wdata[trk]);
        if (pool_data_valid_i && trk_lb[trk] == pool_data_i.lb) assume (trk_pool_sent[trk] && !trk_fill[trk]);
      end
      if (rst_ni && hbm_rsp_valid_i && 32'(hbm_rsp_i.id) == trk) begin
        assume (busy[trk] && trk_hbm_sent[trk] && !trk_fill[trk]);
      end
    end
  end

  always_comb begin
    if (rst_ni && hbm_rsp_valid_i) assume (32'(hbm_rsp_i.id) < COUNT);
  end

  // SNOOPS PARKED ON A WRITE LOCK
  // A park is followed until its lock ends, by its pass or by a drop. A freed
  // tracker can be taken again before its release pulse, so the pulse would
  // carry a park over to the next lock of the tracker.
  logic [COUNT-1:0] parked_q;
  logic [COUNT-1:0] parks;

  always_comb begin
    for (int trk = 0; trk < COUNT; trk++) begin
      parks[trk] = decide_valid && decide.result == SNR_WAIT && 32'(decide.trk) == trk &&
                   busy[trk] && trk_kind[trk] == TRK_WRITE_LOCK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      for (int trk = 0; trk < COUNT; trk++) begin
        parked_q[trk] <= parks[trk] || (parked_q[trk] && busy[trk] &&
                                         !(cancel && 32'(cancel_idx) == trk));
      end
    end
  end

  // HP-T-10, HP-X-10: a dropped lock has no snoop parked on it
  always_comb begin
    if (rst_ni && cancel) begin
      hp_x_10_lock_drop_unparked : assert (32'(cancel_idx) < COUNT &&
                                           !parked_q[cancel_idx[1:0]] && !parks[cancel_idx[1:0]]);
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // An old-line read in a data stage belongs to the write lock that stage 5
  // took with it one or two cycles before. Taking the lock replayed every
  // operation of its set in stages 1 to 4, so none of them reaches stage 5
  // unreplayed while the read is in flight, and no snoop is parked on the lock.
  localparam int unsigned SET_LSB = CFG.bank_bits;
  localparam int unsigned SET_W = CFG.set_bits;

  data_op_t                           old_read       [2];
  logic                               old_valid      [2];
  logic       [                  1:0] old_trk        [2];
  line_addr_t [COUNT-1:0]             trk_line;
  logic       [      SET_W-1:0]       stage4_set;
  logic       [      SET_W-1:0]       stage5_set;
  logic                               stage4_valid;
  logic                               stage4_replay;

  assign old_read[0] = u_bank.u_back.u_data_path.dt1_q;
  assign old_read[1] = u_bank.u_back.u_data_path.dt2_q;
  assign stage4_valid = u_bank.u_front.u_tag_pipe.st4_q.valid;
  assign stage4_replay = u_bank.u_front.u_tag_pipe.st4_q.replay;
  assign stage4_set = u_bank.u_front.u_tag_pipe.st4_q.op.req.addr[SET_LSB+:SET_W];
  assign stage5_set = u_bank.st5.op.req.addr[SET_LSB+:SET_W];

  logic [COUNT-1:0] trk_old_wait;
  logic [COUNT-1:0] trk_pass_out;

  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_line
    assign trk_line[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.req_q.addr;
    assign trk_old_wait[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.old_wait_q;
    assign trk_pass_out[trk] = u_bank.u_trackers.gen_trk[trk].u_trk.pass_issued_q;
  end

  // A pass in the tag stages belongs to a busy tracker that issued it, and
  // each tracker has at most one there
  localparam int unsigned TAG_STAGES = 5;

  logic     [TAG_STAGES-1:0] stage_pass;
  trk_idx_t [TAG_STAGES-1:0] stage_trk;

  assign stage_pass[0] = u_bank.u_front.u_tag_pipe.st1_q.valid &&
                         u_bank.u_front.u_tag_pipe.st1_q.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS};
  assign stage_pass[1] = u_bank.u_front.u_tag_pipe.st2_q.valid &&
                         u_bank.u_front.u_tag_pipe.st2_q.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS};
  assign stage_pass[2] = u_bank.u_front.u_tag_pipe.st3_q.valid &&
                         u_bank.u_front.u_tag_pipe.st3_q.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS};
  assign stage_pass[3] = stage4_valid &&
                         u_bank.u_front.u_tag_pipe.st4_q.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS};
  assign stage_pass[4] = u_bank.st5.valid && u_bank.st5.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS};
  assign stage_trk[0] = u_bank.u_front.u_tag_pipe.st1_q.op.trk;
  assign stage_trk[1] = u_bank.u_front.u_tag_pipe.st2_q.op.trk;
  assign stage_trk[2] = u_bank.u_front.u_tag_pipe.st3_q.op.trk;
  assign stage_trk[3] = u_bank.u_front.u_tag_pipe.st4_q.op.trk;
  assign stage_trk[4] = u_bank.st5.op.trk;

  // Only trackers that install or write pass, and a write lock only once
  // its old line is in
  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_pass_kind
    always_comb begin
      if (rst_ni && busy[trk] && trk_pass_out[trk]) begin
        inv_pass_kind: assert (!(trk_kind[trk] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP}) &&
                               !trk_old_wait[trk]);
      end
    end
  end

  // A lock, a self-snoop or a flip reads no line data, and a write pulls its
  // data only once its old line is in
  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_no_fill
    always_comb begin
      if (rst_ni && busy[trk]) begin
        if (trk_kind[trk] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP, TRK_WRITE_LOCK}) begin
          inv_no_fill: assert (!trk_fill[trk] && !trk_hbm_sent[trk] && !trk_pool_sent[trk]);
        end
        if (trk_wdata[trk]) inv_wdata_pulled: assert (trk_pull_sent[trk]);
        if (trk_pull_sent[trk]) inv_pull_after_old: assert (!trk_old_wait[trk]);
        if (trk_old_wait[trk]) inv_old_wait_kind: assert (trk_kind[trk] == TRK_WRITE_LOCK);
        if (u_bank.u_trackers.gen_trk[trk].u_trk.bias_wait_q) begin
          inv_bias_wait_kind: assert (trk_kind[trk] == TRK_FREE);
        end
        inv_kind_legal: assert (32'(trk_kind[trk]) <= 32'(TRK_FLIP) && trk_kind[trk] != TRK_UPGRADE);
      end
    end
  end

  // Passes never park, so the wait buffer offers none
  for (genvar entry = 0; entry < WAIT_ENTRIES; entry++) begin : gen_parked_op
    always_comb begin
      if (rst_ni) begin
        inv_parked_not_pass: assert (!(u_bank.u_front.u_wait_buf.park_q[entry].op.kind inside
                                       {BOP_INSTALL, BOP_WRITE_PASS}));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      inv_insert_not_pass: assert (!(u_bank.u_front.u_wait_buf.insert_rec_q.op.kind inside
                                     {BOP_INSTALL, BOP_WRITE_PASS}));
    end
  end

  for (genvar stage = 0; stage < TAG_STAGES; stage++) begin : gen_pass
    always_comb begin
      if (rst_ni && stage_pass[stage]) begin
        inv_pass_owner: assert (32'(stage_trk[stage]) < COUNT && busy[stage_trk[stage][1:0]] &&
                                trk_pass_out[stage_trk[stage][1:0]]);
      end
    end

    for (genvar other = stage + 1; other < TAG_STAGES; other++) begin : gen_other
      always_comb begin
        if (rst_ni) begin
          inv_pass_once: assert (!(stage_pass[stage] && stage_pass[other] &&
                                   stage_trk[stage] == stage_trk[other]));
        end
      end
    end
  end

  for (genvar stage = 0; stage < 2; stage++) begin : gen_old_read
    assign old_valid[stage] = rst_ni && old_read[stage].valid && old_read[stage].kind == DT_OLD;
    assign old_trk[stage] = old_read[stage].trk[1:0];

    always_comb begin
      if (old_valid[stage]) begin
        inv_old_lock: assert (32'(old_read[stage].trk) < COUNT && busy[old_trk[stage]] &&
                              trk_kind[old_trk[stage]] == TRK_WRITE_LOCK);
        inv_old_line: assert (trk_line[old_trk[stage]] == old_read[stage].op.req.addr);
        inv_old_waits: assert (trk_old_wait[old_trk[stage]] && !trk_pass_out[old_trk[stage]]);
        inv_old_unparked: assert (!parked_q[old_trk[stage]]);
        if (u_bank.st5.valid &&
            stage5_set == old_read[stage].op.req.addr[SET_LSB+:SET_W]) begin
          inv_old_stage5_replay: assert (u_bank.st5.replay);
        end
      end
    end
  end

  always_comb begin
    if (old_valid[0] && stage4_valid &&
        stage4_set == old_read[0].op.req.addr[SET_LSB+:SET_W]) begin
      inv_old_stage4_replay: assert (stage4_replay);
    end
  end

  // Each tag stage carries the set of its line
  always_comb begin
    if (rst_ni) begin
      inv_set_stage1: assert (u_bank.u_front.u_tag_pipe.st1_q.set ==
                              set_t'(u_bank.u_front.u_tag_pipe.st1_q.op.req.addr[SET_LSB+:SET_W]));
      inv_set_stage2: assert (u_bank.u_front.u_tag_pipe.st2_q.set ==
                              set_t'(u_bank.u_front.u_tag_pipe.st2_q.op.req.addr[SET_LSB+:SET_W]));
      inv_set_stage3: assert (u_bank.u_front.u_tag_pipe.st3_q.set ==
                              set_t'(u_bank.u_front.u_tag_pipe.st3_q.op.req.addr[SET_LSB+:SET_W]));
      inv_set_stage4: assert (u_bank.u_front.u_tag_pipe.st4_q.set == set_t'(stage4_set));
      inv_set_stage5: assert (u_bank.st5.set == set_t'(stage5_set));
    end
  end

  // Stage 5 takes a tracker only while one is free
  always_comb begin
    if (rst_ni) begin
      inv_alloc_free: assert (!(u_bank.alloc && (&busy)));
      if (u_bank.u_trackers.room_q) begin
        inv_room: assert ($countones(busy) + CFG.self_snoop_trackers < COUNT);
      end
    end
  end

  // REACHED CASES
  // The write lock is dropped, a snoop waits on a write lock, and a snoop finds the lock in
  // its lookup yet reaches stage 5 replayed.
  always_comb begin
    if (rst_ni) begin
      lock_drop_c : cover (cancel);
      wait_on_lock_c : cover (|parks);
      snoop_replayed_c : cover (u_bank.st5.valid && u_bank.st5.op.kind == BOP_SNOOP && u_bank.st5.replay &&
                                u_bank.st5.trk_hit && busy[u_bank.st5.trk_idx[1:0]] &&
                                trk_kind[u_bank.st5.trk_idx[1:0]] == TRK_WRITE_LOCK);
    end
  end

endmodule
