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
    input logic           hit_i,
    input lookup_client_e hit_client_i,
    input trk_id_t        hit_tag_i,
    input bias_e          hit_bias_i,
    input table_word_t    hit_word_i,    // for a flip's fetch

    // Waiter answered from its miss register, its bit taken out ahead of the choice
    input logic           answer_i,
    input lookup_client_e answer_client_i,
    input trk_id_t        answer_tag_i,
    input bias_e          answer_bias_i,
    input table_word_t    answer_word_i,      // word a flip's fetch waits on
    input logic           answer_word_load_i,

    output logic        [BANKS-1:0] bank_rsp_valid_o,
    output bias_rsp_t   [BANKS-1:0] bank_rsp_o,
    output logic                    hm_rsp_valid_o,
    output bias_rsp_t               hm_rsp_o,
    output logic                    fetch_done_o,
    output table_word_t             fetch_word_o
);

  // ANSWER REGISTERS
  // A hit and a waiter's answer are registered as they are, and their client is decoded from
  // the registers. Stage 2's hit decision then drives two valid flops rather than the enables
  // of every client's response register.
  bias_rsp_t      hit_rsp;
  bias_rsp_t      answer_rsp;
  logic           hit_valid_q;
  lookup_client_e hit_client_q;
  bias_rsp_t      hit_rsp_q;
  table_word_t    hit_word_q;
  logic           answer_valid_q;
  lookup_client_e answer_client_q;
  bias_rsp_t      answer_rsp_q;
  table_word_t    answer_word_q;

  assign hit_rsp.tag = hit_tag_i;
  assign hit_rsp.bias = hit_bias_i;
  assign answer_rsp.tag = answer_tag_i;
  assign answer_rsp.bias = answer_bias_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= 1'b0;
      hit_client_q <= LOOKUP_BANK;
      answer_valid_q <= 1'b0;
      answer_client_q <= LOOKUP_BANK;
    end else begin
      hit_valid_q <= hit_i;
      hit_client_q <= hit_client_i;
      answer_valid_q <= answer_i;
      answer_client_q <= answer_client_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hit_rsp_q <= hit_rsp;
    answer_rsp_q <= answer_rsp;
    if (hit_client_i == LOOKUP_FLIP) hit_word_q <= hit_word_i;
    if (answer_word_load_i) answer_word_q <= answer_word_i;
  end

  // BANKS
  bank_id_t hit_bank;
  bank_id_t answer_bank;

  assign hit_bank = hit_rsp_q.tag[TRK_IDX_W+:BANK_W];
  assign answer_bank = answer_rsp_q.tag[TRK_IDX_W+:BANK_W];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_rsp
    logic hit_here;
    logic answer_here;

    assign hit_here = hit_valid_q && (hit_client_q == LOOKUP_BANK) &&
        (hit_bank == bank_id_t'(bank));
    assign answer_here = answer_valid_q && (answer_client_q == LOOKUP_BANK) &&
        (answer_bank == bank_id_t'(bank));
    assign bank_rsp_valid_o[bank] = hit_here || answer_here;
    assign bank_rsp_o[bank] = hit_here ? hit_rsp_q : answer_rsp_q;
  end

  // HOST MEMORY ENGINE AND FLIP SEQUENCER
  logic hit_host;
  logic hit_flip;
  logic answer_host;
  logic answer_flip;

  assign hit_host = hit_valid_q && (hit_client_q == LOOKUP_HOST);
  assign hit_flip = hit_valid_q && (hit_client_q == LOOKUP_FLIP);
  assign answer_host = answer_valid_q && (answer_client_q == LOOKUP_HOST);
  assign answer_flip = answer_valid_q && (answer_client_q == LOOKUP_FLIP);

  assign hm_rsp_valid_o = hit_host || answer_host;
  assign hm_rsp_o = hit_host ? hit_rsp_q : answer_rsp_q;
  assign fetch_done_o = hit_flip || answer_flip;
  assign fetch_word_o = hit_flip ? hit_word_q : answer_word_q;

  // CHECKS
  `HDC_ASSERT_NEVER(
      two_answers_a,
      hit_i && answer_i && (hit_client_i == answer_client_i) && ((hit_client_i != LOOKUP_BANK) || (hit_tag_i[TRK_IDX_W+:BANK_W] == answer_tag_i[TRK_IDX_W+:BANK_W])))
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, {bank_rsp_valid_o, hm_rsp_valid_o, fetch_done_o})

endmodule
