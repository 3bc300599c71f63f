// Ingresses and crossbar of one build, with the structs opened into fields for the C++ testbench.

`include "hdc_assert.svh"

module tb_ingress
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned DATA_W = CFG.port_data_bits,
    localparam int unsigned STRB_W = DATA_W / 8,
    localparam int unsigned USER_W = DATA_W / 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic contain_i,

    // AXI, one field per port
    input  logic [PORTS-1:0]                 awvalid_i,
    output logic [PORTS-1:0]                 awready_o,
    input  logic [PORTS-1:0][  AXI_ID_W-1:0] awid_i,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] awaddr_i,
    input  logic [PORTS-1:0][           7:0] awlen_i,
    input  logic [PORTS-1:0][           2:0] awsize_i,
    input  logic [PORTS-1:0][           1:0] awburst_i,
    input  logic [PORTS-1:0][           3:0] awcache_i,
    input  logic [PORTS-1:0]                 awlock_i,
    input  logic [PORTS-1:0]                 wvalid_i,
    output logic [PORTS-1:0]                 wready_o,
    input  logic [PORTS-1:0][    DATA_W-1:0] wdata_i,
    input  logic [PORTS-1:0][    STRB_W-1:0] wstrb_i,
    input  logic [PORTS-1:0]                 wlast_i,
    input  logic [PORTS-1:0][    USER_W-1:0] wuser_i,
    output logic [PORTS-1:0]                 bvalid_o,
    input  logic [PORTS-1:0]                 bready_i,
    output logic [PORTS-1:0][  AXI_ID_W-1:0] bid_o,
    output logic [PORTS-1:0][           1:0] bresp_o,
    input  logic [PORTS-1:0]                 arvalid_i,
    output logic [PORTS-1:0]                 arready_o,
    input  logic [PORTS-1:0][  AXI_ID_W-1:0] arid_i,
    input  logic [PORTS-1:0][AXI_ADDR_W-1:0] araddr_i,
    input  logic [PORTS-1:0][           7:0] arlen_i,
    input  logic [PORTS-1:0][           2:0] arsize_i,
    input  logic [PORTS-1:0][           1:0] arburst_i,
    input  logic [PORTS-1:0][           3:0] arcache_i,
    input  logic [PORTS-1:0]                 arlock_i,
    output logic [PORTS-1:0]                 rvalid_o,
    input  logic [PORTS-1:0]                 rready_i,
    output logic [PORTS-1:0][  AXI_ID_W-1:0] rid_o,
    output logic [PORTS-1:0][    DATA_W-1:0] rdata_o,
    output logic [PORTS-1:0][           1:0] rresp_o,
    output logic [PORTS-1:0]                 rlast_o,
    output logic [PORTS-1:0][    USER_W-1:0] ruser_o,

    // Port side of the crossbar, for latency probes
    output logic [PORTS-1:0] port_req_valid_o,
    output logic [PORTS-1:0] port_rsp_valid_o,

    // Bank side
    output logic [BANKS-1:0]                  bank_req_valid_o,
    input  logic [BANKS-1:0]                  bank_req_ready_i,
    output logic [BANKS-1:0][     PORT_W-1:0] bank_req_port_o,
    output logic [BANKS-1:0][   AXI_ID_W-1:0] bank_req_id_o,
    output logic [BANKS-1:0][ ROB_SLOT_W-1:0] bank_req_rob_o,
    output logic [BANKS-1:0][ WLB_SLOT_W-1:0] bank_req_wslot_o,
    output logic [BANKS-1:0]                  bank_req_write_o,
    output logic [BANKS-1:0]                  bank_req_alloc_o,
    output logic [BANKS-1:0]                  bank_req_partial_o,
    output logic [BANKS-1:0][LINE_ADDR_W-1:0] bank_req_addr_o,

    input  logic [BANKS-1:0]                 bank_rsp_valid_i,
    output logic [BANKS-1:0]                 bank_rsp_ready_o,
    input  logic [BANKS-1:0][    PORT_W-1:0] bank_rsp_port_i,
    input  logic [BANKS-1:0]                 bank_rsp_write_i,
    input  logic [BANKS-1:0][ROB_SLOT_W-1:0] bank_rsp_slot_i,
    input  logic [BANKS-1:0]                 bank_rsp_poison_i,
    input  logic [BANKS-1:0][ LINE_BITS-1:0] bank_rsp_data_i,

    input  logic [BANKS-1:0]                 bank_pull_valid_i,
    output logic [BANKS-1:0]                 bank_pull_ready_o,
    input  logic [BANKS-1:0][    PORT_W-1:0] bank_pull_port_i,
    input  logic [BANKS-1:0][WLB_SLOT_W-1:0] bank_pull_wslot_i,
    input  logic [BANKS-1:0][  LB_IDX_W-1:0] bank_pull_lb_i,

    output logic [BANKS-1:0]                 bank_wdata_valid_o,
    output logic [BANKS-1:0][    BANK_W-1:0] bank_wdata_bank_o,
    output logic [BANKS-1:0][  LB_IDX_W-1:0] bank_wdata_lb_o,
    output logic [BANKS-1:0]                 bank_wdata_poison_o,
    output logic [BANKS-1:0][LINE_BYTES-1:0] bank_wdata_mask_o,
    output logic [BANKS-1:0][ LINE_BITS-1:0] bank_wdata_data_o,

    // Flip hold, shared by every port, and the issued-operation bitmaps
    input  logic                                 hold_valid_i,
    input  logic [PAGE_ADDR_W-1:0]               hold_page_i,
    output logic [      PORTS-1:0][RD_SLOTS-1:0] rd_busy_o,
    output logic [      PORTS-1:0][WR_SLOTS-1:0] wr_busy_o,

    // Reorder buffer of port 0, for its hazard tests
    output logic rob_full_o,
    output logic rob_refill_o,       // push to an ID in the cycle its last line is picked
    output logic rob_second_fill_o,  // fill of the line behind the picked head of its ID
    output logic rob_two_pops_o,     // a pick and a bypassed line leave their lists together
    output logic rob_late_bypass_o,  // refill beside a bypassed line leaving its list
    output logic rob_late_full_o,    // refill with every slot taken

    // B channel order list of port 0
    output logic b_refill_o,   // push to an ID in the cycle its last burst takes B
    output logic b_promote_o,  // a B pick makes the next burst of its ID the head

    output logic [PORTS-1:0]                  err_valid_o,
    output logic [PORTS-1:0][            1:0] err_cls_o,
    output logic [PORTS-1:0][            3:0] err_src_o,
    output logic [PORTS-1:0][            3:0] err_unit_o,
    output logic [PORTS-1:0][LINE_ADDR_W-1:0] err_addr_o
);

  logic       [PORTS-1:0] port_req_valid;
  line_req_t  [PORTS-1:0] port_req;
  logic       [PORTS-1:0] port_rsp_valid;
  port_rsp_t  [PORTS-1:0] port_rsp;
  logic       [PORTS-1:0] port_rsp_pick_valid;
  port_rsp_t  [PORTS-1:0] port_rsp_pick;
  logic       [PORTS-1:0] port_pull_valid;
  logic       [PORTS-1:0] port_pull_ready;
  wr_pull_t   [PORTS-1:0] port_pull;
  logic       [PORTS-1:0] port_wdata_valid;
  logic       [PORTS-1:0] port_wdata_ready;
  wr_data_t   [PORTS-1:0] port_wdata;
  line_req_t  [BANKS-1:0] bank_req;
  port_rsp_t  [BANKS-1:0] bank_rsp;
  wr_pull_t   [BANKS-1:0] bank_pull;
  wr_data_t   [BANKS-1:0] bank_wdata;
  err_event_t [PORTS-1:0] err;

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    hdc_ingress #(
        .CFG (CFG),
        .PORT(port)
    ) u_ingress (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable_i),
        .contain_i       (contain_i),
        .awvalid_i       (awvalid_i[port]),
        .awready_o       (awready_o[port]),
        .awid_i          (awid_i[port]),
        .awaddr_i        (awaddr_i[port]),
        .awlen_i         (awlen_i[port]),
        .awsize_i        (awsize_i[port]),
        .awburst_i       (awburst_i[port]),
        .awlock_i        (awlock_i[port]),
        .awcache_i       (awcache_i[port]),
        .awprot_i        (3'd0),
        .awqos_i         (4'd0),
        .wvalid_i        (wvalid_i[port]),
        .wready_o        (wready_o[port]),
        .wdata_i         (wdata_i[port]),
        .wstrb_i         (wstrb_i[port]),
        .wlast_i         (wlast_i[port]),
        .wuser_i         (wuser_i[port]),
        .bvalid_o        (bvalid_o[port]),
        .bready_i        (bready_i[port]),
        .bid_o           (bid_o[port]),
        .bresp_o         (bresp_o[port]),
        .arvalid_i       (arvalid_i[port]),
        .arready_o       (arready_o[port]),
        .arid_i          (arid_i[port]),
        .araddr_i        (araddr_i[port]),
        .arlen_i         (arlen_i[port]),
        .arsize_i        (arsize_i[port]),
        .arburst_i       (arburst_i[port]),
        .arlock_i        (arlock_i[port]),
        .arcache_i       (arcache_i[port]),
        .arprot_i        (3'd0),
        .arqos_i         (4'd0),
        .rvalid_o        (rvalid_o[port]),
        .rready_i        (rready_i[port]),
        .rid_o           (rid_o[port]),
        .rdata_o         (rdata_o[port]),
        .rresp_o         (rresp_o[port]),
        .rlast_o         (rlast_o[port]),
        .ruser_o         (ruser_o[port]),
        .req_valid_o     (port_req_valid[port]),
        .req_o           (port_req[port]),
        .rsp_valid_i     (port_rsp_valid[port]),
        .rsp_i           (port_rsp[port]),
        .rsp_pick_valid_i(port_rsp_pick_valid[port]),
        .rsp_pick_i      (port_rsp_pick[port]),
        .pull_valid_i    (port_pull_valid[port]),
        .pull_ready_o    (port_pull_ready[port]),
        .pull_i          (port_pull[port]),
        .wdata_valid_o   (port_wdata_valid[port]),
        .wdata_ready_i   (port_wdata_ready[port]),
        .wdata_o         (port_wdata[port]),
        .hold_valid_i    (hold_valid_i),
        .hold_page_i     (hold_page_i),
        .rd_busy_o       (rd_busy_o[port]),
        .wr_busy_o       (wr_busy_o[port]),
        .err_o           (err[port])
    );

    assign err_valid_o[port] = err[port].valid;
    assign err_cls_o[port]   = err[port].cls;
    assign err_src_o[port]   = err[port].src;
    assign err_unit_o[port]  = err[port].unit;
    assign err_addr_o[port]  = err[port].addr;
  end

  assign port_req_valid_o = port_req_valid;
  assign port_rsp_valid_o = port_rsp_valid;

  hdc_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_req_valid_i     (port_req_valid),
      .port_req_i           (port_req),
      .bank_req_valid_o     (bank_req_valid_o),
      .bank_req_ready_i     (bank_req_ready_i),
      .bank_req_o           (bank_req),
      .bank_rsp_valid_i     (bank_rsp_valid_i),
      .bank_rsp_ready_o     (bank_rsp_ready_o),
      .bank_rsp_i           (bank_rsp),
      .port_rsp_valid_o     (port_rsp_valid),
      .port_rsp_o           (port_rsp),
      .port_rsp_pick_valid_o(port_rsp_pick_valid),
      .port_rsp_pick_o      (port_rsp_pick),
      .bank_pull_valid_i    (bank_pull_valid_i),
      .bank_pull_ready_o    (bank_pull_ready_o),
      .bank_pull_i          (bank_pull),
      .port_pull_valid_o    (port_pull_valid),
      .port_pull_ready_i    (port_pull_ready),
      .port_pull_o          (port_pull),
      .port_wdata_valid_i   (port_wdata_valid),
      .port_wdata_ready_o   (port_wdata_ready),
      .port_wdata_i         (port_wdata),
      .bank_wdata_valid_o   (bank_wdata_valid_o),
      .bank_wdata_o         (bank_wdata)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign bank_req_port_o[bank] = bank_req[bank].port;
    assign bank_req_id_o[bank] = bank_req[bank].id;
    assign bank_req_rob_o[bank] = bank_req[bank].rob;
    assign bank_req_wslot_o[bank] = bank_req[bank].wslot;
    assign bank_req_write_o[bank] = (bank_req[bank].op == LOP_WRITE);
    assign bank_req_alloc_o[bank] = bank_req[bank].alloc;
    assign bank_req_partial_o[bank] = bank_req[bank].partial;
    assign bank_req_addr_o[bank] = bank_req[bank].addr;

    assign bank_rsp[bank].port = bank_rsp_port_i[bank];
    assign bank_rsp[bank].kind = bank_rsp_write_i[bank] ? PRSP_WRITE : PRSP_READ;
    assign bank_rsp[bank].slot = bank_rsp_slot_i[bank];
    assign bank_rsp[bank].poison = bank_rsp_poison_i[bank];
    assign bank_rsp[bank].data = bank_rsp_data_i[bank];

    assign bank_pull[bank].port = bank_pull_port_i[bank];
    assign bank_pull[bank].wslot = bank_pull_wslot_i[bank];
    assign bank_pull[bank].bank = bank_id_t'(bank);
    assign bank_pull[bank].lb = bank_pull_lb_i[bank];

    assign bank_wdata_bank_o[bank] = bank_wdata[bank].bank;
    assign bank_wdata_lb_o[bank] = bank_wdata[bank].lb;
    assign bank_wdata_poison_o[bank] = bank_wdata[bank].poison;
    assign bank_wdata_mask_o[bank] = bank_wdata[bank].mask;
    assign bank_wdata_data_o[bank] = bank_wdata[bank].data;
  end

  // REORDER BUFFER PROBES
  // Read from inside port 0, so the tests can tell that their hazards occurred
  logic rob_pick;
  logic rob_fill;
  logic [ROB_SLOT_W-1:0] rob_fill_slot;

  assign rob_pick = gen_port[0].u_ingress.u_rob.pick;
  assign rob_fill = gen_port[0].u_ingress.u_rob.fill_i;
  assign rob_fill_slot = gen_port[0].u_ingress.u_rob.fill_slot_i;

  assign rob_full_o = !gen_port[0].u_ingress.u_rob.slot_free_o;
  // The ID's tail is the picked head, so the pick empties the list as the push joins it
  logic [ROB_SLOT_W-1:0] rob_pick_slot;
  logic rob_push;
  logic [ROB_SLOT_W-1:0] rob_push_slot;
  logic [AXI_ID_W-1:0] rob_push_id;

  assign rob_pick_slot = gen_port[0].u_ingress.u_rob.pick_slot;
  assign rob_push = gen_port[0].u_ingress.u_rob.u_order.push_i;
  assign rob_push_slot = gen_port[0].u_ingress.u_rob.u_order.push_entry_i;
  assign rob_push_id = gen_port[0].u_ingress.u_rob.u_order.push_id_i;
  assign rob_refill_o = rob_push && rob_pick
      && (gen_port[0].u_ingress.u_rob.u_order.entry_id_q[rob_pick_slot] == rob_push_id)
      && (gen_port[0].u_ingress.u_rob.u_order.tail_q[rob_push_id] == rob_pick_slot);
  assign rob_late_bypass_o = rob_refill_o && gen_port[0].u_ingress.u_rob.bypass_q;
  assign rob_late_full_o = rob_refill_o && rob_full_o;

  // A line pushed as its list empties is no head in the next cycle and is head
  // in the one after
  `HDC_ASSERT(rob_refill_late_a,
              rob_refill_o |=> !gen_port[0].u_ingress.u_rob.head[$past(rob_push_slot)]
              ##1 gen_port[0].u_ingress.u_rob.head[$past(rob_push_slot, 2)])

  assign rob_second_fill_o = rob_fill && rob_pick && gen_port[0].u_ingress.u_rob.second[rob_fill_slot]
      && gen_port[0].u_ingress.u_rob.id_grant[gen_port[0].u_ingress.u_rob.entry_id[rob_fill_slot]];
  assign rob_two_pops_o = rob_pick && gen_port[0].u_ingress.u_rob.bypass_q;

  // B ORDER PROBES
  logic b_pop;
  logic [$bits(gen_port[0].u_ingress.u_b.u_order.push_tail)-1:0] b_push_tail;

  assign b_pop = gen_port[0].u_ingress.u_b.u_order.pop_i;
  assign b_push_tail = gen_port[0].u_ingress.u_b.u_order.push_tail;
  assign b_refill_o = gen_port[0].u_ingress.u_b.u_order.push_i && b_pop
      && gen_port[0].u_ingress.u_b.u_order.member_q[b_push_tail]
      && (gen_port[0].u_ingress.u_b.u_order.entry_id_q[b_push_tail] == gen_port[0].u_ingress.u_b.u_order.push_id_i)
      && (gen_port[0].u_ingress.u_b.u_order.pop_entry_i == b_push_tail);
  `HDC_ASSERT(b_refill_late_a,
              b_refill_o |=> !gen_port[0].u_ingress.u_b.head[$past(gen_port[0].u_ingress.u_b.u_order.push_entry_i)]
              ##1 gen_port[0].u_ingress.u_b.head[$past(gen_port[0].u_ingress.u_b.u_order.push_entry_i, 2)])
  assign b_promote_o = b_pop && (gen_port[0].u_ingress.u_b.u_order.successor != '0);

endmodule
