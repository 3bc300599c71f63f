// Crossbar with the write line buffer of every port, on the pull and write data paths.

module hdc_wdata_path_formal
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned DATA_W = CFG.port_data_bits,
    localparam int unsigned SLOTS = CFG.wlb_entries,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned BURST_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Port side, free
    input logic       [PORTS-1:0]                wvalid_i,
    input logic       [PORTS-1:0][   DATA_W-1:0] wdata_i,
    input logic       [PORTS-1:0][ DATA_W/8-1:0] wstrb_i,
    input logic       [PORTS-1:0]                wlast_i,
    input logic       [PORTS-1:0][DATA_W/64-1:0] wuser_i,
    input logic       [PORTS-1:0]                open_valid_i,
    input line_addr_t [PORTS-1:0]                open_line_i,
    input axi_id_t    [PORTS-1:0]                open_id_i,
    input logic       [PORTS-1:0][  BURST_W-1:0] open_entry_i,
    input beat_plan_t [PORTS-1:0]                open_plan_i,
    input line_addr_t [PORTS-1:0]                check_line_i,
    input logic       [PORTS-1:0][    SLOTS-1:0] check_older_i,
    input logic       [PORTS-1:0]                issue_take_i,
    input logic       [PORTS-1:0]                done_i,
    input logic       [PORTS-1:0][   SLOT_W-1:0] done_slot_i,

    // Bank side, free except that a bank names itself in its pulls
    input logic      [BANKS-1:0] bank_pull_valid_i,
    input port_id_t  [BANKS-1:0] bank_pull_port_i,
    input wlb_slot_t [BANKS-1:0] bank_pull_wslot_i,
    input lb_idx_t   [BANKS-1:0] bank_pull_lb_i
);

  logic     [PORTS-1:0] port_pull_valid;
  logic     [PORTS-1:0] port_pull_ready;
  wr_pull_t [PORTS-1:0] port_pull;
  logic     [PORTS-1:0] port_wdata_valid;
  logic     [PORTS-1:0] port_wdata_ready;
  wr_data_t [PORTS-1:0] port_wdata;
  wr_pull_t [BANKS-1:0] bank_pull;
  logic     [BANKS-1:0] bank_pull_ready;
  logic     [BANKS-1:0] bank_wdata_valid;
  wr_data_t [BANKS-1:0] bank_wdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign bank_pull[bank].port = bank_pull_port_i[bank];
    assign bank_pull[bank].wslot = bank_pull_wslot_i[bank];
    assign bank_pull[bank].bank = bank_id_t'(bank);
    assign bank_pull[bank].lb = bank_pull_lb_i[bank];
  end

  hdc_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_req_valid_i     ('0),
      .port_req_i           ('0),
      .bank_req_valid_o     (),
      .bank_req_ready_i     ('0),
      .bank_req_o           (),
      .bank_rsp_valid_i     ('0),
      .bank_rsp_ready_o     (),
      .bank_rsp_i           ('0),
      .port_rsp_valid_o     (),
      .port_rsp_o           (),
      .port_rsp_pick_valid_o(),
      .port_rsp_pick_o      (),
      .bank_pull_valid_i    (bank_pull_valid_i),
      .bank_pull_ready_o    (bank_pull_ready),
      .bank_pull_i          (bank_pull),
      .port_pull_valid_o    (port_pull_valid),
      .port_pull_ready_i    (port_pull_ready),
      .port_pull_o          (port_pull),
      .port_wdata_valid_i   (port_wdata_valid),
      .port_wdata_ready_o   (port_wdata_ready),
      .port_wdata_i         (port_wdata),
      .bank_wdata_valid_o   (bank_wdata_valid),
      .bank_wdata_o         (bank_wdata)
  );

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    hdc_wlb #(
        .PORT  (port),
        .DATA_W(DATA_W),
        .SLOTS (SLOTS),
        .BURSTS(SLOTS)
    ) u_wlb (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (enable_i),
        .wvalid_i         (wvalid_i[port]),
        .wready_o         (),
        .wdata_i          (wdata_i[port]),
        .wstrb_i          (wstrb_i[port]),
        .wlast_i          (wlast_i[port]),
        .wuser_i          (wuser_i[port]),
        .open_valid_i     (open_valid_i[port]),
        .open_line_i      (open_line_i[port]),
        .open_id_i        (open_id_i[port]),
        .open_entry_i     (open_entry_i[port]),
        .open_plan_i      (open_plan_i[port]),
        .open_take_o      (),
        .check_line_i     (check_line_i[port]),
        .check_older_i    (check_older_i[port]),
        .check_hit_o      (),
        .issue_valid_o    (),
        .issue_slot_o     (),
        .issue_line_o     (),
        .issue_id_o       (),
        .issue_partial_o  (),
        .issue_entry_o    (),
        .issue_take_i     (issue_take_i[port]),
        .slot_page_o      (),
        .done_i           (done_i[port]),
        .done_slot_i      (done_slot_i[port]),
        .line_done_o      (),
        .line_done_entry_o(),
        .pull_valid_i     (port_pull_valid[port]),
        .pull_ready_o     (port_pull_ready[port]),
        .pull_i           (port_pull[port]),
        .wdata_valid_o    (port_wdata_valid[port]),
        .wdata_ready_i    (port_wdata_ready[port]),
        .wdata_o          (port_wdata[port]),
        .err_o            (),
        .poison_o         (),
        .poison_room_i    (1'b1)
    );
  end

  // RESET FIRST, INPUTS FREE
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // WRITE DATA NEVER WAITS
  // Every port takes each pull at once and its data reaches the bank a fixed
  // time later, and a bank has one pull on its pins, so no two ports offer
  // data to one bank in the same cycle.
  always_comb begin
    if (started_q && rst_ni) begin
      for (int port = 0; port < int'(PORTS); port++) begin
        assert (port_pull_ready[port]);
        assert (port_wdata_valid[port] == port_wdata_ready[port]);
        for (int other = port + 1; other < int'(PORTS); other++) begin
          assert (!(port_pull_valid[port] && port_pull_valid[other] &&
                    port_pull[port].bank == port_pull[other].bank));
          assert (!(port_wdata_valid[port] && port_wdata_valid[other] &&
                    port_wdata[port].bank == port_wdata[other].bank));
        end
      end
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        assert ((u_xbar.wdata_want[bank] & (u_xbar.wdata_want[bank] - 1'b1)) == '0);
        assert (u_xbar.wdata_grant[bank] == u_xbar.wdata_want[bank]);
      end
    end
  end

  // Helper invariants for the induction
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_invariant
    always_comb begin
      if (started_q && rst_ni) begin
        assert (gen_port[port].u_wlb.out_count <= 1);
        assert (gen_port[port].u_wlb.u_out.write_ptr_q ==
                (gen_port[port].u_wlb.u_out.read_ptr_q ^ gen_port[port].u_wlb.u_out.count_q[0]));
      end
    end

    for (genvar other = port + 1; other < PORTS; other++) begin : gen_pair
      always_comb begin
        if (started_q && rst_ni) begin
          assert (!(gen_port[port].u_wlb.read_valid_q && gen_port[other].u_wlb.read_valid_q &&
                    gen_port[port].u_wlb.read_bank_q == gen_port[other].u_wlb.read_bank_q));
        end
      end
    end
  end

endmodule
