// Read address channel and the split of read bursts into line operations.

`include "hdc_assert.svh"

module hdc_ingress_ar
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic [           3:2] arcache_i,  // allocate bits

    // Next line operation; the first one of a burst comes straight from AR
    output logic       op_valid_o,
    output line_addr_t op_line_o,
    output axi_id_t    op_id_o,
    output logic       op_alloc_o,
    output beat_plan_t op_plan_o,
    input  logic       op_take_i,

    // A burst accepted in an earlier cycle and the lines it can touch
    output logic       held_o,
    output line_span_t held_span_o,
    output logic       held_span_wide_o  // lines not yet known, whole page
);

  burst_t     burst_q;
  burst_t     burst_d;
  logic       burst_valid_q;
  logic       burst_valid_d;
  logic       advance_q;  // the line of burst_q that was up is issued
  logic       advance_d;
  burst_t     start;
  burst_t     held;
  line_span_t span_q;
  burst_t     base_rest;
  line_addr_t held_line;
  beat_plan_t held_plan;
  line_addr_t start_line;
  beat_plan_t start_plan;
  logic       accept;

  assign arready_o = enable_i && !burst_valid_q;
  assign accept = arvalid_i && arready_o;

  // CURRENT BURST
  // ARCACHE[3:2] both clear asks for no allocation
  assign start = burst_start(arid_i, araddr_i, arlen_i, arsize_i, arburst_i, |arcache_i[3:2]);

  // The burst register moves past an issued line in the cycle after the
  // issue, so the take strobe only reaches a flag and the valid bit, and the
  // AR pins reach only the start of a burst. A held burst is stepped twice in
  // a cycle, from flops.
  assign base_rest = line_step(burst_q).rest;
  assign held = advance_q ? base_rest : burst_q;
  assign held_line = line_step(held).line;
  assign held_plan = line_step(held).plan;
  assign start_line = line_step(start).line;
  assign start_plan = line_step(start).plan;

  assign op_valid_o = burst_valid_q || accept;
  assign op_line_o = burst_valid_q ? held_line : start_line;
  assign op_id_o = burst_valid_q ? burst_q.id : start.id;
  assign op_alloc_o = burst_valid_q ? burst_q.alloc : start.alloc;
  assign op_plan_o = burst_valid_q ? held_plan : start_plan;

  // BURST REGISTER
  always_comb begin
    burst_d = burst_q;
    burst_valid_d = burst_valid_q;
    advance_d = advance_q;
    if (burst_valid_q) begin
      burst_d   = held;
      advance_d = op_take_i;
      if (op_take_i) begin
        burst_valid_d = !held_plan.last;
      end
    end else if (accept) begin
      burst_d = start;
      advance_d = op_take_i;
      burst_valid_d = !op_take_i || !start_plan.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_q <= '0;
      advance_q <= 1'b0;
    end else begin
      burst_valid_q <= burst_valid_d;
      burst_q <= burst_d;
      advance_q <= advance_d;
    end
  end

  // LINES TOUCHED
  // Worked out in the cycle after the handshake from a copy of the AR
  // fields, with the whole page standing in until then
  logic        span_wide_q;
  addr_t       span_addr_q;
  logic  [7:0] span_len_q;
  logic  [2:0] span_size_q;
  logic  [1:0] span_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_wide_q <= 1'b0;
      span_q <= '0;
    end else begin
      span_wide_q <= accept;
      if (accept) begin
        span_q.page <= araddr_i[ADDR_W-1:PAGE_OFFSET_W];
      end else if (span_wide_q) begin
        span_q <= line_span(span_addr_q, span_len_q, span_size_q, span_burst_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      span_addr_q  <= araddr_i;
      span_len_q   <= arlen_i;
      span_size_q  <= arsize_i;
      span_burst_q <= arburst_i;
    end
  end

  assign held_o = burst_valid_q;
  assign held_span_o = span_q;
  assign held_span_wide_o = span_wide_q;

  // CHECKS
  `HDC_ASSERT(take_valid_a, op_take_i |-> op_valid_o)
  `HDC_ASSERT(advance_not_last_a, (burst_valid_q && advance_q) |-> !line_step(burst_q).plan.last)
  `HDC_COVER(ar_multi_line_c, burst_valid_q && op_take_i && !held_plan.last)
  `HDC_COVER(ar_held_first_c, accept && !op_take_i)

endmodule
