// Victim buffer grants in advance and the staging of victim data from the banks.

`include "hdc_assert.svh"

module hdc_victim_grant
  import hdc_pkg::*;
  import hdc_victim_pkg::*;
#(
    parameter  int unsigned BANKS   = 8,
    parameter  int unsigned DIRTY   = 16,
    parameter  int unsigned ENTRIES = 32,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Banks
    output vb_grant_t [BANKS-1:0] bank_dirty_grant_o,
    output vb_grant_t [BANKS-1:0] bank_notice_grant_o,
    input  logic      [BANKS-1:0] bank_alloc_valid_i,
    input  vb_alloc_t [BANKS-1:0] bank_alloc_i,
    input  logic      [BANKS-1:0] bank_data_valid_i,
    input  vb_data_t  [BANKS-1:0] bank_data_i,

    // Entry table
    input  logic [ENTRIES-1:0]              held_i,               // granted to a bank or allocated
    output logic                            dirty_take_o,         // free dirty entry granted
    output logic [ENTRY_W-1:0]              dirty_take_entry_o,
    output logic                            notice_take_o,
    output logic [ENTRY_W-1:0]              notice_take_entry_o,
    output logic [  BANKS-1:0][ENTRY_W-1:0] alloc_entry_o,

    // Data RAM write
    output logic                       stage_write_o,
    output logic         [ENTRY_W-1:0] stage_entry_o,
    output victim_word_t               stage_word_o
);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(vb_idx_t idx);
    return entry_t'(vb_entry_of(idx, DIRTY));
  endfunction

  function automatic vb_idx_t idx_of(entry_t entry);
    return vb_idx_of(32'(entry), DIRTY);
  endfunction

  // GRANTS IN ADVANCE
  // A bank gets a new dirty grant only once the data of its last dirty victim is in the RAM.
  // The bank's staging register then never holds two lines, because it cannot allocate again.
  logic   [BANKS-1:0] dirty_grant_valid_q;
  entry_t [BANKS-1:0] dirty_grant_q;
  logic   [BANKS-1:0] notice_grant_valid_q;
  entry_t [BANKS-1:0] notice_grant_q;
  logic   [BANKS-1:0] awaiting_data_q;

  logic   [BANKS-1:0] dirty_need;
  logic   [BANKS-1:0] notice_need;
  logic   [BANKS-1:0] dirty_refill;
  logic   [BANKS-1:0] notice_refill;
  entry_t             dirty_free;
  entry_t             notice_free;
  logic               dirty_free_found;
  logic               notice_free_found;

  always_comb begin
    dirty_free = '0;
    dirty_free_found = 1'b0;
    for (int entry = int'(DIRTY) - 1; entry >= 0; entry--) begin
      if (!held_i[entry]) begin
        dirty_free = entry_t'(entry);
        dirty_free_found = 1'b1;
      end
    end
    notice_free = '0;
    notice_free_found = 1'b0;
    for (int entry = int'(ENTRIES) - 1; entry >= int'(DIRTY); entry--) begin
      if (!held_i[entry]) begin
        notice_free = entry_t'(entry);
        notice_free_found = 1'b1;
      end
    end
  end

  assign dirty_need  = ~dirty_grant_valid_q & ~awaiting_data_q & {BANKS{dirty_free_found}};
  assign notice_need = ~notice_grant_valid_q & {BANKS{notice_free_found}};

  hdc_rr_arb #(
      .N(BANKS)
  ) u_dirty_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dirty_need),
      .gnt_o    (dirty_refill),
      .advance_i(|dirty_need)
  );

  hdc_rr_arb #(
      .N(BANKS)
  ) u_notice_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (notice_need),
      .gnt_o    (notice_refill),
      .advance_i(|notice_need)
  );

  // BANK ALLOCATIONS
  logic [BANKS-1:0] alloc_dirty;
  logic [BANKS-1:0] alloc_notice;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_alloc
    assign alloc_entry_o[bank] = entry_of(bank_alloc_i[bank].idx);
    assign alloc_dirty[bank] = bank_alloc_valid_i[bank] &&
                               (bank_alloc_i[bank].kind != VB_CLEAN_NOTICE);
    assign alloc_notice[bank] = bank_alloc_valid_i[bank] &&
                                (bank_alloc_i[bank].kind == VB_CLEAN_NOTICE);
  end

  // DATA STAGING
  // Every bank can deliver a line in the same cycle, and the RAM takes one write a cycle.
  logic        [BANKS-1:0] stage_valid_q;
  vb_data_t    [BANKS-1:0] stage_q;
  logic        [BANKS-1:0] stage_grant;
  vb_data_t                stage_winner;
  line_check_t             stage_check;

  hdc_rr_arb #(
      .N(BANKS)
  ) u_stage_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (stage_valid_q),
      .gnt_o    (stage_grant),
      .advance_i(stage_write_o)
  );

  assign stage_write_o = |stage_valid_q;

  always_comb begin
    stage_winner = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (stage_grant[bank]) stage_winner = stage_winner | stage_q[bank];
    end
  end

  assign stage_entry_o = entry_of(stage_winner.idx);

  hdc_line_pecc_enc u_encode (
      .data_i  (stage_winner.data),
      .poison_i(stage_winner.poison),
      .check_o (stage_check)
  );

  assign stage_word_o.poison = stage_winner.poison;
  assign stage_word_o.check  = stage_check;
  assign stage_word_o.data   = stage_winner.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= (stage_valid_q & ~stage_grant) | bank_data_valid_i;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_stage
    always_ff @(posedge clk_i) begin
      if (bank_data_valid_i[bank]) begin
        stage_q[bank] <= bank_data_i[bank];
      end
    end
  end

  // GRANT AND AWAITING REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_grant_valid_q  <= '0;
      dirty_grant_q        <= '0;
      notice_grant_valid_q <= '0;
      notice_grant_q       <= '0;
      awaiting_data_q      <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (dirty_refill[bank]) begin
          dirty_grant_valid_q[bank] <= 1'b1;
          dirty_grant_q[bank] <= dirty_free;
        end else if (alloc_dirty[bank]) begin
          dirty_grant_valid_q[bank] <= 1'b0;
        end
        if (notice_refill[bank]) begin
          notice_grant_valid_q[bank] <= 1'b1;
          notice_grant_q[bank] <= notice_free;
        end else if (alloc_notice[bank]) begin
          notice_grant_valid_q[bank] <= 1'b0;
        end
        if (alloc_dirty[bank]) begin
          awaiting_data_q[bank] <= 1'b1;
        end else if (stage_grant[bank]) begin
          awaiting_data_q[bank] <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_grant_out
    assign bank_dirty_grant_o[bank].valid = dirty_grant_valid_q[bank];
    assign bank_dirty_grant_o[bank].idx = idx_of(dirty_grant_q[bank]);
    assign bank_notice_grant_o[bank].valid = notice_grant_valid_q[bank];
    assign bank_notice_grant_o[bank].idx = idx_of(notice_grant_q[bank]);
  end

  assign dirty_take_o = |dirty_refill;
  assign dirty_take_entry_o = dirty_free;
  assign notice_take_o = |notice_refill;
  assign notice_take_entry_o = notice_free;

  // CHECKS
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_NEVER(alloc_dirty_without_grant_a,
                      alloc_dirty[bank] && (!dirty_grant_valid_q[bank] ||
                      (alloc_entry_o[bank] != dirty_grant_q[bank])))
    `HDC_ASSERT_NEVER(alloc_notice_without_grant_a,
                      alloc_notice[bank] && (!notice_grant_valid_q[bank] ||
                      (alloc_entry_o[bank] != notice_grant_q[bank])))
    `HDC_ASSERT_NEVER(alloc_kind_known_a,
                      bank_alloc_valid_i[bank] && (bank_alloc_i[bank].kind != VB_DIRTY_HOST) &&
                      (bank_alloc_i[bank].kind != VB_DIRTY_DEVICE) &&
                      (bank_alloc_i[bank].kind != VB_CLEAN_NOTICE))
    `HDC_ASSERT_NEVER(data_without_victim_a, bank_data_valid_i[bank] && !awaiting_data_q[bank])
    `HDC_ASSERT_NEVER(data_wrong_entry_a,
                      bank_data_valid_i[bank] && (32'(bank_data_i[bank].idx) >= DIRTY))
    `HDC_ASSERT_NEVER(stage_overrun_a,
                      bank_data_valid_i[bank] && stage_valid_q[bank] && !stage_grant[bank])
    `HDC_ASSERT_NEVER(grant_while_awaiting_a, dirty_refill[bank] && awaiting_data_q[bank])
  end
`endif

endmodule
