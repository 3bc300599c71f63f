// APB4 register block.

`include "hdc_assert.svh"

module hdc_regs
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE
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

    output csr_cfg_t csr_o,
    input  logic     init_done_i,
    input  logic     fatal_i,      // any unit; status is sticky
    output logic     contain_o,
    output logic     irq_fatal_o
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // REGISTER MAP
  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t ADDR_ID = word_addr_t'(12'h000 >> 2);
  localparam word_addr_t ADDR_VERSION = word_addr_t'(12'h004 >> 2);
  localparam word_addr_t ADDR_BUILD = word_addr_t'(12'h008 >> 2);
  localparam word_addr_t ADDR_TRACKERS = word_addr_t'(12'h00C >> 2);
  localparam word_addr_t ADDR_CONTROL = word_addr_t'(12'h010 >> 2);
  localparam word_addr_t ADDR_STATUS = word_addr_t'(12'h014 >> 2);
  localparam word_addr_t ADDR_DEVMEM_BASE_LO = word_addr_t'(12'h020 >> 2);
  localparam word_addr_t ADDR_DEVMEM_BASE_HI = word_addr_t'(12'h024 >> 2);
  localparam word_addr_t ADDR_DEVMEM_SIZE_LO = word_addr_t'(12'h028 >> 2);
  localparam word_addr_t ADDR_DEVMEM_SIZE_HI = word_addr_t'(12'h02C >> 2);
  localparam word_addr_t ADDR_BIAS_TABLE_BASE_LO = word_addr_t'(12'h030 >> 2);
  localparam word_addr_t ADDR_BIAS_TABLE_BASE_HI = word_addr_t'(12'h034 >> 2);
  localparam word_addr_t ADDR_SCRUB_INTERVAL = word_addr_t'(12'h038 >> 2);

  localparam word_t ID_VALUE = 32'h4844_4348;
  localparam word_t VERSION_VALUE = 32'h0001_0000;
  localparam word_t BUILD_VALUE = {16'(CFG.sets), 4'(CFG.ports), 4'(CFG.banks), 8'(CFG.ways)};
  localparam word_t TRACKERS_VALUE = {16'(CFG.bias_entries), 16'(CFG.host_trackers)};

  // Writable bits of each RW register
  localparam word_t CONTROL_MASK = 32'h0000_0001;
  localparam word_t PAGE_LO_MASK = 32'hFFFF_F000;
  localparam word_t LINE_LO_MASK = 32'hFFFF_FFC0;
  localparam word_t HI_MASK = 32'h0000_FFFF;
  localparam word_t SCRUB_INTERVAL_MASK = 32'hFFFF_FFFF;

  // STATE
  word_t control_q;
  word_t devmem_base_lo_q;
  word_t devmem_base_hi_q;
  word_t devmem_size_lo_q;
  word_t devmem_size_hi_q;
  word_t bias_table_base_lo_q;
  word_t bias_table_base_hi_q;
  word_t scrub_interval_q;
  logic fatal_q;
  page_addr_t devmem_limit_q;

  // ACCESS DECODE
  logic access;
  logic write;
  word_addr_t word_addr;
  word_t byte_mask;
  logic mapped;
  logic read_only;
  word_t read_data;

  assign access = apb_psel_i && apb_penable_i;
  assign write = access && apb_pwrite_i;
  assign word_addr = apb_paddr_i[APB_ADDR_W-1:2];

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : gen_lane
    assign byte_mask[lane*8+:8] = {8{apb_pstrb_i[lane]}};
  end

  function automatic word_t merge(word_t old, word_t mask);
    return (old & ~(byte_mask & mask)) | (apb_pwdata_i & byte_mask & mask);
  endfunction

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    unique case (word_addr)
      ADDR_ID: begin
        read_only = 1'b1;
        read_data = ID_VALUE;
      end
      ADDR_VERSION: begin
        read_only = 1'b1;
        read_data = VERSION_VALUE;
      end
      ADDR_BUILD: begin
        read_only = 1'b1;
        read_data = BUILD_VALUE;
      end
      ADDR_TRACKERS: begin
        read_only = 1'b1;
        read_data = TRACKERS_VALUE;
      end
      ADDR_CONTROL: read_data = control_q;
      ADDR_STATUS: begin
        read_only = 1'b1;
        read_data = {29'd0, fatal_q, fatal_q, init_done_i};
      end
      ADDR_DEVMEM_BASE_LO: read_data = devmem_base_lo_q;
      ADDR_DEVMEM_BASE_HI: read_data = devmem_base_hi_q;
      ADDR_DEVMEM_SIZE_LO: read_data = devmem_size_lo_q;
      ADDR_DEVMEM_SIZE_HI: read_data = devmem_size_hi_q;
      ADDR_BIAS_TABLE_BASE_LO: read_data = bias_table_base_lo_q;
      ADDR_BIAS_TABLE_BASE_HI: read_data = bias_table_base_hi_q;
      ADDR_SCRUB_INTERVAL: read_data = scrub_interval_q;
      default: mapped = 1'b0;
    endcase
  end

  // APB RESPONSE
  assign apb_pready_o  = access;
  assign apb_pslverr_o = access && (!mapped || (apb_pwrite_i && read_only));
  assign apb_prdata_o  = (access && !apb_pwrite_i && mapped) ? read_data : '0;

  // RW REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= '0;
      devmem_base_lo_q <= '0;
      devmem_base_hi_q <= '0;
      devmem_size_lo_q <= '0;
      devmem_size_hi_q <= '0;
      bias_table_base_lo_q <= '0;
      bias_table_base_hi_q <= '0;
      scrub_interval_q <= '0;
    end else if (write) begin
      unique case (word_addr)
        ADDR_CONTROL: control_q <= merge(control_q, CONTROL_MASK);
        ADDR_DEVMEM_BASE_LO: devmem_base_lo_q <= merge(devmem_base_lo_q, PAGE_LO_MASK);
        ADDR_DEVMEM_BASE_HI: devmem_base_hi_q <= merge(devmem_base_hi_q, HI_MASK);
        ADDR_DEVMEM_SIZE_LO: devmem_size_lo_q <= merge(devmem_size_lo_q, PAGE_LO_MASK);
        ADDR_DEVMEM_SIZE_HI: devmem_size_hi_q <= merge(devmem_size_hi_q, HI_MASK);
        ADDR_BIAS_TABLE_BASE_LO: bias_table_base_lo_q <= merge(bias_table_base_lo_q, LINE_LO_MASK);
        ADDR_BIAS_TABLE_BASE_HI: bias_table_base_hi_q <= merge(bias_table_base_hi_q, HI_MASK);
        ADDR_SCRUB_INTERVAL: scrub_interval_q <= merge(scrub_interval_q, SCRUB_INTERVAL_MASK);
        default: ;
      endcase
    end
  end

  // FATAL STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else if (fatal_i) begin
      fatal_q <= 1'b1;
    end
  end

  // DEVICE MEMORY WINDOW
  // The limit is registered from the stored base and size, so it follows one
  // clock after them and the adder stays off the paths that read the window.
  page_addr_t devmem_base;
  page_addr_t devmem_size;

  assign devmem_base = {devmem_base_hi_q[15:0], devmem_base_lo_q[31:PAGE_OFFSET_W]};
  assign devmem_size = {devmem_size_hi_q[15:0], devmem_size_lo_q[31:PAGE_OFFSET_W]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      devmem_limit_q <= '0;
    end else begin
      devmem_limit_q <= devmem_base + devmem_size;
    end
  end

  // OUTPUTS
  // The configuration has no enable for the scrubber, so the interval is
  // shown as zero, which stops the patrol, while SCRUB_EN is clear.
  assign csr_o.devmem_base = devmem_base;
  assign csr_o.devmem_limit = devmem_limit_q;
  assign csr_o.bias_table_base = {
    bias_table_base_hi_q[15:0], bias_table_base_lo_q[31:LINE_OFFSET_W]
  };
  assign csr_o.scrub_interval = control_q[0] ? scrub_interval_q : '0;
  assign contain_o = fatal_q;
  assign irq_fatal_o = fatal_q;

  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, apb_paddr_i[1:0], control_q[31:1], devmem_base_lo_q[11:0],
                           devmem_size_lo_q[11:0], devmem_base_hi_q[31:16], devmem_size_hi_q[31:16],
                           bias_table_base_lo_q[5:0], bias_table_base_hi_q[31:16]};

  // CHECKS
  `HDC_ASSERT_KNOWN(select_known_a, apb_psel_i)
  `HDC_ASSERT(enable_selected_a, apb_penable_i |-> apb_psel_i)
  `HDC_ASSERT(setup_then_access_a, (apb_psel_i && !apb_penable_i) |=> (apb_psel_i && apb_penable_i))
  `HDC_ASSERT(access_stable_a, (apb_psel_i && !apb_penable_i) |=> $stable
                               ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i}))
  `HDC_ASSERT(error_in_access_a, apb_pslverr_o |-> apb_pready_o)
  `HDC_ASSERT(fatal_sticky_a, $past(fatal_q) |-> fatal_q)
  `HDC_ASSERT(contain_follows_fatal_a, contain_o == fatal_q && irq_fatal_o == fatal_q)
  `HDC_ASSERT_INIT(
      build_fields_a,
      CFG.ways < 256 && CFG.banks < 16 && CFG.ports < 16 && CFG.sets < 65536 && CFG.host_trackers < 65536 && CFG.bias_entries < 65536)

endmodule
