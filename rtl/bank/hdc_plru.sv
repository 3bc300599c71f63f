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

    input  set_t             read_set_i,   // a cycle ahead of the bits
    output logic [NODES-1:0] read_bits_o,
    output logic             read_new_o,   // the set is being written, use the new bits
    output logic [NODES-1:0] new_bits_o,

    input logic update_i,
    input set_t update_set_i,
    input way_t update_way_i
);

  logic [SETS-1:0][NODES-1:0] bits_q;
  logic [NODES-1:0] base;
  logic [NODES-1:0] base_q;
  logic [NODES-1:0] touched;
  logic update_q;
  set_t update_set_q;
  way_t update_way_q;
  logic [NODES-1:0] read_bits_q;
  set_t read_set_q;

  // The update is registered with the bits it starts from and written a cycle
  // later, so that stage 5's decision ends at flops. A read of the set being
  // written takes the new bits, as if the update had been written in the
  // cycle it was made. The reader chooses between the two, so that the choice
  // comes last.
  always_comb begin
    base = bits_q[update_set_i[$clog2(SETS)-1:0]];
    if (update_q && update_set_q == update_set_i) begin
      base = touched;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
      update_set_q <= '0;
      update_way_q <= '0;
      base_q <= '0;
    end else begin
      update_q <= update_i;
      if (update_i) begin
        update_set_q <= update_set_i;
        update_way_q <= update_way_i;
        base_q <= base;
      end
    end
  end

  // Each node on the path points at the half just used
  always_comb begin
    int unsigned node;
    logic side;
    touched = base_q;
    node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      side = update_way_q[LEVELS-1-level];
      touched[node] = side;
      node = 2 * node + 1 + int'(side);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (update_q) begin
      bits_q[update_set_q[$clog2(SETS)-1:0]] <= touched;
    end
  end

  // READ
  // The set is read a cycle ahead and registered, taking the update being
  // written. The update made meanwhile is offered beside it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bits_q <= '0;
      read_set_q <= '0;
    end else begin
      read_set_q <= read_set_i;
      if (update_q && update_set_q == read_set_i) begin
        read_bits_q <= touched;
      end else begin
        read_bits_q <= bits_q[read_set_i[$clog2(SETS)-1:0]];
      end
    end
  end

  assign read_bits_o = read_bits_q;
  assign read_new_o = update_q && update_set_q == read_set_q;
  assign new_bits_o = touched;

  // CHECKS
  `HDC_ASSERT_KNOWN(update_known_a, update_i)
  `HDC_ASSERT_INIT(shape_a, WAYS == (1 << LEVELS) && WAYS <= MAX_WAYS && SETS <= (1 << SET_W))

endmodule
