// Tracker step decode of the host memory engine against its copy with the decode loop one pass past its end.

module hdc_hostmem_ask_equiv
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter  int unsigned           BUILD    = 1,  // 0 large, 1 small
    localparam hdc_cfg_pkg::hdc_cfg_t CFG      = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned           BANKS    = CFG.banks,
    localparam int unsigned           TRACKERS = CFG.hm_trackers
) (
    input logic clk_i,
    input logic rst_ni,
    input csr_cfg_t csr_i,
    input logic enable_i,
    input logic contain_i,
    input logic rd_req_valid_i,
    input hm_rd_req_t rd_req_i,
    input logic wr_req_valid_i,
    input hm_wr_req_t wr_req_i,
    input logic rd_cpl_ready_i,
    input logic wr_cpl_ready_i,
    input logic bias_req_ready_i,
    input logic bias_rsp_valid_i,
    input bias_rsp_t bias_rsp_i,
    input logic         [BANKS-1:0] ss_ready_i,
    input logic         [BANKS-1:0] ss_rsp_valid_i,
    input bank_ss_rsp_t [BANKS-1:0] ss_rsp_i,
    input logic         [BANKS-1:0] ss_data_valid_i,
    input ss_data_t     [BANKS-1:0] ss_data_i,
    input logic hbm_rd_ready_i,
    input logic hbm_rd_rsp_valid_i,
    input hbm_rd_rsp_t hbm_rd_rsp_i,
    input logic hbm_rd_rsp_logged_i,
    input logic hbm_wr_ready_i,
    input logic hbm_wr_rsp_valid_i,
    input hbm_wr_rsp_t hbm_wr_rsp_i,
    input logic flip_active_i,
    input page_addr_t flip_page_i
);

  hdc_hostmem #(
      .CFG(CFG)
  ) u_gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_i              (csr_i),
      .enable_i           (enable_i),
      .contain_i          (contain_i),
      .rd_req_valid_i     (rd_req_valid_i),
      .rd_req_i           (rd_req_i),
      .wr_req_valid_i     (wr_req_valid_i),
      .wr_req_i           (wr_req_i),
      .rd_cpl_ready_i     (rd_cpl_ready_i),
      .wr_cpl_ready_i     (wr_cpl_ready_i),
      .bias_req_ready_i   (bias_req_ready_i),
      .bias_rsp_valid_i   (bias_rsp_valid_i),
      .bias_rsp_i         (bias_rsp_i),
      .ss_ready_i         (ss_ready_i),
      .ss_rsp_valid_i     (ss_rsp_valid_i),
      .ss_rsp_i           (ss_rsp_i),
      .ss_data_valid_i    (ss_data_valid_i),
      .ss_data_i          (ss_data_i),
      .hbm_rd_ready_i     (hbm_rd_ready_i),
      .hbm_rd_rsp_valid_i (hbm_rd_rsp_valid_i),
      .hbm_rd_rsp_i       (hbm_rd_rsp_i),
      .hbm_rd_rsp_logged_i(hbm_rd_rsp_logged_i),
      .hbm_wr_ready_i     (hbm_wr_ready_i),
      .hbm_wr_rsp_valid_i (hbm_wr_rsp_valid_i),
      .hbm_wr_rsp_i       (hbm_wr_rsp_i),
      .flip_active_i      (flip_active_i),
      .flip_page_i        (flip_page_i),
      .rd_req_ready_o     (),
      .wr_req_ready_o     (),
      .rd_cpl_valid_o     (),
      .rd_cpl_o           (),
      .wr_cpl_valid_o     (),
      .wr_cpl_o           (),
      .bias_req_valid_o   (),
      .bias_req_o         (),
      .ss_valid_o         (),
      .ss_o               (),
      .ss_unlock_valid_o  (),
      .ss_unlock_o        (),
      .hbm_rd_valid_o     (),
      .hbm_rd_o           (),
      .hbm_rd_rsp_ready_o (),
      .hbm_wr_valid_o     (),
      .hbm_wr_o           (),
      .rd_busy_o          (),
      .wr_busy_o          (),
      .err_o              ()
  );

  hdc_hostmem_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_i              (csr_i),
      .enable_i           (enable_i),
      .contain_i          (contain_i),
      .rd_req_valid_i     (rd_req_valid_i),
      .rd_req_i           (rd_req_i),
      .wr_req_valid_i     (wr_req_valid_i),
      .wr_req_i           (wr_req_i),
      .rd_cpl_ready_i     (rd_cpl_ready_i),
      .wr_cpl_ready_i     (wr_cpl_ready_i),
      .bias_req_ready_i   (bias_req_ready_i),
      .bias_rsp_valid_i   (bias_rsp_valid_i),
      .bias_rsp_i         (bias_rsp_i),
      .ss_ready_i         (ss_ready_i),
      .ss_rsp_valid_i     (ss_rsp_valid_i),
      .ss_rsp_i           (ss_rsp_i),
      .ss_data_valid_i    (ss_data_valid_i),
      .ss_data_i          (ss_data_i),
      .hbm_rd_ready_i     (hbm_rd_ready_i),
      .hbm_rd_rsp_valid_i (hbm_rd_rsp_valid_i),
      .hbm_rd_rsp_i       (hbm_rd_rsp_i),
      .hbm_rd_rsp_logged_i(hbm_rd_rsp_logged_i),
      .hbm_wr_ready_i     (hbm_wr_ready_i),
      .hbm_wr_rsp_valid_i (hbm_wr_rsp_valid_i),
      .hbm_wr_rsp_i       (hbm_wr_rsp_i),
      .flip_active_i      (flip_active_i),
      .flip_page_i        (flip_page_i),
      .rd_req_ready_o     (),
      .wr_req_ready_o     (),
      .rd_cpl_valid_o     (),
      .rd_cpl_o           (),
      .wr_cpl_valid_o     (),
      .wr_cpl_o           (),
      .bias_req_valid_o   (),
      .bias_req_o         (),
      .ss_valid_o         (),
      .ss_o               (),
      .ss_unlock_valid_o  (),
      .ss_unlock_o        (),
      .hbm_rd_valid_o     (),
      .hbm_rd_o           (),
      .hbm_rd_rsp_ready_o (),
      .hbm_wr_valid_o     (),
      .hbm_wr_o           (),
      .rd_busy_o          (),
      .wr_busy_o          (),
      .err_o              ()
  );

  // SAME STATE
  // The decode reads only these registers, so both copies are given the same
  // values and nothing else is assumed.
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_state
    always_comb begin
      assume (u_gold.step_q[trk] == u_mutant.step_q[trk]);
      assume (u_gold.tag_q[trk] == u_mutant.tag_q[trk]);
      assume (u_gold.lock_q[trk] == u_mutant.lock_q[trk]);
    end
  end

  always_comb begin
    assume (u_gold.write_q == u_mutant.write_q);
    assume (u_gold.log_q == u_mutant.log_q);
  end

  // SAME DECODE
  always_comb begin
    assert (u_gold.ss_ask == u_mutant.ss_ask);
    assert (u_gold.rd_ask == u_mutant.rd_ask);
    assert (u_gold.wr_ask == u_mutant.wr_ask);
    assert (u_gold.unlock_ask == u_mutant.unlock_ask);
    assert (u_gold.rd_cpl_ask == u_mutant.rd_cpl_ask);
    assert (u_gold.wr_cpl_ask == u_mutant.wr_cpl_ask);
    assert (u_gold.tag_view == u_mutant.tag_view);
    assert (u_gold.lock_view == u_mutant.lock_view);
  end

endmodule
