// Write address channel and the split of write bursts into line operations.

`include "hdc_assert.svh"

module hdc_ingress_aw
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
#(
    parameter  int unsigned BURSTS  = 32,
    localparam int unsigned BURST_W = $clog2(BURSTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,

    // Burst entry for the B response, taken at the AW handshake
    input  logic               entry_free_i,
    input  logic [BURST_W-1:0] entry_i,
    output logic               entry_take_o,

    // Next line operation, taken when a write slot is free
    output logic                     op_valid_o,
    output line_addr_t               op_line_o,
    output axi_id_t                  op_id_o,
    output logic       [BURST_W-1:0] op_entry_o,
    output beat_plan_t               op_plan_o,
    input  logic                     op_take_i,

    // Lines of the burst being split and of one accepted in this cycle, for
    // the read-after-write check
    output logic                     split_valid_o,
    output logic       [BURST_W-1:0] split_entry_o,
    output line_span_t               split_span_o,
    output logic                     split_span_wide_o,  // lines not yet known, whole page
    output logic                     accept_o,
    output page_addr_t               accept_page_o
);

  burst_t                   burst_q;
  logic                     burst_valid_q;
  logic       [BURST_W-1:0] entry_q;
  line_span_t               span_q;
  line_step_t               step;
  logic                     accept;
  burst_t                   start;

  assign awready_o = enable_i && !burst_valid_q && entry_free_i;
  assign accept = awvalid_i && awready_o;
  assign entry_take_o = accept;

  assign start = burst_start(awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, 1'b1);

  // LINES TOUCHED
  // The span is worked out in the cycle after the handshake from a copy of
  // the AW fields. Until then the burst is taken to cover its whole page.
  logic             span_wide_q;
  addr_t            span_addr_q;
  logic       [7:0] span_len_q;
  logic       [2:0] span_size_q;
  logic       [1:0] span_burst_q;
  line_span_t       late_span;

  assign late_span = line_span(span_addr_q, span_len_q, span_size_q, span_burst_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_wide_q <= 1'b0;
      span_q <= '0;
    end else begin
      span_wide_q <= accept;
      if (accept) begin
        span_q.page <= awaddr_i[ADDR_W-1:PAGE_OFFSET_W];
      end else if (span_wide_q) begin
        span_q <= late_span;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      span_addr_q  <= awaddr_i;
      span_len_q   <= awlen_i;
      span_size_q  <= awsize_i;
      span_burst_q <= awburst_i;
    end
  end

  // SPLIT
  assign step = line_step(burst_q);

  assign op_valid_o = burst_valid_q;
  assign op_line_o = step.line;
  assign op_id_o = burst_q.id;
  assign op_entry_o = entry_q;
  assign op_plan_o = step.plan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_q <= '0;
      entry_q <= '0;
    end else if (accept) begin
      burst_valid_q <= 1'b1;
      burst_q <= start;
      entry_q <= entry_i;
    end else if (op_take_i) begin
      burst_valid_q <= !step.plan.last;
      burst_q <= step.rest;
    end
  end

  assign split_valid_o = burst_valid_q;
  assign split_entry_o = entry_q;
  assign split_span_o = span_q;
  assign split_span_wide_o = span_wide_q;
  assign accept_o = accept;
  assign accept_page_o = awaddr_i[ADDR_W-1:PAGE_OFFSET_W];

  // CHECKS
  `HDC_ASSERT(take_valid_a, op_take_i |-> op_valid_o)
  `HDC_ASSERT(span_order_a, (burst_valid_q && !span_wide_q) |-> (span_q.low <= span_q.high))
  `HDC_COVER(aw_wrap_lines_c,
             span_wide_q && (span_burst_q == BURST_WRAP) && (late_span.low != late_span.high))

endmodule
