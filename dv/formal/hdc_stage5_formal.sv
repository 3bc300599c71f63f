// Stage-5 snoop decisions over free lookups, at the formal configuration.

module hdc_stage5_formal
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_FORMAL,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       active_i,
    input stage5_t                    st5_i,
    input trk_view_t                  view_i,
    input logic                       trk_room_i,
    input logic                       trk_any_free_i,
    input trk_idx_t                   trk_free_i,
    input vb_view_t  [VB_ENTRIES-1:0] vb_view_i,
    input vb_grant_t                  dirty_grant_i,
    input vb_grant_t                  notice_grant_i,
    input logic                       lb_free_valid_i,
    input lb_idx_t                    lb_free_i,
    input logic                       mark_room_i
);

  logic          lb_take;
  logic          tag_we;
  way_t          tag_way;
  mesi_e         tag_state;
  logic          replay;
  logic          park;
  wait_park_t    park_rec;
  logic          alloc;
  trk_alloc_t    alloc_rec;
  logic          vb_alloc;
  vb_alloc_t     vb_alloc_rec;
  logic          data_req;
  data_op_t      data_op;
  logic          snp_rsp_valid;
  bank_snp_rsp_t snp_rsp;
  logic          ss_rsp_valid;
  bank_ss_rsp_t  ss_rsp;
  logic          maint_done;

  // The lookup names a victim entry that exists
  always_comb assume (32'(st5_i.vb_idx) < VB_ENTRIES);

  hdc_bank_stage5_pass #(
      .CFG       (CFG),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_i),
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
      .lb_take_o      (lb_take),
      .tag_we_o       (tag_we),
      .tag_way_o      (tag_way),
      .tag_state_o    (tag_state),
      .replay_o       (replay),
      .park_o         (park),
      .park_rec_o     (park_rec),
      .alloc_o        (alloc),
      .alloc_rec_o    (alloc_rec),
      .vb_alloc_o     (vb_alloc),
      .vb_alloc_rec_o (vb_alloc_rec),
      .data_req_o     (data_req),
      .data_op_o      (data_op),
      .snp_rsp_valid_o(snp_rsp_valid),
      .snp_rsp_o      (snp_rsp),
      .ss_rsp_valid_o (ss_rsp_valid),
      .ss_rsp_o       (ss_rsp),
      .maint_done_o   (maint_done)
  );

  hdc_stage5_pass_sva #(
      .VB_ENTRIES(VB_ENTRIES)
  ) u_rules (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_i),
      .st5_i          (st5_i),
      .view_i         (view_i),
      .vb_view_i      (vb_view_i),
      .tag_we_o       (tag_we),
      .tag_way_o      (tag_way),
      .tag_state_o    (tag_state),
      .park_o         (park),
      .alloc_o        (alloc),
      .vb_alloc_o     (vb_alloc),
      .data_req_o     (data_req),
      .data_op_o      (data_op),
      .snp_rsp_valid_o(snp_rsp_valid),
      .snp_rsp_o      (snp_rsp)
  );

endmodule
