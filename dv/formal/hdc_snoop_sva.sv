// Protocol rules of the snoop engine as concurrent assertions, bound into every engine.

`include "hdc_assert.svh"

module hdc_snoop_sva
  import hdc_pkg::*;
  import hdc_snoop_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned SLOTS = CFG.snoop_credits,
    localparam int unsigned BANK_BITS = CFG.bank_bits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      snp_valid_i,
    input h2d_snp_t  snp_i,
    input logic      snp_free_o,
    input logic      rsp_valid_o,
    input logic      rsp_ready_i,
    input d2h_rsp_t  rsp_o,
    input logic      data_valid_o,
    input logic      data_ready_i,
    input d2h_data_t data_o,

    input logic          [BANKS-1:0] bank_snp_valid_o,
    input logic          [BANKS-1:0] bank_snp_ready_i,
    input bank_snp_req_t [BANKS-1:0] bank_snp_o,
    input logic          [BANKS-1:0] bank_rsp_valid_i,
    input bank_snp_rsp_t [BANKS-1:0] bank_rsp_i,
    input logic          [BANKS-1:0] bank_data_valid_i,
    input snp_data_t     [BANKS-1:0] bank_data_i,
    input logic          [BANKS-1:0] bank_release_valid_i,
    input trk_idx_t      [BANKS-1:0] bank_release_i,

    input logic        vb_snp_valid_o,
    input logic        vb_snp_ready_i,
    input vb_snp_req_t vb_snp_o,
    input logic        vb_rsp_valid_i,
    input vb_snp_rsp_t vb_rsp_i,
    input logic        vb_data_valid_i,
    input snp_data_t   vb_data_i,
    input logic        contain_i,

    input snoop_entry_t [SLOTS-1:0] entry_q,
    input snp_slot_t                rsp_slot_q,
    input snp_slot_t                data_slot
);

  localparam int unsigned TAGS = 1 << SNP_TAG_W;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [7:0] age_t;

  logic rsp_fire;
  logic data_fire;

  assign rsp_fire  = rsp_valid_o && rsp_ready_i;
  assign data_fire = data_valid_o && data_ready_i;

  // HOST VIEW OF EACH TAG
  logic [TAGS-1:0] live_q;
  logic [TAGS-1:0] rsp_got_q;
  logic [TAGS-1:0] fwd_q;
  logic [TAGS-1:0] data_got_q;
  logic [TAGS-1:0] done;
  logic [     5:0] owed_q;  // snoops complete at the host, credit not yet back
  age_t            owed_age_q;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      done[tag] = live_q[tag] && rsp_got_q[tag] && (!fwd_q[tag] || data_got_q[tag]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      rsp_got_q  <= '0;
      fwd_q      <= '0;
      data_got_q <= '0;
      owed_q     <= '0;
      owed_age_q <= '0;
    end else begin
      live_q <= live_q & ~done;
      if (snp_valid_i) begin
        live_q[snp_i.tag]     <= 1'b1;
        rsp_got_q[snp_i.tag]  <= 1'b0;
        fwd_q[snp_i.tag]      <= 1'b0;
        data_got_q[snp_i.tag] <= 1'b0;
      end
      if (rsp_fire) begin
        rsp_got_q[rsp_o.tag] <= 1'b1;
        fwd_q[rsp_o.tag]     <= rsp_forwards(rsp_o.op);
      end
      if (data_fire) data_got_q[snp_tag_t'(data_o.tag)] <= 1'b1;
      owed_q <= owed_q + 6'($countones(done)) - 6'(snp_free_o);
      owed_age_q <= (owed_q != '0 && !snp_free_o) ? owed_age_q + 8'd1 : '0;
    end
  end

  // POISON OF EACH SLOT
  // Containment raised while a line waits is applied by the link, so only the
  // poison a line arrives with is followed here.
  logic [SLOTS-1:0] poisoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (entry_q[slot].state == SLOT_FREE) poisoned_q[slot] <= 1'b0;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_data_valid_i[bank] && bank_data_i[bank].poison) poisoned_q[slot_t'(bank_data_i[bank].slot)] <= 1'b1;
      end
      if (vb_data_valid_i && vb_data_i.poison) poisoned_q[slot_t'(vb_data_i.slot)] <= 1'b1;
    end
  end

  // HP-X-02, HP-X-06: SNOOP data of a poisoned line leaves poisoned
  `HDC_ASSERT_NEVER(hp_x_02_snoop_poison_kept_a, data_fire && poisoned_q[slot_t'(data_slot)] && !data_o.poison)

  // UNIT ANSWERS OF EACH SLOT
  logic        [SLOTS-1:0] answered_q;
  d2h_rsp_op_e [SLOTS-1:0] answer_q;
  logic        [SLOTS-1:0] waiting_q;
  trk_idx_t    [SLOTS-1:0] wait_trk_q;

  function automatic logic released(logic [BANKS-1:0] valid, trk_idx_t [BANKS-1:0] idx,
                                    logic [BANK_BITS-1:0] bank, trk_idx_t trk);
    return valid[bank] && idx[bank] == trk;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      answer_q   <= '0;
      waiting_q  <= '0;
      wait_trk_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (entry_q[slot].state == SLOT_FREE) begin
          answered_q[slot] <= 1'b0;
          waiting_q[slot]  <= 1'b0;
        end
        if (waiting_q[slot] && released(bank_release_valid_i, bank_release_i,
                                        entry_q[slot].addr[BANK_BITS-1:0], wait_trk_q[slot])) begin
          waiting_q[slot] <= 1'b0;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rsp_valid_i[bank]) begin
          if (bank_rsp_i[bank].result == SNR_ANSWER) begin
            answered_q[slot_t'(bank_rsp_i[bank].slot)] <= 1'b1;
            answer_q[slot_t'(bank_rsp_i[bank].slot)]   <= bank_rsp_i[bank].rsp;
          end
          if (bank_rsp_i[bank].result == SNR_WAIT &&
              !released(bank_release_valid_i, bank_release_i, BANK_BITS'(bank), bank_rsp_i[bank].trk)) begin
            waiting_q[slot_t'(bank_rsp_i[bank].slot)]  <= 1'b1;
            wait_trk_q[slot_t'(bank_rsp_i[bank].slot)] <= bank_rsp_i[bank].trk;
          end
        end
      end
      if (vb_rsp_valid_i) begin
        answered_q[slot_t'(vb_rsp_i.slot)] <= 1'b1;
        answer_q[slot_t'(vb_rsp_i.slot)]   <= vb_rsp_i.rsp;
      end
    end
  end

  // TRANSITIONS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam snp_slot_t SLOT = snp_slot_t'(slot);
    logic [BANK_BITS-1:0] bank;
    logic cache_answer;
    logic victim_answer;
    logic wait_answer;
    logic any_answer;
    logic wake;
    logic sent;
    trk_idx_t answer_trk;

    assign bank = entry_q[slot].addr[BANK_BITS-1:0];
    assign any_answer = bank_rsp_valid_i[bank] && bank_rsp_i[bank].slot == SLOT;
    assign cache_answer = any_answer && bank_rsp_i[bank].result == SNR_ANSWER;
    assign victim_answer = any_answer && bank_rsp_i[bank].result == SNR_VICTIM;
    assign wait_answer = any_answer && bank_rsp_i[bank].result == SNR_WAIT;
    assign answer_trk = bank_rsp_i[bank].trk;
    assign wake = released(bank_release_valid_i, bank_release_i, bank, entry_q[slot].trk);
    assign sent = (entry_q[slot].rsp_sent || (rsp_fire && rsp_slot_q == SLOT)) &&
                  (!entry_q[slot].data || entry_q[slot].data_sent || (data_fire && data_slot == SLOT));

    // The previous cycle is held in registers rather than read through $past or |=>, because
    // in a generate loop Verilator 5.052 keeps one copy of that state, taken from slot 0.
    slot_state_e state_last_q;
    logic        cache_entry_last_q;  // the slot could be answered from the cache or the victim buffer
    logic        sent_last_q;
    logic        victim_answer_last_q;
    logic        any_answer_last_q;
    logic        wait_answer_last_q;
    trk_idx_t    answer_trk_last_q;
    logic        wake_last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_last_q         <= SLOT_FREE;
        cache_entry_last_q   <= 1'b0;
        sent_last_q          <= 1'b0;
        victim_answer_last_q <= 1'b0;
        any_answer_last_q    <= 1'b0;
        wait_answer_last_q   <= 1'b0;
        answer_trk_last_q    <= '0;
        wake_last_q          <= 1'b0;
      end else begin
        state_last_q         <= entry_q[slot].state;
        cache_entry_last_q   <= (entry_q[slot].state == SLOT_BANK && cache_answer) ||
                                (entry_q[slot].state == SLOT_VB && vb_rsp_valid_i && vb_rsp_i.slot == SLOT);
        sent_last_q          <= sent;
        victim_answer_last_q <= victim_answer;
        any_answer_last_q    <= any_answer;
        wait_answer_last_q   <= wait_answer;
        answer_trk_last_q    <= answer_trk;
        wake_last_q          <= wake;
      end
    end

    // HP-T-07: received, answered by a bank or the victim buffer, then freed after the last message
    `HDC_ASSERT_NEVER(hp_t_07_answer_entry_a,
                      state_last_q != SLOT_ANSWERED && entry_q[slot].state == SLOT_ANSWERED &&
                      !cache_entry_last_q)
    `HDC_ASSERT_NEVER(hp_t_07_free_entry_a,
                      state_last_q != SLOT_FREE && entry_q[slot].state == SLOT_FREE &&
                      !(state_last_q == SLOT_ANSWERED && sent_last_q))
    `HDC_ASSERT_NEVER(hp_t_07_victim_entry_a,
                      state_last_q != SLOT_VICTIM && entry_q[slot].state == SLOT_VICTIM &&
                      !(state_last_q == SLOT_BANK && victim_answer_last_q))
    `HDC_ASSERT_NEVER(hp_t_07_bank_exit_a,
                      state_last_q == SLOT_BANK && entry_q[slot].state != SLOT_BANK && !any_answer_last_q)

    // HP-L-08: a snoop waits only from a WAIT answer, on the tracker it names
    `HDC_ASSERT_NEVER(hp_l_08_park_entry_a,
                      state_last_q != SLOT_PARKED && entry_q[slot].state == SLOT_PARKED &&
                      !(state_last_q == SLOT_BANK && wait_answer_last_q &&
                        entry_q[slot].trk == answer_trk_last_q))

    // HP-T-10: every release of the tracker wakes the snoop, and nothing else does
    `HDC_ASSERT_NEVER(hp_t_10_wake_a,
                      state_last_q == SLOT_PARKED && wake_last_q && entry_q[slot].state != SLOT_ISSUE)
    `HDC_ASSERT_NEVER(hp_t_10_stay_parked_a,
                      state_last_q == SLOT_PARKED && !wake_last_q && entry_q[slot].state != SLOT_PARKED)

    // HP-E-12, HP-E-13: a snoop that waits is neither answered nor sent again before the release
    `HDC_ASSERT_NEVER(hp_e_12_answer_while_waiting_a, rsp_fire && rsp_slot_q == SLOT && waiting_q[slot])
    `HDC_ASSERT_NEVER(hp_e_12_issue_while_waiting_a,
                      bank_snp_valid_o[bank] && bank_snp_ready_i[bank] && bank_snp_o[bank].slot == SLOT &&
                      waiting_q[slot])

    // HP-E-09, HP-E-10: the response is the answer of the unit that holds the line
    `HDC_ASSERT_NEVER(hp_e_09_response_is_answer_a,
                      rsp_fire && rsp_slot_q == SLOT && !(answered_q[slot] && rsp_o.op == answer_q[slot]))
  end

  // ENABLES AND NOTHING LOST OR DUPLICATED
  // HP-E-01: each response once, for a live snoop
  `HDC_ASSERT_NEVER(hp_e_01_response_once_a, rsp_fire && !(live_q[rsp_o.tag] && !rsp_got_q[rsp_o.tag]))
  // HP-E-08: SNOOP data once for each forwarding response, never for another
  `HDC_ASSERT_NEVER(hp_e_08_data_once_a,
                    data_fire && !(data_o.kind == D2H_DATA_SNOOP && live_q[snp_tag_t'(data_o.tag)] &&
                                   !data_got_q[snp_tag_t'(data_o.tag)]))
  `HDC_ASSERT_NEVER(hp_e_08_data_of_forward_a,
                    data_fire && rsp_got_q[snp_tag_t'(data_o.tag)] && !fwd_q[snp_tag_t'(data_o.tag)])
  `HDC_ASSERT_NEVER(hp_e_08_forward_after_data_a,
                    rsp_fire && data_got_q[rsp_o.tag] && !rsp_forwards(rsp_o.op))
  `HDC_ASSERT_NEVER(hp_e_08_data_tag_a, data_fire && data_o.tag[REQ_TAG_W-1:SNP_TAG_W] != '0)
  // HP-T-07: each credit returns once, after the snoop's last message, within the bound
  `HDC_ASSERT_NEVER(hp_t_07_credit_once_a, snp_free_o && owed_q == '0)
  `HDC_ASSERT_NEVER(hp_t_07_credit_bound_a, owed_age_q >= age_t'(SLOTS + 2))

endmodule
