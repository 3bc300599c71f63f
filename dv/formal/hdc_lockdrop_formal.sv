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
