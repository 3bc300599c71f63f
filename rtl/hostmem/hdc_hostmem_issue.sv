// Issue side of the host memory engine: picks among the trackers for every outgoing channel.

`include "hdc_assert.svh"

module hdc_hostmem_issue
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned TRACKERS = CFG.hm_trackers,
    localparam int unsigned SLOT_W = $clog2(TRACKERS)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input page_addr_t window_base_i, // first page of device memory

    // Tracker view
    input line_addr_t [TRACKERS-1:0] trk_addr_i,
    input hm_tag_t    [TRACKERS-1:0] trk_tag_i,
    input trk_idx_t   [TRACKERS-1:0] trk_lock_i,
    input logic       [TRACKERS-1:0] trk_write_i,
    input logic       [TRACKERS-1:0] trk_devmem_i,
    input logic       [TRACKERS-1:0] trk_device_i,
    input logic       [TRACKERS-1:0] trk_error_i,

    // Trackers asking for each channel, and those served in this cycle
    input  logic [TRACKERS-1:0] bias_ask_i,
    input  logic [TRACKERS-1:0] ss_ask_i,
    input  logic [TRACKERS-1:0] rd_ask_i,
    input  logic [TRACKERS-1:0] wr_ask_i,
    input  logic [TRACKERS-1:0] unlock_ask_i,
    input  logic [TRACKERS-1:0] rd_cpl_ask_i,
    input  logic [TRACKERS-1:0] wr_cpl_ask_i,
    input  logic [TRACKERS-1:0] log_ask_i,
    output logic [TRACKERS-1:0] bias_sent_o,
    output logic [TRACKERS-1:0] ss_sent_o,
    output logic [TRACKERS-1:0] rd_sent_o,
    output logic [TRACKERS-1:0] wr_sent_o,
    output logic [TRACKERS-1:0] unlock_sent_o,
    output logic [TRACKERS-1:0] rd_cpl_sent_o,
    output logic [TRACKERS-1:0] wr_cpl_sent_o,
    output logic [TRACKERS-1:0] logged_o,
    output logic [TRACKERS-1:0] ss_answer_o,
    output logic [TRACKERS-1:0] wr_answer_o,
    output logic                wr_answer_error_o,
    output logic                wr_cpl_done_o,
    output logic [  SLOT_W-1:0] wr_cpl_done_trk_o,

    // Bias lookups
    output logic      bias_req_valid_o,
    input  logic      bias_req_ready_i,
    output bias_req_t bias_req_o,

    // Self-snoops
    output logic         [BANKS-1:0] ss_valid_o,
    input  logic         [BANKS-1:0] ss_ready_i,
    output bank_ss_req_t [BANKS-1:0] ss_o,
    input  logic         [BANKS-1:0] ss_rsp_valid_i,
    input  bank_ss_rsp_t [BANKS-1:0] ss_rsp_i,
    input  logic         [BANKS-1:0] stage_pop_i,
    output logic         [BANKS-1:0] ss_unlock_valid_o,
    output trk_idx_t     [BANKS-1:0] ss_unlock_o,

    // HBM reads
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,

    // HBM write answers
    input logic        hbm_wr_rsp_valid_i,
    input hbm_wr_rsp_t hbm_wr_rsp_i,

    // Line buffer reads for HBM writes and read completions
    output logic         wr_pick_valid_o,
    input  logic         wr_pick_ready_i,
    output hbm_wr_pick_t wr_pick_o,
    output logic         cpl_req_valid_o,
    input  logic         cpl_req_ready_i,
    output cpl_req_t     cpl_req_o,

    // Write completions
    output logic       wr_cpl_valid_o,
    input  logic       wr_cpl_ready_i,
    output hm_wr_cpl_t wr_cpl_o,

    // Error events
    input  logic       poison_valid_i,   // poisoned host write accepted
    input  line_addr_t poison_addr_i,
    output logic       poison_room_o,
    input  logic       buf_err_valid_i,
    output logic       buf_err_ready_o,
    input  err_event_t buf_err_i,
    output err_event_t err_o
);

  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned STAGE_DEPTH = CFG.self_snoop_trackers;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned EVENT_SOURCES = 3;  // line buffer, poisoned host writes, HBM errors
  localparam int unsigned POISON_DEPTH = 2;

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;

  function automatic slot_t slot_of(trk_vec_t onehot);
    return slot_t'(trk_of(MAX_HM_TRACKERS'(onehot)));
  endfunction

  // BANK OF EACH TRACKER
  // Decoded once from the tracker addresses, so that a grant reaches a bank's registers
  // through an AND-OR rather than an index encode, an address mux and a compare. The
  // self-snoop pick takes a registered copy. A tracker asks for its self-snoop two cycles
  // or more after its address is written, so the copy is always current when it is used.
  logic [TRACKERS-1:0][BANKS-1:0] trk_bank;
  logic [TRACKERS-1:0][BANKS-1:0] trk_bank_q;

  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_trk_bank
    assign trk_bank[trk] = BANKS'(1) << trk_addr_i[trk][BANK_BITS-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_bank_q <= '0;
    end else begin
      trk_bank_q <= trk_bank;
    end
  end

  // One-hot selects over the tracker view
  function automatic line_addr_t addr_of(line_addr_t [TRACKERS-1:0] addrs, trk_vec_t onehot);
    line_addr_t addr;
    addr = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      addr = addr | (addrs[trk] & {LINE_ADDR_W{onehot[trk]}});
    end
    return addr;
  endfunction

  function automatic hm_tag_t tag_of(hm_tag_t [TRACKERS-1:0] tags, trk_vec_t onehot);
    hm_tag_t tag;
    tag = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      tag = tag | (tags[trk] & {$bits(hm_tag_t) {onehot[trk]}});
    end
    return tag;
  endfunction

  // Line relative to the window. The base is a page, so only the page number is subtracted,
  // and through a parallel-prefix carry tree, because a plain difference of this width comes
  // out of synthesis as a ripple chain behind the tracker pick.
  function automatic line_addr_t window_offset(line_addr_t line, page_addr_t base);
    logic       [PAGE_ADDR_W:0] generate_bits;
    logic       [PAGE_ADDR_W:0] propagate_bits;
    logic       [PAGE_ADDR_W:0] next_generate;
    logic       [PAGE_ADDR_W:0] next_propagate;
    page_addr_t                 page;
    page_addr_t                 base_inverted;
    page = line[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
    base_inverted = ~base;
    // Bit 0 is the carry in of the difference
    generate_bits = {page & base_inverted, 1'b1};
    propagate_bits = {page ^ base_inverted, 1'b0};
    for (int span = 1; span <= int'(PAGE_ADDR_W); span = span * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int bit_index = span; bit_index <= int'(PAGE_ADDR_W); bit_index++) begin
        next_generate[bit_index] = generate_bits[bit_index] ||
            (propagate_bits[bit_index] && generate_bits[bit_index-span]);
        next_propagate[bit_index] = propagate_bits[bit_index] && propagate_bits[bit_index-span];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    return {
      (page ^ base_inverted) ^ generate_bits[PAGE_ADDR_W-1:0], line[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]
    };
  endfunction

  function automatic logic [BANKS-1:0] banks_of(logic [TRACKERS-1:0][BANKS-1:0] banks_in,
                                                trk_vec_t onehot);
    logic [BANKS-1:0] banks;
    banks = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      banks = banks | (banks_in[trk] & {BANKS{onehot[trk]}});
    end
    return banks;
  endfunction

  // BIAS LOOKUP
  logic                                         bias_valid_q;
  bias_req_t                                    bias_q;
  logic                                         bias_load;
  trk_vec_t                                     bias_grant;
  slot_t                                        bias_trk;
  page_addr_t                                   bias_page;
  logic       [PAGE_OFFSET_W-LINE_OFFSET_W-1:0] bias_offset;  // line in the page, not looked up

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_bias_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bias_ask_i),
      .gnt_o    (bias_grant),
      .advance_i(bias_load)
  );

  assign bias_load = (|bias_ask_i) && (!bias_valid_q || bias_req_ready_i);
  assign bias_trk = slot_of(bias_grant);
  assign {bias_page, bias_offset} = addr_of(trk_addr_i, bias_grant);
  assign bias_sent_o = bias_load ? bias_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_valid_q <= 1'b0;
      bias_q <= '0;
    end else if (bias_load) begin
      bias_valid_q <= 1'b1;
      bias_q.tag   <= trk_id_t'(bias_trk);
      bias_q.page  <= bias_page;
    end else if (bias_req_ready_i) begin
      bias_valid_q <= 1'b0;
    end
  end

  assign bias_req_valid_o = bias_valid_q;
  assign bias_req_o = bias_q;

  // SELF-SNOOPS
  // At most STAGE_DEPTH self-snoops per bank are outstanding, the room of the bank's data
  // staging queue, counted from the send until the answer without data or the data leaves
  // the queue. A send is counted a cycle late, from a register, to keep the grant off the
  // count. The stale count is never used, because the send also fills the bank's request
  // register and a full register gives the bank no credit.
  logic         [BANKS-1:0] ss_valid_q;
  bank_ss_req_t [BANKS-1:0] ss_q;
  stage_count_t [BANKS-1:0] ss_out_q;
  logic         [BANKS-1:0] ss_sent_q;  // sent last cycle, not yet in the count
  logic         [BANKS-1:0] ss_credit;
  trk_vec_t                 ss_want;
  trk_vec_t                 ss_grant;
  slot_t                    ss_trk;
  logic                     ss_load;
  logic         [BANKS-1:0] ss_load_bank;
  logic         [BANKS-1:0] ss_bare;  // answered without data
  line_addr_t               ss_addr;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_ss_credit
    assign ss_credit[bank] = !ss_valid_q[bank] && (ss_out_q[bank] < stage_count_t'(STAGE_DEPTH));
    assign ss_bare[bank]   = ss_rsp_valid_i[bank] && !ss_rsp_i[bank].m_data;
  end

  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      ss_want[trk] = ss_ask_i[trk] && |(trk_bank_q[trk] & ss_credit);
    end
  end

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_ss_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ss_want),
      .gnt_o    (ss_grant),
      .advance_i(ss_load)
  );

  assign ss_load = |ss_want;
  assign ss_trk = slot_of(ss_grant);
  assign ss_sent_o = ss_grant;

  assign ss_load_bank = banks_of(trk_bank_q, ss_grant);
  assign ss_addr = addr_of(trk_addr_i, ss_grant);

  // An empty request register takes the picked fields every cycle, so the grant does not
  // fan out to its enables, and only the valid follows the bank's grant.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_ss
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ss_valid_q[bank] <= 1'b0;
        ss_q[bank] <= '0;
        ss_out_q[bank] <= '0;
        ss_sent_q[bank] <= 1'b0;
      end else begin
        if (!ss_valid_q[bank]) begin
          ss_valid_q[bank] <= ss_load_bank[bank];
          ss_q[bank].trk   <= hm_trk_t'(ss_trk);
          ss_q[bank].write <= |(trk_write_i & ss_grant);
          ss_q[bank].addr  <= ss_addr;
        end else if (ss_ready_i[bank]) begin
          ss_valid_q[bank] <= 1'b0;
        end
        ss_sent_q[bank] <= ss_load_bank[bank];
        ss_out_q[bank] <= ss_out_q[bank] + stage_count_t'(ss_sent_q[bank])
            - stage_count_t'(ss_bare[bank]) - stage_count_t'(stage_pop_i[bank]);
      end
    end
  end

  assign ss_valid_o = ss_valid_q;
  assign ss_o = ss_q;

  always_comb begin
    ss_answer_o = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (ss_rsp_valid_i[bank] && (ss_rsp_i[bank].trk == hm_trk_t'(trk)) &&
            trk_bank[trk][bank]) begin
          ss_answer_o[trk] = 1'b1;
        end
      end
    end
  end

  // HBM READS
  logic        hbm_rd_valid_q;
  hbm_rd_req_t hbm_rd_q;  // line address, made relative to the window on its way out
  trk_vec_t    rd_want;
  trk_vec_t    rd_grant;
  slot_t       rd_trk;
  logic        rd_load;

  assign rd_want = rd_ask_i;

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_want),
      .gnt_o    (rd_grant),
      .advance_i(rd_load)
  );

  assign rd_load = (|rd_want) && (!hbm_rd_valid_q || hbm_rd_ready_i);
  assign rd_trk = slot_of(rd_grant);
  assign rd_sent_o = rd_load ? rd_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hbm_rd_valid_q <= 1'b0;
      hbm_rd_q <= '0;
    end else if (rd_load) begin
      hbm_rd_valid_q <= 1'b1;
      hbm_rd_q.id <= hbm_local_id_t'(rd_trk);
      hbm_rd_q.addr <= addr_of(trk_addr_i, rd_grant);
    end else if (hbm_rd_ready_i) begin
      hbm_rd_valid_q <= 1'b0;
    end
  end

  assign hbm_rd_valid_o = hbm_rd_valid_q;
  assign hbm_rd_o.id = hbm_rd_q.id;
  assign hbm_rd_o.addr = window_offset(hbm_rd_q.addr, window_base_i);

  // HBM WRITES
  // The picked write waits in a register for the line buffer's read port, and HBM write
  // answers are registered before they reach the trackers.
  logic         wr_pick_valid_q;
  hbm_wr_pick_t wr_pick_q;  // line address, made relative to the window on its way out
  hbm_wr_pick_t wr_pick;
  trk_vec_t     wr_grant;
  slot_t        wr_trk;
  logic         wr_load;
  logic         wr_rsp_valid_q;
  hbm_wr_rsp_t  wr_rsp_q;

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_ask_i),
      .gnt_o    (wr_grant),
      .advance_i(wr_load)
  );

  assign wr_trk = slot_of(wr_grant);
  assign wr_pick.trk = hm_trk_t'(wr_trk);
  assign wr_pick.hbm_addr = addr_of(trk_addr_i, wr_grant);
  assign wr_load = (|wr_ask_i) && (!wr_pick_valid_q || wr_pick_ready_i);
  assign wr_sent_o = wr_load ? wr_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pick_valid_q <= 1'b0;
      wr_pick_q <= '0;
      wr_rsp_valid_q <= 1'b0;
      wr_rsp_q <= '0;
    end else begin
      if (wr_load) begin
        wr_pick_valid_q <= 1'b1;
        wr_pick_q <= wr_pick;
      end else if (wr_pick_ready_i) begin
        wr_pick_valid_q <= 1'b0;
      end
      wr_rsp_valid_q <= hbm_wr_rsp_valid_i;
      if (hbm_wr_rsp_valid_i) wr_rsp_q <= hbm_wr_rsp_i;
    end
  end

  assign wr_pick_valid_o = wr_pick_valid_q;
  assign wr_pick_o.trk = wr_pick_q.trk;
  assign wr_pick_o.hbm_addr = window_offset(wr_pick_q.hbm_addr, window_base_i);
  assign wr_answer_o = wr_rsp_valid_q ? (trk_vec_t'(1) << wr_rsp_q.id[SLOT_W-1:0]) : '0;
  assign wr_answer_error_o = wr_rsp_q.error;

  // READ COMPLETIONS
  // The picked completion waits in a register for the line buffer's read port, so the
  // port's choice does not follow the tracker search.
  logic     cpl_valid_q;
  cpl_req_t cpl_q;
  cpl_req_t cpl_pick;
  trk_vec_t cpl_grant;
  slot_t    cpl_trk;
  logic     cpl_load;

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_rd_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_cpl_ask_i),
      .gnt_o    (cpl_grant),
      .advance_i(cpl_load)
  );

  assign cpl_trk = slot_of(cpl_grant);
  assign cpl_pick.trk = hm_trk_t'(cpl_trk);
  assign cpl_pick.tag = tag_of(trk_tag_i, cpl_grant);
  assign cpl_pick.keep = |(cpl_grant & trk_devmem_i & ~trk_device_i);
  assign cpl_pick.zero = !(|(cpl_grant & trk_devmem_i));
  assign cpl_pick.addr = addr_of(trk_addr_i, cpl_grant);
  assign cpl_load = (|rd_cpl_ask_i) && (!cpl_valid_q || cpl_req_ready_i);
  assign rd_cpl_sent_o = cpl_load ? cpl_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else if (cpl_load) begin
      cpl_valid_q <= 1'b1;
      cpl_q <= cpl_pick;
    end else if (cpl_req_ready_i) begin
      cpl_valid_q <= 1'b0;
    end
  end

  assign cpl_req_valid_o = cpl_valid_q;
  assign cpl_req_o = cpl_q;

  // UNLOCKS
  // One unlock a cycle, sent after the write's HBM answer.
  logic     [BANKS-1:0] unlock_valid_q;
  trk_idx_t [BANKS-1:0] unlock_q;
  trk_vec_t             unlock_want;
  trk_vec_t             unlock_grant;
  logic                 unlock_load;
  logic     [BANKS-1:0] unlock_bank;
  trk_idx_t             unlock_lock;

  assign unlock_want = unlock_ask_i;

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_unlock_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (unlock_want),
      .gnt_o    (unlock_grant),
      .advance_i(unlock_load)
  );

  assign unlock_load   = |unlock_want;
  assign unlock_sent_o = unlock_grant;
  assign unlock_bank   = banks_of(trk_bank, unlock_grant);

  always_comb begin
    unlock_lock = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      unlock_lock = unlock_lock | (trk_lock_i[trk] & {$bits(trk_idx_t) {unlock_grant[trk]}});
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_unlock
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unlock_valid_q[bank] <= 1'b0;
        unlock_q[bank] <= '0;
      end else begin
        unlock_valid_q[bank] <= unlock_bank[bank];
        if (unlock_load) unlock_q[bank] <= unlock_lock;
      end
    end
  end

  assign ss_unlock_valid_o = unlock_valid_q;
  assign ss_unlock_o = unlock_q;

  // WRITE COMPLETIONS
  logic       wr_cpl_valid_q;
  hm_wr_cpl_t wr_cpl_q;
  slot_t      wr_cpl_trk_q;
  trk_vec_t   wr_cpl_want;
  trk_vec_t   wr_cpl_grant;
  slot_t      wr_cpl_trk;
  logic       wr_cpl_load;
  logic       wr_cpl_take;

  assign wr_cpl_want = wr_cpl_ask_i;

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_wr_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_cpl_want),
      .gnt_o    (wr_cpl_grant),
      .advance_i(wr_cpl_load)
  );

  assign wr_cpl_take = wr_cpl_valid_q && wr_cpl_ready_i;
  assign wr_cpl_load = (|wr_cpl_want) && (!wr_cpl_valid_q || wr_cpl_take);
  assign wr_cpl_trk = slot_of(wr_cpl_grant);
  assign wr_cpl_sent_o = wr_cpl_load ? wr_cpl_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cpl_valid_q <= 1'b0;
      wr_cpl_q <= '0;
      wr_cpl_trk_q <= '0;
    end else if (wr_cpl_load) begin
      wr_cpl_valid_q <= 1'b1;
      wr_cpl_q.tag   <= tag_of(trk_tag_i, wr_cpl_grant);
      wr_cpl_q.error <= |(wr_cpl_grant & trk_error_i);
      wr_cpl_trk_q   <= wr_cpl_trk;
    end else if (wr_cpl_take) begin
      wr_cpl_valid_q <= 1'b0;
    end
  end

  assign wr_cpl_valid_o = wr_cpl_valid_q;
  assign wr_cpl_o = wr_cpl_q;

  // ERROR EVENTS
  // Poisoned host writes queue here, and the engine accepts a write only with room. HBM
  // errors wait in their trackers. A failed HBM write is uncorrectable, while a poisoned or
  // failed HBM read is a poisoned input, as for a fill of the cache.
  err_event_t                              poison_in;
  err_event_t                              poison_head;
  logic                                    poison_valid;
  logic                                    poison_ready;
  logic       [$clog2(POISON_DEPTH+1)-1:0] poison_count;
  trk_vec_t                                log_grant;
  err_event_t                              log_event;
  logic       [         EVENT_SOURCES-1:0] event_want;
  logic       [         EVENT_SOURCES-1:0] event_grant;
  err_event_t                              err_q;

  always_comb begin
    poison_in = '0;
    poison_in.valid = 1'b1;
    poison_in.cls = ERR_POISON_IN;
    poison_in.src = ESRC_HOST;
    poison_in.addr = poison_addr_i;
  end

  hdc_fifo #(
      .T    (err_event_t),
      .DEPTH(POISON_DEPTH)
  ) u_poison_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (poison_valid_i),
      .in_ready_o (poison_room_o),
      .in_data_i  (poison_in),
      .out_valid_o(poison_valid),
      .out_ready_i(poison_ready),
      .out_data_o (poison_head),
      .count_o    (poison_count)
  );

  hdc_rr_arb_tree #(
      .N(TRACKERS)
  ) u_log_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (log_ask_i),
      .gnt_o    (log_grant),
      .advance_i(event_grant[2])
  );

  always_comb begin
    log_event = '0;
    log_event.valid = 1'b1;
    log_event.cls = |(log_grant & trk_write_i) ? ERR_UNCORRECTABLE : ERR_POISON_IN;
    log_event.src = ESRC_HOSTMEM;
    log_event.addr = addr_of(trk_addr_i, log_grant);
  end

  assign event_want = {|log_ask_i, poison_valid, buf_err_valid_i};

  hdc_rr_arb #(
      .N(EVENT_SOURCES)
  ) u_event_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (event_want),
      .gnt_o    (event_grant),
      .advance_i(|event_want)
  );

  assign buf_err_ready_o = event_grant[0];
  assign poison_ready = event_grant[1];
  assign logged_o = event_grant[2] ? log_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      unique case (1'b1)
        event_grant[0]: err_q <= buf_err_i;
        event_grant[1]: err_q <= poison_head;
        event_grant[2]: err_q <= log_event;
        default: err_q <= '0;
      endcase
    end
  end

  assign err_o = err_q;

  assign wr_cpl_done_o = wr_cpl_take;
  assign wr_cpl_done_trk_o = wr_cpl_trk_q;

  logic unused_count;
  assign unused_count = ^{poison_count, bias_offset};

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_STABLE(bias_stable_a, bias_req_valid_o, bias_req_ready_i, bias_req_o)
  `HDC_ASSERT_STABLE(hbm_rd_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd_o)
  `HDC_ASSERT_STABLE(wr_cpl_stable_a, wr_cpl_valid_o, wr_cpl_ready_i, wr_cpl_o)
  `HDC_ASSERT_STABLE(wr_pick_stable_a, wr_pick_valid_o, wr_pick_ready_i, wr_pick_o)
  `HDC_ASSERT_STABLE(cpl_req_stable_a, cpl_req_valid_o, cpl_req_ready_i, cpl_req_o)
  `HDC_ASSERT(wr_sent_once_a, $onehot0(wr_sent_o))
  `HDC_ASSERT(rd_cpl_sent_once_a, $onehot0(rd_cpl_sent_o))
  `HDC_ASSERT(logged_once_a, $onehot0(logged_o))
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_STABLE(ss_stable_a, ss_valid_o[bank], ss_ready_i[bank], ss_o[bank])
    `HDC_ASSERT(ss_out_limit_a, 32'(ss_out_q[bank]) <= STAGE_DEPTH)
    `HDC_ASSERT(ss_sent_held_a, ss_sent_q[bank] |-> (ss_valid_q[bank] && !ss_credit[bank]))
    `HDC_ASSERT_NEVER(stage_pop_unasked_a, stage_pop_i[bank] && (ss_out_q[bank] == '0))
  end
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_trk_checks
    `HDC_ASSERT_NEVER(ss_bank_stale_a, ss_ask_i[trk] && (trk_bank_q[trk] != trk_bank[trk]))
  end
  `HDC_ASSERT_NEVER(unlock_two_a, !$onehot0(ss_unlock_valid_o))
  `HDC_ASSERT_NEVER(poison_overflow_a, poison_valid_i && !poison_room_o)
  `HDC_ASSERT_KNOWN(valid_known_a, {hbm_rd_valid_o, wr_cpl_valid_o, bias_req_valid_o, ss_valid_o})
`endif

endmodule
