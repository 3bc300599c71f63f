// Port crossbar between the ingresses and the banks.

`include "hdc_assert.svh"

module hdc_xbar
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic clk_i,
    input logic rst_ni,

    // Line operations, port to bank, one registered hop; every cycle's
    // operation is taken into the queue of its port and bank
    input  logic      [PORTS-1:0] port_req_valid_i,
    input  line_req_t [PORTS-1:0] port_req_i,
    output logic      [BANKS-1:0] bank_req_valid_o,
    input  logic      [BANKS-1:0] bank_req_ready_i,
    output line_req_t [BANKS-1:0] bank_req_o,

    // Read data and write completions, bank to port
    input  logic      [BANKS-1:0] bank_rsp_valid_i,
    output logic      [BANKS-1:0] bank_rsp_ready_o,
    input  port_rsp_t [BANKS-1:0] bank_rsp_i,
    output logic      [PORTS-1:0] port_rsp_valid_o,
    output port_rsp_t [PORTS-1:0] port_rsp_o,
    output logic      [PORTS-1:0] port_rsp_pick_valid_o,  // this cycle's pick, registered above
    output port_rsp_t [PORTS-1:0] port_rsp_pick_o,

    // Write data pulls, bank to port
    input  logic     [BANKS-1:0] bank_pull_valid_i,
    output logic     [BANKS-1:0] bank_pull_ready_o,
    input  wr_pull_t [BANKS-1:0] bank_pull_i,
    output logic     [PORTS-1:0] port_pull_valid_o,
    input  logic     [PORTS-1:0] port_pull_ready_i,
    output wr_pull_t [PORTS-1:0] port_pull_o,

    // Write data, port to bank; a bank takes one per cycle
    input  logic     [PORTS-1:0] port_wdata_valid_i,
    output logic     [PORTS-1:0] port_wdata_ready_o,
    input  wr_data_t [PORTS-1:0] port_wdata_i,
    output logic     [BANKS-1:0] bank_wdata_valid_o,
    output wr_data_t [BANKS-1:0] bank_wdata_o
);

  localparam int unsigned BANK_SEL_W = (CFG.bank_bits > 0) ? CFG.bank_bits : 1;

  // Request of each port to each bank, and grants back
  logic      [PORTS-1:0][BANKS-1:0] head_valid;
  line_req_t [PORTS-1:0][BANKS-1:0] head;
  logic      [PORTS-1:0][BANKS-1:0] head_take;
  logic      [BANKS-1:0][PORTS-1:0] req_want;
  logic      [BANKS-1:0][PORTS-1:0] req_grant;
  logic      [BANKS-1:0]            req_load;
  logic      [PORTS-1:0][BANKS-1:0] rsp_here;  // the bank's response is for the port
  logic      [PORTS-1:0][BANKS-1:0] rsp_want;
  logic      [PORTS-1:0][BANKS-1:0] rsp_grant;
  logic      [PORTS-1:0][BANKS-1:0] pull_want;
  logic      [PORTS-1:0][BANKS-1:0] pull_grant;
  logic      [PORTS-1:0]            pull_load;
  logic      [BANKS-1:0][PORTS-1:0] wdata_want;
  logic      [BANKS-1:0][PORTS-1:0] wdata_grant;

  // ROUTING
  always_comb begin
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      for (int port = 0; port < int'(PORTS); port++) begin
        req_want[bank][port] = head_valid[port][bank];
        wdata_want[bank][port] = port_wdata_valid_i[port] && (int'(port_wdata_i[port].bank) == bank);
        rsp_here[port][bank] = bank_rsp_valid_i[bank] && (int'(bank_rsp_i[bank].port) == port);
        pull_want[port][bank] = bank_pull_valid_i[bank] && (int'(bank_pull_i[bank].port) == port);
      end
    end
  end

  // BANK QUEUES OF EACH PORT
  for (genvar port = 0; port < PORTS; port++) begin : gen_queue
    hdc_xbar_queue #(
        .PORT      (port),
        .BANKS     (BANKS),
        .BANK_SEL_W(BANK_SEL_W)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (port_req_valid_i[port]),
        .in_i        (port_req_i[port]),
        .head_valid_o(head_valid[port]),
        .head_o      (head[port]),
        .head_take_i (head_take[port])
    );
  end

  // LINE OPERATIONS, PORT TO BANK
  line_req_t [BANKS-1:0] bank_req_q;
  logic      [BANKS-1:0] bank_req_valid_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    line_req_t req_pick;

    assign req_load[bank] = !bank_req_valid_q[bank] || bank_req_ready_i[bank];

    hdc_rr_arb #(
        .N(PORTS)
    ) u_req_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_want[bank]),
        .gnt_o    (req_grant[bank]),
        .advance_i(req_load[bank] && (|req_want[bank]))
    );

    always_comb begin
      req_pick = '0;
      for (int port = 0; port < int'(PORTS); port++) begin
        if (req_grant[bank][port]) begin
          req_pick = head[port][bank];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_req_valid_q[bank] <= 1'b0;
      end else if (req_load[bank]) begin
        bank_req_valid_q[bank] <= |req_want[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_load[bank] && (|req_want[bank])) begin
        bank_req_q[bank] <= req_pick;
      end
    end

    // Write data; the bank never stalls it
    wr_data_t wdata_choice;
    wr_data_t bank_wdata_q;
    logic     bank_wdata_valid_q;

    hdc_rr_arb #(
        .N(PORTS)
    ) u_wdata_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (wdata_want[bank]),
        .gnt_o    (wdata_grant[bank]),
        .advance_i(|wdata_want[bank])
    );

    always_comb begin
      wdata_choice = '0;
      for (int port = 0; port < int'(PORTS); port++) begin
        if (wdata_grant[bank][port]) begin
          wdata_choice = port_wdata_i[port];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_wdata_valid_q <= 1'b0;
      end else begin
        bank_wdata_valid_q <= |wdata_want[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (|wdata_want[bank]) begin
        bank_wdata_q <= wdata_choice;
      end
    end

    assign bank_wdata_valid_o[bank] = bank_wdata_valid_q;
    assign bank_wdata_o[bank] = bank_wdata_q;

    // CHECKS
    `HDC_ASSERT(req_grant_onehot_a, $onehot0(req_grant[bank]))
    `HDC_ASSERT(req_grant_wanted_a, (req_grant[bank] & ~req_want[bank]) == '0)
    `HDC_ASSERT(req_grant_given_a, (|req_want[bank]) |-> (|req_grant[bank]))
    `HDC_ASSERT(wdata_grant_onehot_a, $onehot0(wdata_grant[bank]))
    `HDC_ASSERT(wdata_grant_given_a, (|wdata_want[bank]) |-> (|wdata_grant[bank]))
    `HDC_ASSERT_STABLE(bank_req_stable_a, bank_req_valid_o[bank], bank_req_ready_i[bank],
                       bank_req_o[bank])
  end

  assign bank_req_valid_o = bank_req_valid_q;
  assign bank_req_o = bank_req_q;

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      port_wdata_ready_o[port] = 1'b0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        head_take[port][bank] = req_grant[bank][port] && req_load[bank];
        if (wdata_grant[bank][port]) begin
          port_wdata_ready_o[port] = 1'b1;
        end
      end
    end
  end

  // RESPONSES AND PULLS, BANK TO PORT
  port_rsp_t [PORTS-1:0]            port_rsp_q;
  logic      [PORTS-1:0]            port_rsp_valid_q;
  wr_pull_t  [PORTS-1:0]            port_pull_q;
  logic      [PORTS-1:0]            port_pull_valid_q;

  // A response that loses its port's arbitration waits in a register of its
  // bank and port, so the bank can answer another port in the next cycle.
  // Without it one saturated port holds every bank's response register.
  logic      [PORTS-1:0][BANKS-1:0] rsp_held_q;
  port_rsp_t [PORTS-1:0][BANKS-1:0] rsp_hold_q;

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    port_rsp_t rsp_pick;
    wr_pull_t  pull_pick;

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_hold
      assign rsp_want[port][bank] = rsp_held_q[port][bank] || rsp_here[port][bank];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rsp_held_q[port][bank] <= 1'b0;
        end else if (rsp_held_q[port][bank]) begin
          rsp_held_q[port][bank] <= !rsp_grant[port][bank] || rsp_here[port][bank];
        end else begin
          rsp_held_q[port][bank] <= rsp_here[port][bank] && !rsp_grant[port][bank];
        end
      end

      always_ff @(posedge clk_i) begin
        if (rsp_here[port][bank] && (!rsp_held_q[port][bank] || rsp_grant[port][bank])) begin
          rsp_hold_q[port][bank] <= bank_rsp_i[bank];
        end
      end
    end

    hdc_rr_arb #(
        .N(BANKS)
    ) u_rsp_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rsp_want[port]),
        .gnt_o    (rsp_grant[port]),
        .advance_i(|rsp_want[port])
    );

    always_comb begin
      rsp_pick = '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (rsp_grant[port][bank]) begin
          rsp_pick = rsp_held_q[port][bank] ? rsp_hold_q[port][bank] : bank_rsp_i[bank];
        end
      end
    end

    // The port takes a response every cycle, so this register never stalls
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_rsp_valid_q[port] <= 1'b0;
      end else begin
        port_rsp_valid_q[port] <= |rsp_want[port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (|rsp_want[port]) begin
        port_rsp_q[port] <= rsp_pick;
      end
    end

    assign port_rsp_pick_valid_o[port] = |rsp_want[port];
    assign port_rsp_pick_o[port] = rsp_pick;

    // Pulls
    assign pull_load[port] = !port_pull_valid_q[port] || port_pull_ready_i[port];

    hdc_rr_arb #(
        .N(BANKS)
    ) u_pull_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (pull_want[port]),
        .gnt_o    (pull_grant[port]),
        .advance_i(pull_load[port] && (|pull_want[port]))
    );

    always_comb begin
      pull_pick = '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (pull_grant[port][bank]) begin
          pull_pick = bank_pull_i[bank];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_pull_valid_q[port] <= 1'b0;
      end else if (pull_load[port]) begin
        port_pull_valid_q[port] <= |pull_want[port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pull_load[port] && (|pull_want[port])) begin
        port_pull_q[port] <= pull_pick;
      end
    end

    // CHECKS
    `HDC_ASSERT(rsp_grant_onehot_a, $onehot0(rsp_grant[port]))
    `HDC_ASSERT(rsp_grant_given_a, (|rsp_want[port]) |-> (|rsp_grant[port]))
    `HDC_COVER(rsp_held_c, |rsp_held_q[port])
    `HDC_ASSERT(pull_grant_onehot_a, $onehot0(pull_grant[port]))
    `HDC_ASSERT(pull_grant_given_a, (|pull_want[port]) |-> (|pull_grant[port]))
    `HDC_ASSERT_STABLE(port_pull_stable_a, port_pull_valid_o[port], port_pull_ready_i[port],
                       port_pull_o[port])
  end

  assign port_rsp_valid_o  = port_rsp_valid_q;
  assign port_rsp_o        = port_rsp_q;
  assign port_pull_valid_o = port_pull_valid_q;
  assign port_pull_o       = port_pull_q;

  always_comb begin
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      bank_rsp_ready_o[bank]  = 1'b0;
      bank_pull_ready_o[bank] = 1'b0;
      for (int port = 0; port < int'(PORTS); port++) begin
        if (rsp_here[port][bank] && (!rsp_held_q[port][bank] || rsp_grant[port][bank])) begin
          bank_rsp_ready_o[bank] = 1'b1;
        end
        if (pull_grant[port][bank] && pull_load[port]) begin
          bank_pull_ready_o[bank] = 1'b1;
        end
      end
    end
  end

  // CHECKS
  `HDC_ASSERT_INIT(bank_count_a, BANKS == (1 << CFG.bank_bits) && BANKS <= MAX_BANKS)
  `HDC_ASSERT_INIT(port_count_a, PORTS >= 1 && PORTS <= MAX_PORTS)

endmodule
