// Entry numbering and data RAM word of the victim buffer.

package hdc_victim_pkg;

  import hdc_pkg::*;

  // Notice indices start here on the interface
  localparam int unsigned VB_NOTICE_BASE = 1 << (VB_IDX_W - 1);

  typedef struct packed {
    logic        poison;
    line_check_t check;
    line_data_t  data;
  } victim_word_t;

  // EVICT queue entry, the word exactly as the data RAM gave it
  typedef struct packed {
    vb_idx_t      idx;
    victim_word_t word;
  } victim_evict_t;

  // Entries are numbered with the dirty victims first and the notices packed after them
  function automatic int unsigned vb_entry_of(vb_idx_t idx, int unsigned dirty);
    return (32'(idx) >= VB_NOTICE_BASE) ? 32'(idx) - VB_NOTICE_BASE + dirty : 32'(idx);
  endfunction

  function automatic vb_idx_t vb_idx_of(int unsigned entry, int unsigned dirty);
    return (entry >= dirty) ? vb_idx_t'(entry - dirty + VB_NOTICE_BASE) : vb_idx_t'(entry);
  endfunction

endpackage
