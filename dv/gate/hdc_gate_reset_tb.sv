// Reset of the small block's netlist from an unknown start, checked at the control outputs.

module hdc_gate_reset_tb;

  // SMALL BUILD AT THE PORTS
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_DATA_W = 256;
  localparam int unsigned PORT_STRB_W = PORT_DATA_W / 8;
  localparam int unsigned PORT_USER_W = PORT_DATA_W / 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_ADDR_W = 42;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned GRANULES = 8;
  localparam int unsigned REQ_TAG_W = 9;
  localparam int unsigned SNP_TAG_W = 8;
  localparam int unsigned HM_TAG_W = 8;
  localparam int unsigned HBM_ID_W = 10;

  // RESET SEQUENCE OF THE SPECIFICATION
  localparam int unsigned SNOOP_CREDITS = 16;
  localparam int unsigned RESPONSE_CREDITS = 8;
  localparam int unsigned DATA_CREDITS = 16;
  localparam int unsigned INIT_LIMIT = 200;  // edges from rst_ni rising to STATUS.INIT_DONE
  localparam int unsigned HELD_EDGES = 4;  // a first APB transfer, setup edge to completion edge
  localparam int unsigned RESET_EDGES = 16;
  localparam int unsigned RUN_EDGES = 400;  // watched after rst_ni rises

  localparam time PERIOD = 10ns;
  localparam time SKEW = 1ns;  // inputs change after an edge, outputs are read before the next

  // REGISTER MAP RESET VALUES
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    string name;
  } reg_reset_t;

  localparam int unsigned REGISTERS = 37;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h1;
  localparam logic [11:0] STATUS_ADDR = 12'h014;
  localparam logic [11:0] UNLISTED_ADDR = 12'h018;

  reg_reset_t register_map[REGISTERS] = '{
      '{12'h000, 32'h4844_4348, "ID"},
      '{12'h004, 32'h0001_0000, "VERSION"},
      '{12'h008, 32'h0100_2208, "BUILD"},
      '{12'h00c, 32'h0100_0040, "TRACKERS"},
      '{12'h010, 32'h0, "CONTROL"},
      '{STATUS_ADDR, STATUS_INIT_DONE, "STATUS"},
      '{12'h020, 32'h0, "DEVMEM_BASE_LO"},
      '{12'h024, 32'h0, "DEVMEM_BASE_HI"},
      '{12'h028, 32'h0, "DEVMEM_SIZE_LO"},
      '{12'h02c, 32'h0, "DEVMEM_SIZE_HI"},
      '{12'h030, 32'h0, "BIAS_TABLE_BASE_LO"},
      '{12'h034, 32'h0, "BIAS_TABLE_BASE_HI"},
      '{12'h038, 32'h0, "SCRUB_INTERVAL"},
      '{12'h100, 32'h0, "MAINT_CMD"},
      '{12'h104, 32'h0, "MAINT_STATUS"},
      '{12'h108, 32'h0, "MAINT_BASE_LO"},
      '{12'h10c, 32'h0, "MAINT_BASE_HI"},
      '{12'h110, 32'h0, "MAINT_SIZE_LO"},
      '{12'h114, 32'h0, "MAINT_SIZE_HI"},
      '{12'h120, 32'h0, "DONE_IRQ_ENABLE"},
      '{12'h140, 32'h0, "FLIP_ADDR_LO"},
      '{12'h144, 32'h0, "FLIP_ADDR_HI"},
      '{12'h148, 32'h0, "FLIP_CMD"},
      '{12'h14c, 32'h0, "FLIP_STATUS"},
      '{12'h180, 32'h0, "ERR_STATUS"},
      '{12'h184, 32'h0, "ERR_IRQ_ENABLE"},
      '{12'h188, 32'h0, "ERR_COUNT_CORR"},
      '{12'h18c, 32'h0, "ERR_COUNT_UNCORR"},
      '{12'h190, 32'h0, "ERR_COUNT_FATAL"},
      '{12'h194, 32'h0, "ERR_COUNT_POISON"},
      '{12'h1a0, 32'h0, "ERR_FIRST_INFO"},
      '{12'h1a4, 32'h0, "ERR_FIRST_ADDR_LO"},
      '{12'h1a8, 32'h0, "ERR_FIRST_ADDR_HI"},
      '{12'h1b0, 32'h0, "ERR_LAST_INFO"},
      '{12'h1b4, 32'h0, "ERR_LAST_ADDR_LO"},
      '{12'h1b8, 32'h0, "ERR_LAST_ADDR_HI"},
      '{UNLISTED_ADDR, 32'h0, "unlisted offset"}
  };

  // CLOCK AND PINS
  logic clk = 1'b0;
  logic rst_ni;

  always #(PERIOD / 2) clk = ~clk;

  logic [PORTS-1:0] acc_awvalid;
  logic [PORTS-1:0] acc_awready;
  logic [PORTS*AXI_ID_W-1:0] acc_awid;
  logic [PORTS*ADDR_W-1:0] acc_awaddr;
  logic [PORTS*8-1:0] acc_awlen;
  logic [PORTS*3-1:0] acc_awsize;
  logic [PORTS*2-1:0] acc_awburst;
  logic [PORTS-1:0] acc_awlock;
  logic [PORTS*4-1:0] acc_awcache;
  logic [PORTS*3-1:0] acc_awprot;
  logic [PORTS*4-1:0] acc_awqos;
  logic [PORTS-1:0] acc_wvalid;
  logic [PORTS-1:0] acc_wready;
  logic [PORTS*PORT_DATA_W-1:0] acc_wdata;
  logic [PORTS*PORT_STRB_W-1:0] acc_wstrb;
  logic [PORTS-1:0] acc_wlast;
  logic [PORTS*PORT_USER_W-1:0] acc_wuser;
  logic [PORTS-1:0] acc_bvalid;
  logic [PORTS-1:0] acc_bready;
  logic [PORTS*AXI_ID_W-1:0] acc_bid;
  logic [PORTS*2-1:0] acc_bresp;
  logic [PORTS-1:0] acc_arvalid;
  logic [PORTS-1:0] acc_arready;
  logic [PORTS*AXI_ID_W-1:0] acc_arid;
  logic [PORTS*ADDR_W-1:0] acc_araddr;
  logic [PORTS*8-1:0] acc_arlen;
  logic [PORTS*3-1:0] acc_arsize;
  logic [PORTS*2-1:0] acc_arburst;
  logic [PORTS-1:0] acc_arlock;
  logic [PORTS*4-1:0] acc_arcache;
  logic [PORTS*3-1:0] acc_arprot;
  logic [PORTS*4-1:0] acc_arqos;
  logic [PORTS-1:0] acc_rvalid;
  logic [PORTS-1:0] acc_rready;
  logic [PORTS*AXI_ID_W-1:0] acc_rid;
  logic [PORTS*PORT_DATA_W-1:0] acc_rdata;
  logic [PORTS*2-1:0] acc_rresp;
  logic [PORTS-1:0] acc_rlast;
  logic [PORTS*PORT_USER_W-1:0] acc_ruser;

  logic d2h_req_valid;
  logic [2:0] d2h_req_op;
  logic [REQ_TAG_W-1:0] d2h_req_tag;
  logic [LINE_ADDR_W-1:0] d2h_req_addr;
  logic d2h_req_credit;
  logic d2h_rsp_valid;
  logic [2:0] d2h_rsp_op;
  logic [SNP_TAG_W-1:0] d2h_rsp_tag;
  logic d2h_rsp_credit;
  logic d2h_data_valid;
  logic d2h_data_kind;
  logic [REQ_TAG_W-1:0] d2h_data_tag;
  logic d2h_data_poison;
  logic [LINE_BITS-1:0] d2h_data_data;
  logic d2h_data_credit;

  logic h2d_snp_valid;
  logic [1:0] h2d_snp_op;
  logic [SNP_TAG_W-1:0] h2d_snp_tag;
  logic [LINE_ADDR_W-1:0] h2d_snp_addr;
  logic h2d_snp_credit;
  logic h2d_rsp_valid;
  logic [2:0] h2d_rsp_op;
  logic [REQ_TAG_W-1:0] h2d_rsp_tag;
  logic h2d_rsp_credit;
  logic h2d_data_valid;
  logic [REQ_TAG_W-1:0] h2d_data_tag;
  logic h2d_data_poison;
  logic [LINE_BITS-1:0] h2d_data_data;
  logic h2d_data_credit;

  logic hm_rd_req_valid;
  logic hm_rd_req_ready;
  logic [HM_TAG_W-1:0] hm_rd_req_tag;
  logic [LINE_ADDR_W-1:0] hm_rd_req_addr;
  logic hm_wr_req_valid;
  logic hm_wr_req_ready;
  logic [HM_TAG_W-1:0] hm_wr_req_tag;
  logic [LINE_ADDR_W-1:0] hm_wr_req_addr;
  logic hm_wr_req_poison;
  logic [LINE_BYTES-1:0] hm_wr_req_mask;
  logic [LINE_BITS-1:0] hm_wr_req_data;
  logic hm_rd_cpl_valid;
  logic hm_rd_cpl_ready;
  logic [HM_TAG_W-1:0] hm_rd_cpl_tag;
  logic hm_rd_cpl_keep;
  logic hm_rd_cpl_poison;
  logic [LINE_BITS-1:0] hm_rd_cpl_data;
  logic hm_wr_cpl_valid;
  logic hm_wr_cpl_ready;
  logic [HM_TAG_W-1:0] hm_wr_cpl_tag;
  logic hm_wr_cpl_error;

  logic hbm_awvalid;
  logic hbm_awready;
  logic [HBM_ID_W-1:0] hbm_awid;
  logic [ADDR_W-1:0] hbm_awaddr;
  logic [7:0] hbm_awlen;
  logic [2:0] hbm_awsize;
  logic [1:0] hbm_awburst;
  logic hbm_wvalid;
  logic hbm_wready;
  logic [LINE_BITS-1:0] hbm_wdata;
  logic [LINE_BYTES-1:0] hbm_wstrb;
  logic hbm_wlast;
  logic [GRANULES-1:0] hbm_wuser;
  logic hbm_bvalid;
  logic hbm_bready;
  logic [HBM_ID_W-1:0] hbm_bid;
  logic [1:0] hbm_bresp;
  logic hbm_arvalid;
  logic hbm_arready;
  logic [HBM_ID_W-1:0] hbm_arid;
  logic [ADDR_W-1:0] hbm_araddr;
  logic [7:0] hbm_arlen;
  logic [2:0] hbm_arsize;
  logic [1:0] hbm_arburst;
  logic hbm_rvalid;
  logic hbm_rready;
  logic [HBM_ID_W-1:0] hbm_rid;
  logic [LINE_BITS-1:0] hbm_rdata;
  logic [1:0] hbm_rresp;
  logic hbm_rlast;
  logic [GRANULES-1:0] hbm_ruser;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic irq_correctable;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_done;
  logic containment;

  hdc_top dut (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .acc_awvalid_i         (acc_awvalid),
      .acc_awready_o         (acc_awready),
      .acc_awid_i            (acc_awid),
      .acc_awaddr_i          (acc_awaddr),
      .acc_awlen_i           (acc_awlen),
      .acc_awsize_i          (acc_awsize),
      .acc_awburst_i         (acc_awburst),
      .acc_awlock_i          (acc_awlock),
      .acc_awcache_i         (acc_awcache),
      .acc_awprot_i          (acc_awprot),
      .acc_awqos_i           (acc_awqos),
      .acc_wvalid_i          (acc_wvalid),
      .acc_wready_o          (acc_wready),
      .acc_wdata_i           (acc_wdata),
      .acc_wstrb_i           (acc_wstrb),
      .acc_wlast_i           (acc_wlast),
      .acc_wuser_i           (acc_wuser),
      .acc_bvalid_o          (acc_bvalid),
      .acc_bready_i          (acc_bready),
      .acc_bid_o             (acc_bid),
      .acc_bresp_o           (acc_bresp),
      .acc_arvalid_i         (acc_arvalid),
      .acc_arready_o         (acc_arready),
      .acc_arid_i            (acc_arid),
      .acc_araddr_i          (acc_araddr),
      .acc_arlen_i           (acc_arlen),
      .acc_arsize_i          (acc_arsize),
      .acc_arburst_i         (acc_arburst),
      .acc_arlock_i          (acc_arlock),
      .acc_arcache_i         (acc_arcache),
      .acc_arprot_i          (acc_arprot),
      .acc_arqos_i           (acc_arqos),
      .acc_rvalid_o          (acc_rvalid),
      .acc_rready_i          (acc_rready),
      .acc_rid_o             (acc_rid),
      .acc_rdata_o           (acc_rdata),
      .acc_rresp_o           (acc_rresp),
      .acc_rlast_o           (acc_rlast),
      .acc_ruser_o           (acc_ruser),
      .host_d2h_req_valid_o  (d2h_req_valid),
      .host_d2h_req_op_o     (d2h_req_op),
      .host_d2h_req_tag_o    (d2h_req_tag),
      .host_d2h_req_addr_o   (d2h_req_addr),
      .host_d2h_req_credit_i (d2h_req_credit),
      .host_d2h_rsp_valid_o  (d2h_rsp_valid),
      .host_d2h_rsp_op_o     (d2h_rsp_op),
      .host_d2h_rsp_tag_o    (d2h_rsp_tag),
      .host_d2h_rsp_credit_i (d2h_rsp_credit),
      .host_d2h_data_valid_o (d2h_data_valid),
      .host_d2h_data_kind_o  (d2h_data_kind),
      .host_d2h_data_tag_o   (d2h_data_tag),
      .host_d2h_data_poison_o(d2h_data_poison),
      .host_d2h_data_data_o  (d2h_data_data),
      .host_d2h_data_credit_i(d2h_data_credit),
      .host_h2d_snp_valid_i  (h2d_snp_valid),
      .host_h2d_snp_op_i     (h2d_snp_op),
      .host_h2d_snp_tag_i    (h2d_snp_tag),
      .host_h2d_snp_addr_i   (h2d_snp_addr),
      .host_h2d_snp_credit_o (h2d_snp_credit),
      .host_h2d_rsp_valid_i  (h2d_rsp_valid),
      .host_h2d_rsp_op_i     (h2d_rsp_op),
      .host_h2d_rsp_tag_i    (h2d_rsp_tag),
      .host_h2d_rsp_credit_o (h2d_rsp_credit),
      .host_h2d_data_valid_i (h2d_data_valid),
      .host_h2d_data_tag_i   (h2d_data_tag),
      .host_h2d_data_poison_i(h2d_data_poison),
      .host_h2d_data_data_i  (h2d_data_data),
      .host_h2d_data_credit_o(h2d_data_credit),
      .hm_rd_req_valid_i     (hm_rd_req_valid),
      .hm_rd_req_ready_o     (hm_rd_req_ready),
      .hm_rd_req_tag_i       (hm_rd_req_tag),
      .hm_rd_req_addr_i      (hm_rd_req_addr),
      .hm_wr_req_valid_i     (hm_wr_req_valid),
      .hm_wr_req_ready_o     (hm_wr_req_ready),
      .hm_wr_req_tag_i       (hm_wr_req_tag),
      .hm_wr_req_addr_i      (hm_wr_req_addr),
      .hm_wr_req_poison_i    (hm_wr_req_poison),
      .hm_wr_req_mask_i      (hm_wr_req_mask),
      .hm_wr_req_data_i      (hm_wr_req_data),
      .hm_rd_cpl_valid_o     (hm_rd_cpl_valid),
      .hm_rd_cpl_ready_i     (hm_rd_cpl_ready),
      .hm_rd_cpl_tag_o       (hm_rd_cpl_tag),
      .hm_rd_cpl_keep_o      (hm_rd_cpl_keep),
      .hm_rd_cpl_poison_o    (hm_rd_cpl_poison),
      .hm_rd_cpl_data_o      (hm_rd_cpl_data),
      .hm_wr_cpl_valid_o     (hm_wr_cpl_valid),
      .hm_wr_cpl_ready_i     (hm_wr_cpl_ready),
      .hm_wr_cpl_tag_o       (hm_wr_cpl_tag),
      .hm_wr_cpl_error_o     (hm_wr_cpl_error),
      .hbm_awvalid_o         (hbm_awvalid),
      .hbm_awready_i         (hbm_awready),
      .hbm_awid_o            (hbm_awid),
      .hbm_awaddr_o          (hbm_awaddr),
      .hbm_awlen_o           (hbm_awlen),
      .hbm_awsize_o          (hbm_awsize),
      .hbm_awburst_o         (hbm_awburst),
      .hbm_wvalid_o          (hbm_wvalid),
      .hbm_wready_i          (hbm_wready),
      .hbm_wdata_o           (hbm_wdata),
      .hbm_wstrb_o           (hbm_wstrb),
      .hbm_wlast_o           (hbm_wlast),
      .hbm_wuser_o           (hbm_wuser),
      .hbm_bvalid_i          (hbm_bvalid),
      .hbm_bready_o          (hbm_bready),
      .hbm_bid_i             (hbm_bid),
      .hbm_bresp_i           (hbm_bresp),
      .hbm_arvalid_o         (hbm_arvalid),
      .hbm_arready_i         (hbm_arready),
      .hbm_arid_o            (hbm_arid),
      .hbm_araddr_o          (hbm_araddr),
      .hbm_arlen_o           (hbm_arlen),
      .hbm_arsize_o          (hbm_arsize),
      .hbm_arburst_o         (hbm_arburst),
      .hbm_rvalid_i          (hbm_rvalid),
      .hbm_rready_o          (hbm_rready),
      .hbm_rid_i             (hbm_rid),
      .hbm_rdata_i           (hbm_rdata),
      .hbm_rresp_i           (hbm_rresp),
      .hbm_rlast_i           (hbm_rlast),
      .hbm_ruser_i           (hbm_ruser),
      .apb_psel_i            (apb_psel),
      .apb_penable_i         (apb_penable),
      .apb_pwrite_i          (apb_pwrite),
      .apb_paddr_i           (apb_paddr),
      .apb_pwdata_i          (apb_pwdata),
      .apb_pstrb_i           (apb_pstrb),
      .apb_pprot_i           (apb_pprot),
      .apb_prdata_o          (apb_prdata),
      .apb_pready_o          (apb_pready),
      .apb_pslverr_o         (apb_pslverr),
      .irq_correctable_o     (irq_correctable),
      .irq_uncorrectable_o   (irq_uncorrectable),
      .irq_fatal_o           (irq_fatal),
      .irq_done_o            (irq_done),
      .containment_o         (containment)
  );

  // The RTL of the small build can stand in for the netlist, for comparison
