// Shared cover module and the coverage writer of every testbench.

`include "hdc_assert.svh"

// Uncorrectable errors of the line RAMs outside the data array
module hdc_cov_line_ram (
    input logic clk_i,
    input logic rst_ni,
    input logic double_error_i
);

  `HDC_COVER(cp_line_ram_double_error, double_error_i)

endmodule

// Counts are written from a final block, and from Verilator's exit callback
// when an assertion stops the run, so a failing test still leaves its data.
module hdc_cov_dump;

  import "DPI-C" function void hdc_cov_start();
  import "DPI-C" function void hdc_cov_write();

  initial begin
    hdc_cov_start();
  end

  final begin
    hdc_cov_write();
  end

endmodule
