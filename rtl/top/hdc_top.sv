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
    output logic containment_o
);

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
  logic fatal;

  hdc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .csr_o        (csr),
      .init_done_i  (init_done),
      .fatal_i      (fatal),
      .contain_o    (contain),
      .irq_fatal_o  (irq_fatal_o)
  );

  assign containment_o = contain;

  // UNITS NOT YET PRESENT
  // Their outputs are held idle until they land.
  assign init_done = 1'b0;
  assign fatal = 1'b0;
  assign acc_awready_o = '0;
  assign acc_wready_o = '0;
  assign acc_bvalid_o = '0;
  assign acc_bid_o = '0;
  assign acc_bresp_o = '0;
  assign acc_arready_o = '0;
  assign acc_rvalid_o = '0;
  assign acc_rid_o = '0;
  assign acc_rdata_o = '0;
  assign acc_rresp_o = '0;
  assign acc_rlast_o = '0;
  assign acc_ruser_o = '0;

  assign host_d2h_req_valid_o = 1'b0;
  assign host_d2h_req_op_o = '0;
  assign host_d2h_req_tag_o = '0;
  assign host_d2h_req_addr_o = '0;
  assign host_d2h_rsp_valid_o = 1'b0;
  assign host_d2h_rsp_op_o = '0;
  assign host_d2h_rsp_tag_o = '0;
  assign host_d2h_data_valid_o = 1'b0;
  assign host_d2h_data_kind_o = 1'b0;
  assign host_d2h_data_tag_o = '0;
  assign host_d2h_data_poison_o = 1'b0;
  assign host_d2h_data_data_o = '0;
  assign host_h2d_snp_credit_o = 1'b0;
  assign host_h2d_rsp_credit_o = 1'b0;
  assign host_h2d_data_credit_o = 1'b0;

  assign hm_rd_req_ready_o = 1'b0;
  assign hm_wr_req_ready_o = 1'b0;
  assign hm_rd_cpl_valid_o = 1'b0;
  assign hm_rd_cpl_tag_o = '0;
  assign hm_rd_cpl_keep_o = 1'b0;
  assign hm_rd_cpl_poison_o = 1'b0;
  assign hm_rd_cpl_data_o = '0;
  assign hm_wr_cpl_valid_o = 1'b0;
  assign hm_wr_cpl_tag_o = '0;

  assign hbm_awvalid_o = 1'b0;
  assign hbm_awid_o = '0;
  assign hbm_awaddr_o = '0;
  assign hbm_awlen_o = '0;
  assign hbm_awsize_o = '0;
  assign hbm_awburst_o = '0;
  assign hbm_wvalid_o = 1'b0;
  assign hbm_wdata_o = '0;
  assign hbm_wstrb_o = '0;
  assign hbm_wlast_o = 1'b0;
  assign hbm_wuser_o = '0;
  assign hbm_bready_o = 1'b0;
  assign hbm_arvalid_o = 1'b0;
  assign hbm_arid_o = '0;
  assign hbm_araddr_o = '0;
  assign hbm_arlen_o = '0;
  assign hbm_arsize_o = '0;
  assign hbm_arburst_o = '0;
  assign hbm_rready_o = 1'b0;

  assign irq_correctable_o = 1'b0;
  assign irq_uncorrectable_o = 1'b0;

endmodule
