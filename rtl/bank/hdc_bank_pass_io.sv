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
    input logic enable_i,  // tag initialization done

    // Request ports
    input  logic            snp_valid_i,
    output logic            snp_ready_o,
    input  bank_snp_req_t   snp_i,
    input  logic            ss_valid_i,
    output logic            ss_ready_o,
    input  bank_ss_req_t    ss_i,
    input  logic            maint_valid_i,
    output logic            maint_ready_o,
    input  bank_maint_req_t maint_i,

    // Entries shown to the arbiter as pipeline operations, and its takes
    output logic     snp_valid_o,
    output bank_op_t snp_op_o,
    input  logic     snp_take_i,
    output logic     ss_valid_o,
    output bank_op_t ss_op_o,
    input  logic     ss_take_i,
    output logic     maint_valid_o,  // one maintenance pass at a time
    output bank_op_t maint_op_o,
    input  logic     maint_take_i,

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

  // INPUT BUFFERS
  // A maintenance pass keeps its port closed from its handshake until its
  // done pulse, so at most one is held or in the pipeline.
  bank_snp_req_t   snp;
  bank_ss_req_t    ss;
  bank_maint_req_t maint;
  logic            snp_full;
  logic            ss_full;
  logic            maint_full;
  logic            maint_busy_q;
  logic            maint_busy_d;

  assign maint_busy_d = (maint_valid_i && maint_ready_o) || (maint_busy_q && !maint_done_i);

  hdc_bank_pass_buf #(
      .T(bank_snp_req_t)
  ) u_snp_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .close_i    (1'b0),
      .in_valid_i (snp_valid_i),
      .in_ready_o (snp_ready_o),
      .in_i       (snp_i),
      .out_valid_o(snp_valid_o),
      .out_o      (snp),
      .out_take_i (snp_take_i),
      .full_o     (snp_full)
  );

  hdc_bank_pass_buf #(
      .T(bank_ss_req_t)
  ) u_ss_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .close_i    (1'b0),
      .in_valid_i (ss_valid_i),
      .in_ready_o (ss_ready_o),
      .in_i       (ss_i),
      .out_valid_o(ss_valid_o),
      .out_o      (ss),
      .out_take_i (ss_take_i),
      .full_o     (ss_full)
  );

  hdc_bank_pass_buf #(
      .T(bank_maint_req_t)
  ) u_maint_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .close_i    (maint_busy_d),
      .in_valid_i (maint_valid_i),
      .in_ready_o (maint_ready_o),
      .in_i       (maint_i),
      .out_valid_o(maint_valid_o),
      .out_o      (maint),
      .out_take_i (maint_take_i),
      .full_o     (maint_full)
  );

  // REQUESTS
  always_comb begin
    snp_op_o = '0;
    snp_op_o.cls = OPC_SNOOP;
    snp_op_o.kind = BOP_SNOOP;
    snp_op_o.req.addr = snp.addr;
    snp_op_o.pass.slot = snp.slot;
    snp_op_o.pass.snp_op = snp.op;

    ss_op_o = '0;
    ss_op_o.cls = OPC_SELF_SNOOP;
    ss_op_o.kind = BOP_SELF_SNOOP;
    ss_op_o.req.addr = ss.addr;
    ss_op_o.wait_res = 1'b1;
    ss_op_o.pass.hm_trk = ss.trk;
    ss_op_o.pass.ss_write = ss.write;

    // A set-and-way pass carries only its set in the line address
    maint_op_o = '0;
    maint_op_o.kind = BOP_MAINT;
    maint_op_o.wait_res = 1'b1;
    maint_op_o.pass.maint_op = maint.op;
    maint_op_o.pass.by_way = maint.by_way;
    maint_op_o.pass.way = way_t'(maint.way);
    if (maint.op == MOP_SCRUB) begin
      maint_op_o.cls = OPC_SCRUB;
    end else if (maint.flip) begin
      maint_op_o.cls = OPC_FLIP;
    end else begin
      maint_op_o.cls = OPC_MAINT;
    end
    if (maint.by_way) begin
      maint_op_o.req.addr = '0;
      maint_op_o.req.addr[BANK_BITS+:SET_BITS] = maint.set[SET_BITS-1:0];
      maint_op_o.req.addr[BANK_BITS-1:0] = BANK_BITS'(BANK);
    end else begin
      maint_op_o.req.addr = maint.addr;
    end
  end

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
      maint_busy_q <= maint_busy_d;
    end
  end

  // CHECKS
  // Every accepted request is answered exactly once, and forwarded data
  // follows only an answer that announced it. A request is accepted at its
  // port handshake and enters stage 1 when the arbiter takes it, which is
  // later when it waits in its buffer. Until it enters, it has no answer.
  logic [COUNT_W-1:0] snp_open_q;    // accepted, not answered
  logic [COUNT_W-1:0] snp_flight_q;  // entered stage 1, not answered
  logic [COUNT_W-1:0] snp_data_open_q;
  logic [COUNT_W-1:0] ss_open_q;
  logic [COUNT_W-1:0] ss_flight_q;
  logic [COUNT_W-1:0] ss_data_open_q;
  logic               maint_run_q;   // entered stage 1, not done

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_open_q <= '0;
      snp_flight_q <= '0;
      snp_data_open_q <= '0;
      ss_open_q <= '0;
      ss_flight_q <= '0;
      ss_data_open_q <= '0;
      maint_run_q <= 1'b0;
    end else begin
      snp_open_q <= snp_open_q + COUNT_W'(snp_valid_i && snp_ready_o) - COUNT_W'(snp_rsp_valid_o);
      snp_flight_q <= snp_flight_q + COUNT_W'(snp_take_i) - COUNT_W'(snp_rsp_valid_o);
      snp_data_open_q <= snp_data_open_q + COUNT_W'(snp_rsp_valid_o && snp_rsp_o.data &&
                                                    snp_rsp_o.result == SNR_ANSWER) -
          COUNT_W'(snp_data_valid_i);
      ss_open_q <= ss_open_q + COUNT_W'(ss_valid_i && ss_ready_o) - COUNT_W'(ss_rsp_valid_o);
      ss_flight_q <= ss_flight_q + COUNT_W'(ss_take_i) - COUNT_W'(ss_rsp_valid_o);
      ss_data_open_q <= ss_data_open_q + COUNT_W'(ss_rsp_valid_o && ss_rsp_o.m_data) -
          COUNT_W'(ss_data_valid_i);
      if (maint_take_i) begin
        maint_run_q <= 1'b1;
      end else if (maint_done_i) begin
        maint_run_q <= 1'b0;
      end
    end
  end

  `HDC_ASSERT_NEVER(snoop_answer_unasked_a, snp_rsp_valid_o && snp_flight_q == '0)
  `HDC_ASSERT(snoop_answer_in_time_a, int'(snp_flight_q) <= 8)
  `HDC_ASSERT(snoop_held_or_flying_a, snp_open_q == snp_flight_q + COUNT_W'(snp_full))
  `HDC_ASSERT_NEVER(
      snoop_data_unannounced_a,
      snp_data_valid_i && snp_data_open_q == '0 && !(snp_rsp_valid_o && snp_rsp_o.data))
  `HDC_ASSERT(snoop_data_in_time_a, int'(snp_data_open_q) <= 3)
  `HDC_ASSERT_NEVER(ss_answer_unasked_a, ss_rsp_valid_o && ss_flight_q == '0)
  `HDC_ASSERT(ss_kept_entries_a, int'(ss_flight_q) <= int'(CFG.wait_entries))
  `HDC_ASSERT(ss_held_or_flying_a, ss_open_q == ss_flight_q + COUNT_W'(ss_full))
  `HDC_ASSERT_NEVER(ss_data_unannounced_a,
                    ss_data_valid_i && ss_data_open_q == '0 && !(ss_rsp_valid_o && ss_rsp_o.m_data))
  `HDC_ASSERT_NEVER(maint_done_unasked_a, maint_done_i && !maint_run_q)
  `HDC_ASSERT_NEVER(maint_take_busy_a, maint_take_i && maint_run_q)
  `HDC_ASSERT_NEVER(maint_accept_busy_a, maint_valid_i && maint_ready_o && maint_busy_q)
  `HDC_ASSERT(maint_busy_held_or_running_a, maint_busy_q == (maint_run_q || maint_full))
  `HDC_ASSERT_NEVER(maint_held_while_running_a, maint_run_q && maint_full)

endmodule
