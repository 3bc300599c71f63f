// Register block under test, at the build chosen by BUILD.

module tb_regs
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned BANKS = CFG.banks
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
    output logic [  PAGE_ADDR_W:0] devmem_limit_o,
    output logic [LINE_ADDR_W-1:0] bias_table_base_o,
    output logic [           31:0] scrub_interval_o,
    input  logic [LINE_ADDR_W-1:0] probe_line_i,       // a line the window is asked about
    output logic                   probe_devmem_o,

    output logic                   maint_start_o,
    output logic                   maint_inval_o,
    output logic                   maint_whole_o,
    output logic [LINE_ADDR_W-1:0] maint_base_o,
    output logic [  LINE_ADDR_W:0] maint_limit_o,
    input  logic                   maint_busy_i,
    input  logic                   maint_done_i,

    output logic                   flip_push_o,
    output logic [PAGE_ADDR_W-1:0] flip_page_o,
    output logic                   flip_to_o,
    input  logic [            3:0] flip_level_i,
    input  logic                   flip_full_i,
    input  logic                   flip_busy_i,
    input  logic [           15:0] flip_count_i,
    input  logic                   flip_done_i,

    output logic                  elog_sel_o,
    output logic                  elog_write_o,
    output logic [           4:0] elog_word_o,
    output logic [APB_DATA_W-1:0] elog_wdata_o,
    output logic [           3:0] elog_strb_o,
    input  logic [APB_DATA_W-1:0] elog_rdata_i,
    input  logic                  elog_error_i,
    output logic                  irq_done_o,

    input  logic [BANKS-1:0] bank_init_done_i,
    input  logic [BANKS-1:0] bank_fatal_i,
    input  logic             bias_fatal_i,
    output logic             init_done_o,
    output logic             contain_o,
    output logic             irq_fatal_o
);

  csr_cfg_t csr;
  maint_cmd_t maint_cmd;
  flip_cmd_t flip_cmd;
  flip_status_t flip_status;

  assign flip_status.level = flip_level_i;
  assign flip_status.full = flip_full_i;
  assign flip_status.busy = flip_busy_i;
  assign flip_status.done_count = flip_count_i;

  hdc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .maint_start_o   (maint_start_o),
      .maint_cmd_o     (maint_cmd),
      .maint_busy_i    (maint_busy_i),
      .maint_done_i    (maint_done_i),
      .flip_push_o     (flip_push_o),
      .flip_cmd_o      (flip_cmd),
      .flip_status_i   (flip_status),
      .flip_done_i     (flip_done_i),
      .elog_sel_o      (elog_sel_o),
      .elog_write_o    (elog_write_o),
      .elog_word_o     (elog_word_o),
      .elog_wdata_o    (elog_wdata_o),
      .elog_strb_o     (elog_strb_o),
      .elog_rdata_i    (elog_rdata_i),
      .elog_error_i    (elog_error_i),
      .irq_done_o      (irq_done_o),
      .bank_init_done_i(bank_init_done_i),
      .bank_fatal_i    (bank_fatal_i),
      .bias_fatal_i    (bias_fatal_i),
      .init_done_o     (init_done_o),
      .contain_o       (contain_o),
      .irq_fatal_o     (irq_fatal_o)
  );

  assign devmem_base_o = csr.devmem_base;
  assign devmem_limit_o = csr.devmem_limit;
  assign bias_table_base_o = csr.bias_table_base;
  assign scrub_interval_o = csr.scrub_interval;
  assign probe_devmem_o = is_devmem(csr, probe_line_i);
  assign maint_inval_o = maint_cmd.inval;
  assign maint_whole_o = maint_cmd.whole;
  assign maint_base_o = maint_cmd.base;
  assign maint_limit_o = maint_cmd.limit;
  assign flip_page_o = flip_cmd.page;
  assign flip_to_o = flip_cmd.to;

endmodule
