// Snoop engine: host snoops into the banks, parking, responses and snoop data.

`include "hdc_assert.svh"

module hdc_snoop
  import hdc_pkg::*;
  import hdc_snoop_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Host link: snoops in, credits back, responses and data out
    input  logic      snp_valid_i,
    input  h2d_snp_t  snp_i,
    output logic      snp_free_o,    // one snoop answered in full, its credit returns
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output d2h_rsp_t  rsp_o,
    output logic      data_valid_o,
    input  logic      data_ready_i,
    output d2h_data_t data_o,

    // Banks
    output logic          [BANKS-1:0] bank_snp_valid_o,
    input  logic          [BANKS-1:0] bank_snp_ready_i,
    output bank_snp_req_t [BANKS-1:0] bank_snp_o,
    input  logic          [BANKS-1:0] bank_rsp_valid_i,
    input  bank_snp_rsp_t [BANKS-1:0] bank_rsp_i,
    input  logic          [BANKS-1:0] bank_data_valid_i,
    input  snp_data_t     [BANKS-1:0] bank_data_i,
    input  logic          [BANKS-1:0] bank_release_valid_i,
    input  trk_idx_t      [BANKS-1:0] bank_release_i,

    // Victim buffer
    output logic        vb_snp_valid_o,
    input  logic        vb_snp_ready_i,
    output vb_snp_req_t vb_snp_o,
    input  logic        vb_rsp_valid_i,
    input  vb_snp_rsp_t vb_rsp_i,
    input  logic        vb_data_valid_i,
    input  snp_data_t   vb_data_i,

    output err_event_t err_o
);

  localparam int unsigned SLOTS = CFG.snoop_credits;
  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned STAGE_DEPTH = 2;  // snoops in flight per bank and in the victim buffer
  localparam int unsigned OWED_W = $clog2(SLOTS + 1);
  localparam int unsigned SLOT_SEL_W = $clog2(SLOTS);

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [BANK_BITS-1:0] bank_sel_t;  // bank of this build
  typedef logic [SLOT_SEL_W-1:0] slot_sel_t;  // slot of this build

  snoop_entry_t [SLOTS-1:0] entry_q;
  bank_sel_t    [SLOTS-1:0] slot_bank;
  snp_tag_t     [SLOTS-1:0] slot_tag;
  line_addr_t   [SLOTS-1:0] slot_addr;

  logic         [SLOTS-1:0] slot_woken;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_fields
    assign slot_bank[slot]  = entry_q[slot].addr[BANK_BITS-1:0];
    assign slot_tag[slot]   = entry_q[slot].tag;
    assign slot_addr[slot]  = entry_q[slot].addr;
    assign slot_woken[slot] = entry_q[slot].woken;
  end

  // Woken entries go ahead of the others at the bank issue, the response
  // register and the data buffer read, so that a snoop released by an
  // install does not queue behind the new snoops of its bank. Each pick sees
  // only the woken requests while there are any.

  // ARRIVAL
  // The link holds the snoop for a cycle and the table for another, so a snoop reaches its
  // bank at least two cycles after a GO of the same cycle reaches it (HP-E-14).
  // The slot for the next snoop is picked a cycle ahead. A slot freed in a cycle is seen
  // by the pick of the next, before its credit can bring a snoop back.
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] arrive_pick_q;  // lowest free slot, one-hot
  logic [SLOTS-1:0] pick_left;
  logic [SLOTS-1:0] pick_below;
  logic             arrive_found;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_free
    assign slot_free[slot] = (entry_q[slot].state == SLOT_FREE);
  end

  // Lowest of the slots left, by a prefix OR in log steps
  always_comb begin
    pick_left  = slot_free & ~(snp_valid_i ? arrive_pick_q : '0);
    pick_below = pick_left << 1;
    for (int unsigned step = 1; step < SLOTS; step = step * 2) begin
      pick_below = pick_below | (pick_below << step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_pick_q <= (SLOTS)'(1);
    end else begin
      arrive_pick_q <= pick_left & ~pick_below;
    end
  end

  assign arrive_found = |arrive_pick_q;

  // BANK ISSUE
  // A two-place queue per bank holds the snoops presented to it, so that the bank's ready
  // only moves the queue and one snoop a cycle still goes in. A bank is given a snoop only
  // while the data buffer has a staging place for its answer.
  localparam int unsigned ISSUE_DEPTH = 2;

  logic          [BANKS-1:0][SLOTS-1:0] issue_want;
  logic          [BANKS-1:0][SLOTS-1:0] issue_woken;
  logic          [BANKS-1:0]            issue_woken_any;
  logic          [BANKS-1:0][SLOTS-1:0] issue_grant;
  logic          [BANKS-1:0]            issue_load;
  logic          [BANKS-1:0]            issue_room;
  logic          [BANKS-1:0][      1:0] issue_count;
  logic          [BANKS-1:0]            bank_room;
  bank_snp_req_t [BANKS-1:0]            issue_in;
  snp_slot_t     [BANKS-1:0]            issue_slot;
  logic          [SLOTS-1:0]            slot_issued;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_issue
    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_want
      assign issue_want[bank][slot] = (entry_q[slot].state == SLOT_ISSUE) &&
                                      (slot_bank[slot] == bank_sel_t'(bank));
    end

    assign issue_woken[bank] = issue_want[bank] & slot_woken;
    assign issue_woken_any[bank] = |issue_woken[bank];

    hdc_rr_arb #(
        .N(SLOTS)
    ) u_issue_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (issue_woken_any[bank] ? issue_woken[bank] : issue_want[bank]),
        .gnt_o    (issue_grant[bank]),
        .advance_i(issue_load[bank])
    );

    always_comb begin
      issue_slot[bank] = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (issue_grant[bank][slot]) issue_slot[bank] = issue_slot[bank] | snp_slot_t'(slot);
      end
    end

    assign issue_load[bank] = (|issue_want[bank]) && bank_room[bank] && issue_room[bank];
    assign issue_in[bank].slot = issue_slot[bank];
    assign issue_in[bank].op = entry_q[slot_sel_t'(issue_slot[bank])].op;
    assign issue_in[bank].addr = entry_q[slot_sel_t'(issue_slot[bank])].addr;

    hdc_fifo #(
        .T    (bank_snp_req_t),
        .DEPTH(ISSUE_DEPTH)
    ) u_issue_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (issue_load[bank]),
        .in_ready_o (issue_room[bank]),
        .in_data_i  (issue_in[bank]),
        .out_valid_o(bank_snp_valid_o[bank]),
        .out_ready_i(bank_snp_ready_i[bank]),
        .out_data_o (bank_snp_o[bank]),
        .count_o    (issue_count[bank])
    );
  end

  // The queue's own ready stands in for its count
  logic unused_issue_count;
  assign unused_issue_count = ^issue_count;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_issued
    assign slot_issued[slot] = issue_load[slot_bank[slot]] && issue_grant[slot_bank[slot]][slot];
  end

  // BANK ANSWERS
  logic [BANKS-1:0] bank_no_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_no_data
    assign bank_no_data[bank] = bank_rsp_valid_i[bank] &&
        !((bank_rsp_i[bank].result == SNR_ANSWER) && bank_rsp_i[bank].data);
  end

  // VICTIM BUFFER ISSUE
  logic        [SLOTS-1:0] vb_want;
  logic        [SLOTS-1:0] vb_grant;
  logic                    vb_load;
  logic                    vb_room;
  logic                    vb_valid_q;
  vb_snp_req_t             vb_q;
  snp_slot_t               vb_slot;
  logic                    vb_no_data;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_vb_want
    assign vb_want[slot] = (entry_q[slot].state == SLOT_VICTIM);
  end

  hdc_rr_arb #(
      .N(SLOTS)
  ) u_vb_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (vb_want),
      .gnt_o    (vb_grant),
      .advance_i(vb_load)
  );

  always_comb begin
    vb_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (vb_grant[slot]) vb_slot = vb_slot | snp_slot_t'(slot);
    end
  end

  assign vb_load = (|vb_want) && vb_room && (!vb_valid_q || vb_snp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_valid_q <= 1'b0;
      vb_q <= '0;
    end else if (vb_load) begin
      vb_valid_q <= 1'b1;
      vb_q.slot <= vb_slot;
      vb_q.op <= entry_q[slot_sel_t'(vb_slot)].op;
      vb_q.idx <= entry_q[slot_sel_t'(vb_slot)].vb;
      vb_q.addr <= entry_q[slot_sel_t'(vb_slot)].addr;
    end else if (vb_snp_ready_i) begin
      vb_valid_q <= 1'b0;
    end
  end

  assign vb_snp_valid_o = vb_valid_q;
  assign vb_snp_o = vb_q;
  assign vb_no_data = vb_rsp_valid_i && !vb_rsp_i.data;

  // RESPONSES TO THE LINK
  logic      [SLOTS-1:0] rsp_want;
  logic      [SLOTS-1:0] rsp_woken;
  logic                  rsp_woken_any;
  logic      [SLOTS-1:0] rsp_grant;
  logic                  rsp_load;
  logic                  rsp_fire;
  logic                  rsp_valid_q;
  d2h_rsp_t              rsp_q;
  snp_slot_t             rsp_slot_q;
  snp_slot_t             rsp_pick;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_rsp_want
    assign rsp_want[slot] = (entry_q[slot].state == SLOT_ANSWERED) && !entry_q[slot].rsp_queued;
  end

  assign rsp_woken = rsp_want & slot_woken;
  assign rsp_woken_any = |rsp_woken;

  hdc_rr_arb #(
      .N(SLOTS)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsp_woken_any ? rsp_woken : rsp_want),
      .gnt_o    (rsp_grant),
      .advance_i(rsp_load)
  );

  always_comb begin
    rsp_pick = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (rsp_grant[slot]) rsp_pick = rsp_pick | snp_slot_t'(slot);
    end
  end

  assign rsp_fire = rsp_valid_q && rsp_ready_i;
  assign rsp_load = (|rsp_want) && (!rsp_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      rsp_slot_q <= '0;
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
      rsp_q.op <= entry_q[slot_sel_t'(rsp_pick)].rsp;
      rsp_q.tag <= entry_q[slot_sel_t'(rsp_pick)].tag;
      rsp_slot_q <= rsp_pick;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // SNOOP DATA
  logic      [SLOTS-1:0] read_want;
  logic      [SLOTS-1:0] read_first;
  logic                  write_valid;
  snp_slot_t             write_slot;
  logic                  read_issue;
  snp_slot_t             read_slot;
  snp_slot_t             data_slot;
  logic                  data_fire;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_read_want
    assign read_want[slot] = entry_q[slot].data_here && !entry_q[slot].data_read;
  end

  // The buffer's pick is inside it, so woken lines are put first by masking
  assign read_first = (|(read_want & slot_woken)) ? (read_want & slot_woken) : read_want;

  hdc_snoop_data #(
      .BANKS      (BANKS),
      .SLOTS      (SLOTS),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .contain_i        (contain_i),
      .bank_data_valid_i(bank_data_valid_i),
      .bank_data_i      (bank_data_i),
      .vb_data_valid_i  (vb_data_valid_i),
      .vb_data_i        (vb_data_i),
      .bank_issue_i     (issue_load),
      .bank_no_data_i   (bank_no_data),
      .bank_room_o      (bank_room),
      .vb_issue_i       (vb_load),
      .vb_no_data_i     (vb_no_data),
      .vb_room_o        (vb_room),
      .write_valid_o    (write_valid),
      .write_slot_o     (write_slot),
      .read_want_i      (read_first),
      .read_issue_o     (read_issue),
      .read_slot_o      (read_slot),
      .tag_i            (slot_tag),
      .addr_i           (slot_addr),
      .data_valid_o     (data_valid_o),
      .data_ready_i     (data_ready_i),
      .data_o           (data_o),
      .data_slot_o      (data_slot),
      .err_o            (err_o)
  );

  assign data_fire = data_valid_o && data_ready_i;

  // TABLE
  logic [SLOTS-1:0] complete;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    logic          arrive;
    logic          bank_hit;
    bank_snp_rsp_t bank_answer;
    logic          wake;
    logic          wake_on_answer;
    logic          vb_hit;
    logic          rsp_sent_now;
    logic          data_sent_now;

    assign arrive = snp_valid_i && arrive_pick_q[slot];
    assign bank_answer = bank_rsp_i[slot_bank[slot]];
    assign bank_hit = bank_rsp_valid_i[slot_bank[slot]] && (bank_answer.slot == snp_slot_t'(slot));
    assign wake = bank_release_valid_i[slot_bank[slot]] &&
                  (bank_release_i[slot_bank[slot]] == entry_q[slot].trk);
    assign wake_on_answer = bank_release_valid_i[slot_bank[slot]] &&
                            (bank_release_i[slot_bank[slot]] == bank_answer.trk);
    assign vb_hit = vb_rsp_valid_i && (vb_rsp_i.slot == snp_slot_t'(slot));
    assign rsp_sent_now = entry_q[slot].rsp_sent || (rsp_fire && (rsp_slot_q == snp_slot_t'(slot)));
    assign data_sent_now = !entry_q[slot].data || entry_q[slot].data_sent ||
                           (data_fire && (data_slot == snp_slot_t'(slot)));
    assign complete[slot] = (entry_q[slot].state == SLOT_ANSWERED) && rsp_sent_now && data_sent_now;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[slot] <= '0;
      end else begin
        // Response and data progress, overridden when the slot frees
        if (rsp_load && rsp_grant[slot]) entry_q[slot].rsp_queued <= 1'b1;
        if (rsp_fire && (rsp_slot_q == snp_slot_t'(slot))) entry_q[slot].rsp_sent <= 1'b1;
        if (write_valid && (write_slot == snp_slot_t'(slot))) entry_q[slot].data_here <= 1'b1;
        if (read_issue && (read_slot == snp_slot_t'(slot))) entry_q[slot].data_read <= 1'b1;
        if (data_fire && (data_slot == snp_slot_t'(slot))) entry_q[slot].data_sent <= 1'b1;

        // Moves between states
        unique case (entry_q[slot].state)
          SLOT_FREE: begin
            if (arrive) begin
              entry_q[slot] <= '0;
              entry_q[slot].state <= SLOT_ISSUE;
              entry_q[slot].op <= snp_i.op;
              entry_q[slot].tag <= snp_i.tag;
              entry_q[slot].addr <= snp_i.addr;
            end
          end
          SLOT_ISSUE: begin
            if (slot_issued[slot]) entry_q[slot].state <= SLOT_BANK;
          end
          SLOT_BANK: begin
            if (bank_hit) begin
              unique case (bank_answer.result)
                SNR_ANSWER: begin
                  entry_q[slot].state <= SLOT_ANSWERED;
                  entry_q[slot].rsp   <= bank_answer.rsp;
                  entry_q[slot].data  <= bank_answer.data;
                end
                SNR_VICTIM: begin
                  entry_q[slot].state <= SLOT_VICTIM;
                  entry_q[slot].vb    <= bank_answer.vb;
                end
                SNR_WAIT: begin
                  entry_q[slot].state <= wake_on_answer ? SLOT_ISSUE : SLOT_PARKED;
                  entry_q[slot].trk   <= bank_answer.trk;
                  if (wake_on_answer) entry_q[slot].woken <= 1'b1;
                end
                default: begin
                  entry_q[slot].state <= SLOT_ISSUE;
                end
              endcase
            end
          end
          SLOT_PARKED: begin
            if (wake) begin
              entry_q[slot].state <= SLOT_ISSUE;
              entry_q[slot].woken <= 1'b1;
            end
          end
          SLOT_VICTIM: begin
            if (vb_load && vb_grant[slot]) entry_q[slot].state <= SLOT_VB;
          end
          SLOT_VB: begin
            if (vb_hit) begin
              entry_q[slot].state <= SLOT_ANSWERED;
              entry_q[slot].rsp   <= vb_rsp_i.rsp;
              entry_q[slot].data  <= vb_rsp_i.data;
            end
          end
          SLOT_ANSWERED: begin
            if (complete[slot]) entry_q[slot] <= '0;
          end
          default: begin
            entry_q[slot].state <= SLOT_FREE;
          end
        endcase

      end
    end
  end

  // CREDITS BACK TO THE LINK
  // A response and a line of two different snoops can finish in one cycle, and the link takes
  // one free pulse a cycle, so frees are counted and returned one at a time. The frees are
  // registered before the count, to keep the link's ready off the adder.
  logic  free_by_rsp;
  logic  free_by_data;
  logic  free_rsp_q;
  logic  free_data_q;
  owed_t owed_q;

  assign free_by_rsp = rsp_fire && complete[slot_sel_t'(rsp_slot_q)];
  assign free_by_data = data_fire && complete[slot_sel_t'(data_slot)] &&
                        !(free_by_rsp && (rsp_slot_q == data_slot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_rsp_q  <= 1'b0;
      free_data_q <= 1'b0;
      owed_q      <= '0;
    end else begin
      free_rsp_q  <= free_by_rsp;
      free_data_q <= free_by_data;
      owed_q      <= owed_q + owed_t'(free_rsp_q) + owed_t'(free_data_q) - owed_t'(owed_q != '0);
    end
  end

  assign snp_free_o = (owed_q != '0);

  // CHECKS
`ifndef SYNTHESIS
  // Snoops the link has passed and not yet freed
  owed_t held_q;
  owed_t slots_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + owed_t'(snp_valid_i) - owed_t'(snp_free_o);
    end
  end

  assign slots_used = owed_t'($countones(~slot_free));

  `HDC_ASSERT(slot_count_a,
              32'(held_q) == 32'(slots_used) + 32'(owed_q) + 32'(free_rsp_q) + 32'(free_data_q))
  `HDC_ASSERT(arrive_pick_a, $onehot0(arrive_pick_q) && ((arrive_pick_q & ~slot_free) == '0))
  `HDC_ASSERT(slot_limit_a, 32'(held_q) <= SLOTS)
  `HDC_ASSERT_NEVER(arrive_table_full_a, snp_valid_i && !arrive_found)
  `HDC_ASSERT(free_count_a, 32'(free_by_rsp) + 32'(free_by_data) == $countones(complete))

  // Host duties: one snoop per line, snoop tags not reused (HP-E-20)
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_host_checks
    `HDC_ASSERT_NEVER(host_two_snoops_one_line_a,
                      snp_valid_i && !slot_free[slot] && (entry_q[slot].addr == snp_i.addr))
    `HDC_ASSERT_NEVER(host_snoop_tag_reused_a,
                      snp_valid_i && !slot_free[slot] && (entry_q[slot].tag == snp_i.tag))
  end

  // Bank answers and the parking table
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_STABLE(bank_snp_stable_a, bank_snp_valid_o[bank], bank_snp_ready_i[bank],
                       bank_snp_o[bank])
    `HDC_ASSERT_NEVER(
        issue_not_in_bank_a,
        bank_snp_valid_o[bank] && (entry_q[slot_sel_t'(bank_snp_o[bank].slot)].state != SLOT_BANK))
    `HDC_ASSERT_NEVER(answer_not_in_bank_a,
                      bank_rsp_valid_i[bank] && ((entry_q[slot_sel_t'(bank_rsp_i[bank].slot)].state != SLOT_BANK) ||
        (slot_bank[slot_sel_t'(bank_rsp_i[bank].slot)] != bank_sel_t'(bank))))
    `HDC_ASSERT_NEVER(answer_while_presented_a,
                      bank_rsp_valid_i[bank] && bank_snp_valid_o[bank] &&
                      (bank_snp_o[bank].slot == bank_rsp_i[bank].slot))
    `HDC_ASSERT_NEVER(data_not_expected_a,
                      bank_data_valid_i[bank] &&
        !((entry_q[slot_sel_t'(bank_data_i[bank].slot)].state == SLOT_ANSWERED) &&
          entry_q[slot_sel_t'(bank_data_i[bank].slot)].data) &&
        !(bank_rsp_valid_i[bank] && (bank_rsp_i[bank].slot == bank_data_i[bank].slot) &&
          (bank_rsp_i[bank].result == SNR_ANSWER) && bank_rsp_i[bank].data))
    `HDC_ASSERT_NEVER(answer_forward_mismatch_a,
                      bank_rsp_valid_i[bank] && (bank_rsp_i[bank].result == SNR_ANSWER) &&
        (bank_rsp_i[bank].data != rsp_forwards(
                      bank_rsp_i[bank].rsp)))
    `HDC_ASSERT_NEVER(answer_bad_op_a,
                      bank_rsp_valid_i[bank] && (bank_rsp_i[bank].result == SNR_ANSWER) &&
                      (bank_rsp_i[bank].rsp == RSP_S_FWD_M))
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_checks
    `HDC_ASSERT_KNOWN(state_known_a, entry_q[slot].state)
    `HDC_ASSERT_NEVER(state_unknown_value_a, entry_q[slot].state > SLOT_ANSWERED)
    `HDC_ASSERT_NEVER(parked_slot_presented_a,
                      (entry_q[slot].state == SLOT_PARKED) && bank_snp_valid_o[slot_bank[slot]] &&
                      (bank_snp_o[slot_bank[slot]].slot == snp_slot_t'(slot)))
    `HDC_ASSERT_NEVER(data_without_forward_a, entry_q[slot].data_here && !entry_q[slot].data)
    `HDC_ASSERT_NEVER(progress_while_unanswered_a,
                      (entry_q[slot].state != SLOT_ANSWERED) &&
                      (entry_q[slot].rsp_queued || entry_q[slot].data_here))
  end

  // One response and at most one line per snoop
  `HDC_ASSERT_NEVER(rsp_twice_a, rsp_fire && entry_q[slot_sel_t'(rsp_slot_q)].rsp_sent)
  `HDC_ASSERT_NEVER(rsp_of_idle_slot_a,
                    rsp_valid_q && (entry_q[slot_sel_t'(rsp_slot_q)].state != SLOT_ANSWERED))
  `HDC_ASSERT_NEVER(data_twice_a, data_fire && entry_q[slot_sel_t'(data_slot)].data_sent)
  `HDC_ASSERT_NEVER(
      data_of_silent_rsp_a,
      data_fire && (!entry_q[slot_sel_t'(data_slot)].data || !entry_q[slot_sel_t'(data_slot)].data_read))
  `HDC_ASSERT_NEVER(write_twice_a, write_valid && entry_q[slot_sel_t'(write_slot)].data_here)
  `HDC_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `HDC_ASSERT_STABLE(vb_stable_a, vb_snp_valid_o, vb_snp_ready_i, vb_snp_o)
  `HDC_ASSERT_NEVER(vb_answer_unexpected_a,
                    vb_rsp_valid_i && (entry_q[slot_sel_t'(vb_rsp_i.slot)].state != SLOT_VB))
  `HDC_ASSERT_NEVER(vb_answer_bad_op_a, vb_rsp_valid_i && (vb_rsp_i.data != rsp_forwards(
                    vb_rsp_i.rsp)))
  `HDC_ASSERT_NEVER(
      vb_data_unexpected_a,
      vb_data_valid_i && !((entry_q[slot_sel_t'(vb_data_i.slot)].state == SLOT_ANSWERED) && entry_q[slot_sel_t'(vb_data_i.slot)].data) && !(vb_rsp_valid_i && vb_rsp_i.data && (vb_rsp_i.slot == vb_data_i.slot)))
  `HDC_ASSERT_KNOWN(valid_known_a, {snp_free_o, rsp_valid_o, data_valid_o, bank_snp_valid_o,
                                    vb_snp_valid_o})

  `HDC_COVER(table_full_c, slot_free == '0)
  `HDC_COVER(two_frees_c, free_by_rsp && free_by_data)

  // Install to last message (HP-T-08)
  // A woken snoop counts the cycles in which the link takes both a response
  // and a line, up to its last message, and must stay below 64 counted from
  // the install or write. The engine sees the release pulse and not the
  // install, so the count starts at the longest lag of an urgent pulse, which
  // the tracker slice holds with urgent_lag_a. The unit testbench's banks
  // answer as late as it likes, so it leaves the bound out with
  // HDC_SNOOP_MODEL_BANKS.
  localparam int unsigned WAKE_BOUND = 64;
  localparam int unsigned RELEASE_LAG = 4;
  localparam int unsigned WAKE_AGE_W = 8;

  typedef logic [WAKE_AGE_W-1:0] wake_age_t;

  logic                    woken_q         [SLOTS];
  wake_age_t               wake_age_q      [SLOTS];
  wake_age_t               wake_age_most;
  wake_age_t               wake_age_most_q;
  logic        [SLOTS-1:0] woken_now;
  int unsigned             woken_count_q;
  logic                    link_takes;

  assign link_takes = rsp_ready_i && data_ready_i;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_wake
    assign woken_now[slot] = (entry_q[slot].state == SLOT_PARKED && gen_slot[slot].wake) ||
                             (entry_q[slot].state == SLOT_BANK && gen_slot[slot].bank_hit &&
                              gen_slot[slot].bank_answer.result == SNR_WAIT &&
                              gen_slot[slot].wake_on_answer);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        woken_q[slot] <= 1'b0;
        wake_age_q[slot] <= '0;
      end else if (entry_q[slot].state == SLOT_FREE) begin
        woken_q[slot] <= 1'b0;
      end else if (woken_now[slot]) begin
        woken_q[slot] <= 1'b1;
        wake_age_q[slot] <= wake_age_t'(RELEASE_LAG);
      end else if (entry_q[slot].state == SLOT_PARKED) begin
        woken_q[slot] <= 1'b0;
      end else if (woken_q[slot] && link_takes && wake_age_q[slot] != '1) begin
        wake_age_q[slot] <= wake_age_q[slot] + wake_age_t'(1);
      end
    end

`ifndef HDC_SNOOP_MODEL_BANKS
    `HDC_ASSERT_NEVER(hp_t_08_wake_bound_a,
                      woken_q[slot] && wake_age_q[slot] >= wake_age_t'(WAKE_BOUND))
`endif
  end

  // Longest count seen, printed at the end of a run
  always_comb begin
    wake_age_most = wake_age_most_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (woken_q[slot] && wake_age_q[slot] > wake_age_most) wake_age_most = wake_age_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_age_most_q <= '0;
      woken_count_q   <= 0;
    end else begin
      wake_age_most_q <= wake_age_most;
      woken_count_q   <= woken_count_q + $countones(woken_now);
    end
  end

  final begin
    $display("%m: %0d snoops woken, longest install to last message %0d cycles, bound %0d",
             woken_count_q, wake_age_most_q, WAKE_BOUND);
  end
`endif

  `HDC_ASSERT_INIT(slot_count_init_a, SLOTS >= 2 && SLOTS <= (1 << SNP_SLOT_W))
  `HDC_ASSERT_INIT(bank_count_init_a, BANKS == (1 << BANK_BITS))

endmodule
