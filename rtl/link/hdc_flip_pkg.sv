// Types shared by the bias lookup, the flip queue and the flip sequencer.

package hdc_flip_pkg;

  import hdc_pkg::*;

  localparam int unsigned FLIP_QUEUE_DEPTH = 8;
  localparam int unsigned TABLE_WORD_BITS = 64;  // pages per bias table word
  localparam int unsigned TABLE_BIT_W = $clog2(TABLE_WORD_BITS);
  localparam int unsigned TABLE_WORD_W = PAGE_ADDR_W - TABLE_BIT_W;

  typedef logic [TABLE_WORD_W-1:0] table_word_idx_t;
  typedef logic [TABLE_WORD_BITS-1:0] table_word_t;

  // Flip sequencer states, in step order
  typedef enum logic [3:0] {
    FLIP_IDLE        = 4'd0,
    FLIP_HOLD        = 4'd1,   // hold raised, waiting for every port to see it
    FLIP_DRAIN       = 4'd2,
    FLIP_FLUSH       = 4'd3,   // flush pass asked for
    FLIP_FLUSH_WAIT  = 4'd4,
    FLIP_VICTIMS     = 4'd5,   // no victim entry of the page may remain
    FLIP_OWN_READS   = 4'd6,   // host reads accepted before Hold complete
    FLIP_OWN         = 4'd7,
    FLIP_OWN_WAIT    = 4'd8,
    FLIP_FETCH       = 4'd9,   // current table word asked for
    FLIP_FETCH_WAIT  = 4'd10,
    FLIP_UPDATE      = 4'd11,  // bit change waits for a free cache cycle
    FLIP_SWITCH_WAIT = 4'd12,  // table write and old-bit host accesses
    FLIP_DONE        = 4'd13
  } flip_state_e;

  // Who sent a bias lookup
  typedef enum logic [1:0] {
    LOOKUP_BANK = 2'd0,
    LOOKUP_HOST = 2'd1,
    LOOKUP_FLIP = 2'd2
  } lookup_client_e;

  // Sequencer view of the bias cache
  typedef struct packed {
    logic fetch;  // read the word of the page through the lookup pipeline
    logic update;  // write the new word into the cache, the bit change
    logic pin;  // the word's table write is outstanding
    page_addr_t page;  // physical page number
    table_word_idx_t word_index;  // table word of the page
    table_word_t word;  // new word, kept until the table write is acknowledged
  } flip_cache_req_t;

  typedef struct packed {
    logic fetch_accept;
    logic fetch_done;
    table_word_t fetch_word;
    logic update_done;  // the cycle of the bit change
  } flip_cache_rsp_t;

endpackage