`ifdef HDC_GATE_RTL
  defparam dut.BUILD = 1;
`endif

  // CONTROL OUTPUTS
  // Every valid, ready and credit output, the APB handshake and the interrupts.
  // All but PSLVERR are named by the specification as low in reset.
  localparam int unsigned CONTROL_BITS = 32;
  localparam int unsigned LOW_IN_RESET = 31;

  string control_names[CONTROL_BITS] = '{
      "acc_awready_o[0]",
      "acc_awready_o[1]",
      "acc_wready_o[0]",
      "acc_wready_o[1]",
      "acc_bvalid_o[0]",
      "acc_bvalid_o[1]",
      "acc_arready_o[0]",
      "acc_arready_o[1]",
      "acc_rvalid_o[0]",
      "acc_rvalid_o[1]",
      "host_d2h_req_valid_o",
      "host_d2h_rsp_valid_o",
      "host_d2h_data_valid_o",
      "host_h2d_snp_credit_o",
      "host_h2d_rsp_credit_o",
      "host_h2d_data_credit_o",
      "hm_rd_req_ready_o",
      "hm_wr_req_ready_o",
      "hm_rd_cpl_valid_o",
      "hm_wr_cpl_valid_o",
      "hbm_awvalid_o",
      "hbm_wvalid_o",
      "hbm_bready_o",
      "hbm_arvalid_o",
      "hbm_rready_o",
      "apb_pready_o",
      "irq_correctable_o",
      "irq_uncorrectable_o",
      "irq_fatal_o",
      "irq_done_o",
      "containment_o",
      "apb_pslverr_o"
  };

  // Low in every cycle of this run: no request is made, no D2H credit is given
  // and no error is reported
  localparam int unsigned QUIET_BITS = 17;

  string quiet_names[QUIET_BITS] = '{
      "acc_bvalid_o[0]",
      "acc_bvalid_o[1]",
      "acc_rvalid_o[0]",
      "acc_rvalid_o[1]",
      "host_d2h_req_valid_o",
      "host_d2h_rsp_valid_o",
      "host_d2h_data_valid_o",
      "hm_rd_cpl_valid_o",
      "hm_wr_cpl_valid_o",
      "hbm_awvalid_o",
      "hbm_wvalid_o",
      "hbm_arvalid_o",
      "irq_correctable_o",
      "irq_uncorrectable_o",
      "irq_fatal_o",
      "irq_done_o",
      "containment_o"
  };

  logic [CONTROL_BITS-1:0] control;
  logic [PORTS*3+2-1:0] ready_outputs;
  logic [QUIET_BITS-1:0] quiet;

  assign control = {
    apb_pslverr,
    containment,
    irq_done,
    irq_fatal,
    irq_uncorrectable,
    irq_correctable,
    apb_pready,
    hbm_rready,
    hbm_arvalid,
    hbm_bready,
    hbm_wvalid,
    hbm_awvalid,
    hm_wr_cpl_valid,
    hm_rd_cpl_valid,
    hm_wr_req_ready,
    hm_rd_req_ready,
    h2d_data_credit,
    h2d_rsp_credit,
    h2d_snp_credit,
    d2h_data_valid,
    d2h_rsp_valid,
    d2h_req_valid,
    acc_rvalid,
    acc_arready,
    acc_bvalid,
    acc_wready,
    acc_awready
  };
  assign ready_outputs = {hm_wr_req_ready, hm_rd_req_ready, acc_arready, acc_wready, acc_awready};
  assign quiet = {
    containment,
    irq_done,
    irq_fatal,
    irq_uncorrectable,
    irq_correctable,
    hbm_arvalid,
    hbm_wvalid,
    hbm_awvalid,
    hm_wr_cpl_valid,
    hm_rd_cpl_valid,
    d2h_data_valid,
    d2h_rsp_valid,
    d2h_req_valid,
    acc_rvalid,
    acc_bvalid
  };

  // Every output bit, for the count of unknown data bits
  localparam int unsigned OUTPUT_BITS = 2456;

  logic [OUTPUT_BITS-1:0] outputs;

  assign outputs = {
    acc_awready,
    acc_wready,
    acc_bvalid,
    acc_bid,
    acc_bresp,
    acc_arready,
    acc_rvalid,
    acc_rid,
    acc_rdata,
    acc_rresp,
    acc_rlast,
    acc_ruser,
    d2h_req_valid,
    d2h_req_op,
    d2h_req_tag,
    d2h_req_addr,
    d2h_rsp_valid,
    d2h_rsp_op,
    d2h_rsp_tag,
    d2h_data_valid,
    d2h_data_kind,
    d2h_data_tag,
    d2h_data_poison,
    d2h_data_data,
    h2d_snp_credit,
    h2d_rsp_credit,
    h2d_data_credit,
    hm_rd_req_ready,
    hm_wr_req_ready,
    hm_rd_cpl_valid,
    hm_rd_cpl_tag,
    hm_rd_cpl_keep,
    hm_rd_cpl_poison,
    hm_rd_cpl_data,
    hm_wr_cpl_valid,
    hm_wr_cpl_tag,
    hm_wr_cpl_error,
    hbm_awvalid,
    hbm_awid,
    hbm_awaddr,
    hbm_awlen,
    hbm_awsize,
    hbm_awburst,
    hbm_wvalid,
    hbm_wdata,
    hbm_wstrb,
    hbm_wlast,
    hbm_wuser,
    hbm_bready,
    hbm_arvalid,
    hbm_arid,
    hbm_araddr,
    hbm_arlen,
    hbm_arsize,
    hbm_arburst,
    hbm_rready,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_correctable,
    irq_uncorrectable,
    irq_fatal,
    irq_done,
    containment
  };

  // CHECKS
  int unsigned errors = 0;
  int unsigned edge_count = 0;  // edges since rst_ni rose
  logic released = 1'b0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", edge_count, text);
  endfunction

  function automatic void check_known(string phase);
    for (int unsigned bit_index = 0; bit_index < CONTROL_BITS; bit_index++) begin
      if ($isunknown(control[bit_index])) begin
        fail($sformatf("%s is %b %s", control_names[bit_index], control[bit_index], phase));
      end
    end
  endfunction

  function automatic void check_low_in_reset();
    for (int unsigned index = 0; index < LOW_IN_RESET; index++) begin
      if (control[index] !== 1'b0)
        fail($sformatf("%s is %b in reset, not low", control_names[index], control[index]));
    end
  endfunction

  function automatic int unsigned unknown_output_bits();
    int unsigned count = 0;
    for (int unsigned bit_index = 0; bit_index < OUTPUT_BITS; bit_index++) begin
      if ($isunknown(outputs[bit_index])) count++;
    end
    return count;
  endfunction

  // INPUTS
  // Every input is driven low: no request, no credit, no snoop, no transfer
  task automatic drive_idle();
    {acc_awvalid, acc_awid, acc_awaddr, acc_awlen, acc_awsize, acc_awburst} = '0;
    {acc_awlock, acc_awcache, acc_awprot, acc_awqos} = '0;
    {acc_wvalid, acc_wdata, acc_wstrb, acc_wlast, acc_wuser, acc_bready} = '0;
    {acc_arvalid, acc_arid, acc_araddr, acc_arlen, acc_arsize, acc_arburst} = '0;
    {acc_arlock, acc_arcache, acc_arprot, acc_arqos, acc_rready} = '0;
    {d2h_req_credit, d2h_rsp_credit, d2h_data_credit} = '0;
    {h2d_snp_valid, h2d_snp_op, h2d_snp_tag, h2d_snp_addr} = '0;
    {h2d_rsp_valid, h2d_rsp_op, h2d_rsp_tag} = '0;
    {h2d_data_valid, h2d_data_tag, h2d_data_poison, h2d_data_data} = '0;
    {hm_rd_req_valid, hm_rd_req_tag, hm_rd_req_addr, hm_rd_cpl_ready} = '0;
    {hm_wr_req_valid, hm_wr_req_tag, hm_wr_req_addr, hm_wr_req_poison} = '0;
    {hm_wr_req_mask, hm_wr_req_data, hm_wr_cpl_ready} = '0;
    {hbm_awready, hbm_wready, hbm_bvalid, hbm_bid, hbm_bresp} = '0;
    {hbm_arready, hbm_rvalid, hbm_rid, hbm_rdata, hbm_rresp, hbm_rlast, hbm_ruser} = '0;
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = '0;
  endtask

  // Outputs are read SKEW before an edge and inputs change SKEW after it
  task automatic to_sample();
    #(PERIOD - 2 * SKEW);
  endtask

  task automatic to_drive();
    @(posedge clk);
    #(SKEW);
    if (released) edge_count++;
  endtask

  // WATCH AFTER THE RELEASE
  int unsigned snoop_credits = 0;
  int unsigned response_credits = 0;
  int unsigned data_credits = 0;
  int first_ready = -1;  // edge of the first ready or credit, -1 for none
  string first_ready_name = "";
  int last_init_clear = -1;  // last edge at which STATUS read INIT_DONE clear
  int init_done_edge = -1;  // first edge at which STATUS read INIT_DONE set
  int credits_done_edge = -1;

  function automatic void watch_cycle();
    check_known("after reset");
    if (h2d_snp_credit === 1'b1) snoop_credits++;
    if (h2d_rsp_credit === 1'b1) response_credits++;
    if (h2d_data_credit === 1'b1) data_credits++;
    if (first_ready < 0 && ({ready_outputs, h2d_data_credit, h2d_rsp_credit, h2d_snp_credit} !== '0)) begin
      first_ready = int'(edge_count) + 1;
      first_ready_name = (h2d_snp_credit === 1'b1) ? "host_h2d_snp_credit_o" :
          (h2d_rsp_credit === 1'b1) ? "host_h2d_rsp_credit_o" :
          (h2d_data_credit === 1'b1) ? "host_h2d_data_credit_o" : "a ready output";
    end
    if (credits_done_edge < 0 && snoop_credits == SNOOP_CREDITS && response_credits == RESPONSE_CREDITS &&
        data_credits == DATA_CREDITS) begin
      credits_done_edge = int'(edge_count) + 1;
    end
    for (int unsigned bit_index = 0; bit_index < $bits(quiet); bit_index++) begin
      if (quiet[bit_index] !== 1'b0) begin
        fail($sformatf("%s is %b with the block idle", quiet_names[bit_index], quiet[bit_index]));
      end
    end
  endfunction

  // One APB transfer from its setup phase, with the pins watched in every
  // cycle; returns the edges from setup to completion, both counted
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr,
                          output int unsigned edges);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = addr;
    to_sample();
    watch_cycle();
    to_drive();
    edges = 1;
    apb_penable = 1'b1;
    forever begin
      logic ready;
      to_sample();
      watch_cycle();
      ready  = apb_pready;
      data   = apb_prdata;
      slverr = apb_pslverr;
      to_drive();
      edges++;
      if (ready === 1'b1) break;
      if (edges > INIT_LIMIT) begin
        fail($sformatf("APB read of 0x%03x got no PREADY in %0d edges", addr, edges));
        break;
      end
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic idle_cycle();
    to_sample();
    watch_cycle();
    to_drive();
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] data;
    logic slverr;
    int unsigned edges;
    int unsigned unknown_bits;
    int unsigned start_unknown;

    // Before the first edge, rst_ni is unknown as at power-up and every register is unknown
    drive_idle();
    rst_ni = 1'bx;
    #(SKEW);
    start_unknown = $countbits(control, 1'bx, 1'bz);
    $display("RESET START %0d of %0d control bits unknown", start_unknown, CONTROL_BITS);

    // RESET HELD
    rst_ni = 1'b0;
    @(posedge clk);
    #(SKEW);
    for (int unsigned n = 0; n < RESET_EDGES; n++) begin
      to_sample();
      check_known("in reset");
      check_low_in_reset();
      to_drive();
    end
    unknown_bits = unknown_output_bits();
    $display("RESET HELD %0d edges, %0d of %0d output bits unknown", RESET_EDGES, unknown_bits,
             OUTPUT_BITS);

    // RELEASE, AND A STATUS READ FROM THE FIRST CYCLE
    rst_ni   = 1'b1;
    released = 1'b1;
    apb_read(STATUS_ADDR, data, slverr, edges);
    if (edges > HELD_EDGES || slverr !== 1'b0) begin
      fail($sformatf(
           "STATUS read begun as reset ended took %0d edges with PSLVERR %b, limit %0d",
           edges,
           slverr,
           HELD_EDGES
           ));
    end

    // INITIALIZATION
    forever begin
      if ($isunknown(data) || slverr !== 1'b0) begin
        fail($sformatf("STATUS read 0x%08x with PSLVERR %b", data, slverr));
        break;
      end
      if (data[0]) begin
        init_done_edge = int'(edge_count);
        break;
      end
      last_init_clear = int'(edge_count);
      if (edge_count > INIT_LIMIT) break;
      apb_read(STATUS_ADDR, data, slverr, edges);
    end
    if (init_done_edge < 0 || init_done_edge > int'(INIT_LIMIT)) begin
      fail($sformatf("STATUS.INIT_DONE still clear %0d edges after rst_ni rose", INIT_LIMIT));
    end
    if (first_ready >= 0 && first_ready <= last_init_clear) begin
      fail($sformatf(
           "%s high at edge %0d while STATUS.INIT_DONE read clear at edge %0d",
           first_ready_name,
           first_ready,
           last_init_clear
           ));
    end

    // REGISTER RESET VALUES
    foreach (register_map[index]) begin
      logic expect_error;
      expect_error = register_map[index].addr == UNLISTED_ADDR;
      apb_read(register_map[index].addr, data, slverr, edges);
      if (data !== register_map[index].value || slverr !== expect_error || edges != 2) begin
        fail($sformatf(
             "%s (0x%03x) read 0x%08x with PSLVERR %b in %0d edges, expected 0x%08x with PSLVERR %b in 2",
             register_map[index].name,
             register_map[index].addr,
             data,
             slverr,
             edges,
             register_map[index].value,
             expect_error
             ));
      end
    end

    // CREDITS AND QUIET PORTS TO THE END OF THE WATCH
    while (edge_count < RUN_EDGES) idle_cycle();
    if (snoop_credits != SNOOP_CREDITS || response_credits != RESPONSE_CREDITS ||
        data_credits != DATA_CREDITS) begin
      fail($sformatf(
           "H2D credits returned snoop %0d, response %0d, data %0d, expected %0d, %0d, %0d",
           snoop_credits,
           response_credits,
           data_credits,
           SNOOP_CREDITS,
           RESPONSE_CREDITS,
           DATA_CREDITS
           ));
    end
    unknown_bits = unknown_output_bits();

    $display(
        "RESET RESULT %s: %0d cycles in all, %0d control bits checked known, %0d of them checked low in reset",
        errors != 0 ? "FAIL" : "PASS", 1 + RESET_EDGES + edge_count, CONTROL_BITS, LOW_IN_RESET);
    $display("RESET FIGURES init_done_edge %0d first_ready_edge %0d credits_done_edge %0d",
             init_done_edge, first_ready, credits_done_edge);
    $display("RESET CREDITS snoop %0d response %0d data %0d", snoop_credits, response_credits,
             data_credits);
    $display("RESET UNKNOWN %0d of %0d output bits after %0d edges", unknown_bits, OUTPUT_BITS,
             edge_count);
    $display("RESET ERRORS %0d", errors);
    $finish;
  end

endmodule
