// Bias answers: response registers of the banks, the host memory engine and the flip sequencer.

`include "hdc_assert.svh"

module hdc_bias_answer
  import hdc_pkg::*;
  import hdc_flip_pkg::*;
#(
    parameter int unsigned BANKS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Hit in stage 2
    input logic                             hit_i,
    input lookup_client_e                   hit_client_i,
    input trk_id_t                          hit_tag_i,
    input logic                             hit_outside_i,  // host memory outside the window
    input table_word_t                      hit_word_i,
    input logic           [TABLE_BIT_W-1:0] hit_bit_i,

    // Waiter answered from its miss register
    input logic                             answer_i,
    input lookup_client_e                   answer_client_i,
    input trk_id_t                          answer_tag_i,
    input table_word_t                      answer_word_i,
    input logic           [TABLE_BIT_W-1:0] answer_bit_i,

    output logic        [BANKS-1:0] bank_rsp_valid_o,
    output bias_rsp_t   [BANKS-1:0] bank_rsp_o,
    output logic                    hm_rsp_valid_o,
    output bias_rsp_t               hm_rsp_o,
    output logic                    fetch_done_o,
    output table_word_t             fetch_word_o
);

  bias_rsp_t hit_rsp;
  bias_rsp_t answer_rsp;
  bank_id_t  hit_bank;
  bank_id_t  answer_bank;
  logic      hit_to_bank;
  logic      answer_to_bank;

  assign hit_rsp.tag = hit_tag_i;
  assign hit_rsp.bias = hit_outside_i ? BIAS_HOST : bias_e'(hit_word_i[hit_bit_i]);
  assign answer_rsp.tag = answer_tag_i;
  assign answer_rsp.bias = bias_e'(answer_word_i[answer_bit_i]);
  assign hit_bank = hit_tag_i[TRK_IDX_W+:BANK_W];
  assign answer_bank = answer_tag_i[TRK_IDX_W+:BANK_W];
  assign hit_to_bank = hit_i && (hit_client_i == LOOKUP_BANK);
  assign answer_to_bank = answer_i && (answer_client_i == LOOKUP_BANK);

  // BANKS
  logic      rsp_valid_q[BANKS];
  bias_rsp_t rsp_q      [BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_rsp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[bank] <= 1'b0;
        rsp_q[bank] <= '0;
      end else begin
        rsp_valid_q[bank] <= 1'b0;
        if (hit_to_bank && (hit_bank == bank_id_t'(bank))) begin
          rsp_valid_q[bank] <= 1'b1;
          rsp_q[bank] <= hit_rsp;
        end else if (answer_to_bank && (answer_bank == bank_id_t'(bank))) begin
          rsp_valid_q[bank] <= 1'b1;
          rsp_q[bank] <= answer_rsp;
        end
      end
    end

    assign bank_rsp_valid_o[bank] = rsp_valid_q[bank];
    assign bank_rsp_o[bank] = rsp_q[bank];
  end

  // HOST MEMORY ENGINE AND FLIP SEQUENCER
  logic        hm_rsp_valid_q;
  bias_rsp_t   hm_rsp_q;
  logic        fetch_done_q;
  table_word_t fetch_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hm_rsp_valid_q <= 1'b0;
      hm_rsp_q <= '0;
      fetch_done_q <= 1'b0;
      fetch_word_q <= '0;
    end else begin
      hm_rsp_valid_q <= 1'b0;
      fetch_done_q   <= 1'b0;
      if (hit_i && (hit_client_i == LOOKUP_HOST)) begin
        hm_rsp_valid_q <= 1'b1;
        hm_rsp_q <= hit_rsp;
      end else if (answer_i && (answer_client_i == LOOKUP_HOST)) begin
        hm_rsp_valid_q <= 1'b1;
        hm_rsp_q <= answer_rsp;
      end
      if (hit_i && (hit_client_i == LOOKUP_FLIP)) begin
        fetch_done_q <= 1'b1;
        fetch_word_q <= hit_word_i;
      end else if (answer_i && (answer_client_i == LOOKUP_FLIP)) begin
        fetch_done_q <= 1'b1;
        fetch_word_q <= answer_word_i;
      end
    end
  end

  assign hm_rsp_valid_o = hm_rsp_valid_q;
  assign hm_rsp_o = hm_rsp_q;
  assign fetch_done_o = fetch_done_q;
  assign fetch_word_o = fetch_word_q;

  // CHECKS
  `HDC_ASSERT_NEVER(
      two_answers_a,
      hit_i && answer_i && (hit_client_i == answer_client_i) && ((hit_client_i != LOOKUP_BANK) || (hit_bank == answer_bank)))
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, {bank_rsp_valid_o, hm_rsp_valid_o, fetch_done_o})

endmodule
