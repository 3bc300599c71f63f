// Register block under test, at the build chosen by BUILD.

module tb_regs
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input logic clk_i,
    input logic rst_ni,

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

    output logic [PAGE_ADDR_W-1:0] devmem_base_o,
    output logic [PAGE_ADDR_W-1:0] devmem_limit_o,
    output logic [LINE_ADDR_W-1:0] bias_table_base_o,
    output logic [           31:0] scrub_interval_o,
    input  logic                   init_done_i,
    input  logic                   fatal_i,
    output logic                   contain_o,
    output logic                   irq_fatal_o
);

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD));

  csr_cfg_t csr;

  hdc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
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
      .init_done_i  (init_done_i),
      .fatal_i      (fatal_i),
      .contain_o    (contain_o),
      .irq_fatal_o  (irq_fatal_o)
  );

  assign devmem_base_o = csr.devmem_base;
  assign devmem_limit_o = csr.devmem_limit;
  assign bias_table_base_o = csr.bias_table_base;
  assign scrub_interval_o = csr.scrub_interval;

endmodule
