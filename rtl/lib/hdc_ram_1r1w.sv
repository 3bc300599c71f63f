// Two-port RAM with one read and one write port on one clock.

`include "hdc_assert.svh"

`ifdef SYNTHESIS
`define HDC_RAM_ARRAYS
`elsif HDC_RAM_TILED
`define HDC_RAM_ARRAYS
`endif

// A read of the row written in the same cycle returns the old contents. The
// flop arrays do so by construction. For the register-file macros we rely on
// the read being sampled at the clock edge before the write lands, which is
// how their timing views are built (read and write both registered on the
// rising edge). A user that needs the new data must bypass it.
module hdc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

`ifdef HDC_RAM_ARRAYS

  hdc_ram_1r1w_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

`else

  // SIMULATION MODEL
  `include "hdc_ram_model.svh"

  // Read before write gives the old data on a collision. Testbench flips land
  // after both.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : access
    if (re_i) begin
      rdata_q <= memory[raddr_i];
      report_read(int'(raddr_i));
    end
    if (we_i) begin
      memory[waddr_i] = wdata_i;
    end
    apply_flips();
  end
  /* verilator lint_on BLKSEQ */

  assign rdata_o = rdata_q;

  // CHECKS
  `HDC_ASSERT(read_known_a, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `HDC_ASSERT(write_known_a, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `HDC_ASSERT(read_range_a, re_i |-> (int'(raddr_i) < int'(DEPTH)), clk_i, 1'b1)
  `HDC_ASSERT(write_range_a, we_i |-> (int'(waddr_i) < int'(DEPTH)), clk_i, 1'b1)

`endif

  `HDC_ASSERT_INIT(shape_a, DEPTH >= 2 && WIDTH >= 1)

endmodule
