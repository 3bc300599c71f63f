// Tracker steps, line buffer word and internal requests of the host memory engine.

package hdc_hostmem_pkg;

  import hdc_pkg::*;

  // LINE BUFFER WORD
  localparam int unsigned LB_META_W = LINE_BYTES + 1;  // byte mask and poison
  localparam int unsigned LB_META_CHECK_W = 8;

  typedef struct packed {
    logic [LB_META_CHECK_W-1:0] meta_check;
    logic                       poison;
    line_mask_t                 mask;
    line_check_t                check;
    line_data_t                 data;
  } lb_word_t;

  // TRACKER STEPS
  typedef enum logic [3:0] {
    STEP_FREE    = 4'd0,
    STEP_HOLD    = 4'd1,  // bias lookup and older accesses of the line
    STEP_SS_SEND = 4'd2,
    STEP_SS_WAIT = 4'd3,
    STEP_FILL    = 4'd4,  // line on its way into the buffer, or a merge
    STEP_RD_SEND = 4'd5,
    STEP_WR_SEND = 4'd6,
    STEP_WR_WAIT = 4'd7,
    STEP_UNLOCK  = 4'd8,
    STEP_CPL     = 4'd9,
    STEP_CPL_OUT = 4'd10  // completion in the output pipeline
  } hm_step_e;

  // LINE BUFFER READ PORT USERS
  typedef enum logic [1:0] {
    READ_NONE  = 2'd0,
    READ_MERGE = 2'd1,  // host bytes for a merge over a modified line
    READ_CPL   = 2'd2,
    READ_WRITE = 2'd3   // host bytes for HBM
  } lb_read_e;

  // REQUESTS TO THE LINE BUFFER
  typedef struct packed {
    hm_trk_t    trk;
    hm_tag_t    tag;
    logic       keep;
    logic       zero;  // outside the window: no buffer read, all zero and poisoned
    line_addr_t addr;
  } cpl_req_t;

  typedef struct packed {
    hm_trk_t    trk;
    line_addr_t hbm_addr;
  } hbm_wr_pick_t;

  // Read completion waiting for the output register
  typedef struct packed {
    hm_trk_t    trk;
    page_addr_t page;
    hm_rd_cpl_t cpl;
  } cpl_entry_t;

  // One-hot vector to index
  function automatic hm_trk_t trk_of(logic [MAX_HM_TRACKERS-1:0] onehot);
    hm_trk_t index;
    index = '0;
    for (int unsigned trk = 0; trk < MAX_HM_TRACKERS; trk++) begin
      if (onehot[trk]) index = index | hm_trk_t'(trk);
    end
    return index;
  endfunction

endpackage
