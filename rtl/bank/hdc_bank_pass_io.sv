// Pass ports of a bank: snoop, self-snoop and maintenance requests in, answers out.

`include "hdc_assert.svh"

module hdc_bank_pass_io
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests as pipeline operations
    input  bank_snp_req_t   snp_i,
    input  bank_ss_req_t    ss_i,
    input  logic            maint_valid_i,
    input  bank_maint_req_t maint_i,
    output bank_op_t        snp_op_o,
    output bank_op_t        ss_op_o,
    output logic            maint_valid_o,  // one maintenance pass at a time
    output bank_op_t        maint_op_o,

    // Handshakes taken by the arbiter
    input logic snp_take_i,
    input logic ss_take_i,
    input logic maint_take_i,

    // Answers from stage 5 and the data stages
    input  logic          snp_rsp_valid_i,
    input  bank_snp_rsp_t snp_rsp_i,
    input  logic          snp_data_valid_i,
    input  logic          ss_rsp_valid_i,
    input  bank_ss_rsp_t  ss_rsp_i,
    input  logic          ss_data_valid_i,
    input  logic          maint_done_i,
    output logic          snp_rsp_valid_o,
    output bank_snp_rsp_t snp_rsp_o,
    output logic          ss_rsp_valid_o,
    output bank_ss_rsp_t  ss_rsp_o,
    output logic          maint_done_o
);

  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SET_BITS = CFG.set_bits;
  localparam int unsigned COUNT_W = 6;

  logic maint_busy_q;

  // REQUESTS
  always_comb begin
    snp_op_o = '0;
    snp_op_o.cls = OPC_SNOOP;
    snp_op_o.kind = BOP_SNOOP;
    snp_op_o.req.addr = snp_i.addr;
    snp_op_o.pass.slot = snp_i.slot;
    snp_op_o.pass.snp_op = snp_i.op;

    ss_op_o = '0;
    ss_op_o.cls = OPC_SELF_SNOOP;
    ss_op_o.kind = BOP_SELF_SNOOP;
    ss_op_o.req.addr = ss_i.addr;
    ss_op_o.wait_res = 1'b1;
    ss_op_o.pass.hm_trk = ss_i.trk;
    ss_op_o.pass.ss_write = ss_i.write;

    // A set-and-way pass carries only its set in the line address
    maint_op_o = '0;
    maint_op_o.kind = BOP_MAINT;
    maint_op_o.wait_res = 1'b1;
    maint_op_o.pass.maint_op = maint_i.op;
    maint_op_o.pass.by_way = maint_i.by_way;
    maint_op_o.pass.way = way_t'(maint_i.way);
    if (maint_i.op == MOP_SCRUB) begin
      maint_op_o.cls = OPC_SCRUB;
    end else if (maint_i.flip) begin
      maint_op_o.cls = OPC_FLIP;
    end else begin
      maint_op_o.cls = OPC_MAINT;
    end
    if (maint_i.by_way) begin
      maint_op_o.req.addr = '0;
      maint_op_o.req.addr[BANK_BITS+:SET_BITS] = maint_i.set[SET_BITS-1:0];
      maint_op_o.req.addr[BANK_BITS-1:0] = BANK_BITS'(BANK);
    end else begin
      maint_op_o.req.addr = maint_i.addr;
    end
  end

  assign maint_valid_o = maint_valid_i && !maint_busy_q;

  // ANSWERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_rsp_valid_o <= 1'b0;
      snp_rsp_o <= '0;
      ss_rsp_valid_o <= 1'b0;
      ss_rsp_o <= '0;
      maint_done_o <= 1'b0;
      maint_busy_q <= 1'b0;
    end else begin
      snp_rsp_valid_o <= snp_rsp_valid_i;
      if (snp_rsp_valid_i) begin
        snp_rsp_o <= snp_rsp_i;
      end
      ss_rsp_valid_o <= ss_rsp_valid_i;
      if (ss_rsp_valid_i) begin
        ss_rsp_o <= ss_rsp_i;
      end
      maint_done_o <= maint_done_i;
      if (maint_take_i) begin
        maint_busy_q <= 1'b1;
      end else if (maint_done_i) begin
        maint_busy_q <= 1'b0;
      end
    end
  end

  // CHECKS
  // Every accepted request is answered exactly once, and forwarded data
  // follows only an answer that announced it.
  logic [COUNT_W-1:0] snp_open_q;
  logic [COUNT_W-1:0] snp_data_open_q;
  logic [COUNT_W-1:0] ss_open_q;
  logic [COUNT_W-1:0] ss_data_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_open_q <= '0;
      snp_data_open_q <= '0;
      ss_open_q <= '0;
      ss_data_open_q <= '0;
    end else begin
      snp_open_q <= snp_open_q + COUNT_W'(snp_take_i) - COUNT_W'(snp_rsp_valid_o);
      snp_data_open_q <= snp_data_open_q + COUNT_W'(snp_rsp_valid_o && snp_rsp_o.data &&
                                                    snp_rsp_o.result == SNR_ANSWER) -
          COUNT_W'(snp_data_valid_i);
      ss_open_q <= ss_open_q + COUNT_W'(ss_take_i) - COUNT_W'(ss_rsp_valid_o);
      ss_data_open_q <= ss_data_open_q + COUNT_W'(ss_rsp_valid_o && ss_rsp_o.m_data) -
          COUNT_W'(ss_data_valid_i);
    end
  end

  `HDC_ASSERT_NEVER(snoop_answer_unasked_a, snp_rsp_valid_o && snp_open_q == '0)
  `HDC_ASSERT(snoop_answer_in_time_a, int'(snp_open_q) <= 8)
  `HDC_ASSERT_NEVER(
      snoop_data_unannounced_a,
      snp_data_valid_i && snp_data_open_q == '0 && !(snp_rsp_valid_o && snp_rsp_o.data))
  `HDC_ASSERT(snoop_data_in_time_a, int'(snp_data_open_q) <= 3)
  `HDC_ASSERT_NEVER(ss_answer_unasked_a, ss_rsp_valid_o && ss_open_q == '0)
  `HDC_ASSERT(ss_kept_entries_a, int'(ss_open_q) <= int'(CFG.wait_entries))
  `HDC_ASSERT_NEVER(ss_data_unannounced_a,
                    ss_data_valid_i && ss_data_open_q == '0 && !(ss_rsp_valid_o && ss_rsp_o.m_data))
  `HDC_ASSERT_NEVER(maint_done_unasked_a, maint_done_i && !maint_busy_q)
  `HDC_ASSERT_NEVER(maint_take_busy_a, maint_take_i && maint_busy_q)

endmodule
