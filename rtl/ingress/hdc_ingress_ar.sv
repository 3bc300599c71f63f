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
    output line_span_t held_span_o
);

  burst_t     burst_q;
  burst_t     burst_d;
  logic       burst_valid_q;
  logic       burst_valid_d;
  burst_t     current;
  line_span_t span_q;
  line_step_t step;
  logic       accept;

  assign arready_o = enable_i && !burst_valid_q;
  assign accept = arvalid_i && arready_o;

  // CURRENT BURST
  // ARCACHE[3:2] both clear asks for no allocation
  always_comb begin
    if (burst_valid_q) begin
      current = burst_q;
    end else begin
      current = burst_start(arid_i, araddr_i, arlen_i, arsize_i, arburst_i, |arcache_i[3:2]);
    end
  end

  assign step = line_step(current);

  assign op_valid_o = burst_valid_q || accept;
  assign op_line_o = step.line;
  assign op_id_o = current.id;
  assign op_alloc_o = current.alloc;
  assign op_plan_o = step.plan;

  // BURST REGISTER
  always_comb begin
    burst_d = burst_q;
    burst_valid_d = burst_valid_q;
    if (op_valid_o) begin
      if (op_take_i) begin
        burst_d = step.rest;
        burst_valid_d = !step.plan.last;
      end else begin
        burst_d = current;
        burst_valid_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_q <= '0;
      span_q <= '0;
    end else begin
      burst_valid_q <= burst_valid_d;
      burst_q <= burst_d;
      if (accept) begin
        span_q <= line_span(araddr_i, arlen_i, arsize_i, arburst_i);
      end
    end
  end

  assign held_o = burst_valid_q;
  assign held_span_o = span_q;

  // CHECKS
  `HDC_ASSERT(take_valid_a, op_take_i |-> op_valid_o)
  `HDC_COVER(ar_multi_line_c, burst_valid_q && op_take_i && !step.plan.last)
  `HDC_COVER(ar_held_first_c, accept && !op_take_i)

endmodule
