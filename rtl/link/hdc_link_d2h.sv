// D2H side of the host link: credits from the host, arbitration and the output registers.

`include "hdc_assert.svh"

module hdc_link_d2h
  import hdc_pkg::*;
#(
    parameter int unsigned BANKS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // HOST COHERENCE PORT, D2H CHANNELS
    output logic                   host_d2h_req_valid_o,
    output logic [            2:0] host_d2h_req_op_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_req_tag_o,
    output logic [LINE_ADDR_W-1:0] host_d2h_req_addr_o,
    input  logic                   host_d2h_req_credit_i,
    output logic                   host_d2h_rsp_valid_o,
    output logic [            2:0] host_d2h_rsp_op_o,
    output logic [  SNP_TAG_W-1:0] host_d2h_rsp_tag_o,
    input  logic                   host_d2h_rsp_credit_i,
    output logic                   host_d2h_data_valid_o,
    output logic                   host_d2h_data_kind_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_data_tag_o,
    output logic                   host_d2h_data_poison_o,
    output logic [  LINE_BITS-1:0] host_d2h_data_data_o,
    input  logic                   host_d2h_data_credit_i,

    // Bank tracker slices
    input  logic     [BANKS-1:0] bank_req_valid_i,
    output logic     [BANKS-1:0] bank_req_ready_o,
    input  d2h_req_t [BANKS-1:0] bank_req_i,

    // Victim buffer
    input  logic      vb_req_valid_i,
    output logic      vb_req_ready_o,
    input  d2h_req_t  vb_req_i,
    input  logic      vb_data_valid_i,
    output logic      vb_data_ready_o,
    input  d2h_data_t vb_data_i,        // line taken in the cycle before

    // Snoop engine
    input  logic      snp_rsp_valid_i,
    output logic      snp_rsp_ready_o,
    input  d2h_rsp_t  snp_rsp_i,
    input  logic      snp_data_valid_i,
    output logic      snp_data_ready_o,
    input  d2h_data_t snp_data_i
);

  localparam int unsigned REQUESTERS = BANKS + 1;  // banks, then the victim buffer
  localparam int unsigned VB_REQUESTER = BANKS;

  // Credits the host may hand the device on each channel
  localparam int unsigned HOST_CREDIT_MAX = 255;
  localparam int unsigned HOST_CREDIT_W = $clog2(HOST_CREDIT_MAX + 1);

  typedef logic [HOST_CREDIT_W-1:0] host_credit_t;

  // CREDITS FROM THE HOST
  host_credit_t req_credits_q;
  host_credit_t rsp_credits_q;
  host_credit_t data_credits_q;
  logic req_send;
  logic rsp_send;
  logic data_send;

  // Each count is stepped by a choice among values formed from the count alone, since the send
  // comes late from the requesters' valids
  function automatic host_credit_t credit_step(host_credit_t count, logic given, logic taken);
    host_credit_t up;
    host_credit_t down;
    up   = count + host_credit_t'(1);
    down = count - host_credit_t'(1);
    unique case ({
      given, taken
    })
      2'b10:   return up;
      2'b01:   return down;
      default: return count;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q  <= '0;
      rsp_credits_q  <= '0;
      data_credits_q <= '0;
    end else begin
      req_credits_q  <= credit_step(req_credits_q, host_d2h_req_credit_i, req_send);
      rsp_credits_q  <= credit_step(rsp_credits_q, host_d2h_rsp_credit_i, rsp_send);
      data_credits_q <= credit_step(data_credits_q, host_d2h_data_credit_i, data_send);
    end
  end

  // REQUEST ARBITRATION
  logic [REQUESTERS-1:0] req_valid;
  logic [REQUESTERS-1:0] req_grant;
  d2h_req_t [REQUESTERS-1:0] req_payload;
  d2h_req_t req_winner;
  logic req_credit_ok;

  assign req_valid = {vb_req_valid_i, bank_req_valid_i};
  assign req_payload = {vb_req_i, bank_req_i};
  assign req_credit_ok = (req_credits_q != '0);
  assign req_send = req_credit_ok && (|req_valid);

  hdc_rr_arb #(
      .N(REQUESTERS)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid),
      .gnt_o    (req_grant),
      .advance_i(req_send)
  );

  always_comb begin
    req_winner = '0;
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (req_grant[index]) req_winner = req_winner | req_payload[index];
    end
  end

  assign bank_req_ready_o = req_grant[BANKS-1:0] & {BANKS{req_credit_ok}};
  assign vb_req_ready_o   = req_grant[VB_REQUESTER] && req_credit_ok;

  // DATA
  // EVICT and SNOOP data share the data credits and take turns. The snoop ready does not look
  // at the snoop valid, so the snoop engine reads its protected buffer only when a line can go,
  // and lines do not wait for a credit outside the RAM. The victim buffer corrects its line
  // after the handshake and hands it over in the next cycle, so a credit is spent at the
  // handshake and the output register is kept for that line by holding the snoop back.
  logic      data_credit_ok;
  logic      snoop_turn_q;
  logic      vb_data_due_q;
  logic      vb_data_fire;
  logic      snp_data_fire;
  logic      data_load;
  d2h_data_t data_winner;

  assign data_credit_ok = (data_credits_q != '0);
  assign vb_data_ready_o = data_credit_ok && (!snoop_turn_q || !snp_data_valid_i);
  assign snp_data_ready_o = data_credit_ok && !vb_data_due_q && (snoop_turn_q || !vb_data_valid_i);
  assign vb_data_fire = vb_data_valid_i && vb_data_ready_o;
  assign snp_data_fire = snp_data_valid_i && snp_data_ready_o;
  assign data_send = vb_data_fire || snp_data_fire;
  assign data_load = vb_data_due_q || snp_data_fire;
  assign data_winner = vb_data_due_q ? vb_data_i : snp_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_turn_q  <= 1'b0;
      vb_data_due_q <= 1'b0;
    end else begin
      vb_data_due_q <= vb_data_fire;
      if (data_send) begin
        snoop_turn_q <= vb_data_fire;
      end
    end
  end

  // RESPONSES
  // The response channel carries snoop responses only, so its credits are never shared.
  logic rsp_credit_ok;

  assign rsp_credit_ok = (rsp_credits_q != '0);
  assign snp_rsp_ready_o = rsp_credit_ok;
  assign rsp_send = snp_rsp_valid_i && rsp_credit_ok;

  // OUTPUT REGISTERS
  logic      d2h_req_valid_q;
  d2h_req_t  d2h_req_q;
  logic      d2h_rsp_valid_q;
  d2h_rsp_t  d2h_rsp_q;
  logic      d2h_data_valid_q;
  d2h_data_t d2h_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2h_req_valid_q  <= 1'b0;
      d2h_rsp_valid_q  <= 1'b0;
      d2h_data_valid_q <= 1'b0;
    end else begin
      d2h_req_valid_q  <= req_send;
      d2h_rsp_valid_q  <= rsp_send;
      d2h_data_valid_q <= data_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_send) begin
      d2h_req_q <= req_winner;
    end
    if (rsp_send) begin
      d2h_rsp_q <= snp_rsp_i;
    end
    // Containment poisons the line as it is first presented to the host.
    if (data_load) begin
      d2h_data_q <= data_winner;
      d2h_data_q.poison <= data_winner.poison || contain_i;
    end
  end

  assign host_d2h_req_valid_o = d2h_req_valid_q;
  assign host_d2h_req_op_o = d2h_req_q.op;
  assign host_d2h_req_tag_o = d2h_req_q.tag;
  assign host_d2h_req_addr_o = d2h_req_q.addr;

  assign host_d2h_rsp_valid_o = d2h_rsp_valid_q;
  assign host_d2h_rsp_op_o = d2h_rsp_q.op;
  assign host_d2h_rsp_tag_o = d2h_rsp_q.tag;

  assign host_d2h_data_valid_o = d2h_data_valid_q;
  assign host_d2h_data_kind_o = d2h_data_q.kind;
  assign host_d2h_data_tag_o = d2h_data_q.tag;
  assign host_d2h_data_poison_o = d2h_data_q.poison;
  assign host_d2h_data_data_o = d2h_data_q.data;

  // CHECKS
`ifndef SYNTHESIS
  // Host protocol
  `HDC_ASSERT_NEVER(host_d2h_req_credit_overflow_a,
                    host_d2h_req_credit_i && (req_credits_q == host_credit_t'(HOST_CREDIT_MAX)))
  `HDC_ASSERT_NEVER(host_d2h_rsp_credit_overflow_a,
                    host_d2h_rsp_credit_i && (rsp_credits_q == host_credit_t'(HOST_CREDIT_MAX)))
  `HDC_ASSERT_NEVER(host_d2h_data_credit_overflow_a,
                    host_d2h_data_credit_i && (data_credits_q == host_credit_t'(HOST_CREDIT_MAX)))

  // No send without a credit, one per channel
  `HDC_ASSERT_NEVER(d2h_req_without_credit_a, req_send && (req_credits_q == '0))
  `HDC_ASSERT_NEVER(d2h_rsp_without_credit_a, rsp_send && (rsp_credits_q == '0))
  `HDC_ASSERT_NEVER(d2h_data_without_credit_a, data_send && (data_credits_q == '0))
  `HDC_ASSERT(d2h_req_one_grant_a, $onehot0(req_grant))

  // Handshakes. The victim buffer's data valid may fall without a handshake while its error
  // queue is full, and its line follows the handshake, so only the line's kind is checked.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_handshake_checks
    `HDC_ASSERT_STABLE(bank_req_stable_a, bank_req_valid_i[bank], bank_req_ready_o[bank],
                       bank_req_i[bank])
  end
  `HDC_ASSERT_STABLE(vb_req_stable_a, vb_req_valid_i, vb_req_ready_o, vb_req_i)
  `HDC_ASSERT_STABLE(snp_rsp_stable_a, snp_rsp_valid_i, snp_rsp_ready_o, snp_rsp_i)
  `HDC_ASSERT_STABLE(snp_data_stable_a, snp_data_valid_i, snp_data_ready_o, snp_data_i)
  `HDC_ASSERT_NEVER(snp_data_kind_a, snp_data_valid_i && (snp_data_i.kind != D2H_DATA_SNOOP))
  `HDC_ASSERT_NEVER(vb_data_kind_a, vb_data_due_q && (vb_data_i.kind != D2H_DATA_EVICT))
  `HDC_ASSERT_NEVER(d2h_data_two_sends_a, vb_data_fire && snp_data_fire)
  `HDC_ASSERT_NEVER(d2h_data_slot_taken_a, vb_data_due_q && snp_data_fire)
  `HDC_ASSERT_KNOWN(host_credit_known_a, {host_d2h_req_credit_i, host_d2h_rsp_credit_i,
                                          host_d2h_data_credit_i})
  `HDC_ASSERT_KNOWN(d2h_valid_known_a, {host_d2h_req_valid_o, host_d2h_rsp_valid_o,
                                        host_d2h_data_valid_o})

  `HDC_COVER(req_stall_c, (|req_valid) && !req_credit_ok)
  `HDC_COVER(vb_data_back_to_back_c, vb_data_due_q && vb_data_fire)
`endif

  `HDC_ASSERT_INIT(banks_a, BANKS >= 1 && BANKS <= MAX_BANKS)

endmodule
