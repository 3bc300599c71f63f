// Tree pseudo-LRU bits of every set in a bank, held in flops.

`include "hdc_assert.svh"

module hdc_plru
  import hdc_bank_pkg::*;
#(
    parameter  int unsigned SETS   = 128,
    parameter  int unsigned WAYS   = 16,
    localparam int unsigned NODES  = WAYS - 1,
    localparam int unsigned LEVELS = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  set_t             read_set_i,
    output logic [NODES-1:0] read_bits_o,

    input logic update_i,
    input set_t update_set_i,
    input way_t update_way_i
);

  logic [SETS-1:0][NODES-1:0] bits_q;
  logic [NODES-1:0] touched;

  // Each node on the path points at the half just used
  always_comb begin
    int unsigned node;
    logic side;
    touched = bits_q[update_set_i[$clog2(SETS)-1:0]];
    node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      side = update_way_i[LEVELS-1-level];
      touched[node] = side;
      node = 2 * node + 1 + int'(side);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (update_i) begin
      bits_q[update_set_i[$clog2(SETS)-1:0]] <= touched;
    end
  end

  assign read_bits_o = bits_q[read_set_i[$clog2(SETS)-1:0]];

  // CHECKS
  `HDC_ASSERT_KNOWN(update_known_a, update_i)
  `HDC_ASSERT_INIT(shape_a, WAYS == (1 << LEVELS) && WAYS <= MAX_WAYS && SETS <= (1 << SET_W))

endmodule
