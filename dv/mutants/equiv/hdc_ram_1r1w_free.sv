// Two-port RAM with free read data, so an equivalence run compares its pins instead of its rows
// and can name them from above.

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

  // Left undriven here, the proof script makes it a free input
  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
