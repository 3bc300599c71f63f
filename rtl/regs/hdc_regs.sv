// APB4 register block.

`include "hdc_assert.svh"

module hdc_regs
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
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

    output csr_cfg_t csr_o,

    // Maintenance
    output logic       maint_start_o,
    output maint_cmd_t maint_cmd_o,
    input  logic       maint_busy_i,
    input  logic       maint_done_i,

    // Flip command queue
    output logic         flip_push_o,
    output flip_cmd_t    flip_cmd_o,
    input  flip_status_t flip_status_i,
    input  logic         flip_done_i,

    // Error log window
    output logic                  elog_sel_o,
    output logic                  elog_write_o,
    output logic [           4:0] elog_word_o,
    output logic [APB_DATA_W-1:0] elog_wdata_o,
    output logic [           3:0] elog_strb_o,
    input  logic [APB_DATA_W-1:0] elog_rdata_i,
    input  logic                  elog_error_i,
    output logic                  irq_done_o,

    // Initialization and fatal reports
    input  logic [BANKS-1:0] bank_init_done_i,
    input  logic [BANKS-1:0] bank_fatal_i,
    input  logic             bias_fatal_i,
    output logic             init_done_o,
    output logic             contain_o,
    output logic             irq_fatal_o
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
  localparam word_addr_t ADDR_MAINT_CMD = word_addr_t'(12'h100 >> 2);
  localparam word_addr_t ADDR_MAINT_STATUS = word_addr_t'(12'h104 >> 2);
  localparam word_addr_t ADDR_MAINT_BASE_LO = word_addr_t'(12'h108 >> 2);
  localparam word_addr_t ADDR_MAINT_BASE_HI = word_addr_t'(12'h10C >> 2);
  localparam word_addr_t ADDR_MAINT_SIZE_LO = word_addr_t'(12'h110 >> 2);
  localparam word_addr_t ADDR_MAINT_SIZE_HI = word_addr_t'(12'h114 >> 2);
  localparam word_addr_t ADDR_DONE_IRQ_ENABLE = word_addr_t'(12'h120 >> 2);
  localparam word_addr_t ADDR_FLIP_ADDR_LO = word_addr_t'(12'h140 >> 2);
  localparam word_addr_t ADDR_FLIP_ADDR_HI = word_addr_t'(12'h144 >> 2);
  localparam word_addr_t ADDR_FLIP_CMD = word_addr_t'(12'h148 >> 2);
  localparam word_addr_t ADDR_FLIP_STATUS = word_addr_t'(12'h14C >> 2);

  // Error log window, 0x180 to 0x1FC, answered by the error log
  localparam int unsigned ELOG_WORD_W = 5;
  localparam logic [WORD_ADDR_W-ELOG_WORD_W-1:0] ELOG_WINDOW = 5'(12'h180 >> 7);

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
  localparam word_t MAINT_CMD_MASK = 32'h0000_0003;
  localparam word_t DONE_IRQ_ENABLE_MASK = 32'h0000_0003;

  // Status bits
  localparam int unsigned MAINT_STATUS_DONE = 1;
  localparam int unsigned FLIP_STATUS_DONE = 8;
  localparam int unsigned DONE_IRQ_MAINT = 0;
  localparam int unsigned DONE_IRQ_FLIP = 1;

  // STATE
  word_t control_q;
  word_t devmem_base_lo_q;
  word_t devmem_base_hi_q;
  word_t devmem_size_lo_q;
  word_t devmem_size_hi_q;
  word_t bias_table_base_lo_q;
  word_t bias_table_base_hi_q;
  word_t scrub_interval_q;
  word_t maint_cmd_q;
  word_t maint_base_lo_q;
  word_t maint_base_hi_q;
  word_t maint_size_lo_q;
  word_t maint_size_hi_q;
  word_t done_irq_enable_q;
  word_t flip_addr_lo_q;
  word_t flip_addr_hi_q;
  logic maint_done_q;
  logic flip_done_q;
  logic maint_start_q;
  logic flip_push_q;
  logic flip_to_q;
  logic fatal_q;
  page_limit_t devmem_limit_q;
  line_limit_t maint_limit_q;
  word_addr_t word_addr_q;

  // BANK AND BIAS REPORTS
  // The top holds no gates outside its units, so the banks' flags are combined here.
  logic init_done;
  logic fatal;  // any unit; status is sticky

  assign init_done   = &bank_init_done_i;
  assign fatal       = (|bank_fatal_i) || bias_fatal_i;
  assign init_done_o = init_done;

  // ACCESS DECODE
  logic transfer;
  logic access;
  logic write;
  word_addr_t word_addr;
  word_t byte_mask;
  logic mapped;
  logic read_only;
  logic refused;  // a mapped register turns the transfer away
  logic elog_window;
  logic maint_busy;
  word_t read_data;

  // A transfer waits with PREADY low until the block's synchronized reset is released. The
  // registers are cleared until then, so a write taken earlier would be lost.
  assign transfer = apb_psel_i && apb_penable_i;
  assign access = transfer && rst_ni;
  assign write  = access && apb_pwrite_i;

  // The address is taken in the setup phase, so the decode runs from a register in the access
  // phase. The bus holds the address over both phases, and a transfer always has a setup phase.
  // The register has no reset, because the bus may start a transfer while the block's own reset
  // is still held.
  always_ff @(posedge clk_i) begin
    if (apb_psel_i && !apb_penable_i) begin
      word_addr_q <= apb_paddr_i[APB_ADDR_W-1:2];
    end
  end

  assign word_addr   = word_addr_q;
  assign elog_window = word_addr[WORD_ADDR_W-1:ELOG_WORD_W] == ELOG_WINDOW;

  // A start waiting in its register counts as busy
  assign maint_busy  = maint_busy_i || maint_start_q;

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : gen_lane
    assign byte_mask[lane*8+:8] = {8{apb_pstrb_i[lane]}};
  end

  function automatic word_t merge(word_t old, word_t mask);
    return (old & ~(byte_mask & mask)) | (apb_pwdata_i & byte_mask & mask);
  endfunction

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    refused = 1'b0;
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
        read_data = {29'd0, fatal_q, fatal_q, init_done};
      end
      ADDR_DEVMEM_BASE_LO: read_data = devmem_base_lo_q;
      ADDR_DEVMEM_BASE_HI: read_data = devmem_base_hi_q;
      ADDR_DEVMEM_SIZE_LO: read_data = devmem_size_lo_q;
      ADDR_DEVMEM_SIZE_HI: read_data = devmem_size_hi_q;
      ADDR_BIAS_TABLE_BASE_LO: read_data = bias_table_base_lo_q;
      ADDR_BIAS_TABLE_BASE_HI: read_data = bias_table_base_hi_q;
      ADDR_SCRUB_INTERVAL: read_data = scrub_interval_q;
      ADDR_MAINT_CMD: begin
        refused   = apb_pwrite_i && maint_busy;
        read_data = maint_cmd_q;
      end
      ADDR_MAINT_STATUS: begin
        read_data[0] = maint_busy;
        read_data[MAINT_STATUS_DONE] = maint_done_q;
      end
      ADDR_MAINT_BASE_LO: read_data = maint_base_lo_q;
      ADDR_MAINT_BASE_HI: read_data = maint_base_hi_q;
      ADDR_MAINT_SIZE_LO: read_data = maint_size_lo_q;
      ADDR_MAINT_SIZE_HI: read_data = maint_size_hi_q;
      ADDR_DONE_IRQ_ENABLE: read_data = done_irq_enable_q;
      ADDR_FLIP_ADDR_LO: read_data = flip_addr_lo_q;
      ADDR_FLIP_ADDR_HI: read_data = flip_addr_hi_q;
      ADDR_FLIP_CMD: refused = apb_pwrite_i && flip_status_i.full;
      ADDR_FLIP_STATUS: begin
        read_data[3:0] = flip_status_i.level;
        read_data[4] = flip_status_i.full;
        read_data[5] = flip_status_i.busy;
        read_data[FLIP_STATUS_DONE] = flip_done_q;
        read_data[31:16] = flip_status_i.done_count;
      end
      default: begin
        mapped = elog_window;
        refused = elog_window && elog_error_i;
        read_data = elog_window ? elog_rdata_i : '0;
      end
    endcase
  end

  // APB RESPONSE
  assign apb_pready_o  = access;
  assign apb_pslverr_o = access && (!mapped || refused || (apb_pwrite_i && read_only));
  // PRDATA counts only while PREADY is high, so it leaves the reset out of its gate.
  assign apb_prdata_o  = (transfer && !apb_pwrite_i && mapped && !refused) ? read_data : '0;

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
      maint_base_lo_q <= '0;
      maint_base_hi_q <= '0;
      maint_size_lo_q <= '0;
      maint_size_hi_q <= '0;
      done_irq_enable_q <= '0;
      flip_addr_lo_q <= '0;
      flip_addr_hi_q <= '0;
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
        ADDR_MAINT_BASE_LO: maint_base_lo_q <= merge(maint_base_lo_q, LINE_LO_MASK);
        ADDR_MAINT_BASE_HI: maint_base_hi_q <= merge(maint_base_hi_q, HI_MASK);
        ADDR_MAINT_SIZE_LO: maint_size_lo_q <= merge(maint_size_lo_q, LINE_LO_MASK);
        ADDR_MAINT_SIZE_HI: maint_size_hi_q <= merge(maint_size_hi_q, HI_MASK);
        ADDR_DONE_IRQ_ENABLE: done_irq_enable_q <= merge(done_irq_enable_q, DONE_IRQ_ENABLE_MASK);
        ADDR_FLIP_ADDR_LO: flip_addr_lo_q <= merge(flip_addr_lo_q, PAGE_LO_MASK);
        ADDR_FLIP_ADDR_HI: flip_addr_hi_q <= merge(flip_addr_hi_q, HI_MASK);
        default: ;
      endcase
    end
  end

  // FATAL STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else if (fatal) begin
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

  // Both limits are registered sums through a parallel-prefix carry tree, since a plain sum of
  // this width comes out of synthesis as one ripple chain. The sum is one bit wider than a line
  // address, so that a limit at the top of the address space is kept.
  localparam int unsigned SUM_W = LINE_ADDR_W + 1;

  function automatic logic [SUM_W-1:0] lookahead_sum(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b);
    logic [SUM_W-1:0] generate_bits;
    logic [SUM_W-1:0] propagate_bits;
    logic [SUM_W-1:0] next_generate;
    logic [SUM_W-1:0] next_propagate;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < int'(SUM_W); span = span * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int bit_index = span; bit_index < int'(SUM_W); bit_index++) begin
        next_generate[bit_index] = generate_bits[bit_index] ||
            (propagate_bits[bit_index] && generate_bits[bit_index-span]);
        next_propagate[bit_index] = propagate_bits[bit_index] && propagate_bits[bit_index-span];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    // generate_bits[i] is now the carry out of bit i
    return (a ^ b) ^ {generate_bits[SUM_W-2:0], 1'b0};
  endfunction

  // A window may end exactly at the top of the address space. A sum past the top keeps only
  // its low bits, which lie below the base, so the window matches nothing.
  logic [SUM_W-1:0] devmem_sum;
  page_limit_t devmem_limit;

  assign devmem_sum = lookahead_sum(SUM_W'(devmem_base), SUM_W'(devmem_size));
  assign devmem_limit = {
    devmem_sum[PAGE_ADDR_W] && devmem_sum[PAGE_ADDR_W-1:0] == '0, devmem_sum[PAGE_ADDR_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      devmem_limit_q <= '0;
    end else begin
      devmem_limit_q <= devmem_limit;
    end
  end

  // MAINTENANCE COMMAND
  // A write with no strobe bit set changes nothing and starts nothing.
  logic maint_write;
  logic flip_write;

  assign maint_write = write && word_addr == ADDR_MAINT_CMD && !maint_busy && (|apb_pstrb_i);
  assign flip_write  = write && word_addr == ADDR_FLIP_CMD && !flip_status_i.full && (|apb_pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q   <= '0;
      maint_start_q <= 1'b0;
    end else begin
      maint_start_q <= maint_write;
      if (maint_write) maint_cmd_q <= merge(maint_cmd_q, MAINT_CMD_MASK);
    end
  end

  line_addr_t maint_base;
  line_addr_t maint_size;

  assign maint_base = {maint_base_hi_q[15:0], maint_base_lo_q[31:LINE_OFFSET_W]};
  assign maint_size = {maint_size_hi_q[15:0], maint_size_lo_q[31:LINE_OFFSET_W]};

  assign maint_start_o = maint_start_q;
  assign maint_cmd_o.inval = maint_cmd_q[0];
  assign maint_cmd_o.whole = maint_cmd_q[1];
  assign maint_cmd_o.base = maint_base;
  assign maint_cmd_o.limit = maint_limit_q;

  // The range registers are written at least one transfer ahead of the command, so the
  // registered limit is current when the start leaves. The top is kept as for the window.
  logic [SUM_W-1:0] maint_sum;
  line_limit_t maint_limit;

  assign maint_sum = lookahead_sum(SUM_W'(maint_base), SUM_W'(maint_size));
  assign maint_limit = {
    maint_sum[LINE_ADDR_W] && maint_sum[LINE_ADDR_W-1:0] == '0, maint_sum[LINE_ADDR_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_limit_q <= '0;
    end else begin
      maint_limit_q <= maint_limit;
    end
  end

  // FLIP COMMAND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_push_q <= 1'b0;
      flip_to_q   <= 1'b0;
    end else begin
      flip_push_q <= flip_write;
      if (flip_write) flip_to_q <= apb_pwdata_i[0] && apb_pstrb_i[0];
    end
  end

  assign flip_push_o = flip_push_q;
  assign flip_cmd_o.page = {flip_addr_hi_q[15:0], flip_addr_lo_q[31:PAGE_OFFSET_W]};
  assign flip_cmd_o.to = bias_e'(flip_to_q);

  // DONE BITS, a finish wins over a clear in the same cycle
  logic maint_done_clear;
  logic flip_done_clear;

  assign maint_done_clear = write && word_addr == ADDR_MAINT_STATUS &&
      apb_pstrb_i[0] && apb_pwdata_i[MAINT_STATUS_DONE];
  assign flip_done_clear = write && word_addr == ADDR_FLIP_STATUS &&
      apb_pstrb_i[1] && apb_pwdata_i[FLIP_STATUS_DONE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= 1'b0;
      flip_done_q  <= 1'b0;
    end else begin
      maint_done_q <= maint_done_i || (maint_done_q && !maint_done_clear);
      flip_done_q  <= flip_done_i || (flip_done_q && !flip_done_clear);
    end
  end

  assign irq_done_o = (maint_done_q && done_irq_enable_q[DONE_IRQ_MAINT]) ||
      (flip_done_q && done_irq_enable_q[DONE_IRQ_FLIP]);

  // ERROR LOG WINDOW
  assign elog_sel_o = access && elog_window;
  assign elog_write_o = apb_pwrite_i;
  assign elog_word_o = word_addr_q[ELOG_WORD_W-1:0];
  assign elog_wdata_o = apb_pwdata_i;
  assign elog_strb_o = apb_pstrb_i;

  // OUTPUTS
  assign csr_o.devmem_base = devmem_base;
  assign csr_o.devmem_limit = devmem_limit_q;
  assign csr_o.bias_table_base = {
    bias_table_base_hi_q[15:0], bias_table_base_lo_q[31:LINE_OFFSET_W]
  };
  assign csr_o.scrub_interval = control_q[0] ? scrub_interval_q : '0;
  assign csr_o.scrub_en = control_q[0];
  // Containment leaves in the cycle a unit reports, a cycle ahead of STATUS, to meet its
  // bound from the access that found the error. Every fatal input comes from a sticky flop.
  assign contain_o = fatal_q || fatal;
  assign irq_fatal_o = contain_o;

  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, apb_paddr_i[1:0], devmem_sum[SUM_W-1:PAGE_ADDR_W+1], control_q[31:1], devmem_base_lo_q[11:0],
                           devmem_size_lo_q[11:0], devmem_base_hi_q[31:16], devmem_size_hi_q[31:16],
                           bias_table_base_lo_q[5:0], bias_table_base_hi_q[31:16],
                           maint_cmd_q[31:2], maint_base_lo_q[5:0], maint_base_hi_q[31:16],
                           maint_size_lo_q[5:0], maint_size_hi_q[31:16], done_irq_enable_q[31:2],
                           flip_addr_lo_q[11:0], flip_addr_hi_q[31:16]};

  // CHECKS
`ifndef SYNTHESIS
  // Sums with the plain adder, a sum past the top wrapped
  localparam page_limit_t PAGE_TOP = {1'b1, PAGE_ADDR_W'(0)};
  localparam line_limit_t LINE_TOP = {1'b1, LINE_ADDR_W'(0)};
  page_limit_t devmem_expected;
  line_limit_t maint_expected;

  always_comb begin
    devmem_expected = {1'b0, devmem_base} + {1'b0, devmem_size};
    if (devmem_expected > PAGE_TOP) devmem_expected[PAGE_ADDR_W] = 1'b0;
    maint_expected = {1'b0, maint_base} + {1'b0, maint_size};
    if (maint_expected > LINE_TOP) maint_expected[LINE_ADDR_W] = 1'b0;
  end
