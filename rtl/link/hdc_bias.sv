// Bias lookup: bias cache over the bias table in device memory.

`include "hdc_assert.svh"

module hdc_bias
  import hdc_pkg::*;
  import hdc_flip_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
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
    input  logic        hbm_rd_rsp_logged_i,  // poison logged by the device memory interface
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i,
    input  hbm_wr_rsp_t hbm_wr_rsp_i,

    // Host memory engine lookups
    input  logic      hm_req_valid_i,
    output logic      hm_req_ready_o,
    input  bias_req_t hm_req_i,
    output logic      hm_rsp_valid_o,
    output bias_rsp_t hm_rsp_o,

    // Flip command queue
    input  logic         flip_push_i,
    input  flip_cmd_t    flip_cmd_i,
    output flip_status_t flip_status_o,
    output logic         flip_done_o,    // one cycle per finished flip

    // Flip sequencer
    output logic                                           hold_valid_o,
    output page_addr_t                                     hold_page_o,
    input  logic       [          PORTS-1:0][RD_SLOTS-1:0] port_rd_busy_i,
    input  logic       [          PORTS-1:0][WR_SLOTS-1:0] port_wr_busy_i,
    output logic                                           flip_pass_valid_o,
    input  logic                                           flip_pass_ready_i,
    output flip_pass_t                                     flip_pass_o,
    input  logic                                           flip_pass_done_i,
    input  vb_view_t   [     VB_ENTRIES-1:0]               vb_view_i,
    output logic                                           hm_flip_active_o,
    input  logic       [MAX_HM_TRACKERS-1:0]               hm_rd_busy_i,
    input  logic       [MAX_HM_TRACKERS-1:0]               hm_wr_busy_i,

    output err_event_t err_o,
    output logic       fatal_o  // poisoned or failed table read or write
);

  // TABLE GEOMETRY
  localparam int unsigned WORD_BITS = 64;  // pages per table word
  localparam int unsigned BIT_W = $clog2(WORD_BITS);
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
    lookup_client_e client;
    trk_id_t tag;
    page_addr_t page;
  } lookup_t;

  typedef struct packed {
    logic valid;
    logic has_mshr;
    mshr_t mshr;
    lookup_client_e client;
    trk_id_t tag;
    page_addr_t page;  // for a replay
    bit_t bit_index;
  } waiter_state_t;

  waiter_state_t   [WAITERS-1:0] waiter_q;
  logic            [ENTRIES-1:0] entry_valid_q;
  logic                          valid_set_q;  // a written entry becomes valid next cycle
  index_t                        valid_set_index_q;
  lookup_count_t                 lookups_q;
  flip_cache_req_t               flip_cache;
  flip_cache_rsp_t               flip_cache_rsp;

  // ACCEPT
  // Lookups in flight are limited to the waiter count, so a lookup that misses always finds a
  // free waiter. A pending cache write closes the input for one cycle to free the RAM port.
  // The host memory engine is the last requester of the arbiter, and the flip sequencer's
  // word fetch goes ahead of both.
  localparam int unsigned CLIENTS = BANKS + 1;

  logic      [CLIENTS-1:0] client_valid;
  logic      [CLIENTS-1:0] client_grant;
  logic                    write_hold;
  logic                    replay_go;
  waiter_t                 replay_waiter;
  logic                    lookup_room;
  logic                    fetch_go;
  logic                    arb_accept;
  bias_req_t               arb_winner;
  logic                    s1_load;
  lookup_t                 s1_in;

  assign client_valid = {hm_req_valid_i, bank_req_valid_i};

  hdc_rr_arb #(
      .N(CLIENTS)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (client_valid),
      .gnt_o    (client_grant),
      .advance_i(arb_accept)
  );

  always_comb begin
    arb_winner = client_grant[BANKS] ? hm_req_i : '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (client_grant[bank]) arb_winner = arb_winner | bank_req_i[bank];
    end
  end

  assign lookup_room = !write_hold && !replay_go && (lookups_q < lookup_count_t'(WAITERS));
  assign fetch_go = flip_cache.fetch && lookup_room;
  assign arb_accept = (|client_valid) && lookup_room && !flip_cache.fetch;
  assign bank_req_ready_o = client_grant[BANKS-1:0] & {BANKS{arb_accept}};
  assign hm_req_ready_o = client_grant[BANKS] && arb_accept;

  always_comb begin
    s1_in.client = client_grant[BANKS] ? LOOKUP_HOST : LOOKUP_BANK;
    s1_in.tag = arb_winner.tag;
    s1_in.page = arb_winner.page;
    if (replay_go) begin
      s1_in.client = waiter_q[replay_waiter].client;
      s1_in.tag = waiter_q[replay_waiter].tag;
      s1_in.page = waiter_q[replay_waiter].page;
    end else if (flip_cache.fetch) begin
      s1_in.client = LOOKUP_FLIP;
      s1_in.tag = '0;
      s1_in.page = flip_cache.page;
    end
  end

  assign s1_load = arb_accept || fetch_go || replay_go;

  // STAGE 1, TABLE POSITION AND CACHE READ
  // A host memory access outside the device memory window is answered as host bias, and
  // never reaches the cache or the table.
  logic       s1_valid_q;
  lookup_t    s1_q;
  page_addr_t s1_page_index;
  word_idx_t  s1_word;
  index_t     s1_index;
  logic       s1_outside;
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

  logic [PAGE_ADDR_W:0] s1_from_base;
  logic [PAGE_ADDR_W:0] s1_from_limit;

  assign s1_from_base = page_offset(s1_q.page, csr_i.devmem_base);
  assign s1_from_limit = page_offset(s1_q.page, csr_i.devmem_limit[PAGE_ADDR_W-1:0]);
  assign s1_page_index = s1_from_base[PAGE_ADDR_W-1:0];
  assign s1_outside = !s1_from_base[PAGE_ADDR_W] ||
      (!csr_i.devmem_limit[PAGE_ADDR_W] && s1_from_limit[PAGE_ADDR_W]);
  assign s1_word = s1_page_index[PAGE_ADDR_W-1:BIT_W];
  assign s1_index = s1_word[INDEX_W-1:0];

  hdc_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_cache_ram (
      .clk_i  (clk_i),
      .req_i  (s1_valid_q || cache_write),
      .we_i   (cache_write),
      .addr_i (s1_valid_q ? s1_index : cache_write_index),
      .wdata_i(cache_write_entry),
      .rdata_o(cache_rdata)
  );

  // STAGE 2, CORRECT AND COMPARE
  // From the bit change until the table write is acknowledged, the flipping word is answered
  // from the sequencer's copy, so a corrupted entry can neither lose the new bit nor send a
  // table read of the word.
  logic                         s2_valid_q;
  lookup_client_e               s2_client_q;
  logic                         s2_outside_q;
  trk_id_t                      s2_tag_q;
  page_addr_t                   s2_page_q;
  word_idx_t                    s2_word_q;
  bit_t                         s2_bit_q;
  logic                         s2_entry_valid_q;
  entry_data_t                  s2_entry;
  logic           [CHECK_W-1:0] s2_syndrome;
  logic                         s2_corrected;
  logic                         s2_uncorrectable;
  logic                         s2_hit;
  logic                         s2_miss;
  logic                         s2_pinned;
  word_t                        s2_word_value;
  bias_e                        s2_bias;
  bank_id_t                     s2_bank;
  index_t                       s2_index;
  logic                         pin_active;
  index_t                       pin_index;
  logic                         update_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_client_q <= LOOKUP_BANK;
      s2_outside_q <= 1'b0;
      s2_tag_q <= '0;
      s2_page_q <= '0;
      s2_word_q <= '0;
      s2_bit_q <= '0;
      s2_entry_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_client_q <= s1_q.client;
        s2_outside_q <= s1_outside;
        s2_tag_q <= s1_q.tag;
        s2_page_q <= s1_q.page;
        s2_word_q <= s1_word;
        s2_bit_q <= s1_page_index[BIT_W-1:0];
        s2_entry_valid_q <= entry_valid_q[s1_index] ||
                            (valid_set_q && (valid_set_index_q == s1_index));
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

  assign pin_active = flip_cache.pin || update_write;
  assign pin_index = flip_cache.word_index[INDEX_W-1:0];
  assign s2_index = s2_word_q[INDEX_W-1:0];
  assign s2_bank = s2_tag_q[TRK_IDX_W+:BANK_W];
  assign s2_pinned = pin_active && (s2_word_q == flip_cache.word_index);
  assign s2_hit = s2_valid_q && (s2_outside_q || s2_pinned || (s2_entry_valid_q &&
                  !s2_uncorrectable && (s2_entry.tag == s2_word_q[WORD_W-1:INDEX_W])));
  assign s2_miss = s2_valid_q && !s2_hit;
  assign s2_word_value = s2_pinned ? flip_cache.word : s2_entry.word;

  // The bit is taken from both words before the pin choice, so the pin compare drives one
  // select rather than all 64 bits of the word on the way to the answer register.
  assign s2_bias = s2_outside_q ? BIAS_HOST :
      bias_e'(s2_pinned ? flip_cache.word[s2_bit_q] : s2_entry.word[s2_bit_q]);

  // MISS REGISTERS AND TABLE READS
  logic          [MSHRS-1:0] mshr_referenced;
  logic                      mshr_matched;
  mshr_t                     mshr_match_index;
  mshr_t                     mshr_free_index;
  logic                      mshr_free_found;
  logic          [MSHRS-1:0] mshr_valid;
  logic          [MSHRS-1:0] mshr_data_valid;
  word_t         [MSHRS-1:0] mshr_data;
  logic                      park;
  waiter_state_t             park_state;
  waiter_t                   park_waiter;
  logic                      pinned_error;

  assign park = s2_miss;
  assign pinned_error = s2_valid_q && s2_entry_valid_q && s2_uncorrectable && pin_active &&
                        (s2_index == pin_index);

  hdc_bias_miss #(
      .ENTRIES(ENTRIES),
      .MSHRS  (MSHRS)
  ) u_miss (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .table_base_i       (csr_i.bias_table_base),
      .s1_valid_i         (s1_valid_q),
      .s2_miss_i          (s2_miss),
      .s2_word_i          (s2_word_q),
      .pinned_error_i     (pinned_error),
      .matched_o          (mshr_matched),
      .match_index_o      (mshr_match_index),
      .free_found_o       (mshr_free_found),
      .free_index_o       (mshr_free_index),
      .referenced_i       (mshr_referenced),
      .valid_o            (mshr_valid),
      .data_valid_o       (mshr_data_valid),
      .data_o             (mshr_data),
      .flip_cache_i       (flip_cache),
      .update_write_o     (update_write),
      .write_hold_o       (write_hold),
      .cache_write_o      (cache_write),
      .cache_write_index_o(cache_write_index),
      .cache_write_entry_o(cache_write_entry),
      .hbm_rd_valid_o     (hbm_rd_valid_o),
      .hbm_rd_ready_i     (hbm_rd_ready_i),
      .hbm_rd_o           (hbm_rd_o),
      .hbm_rd_rsp_valid_i (hbm_rd_rsp_valid_i),
      .hbm_rd_rsp_i       (hbm_rd_rsp_i)
  );

  always_comb begin
    park_state = '0;
    park_state.valid = 1'b1;
    park_state.has_mshr = mshr_matched || mshr_free_found;
    park_state.mshr = mshr_matched ? mshr_match_index : mshr_free_index;
    park_state.client = s2_client_q;
    park_state.tag = s2_tag_q;
    park_state.page = s2_page_q;
    park_state.bit_index = s2_bit_q;
  end

  // WAITERS
  logic    [WAITERS-1:0] waiter_free;
  logic    [WAITERS-1:0] waiter_ready;
  // A waiter gives way to any lookup in stage 2 for its answer port, hit or not, so the choice of
  // answer does not wait for the entry's decode and compare
  logic    [WAITERS-1:0] waiter_blocked;
  logic    [WAITERS-1:0] waiter_retry;
  logic                  waiter_answer;
  logic    [WAITERS-1:0] answer_pick;  // lowest ready waiter, one-hot
  waiter_t               answer_waiter;
  logic                  replay_found;

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : gen_waiter_state
    assign waiter_free[waiter] = !waiter_q[waiter].valid;
    assign waiter_blocked[waiter] = s2_valid_q && (waiter_q[waiter].client == s2_client_q) &&
        ((s2_client_q != LOOKUP_BANK) || (waiter_q[waiter].tag[TRK_IDX_W+:BANK_W] == s2_bank));
    assign waiter_ready[waiter] = waiter_q[waiter].valid && waiter_q[waiter].has_mshr &&
                                  mshr_data_valid[waiter_q[waiter].mshr] &&
                                  !waiter_blocked[waiter];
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

  // The answering waiter is kept one-hot, so that its fields reach the answer registers
  // through an AND-OR. The prefix OR runs in log steps.
  always_comb begin
    logic [WAITERS-1:0] below;
    below = waiter_ready << 1;
    for (int unsigned step = 1; step < WAITERS; step = step * 2) below = below | (below << step);
    answer_pick = waiter_ready & ~below;
  end

  // A lookup that found every miss register busy goes round again once one is free
  assign replay_go = replay_found && mshr_free_found && !write_hold;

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
      for (int unsigned waiter = 0; waiter < WAITERS; waiter++) begin
        if (answer_pick[waiter]) waiter_q[waiter].valid <= 1'b0;
      end
      if (replay_go) begin
        waiter_q[replay_waiter].valid <= 1'b0;
      end
      if (park) begin
        waiter_q[park_waiter] <= park_state;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{hbm_wr_rsp_i.id, csr_i.scrub_interval, csr_i.scrub_en};

  // FATAL TABLE ACCESSES
  // A read poisoned by the interface's own RAM error sets the status but is logged there.
  logic fatal_read;
  logic fatal_read_logged;
  logic fatal_write;

  assign fatal_read = hbm_rd_rsp_valid_i && hbm_rd_rsp_i.poison;
  assign fatal_read_logged = fatal_read && hbm_rd_rsp_logged_i;
  assign fatal_write = hbm_wr_rsp_valid_i && hbm_wr_rsp_i.error;

  // CACHE VALID BITS
  // A write sets its valid bit a cycle late, off the path of the write choice, and a read of the
  // entry in that cycle takes the pending bit. No lookup can clear the entry in that cycle,
  // since the write took the RAM from the read that would have found it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_set_q <= 1'b0;
      valid_set_index_q <= '0;
    end else begin
      valid_set_q <= cache_write;
      if (cache_write) valid_set_index_q <= cache_write_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (s2_valid_q && s2_entry_valid_q && s2_uncorrectable &&
          !(pin_active && (s2_index == pin_index))) begin
        entry_valid_q[s2_index] <= 1'b0;
      end
      if (valid_set_q) begin
        entry_valid_q[valid_set_index_q] <= 1'b1;
      end
    end
  end

  // ANSWERS
  // Each waiter takes its own bias bit from its miss register's word in parallel with the
  // ready search, so the choice of waiter is the last step before the answer registers.
  logic           [WAITERS-1:0] waiter_bias;
  logic           [  MSHRS-1:0] flip_mshr;  // miss register the flip's fetch waits on
  logic                         flip_waiting;
  lookup_client_e               answer_client;
  trk_id_t                      answer_tag;
  bias_e                        answer_bias;
  word_t                        answer_word;
  logic                         fetch_done;
  word_t                        fetch_word;

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : gen_waiter_bias
    assign waiter_bias[waiter] = mshr_data[waiter_q[waiter].mshr][waiter_q[waiter].bit_index];
  end

  always_comb begin
    logic [$bits(lookup_client_e)-1:0] client_bits;
    client_bits = '0;
    answer_tag  = '0;
    for (int unsigned waiter = 0; waiter < WAITERS; waiter++) begin
      if (answer_pick[waiter]) begin
        client_bits = client_bits | waiter_q[waiter].client;
        answer_tag  = answer_tag | waiter_q[waiter].tag;
      end
    end
    answer_client = lookup_client_e'(client_bits);
    answer_bias   = bias_e'(|(answer_pick & waiter_bias));
  end

  // A flip fetches one word at a time, so at most one waiter is the sequencer's. Its word is
  // taken from its miss register whether or not it answers in this cycle, which keeps the
  // 64-bit word register off the ready search.
  always_comb begin
    flip_mshr = '0;
    for (int unsigned waiter = 0; waiter < WAITERS; waiter++) begin
      if (waiter_q[waiter].valid && waiter_q[waiter].has_mshr &&
          (waiter_q[waiter].client == LOOKUP_FLIP)) begin
        flip_mshr[waiter_q[waiter].mshr] = 1'b1;
      end
    end
    flip_waiting = |flip_mshr;
    answer_word  = '0;
    for (int unsigned mshr = 0; mshr < MSHRS; mshr++) begin
      if (flip_mshr[mshr]) answer_word = answer_word | mshr_data[mshr];
    end
  end

  hdc_bias_answer #(
      .BANKS(BANKS)
  ) u_answer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hit_i             (s2_hit),
      .hit_client_i      (s2_client_q),
      .hit_tag_i         (s2_tag_q),
      .hit_bias_i        (s2_bias),
      .hit_word_i        (s2_word_value),
      .answer_i          (waiter_answer),
      .answer_client_i   (answer_client),
      .answer_tag_i      (answer_tag),
      .answer_bias_i     (answer_bias),
      .answer_word_i     (answer_word),
      .answer_word_load_i(flip_waiting),
      .bank_rsp_valid_o  (bank_rsp_valid_o),
      .bank_rsp_o        (bank_rsp_o),
      .hm_rsp_valid_o    (hm_rsp_valid_o),
      .hm_rsp_o          (hm_rsp_o),
      .fetch_done_o      (fetch_done),
      .fetch_word_o      (fetch_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= lookups_q + lookup_count_t'(arb_accept || fetch_go) - lookup_count_t'(s2_hit)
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
      if (((fatal_read && !fatal_read_logged) || fatal_write) && !fatal_q) begin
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
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_STABLE(req_stable_a, bank_req_valid_i[bank], bank_req_ready_o[bank],
                       bank_req_i[bank])
    `HDC_ASSERT_NEVER(
        req_wrong_bank_a,
        bank_req_valid_i[bank] && (bank_req_i[bank].tag[TRK_IDX_W+:BANK_W] != bank_id_t'(bank)))
    `HDC_ASSERT_NEVER(req_below_window_a,
                      bank_req_valid_i[bank] && (bank_req_i[bank].page < csr_i.devmem_base))
  end

  `HDC_ASSERT(
      window_math_a,
      s1_valid_q |-> ((s1_page_index == s1_q.page - csr_i.devmem_base) && (s1_outside == ((s1_q.page < csr_i.devmem_base) || ({1'b0, s1_q.page} >= csr_i.devmem_limit)))))
  `HDC_ASSERT_NEVER(park_no_room_a, park && !(|waiter_free))
  `HDC_ASSERT(lookup_limit_a, 32'(lookups_q) <= WAITERS)
  `HDC_ASSERT(answer_pick_a,
              answer_pick == (waiter_answer ? (WAITERS'(1) << answer_waiter) : WAITERS'(0)))
  `HDC_ASSERT(flip_waiter_once_a, $onehot0(flip_mshr))
  `HDC_ASSERT_NEVER(answer_without_data_a,
                    waiter_answer && !mshr_valid[waiter_q[answer_waiter].mshr])
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, {bank_rsp_valid_o, hm_rsp_valid_o, hbm_rd_valid_o, fatal_o})
  `HDC_ASSERT(fatal_held_a, fatal_q |=> fatal_q)
  `HDC_ASSERT_STABLE(hm_req_stable_a, hm_req_valid_i, hm_req_ready_o, hm_req_i)

  // Flip word while its table write is outstanding
  `HDC_ASSERT_NEVER(pinned_miss_a, s2_miss && pin_active && (s2_word_q == flip_cache.word_index))
  `HDC_ASSERT_NEVER(
      pinned_drop_a,
      flip_cache.pin && !entry_valid_q[pin_index] && !(valid_set_q && (valid_set_index_q == pin_index)))
  `HDC_ASSERT_NEVER(
      set_meets_clear_a,
      valid_set_q && s2_valid_q && s2_entry_valid_q && s2_uncorrectable && (s2_index == valid_set_index_q))
  `HDC_ASSERT(
      new_bit_a,
      (s2_hit && s2_pinned) |-> ((s2_outside_q ? BIAS_HOST : bias_e'(s2_word_value[s2_bit_q])) == bias_e'(flip_cache.word[s2_bit_q])))
  `HDC_ASSERT_NEVER(
      fetch_outside_a,
      fetch_go && ((flip_cache.page < csr_i.devmem_base) || ({1'b0, flip_cache.page} >= csr_i.devmem_limit)))

  `HDC_COVER(replay_c, replay_go)
  `HDC_COVER(answer_with_hit_c, waiter_answer && s2_hit)
  `HDC_COVER(host_lookup_c, hm_req_valid_i && hm_req_ready_o)
`endif

  `HDC_ASSERT_INIT(geometry_a, ENTRIES >= 2 && CHECK_W <= 8)

  // FLIP QUEUE AND SEQUENCER
  logic      flip_head_valid;
  flip_cmd_t flip_head;
  logic      flip_running;
  logic      flip_finished;

  hdc_flip_queue u_flip_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (flip_push_i),
      .cmd_i       (flip_cmd_i),
      .head_valid_o(flip_head_valid),
      .head_o      (flip_head),
      .running_i   (flip_running),
      .done_i      (flip_finished),
      .status_o    (flip_status_o),
      .done_o      (flip_done_o)
  );

  hdc_flip_seq #(
      .PORTS     (PORTS),
      .VB_ENTRIES(VB_ENTRIES)
  ) u_flip_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .csr_i             (csr_i),
      .head_valid_i      (flip_head_valid),
      .head_i            (flip_head),
      .running_o         (flip_running),
      .done_o            (flip_finished),
      .hold_valid_o      (hold_valid_o),
      .hold_page_o       (hold_page_o),
      .port_rd_busy_i    (port_rd_busy_i),
      .port_wr_busy_i    (port_wr_busy_i),
      .hm_flip_active_o  (hm_flip_active_o),
      .hm_rd_busy_i      (hm_rd_busy_i),
      .hm_wr_busy_i      (hm_wr_busy_i),
      .flip_pass_valid_o (flip_pass_valid_o),
      .flip_pass_ready_i (flip_pass_ready_i),
      .flip_pass_o       (flip_pass_o),
      .flip_pass_done_i  (flip_pass_done_i),
      .vb_view_i         (vb_view_i),
      .cache_o           (flip_cache),
      .cache_i           (flip_cache_rsp),
      .hbm_wr_valid_o    (hbm_wr_valid_o),
      .hbm_wr_ready_i    (hbm_wr_ready_i),
      .hbm_wr_o          (hbm_wr_o),
      .hbm_wr_rsp_valid_i(hbm_wr_rsp_valid_i)
  );

  assign flip_cache_rsp.fetch_accept = fetch_go;
  assign flip_cache_rsp.fetch_done   = fetch_done;
  assign flip_cache_rsp.fetch_word   = fetch_word;
  assign flip_cache_rsp.update_done  = update_write;

endmodule
