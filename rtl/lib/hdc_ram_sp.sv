// Single-port RAM: one read or one write a cycle, read data the next cycle.

`include "hdc_assert.svh"

`ifdef SYNTHESIS
`define HDC_RAM_ARRAYS
`elsif HDC_RAM_TILED
`define HDC_RAM_ARRAYS
`endif

module hdc_ram_sp #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o   // after a read only; not defined after a write
);

`ifdef HDC_RAM_ARRAYS

  hdc_ram_sp_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

`else

  // SIMULATION MODEL
  `include "hdc_ram_model.svh"

  // Testbench flips land after this edge's read and write
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : access
    if (req_i && !we_i) begin
      rdata_q <= memory[addr_i];
      report_read(int'(addr_i));
    end
    if (req_i && we_i) begin
      memory[addr_i] = wdata_i;
    end
    apply_flips();
  end
  /* verilator lint_on BLKSEQ */

  assign rdata_o = rdata_q;

  // CHECKS
  `HDC_ASSERT(request_known_a, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `HDC_ASSERT(address_range_a, req_i |-> (int'(addr_i) < int'(DEPTH)), clk_i, 1'b1)

`endif

  `HDC_ASSERT_INIT(shape_a, DEPTH >= 2 && WIDTH >= 1)

endmodule