`endif

  `HDC_ASSERT_KNOWN(select_known_a, apb_psel_i)
  `HDC_ASSERT(enable_selected_a, apb_penable_i |-> apb_psel_i)
  `HDC_ASSERT(setup_then_access_a, (apb_psel_i && !apb_penable_i) |=> (apb_psel_i && apb_penable_i))
  `HDC_ASSERT(access_stable_a, (apb_psel_i && !apb_penable_i) |=> $stable
                               ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i}))
  `HDC_ASSERT(error_in_access_a, apb_pslverr_o |-> apb_pready_o)
  `HDC_ASSERT(no_ready_in_reset_a, !rst_ni |-> !apb_pready_o && !elog_sel_o, clk_i, 1'b1)
  `HDC_ASSERT_KNOWN(reports_known_a, {bank_init_done_i, bank_fatal_i, bias_fatal_i})
  `HDC_ASSERT(fatal_sticky_a, $past(fatal_q) |-> fatal_q)
  `HDC_ASSERT(contain_follows_fatal_a, contain_o == (fatal_q || fatal) && irq_fatal_o == contain_o)
  `HDC_ASSERT(start_when_idle_a, maint_start_o |-> !maint_busy_i)
  `HDC_ASSERT(push_when_room_a, flip_push_o |-> !flip_status_i.full)
  `HDC_ASSERT(elog_answer_known_a, elog_sel_o |-> !$isunknown({elog_rdata_i, elog_error_i}))
  `HDC_ASSERT(done_follows_finish_a, maint_done_i |=> maint_done_q)
  `HDC_ASSERT(devmem_limit_sum_a, devmem_limit_q == $past(devmem_expected))
  `HDC_ASSERT(address_from_setup_a, access |-> (word_addr_q == apb_paddr_i[APB_ADDR_W-1:2]))
  `HDC_ASSERT(maint_limit_current_a,
              maint_start_o |-> (maint_cmd_o.limit == maint_expected))
  `HDC_ASSERT_INIT(
      build_fields_a,
      CFG.ways < 256 && CFG.banks < 16 && CFG.ports < 16 && CFG.sets < 65536 && CFG.host_trackers < 65536 && CFG.bias_entries < 65536)

endmodule
