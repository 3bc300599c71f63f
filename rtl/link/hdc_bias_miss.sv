// Bias miss registers: table reads of missed words and the cache writes that fill them.

`include "hdc_assert.svh"

module hdc_bias_miss
  import hdc_pkg::*;
  import hdc_flip_pkg::*;
#(
    parameter int unsigned ENTRIES = 1024,
    parameter int unsigned MSHRS = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned TAG_W = TABLE_WORD_W - INDEX_W,
    localparam int unsigned ENTRY_DATA_W = TAG_W + TABLE_WORD_BITS,
    localparam int unsigned CHECK_W = hdc_secded_pkg::check_bits(ENTRY_DATA_W),
    localparam int unsigned ENTRY_W = CHECK_W + ENTRY_DATA_W,
    localparam int unsigned MSHR_W = $clog2(MSHRS)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input line_addr_t table_base_i, // bias table in device memory

    // Lookup pipeline
    input  logic                         s1_valid_i,      // cache read this cycle
    input  logic                         s2_miss_i,
    input  table_word_idx_t              s2_word_i,
    input  logic                         pinned_error_i,  // pinned entry seen uncorrectable
    output logic                         matched_o,
    output logic            [MSHR_W-1:0] match_index_o,
    output logic                         free_found_o,
    output logic            [MSHR_W-1:0] free_index_o,
    input  logic            [ MSHRS-1:0] referenced_i,    // a waiter points at it
    output logic            [ MSHRS-1:0] valid_o,
    output logic            [ MSHRS-1:0] data_valid_o,
    output table_word_t     [ MSHRS-1:0] data_o,

    // Flip sequencer view
    input  flip_cache_req_t flip_cache_i,
    output logic            update_write_o,  // the bit change is written this cycle
    output logic            write_hold_o,    // a cache write is waiting for the RAM port

    // Cache RAM writes
    output logic               cache_write_o,
    output logic [INDEX_W-1:0] cache_write_index_o,
    output logic [ENTRY_W-1:0] cache_write_entry_o,

    // Bias table reads
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,
    input  logic        hbm_rd_rsp_valid_i,
    input  hbm_rd_rsp_t hbm_rd_rsp_i
);

  localparam int unsigned GRANULE_W = $clog2(GRANULES);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [MSHR_W-1:0] mshr_t;

  typedef struct packed {
    tag_t tag;
    table_word_t word;
  } entry_data_t;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    entry_data_t data;
  } entry_t;

  typedef struct packed {
    logic valid;
    table_word_idx_t word;
    logic read_sent;
    logic returned;  // the table read has come back
    logic data_valid;
    logic written;  // in the cache, or not to be written
    logic [CHECK_W-1:0] check;  // of the entry the word will fill
    table_word_t data;
  } mshr_state_t;

  mshr_state_t [MSHRS-1:0] mshr_q;
  logic                    pin_active;
  index_t                  pin_index;
  logic                    update_write;
  logic                    fill_write;
  mshr_t                   fill_mshr;

  assign pin_active = flip_cache_i.pin || update_write;
  assign pin_index  = flip_cache_i.word_index[INDEX_W-1:0];

  // Matches of each miss register with the flipping word and its cache index, registered. The
  // word index is set when a flip starts and stays put until the flip ends, and the pin and the
  // bit change come many cycles after the start, so a match is never a cycle stale when used.
  logic  [MSHRS-1:0] flip_word_match_q;
  logic  [MSHRS-1:0] pin_index_match_q;
  logic              alloc;
  mshr_t             free_index;

  // Both the held word and the missed word are compared before the allocation
  // is known, so the late miss from the cache RAM only picks a result.
  logic s2_flip_word_match;
  logic s2_pin_index_match;

  assign s2_flip_word_match = s2_word_i == flip_cache_i.word_index;
  assign s2_pin_index_match = s2_word_i[INDEX_W-1:0] == pin_index;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_flip_match
    logic allocated;

    assign allocated = alloc && (free_index == mshr_t'(mshr));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flip_word_match_q[mshr] <= 1'b0;
        pin_index_match_q[mshr] <= 1'b0;
      end else if (allocated) begin
        flip_word_match_q[mshr] <= s2_flip_word_match;
        pin_index_match_q[mshr] <= s2_pin_index_match;
      end else begin
        flip_word_match_q[mshr] <= mshr_q[mshr].word == flip_cache_i.word_index;
        pin_index_match_q[mshr] <= mshr_q[mshr].word[INDEX_W-1:0] == pin_index;
      end
    end
  end

  // MATCH AND ALLOCATION
  logic  [MSHRS-1:0] match;
  mshr_t             match_index;
  logic              free_found;
  logic  [MSHRS-1:0] attach;
  logic  [MSHRS-1:0] release_now;

  always_comb begin
    match = '0;
    match_index = '0;
    free_index = '0;
    free_found = 1'b0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (mshr_q[mshr].valid && (mshr_q[mshr].word == s2_word_i)) begin
        match[mshr] = 1'b1;
        match_index = mshr_t'(mshr);
      end
      if (!mshr_q[mshr].valid) begin
        free_index = mshr_t'(mshr);
        free_found = 1'b1;
      end
    end
  end

  assign alloc = s2_miss_i && !(|match) && free_found;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_attach
    assign attach[mshr] = s2_miss_i && ((|match) ? (match_index == mshr_t'(mshr)) :
                                        (free_found && (free_index == mshr_t'(mshr))));
  end

  assign matched_o = |match;
  assign match_index_o = match_index;
  assign free_found_o = free_found;
  assign free_index_o = free_index;

  // TABLE READS
  logic                    rd_slot_valid_q;
  hbm_rd_req_t             rd_slot_q;
  logic        [MSHRS-1:0] read_want;
  mshr_t                   read_mshr;
  logic                    read_load;
  mshr_t                   rsp_mshr;
  table_word_t             rsp_word;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_read_want
    assign read_want[mshr] = mshr_q[mshr].valid && !mshr_q[mshr].read_sent &&
        !((flip_cache_i.update || flip_cache_i.pin) && flip_word_match_q[mshr]);
  end

  always_comb begin
    read_mshr = '0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (read_want[mshr]) read_mshr = mshr_t'(mshr);
    end
  end

  assign read_load = (|read_want) && (!rd_slot_valid_q || hbm_rd_ready_i);

  // Each miss register's table address is summed ahead of the choice of read
  line_addr_t [MSHRS-1:0] read_addr;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_read_addr
    assign read_addr[mshr] = line_addr_t'(lookahead_sum(
        SUM_W'(table_base_i), SUM_W'(mshr_q[mshr].word[TABLE_WORD_W-1:GRANULE_W]), 1'b0
    ));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_valid_q <= 1'b0;
      rd_slot_q <= '0;
    end else if (read_load) begin
      rd_slot_valid_q <= 1'b1;
      rd_slot_q.id <= hbm_local_id_t'(read_mshr);
      rd_slot_q.addr <= read_addr[read_mshr];
    end else if (hbm_rd_ready_i) begin
      rd_slot_valid_q <= 1'b0;
    end
  end

  assign hbm_rd_valid_o = rd_slot_valid_q;
  assign hbm_rd_o = rd_slot_q;

  assign rsp_mshr = mshr_t'(hbm_rd_rsp_i.id);
  assign rsp_word = hbm_rd_rsp_i.data[
      mshr_q[rsp_mshr].word[GRANULE_W-1:0]*GRANULE_BITS+:GRANULE_BITS];

  // ENTRY ENCODING
  // Entries are encoded where their words arrive, a table answer into its miss register and
  // the flip's new word into a register of its own, so no encoder sits between the write
  // choice and the RAM. The bit change waits one cycle in the update step for the new word's
  // check bits.
  entry_data_t               rsp_data;
  logic        [CHECK_W-1:0] rsp_check;
  entry_data_t               flip_data;
  logic        [CHECK_W-1:0] flip_check;
  entry_t                    flip_entry_q;
  logic                      update_seen_q;

  assign rsp_data.tag   = mshr_q[rsp_mshr].word[TABLE_WORD_W-1:INDEX_W];
  assign rsp_data.word  = rsp_word;
  assign flip_data.tag  = flip_cache_i.word_index[TABLE_WORD_W-1:INDEX_W];
  assign flip_data.word = flip_cache_i.word;

  hdc_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_fill_encode (
      .data_i (rsp_data),
      .check_o(rsp_check)
  );

  hdc_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_flip_encode (
      .data_i (flip_data),
      .check_o(flip_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_entry_q  <= '0;
      update_seen_q <= 1'b0;
    end else begin
      flip_entry_q.check <= flip_check;
      flip_entry_q.data  <= flip_data;
      update_seen_q      <= flip_cache_i.update;
    end
  end

  // CACHE WRITES
  // The flip's bit change and the repair of a pinned entry go ahead of fills. A fill into the
  // pinned entry's index waits until the pin is released, and its lookups are answered from
  // the miss register meanwhile. The bit change also waits while a table read of the word sits
  // in the output register, because that read could not be recalled once the write is out.
  logic   [MSHRS-1:0] fill_pending;
  logic               fill_hold;
  entry_t             fill_entry;
  logic               repair_q;
  logic               read_of_flip_word;
  logic               flip_write_want;
  logic               flip_write;
  entry_t             write_entry;

  // The fill pick looks at the registered pin alone. In the cycle of the bit change the pin
  // is also active through the update write, but that write owns the port then, so the pick
  // is not used, and the late write choice stays off the fill index.
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_fill_pending
    assign fill_pending[mshr] = mshr_q[mshr].valid && mshr_q[mshr].data_valid &&
                                !mshr_q[mshr].written &&
                                !(flip_cache_i.pin && pin_index_match_q[mshr]);
  end

  always_comb begin
    fill_mshr = '0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (fill_pending[mshr]) fill_mshr = mshr_t'(mshr);
    end
  end

  // The slot's match with the flipping word is registered. The word index is set when a flip
  // starts and stays put until the flip ends, well apart from any bit change.
  logic slot_flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_flip_q <= 1'b0;
    end else if (read_load) begin
      slot_flip_q <= flip_word_match_q[read_mshr];
    end else begin
      slot_flip_q <= rd_slot_valid_q && !hbm_rd_ready_i && flip_word_match_q[mshr_t'(rd_slot_q.id)];
    end
  end

  assign read_of_flip_word = slot_flip_q;
  assign flip_write_want = (flip_cache_i.update && update_seen_q && !read_of_flip_word) || repair_q;
  assign fill_hold = |fill_pending;
  assign write_hold_o = fill_hold || flip_write_want;
  assign flip_write = flip_write_want && !s1_valid_i;
  assign fill_write = fill_hold && !flip_write_want && !s1_valid_i;
  assign update_write = flip_write && flip_cache_i.update;
  assign update_write_o = update_write;
  assign fill_entry.check = mshr_q[fill_mshr].check;
  assign fill_entry.data.tag = mshr_q[fill_mshr].word[TABLE_WORD_W-1:INDEX_W];
  assign fill_entry.data.word = mshr_q[fill_mshr].data;
  assign write_entry = flip_write_want ? flip_entry_q : fill_entry;
  assign cache_write_o = flip_write || fill_write;
  // The index does not wait for the write choice, since the RAM takes it only for a write
  assign cache_write_index_o = flip_write_want ? pin_index : mshr_q[fill_mshr].word[INDEX_W-1:0];
  assign cache_write_entry_o = write_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q <= 1'b0;
    end else if (pinned_error_i) begin
      repair_q <= 1'b1;
    end else if (flip_write || !flip_cache_i.pin) begin
      repair_q <= 1'b0;
    end
  end

  // MISS REGISTERS
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_mshr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mshr_q[mshr] <= '0;
      end else begin
        if (alloc && (free_index == mshr_t'(mshr))) begin
          mshr_q[mshr].valid <= 1'b1;
          mshr_q[mshr].word <= s2_word_i;
          mshr_q[mshr].read_sent <= 1'b0;
          mshr_q[mshr].returned <= 1'b0;
          mshr_q[mshr].data_valid <= 1'b0;
          mshr_q[mshr].written <= 1'b0;
        end
        if (read_load && (read_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].read_sent <= 1'b1;
        end
        // A poisoned table word answers its waiters as device bias, which then run under
        // containment, and never enters the cache. A word that a flip changed meanwhile keeps
        // the new value.
        if (hbm_rd_rsp_valid_i && (rsp_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].returned <= 1'b1;
          if (!mshr_q[mshr].data_valid) begin
            mshr_q[mshr].data_valid <= 1'b1;
            mshr_q[mshr].data <= hbm_rd_rsp_i.poison ? '1 : rsp_word;
            mshr_q[mshr].check <= rsp_check;
            mshr_q[mshr].written <= hbm_rd_rsp_i.poison;
          end
        end
        if (fill_write && (fill_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].written <= 1'b1;
        end
        // Bit change: a miss of the flipping word takes the new word and sends no table read.
        // Its read may already be out, and it still waits for the answer to free the id.
        if (update_write && mshr_q[mshr].valid && flip_word_match_q[mshr]) begin
          mshr_q[mshr].data_valid <= 1'b1;
          mshr_q[mshr].data <= flip_cache_i.word;
          mshr_q[mshr].check <= flip_entry_q.check;
          mshr_q[mshr].written <= 1'b1;
          mshr_q[mshr].read_sent <= 1'b1;
          if (!mshr_q[mshr].read_sent) begin
            mshr_q[mshr].returned <= 1'b1;
          end
        end
        if (release_now[mshr]) begin
          mshr_q[mshr].valid <= 1'b0;
        end
      end
    end

    assign release_now[mshr] = mshr_q[mshr].valid && mshr_q[mshr].written &&
                               mshr_q[mshr].returned && !referenced_i[mshr] && !attach[mshr];

    assign valid_o[mshr] = mshr_q[mshr].valid;
    assign data_valid_o[mshr] = mshr_q[mshr].data_valid;
    assign data_o[mshr] = mshr_q[mshr].data;
  end

  logic unused_flip_fields;
  assign unused_flip_fields = ^{flip_cache_i.fetch, flip_cache_i.page};

  // CHECKS
`ifndef SYNTHESIS
  logic [MSHRS-1:0] mshr_busy;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_busy
    assign mshr_busy[mshr] = mshr_q[mshr].valid;
  end

  logic [CHECK_W-1:0] expected_check;

  hdc_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_check_encode (
      .data_i (write_entry.data),
      .check_o(expected_check)
  );

  `HDC_ASSERT(write_check_a, cache_write_o |-> (write_entry.check == expected_check))
  `HDC_ASSERT(flip_entry_a, flip_write |-> (write_entry.data == flip_data))
  `HDC_ASSERT_NEVER(mshr_double_a, !$onehot0(match))
  `HDC_ASSERT_NEVER(write_during_read_a, cache_write_o && s1_valid_i)
  `HDC_ASSERT_NEVER(
      read_rsp_unknown_a,
      hbm_rd_rsp_valid_i && ((32'(hbm_rd_rsp_i.id) >= MSHRS) || !mshr_q[rsp_mshr].read_sent || mshr_q[rsp_mshr].returned))
  `HDC_ASSERT(
      table_read_addr_a,
      hbm_rd_valid_o |-> (hbm_rd_o.addr == table_base_i + line_addr_t'(mshr_q[mshr_t'(hbm_rd_o.id)].word[TABLE_WORD_W-1:GRANULE_W])))
  `HDC_ASSERT_STABLE(rd_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd_o)

  // Flip word while its table write is outstanding
  `HDC_ASSERT_NEVER(
      pinned_read_a,
      (read_load || hbm_rd_valid_o) && pin_active && (mshr_q[read_load?read_mshr : mshr_t'(rd_slot_q.id)].word == flip_cache_i.word_index))
  `HDC_ASSERT_NEVER(pinned_fill_a, fill_write && pin_active && (cache_write_index_o == pin_index))

  `HDC_ASSERT(
      slot_flip_a,
      flip_cache_i.update |-> (read_of_flip_word == (rd_slot_valid_q && (mshr_q[mshr_t'(rd_slot_q.id)].word == flip_cache_i.word_index))))

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_match_checks
    `HDC_ASSERT(flip_word_match_a,
                (pin_active || flip_cache_i.update) |-> (flip_word_match_q[mshr] ==
                                   (mshr_q[mshr].word == flip_cache_i.word_index)))
    `HDC_ASSERT(pin_index_match_a,
                (pin_active || flip_cache_i.update) |-> (pin_index_match_q[mshr] ==
                                   (mshr_q[mshr].word[INDEX_W-1:0] == pin_index)))
  end

  `HDC_COVER(all_reads_out_c, mshr_busy == '1)
  `HDC_COVER(pinned_repair_c, flip_write && !update_write)
  `HDC_COVER(change_waits_read_c, flip_cache_i.update && read_of_flip_word)
`endif

  `HDC_ASSERT_INIT(geometry_a, MSHRS >= 1 && MSHRS <= (1 << HBM_LOCAL_ID_W) && CHECK_W <= 8)

endmodule
