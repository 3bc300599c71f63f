// Horntail device coherent cache, top level.

`include "hdc_assert.svh"

module hdc_top
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0,  // 0 large, 1 small
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned PORT_DATA_W = CFG.port_data_bits,
    localparam int unsigned PORT_STRB_W = CFG.port_data_bits / 8,
    localparam int unsigned PORT_USER_W = CFG.port_data_bits / 64
) (
    input logic clk_i,
    input logic rst_ni,

    // ACCELERATOR PORTS, AXI4 SLAVE
    input  logic [PORTS-1:0]                  acc_awvalid_i,
    output logic [PORTS-1:0]                  acc_awready_o,
    input  logic [PORTS-1:0][   AXI_ID_W-1:0] acc_awid_i,
    input  logic [PORTS-1:0][ AXI_ADDR_W-1:0] acc_awaddr_i,
    input  logic [PORTS-1:0][            7:0] acc_awlen_i,
    input  logic [PORTS-1:0][            2:0] acc_awsize_i,
    input  logic [PORTS-1:0][            1:0] acc_awburst_i,
    input  logic [PORTS-1:0]                  acc_awlock_i,
    input  logic [PORTS-1:0][            3:0] acc_awcache_i,
    input  logic [PORTS-1:0][            2:0] acc_awprot_i,
    input  logic [PORTS-1:0][            3:0] acc_awqos_i,
    input  logic [PORTS-1:0]                  acc_wvalid_i,
    output logic [PORTS-1:0]                  acc_wready_o,
    input  logic [PORTS-1:0][PORT_DATA_W-1:0] acc_wdata_i,
    input  logic [PORTS-1:0][PORT_STRB_W-1:0] acc_wstrb_i,
    input  logic [PORTS-1:0]                  acc_wlast_i,
    input  logic [PORTS-1:0][PORT_USER_W-1:0] acc_wuser_i,
    output logic [PORTS-1:0]                  acc_bvalid_o,
    input  logic [PORTS-1:0]                  acc_bready_i,
    output logic [PORTS-1:0][   AXI_ID_W-1:0] acc_bid_o,
    output logic [PORTS-1:0][            1:0] acc_bresp_o,
    input  logic [PORTS-1:0]                  acc_arvalid_i,
    output logic [PORTS-1:0]                  acc_arready_o,
    input  logic [PORTS-1:0][   AXI_ID_W-1:0] acc_arid_i,
    input  logic [PORTS-1:0][ AXI_ADDR_W-1:0] acc_araddr_i,
    input  logic [PORTS-1:0][            7:0] acc_arlen_i,
    input  logic [PORTS-1:0][            2:0] acc_arsize_i,
    input  logic [PORTS-1:0][            1:0] acc_arburst_i,
    input  logic [PORTS-1:0]                  acc_arlock_i,
    input  logic [PORTS-1:0][            3:0] acc_arcache_i,
    input  logic [PORTS-1:0][            2:0] acc_arprot_i,
    input  logic [PORTS-1:0][            3:0] acc_arqos_i,
    output logic [PORTS-1:0]                  acc_rvalid_o,
    input  logic [PORTS-1:0]                  acc_rready_i,
    output logic [PORTS-1:0][   AXI_ID_W-1:0] acc_rid_o,
    output logic [PORTS-1:0][PORT_DATA_W-1:0] acc_rdata_o,
    output logic [PORTS-1:0][            1:0] acc_rresp_o,
    output logic [PORTS-1:0]                  acc_rlast_o,
    output logic [PORTS-1:0][PORT_USER_W-1:0] acc_ruser_o,

    // HOST COHERENCE PORT, DEVICE TO HOST
    output logic                   host_d2h_req_valid_o,
    output logic [            2:0] host_d2h_req_op_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_req_tag_o,
    output logic [LINE_ADDR_W-1:0] host_d2h_req_addr_o,
    input  logic                   host_d2h_req_credit_i,
    output logic                   host_d2h_rsp_valid_o,
    output logic [            2:0] host_d2h_rsp_op_o,
    output logic [  SNP_TAG_W-1:0] host_d2h_rsp_tag_o,
    input  logic                   host_d2h_rsp_credit_i,
    output logic                   host_d2h_data_valid_o,
    output logic                   host_d2h_data_kind_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_data_tag_o,
    output logic                   host_d2h_data_poison_o,
    output logic [  LINE_BITS-1:0] host_d2h_data_data_o,
    input  logic                   host_d2h_data_credit_i,

    // HOST COHERENCE PORT, HOST TO DEVICE
    input  logic                   host_h2d_snp_valid_i,
    input  logic [            1:0] host_h2d_snp_op_i,
    input  logic [  SNP_TAG_W-1:0] host_h2d_snp_tag_i,
    input  logic [LINE_ADDR_W-1:0] host_h2d_snp_addr_i,
    output logic                   host_h2d_snp_credit_o,
    input  logic                   host_h2d_rsp_valid_i,
    input  logic [            2:0] host_h2d_rsp_op_i,
    input  logic [  REQ_TAG_W-1:0] host_h2d_rsp_tag_i,
    output logic                   host_h2d_rsp_credit_o,
    input  logic                   host_h2d_data_valid_i,
    input  logic [  REQ_TAG_W-1:0] host_h2d_data_tag_i,
    input  logic                   host_h2d_data_poison_i,
    input  logic [  LINE_BITS-1:0] host_h2d_data_data_i,
    output logic                   host_h2d_data_credit_o,

    // HOST MEMORY PORT
    input  logic                   hm_rd_req_valid_i,
    output logic                   hm_rd_req_ready_o,
    input  logic [   HM_TAG_W-1:0] hm_rd_req_tag_i,
    input  logic [LINE_ADDR_W-1:0] hm_rd_req_addr_i,
    input  logic                   hm_wr_req_valid_i,
    output logic                   hm_wr_req_ready_o,
    input  logic [   HM_TAG_W-1:0] hm_wr_req_tag_i,
    input  logic [LINE_ADDR_W-1:0] hm_wr_req_addr_i,
    input  logic                   hm_wr_req_poison_i,
    input  logic [ LINE_BYTES-1:0] hm_wr_req_mask_i,
    input  logic [  LINE_BITS-1:0] hm_wr_req_data_i,
    output logic                   hm_rd_cpl_valid_o,
    input  logic                   hm_rd_cpl_ready_i,
    output logic [   HM_TAG_W-1:0] hm_rd_cpl_tag_o,
    output logic                   hm_rd_cpl_keep_o,
    output logic                   hm_rd_cpl_poison_o,
    output logic [  LINE_BITS-1:0] hm_rd_cpl_data_o,
    output logic                   hm_wr_cpl_valid_o,
    input  logic                   hm_wr_cpl_ready_i,
    output logic [   HM_TAG_W-1:0] hm_wr_cpl_tag_o,
    output logic                   hm_wr_cpl_error_o,

    // DEVICE MEMORY, AXI4 MASTER TO THE HBM CONTROLLER
    output logic                  hbm_awvalid_o,
    input  logic                  hbm_awready_i,
    output logic [  HBM_ID_W-1:0] hbm_awid_o,
    output logic [AXI_ADDR_W-1:0] hbm_awaddr_o,
    output logic [           7:0] hbm_awlen_o,
    output logic [           2:0] hbm_awsize_o,
    output logic [           1:0] hbm_awburst_o,
    output logic                  hbm_wvalid_o,
    input  logic                  hbm_wready_i,
    output logic [ LINE_BITS-1:0] hbm_wdata_o,
    output logic [LINE_BYTES-1:0] hbm_wstrb_o,
    output logic                  hbm_wlast_o,
    output logic [  GRANULES-1:0] hbm_wuser_o,
    input  logic                  hbm_bvalid_i,
    output logic                  hbm_bready_o,
    input  logic [  HBM_ID_W-1:0] hbm_bid_i,
    input  logic [           1:0] hbm_bresp_i,
    output logic                  hbm_arvalid_o,
    input  logic                  hbm_arready_i,
    output logic [  HBM_ID_W-1:0] hbm_arid_o,
    output logic [AXI_ADDR_W-1:0] hbm_araddr_o,
    output logic [           7:0] hbm_arlen_o,
    output logic [           2:0] hbm_arsize_o,
    output logic [           1:0] hbm_arburst_o,
    input  logic                  hbm_rvalid_i,
    output logic                  hbm_rready_o,
    input  logic [  HBM_ID_W-1:0] hbm_rid_i,
    input  logic [ LINE_BITS-1:0] hbm_rdata_i,
    input  logic [           1:0] hbm_rresp_i,
    input  logic                  hbm_rlast_i,
    input  logic [  GRANULES-1:0] hbm_ruser_i,

    // REGISTERS, APB4
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // INTERRUPTS AND CONTAINMENT
    output logic irq_correctable_o,
    output logic irq_uncorrectable_o,
    output logic irq_fatal_o,
    output logic irq_done_o,
    output logic containment_o
);

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices;
  localparam int unsigned ERR_SOURCES = 2 * BANKS + PORTS + 7;

  // RESET
  logic rst_n;

  hdc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS AND CONTAINMENT
  csr_cfg_t csr;
  logic contain;
  logic init_done;
  logic [BANKS-1:0] bank_init_done;
  logic [BANKS-1:0] bank_fatal;
  logic bias_fatal;

  logic         maint_start;
  maint_cmd_t   maint_cmd;
  logic         maint_busy;
  logic         maint_done;
  logic         flip_push;
  flip_cmd_t    flip_cmd;
  flip_status_t flip_status;
  logic         flip_done;
  logic         elog_sel;
  logic         elog_write;
  logic [4:0]   elog_word;
  logic [APB_DATA_W-1:0] elog_wdata;
  logic [3:0]   elog_strb;
  logic [APB_DATA_W-1:0] elog_rdata;
  logic         elog_error;

  hdc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_pprot_i     (apb_pprot_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .csr_o           (csr),
      .maint_start_o   (maint_start),
      .maint_cmd_o     (maint_cmd),
      .maint_busy_i    (maint_busy),
      .maint_done_i    (maint_done),
      .flip_push_o     (flip_push),
      .flip_cmd_o      (flip_cmd),
      .flip_status_i   (flip_status),
      .flip_done_i     (flip_done),
      .elog_sel_o      (elog_sel),
      .elog_write_o    (elog_write),
      .elog_word_o     (elog_word),
      .elog_wdata_o    (elog_wdata),
      .elog_strb_o     (elog_strb),
      .elog_rdata_i    (elog_rdata),
      .elog_error_i    (elog_error),
      .irq_done_o      (irq_done_o),
      .bank_init_done_i(bank_init_done),
      .bank_fatal_i    (bank_fatal),
      .bias_fatal_i    (bias_fatal),
      .init_done_o     (init_done),
      .contain_o       (contain),
      .irq_fatal_o     (irq_fatal_o)
  );

  assign containment_o = contain;

  // ACCELERATOR PORTS
  logic       [PORTS-1:0] port_req_valid;
  line_req_t  [PORTS-1:0] port_req;
  logic       [PORTS-1:0] port_rsp_valid;
  port_rsp_t  [PORTS-1:0] port_rsp;
  logic       [PORTS-1:0] port_rsp_pick_valid;
  port_rsp_t  [PORTS-1:0] port_rsp_pick;
  logic       [PORTS-1:0] port_pull_valid;
  logic       [PORTS-1:0] port_pull_ready;
  wr_pull_t   [PORTS-1:0] port_pull;
  logic       [PORTS-1:0] port_wdata_valid;
  logic       [PORTS-1:0] port_wdata_ready;
  wr_data_t   [PORTS-1:0] port_wdata;
  err_event_t [PORTS-1:0] port_err;
  logic hold_valid;
  page_addr_t hold_page;
  logic [PORTS-1:0][RD_SLOTS-1:0] port_rd_busy;
  logic [PORTS-1:0][WR_SLOTS-1:0] port_wr_busy;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    hdc_ingress #(
        .CFG (CFG),
        .PORT(port)
    ) u_ingress (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .enable_i     (init_done),
        .contain_i    (contain),
        .awvalid_i    (acc_awvalid_i[port]),
        .awready_o    (acc_awready_o[port]),
        .awid_i       (acc_awid_i[port]),
        .awaddr_i     (acc_awaddr_i[port]),
        .awlen_i      (acc_awlen_i[port]),
        .awsize_i     (acc_awsize_i[port]),
        .awburst_i    (acc_awburst_i[port]),
        .awlock_i     (acc_awlock_i[port]),
        .awcache_i    (acc_awcache_i[port]),
        .awprot_i     (acc_awprot_i[port]),
        .awqos_i      (acc_awqos_i[port]),
        .wvalid_i     (acc_wvalid_i[port]),
        .wready_o     (acc_wready_o[port]),
        .wdata_i      (acc_wdata_i[port]),
        .wstrb_i      (acc_wstrb_i[port]),
        .wlast_i      (acc_wlast_i[port]),
        .wuser_i      (acc_wuser_i[port]),
        .bvalid_o     (acc_bvalid_o[port]),
        .bready_i     (acc_bready_i[port]),
        .bid_o        (acc_bid_o[port]),
        .bresp_o      (acc_bresp_o[port]),
        .arvalid_i    (acc_arvalid_i[port]),
        .arready_o    (acc_arready_o[port]),
        .arid_i       (acc_arid_i[port]),
        .araddr_i     (acc_araddr_i[port]),
        .arlen_i      (acc_arlen_i[port]),
        .arsize_i     (acc_arsize_i[port]),
        .arburst_i    (acc_arburst_i[port]),
        .arlock_i     (acc_arlock_i[port]),
        .arcache_i    (acc_arcache_i[port]),
        .arprot_i     (acc_arprot_i[port]),
        .arqos_i      (acc_arqos_i[port]),
        .rvalid_o     (acc_rvalid_o[port]),
        .rready_i     (acc_rready_i[port]),
        .rid_o        (acc_rid_o[port]),
        .rdata_o      (acc_rdata_o[port]),
        .rresp_o      (acc_rresp_o[port]),
        .rlast_o      (acc_rlast_o[port]),
        .ruser_o      (acc_ruser_o[port]),
        .req_valid_o  (port_req_valid[port]),
        .req_o        (port_req[port]),
        .rsp_valid_i  (port_rsp_valid[port]),
        .rsp_i        (port_rsp[port]),
        .rsp_pick_valid_i(port_rsp_pick_valid[port]),
        .rsp_pick_i      (port_rsp_pick[port]),
        .pull_valid_i (port_pull_valid[port]),
        .pull_ready_o (port_pull_ready[port]),
        .pull_i       (port_pull[port]),
        .wdata_valid_o(port_wdata_valid[port]),
        .wdata_ready_i(port_wdata_ready[port]),
        .wdata_o      (port_wdata[port]),
        .hold_valid_i (hold_valid),
        .hold_page_i  (hold_page),
        .rd_busy_o    (port_rd_busy[port]),
        .wr_busy_o    (port_wr_busy[port]),
        .err_o        (port_err[port])
    );
  end

  // CROSSBAR
  logic      [BANKS-1:0] bank_req_valid;
  logic      [BANKS-1:0] bank_req_ready;
  line_req_t [BANKS-1:0] bank_req;
  logic      [BANKS-1:0] bank_rsp_valid;
  logic      [BANKS-1:0] bank_rsp_ready;
  port_rsp_t [BANKS-1:0] bank_rsp;
  logic      [BANKS-1:0] bank_pull_valid;
  logic      [BANKS-1:0] bank_pull_ready;
  wr_pull_t  [BANKS-1:0] bank_pull;
  logic      [BANKS-1:0] bank_wdata_valid;
  wr_data_t  [BANKS-1:0] bank_wdata;

  hdc_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .port_req_valid_i  (port_req_valid),
      .port_req_i        (port_req),
      .bank_req_valid_o  (bank_req_valid),
      .bank_req_ready_i  (bank_req_ready),
      .bank_req_o        (bank_req),
      .bank_rsp_valid_i  (bank_rsp_valid),
      .bank_rsp_ready_o  (bank_rsp_ready),
      .bank_rsp_i        (bank_rsp),
      .port_rsp_valid_o  (port_rsp_valid),
      .port_rsp_o        (port_rsp),
      .port_rsp_pick_valid_o(port_rsp_pick_valid),
      .port_rsp_pick_o      (port_rsp_pick),
      .bank_pull_valid_i (bank_pull_valid),
      .bank_pull_ready_o (bank_pull_ready),
      .bank_pull_i       (bank_pull),
      .port_pull_valid_o (port_pull_valid),
      .port_pull_ready_i (port_pull_ready),
      .port_pull_o       (port_pull),
      .port_wdata_valid_i(port_wdata_valid),
      .port_wdata_ready_o(port_wdata_ready),
      .port_wdata_i      (port_wdata),
      .bank_wdata_valid_o(bank_wdata_valid),
      .bank_wdata_o      (bank_wdata)
  );

  // BANKS
  logic        [     BANKS-1:0] d2h_req_valid;
  logic        [     BANKS-1:0] d2h_req_ready;
  d2h_req_t    [     BANKS-1:0] d2h_req;
  logic        [     BANKS-1:0] h2d_rsp_valid;
  h2d_rsp_t    [     BANKS-1:0] h2d_rsp;
  logic        [     BANKS-1:0] rx_note_valid;
  rx_note_t    [     BANKS-1:0] rx_note;
  logic        [     BANKS-1:0] pool_rd_valid;
  logic        [     BANKS-1:0] pool_rd_ready;
  pool_rd_t    [     BANKS-1:0] pool_rd;
  logic        [     BANKS-1:0] pool_data_valid;
  pool_data_t  [     BANKS-1:0] pool_data;
  logic        [     BANKS-1:0] hbm_rd_valid;
  logic        [     BANKS-1:0] hbm_rd_ready;
  hbm_rd_req_t [     BANKS-1:0] hbm_rd;
  logic        [     BANKS-1:0] hbm_rsp_valid;
  logic        [     BANKS-1:0] hbm_rsp_ready;
  hbm_rd_rsp_t [     BANKS-1:0] hbm_rsp;
  logic        [     BANKS-1:0] hbm_rsp_logged;
  logic        [     BANKS-1:0] bias_req_valid;
  logic        [     BANKS-1:0] bias_req_ready;
  bias_req_t   [     BANKS-1:0] bias_req;
  logic        [     BANKS-1:0] bias_rsp_valid;
  bias_rsp_t   [     BANKS-1:0] bias_rsp;
  vb_grant_t   [     BANKS-1:0] vb_dirty_grant;
  vb_grant_t   [     BANKS-1:0] vb_notice_grant;
  logic        [     BANKS-1:0] vb_alloc_valid;
  vb_alloc_t   [     BANKS-1:0] vb_alloc;
  logic        [     BANKS-1:0] vb_data_valid;
  vb_data_t    [     BANKS-1:0] vb_data;
  vb_view_t    [VB_ENTRIES-1:0] vb_view;
  logic                         vb_retire_valid;
  line_addr_t                   vb_retire_addr;
  err_event_t  [     BANKS-1:0] bank_err_tag;
  err_event_t  [     BANKS-1:0] bank_err_data;
  logic            [BANKS-1:0] bank_snp_valid;
  logic            [BANKS-1:0] bank_snp_ready;
  bank_snp_req_t   [BANKS-1:0] bank_snp;
  logic            [BANKS-1:0] bank_snp_rsp_valid;
  bank_snp_rsp_t   [BANKS-1:0] bank_snp_rsp;
  logic            [BANKS-1:0] bank_snp_data_valid;
  snp_data_t       [BANKS-1:0] bank_snp_data;
  logic            [BANKS-1:0] bank_release_valid;
  trk_idx_t        [BANKS-1:0] bank_release;
  logic            [BANKS-1:0] ss_valid;
  logic            [BANKS-1:0] ss_ready;
  bank_ss_req_t    [BANKS-1:0] ss_req;
  logic            [BANKS-1:0] ss_rsp_valid;
  bank_ss_rsp_t    [BANKS-1:0] ss_rsp;
  logic            [BANKS-1:0] ss_data_valid;
  ss_data_t        [BANKS-1:0] ss_data;
  logic            [BANKS-1:0] ss_unlock_valid;
  trk_idx_t        [BANKS-1:0] ss_unlock;
  logic            [BANKS-1:0] bank_maint_valid;
  logic            [BANKS-1:0] bank_maint_ready;
  bank_maint_req_t [BANKS-1:0] bank_maint;
  logic            [BANKS-1:0] bank_maint_done;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hdc_bank #(
        .CFG (CFG),
        .BANK(bank)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .csr_i            (csr),
        .contain_i        (contain),
        .init_done_o      (bank_init_done[bank]),
        .req_valid_i      (bank_req_valid[bank]),
        .req_ready_o      (bank_req_ready[bank]),
        .req_i            (bank_req[bank]),
        .rsp_valid_o      (bank_rsp_valid[bank]),
        .rsp_ready_i      (bank_rsp_ready[bank]),
        .rsp_o            (bank_rsp[bank]),
        .pull_valid_o     (bank_pull_valid[bank]),
        .pull_ready_i     (bank_pull_ready[bank]),
        .pull_o           (bank_pull[bank]),
        .wdata_valid_i    (bank_wdata_valid[bank]),
        .wdata_i          (bank_wdata[bank]),
        .d2h_req_valid_o  (d2h_req_valid[bank]),
        .d2h_req_ready_i  (d2h_req_ready[bank]),
        .d2h_req_o        (d2h_req[bank]),
        .h2d_rsp_valid_i  (h2d_rsp_valid[bank]),
        .h2d_rsp_i        (h2d_rsp[bank]),
        .rx_note_valid_i  (rx_note_valid[bank]),
        .rx_note_i        (rx_note[bank]),
        .pool_rd_valid_o  (pool_rd_valid[bank]),
        .pool_rd_ready_i  (pool_rd_ready[bank]),
        .pool_rd_o        (pool_rd[bank]),
        .pool_data_valid_i(pool_data_valid[bank]),
        .pool_data_i      (pool_data[bank]),
        .hbm_rd_valid_o   (hbm_rd_valid[bank]),
        .hbm_rd_ready_i   (hbm_rd_ready[bank]),
        .hbm_rd_o         (hbm_rd[bank]),
        .hbm_rsp_valid_i  (hbm_rsp_valid[bank]),
        .hbm_rsp_ready_o  (hbm_rsp_ready[bank]),
        .hbm_rsp_i        (hbm_rsp[bank]),
        .hbm_rsp_logged_i (hbm_rsp_logged[bank]),
        .bias_req_valid_o (bias_req_valid[bank]),
        .bias_req_ready_i (bias_req_ready[bank]),
        .bias_req_o       (bias_req[bank]),
        .bias_rsp_valid_i (bias_rsp_valid[bank]),
        .bias_rsp_i       (bias_rsp[bank]),
        .vb_dirty_grant_i (vb_dirty_grant[bank]),
        .vb_notice_grant_i(vb_notice_grant[bank]),
        .vb_alloc_valid_o (vb_alloc_valid[bank]),
        .vb_alloc_o       (vb_alloc[bank]),
        .vb_data_valid_o  (vb_data_valid[bank]),
        .vb_data_o        (vb_data[bank]),
        .vb_view_i        (vb_view),
        .vb_retire_valid_i(vb_retire_valid),
        .vb_retire_addr_i (vb_retire_addr),
        .snp_valid_i      (bank_snp_valid[bank]),
        .snp_ready_o      (bank_snp_ready[bank]),
        .snp_i            (bank_snp[bank]),
        .snp_rsp_valid_o  (bank_snp_rsp_valid[bank]),
        .snp_rsp_o        (bank_snp_rsp[bank]),
        .snp_data_valid_o (bank_snp_data_valid[bank]),
        .snp_data_o       (bank_snp_data[bank]),
        .release_valid_o  (bank_release_valid[bank]),
        .release_o        (bank_release[bank]),
        .ss_valid_i       (ss_valid[bank]),
        .ss_ready_o       (ss_ready[bank]),
        .ss_i             (ss_req[bank]),
        .ss_rsp_valid_o   (ss_rsp_valid[bank]),
        .ss_rsp_o         (ss_rsp[bank]),
        .ss_data_valid_o  (ss_data_valid[bank]),
        .ss_data_o        (ss_data[bank]),
        .ss_unlock_valid_i(ss_unlock_valid[bank]),
        .ss_unlock_i      (ss_unlock[bank]),
        .maint_valid_i    (bank_maint_valid[bank]),
        .maint_ready_o    (bank_maint_ready[bank]),
        .maint_i          (bank_maint[bank]),
        .maint_done_o     (bank_maint_done[bank]),
        .err_tag_o        (bank_err_tag[bank]),
        .err_data_o       (bank_err_data[bank]),
        .fatal_o          (bank_fatal[bank])
    );
  end

  // HOST LINK
  logic       vb_req_valid;
  logic       vb_req_ready;
  d2h_req_t   vb_req;
  logic       vb_rsp_valid;
  h2d_rsp_t   vb_rsp;
  logic       vb_d2h_data_valid;
  logic       vb_d2h_data_ready;
  d2h_data_t  vb_d2h_data;
  err_event_t link_err;
  logic       snp_in_valid;
  h2d_snp_t   snp_in;
  logic       snp_free;
  logic       snp_rsp_valid;
  logic       snp_rsp_ready;
  d2h_rsp_t   snp_rsp;
  logic       snp_d2h_data_valid;
  logic       snp_d2h_data_ready;
  d2h_data_t  snp_d2h_data;

  hdc_link #(
      .CFG(CFG)
  ) u_link (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .enable_i              (init_done),
      .contain_i             (contain),
      .host_d2h_req_valid_o  (host_d2h_req_valid_o),
      .host_d2h_req_op_o     (host_d2h_req_op_o),
      .host_d2h_req_tag_o    (host_d2h_req_tag_o),
      .host_d2h_req_addr_o   (host_d2h_req_addr_o),
      .host_d2h_req_credit_i (host_d2h_req_credit_i),
      .host_d2h_rsp_valid_o  (host_d2h_rsp_valid_o),
      .host_d2h_rsp_op_o     (host_d2h_rsp_op_o),
      .host_d2h_rsp_tag_o    (host_d2h_rsp_tag_o),
      .host_d2h_rsp_credit_i (host_d2h_rsp_credit_i),
      .host_d2h_data_valid_o (host_d2h_data_valid_o),
      .host_d2h_data_kind_o  (host_d2h_data_kind_o),
      .host_d2h_data_tag_o   (host_d2h_data_tag_o),
      .host_d2h_data_poison_o(host_d2h_data_poison_o),
      .host_d2h_data_data_o  (host_d2h_data_data_o),
      .host_d2h_data_credit_i(host_d2h_data_credit_i),
      .host_h2d_snp_valid_i  (host_h2d_snp_valid_i),
      .host_h2d_snp_op_i     (host_h2d_snp_op_i),
      .host_h2d_snp_tag_i    (host_h2d_snp_tag_i),
      .host_h2d_snp_addr_i   (host_h2d_snp_addr_i),
      .host_h2d_snp_credit_o (host_h2d_snp_credit_o),
      .host_h2d_rsp_valid_i  (host_h2d_rsp_valid_i),
      .host_h2d_rsp_op_i     (host_h2d_rsp_op_i),
      .host_h2d_rsp_tag_i    (host_h2d_rsp_tag_i),
      .host_h2d_rsp_credit_o (host_h2d_rsp_credit_o),
      .host_h2d_data_valid_i (host_h2d_data_valid_i),
      .host_h2d_data_tag_i   (host_h2d_data_tag_i),
      .host_h2d_data_poison_i(host_h2d_data_poison_i),
      .host_h2d_data_data_i  (host_h2d_data_data_i),
      .host_h2d_data_credit_o(host_h2d_data_credit_o),
      .bank_req_valid_i      (d2h_req_valid),
      .bank_req_ready_o      (d2h_req_ready),
      .bank_req_i            (d2h_req),
      .bank_rsp_valid_o      (h2d_rsp_valid),
      .bank_rsp_o            (h2d_rsp),
      .bank_rx_note_valid_o  (rx_note_valid),
      .bank_rx_note_o        (rx_note),
      .bank_pool_rd_valid_i  (pool_rd_valid),
      .bank_pool_rd_ready_o  (pool_rd_ready),
      .bank_pool_rd_i        (pool_rd),
      .bank_pool_data_valid_o(pool_data_valid),
      .bank_pool_data_o      (pool_data),
      .vb_req_valid_i        (vb_req_valid),
      .vb_req_ready_o        (vb_req_ready),
      .vb_req_i              (vb_req),
      .vb_rsp_valid_o        (vb_rsp_valid),
      .vb_rsp_o              (vb_rsp),
      .vb_data_valid_i       (vb_d2h_data_valid),
      .vb_data_ready_o       (vb_d2h_data_ready),
      .vb_data_i             (vb_d2h_data),
      .snp_valid_o           (snp_in_valid),
      .snp_o                 (snp_in),
      .snp_free_i            (snp_free),
      .snp_rsp_valid_i       (snp_rsp_valid),
      .snp_rsp_ready_o       (snp_rsp_ready),
      .snp_rsp_i             (snp_rsp),
      .snp_data_valid_i      (snp_d2h_data_valid),
      .snp_data_ready_o      (snp_d2h_data_ready),
      .snp_data_i            (snp_d2h_data),
      .err_o                 (link_err)
  );

  // VICTIM BUFFER
  logic        vb_hbm_wr_valid;
  logic        vb_hbm_wr_ready;
  hbm_wr_req_t vb_hbm_wr;
  logic        vb_hbm_wr_rsp_valid;
  hbm_wr_rsp_t vb_hbm_wr_rsp;
  err_event_t  vb_err;
  logic        vb_snp_valid;
  logic        vb_snp_ready;
  vb_snp_req_t vb_snp;
  logic        vb_snp_rsp_valid;
  vb_snp_rsp_t vb_snp_rsp;
  logic        vb_snp_data_valid;
  snp_data_t   vb_snp_data;

  hdc_victim_buf #(
      .CFG(CFG)
  ) u_victim_buf (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .csr_i              (csr),
      .contain_i          (contain),
      .bank_dirty_grant_o (vb_dirty_grant),
      .bank_notice_grant_o(vb_notice_grant),
      .bank_alloc_valid_i (vb_alloc_valid),
      .bank_alloc_i       (vb_alloc),
      .bank_data_valid_i  (vb_data_valid),
      .bank_data_i        (vb_data),
      .view_o             (vb_view),
      .retire_valid_o     (vb_retire_valid),
      .retire_addr_o      (vb_retire_addr),
      .d2h_req_valid_o    (vb_req_valid),
      .d2h_req_ready_i    (vb_req_ready),
      .d2h_req_o          (vb_req),
      .h2d_rsp_valid_i    (vb_rsp_valid),
      .h2d_rsp_i          (vb_rsp),
      .d2h_data_valid_o   (vb_d2h_data_valid),
      .d2h_data_ready_i   (vb_d2h_data_ready),
      .d2h_data_o         (vb_d2h_data),
      .hbm_wr_valid_o     (vb_hbm_wr_valid),
      .hbm_wr_ready_i     (vb_hbm_wr_ready),
      .hbm_wr_o           (vb_hbm_wr),
      .hbm_wr_rsp_valid_i (vb_hbm_wr_rsp_valid),
      .hbm_wr_rsp_i       (vb_hbm_wr_rsp),
      .snp_valid_i        (vb_snp_valid),
      .snp_ready_o        (vb_snp_ready),
      .snp_i              (vb_snp),
      .snp_rsp_valid_o    (vb_snp_rsp_valid),
      .snp_rsp_o          (vb_snp_rsp),
      .snp_data_valid_o   (vb_snp_data_valid),
      .snp_data_o         (vb_snp_data),
      .err_o              (vb_err)
  );

  // BIAS LOOKUP
  logic        bias_hbm_rd_valid;
  logic        bias_hbm_rd_ready;
  hbm_rd_req_t bias_hbm_rd;
  logic        bias_hbm_rd_rsp_valid;
  hbm_rd_rsp_t bias_hbm_rd_rsp;
  logic        bias_hbm_rd_rsp_logged;
  logic        bias_hbm_wr_valid;
  logic        bias_hbm_wr_ready;
  hbm_wr_req_t bias_hbm_wr;
  logic        bias_hbm_wr_rsp_valid;
  hbm_wr_rsp_t bias_hbm_wr_rsp;
  err_event_t  bias_err;
  logic        hm_bias_req_valid;
  logic        hm_bias_req_ready;
  bias_req_t   hm_bias_req;
  logic        hm_bias_rsp_valid;
  bias_rsp_t   hm_bias_rsp;
  logic        flip_pass_valid;
  logic        flip_pass_ready;
  flip_pass_t  flip_pass;
  logic        flip_pass_done;
  logic        hm_flip_active;
  logic [MAX_HM_TRACKERS-1:0] hm_rd_busy;
  logic [MAX_HM_TRACKERS-1:0] hm_wr_busy;

  hdc_bias #(
      .CFG(CFG)
  ) u_bias (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .csr_i             (csr),
      .bank_req_valid_i  (bias_req_valid),
      .bank_req_ready_o  (bias_req_ready),
      .bank_req_i        (bias_req),
      .bank_rsp_valid_o  (bias_rsp_valid),
      .bank_rsp_o        (bias_rsp),
      .hbm_rd_valid_o    (bias_hbm_rd_valid),
      .hbm_rd_ready_i    (bias_hbm_rd_ready),
      .hbm_rd_o          (bias_hbm_rd),
      .hbm_rd_rsp_valid_i(bias_hbm_rd_rsp_valid),
      .hbm_rd_rsp_i      (bias_hbm_rd_rsp),
      .hbm_rd_rsp_logged_i(bias_hbm_rd_rsp_logged),
      .hbm_wr_valid_o    (bias_hbm_wr_valid),
      .hbm_wr_ready_i    (bias_hbm_wr_ready),
      .hbm_wr_o          (bias_hbm_wr),
      .hbm_wr_rsp_valid_i(bias_hbm_wr_rsp_valid),
      .hbm_wr_rsp_i      (bias_hbm_wr_rsp),
      .hm_req_valid_i    (hm_bias_req_valid),
      .hm_req_ready_o    (hm_bias_req_ready),
      .hm_req_i          (hm_bias_req),
      .hm_rsp_valid_o    (hm_bias_rsp_valid),
      .hm_rsp_o          (hm_bias_rsp),
      .flip_push_i       (flip_push),
      .flip_cmd_i        (flip_cmd),
      .flip_status_o     (flip_status),
      .flip_done_o       (flip_done),
      .hold_valid_o      (hold_valid),
      .hold_page_o       (hold_page),
      .port_rd_busy_i    (port_rd_busy),
      .port_wr_busy_i    (port_wr_busy),
      .flip_pass_valid_o (flip_pass_valid),
      .flip_pass_ready_i (flip_pass_ready),
      .flip_pass_o       (flip_pass),
      .flip_pass_done_i  (flip_pass_done),
      .vb_view_i         (vb_view),
      .hm_flip_active_o  (hm_flip_active),
      .hm_rd_busy_i      (hm_rd_busy),
      .hm_wr_busy_i      (hm_wr_busy),
      .err_o             (bias_err),
      .fatal_o           (bias_fatal)
  );

  // DEVICE MEMORY
  logic        hm_hbm_rd_valid;
  logic        hm_hbm_rd_ready;
  hbm_rd_req_t hm_hbm_rd;
  logic        hm_hbm_rd_rsp_valid;
  logic        hm_hbm_rd_rsp_ready;
  hbm_rd_rsp_t hm_hbm_rd_rsp;
  logic        hm_hbm_rd_rsp_logged;
  logic        hm_hbm_wr_valid;
  logic        hm_hbm_wr_ready;
  hbm_wr_req_t hm_hbm_wr;
  logic        hm_hbm_wr_rsp_valid;
  hbm_wr_rsp_t hm_hbm_wr_rsp;
  err_event_t  dmi_read_err;
  err_event_t  dmi_write_err;

  hdc_dmi #(
      .CFG(CFG)
  ) u_dmi (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .contain_i          (contain),
      .bank_rd_valid_i    (hbm_rd_valid),
      .bank_rd_ready_o    (hbm_rd_ready),
      .bank_rd_i          (hbm_rd),
      .bank_rsp_valid_o   (hbm_rsp_valid),
      .bank_rsp_ready_i   (hbm_rsp_ready),
      .bank_rsp_o         (hbm_rsp),
      .bank_rsp_logged_o  (hbm_rsp_logged),
      .vb_wr_valid_i      (vb_hbm_wr_valid),
      .vb_wr_ready_o      (vb_hbm_wr_ready),
      .vb_wr_i            (vb_hbm_wr),
      .vb_wr_rsp_valid_o  (vb_hbm_wr_rsp_valid),
      .vb_wr_rsp_o        (vb_hbm_wr_rsp),
      .bias_rd_valid_i    (bias_hbm_rd_valid),
      .bias_rd_ready_o    (bias_hbm_rd_ready),
      .bias_rd_i          (bias_hbm_rd),
      .bias_rd_rsp_valid_o(bias_hbm_rd_rsp_valid),
      .bias_rd_rsp_o      (bias_hbm_rd_rsp),
      .bias_rd_rsp_logged_o(bias_hbm_rd_rsp_logged),
      .bias_wr_valid_i    (bias_hbm_wr_valid),
      .bias_wr_ready_o    (bias_hbm_wr_ready),
      .bias_wr_i          (bias_hbm_wr),
      .bias_wr_rsp_valid_o(bias_hbm_wr_rsp_valid),
      .bias_wr_rsp_o      (bias_hbm_wr_rsp),
      .hm_rd_valid_i      (hm_hbm_rd_valid),
      .hm_rd_ready_o      (hm_hbm_rd_ready),
      .hm_rd_i            (hm_hbm_rd),
      .hm_rd_rsp_valid_o  (hm_hbm_rd_rsp_valid),
      .hm_rd_rsp_ready_i  (hm_hbm_rd_rsp_ready),
      .hm_rd_rsp_o        (hm_hbm_rd_rsp),
      .hm_rd_rsp_logged_o (hm_hbm_rd_rsp_logged),
      .hm_wr_valid_i      (hm_hbm_wr_valid),
      .hm_wr_ready_o      (hm_hbm_wr_ready),
      .hm_wr_i            (hm_hbm_wr),
      .hm_wr_rsp_valid_o  (hm_hbm_wr_rsp_valid),
      .hm_wr_rsp_o        (hm_hbm_wr_rsp),
      .hbm_awvalid_o      (hbm_awvalid_o),
      .hbm_awready_i      (hbm_awready_i),
      .hbm_awid_o         (hbm_awid_o),
      .hbm_awaddr_o       (hbm_awaddr_o),
      .hbm_awlen_o        (hbm_awlen_o),
      .hbm_awsize_o       (hbm_awsize_o),
      .hbm_awburst_o      (hbm_awburst_o),
      .hbm_wvalid_o       (hbm_wvalid_o),
      .hbm_wready_i       (hbm_wready_i),
      .hbm_wdata_o        (hbm_wdata_o),
      .hbm_wstrb_o        (hbm_wstrb_o),
      .hbm_wlast_o        (hbm_wlast_o),
      .hbm_wuser_o        (hbm_wuser_o),
      .hbm_bvalid_i       (hbm_bvalid_i),
      .hbm_bready_o       (hbm_bready_o),
      .hbm_bid_i          (hbm_bid_i),
      .hbm_bresp_i        (hbm_bresp_i),
      .hbm_arvalid_o      (hbm_arvalid_o),
      .hbm_arready_i      (hbm_arready_i),
      .hbm_arid_o         (hbm_arid_o),
      .hbm_araddr_o       (hbm_araddr_o),
      .hbm_arlen_o        (hbm_arlen_o),
      .hbm_arsize_o       (hbm_arsize_o),
      .hbm_arburst_o      (hbm_arburst_o),
      .hbm_rvalid_i       (hbm_rvalid_i),
      .hbm_rready_o       (hbm_rready_o),
      .hbm_rid_i          (hbm_rid_i),
      .hbm_rdata_i        (hbm_rdata_i),
      .hbm_rresp_i        (hbm_rresp_i),
      .hbm_rlast_i        (hbm_rlast_i),
      .hbm_ruser_i        (hbm_ruser_i),
      .err_read_o         (dmi_read_err),
      .err_write_o        (dmi_write_err)
  );

  // HOST MEMORY ENGINE
  hm_rd_req_t hm_rd_req;
  hm_wr_req_t hm_wr_req;
  hm_rd_cpl_t hm_rd_cpl;
  hm_wr_cpl_t hm_wr_cpl;
  err_event_t hm_err;

  assign hm_rd_req = '{tag: hm_rd_req_tag_i, addr: hm_rd_req_addr_i};
  assign hm_wr_req = '{
          tag: hm_wr_req_tag_i,
          addr: hm_wr_req_addr_i,
          poison: hm_wr_req_poison_i,
          mask: hm_wr_req_mask_i,
          data: hm_wr_req_data_i
      };
  assign hm_rd_cpl_tag_o = hm_rd_cpl.tag;
  assign hm_rd_cpl_keep_o = hm_rd_cpl.keep;
  assign hm_rd_cpl_poison_o = hm_rd_cpl.poison;
  assign hm_rd_cpl_data_o = hm_rd_cpl.data;
  assign hm_wr_cpl_tag_o = hm_wr_cpl.tag;
  assign hm_wr_cpl_error_o = hm_wr_cpl.error;

  hdc_hostmem #(
      .CFG(CFG)
  ) u_hostmem (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .csr_i             (csr),
      .enable_i          (init_done),
      .contain_i         (contain),
      .rd_req_valid_i    (hm_rd_req_valid_i),
      .rd_req_ready_o    (hm_rd_req_ready_o),
      .rd_req_i          (hm_rd_req),
      .wr_req_valid_i    (hm_wr_req_valid_i),
      .wr_req_ready_o    (hm_wr_req_ready_o),
      .wr_req_i          (hm_wr_req),
      .rd_cpl_valid_o    (hm_rd_cpl_valid_o),
      .rd_cpl_ready_i    (hm_rd_cpl_ready_i),
      .rd_cpl_o          (hm_rd_cpl),
      .wr_cpl_valid_o    (hm_wr_cpl_valid_o),
      .wr_cpl_ready_i    (hm_wr_cpl_ready_i),
      .wr_cpl_o          (hm_wr_cpl),
      .bias_req_valid_o  (hm_bias_req_valid),
      .bias_req_ready_i  (hm_bias_req_ready),
      .bias_req_o        (hm_bias_req),
      .bias_rsp_valid_i  (hm_bias_rsp_valid),
      .bias_rsp_i        (hm_bias_rsp),
      .ss_valid_o        (ss_valid),
      .ss_ready_i        (ss_ready),
      .ss_o              (ss_req),
      .ss_rsp_valid_i    (ss_rsp_valid),
      .ss_rsp_i          (ss_rsp),
      .ss_data_valid_i   (ss_data_valid),
      .ss_data_i         (ss_data),
      .ss_unlock_valid_o (ss_unlock_valid),
      .ss_unlock_o       (ss_unlock),
      .hbm_rd_valid_o    (hm_hbm_rd_valid),
      .hbm_rd_ready_i    (hm_hbm_rd_ready),
      .hbm_rd_o          (hm_hbm_rd),
      .hbm_rd_rsp_valid_i(hm_hbm_rd_rsp_valid),
      .hbm_rd_rsp_ready_o(hm_hbm_rd_rsp_ready),
      .hbm_rd_rsp_i      (hm_hbm_rd_rsp),
      .hbm_rd_rsp_logged_i(hm_hbm_rd_rsp_logged),
      .hbm_wr_valid_o    (hm_hbm_wr_valid),
      .hbm_wr_ready_i    (hm_hbm_wr_ready),
      .hbm_wr_o          (hm_hbm_wr),
      .hbm_wr_rsp_valid_i(hm_hbm_wr_rsp_valid),
      .hbm_wr_rsp_i      (hm_hbm_wr_rsp),
      .flip_active_i     (hm_flip_active),
      .flip_page_i       (hold_page),
      .rd_busy_o         (hm_rd_busy),
      .wr_busy_o         (hm_wr_busy),
      .err_o             (hm_err)
  );

  // SNOOP ENGINE
  err_event_t snp_err;

  hdc_snoop #(
      .CFG(CFG)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .contain_i           (contain),
      .snp_valid_i         (snp_in_valid),
      .snp_i               (snp_in),
      .snp_free_o          (snp_free),
      .rsp_valid_o         (snp_rsp_valid),
      .rsp_ready_i         (snp_rsp_ready),
      .rsp_o               (snp_rsp),
      .data_valid_o        (snp_d2h_data_valid),
      .data_ready_i        (snp_d2h_data_ready),
      .data_o              (snp_d2h_data),
      .bank_snp_valid_o    (bank_snp_valid),
      .bank_snp_ready_i    (bank_snp_ready),
      .bank_snp_o          (bank_snp),
      .bank_rsp_valid_i    (bank_snp_rsp_valid),
      .bank_rsp_i          (bank_snp_rsp),
      .bank_data_valid_i   (bank_snp_data_valid),
      .bank_data_i         (bank_snp_data),
      .bank_release_valid_i(bank_release_valid),
      .bank_release_i      (bank_release),
      .vb_snp_valid_o      (vb_snp_valid),
      .vb_snp_ready_i      (vb_snp_ready),
      .vb_snp_o            (vb_snp),
      .vb_rsp_valid_i      (vb_snp_rsp_valid),
      .vb_rsp_i            (vb_snp_rsp),
      .vb_data_valid_i     (vb_snp_data_valid),
      .vb_data_i           (vb_snp_data),
      .err_o               (snp_err)
  );

  // MAINTENANCE AND SCRUBBER
  hdc_maint #(
      .CFG(CFG)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .csr_i            (csr),
      .enable_i         (init_done),
      .start_i          (maint_start),
      .cmd_i            (maint_cmd),
      .busy_o           (maint_busy),
      .done_o           (maint_done),
      .flip_pass_valid_i(flip_pass_valid),
      .flip_pass_ready_o(flip_pass_ready),
      .flip_pass_i      (flip_pass),
      .flip_pass_done_o (flip_pass_done),
      .bank_valid_o     (bank_maint_valid),
      .bank_ready_i     (bank_maint_ready),
      .bank_o           (bank_maint),
      .bank_done_i      (bank_maint_done),
      .vb_view_i        (vb_view)
  );

  // ERROR LOG
  err_event_t [ERR_SOURCES-1:0] err_events;

  assign err_events = {dmi_write_err, dmi_read_err, snp_err, hm_err, bias_err, vb_err, link_err,
                       port_err, bank_err_data, bank_err_tag};

  hdc_err_log #(
      .SOURCES(ERR_SOURCES)
  ) u_err_log (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .err_i              (err_events),
      .reg_sel_i          (elog_sel),
      .reg_write_i        (elog_write),
      .reg_word_i         (elog_word),
      .reg_wdata_i        (elog_wdata),
      .reg_strb_i         (elog_strb),
      .reg_rdata_o        (elog_rdata),
      .reg_error_o        (elog_error),
      .irq_correctable_o  (irq_correctable_o),
      .irq_uncorrectable_o(irq_uncorrectable_o)
  );


  // PORT CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CREDIT_COUNT_W = 10;  // signed, past the 255 a host may give

  typedef logic signed [CREDIT_COUNT_W-1:0] credit_count_t;

  // Quiet in reset
  logic [PORTS-1:0] port_quiet;

  for (genvar port = 0; port < PORTS; port++) begin : gen_port_quiet
    assign port_quiet[port] = !acc_awready_o[port] && !acc_wready_o[port] &&
        !acc_arready_o[port] && !acc_bvalid_o[port] && !acc_rvalid_o[port];
  end

  logic outputs_quiet;
  logic ready_or_credit;

  assign outputs_quiet = (&port_quiet) && !host_d2h_req_valid_o && !host_d2h_rsp_valid_o &&
      !host_d2h_data_valid_o && !host_h2d_snp_credit_o && !host_h2d_rsp_credit_o &&
      !host_h2d_data_credit_o && !hm_rd_req_ready_o && !hm_wr_req_ready_o &&
      !hm_rd_cpl_valid_o && !hm_wr_cpl_valid_o && !hbm_awvalid_o && !hbm_wvalid_o &&
      !hbm_bready_o && !hbm_arvalid_o && !hbm_rready_o && !apb_pready_o &&
      !irq_correctable_o && !irq_uncorrectable_o && !irq_fatal_o && !irq_done_o &&
      !containment_o;

  // Checked from the second edge of a reset, since a simulation that starts in reset sees
  // the flops' start values at the first. The run's first edge has no edge before it, but
  // $past there returns a random start value in Verilator rather than an unknown one, so
  // that edge is left out by a flag with a start value.
  logic past_edge_q;

  initial past_edge_q = 1'b0;
  always @(posedge clk_i) past_edge_q <= 1'b1;

  `HDC_ASSERT(reset_quiet_a, (past_edge_q && !rst_n && $past(!rst_n)) |-> outputs_quiet, clk_i,
              1'b1)

  // Readies and credits wait for STATUS.INIT_DONE, which reads the banks' flags as they are
  assign ready_or_credit = (|acc_awready_o) || (|acc_wready_o) || (|acc_arready_o) ||
      hm_rd_req_ready_o || hm_wr_req_ready_o || host_h2d_snp_credit_o ||
      host_h2d_rsp_credit_o || host_h2d_data_credit_o;

  `HDC_ASSERT_NEVER(ready_before_init_a, !init_done && ready_or_credit, clk_i, rst_n)

  // Accelerator ports
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_checks
    `HDC_ASSERT_STABLE(acc_b_stable_a, acc_bvalid_o[port], acc_bready_i[port],
                       {acc_bid_o[port], acc_bresp_o[port]}, clk_i, rst_n)
    `HDC_ASSERT_STABLE(
        acc_r_stable_a, acc_rvalid_o[port], acc_rready_i[port],
        {acc_rid_o[port], acc_rdata_o[port], acc_rresp_o[port], acc_rlast_o[port], acc_ruser_o[port]},
        clk_i, rst_n)
  end

  `HDC_ASSERT_KNOWN(acc_handshake_known_a,
                    {acc_awready_o, acc_wready_o, acc_arready_o, acc_bvalid_o, acc_rvalid_o},
                    clk_i, rst_n)

  // D2H messages only on a credit in hand. Credit pulses count from the cycle after the block's
  // first H2D credit, as pulses before it are not counted.
  logic          h2d_credit_seen_q;
  credit_count_t d2h_req_credits_q;
  credit_count_t d2h_rsp_credits_q;
  credit_count_t d2h_data_credits_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      h2d_credit_seen_q  <= 1'b0;
      d2h_req_credits_q  <= '0;
      d2h_rsp_credits_q  <= '0;
      d2h_data_credits_q <= '0;
    end else begin
      if (host_h2d_snp_credit_o || host_h2d_rsp_credit_o || host_h2d_data_credit_o) begin
        h2d_credit_seen_q <= 1'b1;
      end
      d2h_req_credits_q <= d2h_req_credits_q +
          credit_count_t'(host_d2h_req_credit_i && h2d_credit_seen_q) -
          credit_count_t'(host_d2h_req_valid_o);
      d2h_rsp_credits_q <= d2h_rsp_credits_q +
          credit_count_t'(host_d2h_rsp_credit_i && h2d_credit_seen_q) -
          credit_count_t'(host_d2h_rsp_valid_o);
      d2h_data_credits_q <= d2h_data_credits_q +
          credit_count_t'(host_d2h_data_credit_i && h2d_credit_seen_q) -
          credit_count_t'(host_d2h_data_valid_o);
    end
  end

  `HDC_ASSERT_NEVER(d2h_req_without_credit_a, host_d2h_req_valid_o && (d2h_req_credits_q <= 0),
                    clk_i, rst_n)
  `HDC_ASSERT_NEVER(d2h_rsp_without_credit_a, host_d2h_rsp_valid_o && (d2h_rsp_credits_q <= 0),
                    clk_i, rst_n)
  `HDC_ASSERT_NEVER(d2h_data_without_credit_a,
                    host_d2h_data_valid_o && (d2h_data_credits_q <= 0), clk_i, rst_n)
  `HDC_ASSERT_KNOWN(d2h_valid_known_a,
                    {host_d2h_req_valid_o, host_d2h_rsp_valid_o, host_d2h_data_valid_o}, clk_i,
                    rst_n)

  // H2D credits the host holds never pass the channel's initial count
  credit_count_t h2d_snp_held_q;
  credit_count_t h2d_rsp_held_q;
  credit_count_t h2d_data_held_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      h2d_snp_held_q  <= '0;
      h2d_rsp_held_q  <= '0;
      h2d_data_held_q <= '0;
    end else begin
      h2d_snp_held_q <= h2d_snp_held_q + credit_count_t'(host_h2d_snp_credit_o) -
          credit_count_t'(host_h2d_snp_valid_i);
      h2d_rsp_held_q <= h2d_rsp_held_q + credit_count_t'(host_h2d_rsp_credit_o) -
          credit_count_t'(host_h2d_rsp_valid_i);
      h2d_data_held_q <= h2d_data_held_q + credit_count_t'(host_h2d_data_credit_o) -
          credit_count_t'(host_h2d_data_valid_i);
    end
  end

  `HDC_ASSERT(h2d_snp_credit_limit_a, h2d_snp_held_q <= credit_count_t'(CFG.snoop_credits),
              clk_i, rst_n)
  `HDC_ASSERT(h2d_rsp_credit_limit_a, h2d_rsp_held_q <= credit_count_t'(CFG.h2d_rsp_credits),
              clk_i, rst_n)
  `HDC_ASSERT(h2d_data_credit_limit_a,
              h2d_data_held_q <= credit_count_t'(CFG.rx_pool_entries), clk_i, rst_n)
  `HDC_ASSERT_NEVER(h2d_snp_without_credit_a, host_h2d_snp_valid_i && (h2d_snp_held_q <= 0),
                    clk_i, rst_n)
  `HDC_ASSERT_NEVER(h2d_rsp_without_credit_a, host_h2d_rsp_valid_i && (h2d_rsp_held_q <= 0),
                    clk_i, rst_n)
  `HDC_ASSERT_NEVER(h2d_data_without_credit_a,
                    host_h2d_data_valid_i && (h2d_data_held_q <= 0), clk_i, rst_n)

  // Host memory port completions
  `HDC_ASSERT_STABLE(
      hm_rd_cpl_stable_a, hm_rd_cpl_valid_o, hm_rd_cpl_ready_i,
      {hm_rd_cpl_tag_o, hm_rd_cpl_keep_o, hm_rd_cpl_poison_o, hm_rd_cpl_data_o}, clk_i, rst_n)
  `HDC_ASSERT_STABLE(hm_wr_cpl_stable_a, hm_wr_cpl_valid_o, hm_wr_cpl_ready_i,
                     {hm_wr_cpl_tag_o, hm_wr_cpl_error_o}, clk_i, rst_n)
  `HDC_ASSERT_KNOWN(hm_handshake_known_a,
                    {hm_rd_req_ready_o, hm_wr_req_ready_o, hm_rd_cpl_valid_o, hm_wr_cpl_valid_o},
                    clk_i, rst_n)

  // Device memory requests
  `HDC_ASSERT_STABLE(
      hbm_aw_stable_a, hbm_awvalid_o, hbm_awready_i,
      {hbm_awid_o, hbm_awaddr_o, hbm_awlen_o, hbm_awsize_o, hbm_awburst_o}, clk_i, rst_n)
  `HDC_ASSERT_STABLE(hbm_w_stable_a, hbm_wvalid_o, hbm_wready_i,
                     {hbm_wdata_o, hbm_wstrb_o, hbm_wlast_o, hbm_wuser_o}, clk_i, rst_n)
  `HDC_ASSERT_STABLE(
      hbm_ar_stable_a, hbm_arvalid_o, hbm_arready_i,
      {hbm_arid_o, hbm_araddr_o, hbm_arlen_o, hbm_arsize_o, hbm_arburst_o}, clk_i, rst_n)
  `HDC_ASSERT_KNOWN(hbm_handshake_known_a,
                    {hbm_awvalid_o, hbm_wvalid_o, hbm_bready_o, hbm_arvalid_o, hbm_rready_o},
                    clk_i, rst_n)
`endif

endmodule
