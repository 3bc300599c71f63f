// Operation, wait and tracker types used inside a cache bank.

package hdc_bank_pkg;

  import hdc_pkg::*;

  // SIZES
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned SET_W = 7;
  localparam int unsigned TRACKERS = 32;
  localparam int unsigned MERGES = 3;  // later reads merged into one miss
  localparam int unsigned TARGETS = MERGES + 1;
  localparam int unsigned WAIT_ENTRIES = 16;
  localparam int unsigned WAIT_IDX_W = 4;
  localparam int unsigned LINE_BUFFERS = 8;
  localparam int unsigned FIXUPS = 4;
  localparam int unsigned FIX_IDX_W = 2;
  localparam int unsigned TAG_CHECK_W = 7;
  localparam int unsigned DATA_STAGES = 2;  // read with syndrome, then correct

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAIT_IDX_W-1:0] wait_idx_t;
  typedef logic [WAIT_ENTRIES-1:0] wait_mask_t;
  typedef logic [FIX_IDX_W-1:0] fix_idx_t;
  typedef logic [GRANULES-1:0] granule_mask_t;

  // PIPELINE OPERATIONS
  typedef enum logic [2:0] {
    BOP_READ       = 3'd0,
    BOP_WRITE      = 3'd1,
    BOP_INSTALL    = 3'd2,
    BOP_WRITE_PASS = 3'd3,
    BOP_FIXUP      = 3'd4,
    BOP_SNOOP      = 3'd5,
    BOP_SELF_SNOOP = 3'd6,
    BOP_MAINT      = 3'd7
  } bank_op_e;

  // Fields of the passes from the engines around the bank
  typedef struct packed {
    snp_slot_t   slot;      // snoop engine entry
    h2d_snp_op_e snp_op;
    hm_trk_t     hm_trk;    // host-memory tracker of a self-snoop
    logic        ss_write;
    maint_op_e   maint_op;
    logic        by_way;
    way_t        way;
  } pass_info_t;

  typedef struct packed {
    op_class_e  cls;
    bank_op_e   kind;
    line_req_t  req;          // req.addr is the line for every kind
    trk_idx_t   trk;          // tracker of a pass
    fix_idx_t   fix;          // fix-up queue entry
    logic       fix_poison;   // fix-up marks a dirty line poisoned
    logic       fix_rewrite;  // fix-up writes a scrubbed line back corrected
    lb_idx_t    fix_lb;       // line buffer of a fix-up or a tracker pass
    logic       wait_held;    // released from the wait buffer, entry kept
    wait_idx_t  wait_idx;
    logic       wait_res;     // holds a wait-buffer reservation
    logic       rsp_res;      // holds a response slot
    pass_info_t pass;
  } bank_op_t;

  // WAIT BUFFER
  typedef enum logic [3:0] {
    WAIT_READY        = 4'd0,  // order or replay only
    WAIT_TRACKER      = 4'd1,  // until that tracker of the line frees
    WAIT_ANY_TRACKER  = 4'd2,
    WAIT_VICTIM       = 4'd3,  // until the victim-buffer entry retires
    WAIT_DIRTY_GRANT  = 4'd4,
    WAIT_NOTICE_GRANT = 4'd5,
    WAIT_LINE_BUFFER  = 4'd6,
    WAIT_FREE_TRACKER = 4'd7,  // kept trackers included
    WAIT_WAY          = 4'd8   // until the tracker of another line in the set frees
  } wait_reason_e;

  typedef struct packed {
    bank_op_t     op;
    wait_reason_e reason;
    trk_idx_t     wake_trk;
    vb_idx_t      wake_vb;
  } wait_park_t;

  // TRACKER ALLOCATION FROM STAGE 5
  typedef struct packed {
    trk_kind_e kind;         // TRK_FREE here means device memory, bias not yet known
    line_req_t req;
    way_t      way;
    logic      has_way;
    logic      partial_hit;  // old line is read by the lookup pass
    logic      has_lb;
    lb_idx_t   lb;
  } trk_alloc_t;

  // Read target of an install
  typedef struct packed {
    port_id_t  port;
    rob_slot_t rob;
  } merge_t;

  // Tracker state seen by stage 5 and the install pass
  typedef struct packed {
    logic                busy;
    logic                holds_snoop;  // GO held for an install, or a write lock
    trk_kind_e           kind;
    logic                is_write;
    logic                install;      // the pass writes the tag row
    mesi_e               state;        // state the pass installs
    bias_e               bias;
    way_t                way;
    lb_idx_t             lb;
    line_req_t           req;
    logic [1:0]          merges;
    merge_t [MERGES-1:0] merge;
  } trk_view_t;

  // STAGE 5 INPUTS, registered at the end of stage 4
  typedef struct packed {
    logic                     valid;
    logic                     replay;         // an older action to the set came after its lookup
    bank_op_t                 op;
    set_t                     set;
    logic                     tag_slot;       // stage 1 was left empty for a tag write
    logic                     hit;
    way_t                     hit_way;
    tag_word_t                hit_word;
    tag_word_t [MAX_WAYS-1:0] row;            // corrected words
    logic [MAX_WAYS-1:0]      row_bad;        // uncorrectable words
    logic                     row_fixed;      // a word was corrected
    logic [7:0]               syndrome;
    logic                     victim_ok;
    way_t                     victim_way;
    way_t                     data_way;       // data array way, but for an install or write pass
    logic                     data_ce;        // stage 5 may use the data array
    set_t                     data_set;       // copy of set that drives only the data array
    tag_word_t                victim_word;
    logic                     victim_devmem;
    logic                     trk_hit;
    trk_idx_t                 trk_idx;
    logic                     set_trk_valid;
    trk_idx_t                 set_trk;
    logic                     pred_valid;
    wait_idx_t                pred;
    logic                     vb_hit;
    vb_idx_t                  vb_idx;
    logic                     devmem;
    logic [MAX_WAYS-1:0]      reserved;       // ways that trackers reserve
    logic                     wait_pass;      // oldest parked entry of the line waits for the bank
    line_addr_t               way_line;       // line of the way a set-and-way pass names
    logic                     way_devmem;
  } stage5_t;

  // RESPONSES
  typedef struct packed {
    port_id_t  port;
    rob_slot_t slot;
  } rsp_target_t;

  typedef struct packed {
    prsp_e                     kind;
    logic [1:0]                last;    // targets minus one
    rsp_target_t [TARGETS-1:0] target;
  } rsp_head_t;

  // DATA STAGES
  typedef enum logic [2:0] {
    DT_NONE   = 3'd0,
    DT_READ   = 3'd1,  // read hit, answer the port
    DT_OLD    = 3'd2,  // old line of a partial write hit, into its line buffer
    DT_VICTIM = 3'd3,  // dirty victim, to the victim buffer
    DT_PASS   = 3'd4,  // install or write pass, answer from the line buffer
    DT_SNOOP  = 3'd5,  // forwarded M line to the snoop engine
    DT_SS     = 3'd6,  // M line to the host memory engine
    DT_SCRUB  = 3'd7   // patrol check of one way
  } data_kind_e;

  typedef struct packed {
    logic       valid;
    data_kind_e kind;
    bank_op_t   op;
    logic       clean;       // line in S or E
    logic       host_owned;  // host memory or host-bias device line
    logic       tag_poison;
    lb_idx_t    lb;
    trk_idx_t   trk;
    vb_idx_t    vb;
    rsp_head_t  rsp;
  } data_op_t;

endpackage
