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

    // Next line operation, from the burst register
    output logic       op_valid_o,
    output line_addr_t op_line_o,
    output axi_id_t    op_id_o,
    output logic       op_alloc_o,
    output beat_plan_t op_plan_o,
    input  logic       op_take_i,

    // The burst being split and the lines it can touch
    output logic       held_o,
    output line_span_t held_span_o,
    output logic       held_span_wide_o, // lines not yet known, whole page

    // The burst accepted behind it
    output logic       next_held_o,
    output line_span_t next_span_o,
    output logic       next_span_wide_o,

    // Which register a handshake loads, and the move of the waiting burst
    output logic load_burst_o,
    output logic load_next_o,
    output logic promote_o
);

  // AR fields as the span is worked out from them
  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } ar_copy_t;

  // A burst register and what the ordering checks know of it
  typedef struct packed {
    burst_t     burst;
    ar_copy_t   copy;
    line_span_t span;
    logic       wide;
  } held_t;

  logic       accept;
  burst_t     start;
  ar_copy_t   start_copy;
  held_t      start_held;
  logic       burst_valid_q;
  held_t      burst_q;
  logic       next_valid_q;
  held_t      next_q;
  line_step_t step;
  logic       burst_free;

  // The next burst register has room from its flop, so AR ready reaches
  // no issue logic
  assign arready_o = enable_i && !next_valid_q;
  assign accept = arvalid_i && arready_o;

  // BURST START
  // ARCACHE[3:2] both clear asks for no allocation
  assign start = burst_start(arid_i, araddr_i, arlen_i, arsize_i, arburst_i, |arcache_i[3:2]);
  assign start_copy = '{addr: araddr_i, len: arlen_i, size: arsize_i, burst: arburst_i};

  always_comb begin
    start_held           = '0;
    start_held.burst     = start;
    start_held.copy      = start_copy;
    start_held.span.page = araddr_i[ADDR_W-1:PAGE_OFFSET_W];
    start_held.wide      = 1'b1;
  end

  // CURRENT LINE
  // The register holds the line that is up. Its successor is stepped from
  // the same flops while the line is checked, and the take only selects it.
  assign step = line_step(burst_q.burst);

  assign op_valid_o = burst_valid_q;
  assign op_line_o  = step.line;
  assign op_id_o    = burst_q.burst.id;
  assign op_alloc_o = burst_q.burst.alloc;
  assign op_plan_o  = step.plan;

  assign burst_free = !burst_valid_q || (op_take_i && step.plan.last);

  // SPANS
  // Worked out in the cycle after the handshake from the copy of the AR
  // fields, with the whole page standing in until then
  function automatic held_t settle(held_t held);
    held_t settled;
    settled = held;
    if (held.wide) begin
      settled.span = line_span(held.copy.addr, held.copy.len, held.copy.size, held.copy.burst);
      settled.wide = 1'b0;
    end
    return settled;
  endfunction

  // BURST REGISTERS
  held_t burst_d;
  held_t next_d;
  logic  burst_valid_d;
  logic  next_valid_d;

  assign promote_o    = burst_free && next_valid_q;
  assign load_burst_o = accept && burst_free && !next_valid_q;
  assign load_next_o  = accept && !load_burst_o;

  always_comb begin
    burst_d = settle(burst_q);
    next_d = settle(next_q);
    burst_valid_d = burst_valid_q;
    next_valid_d = next_valid_q;
    if (burst_valid_q && op_take_i && !step.plan.last) begin
      burst_d.burst = step.rest;
    end
    if (promote_o) begin
      burst_d = settle(next_q);
      next_valid_d = 1'b0;
    end else if (load_burst_o) begin
      burst_d = start_held;
      burst_valid_d = 1'b1;
    end else if (burst_free) begin
      burst_valid_d = 1'b0;
    end
    if (load_next_o) begin
      next_d = start_held;
      next_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      next_valid_q  <= 1'b0;
      burst_q       <= '0;
      next_q        <= '0;
    end else begin
      burst_valid_q <= burst_valid_d;
      next_valid_q  <= next_valid_d;
      burst_q       <= burst_d;
      next_q        <= next_d;
    end
  end

  assign held_o = burst_valid_q;
  assign held_span_o = burst_q.span;
  assign held_span_wide_o = burst_q.wide;
  assign next_held_o = next_valid_q;
  assign next_span_o = next_q.span;
  assign next_span_wide_o = next_q.wide;

  // CHECKS
  `HDC_ASSERT(take_valid_a, op_take_i |-> op_valid_o)
  `HDC_ASSERT(next_behind_a, next_valid_q |-> burst_valid_q)
  `HDC_ASSERT(load_onehot_a, $onehot0({load_burst_o, load_next_o}))
  `HDC_ASSERT(promote_alone_a, promote_o |-> !accept)
  `HDC_COVER(ar_multi_line_c, burst_valid_q && op_take_i && !step.plan.last)
  `HDC_COVER(ar_next_waits_c, next_valid_q && !burst_free)
  `HDC_COVER(ar_promote_c, promote_o)
  `HDC_COVER(ar_back_to_back_c, load_next_o && op_take_i && step.plan.last)

endmodule
