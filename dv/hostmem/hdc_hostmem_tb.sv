// Host memory engine under test with its struct ports split into plain fields for the C++ testbench.

`include "hdc_assert.svh"

module hdc_hostmem_tb
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD PARAMETERS SEEN BY THE HARNESS
    output logic [7:0] cfg_trackers_o,
    output logic [7:0] cfg_banks_o,
    output logic [7:0] cfg_bank_bits_o,
    output logic [7:0] cfg_ss_trackers_o,

    // CONFIGURATION
    input logic [PAGE_ADDR_W-1:0] devmem_base_i,
    input logic [PAGE_ADDR_W:0]   devmem_limit_i,  // up to the top of the address space
    input logic                   enable_i,
    input logic                   contain_i,

    // HOST MEMORY PORT
    input  logic                   rd_req_valid_i,
    output logic                   rd_req_ready_o,
    input  logic [HM_TAG_W-1:0]    rd_req_tag_i,
    input  logic [LINE_ADDR_W-1:0] rd_req_addr_i,
    input  logic                   wr_req_valid_i,
    output logic                   wr_req_ready_o,
    input  logic [HM_TAG_W-1:0]    wr_req_tag_i,
    input  logic [LINE_ADDR_W-1:0] wr_req_addr_i,
    input  logic                   wr_req_poison_i,
    input  logic [LINE_BYTES-1:0]  wr_req_mask_i,
    input  logic [LINE_BITS-1:0]   wr_req_data_i,
    output logic                   rd_cpl_valid_o,
    input  logic                   rd_cpl_ready_i,
    output logic [HM_TAG_W-1:0]    rd_cpl_tag_o,
    output logic                   rd_cpl_keep_o,
    output logic                   rd_cpl_poison_o,
    output logic [LINE_BITS-1:0]   rd_cpl_data_o,
    output logic                   wr_cpl_valid_o,
    input  logic                   wr_cpl_ready_i,
    output logic [HM_TAG_W-1:0]    wr_cpl_tag_o,
    output logic                   wr_cpl_error_o,

    // BIAS
    output logic                   bias_req_valid_o,
    input  logic                   bias_req_ready_i,
    output logic [TRK_ID_W-1:0]    bias_req_tag_o,
    output logic [PAGE_ADDR_W-1:0] bias_req_page_o,
    input  logic                   bias_rsp_valid_i,
    input  logic [TRK_ID_W-1:0]    bias_rsp_tag_i,
    input  logic                   bias_rsp_device_i,

    // SELF-SNOOPS, ONE LANE PER BANK
    output logic [MAX_BANKS-1:0]                  ss_valid_o,
    input  logic [MAX_BANKS-1:0]                  ss_ready_i,
    output logic [MAX_BANKS-1:0][HM_TRK_W-1:0]    ss_trk_o,
    output logic [MAX_BANKS-1:0]                  ss_write_o,
    output logic [MAX_BANKS-1:0][LINE_ADDR_W-1:0] ss_addr_o,
    input  logic [MAX_BANKS-1:0]                  ss_rsp_valid_i,
    input  logic [MAX_BANKS-1:0][HM_TRK_W-1:0]    ss_rsp_trk_i,
    input  logic [MAX_BANKS-1:0]                  ss_rsp_m_data_i,
    input  logic [MAX_BANKS-1:0]                  ss_rsp_locked_i,
    input  logic [MAX_BANKS-1:0][TRK_IDX_W-1:0]   ss_rsp_lock_i,
    input  logic [MAX_BANKS-1:0]                  ss_data_valid_i,
    input  logic [MAX_BANKS-1:0][HM_TRK_W-1:0]    ss_data_trk_i,
    input  logic [MAX_BANKS-1:0]                  ss_data_poison_i,
    input  logic [MAX_BANKS-1:0][LINE_BITS-1:0]   ss_data_data_i,
    output logic [MAX_BANKS-1:0]                  ss_unlock_valid_o,
    output logic [MAX_BANKS-1:0][TRK_IDX_W-1:0]   ss_unlock_o,

    // DEVICE MEMORY
    output logic                      hbm_rd_valid_o,
    input  logic                      hbm_rd_ready_i,
    output logic [HBM_LOCAL_ID_W-1:0] hbm_rd_id_o,
    output logic [LINE_ADDR_W-1:0]    hbm_rd_addr_o,
    input  logic                      hbm_rd_rsp_valid_i,
    output logic                      hbm_rd_rsp_ready_o,
    input  logic [HBM_LOCAL_ID_W-1:0] hbm_rd_rsp_id_i,
    input  logic                      hbm_rd_rsp_poison_i,
    input  logic                      hbm_rd_rsp_logged_i,
    input  logic [LINE_BITS-1:0]      hbm_rd_rsp_data_i,
    output logic                      hbm_wr_valid_o,
    input  logic                      hbm_wr_ready_i,
    output logic [HBM_LOCAL_ID_W-1:0] hbm_wr_id_o,
    output logic [LINE_ADDR_W-1:0]    hbm_wr_addr_o,
    output logic                      hbm_wr_poison_o,
    output logic [LINE_BYTES-1:0]     hbm_wr_mask_o,
    output logic [LINE_BITS-1:0]      hbm_wr_data_o,
    input  logic                      hbm_wr_rsp_valid_i,
    input  logic [HBM_LOCAL_ID_W-1:0] hbm_wr_rsp_id_i,
    input  logic                      hbm_wr_rsp_error_i,

    // FLIPS
    input  logic                       flip_active_i,
    input  logic [PAGE_ADDR_W-1:0]     flip_page_i,
    output logic [MAX_HM_TRACKERS-1:0] rd_busy_o,
    output logic [MAX_HM_TRACKERS-1:0] wr_busy_o,

    // ERRORS
    output logic                   err_valid_o,
    output logic [1:0]             err_cls_o,
    output logic [3:0]             err_src_o,
    output logic [7:0]             err_syndrome_o,
    output logic [LINE_ADDR_W-1:0] err_addr_o
);

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD));
  localparam int unsigned BANKS = CFG.banks;

  assign cfg_trackers_o  = 8'(CFG.hm_trackers);
  assign cfg_banks_o     = 8'(CFG.banks);
  assign cfg_bank_bits_o = 8'(CFG.bank_bits);
  assign cfg_ss_trackers_o = 8'(CFG.self_snoop_trackers);

  // STRUCT PACKING
  csr_cfg_t                 csr;
  hm_rd_req_t               rd_req;
  hm_wr_req_t               wr_req;
  hm_rd_cpl_t               rd_cpl;
  hm_wr_cpl_t               wr_cpl;
  bias_req_t                bias_req;
  bias_rsp_t                bias_rsp;
  logic         [BANKS-1:0] ss_valid;
  bank_ss_req_t [BANKS-1:0] ss_req;
  bank_ss_rsp_t [BANKS-1:0] ss_rsp;
  ss_data_t     [BANKS-1:0] ss_data;
  logic         [BANKS-1:0] ss_unlock_valid;
  trk_idx_t     [BANKS-1:0] ss_unlock;
  hbm_rd_req_t              hbm_rd;
  hbm_rd_rsp_t              hbm_rd_rsp;
  hbm_wr_req_t              hbm_wr;
  hbm_wr_rsp_t              hbm_wr_rsp;
  err_event_t               err;

  assign csr = '{
          devmem_base: devmem_base_i,
          devmem_limit: devmem_limit_i,
          bias_table_base: '0,
          scrub_interval: '0,
          scrub_en: 1'b0
      };

  assign rd_req = '{tag: rd_req_tag_i, addr: rd_req_addr_i};
  assign wr_req = '{
          tag: wr_req_tag_i,
          addr: wr_req_addr_i,
          poison: wr_req_poison_i,
          mask: wr_req_mask_i,
          data: wr_req_data_i
      };
  assign rd_cpl_tag_o = rd_cpl.tag;
  assign rd_cpl_keep_o = rd_cpl.keep;
  assign rd_cpl_poison_o = rd_cpl.poison;
  assign rd_cpl_data_o = rd_cpl.data;
  assign wr_cpl_tag_o = wr_cpl.tag;
  assign wr_cpl_error_o = wr_cpl.error;

  assign bias_req_tag_o = bias_req.tag;
  assign bias_req_page_o = bias_req.page;
  assign bias_rsp = '{tag: bias_rsp_tag_i, bias: bias_rsp_device_i ? BIAS_DEVICE : BIAS_HOST};

  always_comb begin
    ss_valid_o = '0;
    ss_trk_o = '0;
    ss_write_o = '0;
    ss_addr_o = '0;
    ss_unlock_valid_o = '0;
    ss_unlock_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      ss_valid_o[bank] = ss_valid[bank];
      ss_trk_o[bank] = ss_req[bank].trk;
      ss_write_o[bank] = ss_req[bank].write;
      ss_addr_o[bank] = ss_req[bank].addr;
      ss_unlock_valid_o[bank] = ss_unlock_valid[bank];
      ss_unlock_o[bank] = ss_unlock[bank];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign ss_rsp[bank] = '{
            trk: ss_rsp_trk_i[bank],
            m_data: ss_rsp_m_data_i[bank],
            locked: ss_rsp_locked_i[bank],
            lock: ss_rsp_lock_i[bank]
        };
    assign ss_data[bank] = '{
            trk: ss_data_trk_i[bank],
            poison: ss_data_poison_i[bank],
            data: ss_data_data_i[bank]
        };
  end

  assign hbm_rd_id_o = hbm_rd.id;
  assign hbm_rd_addr_o = hbm_rd.addr;
  assign hbm_rd_rsp = '{id: hbm_rd_rsp_id_i, poison: hbm_rd_rsp_poison_i, data: hbm_rd_rsp_data_i};
  assign hbm_wr_id_o = hbm_wr.id;
  assign hbm_wr_addr_o = hbm_wr.addr;
  assign hbm_wr_poison_o = hbm_wr.poison;
  assign hbm_wr_mask_o = hbm_wr.mask;
  assign hbm_wr_data_o = hbm_wr.data;
  assign hbm_wr_rsp = '{id: hbm_wr_rsp_id_i, error: hbm_wr_rsp_error_i};

  assign err_valid_o = err.valid;
  assign err_cls_o = err.cls;
  assign err_src_o = err.src;
  assign err_syndrome_o = err.syndrome;
  assign err_addr_o = err.addr;

  // ENGINE
  hdc_hostmem #(
      .CFG(CFG)
  ) u_hostmem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .csr_i             (csr),
      .enable_i          (enable_i),
      .contain_i         (contain_i),
      .rd_req_valid_i    (rd_req_valid_i),
      .rd_req_ready_o    (rd_req_ready_o),
      .rd_req_i          (rd_req),
      .wr_req_valid_i    (wr_req_valid_i),
      .wr_req_ready_o    (wr_req_ready_o),
      .wr_req_i          (wr_req),
      .rd_cpl_valid_o    (rd_cpl_valid_o),
      .rd_cpl_ready_i    (rd_cpl_ready_i),
      .rd_cpl_o          (rd_cpl),
      .wr_cpl_valid_o    (wr_cpl_valid_o),
      .wr_cpl_ready_i    (wr_cpl_ready_i),
      .wr_cpl_o          (wr_cpl),
      .bias_req_valid_o  (bias_req_valid_o),
      .bias_req_ready_i  (bias_req_ready_i),
      .bias_req_o        (bias_req),
      .bias_rsp_valid_i  (bias_rsp_valid_i),
      .bias_rsp_i        (bias_rsp),
      .ss_valid_o        (ss_valid),
      .ss_ready_i        (ss_ready_i[BANKS-1:0]),
      .ss_o              (ss_req),
      .ss_rsp_valid_i    (ss_rsp_valid_i[BANKS-1:0]),
      .ss_rsp_i          (ss_rsp),
      .ss_data_valid_i   (ss_data_valid_i[BANKS-1:0]),
      .ss_data_i         (ss_data),
      .ss_unlock_valid_o (ss_unlock_valid),
      .ss_unlock_o       (ss_unlock),
      .hbm_rd_valid_o    (hbm_rd_valid_o),
      .hbm_rd_ready_i    (hbm_rd_ready_i),
      .hbm_rd_o          (hbm_rd),
      .hbm_rd_rsp_valid_i(hbm_rd_rsp_valid_i),
      .hbm_rd_rsp_ready_o(hbm_rd_rsp_ready_o),
      .hbm_rd_rsp_i      (hbm_rd_rsp),
      .hbm_rd_rsp_logged_i(hbm_rd_rsp_logged_i),
      .hbm_wr_valid_o    (hbm_wr_valid_o),
      .hbm_wr_ready_i    (hbm_wr_ready_i),
      .hbm_wr_o          (hbm_wr),
      .hbm_wr_rsp_valid_i(hbm_wr_rsp_valid_i),
      .hbm_wr_rsp_i      (hbm_wr_rsp),
      .flip_active_i     (flip_active_i),
      .flip_page_i       (flip_page_i),
      .rd_busy_o         (rd_busy_o),
      .wr_busy_o         (wr_busy_o),
      .err_o             (err)
  );

  // PORT PROTOCOL CHECKS
  `HDC_ASSERT_STABLE(rd_cpl_stable_a, rd_cpl_valid_o, rd_cpl_ready_i, rd_cpl)
  `HDC_ASSERT_STABLE(wr_cpl_stable_a, wr_cpl_valid_o, wr_cpl_ready_i, wr_cpl)
  `HDC_ASSERT_STABLE(bias_stable_a, bias_req_valid_o, bias_req_ready_i, bias_req)
  `HDC_ASSERT_STABLE(hbm_rd_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd)
  `HDC_ASSERT_STABLE(hbm_wr_stable_a, hbm_wr_valid_o, hbm_wr_ready_i, hbm_wr)
  `HDC_ASSERT_NEVER(ready_before_enable_a, (rd_req_ready_o || wr_req_ready_o) && !enable_i)

endmodule
