// Bias lookup: bias cache over the bias table in device memory.

`include "hdc_assert.svh"

module hdc_bias
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,

    // Lookups from the bank trackers
    input  logic      [BANKS-1:0] bank_req_valid_i,
    output logic      [BANKS-1:0] bank_req_ready_o,
    input  bias_req_t [BANKS-1:0] bank_req_i,
    output logic      [BANKS-1:0] bank_rsp_valid_o,
    output bias_rsp_t [BANKS-1:0] bank_rsp_o,

    // Bias table in device memory
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,
    input  logic        hbm_rd_rsp_valid_i,
    input  hbm_rd_rsp_t hbm_rd_rsp_i,
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i,
    input  hbm_wr_rsp_t hbm_wr_rsp_i,

    output err_event_t err_o,
    output logic       fatal_o  // poisoned or failed table read
);

  // TABLE GEOMETRY
  localparam int unsigned WORD_BITS = 64;  // pages per table word
  localparam int unsigned BIT_W = $clog2(WORD_BITS);
  localparam int unsigned GRANULE_W = $clog2(GRANULES);
  localparam int unsigned WORD_W = PAGE_ADDR_W - BIT_W;  // table word index
  localparam int unsigned ENTRIES = CFG.bias_entries;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned TAG_W = WORD_W - INDEX_W;
  localparam int unsigned ENTRY_DATA_W = TAG_W + WORD_BITS;
  localparam int unsigned CHECK_W = hdc_secded_pkg::check_bits(ENTRY_DATA_W);
  localparam int unsigned MSHRS = CFG.bias_reads;
  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned WAITERS = 16;  // lookups accepted and not yet answered
  localparam int unsigned WAITER_W = $clog2(WAITERS);

  typedef logic [WORD_W-1:0] word_idx_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [BIT_W-1:0] bit_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [MSHR_W-1:0] mshr_t;
  typedef logic [WAITER_W-1:0] waiter_t;
  typedef logic [WAITER_W:0] lookup_count_t;

  typedef struct packed {
    tag_t  tag;
    word_t word;
  } entry_data_t;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    entry_data_t data;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic has_mshr;
    mshr_t mshr;
    trk_id_t tag;
    page_addr_t page;  // for a replay
    bit_t bit_index;
  } waiter_state_t;

  typedef struct packed {
    logic valid;
    word_idx_t word;
    logic read_sent;
    logic data_valid;
    logic written;  // in the cache, or not to be written
    word_t data;
  } mshr_state_t;

  waiter_state_t [WAITERS-1:0] waiter_q;
  mshr_state_t   [  MSHRS-1:0] mshr_q;
  logic          [ENTRIES-1:0] entry_valid_q;
  lookup_count_t               lookups_q;

  // ACCEPT
  // Lookups in flight are limited to the waiter count, so a lookup that misses always finds a
  // free waiter. A pending cache fill closes the input for one cycle to free the RAM port.
  logic          [  BANKS-1:0] bank_grant;
  logic                        fill_hold;
  logic                        replay_go;
  waiter_t                     replay_waiter;
  logic                        bank_accept;
  bias_req_t                   bank_winner;
  logic                        s1_load;
  bias_req_t                   s1_in;

  hdc_rr_arb #(
      .N(BANKS)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bank_req_valid_i),
      .gnt_o    (bank_grant),
      .advance_i(bank_accept)
  );

  always_comb begin
    bank_winner = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_grant[bank]) bank_winner = bank_winner | bank_req_i[bank];
    end
  end

  assign bank_accept = (|bank_req_valid_i) && !fill_hold && !replay_go &&
                       (lookups_q < lookup_count_t'(WAITERS));
  assign bank_req_ready_o = bank_grant & {BANKS{bank_accept}};

  assign s1_load = bank_accept || replay_go;
  assign s1_in.tag = replay_go ? waiter_q[replay_waiter].tag : bank_winner.tag;
  assign s1_in.page = replay_go ? waiter_q[replay_waiter].page : bank_winner.page;

  // STAGE 1, TABLE POSITION AND CACHE READ
  logic       s1_valid_q;
  bias_req_t  s1_q;
  page_addr_t s1_page_index;
  word_idx_t  s1_word;
  index_t     s1_index;
  logic       cache_write;
  index_t     cache_write_index;
  entry_t     cache_write_entry;
  entry_t     cache_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
    end else begin
      s1_valid_q <= s1_load;
      if (s1_load) begin
        s1_q <= s1_in;
      end
    end
  end

  assign s1_page_index = s1_q.page - csr_i.devmem_base;
  assign s1_word = s1_page_index[PAGE_ADDR_W-1:BIT_W];
  assign s1_index = s1_word[INDEX_W-1:0];

  hdc_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_cache_ram (
      .clk_i  (clk_i),
      .req_i  (s1_valid_q || cache_write),
      .we_i   (cache_write),
      .addr_i (cache_write ? cache_write_index : s1_index),
      .wdata_i(cache_write_entry),
      .rdata_o(cache_rdata)
  );

  // STAGE 2, CORRECT AND COMPARE
  logic                      s2_valid_q;
  trk_id_t                   s2_tag_q;
  page_addr_t                s2_page_q;
  word_idx_t                 s2_word_q;
  bit_t                      s2_bit_q;
  logic                      s2_entry_valid_q;
  entry_data_t               s2_entry;
  logic        [CHECK_W-1:0] s2_syndrome;
  logic                      s2_corrected;
  logic                      s2_uncorrectable;
  logic                      s2_hit;
  logic                      s2_miss;
  bank_id_t                  s2_bank;
  index_t                    s2_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_tag_q <= '0;
      s2_page_q <= '0;
      s2_word_q <= '0;
      s2_bit_q <= '0;
      s2_entry_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_tag_q <= s1_q.tag;
        s2_page_q <= s1_q.page;
        s2_word_q <= s1_word;
        s2_bit_q <= s1_page_index[BIT_W-1:0];
        s2_entry_valid_q <= entry_valid_q[s1_index];
      end
    end
  end

  hdc_secded_dec #(
      .DATA_W(ENTRY_DATA_W)
  ) u_entry_decode (
      .data_i         (cache_rdata.data),
      .check_i        (cache_rdata.check),
      .data_o         (s2_entry),
      .syndrome_o     (s2_syndrome),
      .corrected_o    (s2_corrected),
      .uncorrectable_o(s2_uncorrectable)
  );

  assign s2_index = s2_word_q[INDEX_W-1:0];
  assign s2_bank = s2_tag_q[TRK_IDX_W+:BANK_W];
  assign s2_hit = s2_valid_q && s2_entry_valid_q && !s2_uncorrectable &&
                  (s2_entry.tag == s2_word_q[WORD_W-1:INDEX_W]);
  assign s2_miss = s2_valid_q && !s2_hit;

  // MISS HANDLING
  logic          [MSHRS-1:0] mshr_match;
  logic                      mshr_matched;
  mshr_t                     mshr_match_index;
  mshr_t                     mshr_free_index;
  logic                      mshr_free_found;
  logic                      mshr_alloc;
  logic          [MSHRS-1:0] mshr_attach;
  logic          [MSHRS-1:0] mshr_release;
  logic                      park;
  waiter_state_t             park_state;
  waiter_t                   park_waiter;

  always_comb begin
    mshr_match = '0;
    mshr_match_index = '0;
    mshr_free_index = '0;
    mshr_free_found = 1'b0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (mshr_q[mshr].valid && (mshr_q[mshr].word == s2_word_q)) begin
        mshr_match[mshr] = 1'b1;
        mshr_match_index = mshr_t'(mshr);
      end
      if (!mshr_q[mshr].valid) begin
        mshr_free_index = mshr_t'(mshr);
        mshr_free_found = 1'b1;
      end
    end
  end

  assign mshr_matched = |mshr_match;
  assign mshr_alloc = s2_miss && !mshr_matched && mshr_free_found;
  assign park = s2_miss;

  always_comb begin
    park_state = '0;
    park_state.valid = 1'b1;
    park_state.has_mshr = mshr_matched || mshr_free_found;
    park_state.mshr = mshr_matched ? mshr_match_index : mshr_free_index;
    park_state.tag = s2_tag_q;
    park_state.page = s2_page_q;
    park_state.bit_index = s2_bit_q;
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_attach
    assign mshr_attach[mshr] = park && park_state.has_mshr && (park_state.mshr == mshr_t'(mshr));
  end

  // WAITERS
  logic    [WAITERS-1:0] waiter_free;
  logic    [WAITERS-1:0] waiter_ready;
  logic    [WAITERS-1:0] waiter_retry;
  logic                  waiter_answer;
  waiter_t               answer_waiter;
  logic                  replay_found;
  logic    [  MSHRS-1:0] mshr_referenced;

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : gen_waiter_state
    assign waiter_free[waiter] = !waiter_q[waiter].valid;
    assign waiter_ready[waiter] = waiter_q[waiter].valid && waiter_q[waiter].has_mshr &&
                                  mshr_q[waiter_q[waiter].mshr].data_valid &&
                                  !(s2_hit && (waiter_q[waiter].tag[TRK_IDX_W+:BANK_W] == s2_bank));
    assign waiter_retry[waiter] = waiter_q[waiter].valid && !waiter_q[waiter].has_mshr;
  end

  always_comb begin
    park_waiter   = '0;
    answer_waiter = '0;
    waiter_answer = 1'b0;
    replay_waiter = '0;
    replay_found  = 1'b0;
    for (int waiter = int'(WAITERS) - 1; waiter >= 0; waiter--) begin
      if (waiter_free[waiter]) park_waiter = waiter_t'(waiter);
      if (waiter_ready[waiter]) begin
        answer_waiter = waiter_t'(waiter);
        waiter_answer = 1'b1;
      end
      if (waiter_retry[waiter]) begin
        replay_waiter = waiter_t'(waiter);
        replay_found  = 1'b1;
      end
    end
  end

  // A lookup that found every miss register busy goes round again once one is free
  assign replay_go = replay_found && mshr_free_found && !fill_hold;

  always_comb begin
    mshr_referenced = '0;
    for (int unsigned waiter = 0; waiter < WAITERS; waiter++) begin
      if (waiter_q[waiter].valid && waiter_q[waiter].has_mshr) begin
        mshr_referenced[waiter_q[waiter].mshr] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_q <= '0;
    end else begin
      if (waiter_answer) begin
        waiter_q[answer_waiter].valid <= 1'b0;
      end
      if (replay_go) begin
        waiter_q[replay_waiter].valid <= 1'b0;
      end
      if (park) begin
        waiter_q[park_waiter] <= park_state;
      end
    end
  end

  // TABLE READS
  logic                    rd_slot_valid_q;
  hbm_rd_req_t             rd_slot_q;
  logic        [MSHRS-1:0] read_want;
  mshr_t                   read_mshr;
  logic                    read_load;
  mshr_t                   rsp_mshr;
  word_t                   rsp_word;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_read_want
    assign read_want[mshr] = mshr_q[mshr].valid && !mshr_q[mshr].read_sent;
  end

  always_comb begin
    read_mshr = '0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (read_want[mshr]) read_mshr = mshr_t'(mshr);
    end
  end

  assign read_load = (|read_want) && (!rd_slot_valid_q || hbm_rd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_valid_q <= 1'b0;
      rd_slot_q <= '0;
    end else if (read_load) begin
      rd_slot_valid_q <= 1'b1;
      rd_slot_q.id <= hbm_local_id_t'(read_mshr);
      rd_slot_q.addr <= csr_i.bias_table_base +
                        line_addr_t'(mshr_q[read_mshr].word[WORD_W-1:GRANULE_W]);
    end else if (hbm_rd_ready_i) begin
      rd_slot_valid_q <= 1'b0;
    end
  end

  assign hbm_rd_valid_o = rd_slot_valid_q;
  assign hbm_rd_o = rd_slot_q;

  assign rsp_mshr = mshr_t'(hbm_rd_rsp_i.id);
  assign rsp_word = hbm_rd_rsp_i.data[
      mshr_q[rsp_mshr].word[GRANULE_W-1:0]*GRANULE_BITS+:GRANULE_BITS];

  // CACHE WRITES
  // Fills are the only writer for now. Flip updates join this mux, take their free cycle the
  // same way through fill_hold, and send the word through the table write port.
  logic        [  MSHRS-1:0] fill_pending;
  mshr_t                     fill_mshr;
  logic                      fill_write;
  entry_data_t               fill_data;
  logic        [CHECK_W-1:0] fill_check;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_fill_pending
    assign fill_pending[mshr] = mshr_q[mshr].valid && mshr_q[mshr].data_valid &&
                                !mshr_q[mshr].written;
  end

  always_comb begin
    fill_mshr = '0;
    for (int mshr = int'(MSHRS) - 1; mshr >= 0; mshr--) begin
      if (fill_pending[mshr]) fill_mshr = mshr_t'(mshr);
    end
  end

  assign fill_hold = |fill_pending;
  assign fill_write = fill_hold && !s1_valid_q;
  assign fill_data.tag = mshr_q[fill_mshr].word[WORD_W-1:INDEX_W];
  assign fill_data.word = mshr_q[fill_mshr].data;

  hdc_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_entry_encode (
      .data_i (fill_data),
      .check_o(fill_check)
  );

  assign cache_write = fill_write;
  assign cache_write_index = mshr_q[fill_mshr].word[INDEX_W-1:0];
  assign cache_write_entry.check = fill_check;
  assign cache_write_entry.data = fill_data;

  assign hbm_wr_valid_o = 1'b0;
  assign hbm_wr_o = '0;

  logic unused_table_write;
  assign unused_table_write = ^{hbm_wr_ready_i, hbm_wr_rsp_i.id, csr_i.devmem_limit,
                                csr_i.scrub_interval};

  // MISS REGISTERS
  logic fatal_read;
  logic fatal_write;

  assign fatal_read  = hbm_rd_rsp_valid_i && hbm_rd_rsp_i.poison;
  assign fatal_write = hbm_wr_rsp_valid_i && hbm_wr_rsp_i.error;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_mshr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mshr_q[mshr] <= '0;
      end else begin
        if (mshr_alloc && (mshr_free_index == mshr_t'(mshr))) begin
          mshr_q[mshr].valid <= 1'b1;
          mshr_q[mshr].word <= s2_word_q;
          mshr_q[mshr].read_sent <= 1'b0;
          mshr_q[mshr].data_valid <= 1'b0;
          mshr_q[mshr].written <= 1'b0;
        end
        if (read_load && (read_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].read_sent <= 1'b1;
        end
        // A poisoned table word still answers the waiters, which then run under containment,
        // but it never enters the cache.
        if (hbm_rd_rsp_valid_i && (rsp_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].data_valid <= 1'b1;
          mshr_q[mshr].data <= rsp_word;
          mshr_q[mshr].written <= hbm_rd_rsp_i.poison;
        end
        if (fill_write && (fill_mshr == mshr_t'(mshr))) begin
          mshr_q[mshr].written <= 1'b1;
        end
        if (mshr_release[mshr]) begin
          mshr_q[mshr].valid <= 1'b0;
        end
      end
    end

    assign mshr_release[mshr] = mshr_q[mshr].valid && mshr_q[mshr].written &&
                                !mshr_referenced[mshr] && !mshr_attach[mshr];
  end

  // CACHE VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (s2_valid_q && s2_entry_valid_q && s2_uncorrectable) begin
        entry_valid_q[s2_index] <= 1'b0;
      end
      if (cache_write) begin
        entry_valid_q[cache_write_index] <= 1'b1;
      end
    end
  end

  // RESPONSES
  logic      [BANKS-1:0] rsp_valid_q;
  bias_rsp_t [BANKS-1:0] rsp_q;
  bank_id_t              answer_bank;
  bias_rsp_t             answer_rsp;
  bias_rsp_t             hit_rsp;

  assign answer_bank = waiter_q[answer_waiter].tag[TRK_IDX_W+:BANK_W];
  assign answer_rsp.tag = waiter_q[answer_waiter].tag;
  assign answer_rsp.bias = bias_e'(mshr_q[waiter_q[answer_waiter].mshr].data[
      waiter_q[answer_waiter].bit_index]);
  assign hit_rsp.tag = s2_tag_q;
  assign hit_rsp.bias = bias_e'(s2_entry.word[s2_bit_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        rsp_valid_q[bank] <= 1'b0;
        if (s2_hit && (s2_bank == bank_id_t'(bank))) begin
          rsp_valid_q[bank] <= 1'b1;
          rsp_q[bank] <= hit_rsp;
        end else if (waiter_answer && (answer_bank == bank_id_t'(bank))) begin
          rsp_valid_q[bank] <= 1'b1;
          rsp_q[bank] <= answer_rsp;
        end
      end
    end
  end

  assign bank_rsp_valid_o = rsp_valid_q;
  assign bank_rsp_o = rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= lookups_q + lookup_count_t'(bank_accept) - lookup_count_t'(s2_hit)
                   - lookup_count_t'(waiter_answer);
    end
  end

  // ERRORS AND FATAL STATUS
  err_event_t err_q;
  logic       fatal_q;
  logic       fatal_report_q;  // fatal event not yet on err_o
  logic       entry_error;

  assign entry_error = s2_valid_q && s2_entry_valid_q && (s2_corrected || s2_uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      fatal_q <= 1'b0;
      fatal_report_q <= 1'b0;
    end else begin
      err_q.valid <= 1'b0;
      if (fatal_read || fatal_write) begin
        fatal_q <= 1'b1;
      end
      if (entry_error) begin
        err_q.valid <= 1'b1;
        err_q.cls <= s2_uncorrectable ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
        err_q.src <= ESRC_BIAS;
        err_q.unit <= '0;
        err_q.syndrome <= 8'(s2_syndrome);
        err_q.addr <= line_addr_t'(s2_index);
      end else if (fatal_report_q) begin
        err_q.valid <= 1'b1;
        err_q.cls <= ERR_FATAL;
        err_q.src <= ESRC_BIAS_HBM;
        err_q.unit <= '0;
        err_q.syndrome <= '0;
        err_q.addr <= csr_i.bias_table_base;
      end
      if ((fatal_read || fatal_write) && !fatal_q) begin
        fatal_report_q <= 1'b1;
      end else if (!entry_error) begin
        fatal_report_q <= 1'b0;
      end
    end
  end

  assign err_o   = err_q;
  assign fatal_o = fatal_q;

  // CHECKS
`ifndef SYNTHESIS
  logic [MSHRS-1:0] mshr_busy;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : gen_busy
    assign mshr_busy[mshr] = mshr_q[mshr].valid;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_STABLE(req_stable_a, bank_req_valid_i[bank], bank_req_ready_o[bank],
                       bank_req_i[bank])
    `HDC_ASSERT_NEVER(
        req_wrong_bank_a,
        bank_req_valid_i[bank] && (bank_req_i[bank].tag[TRK_IDX_W+:BANK_W] != bank_id_t'(bank)))
    `HDC_ASSERT_NEVER(req_below_window_a,
                      bank_req_valid_i[bank] && (bank_req_i[bank].page < csr_i.devmem_base))
  end

  `HDC_ASSERT_NEVER(park_no_room_a, park && !(|waiter_free))
  `HDC_ASSERT(lookup_limit_a, 32'(lookups_q) <= WAITERS)
  `HDC_ASSERT_NEVER(mshr_double_a, !$onehot0(mshr_match))
  `HDC_ASSERT_NEVER(write_during_read_a, cache_write && s1_valid_q)
  `HDC_ASSERT_NEVER(
      read_rsp_unknown_a,
      hbm_rd_rsp_valid_i && ((32'(hbm_rd_rsp_i.id) >= MSHRS) || !mshr_q[rsp_mshr].read_sent || mshr_q[rsp_mshr].data_valid))
  `HDC_ASSERT_NEVER(answer_without_data_a,
                    waiter_answer && !mshr_q[waiter_q[answer_waiter].mshr].valid)
  `HDC_ASSERT_STABLE(rd_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd_o)
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, {bank_rsp_valid_o, hbm_rd_valid_o, fatal_o})
  `HDC_ASSERT(fatal_held_a, fatal_q |=> fatal_q)

  `HDC_COVER(all_reads_out_c, mshr_busy == '1)
  `HDC_COVER(replay_c, replay_go)
  `HDC_COVER(answer_with_hit_c, waiter_answer && s2_hit)
`endif

  `HDC_ASSERT_INIT(geometry_a,
                   ENTRIES >= 2 && MSHRS >= 1 && MSHRS <= (1 << HBM_LOCAL_ID_W) && CHECK_W <= 8)

endmodule
