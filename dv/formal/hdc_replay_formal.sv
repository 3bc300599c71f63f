// Whole bank at four trackers and two sets, for a reader that replays beside a stage-5 free of its line.

package hdc_replay_formal_pkg;

  // The tag word holds at most 34 tag bits, as in the lock-drop proof
  function automatic hdc_cfg_pkg::hdc_cfg_t bank_cfg();
    hdc_cfg_pkg::hdc_cfg_t cfg;
    cfg = hdc_cfg_pkg::CFG_FORMAL;
    cfg.tag_bits = 34;
    return cfg;
  endfunction

endpackage

module hdc_replay_formal
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_replay_formal_pkg::bank_cfg(),
    localparam int unsigned BANK = 0,
    localparam int unsigned COUNT = CFG.trackers_per_bank,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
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

  // WAIT BUFFER AND STAGES
  typedef logic [WAIT_ENTRIES-1:0] entry_mask_t;

  line_addr_t [WAIT_ENTRIES-1:0] entry_line;
  logic       [WAIT_ENTRIES-1:0] entry_valid;
  logic       [WAIT_ENTRIES-1:0] entry_flight;
  logic       [WAIT_ENTRIES-1:0] entry_replayed;
  logic       [WAIT_ENTRIES-1:0] entry_tail;

  bank_op_e   [WAIT_ENTRIES-1:0] entry_kind;

  for (genvar entry = 0; entry < WAIT_ENTRIES; entry++) begin : gen_entry
    assign entry_line[entry] = u_bank.u_front.u_wait_buf.park_q[entry].op.req.addr;
    assign entry_kind[entry] = u_bank.u_front.u_wait_buf.park_q[entry].op.kind;
  end

  assign entry_valid = u_bank.u_front.u_wait_buf.valid_q;
  assign entry_flight = u_bank.u_front.u_wait_buf.flight_q;
  assign entry_replayed = u_bank.u_front.u_wait_buf.replayed_q;
  assign entry_tail = u_bank.u_front.u_wait_buf.tail_q;

  logic       replay_new;
  line_addr_t replay_line;
  logic       free5;
  wait_idx_t  free5_idx;
  logic       free_data;
  wait_idx_t  free_data_idx;
  logic       leave;
  wait_idx_t  leave_idx;

  assign replay_new = u_bank.u_front.u_wait_buf.park_data_i &&
                      !u_bank.u_front.u_wait_buf.park_data_rec_i.op.wait_held;
  assign replay_line = u_bank.u_front.u_wait_buf.park_data_rec_i.op.req.addr;
  assign free5 = u_bank.u_front.u_wait_buf.free_now_o;
  assign free5_idx = u_bank.u_front.u_wait_buf.free_idx_i;
  assign free_data = u_bank.u_front.u_wait_buf.free_data_i;
  assign free_data_idx = u_bank.u_front.u_wait_buf.free_data_idx_i;
  assign leave = u_bank.u_front.u_wait_buf.leave_o;
  assign leave_idx = u_bank.u_front.u_wait_buf.leave_idx_o;

  // Entries that stay past this cycle
  logic [WAIT_ENTRIES-1:0] entry_kept;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      entry_kept[entry] = entry_valid[entry] &&
          !(free5 && free5_idx == wait_idx_t'(entry)) &&
          !(free_data && free_data_idx == wait_idx_t'(entry)) &&
          !(leave && leave_idx == wait_idx_t'(entry));
    end
  end

  // REPLAY BESIDE A YOUNGER FREE
  // A reader that replays from the data stages into a new entry never meets a
  // stage-5 free of an entry of its line that is not a replayed reader.
  logic younger_free;

  assign younger_free = free5 && entry_valid[free5_idx] && !entry_replayed[free5_idx] &&
                        entry_line[free5_idx] == replay_line;

  always_comb begin
    if (rst_ni) begin
      replay_beside_younger_free : assert (!(replay_new && younger_free));
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // Each is gathered into one flag, so that a failing step names the flag and
  // the trace shows the entries behind it.
  localparam int unsigned STAGES = 7;

  logic     [STAGES-1:0] stage_valid;
  bank_op_t [STAGES-1:0] stage_op;

  assign stage_valid[0] = u_bank.u_front.u_tag_pipe.st1_q.valid;
  assign stage_valid[1] = u_bank.u_front.u_tag_pipe.st2_q.valid;
  assign stage_valid[2] = u_bank.u_front.u_tag_pipe.st3_q.valid;
  assign stage_valid[3] = u_bank.u_front.u_tag_pipe.st4_q.valid;
  assign stage_valid[4] = u_bank.st5.valid;
  assign stage_valid[5] = u_bank.u_back.u_data_path.dt1_q.valid &&
                          u_bank.u_back.u_data_path.dt1_q.kind inside {DT_READ, DT_OLD};
  assign stage_valid[6] = u_bank.u_back.u_data_path.dt2_q.valid &&
                          u_bank.u_back.u_data_path.dt2_q.kind inside {DT_READ, DT_OLD};
  assign stage_op[0] = u_bank.u_front.u_tag_pipe.st1_q.op;
  assign stage_op[1] = u_bank.u_front.u_tag_pipe.st2_q.op;
  assign stage_op[2] = u_bank.u_front.u_tag_pipe.st3_q.op;
  assign stage_op[3] = u_bank.u_front.u_tag_pipe.st4_q.op;
  assign stage_op[4] = u_bank.st5.op;
  assign stage_op[5] = u_bank.u_back.u_data_path.dt1_q.op;
  assign stage_op[6] = u_bank.u_back.u_data_path.dt2_q.op;

  // Released operations in the stages
  logic      [STAGES-1:0] stage_held;
  wait_idx_t [STAGES-1:0] stage_idx;
  logic      [STAGES-1:0] held_bad;
  logic      [STAGES-1:0] held_twice;
  logic                   insert_valid;
  logic                   insert_held;
  wait_idx_t              insert_idx;
  line_addr_t             insert_line;

  assign insert_valid = u_bank.u_front.u_wait_buf.insert_valid_q;
  assign insert_held = u_bank.u_front.u_wait_buf.insert_held_q;
  assign insert_idx = u_bank.u_front.u_wait_buf.insert_idx_q;
  assign insert_line = u_bank.u_front.u_wait_buf.insert_rec_q.op.req.addr;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_held[stage] = stage_valid[stage] && stage_op[stage].wait_held;
      stage_idx[stage] = stage_op[stage].wait_idx;
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      held_bad[stage] = stage_held[stage] &&
          (!entry_valid[stage_idx[stage]] || !entry_flight[stage_idx[stage]] ||
           entry_line[stage_idx[stage]] != stage_op[stage].req.addr ||
          u_bank.u_front.u_wait_buf.park_q[stage_idx[stage]].op.kind != stage_op[stage].kind ||
           (insert_valid && insert_held && insert_idx == stage_idx[stage]));
      held_twice[stage] = 1'b0;
      for (int other = stage + 1; other < STAGES; other++) begin
        if (stage_held[stage] && stage_held[other] && stage_idx[stage] == stage_idx[other]) begin
          held_twice[stage] = 1'b1;
        end
      end
    end
  end

  // New operations with no predecessor at stages 4 and 5, and new readers in
  // the data stages, against the live entries of their line
  logic       stage4_new;
  line_addr_t stage4_line;
  logic       stage5_new;
  logic [WAIT_ENTRIES-1:0] stage4_bad;
  logic [WAIT_ENTRIES-1:0] stage5_bad;
  logic [WAIT_ENTRIES-1:0] dt1_bad;
  logic [WAIT_ENTRIES-1:0] dt2_bad;
  logic                    stage5_insert_bad;
  logic                    dt1_insert_bad;

  assign stage4_new = stage_valid[3] && !stage_op[3].wait_held &&
                      !u_bank.u_front.u_tag_pipe.pred_valid4;
  assign stage4_line = stage_op[3].req.addr;
  assign stage5_new = stage_valid[4] && !u_bank.st5.replay && !stage_op[4].wait_held &&
                      stage_op[4].kind inside {BOP_READ, BOP_WRITE} && !u_bank.st5.pred_valid;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      stage4_bad[entry] = stage4_new && entry_kept[entry] && entry_line[entry] == stage4_line;
      stage5_bad[entry] = stage5_new && entry_kept[entry] &&
                          entry_line[entry] == stage_op[4].req.addr;
      dt1_bad[entry] = stage_valid[5] && !stage_op[5].wait_held && entry_valid[entry] &&
                       !entry_replayed[entry] && entry_line[entry] == stage_op[5].req.addr;
      dt2_bad[entry] = stage_valid[6] && !stage_op[6].wait_held && entry_valid[entry] &&
                       !entry_replayed[entry] && entry_line[entry] == stage_op[6].req.addr;
    end
    stage5_insert_bad = stage5_new && insert_valid && !insert_held &&
                        insert_line == stage_op[4].req.addr;
    dt1_insert_bad = stage_valid[5] && !stage_op[5].wait_held && insert_valid && !insert_held &&
                     insert_line == stage_op[5].req.addr;
  end

  // The predecessor given to a new operation at stages 4 and 5 is an entry of
  // its line, live or about to be written
  function automatic logic entry_of_line(wait_idx_t idx, line_addr_t line, logic park_now);
    logic match;
    match = entry_valid[idx] && entry_line[idx] == line;
    if (insert_valid && !insert_held && insert_idx == idx && insert_line == line) match = 1'b1;
    if (park_now && u_bank.u_front.u_wait_buf.park_i &&
        !u_bank.u_front.u_wait_buf.park_i_rec.op.wait_held &&
        u_bank.u_front.u_wait_buf.park_idx_o == idx && stage_op[4].req.addr == line) begin
      match = 1'b1;
    end
    if (park_now && replay_new && u_bank.u_front.u_wait_buf.park_data_idx_o == idx &&
        replay_line == line) begin
      match = 1'b1;
    end
    return match;
  endfunction

  logic stage4_pred_bad;
  logic stage5_pred_bad;
  logic leave_mask_bad;
  logic insert_mask_bad;

  assign stage4_pred_bad = stage_valid[3] && !stage_op[3].wait_held &&
      u_bank.u_front.u_tag_pipe.pred_valid4 &&
      !entry_of_line(u_bank.u_front.u_tag_pipe.pred4, stage4_line, 1'b1);
  assign stage5_pred_bad = stage_valid[4] && !stage_op[4].wait_held && u_bank.st5.pred_valid &&
      !entry_of_line(u_bank.st5.pred, stage_op[4].req.addr, 1'b0);

  // A live predecessor is the tail of the line, or the entry that a leave in
  // this cycle makes the tail, and no newer entry of the line waits to be
  // written
  function automatic logic last_of_line(wait_idx_t idx, line_addr_t line);
    logic last;
    last = entry_tail[idx] || (leave && u_bank.u_front.u_wait_buf.leave_pred_valid_o &&
                               u_bank.u_front.u_wait_buf.leave_pred_o == idx && entry_tail[leave_idx]);
    if (insert_valid && !insert_held && insert_line == line) last = 1'b0;
    return last;
  endfunction

  logic stage4_tail_bad;
  logic stage5_tail_bad;

  assign stage4_tail_bad = stage_valid[3] && !stage_op[3].wait_held &&
      u_bank.u_front.u_tag_pipe.pred_valid4 && entry_valid[u_bank.u_front.u_tag_pipe.pred4] &&
      !last_of_line(u_bank.u_front.u_tag_pipe.pred4, stage4_line);
  assign stage5_tail_bad = stage_valid[4] && !stage_op[4].wait_held && u_bank.st5.pred_valid &&
      entry_valid[u_bank.st5.pred] && !last_of_line(u_bank.st5.pred, stage_op[4].req.addr);
  assign leave_mask_bad = u_bank.u_front.u_wait_buf.leave_mask_q !=
      (u_bank.u_front.u_wait_buf.leave_q ? entry_mask_t'(1) << leave_idx : '0);
  assign insert_mask_bad = u_bank.u_front.u_wait_buf.insert_mask_q !=
      ((insert_valid && !insert_held) ? entry_mask_t'(1) << insert_idx : '0);

  // RESERVATIONS
  // Every operation that holds a wait-buffer reservation is in a stage or in
  // the park register, and the reservations and live entries never exceed the
  // buffer. A new insert and a replay into a new entry then always find a free
  // entry, and the entry offered for release is live and waiting.
  localparam int unsigned COUNT_W = $clog2(WAIT_ENTRIES + 1);

  logic [COUNT_W-1:0] holders;
  logic               reserve_bad;
  logic               insert_target_bad;
  logic               offer_bad;

  always_comb begin
    holders = COUNT_W'(insert_valid && u_bank.u_front.u_wait_buf.insert_rec_q.op.wait_res);
    for (int stage = 0; stage < STAGES; stage++) begin
      holders = holders + COUNT_W'(stage_valid[stage] && stage_op[stage].wait_res);
    end
  end

  // New operations that may park hold a reservation, released ones do not
  logic [STAGES-1:0] stage_res_bad;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_res_bad[stage] = stage_valid[stage] &&
          (stage_op[stage].wait_held ? stage_op[stage].wait_res :
           (stage_op[stage].kind inside {BOP_READ, BOP_WRITE, BOP_SELF_SNOOP, BOP_MAINT} &&
            !stage_op[stage].wait_res));
    end
  end

  assign reserve_bad = holders != u_bank.u_front.u_wait_buf.reserved_q ||
                       int'(u_bank.u_front.u_wait_buf.used_o) > int'(WAIT_ENTRIES) ||
                       stage_res_bad != '0 ||
                       (insert_valid && (insert_held == u_bank.u_front.u_wait_buf.insert_rec_q.op.wait_res));
  assign insert_target_bad = insert_valid &&
      (insert_held ? (!entry_valid[insert_idx] || !entry_flight[insert_idx] ||
                      entry_line[insert_idx] != insert_line ||
                      entry_kind[insert_idx] != u_bank.u_front.u_wait_buf.insert_rec_q.op.kind) :
                     entry_valid[insert_idx]);
  assign offer_bad = u_bank.u_front.u_wait_buf.release_valid_o &&
                     (!entry_valid[u_bank.u_front.u_wait_buf.offer_idx_q] ||
                      entry_flight[u_bank.u_front.u_wait_buf.offer_idx_q]);

  // LINE ORDER
  // Each line with a live entry has exactly one tail, which has every other
  // entry of the line ahead of it. Any two entries of a line are ordered, and
  // an entry in flight heads its line or passed it. The set of an entry is its
  // predecessor's set and the predecessor. An entry inserted behind one that
  // frees at stage 5 in the insert cycle keeps its link for a cycle with an
  // empty set.
  entry_mask_t [WAIT_ENTRIES-1:0] ahead;
  logic        [WAIT_ENTRIES-1:0] entry_pred_valid;
  logic        [WAIT_ENTRIES-1:0] entry_passed;
  wait_idx_t   [WAIT_ENTRIES-1:0] entry_pred;
  logic        [WAIT_ENTRIES-1:0] tail_bad;
  logic        [WAIT_ENTRIES-1:0] ahead_bad;
  logic        [WAIT_ENTRIES-1:0] order_bad;
  logic        [WAIT_ENTRIES-1:0] flight_bad;
  logic        [WAIT_ENTRIES-1:0] passed_bad;
  logic        [WAIT_ENTRIES-1:0] replayed_bad;
  logic        [WAIT_ENTRIES-1:0][STAGES-1:0] stage_at;  // stages whose released operation is the entry

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_at[entry][stage] = stage_idx[stage] == wait_idx_t'(entry);
      end
    end
  end

  assign ahead = u_bank.u_front.u_wait_buf.u_order.ahead_q;
  assign entry_pred_valid = u_bank.u_front.u_wait_buf.pred_valid_q;
  assign entry_passed = u_bank.u_front.u_wait_buf.passed_q;
  assign entry_pred = u_bank.u_front.u_wait_buf.pred_q;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      logic has_tail;
      has_tail = 1'b0;
      tail_bad[entry] = entry_tail[entry] && !entry_valid[entry];
      order_bad[entry] = 1'b0;
      for (int other = 0; other < WAIT_ENTRIES; other++) begin
        if (entry_tail[other] && entry_line[other] == entry_line[entry]) has_tail = 1'b1;
        if (other != entry && entry_tail[entry] && entry_tail[other] &&
            entry_line[entry] == entry_line[other]) begin
          tail_bad[entry] = 1'b1;
        end
        if (other != entry && entry_valid[entry] && entry_valid[other]) begin
          if (entry_line[entry] == entry_line[other]) begin
            if (ahead[entry][other] == ahead[other][entry]) order_bad[entry] = 1'b1;
            if (entry_tail[entry] && !ahead[entry][other]) order_bad[entry] = 1'b1;
          end else if (ahead[entry][other]) begin
            order_bad[entry] = 1'b1;
          end
        end
      end
      if (entry_valid[entry] && !has_tail) tail_bad[entry] = 1'b1;
      ahead_bad[entry] = entry_valid[entry] &&
          ((ahead[entry] & ~entry_valid) != '0 || ahead[entry][entry] ||
           (ahead[entry] != '0 && !(entry_pred_valid[entry] && entry_valid[entry_pred[entry]])) ||
           (entry_pred_valid[entry] && entry_valid[entry_pred[entry]] &&
            ahead[entry] != (ahead[entry_pred[entry]] | (entry_mask_t'(1) << entry_pred[entry]))));
      flight_bad[entry] = entry_flight[entry] &&
          (!entry_valid[entry] || (entry_pred_valid[entry] && !entry_passed[entry]) ||
           !(|(stage_held & stage_at[entry]) || (insert_valid && insert_held && insert_idx == entry) ||
             u_bank.u_front.u_wait_buf.leave_mask_q[entry]));
      passed_bad[entry] = entry_passed[entry] &&
          (!entry_valid[entry] || !entry_flight[entry] || entry_kind[entry] != BOP_SELF_SNOOP);
      replayed_bad[entry] = entry_valid[entry] && entry_replayed[entry] &&
          (!(entry_kind[entry] inside {BOP_READ, BOP_WRITE}) ||
           (entry_pred_valid[entry] && entry_valid[entry_pred[entry]] &&
            !entry_replayed[entry_pred[entry]]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      inv_held: assert (held_bad == '0);
      inv_held_once: assert (held_twice == '0);
      inv_stage4_alone: assert (stage4_bad == '0);
      inv_stage5_alone: assert (stage5_bad == '0 && !stage5_insert_bad);
      inv_dt1_alone: assert (dt1_bad == '0 && !dt1_insert_bad);
      inv_dt2_alone: assert (dt2_bad == '0);
      inv_tail: assert (tail_bad == '0);
      inv_ahead: assert (ahead_bad == '0);
      inv_order: assert (order_bad == '0);
      inv_flight: assert (flight_bad == '0);
      inv_passed: assert (passed_bad == '0);
      inv_replayed: assert (replayed_bad == '0);
      inv_reserve: assert (!reserve_bad && !insert_target_bad);
      inv_offer: assert (!offer_bad);
      inv_pred_line: assert (!stage4_pred_bad && !stage5_pred_bad);
      inv_pred_tail: assert (!stage4_tail_bad && !stage5_tail_bad);
      inv_masks: assert (!leave_mask_bad && !insert_mask_bad);
    end
  end

  // REACHED CASES
  // A reader replays into a new entry in the cycle of a stage-5 free, and
  // three cycles after a stage-5 free of its own line, the nearest that a
  // reader can pass stage 5 behind a released entry of its line.
  localparam int unsigned FREE_HISTORY = 3;

  logic       [FREE_HISTORY-1:0] free5_q;
  line_addr_t [FREE_HISTORY-1:0] free5_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free5_q <= '0;
      free5_line_q <= '0;
    end else begin
      free5_q <= {free5_q[FREE_HISTORY-2:0], free5};
      free5_line_q <= {free5_line_q[FREE_HISTORY-2:0], entry_line[free5_idx]};
    end
  end

  always_comb begin
    if (rst_ni) begin
      replay_beside_free_c : cover (replay_new && free5);
      replay_after_line_free_c : cover (replay_new && free5_q[FREE_HISTORY-1] &&
                                        free5_line_q[FREE_HISTORY-1] == replay_line);
    end
  end

endmodule

// Wait buffer under a model of the tag stages, stage 5 and the data stages,
// for the same case as an induction that closes.
module hdc_replay_wait_formal
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam int unsigned VB_ENTRIES = 4,
    localparam int unsigned STAGES = 7,  // stages 1 to 5, then the two data stages
    localparam int unsigned STAGE5 = 4,
    localparam int unsigned LAST = STAGES - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Choices of the operations and of stage 5
    input logic       new_valid_i,
    input logic [1:0] new_line_i,
    input logic       park5_i,        // a new operation at stage 5 parks
    input logic       reader5_i,      // one that goes on reads through the data stages
    input logic [1:0] held5_i,        // a released one frees, parks again or reads on
    input logic       replay_i,       // a reader replays from the last data stage
    input wait_park_t park_rec_i,
    input logic       park_pred_valid_i,
    input wait_idx_t  park_pred_i,
    input logic       release_take_i,

    // Wake conditions
    input logic     [  TRACKERS-1:0] trk_busy_i,
    input logic                      trk_room_i,
    input logic                      trk_any_free_i,
    input logic                      dirty_grant_i,
    input logic                      notice_grant_i,
    input logic                      lb_room_i,
    input vb_view_t [VB_ENTRIES-1:0] vb_view_i
);

  typedef logic [WAIT_ENTRIES-1:0] entry_mask_t;

  // RESET
  logic started_q;
  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
  always_comb if (started_q) assume (rst_ni);

  // STAGES
  // Each stage holds one operation: a released one names its entry, a new
  // one its line, and in the data stages only readers remain.
  logic       [STAGES-1:0] stage_valid_q;
  logic       [STAGES-1:0] stage_held_q;
  wait_idx_t  [STAGES-1:0] stage_idx_q;
  line_addr_t [STAGES-1:0] stage_line_q;

  logic       park;
  wait_park_t park_rec;
  logic       free;
  logic       go_on;  // stage 5 sends its operation to the data stages
  logic       free_data;
  logic       park_data;
  wait_park_t park_data_rec;
  logic       release_valid;
  bank_op_t   release_op;
  logic       new_free_valid;
  logic       data_free_valid;

  wire stage5_valid = stage_valid_q[STAGE5];
  wire stage5_held = stage_held_q[STAGE5];
  wire last_valid = stage_valid_q[LAST];
  wire last_held = stage_held_q[LAST];

  always_comb begin
    park = 1'b0;
    free = 1'b0;
    go_on = 1'b0;
    park_rec = park_rec_i;
    park_rec.op.req.addr = stage_line_q[STAGE5];
    park_rec.op.wait_held = stage5_held;
    park_rec.op.wait_idx = stage_idx_q[STAGE5];
    park_rec.op.wait_res = !stage5_held;
    if (stage5_valid && stage5_held) begin
      free = held5_i == 2'd0;
      park = held5_i == 2'd1;
      go_on = held5_i >= 2'd2;
    end else if (stage5_valid) begin
      park = park5_i;
      go_on = !park5_i && reader5_i;
    end

    free_data = last_valid && last_held && !replay_i;
    park_data = last_valid && replay_i;
    park_data_rec = park_rec_i;
    park_data_rec.op.req.addr = stage_line_q[LAST];
    park_data_rec.op.wait_held = last_held;
    park_data_rec.op.wait_idx = stage_idx_q[LAST];
    park_data_rec.op.wait_res = !last_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_held_q <= '0;
      stage_idx_q <= '0;
      stage_line_q <= '0;
    end else begin
      stage_valid_q[0] <= release_take_i || new_valid_i;
      stage_held_q[0] <= release_take_i;
      stage_idx_q[0] <= release_op.wait_idx;
      stage_line_q[0] <= release_take_i ? release_op.req.addr : line_addr_t'(new_line_i);
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
        stage_held_q[stage] <= stage_held_q[stage-1];
        stage_idx_q[stage] <= stage_idx_q[stage-1];
        stage_line_q[stage] <= stage_line_q[stage-1];
      end
      stage_valid_q[STAGE5+1] <= go_on;
    end
  end

  hdc_wait_buf #(
      .VB_ENTRIES(VB_ENTRIES)
  ) u_wait_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_room_o       (),
      .ss_room_o         (),
      .maint_room_o      (),
      .reserve_i         (1'b0),
      .unreserve_late_i  (1'b0),
      .unreserve_data_i  (1'b0),
      .lookup_line_i     ('0),
      .lookup_valid_o    (),
      .lookup_tail_o     (),
      .lookup_pass_o     (),
      .park_i            (park),
      .park_i_rec        (park_rec),
      .park_claim_i      (stage5_valid && !stage5_held),
      .park_pred_valid_i (park_pred_valid_i),
      .park_pred_i       (park_pred_i),
      .park_idx_o        (),
      .insert_valid_o    (),
      .insert_line_o     (),
      .insert_idx_o      (),
      .park_data_i       (park_data),
      .park_data_rec_i   (park_data_rec),
      .park_data_idx_o   (),
      .pred_valid_o      (),
      .replayed_o        (),
      .free_now_o        (),
      .leave_o           (),
      .leave_idx_o       (),
      .leave_pred_valid_o(),
      .leave_pred_o      (),
      .free_i            (free),
      .free_idx_i        (stage_idx_q[STAGE5]),
      .free_data_i       (free_data),
      .free_data_idx_i   (stage_idx_q[LAST]),
      .release_valid_o   (release_valid),
      .release_op_o      (release_op),
      .release_take_i    (release_take_i),
      .trk_busy_i        (trk_busy_i),
      .trk_room_i        (trk_room_i),
      .trk_any_free_i    (trk_any_free_i),
      .dirty_grant_i     (dirty_grant_i),
      .notice_grant_i    (notice_grant_i),
      .lb_room_i         (lb_room_i),
      .vb_view_i         (vb_view_i),
      .used_o            ()
  );

  // ENTRY STATE
  entry_mask_t valid;
  entry_mask_t flight_q;
  entry_mask_t replayed_q;
  entry_mask_t leave_mask_q;
  entry_mask_t passed_q;
  logic        insert_valid_q;
  logic        insert_held_q;
  wait_idx_t   insert_idx_q;
  line_addr_t  insert_line_q;
  line_addr_t  [WAIT_ENTRIES-1:0] entry_line;

  assign valid = u_wait_buf.valid;
  assign flight_q = u_wait_buf.flight_q;
  assign replayed_q = u_wait_buf.replayed_q;
  assign leave_mask_q = u_wait_buf.leave_mask_q;
  assign passed_q = u_wait_buf.passed_q;
  assign insert_valid_q = u_wait_buf.insert_valid_q;
  assign insert_held_q = u_wait_buf.insert_held_q;
  assign insert_idx_q = u_wait_buf.insert_idx_q;
  assign insert_line_q = u_wait_buf.insert_rec_q.op.req.addr;
  assign new_free_valid = u_wait_buf.new_valid;
  assign data_free_valid = u_wait_buf.data_idx_valid;

  for (genvar entry = 0; entry < WAIT_ENTRIES; entry++) begin : gen_line
    assign entry_line[entry] = u_wait_buf.park_q[entry].op.req.addr;
  end

  // INPUTS THE BANK GIVES
  // The arbiter takes only the offered release, and stage 1 takes one
  // operation. A new operation holds a reservation, so its park and its
  // replay find a free entry. A new operation that goes on at stage 5 had no
  // live entry of its line and none in the park register: this is the tag
  // stages' predecessor rule, which the whole-bank run checks as an
  // invariant.
  entry_mask_t line_kept;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      line_kept[entry] = valid[entry] && entry_line[entry] == stage_line_q[STAGE5] &&
          !(free_data && stage_idx_q[LAST] == wait_idx_t'(entry)) && !leave_mask_q[entry];
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (release_take_i) assume (release_valid);
      if (release_take_i) assume (!new_valid_i);
      if (park && !stage5_held) assume (new_free_valid);
      if (park_data && !last_held) assume (data_free_valid);
      if (stage5_valid && !stage5_held && !park) begin
        assume (line_kept == '0);
        assume (!(insert_valid_q && !insert_held_q && insert_line_q == stage_line_q[STAGE5]));
      end
    end
  end

  // REPLAY BESIDE A YOUNGER FREE
  logic younger_free;

  assign younger_free = park_data && !last_held && free && !passed_q[stage_idx_q[STAGE5]] &&
                        valid[stage_idx_q[STAGE5]] && !leave_mask_q[stage_idx_q[STAGE5]] &&
                        !replayed_q[stage_idx_q[STAGE5]] &&
                        entry_line[stage_idx_q[STAGE5]] == stage_line_q[LAST];

  always_comb begin
    if (rst_ni) begin
      replay_beside_younger_free : assert (!younger_free);
    end
  end

  // INVARIANTS
  // A released operation in a stage names a live entry of its line that is
  // in flight, no other stage names it, and the park register holds none of
  // them. A new reader in the data stages has no live entry of its line but
  // replayed ones, none in flight. In the first data stage none of them is on
  // offer, and the park register is empty, because stage 5 held the reader
  // in the cycle before.
  logic [STAGES-1:0] held_bad;
  logic [STAGES-1:0] reader_bad;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      held_bad[stage] = stage_valid_q[stage] && stage_held_q[stage] &&
          (!valid[stage_idx_q[stage]] || !flight_q[stage_idx_q[stage]] ||
           entry_line[stage_idx_q[stage]] != stage_line_q[stage] ||
           (insert_valid_q && insert_held_q && insert_idx_q == stage_idx_q[stage]));
      for (int other = stage + 1; other < STAGES; other++) begin
        if (stage_valid_q[stage] && stage_held_q[stage] && stage_valid_q[other] && stage_held_q[other] &&
            stage_idx_q[stage] == stage_idx_q[other]) begin
          held_bad[stage] = 1'b1;
        end
      end
      reader_bad[stage] = 1'b0;
      if (stage > STAGE5 && stage_valid_q[stage] && !stage_held_q[stage]) begin
        for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
          if (valid[entry] && entry_line[entry] == stage_line_q[stage] && !leave_mask_q[entry] &&
              (!replayed_q[entry] || flight_q[entry] ||
               (stage == STAGE5 + 1 && release_valid && u_wait_buf.offer_idx_q == wait_idx_t'(entry)))) begin
            reader_bad[stage] = 1'b1;
          end
        end
        if (stage == STAGE5 + 1 && insert_valid_q) begin
          reader_bad[stage] = 1'b1;
        end
      end
    end
  end

  // The offered entry is live and waiting, an insert writes a free entry or
  // the entry of the released operation that parks again, and the masks
  // decode their registers
  logic offer_bad;
  logic insert_bad;
  logic mask_bad;

  assign offer_bad = release_valid &&
      (!valid[u_wait_buf.offer_idx_q] || flight_q[u_wait_buf.offer_idx_q]);
  assign insert_bad = insert_valid_q &&
      (insert_held_q ? (!valid[insert_idx_q] || !flight_q[insert_idx_q] ||
                        entry_line[insert_idx_q] != insert_line_q) :
                       valid[insert_idx_q]);
  assign mask_bad = u_wait_buf.insert_mask_q !=
          ((insert_valid_q && !insert_held_q) ? entry_mask_t'(1) << insert_idx_q : '0) ||
      leave_mask_q != (u_wait_buf.leave_q ? entry_mask_t'(1) << u_wait_buf.leave_idx_q : '0);

  always_comb begin
    if (rst_ni) begin
      inv_held : assert (held_bad == '0);
      inv_reader : assert (reader_bad == '0);
      inv_offer : assert (!offer_bad);
      inv_insert : assert (!insert_bad);
      inv_masks : assert (!mask_bad);
    end
  end

  // REACHED CASES
  // A new reader replays beside a stage-5 free, and beside one while a
  // replayed reader of its line waits in the buffer.
  logic line_replayed;

  always_comb begin
    line_replayed = 1'b0;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      if (valid[entry] && replayed_q[entry] && entry_line[entry] == stage_line_q[LAST]) line_replayed = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      replay_beside_free_c : cover (park_data && !last_held && free);
      replay_beside_free_line_c : cover (park_data && !last_held && free && line_replayed);
    end
  end

endmodule
