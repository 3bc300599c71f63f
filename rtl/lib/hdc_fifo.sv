// Flop FIFO with a valid/ready handshake on both sides.

`include "hdc_assert.svh"

// Input ready is the registered not-full flag, so no path runs from output
// ready to input ready. A FIFO of two or more entries passes one item a cycle.
module hdc_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [COUNT_W-1:0] count_o
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  T storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  // A depth that is not a power of two leaves pointer values past the last entry. They are
  // never reached, but an indexed read of them is undefined in synthesis, so there each entry
  // is selected by its own compare and an unused pointer value reads zero.
  if (DEPTH == 1) begin : gen_one
    logic unused_ptr;

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[0] <= in_data_i;
      end
    end

    assign out_data_o = storage_q[0];
    assign unused_ptr = ^{write_ptr_q, read_ptr_q};
  end else begin : gen_many
    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[write_ptr_q] <= in_data_i;
      end
    end

    if (DEPTH == (1 << PTR_W)) begin : gen_read_index
      assign out_data_o = storage_q[read_ptr_q];
    end else begin : gen_read_select
      always_comb begin
        out_data_o = '0;
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (read_ptr_q == PTR_W'(entry)) out_data_o = storage_q[entry];
        end
      end
    end
  end

  assign in_ready_o = (count_q != FULL);
  assign out_valid_o = (count_q != '0);
  assign count_o = count_q;

  // CHECKS
  `HDC_ASSERT_INIT(depth_a, DEPTH >= 1)
  if ((1 << COUNT_W) - 1 > DEPTH) begin : gen_count_range
    `HDC_ASSERT(count_range_a, count_q <= FULL)
  end
  if ((1 << PTR_W) > DEPTH) begin : gen_pointer_range
    `HDC_ASSERT(pointer_range_a, write_ptr_q <= LAST && read_ptr_q <= LAST)
  end
  `HDC_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `HDC_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `HDC_ASSERT_STABLE(in_stable_a, in_valid_i, in_ready_o, in_data_i)
  `HDC_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i, out_data_o)
  `HDC_ASSERT(count_step_a, $past(rst_ni) |-> count_q == $past(count_q) + COUNT_W'($past(push)
                            ) - COUNT_W'($past(pop)))
  `HDC_COVER(full_c, count_q == FULL)
  `HDC_COVER(full_flow_c, count_q == FULL && push && pop)

endmodule
