// Snoop table entry of the snoop engine.

package hdc_snoop_pkg;

  import hdc_pkg::*;

  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_ISSUE    = 3'd1,  // waits for its bank's issue register
    SLOT_BANK     = 3'd2,  // presented to the bank or in its pipeline
    SLOT_PARKED   = 3'd3,  // waits for a release of its tracker
    SLOT_VICTIM   = 3'd4,  // waits for the victim buffer's issue register
    SLOT_VB       = 3'd5,  // in the victim buffer
    SLOT_ANSWERED = 3'd6   // response known, response and data on their way out
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    h2d_snp_op_e op;
    snp_tag_t    tag;
    line_addr_t  addr;
    trk_idx_t    trk;         // tracker the slot is parked on
    vb_idx_t     vb;          // victim entry that holds the line
    d2h_rsp_op_e rsp;
    logic        data;        // the response forwards data
    logic        rsp_queued;  // loaded into the response register
    logic        rsp_sent;
    logic        data_here;   // written into the data buffer
    logic        data_read;   // data buffer read issued
    logic        data_sent;
    logic        woken;       // released from a wait, goes ahead of new snoops
  } snoop_entry_t;

  // Line in the snoop data buffer, poison covered by granule 0's code
  typedef struct packed {
    logic        poison;
    line_check_t check;
    line_data_t  data;
  } snoop_word_t;

  // Snoop data waiting for the link, still in its code
  typedef struct packed {
    snp_slot_t   slot;
    snp_tag_t    tag;
    logic        contained;  // containment was raised as the line entered the queue
    snoop_word_t word;
  } snoop_out_t;

  function automatic logic rsp_forwards(d2h_rsp_op_e rsp);
    return (rsp == RSP_I_FWD_M) || (rsp == RSP_V_FWD_V);
  endfunction

endpackage
