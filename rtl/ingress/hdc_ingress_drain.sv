// Issued line operations of one port, and which of them are on the page of a flip hold.

`include "hdc_assert.svh"

module hdc_ingress_drain
  import hdc_pkg::*;
#(
    parameter  int unsigned RD_COUNT = 64,
    parameter  int unsigned WR_COUNT = 32,
    localparam int unsigned RD_W     = $clog2(RD_COUNT),
    localparam int unsigned WR_W     = $clog2(WR_COUNT)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input page_addr_t hold_page_i,

    // Read line operations by reorder buffer slot
    input  logic                      rd_issue_i,
    input  logic       [    RD_W-1:0] rd_issue_slot_i,
    input  page_addr_t                rd_issue_page_i,
    input  logic                      rd_done_i,
    input  logic       [    RD_W-1:0] rd_done_slot_i,
    input  page_addr_t [RD_COUNT-1:0] rd_slot_page_i,   // written a cycle after the issue
    output logic       [RD_COUNT-1:0] rd_busy_o,        // issued, data not yet back
    output logic       [RD_COUNT-1:0] rd_drain_o,       // busy and on the hold page

    // Write line operations by write line buffer slot
    input  logic                      wr_issue_i,
    input  logic       [    WR_W-1:0] wr_issue_slot_i,
    input  logic                      wr_done_i,
    input  logic       [    WR_W-1:0] wr_done_slot_i,
    input  page_addr_t [WR_COUNT-1:0] wr_slot_page_i,   // written at the slot's open
    output logic       [WR_COUNT-1:0] wr_busy_o,        // issued, not yet performed
    output logic       [WR_COUNT-1:0] wr_drain_o        // busy and on the hold page
);

  // ISSUED OPERATIONS
  // A read's bit is set from a register a cycle after its issue, off the late
  // slot choice of the reorder buffer, and the busy output shows it from the
  // issue on.
  logic       [RD_COUNT-1:0] rd_busy_q;
  logic       [WR_COUNT-1:0] wr_busy_q;
  logic                      rd_issued_q;
  logic       [    RD_W-1:0] rd_issued_slot_q;
  page_addr_t                rd_issued_page_q;
  logic       [RD_COUNT-1:0] rd_issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issued_q      <= 1'b0;
      rd_issued_slot_q <= '0;
    end else begin
      rd_issued_q      <= rd_issue_i;
      rd_issued_slot_q <= rd_issue_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_issued_page_q <= rd_issue_page_i;
  end

  assign rd_issued = rd_issued_q ? (RD_COUNT'(1) << rd_issued_slot_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
    end else begin
      if (rd_done_i) begin
        rd_busy_q[rd_done_slot_i] <= 1'b0;
      end
      if (rd_issued_q) begin
        rd_busy_q[rd_issued_slot_q] <= 1'b1;
      end
      if (wr_done_i) begin
        wr_busy_q[wr_done_slot_i] <= 1'b0;
      end
      if (wr_issue_i) begin
        wr_busy_q[wr_issue_slot_i] <= 1'b1;
      end
    end
  end

  assign rd_busy_o = rd_busy_q | rd_issued;
  assign wr_busy_o = wr_busy_q;

  // HOLD PAGE MATCH
  // Every slot compares its stored page with a local copy of the hold page
  // into a register. The copy keeps these compares off the hold page net,
  // which also feeds the hold check on the issue path. A read slot's page is
  // written in the cycle its busy bit is set, so in that cycle the issued page
  // is compared in its place. The drain outputs are exact from the third cycle
  // of a hold page on, and the flip sequencer samples them in the fourth.
  page_addr_t                hold_page_q;
  logic       [RD_COUNT-1:0] rd_on_page_q;
  logic       [WR_COUNT-1:0] wr_on_page_q;
  logic                      rd_issued_on_page;

  assign rd_issued_on_page = (rd_issued_page_q == hold_page_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_page_q  <= '0;
      rd_on_page_q <= '0;
      wr_on_page_q <= '0;
    end else begin
      hold_page_q <= hold_page_i;
      for (int slot = 0; slot < int'(RD_COUNT); slot++) begin
        rd_on_page_q[slot] <= rd_issued[slot] ? rd_issued_on_page :
                                                (rd_slot_page_i[slot] == hold_page_q);
      end
      for (int slot = 0; slot < int'(WR_COUNT); slot++) begin
        wr_on_page_q[slot] <= (wr_slot_page_i[slot] == hold_page_q);
      end
    end
  end

  assign rd_drain_o = rd_busy_q & rd_on_page_q;
  assign wr_drain_o = wr_busy_q & wr_on_page_q;

  // CHECKS
`ifndef SYNTHESIS
  logic [RD_COUNT-1:0] rd_on_page_now;
  logic [WR_COUNT-1:0] wr_on_page_now;

  always_comb begin
    for (int slot = 0; slot < int'(RD_COUNT); slot++) begin
      rd_on_page_now[slot] = (rd_slot_page_i[slot] == hold_page_q);
    end
    for (int slot = 0; slot < int'(WR_COUNT); slot++) begin
      wr_on_page_now[slot] = (wr_slot_page_i[slot] == hold_page_q);
    end
  end

  `HDC_ASSERT(rd_issue_free_a, rd_issue_i |-> !rd_busy_o[rd_issue_slot_i])
  `HDC_ASSERT(wr_issue_free_a, wr_issue_i |-> !wr_busy_q[wr_issue_slot_i])
  `HDC_ASSERT(rd_done_busy_a, rd_done_i |-> rd_busy_q[rd_done_slot_i])
  `HDC_ASSERT(rd_done_issued_a, rd_done_i |-> !rd_issued[rd_done_slot_i])
  `HDC_ASSERT(wr_done_busy_a, wr_done_i |-> wr_busy_q[wr_done_slot_i])
  `HDC_ASSERT(rd_slot_page_a, rd_issued_q |=> (rd_slot_page_i[$past(rd_issued_slot_q)] == $past
                              (rd_issued_page_q)))
  `HDC_ASSERT(rd_drain_exact_a, $stable(hold_page_q)
                                |-> (rd_drain_o == (rd_busy_q & rd_on_page_now)))
  `HDC_ASSERT(wr_drain_exact_a, $stable(hold_page_q)
                                |-> (wr_drain_o == (wr_busy_q & wr_on_page_now)))
  for (genvar slot = 0; slot < WR_COUNT; slot++) begin : gen_wr_checks
    `HDC_ASSERT(wr_slot_page_a,
                (wr_issue_i && (wr_issue_slot_i == WR_W'(slot))) |=> $stable(wr_slot_page_i[slot]))
  end
  `HDC_COVER(rd_drain_other_page_c, |(rd_busy_q & ~rd_on_page_q))
  `HDC_COVER(wr_drain_other_page_c, |(wr_busy_q & ~wr_on_page_q))
  `HDC_COVER(rd_issued_on_page_c, rd_issued_q && rd_issued_on_page)
`endif

endmodule
