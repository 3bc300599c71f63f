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

  // Sum of two numbers of up to SUM_W bits, with the carry out on top, through a parallel-prefix
  // carry tree. A plain sum of this width comes out of synthesis as one ripple chain, too slow
  // for a cycle that also compares or decodes the result. A difference a - b is
  // lookahead_sum(a, ~b, 1), with the operands zero-extended, and its top bit is then set
  // exactly when a >= b.
  localparam int unsigned SUM_W = 48;

  function automatic logic [SUM_W:0] lookahead_sum(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                                   logic carry_in);
    logic [SUM_W:0] generate_bits;
    logic [SUM_W:0] propagate_bits;
    logic [SUM_W:0] next_generate;
    logic [SUM_W:0] next_propagate;
    // Bit 0 stands for the carry in, so bit i + 1 of the tree is bit i of the operands
    generate_bits  = {a & b, carry_in};
    propagate_bits = {a ^ b, 1'b0};
    for (int span = 1; span <= int'(SUM_W); span = span * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int bit_index = span; bit_index <= int'(SUM_W); bit_index++) begin
        next_generate[bit_index] = generate_bits[bit_index] ||
            (propagate_bits[bit_index] && generate_bits[bit_index-span]);
        next_propagate[bit_index] = propagate_bits[bit_index] && propagate_bits[bit_index-span];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    // generate_bits[i] is now the carry out of operand bit i - 1
    return {generate_bits[SUM_W], (a ^ b) ^ generate_bits[SUM_W-1:0]};
  endfunction

  // Page number minus a base, with the top bit set when the page is at or above the base
  function automatic logic [PAGE_ADDR_W:0] page_offset(page_addr_t page, page_addr_t base);
    logic [SUM_W:0] sum;
    page_addr_t base_inverted;
    base_inverted = ~base;
    sum = lookahead_sum(SUM_W'(page), SUM_W'(base_inverted), 1'b1);
    return {sum[PAGE_ADDR_W], sum[PAGE_ADDR_W-1:0]};
  endfunction

endpackage
