// Snoop decisions of stage 5 against the snoop table, as assertions bound into every bank.

`include "hdc_assert.svh"

// The stage is combinational, so the proof runs the same checks as immediate
// assertions over free inputs.
`ifdef FORMAL
`define HDC_RULE(name, cond) always_comb name : assert (cond);
`else
`define HDC_RULE(name, cond) `HDC_ASSERT(name, cond)
`endif

module hdc_stage5_pass_sva
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       active_i,
    input stage5_t                    st5_i,
    input trk_view_t                  view_i,
    input vb_view_t  [VB_ENTRIES-1:0] vb_view_i,
    input logic                       tag_we_o,
    input way_t                       tag_way_o,
    input mesi_e                      tag_state_o,
    input logic                       park_o,
    input logic                       alloc_o,
    input logic                       vb_alloc_o,
    input logic                       data_req_o,
    input data_op_t                   data_op_o,
    input logic                       snp_rsp_valid_o,
    input bank_snp_rsp_t              snp_rsp_o
);

  logic          snoop;
  h2d_snp_op_e   op;
  tag_word_t     word;
  logic          host_owned;
  logic          device_line;
  logic          holder;
  logic          victim;
  logic          answer;
  logic          cache_answer;  // answered from a host-owned line in the cache
  d2h_rsp_op_e   expected_rsp;
  logic          expected_write;
  mesi_e         expected_state;

  assign snoop = active_i && st5_i.op.kind == BOP_SNOOP;
  assign op = st5_i.op.pass.snp_op;
  assign word = st5_i.hit_word;
  assign host_owned = !st5_i.devmem || word.bias == BIAS_HOST;
  assign device_line = st5_i.hit && !host_owned;
  assign holder = st5_i.trk_hit && view_i.busy && view_i.req.addr == st5_i.op.req.addr &&
                  view_i.holds_snoop;
  assign victim = st5_i.vb_hit && vb_view_i[st5_i.vb_idx].valid &&
                  vb_view_i[st5_i.vb_idx].addr == st5_i.op.req.addr;
  assign answer = snp_rsp_valid_o && snp_rsp_o.result == SNR_ANSWER;
  assign cache_answer = snoop && st5_i.hit && host_owned && !holder && !victim && answer;

  // SNOOP TABLE
  always_comb begin
    expected_rsp = RSP_I_HIT_I;
    expected_write = 1'b0;
    expected_state = word.state;
    unique case (word.state)
      MESI_M: begin
        expected_rsp = (op == SNP_CUR) ? RSP_V_FWD_V : RSP_I_FWD_M;
        expected_write = op != SNP_CUR;
        expected_state = (op == SNP_CUR) ? MESI_M : MESI_I;
      end
      MESI_E, MESI_S: begin
        unique case (op)
          SNP_DATA: begin
            expected_rsp = RSP_S_HIT_SE;
            expected_write = word.state == MESI_E;
            expected_state = MESI_S;
          end
          SNP_INV: begin
            expected_rsp = RSP_I_HIT_SE;
            expected_write = 1'b1;
            expected_state = MESI_I;
          end
          default: expected_rsp = RSP_V_HIT_V;
        endcase
      end
      default: ;
    endcase
  end

  // TRANSITIONS
  // HP-T-04: a snoop changes a host-owned line as the snoop table gives
  `HDC_RULE(hp_t_04_snoop_table_a,
            !cache_answer || (snp_rsp_o.rsp == expected_rsp && tag_we_o == expected_write &&
                              (!tag_we_o || (tag_way_o == st5_i.hit_way && tag_state_o == expected_state))))
  // HP-T-09: SnpCur changes no line state and no victim entry
  `HDC_RULE(hp_t_09_snpcur_keeps_state_a, !(snoop && op == SNP_CUR) || !(tag_we_o || vb_alloc_o || alloc_o))

  // ENABLES
  // Every snoop pass is answered in its stage, never parked in the wait buffer
  `HDC_RULE(hp_t_07_snoop_answered_a, !snoop || (snp_rsp_valid_o && !park_o && !alloc_o))
  // HP-E-09: a snoop of a device-bias line is answered RspIHitI and changes nothing
  `HDC_RULE(hp_e_09_device_bias_a,
            !(snoop && device_line) || (answer && snp_rsp_o.rsp == RSP_I_HIT_I && !snp_rsp_o.data &&
                                        !tag_we_o && !vb_alloc_o))
  // HP-E-10: a snoop of a line that is not held is answered RspIHitI and changes nothing
  `HDC_RULE(hp_e_10_not_held_a,
            !(snoop && !st5_i.hit && !holder && !victim) ||
            (answer && snp_rsp_o.rsp == RSP_I_HIT_I && !snp_rsp_o.data && !tag_we_o && !vb_alloc_o))
  // HP-E-12, HP-E-13: a snoop of a line whose tracker holds it for an install or a write waits
  `HDC_RULE(hp_e_12_wait_on_holder_a,
            !(snoop && holder && !device_line) ||
            (snp_rsp_o.result == SNR_WAIT && snp_rsp_o.trk == st5_i.trk_idx && !tag_we_o))
  // A snoop of a dirty victim is passed to the victim buffer, which answers
  `HDC_RULE(hp_e_10_victim_answers_a,
            !(snoop && victim && !holder && !device_line) || (snp_rsp_o.result == SNR_VICTIM && !tag_we_o))

  // LEGAL ENTRY
  // HP-L-04: RspIFwdM and RspVFwdV come only from an M line, with its data
  `HDC_RULE(hp_l_04_forward_from_m_a,
            !(snoop && answer && snp_rsp_o.rsp inside {RSP_I_FWD_M, RSP_V_FWD_V}) ||
            (st5_i.hit && host_owned && word.state == MESI_M && snp_rsp_o.data && data_req_o &&
             data_op_o.kind == DT_SNOOP))
  // HP-L-05: RspIHitSE, RspSHitSE and RspVHitV come only from an S or E line
  `HDC_RULE(hp_l_05_hit_from_s_or_e_a,
            !(snoop && answer && snp_rsp_o.rsp inside {RSP_I_HIT_SE, RSP_S_HIT_SE, RSP_V_HIT_V}) ||
            (st5_i.hit && host_owned && word.state inside {MESI_S, MESI_E} && !snp_rsp_o.data))
  // HP-L-08: a snoop waits only on a tracker that holds its line for an install or a write
  `HDC_RULE(hp_l_08_wait_from_holder_a, !(snoop && snp_rsp_o.result == SNR_WAIT) || holder)

endmodule

`undef HDC_RULE
