// Types passed between the units of the device cache.

package hdc_pkg;

  // WIDTHS
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_ADDR_W = ADDR_W - PAGE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned GRANULES = 8;
  localparam int unsigned GRANULE_BITS = 64;
  localparam int unsigned GRANULE_CHECK_BITS = 8;
  localparam int unsigned LINE_CHECK_BITS = GRANULES * GRANULE_CHECK_BITS;

  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned ROB_SLOT_W = 6;
  localparam int unsigned WLB_SLOT_W = 5;

  localparam int unsigned MAX_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned MAX_TAG_BITS = 34;
  localparam int unsigned TRK_IDX_W = 5;  // tracker within its bank
  localparam int unsigned TRK_ID_W = BANK_W + TRK_IDX_W;
  localparam int unsigned LB_IDX_W = 3;
  localparam int unsigned VB_IDX_W = 5;  // dirty victims low, clean notices high
  localparam int unsigned POOL_IDX_W = 5;

  localparam int unsigned REQ_TAG_W = 9;
  localparam int unsigned SNP_TAG_W = 8;
  localparam int unsigned HM_TAG_W = 8;
  localparam int unsigned HBM_ID_W = 10;
  localparam int unsigned HBM_CLIENT_W = 2;
  localparam int unsigned HBM_LOCAL_ID_W = HBM_ID_W - HBM_CLIENT_W;
  localparam int unsigned SNP_SLOT_W = 5;  // snoop engine table entry
  localparam int unsigned HM_TRK_W = 6;  // host-memory tracker
  localparam int unsigned SET_IDX_W = 7;  // set within a bank
  localparam int unsigned WAY_IDX_W = 4;
  localparam int unsigned RD_SLOTS = 64;  // per port, 1 << ROB_SLOT_W
  localparam int unsigned WR_SLOTS = 32;  // per port, 1 << WLB_SLOT_W
  localparam int unsigned MAX_HM_TRACKERS = 64;
  localparam int unsigned ERR_COUNT_W = 16;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PAGE_ADDR_W-1:0] page_addr_t;
  typedef logic [LINE_ADDR_W:0] line_limit_t;  // exclusive, up to the top of the address space
  typedef logic [PAGE_ADDR_W:0] page_limit_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_CHECK_BITS-1:0] line_check_t;
  typedef logic [PORT_W-1:0] port_id_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [ROB_SLOT_W-1:0] rob_slot_t;
  typedef logic [WLB_SLOT_W-1:0] wlb_slot_t;
  typedef logic [BANK_W-1:0] bank_id_t;
  typedef logic [TRK_IDX_W-1:0] trk_idx_t;
  typedef logic [TRK_ID_W-1:0] trk_id_t;
  typedef logic [LB_IDX_W-1:0] lb_idx_t;
  typedef logic [VB_IDX_W-1:0] vb_idx_t;
  typedef logic [POOL_IDX_W-1:0] pool_idx_t;
  typedef logic [REQ_TAG_W-1:0] req_tag_t;
  typedef logic [SNP_TAG_W-1:0] snp_tag_t;
  typedef logic [HM_TAG_W-1:0] hm_tag_t;
  typedef logic [HBM_ID_W-1:0] hbm_id_t;
  typedef logic [HBM_LOCAL_ID_W-1:0] hbm_local_id_t;
  typedef logic [SNP_SLOT_W-1:0] snp_slot_t;
  typedef logic [HM_TRK_W-1:0] hm_trk_t;
  typedef logic [SET_IDX_W-1:0] set_idx_t;
  typedef logic [WAY_IDX_W-1:0] way_idx_t;

  // LINE STATE
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef enum logic {
    BIAS_HOST   = 1'b0,
    BIAS_DEVICE = 1'b1
  } bias_e;

  // Tag word as stored in the tag array, before its check bits
  typedef struct packed {
    logic [MAX_TAG_BITS-1:0] tag;  // upper bits zero where the build has fewer
    mesi_e state;
    logic poison;
    bias_e bias;  // meaningful for device memory only
  } tag_word_t;

  // PORT TO BANK
  typedef enum logic {
    LOP_READ  = 1'b0,
    LOP_WRITE = 1'b1
  } lop_e;

  typedef struct packed {
    port_id_t port;
    axi_id_t id;
    rob_slot_t rob;  // reads
    wlb_slot_t wslot;  // writes
    lop_e op;
    logic alloc;  // read allocate hint from ARCACHE
    logic partial;  // write does not cover all 64 bytes
    line_addr_t addr;
  } line_req_t;

  typedef enum logic {
    PRSP_READ  = 1'b0,
    PRSP_WRITE = 1'b1
  } prsp_e;

  // Read data or write completion from a bank to a port
  typedef struct packed {
    port_id_t port;
    prsp_e kind;
    rob_slot_t slot;  // reorder slot, or write slot in the low bits
    logic poison;
    line_data_t data;
  } port_rsp_t;

  // Write data request from a bank to a port's write line buffer
  typedef struct packed {
    port_id_t  port;
    wlb_slot_t wslot;
    bank_id_t  bank;
    lb_idx_t   lb;
  } wr_pull_t;

  typedef struct packed {
    bank_id_t bank;
    lb_idx_t lb;
    logic poison;
    line_mask_t mask;
    line_data_t data;
  } wr_data_t;

  // HOST COHERENCE PORT MESSAGES
  typedef enum logic [2:0] {
    D2H_RD_SHARED      = 3'd0,
    D2H_RD_OWN         = 3'd1,
    D2H_RD_CURR        = 3'd2,
    D2H_RD_OWN_NO_DATA = 3'd3,
    D2H_CLEAN_EVICT    = 3'd4,
    D2H_DIRTY_EVICT    = 3'd5
  } d2h_req_op_e;

  typedef enum logic [2:0] {
    H2D_GO_I            = 3'd0,
    H2D_GO_S            = 3'd1,
    H2D_GO_E            = 3'd2,
    H2D_GO_M            = 3'd3,
    H2D_WRITE_PULL      = 3'd4,
    H2D_WRITE_PULL_DROP = 3'd5
  } h2d_rsp_op_e;

  typedef enum logic [1:0] {
    SNP_DATA = 2'd0,
    SNP_INV  = 2'd1,
    SNP_CUR  = 2'd2
  } h2d_snp_op_e;

  typedef enum logic [2:0] {
    RSP_I_HIT_I  = 3'd0,
    RSP_I_HIT_SE = 3'd1,
    RSP_S_HIT_SE = 3'd2,
    RSP_I_FWD_M  = 3'd3,
    RSP_S_FWD_M  = 3'd4,
    RSP_V_HIT_V  = 3'd5,
    RSP_V_FWD_V  = 3'd6
  } d2h_rsp_op_e;

  typedef enum logic {
    D2H_DATA_EVICT = 1'b0,
    D2H_DATA_SNOOP = 1'b1
  } d2h_data_kind_e;

  // Device request tag: tracker {1'b0, bank, index} or victim buffer entry {1'b1, 3'b0, index}
  localparam logic TAG_SRC_TRACKER = 1'b0;
  localparam logic TAG_SRC_VICTIM = 1'b1;

  typedef struct packed {
    d2h_req_op_e op;
    req_tag_t tag;
    line_addr_t addr;
  } d2h_req_t;

  typedef struct packed {
    d2h_rsp_op_e op;
    snp_tag_t tag;
  } d2h_rsp_t;

  typedef struct packed {
    d2h_data_kind_e kind;
    req_tag_t tag;  // victim tag, or snoop tag zero-extended
    logic poison;
    line_data_t data;
  } d2h_data_t;

  typedef struct packed {
    h2d_snp_op_e op;
    snp_tag_t tag;
    line_addr_t addr;
  } h2d_snp_t;

  typedef struct packed {
    h2d_rsp_op_e op;
    req_tag_t tag;
  } h2d_rsp_t;

  typedef struct packed {
    req_tag_t tag;
    logic poison;
    line_data_t data;
  } h2d_data_t;

  // HOST LINK TO BANK
  // Host data for a tracker has landed in the receive pool
  typedef struct packed {
    trk_idx_t trk;
    pool_idx_t entry;
    logic poison;
  } rx_note_t;

  // Move a pool entry into a bank line buffer; the entry is freed by the read
  typedef struct packed {
    pool_idx_t entry;
    lb_idx_t   lb;
  } pool_rd_t;

  typedef struct packed {
    lb_idx_t lb;
    logic poison;
    line_data_t data;
  } pool_data_t;

  // HOST MEMORY PORT
  typedef struct packed {
    hm_tag_t tag;
    line_addr_t addr;
  } hm_rd_req_t;

  typedef struct packed {
    hm_tag_t tag;
    line_addr_t addr;
    logic poison;
    line_mask_t mask;
    line_data_t data;
  } hm_wr_req_t;

  typedef struct packed {
    hm_tag_t tag;
    logic keep;  // host may keep a copy: host-bias line
    logic poison;
    line_data_t data;
  } hm_rd_cpl_t;

  typedef struct packed {
    hm_tag_t tag;
    logic error;  // HBM answered the write with SLVERR or DECERR
  } hm_wr_cpl_t;

  // DEVICE MEMORY CLIENTS
  typedef enum logic [HBM_CLIENT_W-1:0] {
    HBM_CLIENT_BANK    = 2'd0,
    HBM_CLIENT_VICTIM  = 2'd1,
    HBM_CLIENT_BIAS    = 2'd2,
    HBM_CLIENT_HOSTMEM = 2'd3
  } hbm_client_e;

  // Addresses here are HBM addresses: device memory offset from DEVMEM_BASE
  typedef struct packed {
    hbm_local_id_t id;
    line_addr_t addr;
  } hbm_rd_req_t;

  typedef struct packed {
    hbm_local_id_t id;
    logic poison;  // RUSER poison, SLVERR or DECERR
    line_data_t data;
  } hbm_rd_rsp_t;

  typedef struct packed {
    hbm_local_id_t id;
    line_addr_t addr;
    logic poison;
    line_mask_t mask;
    line_data_t data;
  } hbm_wr_req_t;

  typedef struct packed {
    hbm_local_id_t id;
    logic error;  // SLVERR or DECERR
  } hbm_wr_rsp_t;

  // BIAS LOOKUP
  typedef struct packed {
    trk_id_t tag;
    page_addr_t page;
  } bias_req_t;

  typedef struct packed {
    trk_id_t tag;
    bias_e   bias;
  } bias_rsp_t;

  // VICTIM BUFFER
  typedef enum logic [1:0] {
    VB_DIRTY_HOST   = 2'd0,  // dirty evict, write-pull
    VB_DIRTY_DEVICE = 2'd1,  // HBM write
    VB_CLEAN_NOTICE = 2'd2   // clean-evict notice, no data
  } vb_kind_e;

  typedef struct packed {
    logic valid;
    vb_idx_t idx;
  } vb_grant_t;

  typedef struct packed {
    vb_idx_t idx;
    vb_kind_e kind;
    line_addr_t addr;
  } vb_alloc_t;

  typedef struct packed {
    vb_idx_t idx;
    logic poison;
    line_data_t data;
  } vb_data_t;

  typedef struct packed {
    logic valid;
    line_addr_t addr;
  } vb_view_t;

  // SNOOP ENGINE, BANKS AND VICTIM BUFFER
  typedef struct packed {
    snp_slot_t slot;
    h2d_snp_op_e op;
    line_addr_t addr;
  } bank_snp_req_t;

  typedef enum logic [1:0] {
    SNR_ANSWER = 2'd0,  // answered from the cache, data follows when the response forwards
    SNR_VICTIM = 2'd1,  // the line is a victim-buffer entry, which answers
    SNR_WAIT   = 2'd2,  // parked on a tracker, issue again after it releases
    SNR_RETRY  = 2'd3   // replayed behind an older action on the set, issue again
  } snp_result_e;

  typedef struct packed {
    snp_slot_t slot;
    snp_result_e result;
    d2h_rsp_op_e rsp;  // SNR_ANSWER
    logic data;  // SNR_ANSWER, a snp_data_t follows
    vb_idx_t vb;  // SNR_VICTIM
    trk_idx_t trk;  // SNR_WAIT
  } bank_snp_rsp_t;

  typedef struct packed {
    snp_slot_t slot;
    logic poison;
    line_data_t data;
  } snp_data_t;

  typedef struct packed {
    snp_slot_t slot;
    h2d_snp_op_e op;
    vb_idx_t idx;
    line_addr_t addr;
  } vb_snp_req_t;

  typedef struct packed {
    snp_slot_t slot;
    d2h_rsp_op_e rsp;
    logic data;  // a snp_data_t follows from the victim buffer
  } vb_snp_rsp_t;

  // HOST MEMORY ENGINE AND BANKS
  typedef struct packed {
    hm_trk_t trk;
    logic write;
    line_addr_t addr;
  } bank_ss_req_t;

  typedef struct packed {
    hm_trk_t trk;
    logic m_data;  // the line is M, a ss_data_t follows
    logic locked;  // write: a bank tracker locks the line until unlocked
    trk_idx_t lock;
  } bank_ss_rsp_t;

  typedef struct packed {
    hm_trk_t trk;
    logic poison;
    line_data_t data;
  } ss_data_t;

  // MAINTENANCE, FLIP AND SCRUB PASSES
  typedef enum logic [1:0] {
    MOP_FLUSH = 2'd0,  // write back by the eviction rules, then invalidate
    MOP_INVAL = 2'd1,  // invalidate, dirty data dropped
    MOP_SCRUB = 2'd2,  // check the tag row and the data of one way
    MOP_OWN   = 2'd3   // flip step 4: RdOwnNoData, nothing installed
  } maint_op_e;

  typedef struct packed {
    maint_op_e op;
    logic flip;  // pass of a flip, not of a register command
    logic by_way;  // set and way given; otherwise the line address
    set_idx_t set;
    way_idx_t way;
    line_addr_t addr;
  } bank_maint_req_t;

  // Register-started maintenance
  typedef struct packed {
    logic inval;  // invalidate, otherwise flush
    logic whole;  // whole cache, otherwise the range
    line_addr_t base;
    line_limit_t limit;
  } maint_cmd_t;

  // Flip command queue
  typedef struct packed {
    page_addr_t page;  // page number of the physical address
    bias_e to;
  } flip_cmd_t;

  typedef struct packed {
    logic [3:0] level;  // queued plus running
    logic full;
    logic busy;
    logic [15:0] done_count;
  } flip_status_t;

  typedef enum logic [1:0] {
    FLIP_STEP_FLUSH = 2'd0,
    FLIP_STEP_OWN   = 2'd1
  } flip_step_e;

  // Flip sequencer to the maintenance engine: every line of the page
  typedef struct packed {
    flip_step_e step;
    page_addr_t page;
  } flip_pass_t;

  // BANK OPERATIONS
  typedef enum logic [2:0] {
    OPC_SNOOP      = 3'd0,
    OPC_TRACKER    = 3'd1,
    OPC_WAIT       = 3'd2,
    OPC_SELF_SNOOP = 3'd3,
    OPC_PORT       = 3'd4,
    OPC_MAINT      = 3'd5,
    OPC_FLIP       = 3'd6,
    OPC_SCRUB      = 3'd7
  } op_class_e;

  typedef enum logic [3:0] {
    TRK_FREE       = 4'd0,
    TRK_RD_SHARED  = 4'd1,
    TRK_RD_OWN     = 4'd2,
    TRK_RD_CURR    = 4'd3,
    TRK_OWN_DEVICE = 4'd4,  // host-bias device line: ownership, then HBM read
    TRK_FILL_HBM   = 4'd5,  // device-bias device line
    TRK_UPGRADE    = 4'd6,
    TRK_WRITE_LOCK = 4'd7,
    TRK_SELF_SNOOP = 4'd8,
    TRK_FLIP       = 4'd9
  } trk_kind_e;

  // ERRORS
  typedef enum logic [1:0] {
    ERR_CORRECTABLE   = 2'd0,
    ERR_UNCORRECTABLE = 2'd1,
    ERR_FATAL         = 2'd2,
    ERR_POISON_IN     = 2'd3
  } err_class_e;

  typedef enum logic [3:0] {
    ESRC_TAG      = 4'd0,
    ESRC_DATA     = 4'd1,
    ESRC_ROB      = 4'd2,
    ESRC_WLB      = 4'd3,
    ESRC_VICTIM   = 4'd4,
    ESRC_RX_POOL  = 4'd5,
    ESRC_BIAS     = 4'd6,
    ESRC_HBM      = 4'd7,
    ESRC_HOST     = 4'd8,
    ESRC_SCRUB    = 4'd9,
    ESRC_BIAS_HBM = 4'd10,
    ESRC_SNOOP    = 4'd11,  // snoop data buffer
    ESRC_HOSTMEM  = 4'd12,  // host memory engine line buffer
    ESRC_DMI      = 4'd13   // device memory interface return RAM and W queue
  } err_src_e;

  typedef struct packed {
    logic valid;
    err_class_e cls;
    err_src_e src;
    logic [3:0] unit;  // bank or port number
    logic [7:0] syndrome;
    line_addr_t addr;
  } err_event_t;

  // REGISTER OUTPUTS TO THE UNITS
  typedef struct packed {
    page_addr_t devmem_base;
    page_limit_t devmem_limit;  // base plus size
    line_addr_t bias_table_base;  // HBM address
    logic [31:0] scrub_interval;  // zero while scrub_en is clear
    logic scrub_en;
  } csr_cfg_t;

  function automatic logic is_devmem(csr_cfg_t csr, line_addr_t addr);
    page_addr_t page;
    page = addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
    return (page >= csr.devmem_base) && ({1'b0, page} < csr.devmem_limit);
  endfunction

endpackage
