// Error events of several sources queued onto one error port.

`include "hdc_assert.svh"

// Events push without a ready. A source that can wait (a RAM read whose decode may report) starts
// only while room_o is high and reports one cycle later. The queue cannot overflow as long as
// the sources that cannot wait report at most once a cycle between them.
module hdc_err_queue
  import hdc_pkg::*;
#(
    parameter  int unsigned SOURCES = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  err_event_t [SOURCES-1:0] event_i,
    output logic                     room_o,
    output err_event_t               err_o
);

  localparam int unsigned ROOM_LEVEL = DEPTH - SOURCES - 1;  // fill at which room_o still holds

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  err_event_t [DEPTH-1:0] store_q;
  ptr_t                   write_ptr_q;
  ptr_t                   read_ptr_q;
  count_t                 count_q;
  count_t                 pushes;
  logic                   pop;

  // PUSH
  always_comb begin
    pushes = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      pushes = pushes + count_t'(event_i[source].valid);
    end
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      begin : push_events
        ptr_t slot;
        slot = write_ptr_q;
        for (int unsigned source = 0; source < SOURCES; source++) begin
          if (event_i[source].valid) begin
            store_q[slot] <= event_i[source];
            slot = slot + 1'b1;
          end
        end
        write_ptr_q <= slot;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + pushes - count_t'(pop);
    end
  end

  // OUTPUT
  always_comb begin
    err_o = store_q[read_ptr_q];
    err_o.valid = pop;
  end

  assign room_o = (32'(count_q) <= ROOM_LEVEL);

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_NEVER(overflow_a, 32'(count_q) + 32'(pushes) - 32'(pop) > DEPTH)
  `HDC_ASSERT(count_range_a, 32'(count_q) <= DEPTH)
`endif

  `HDC_ASSERT_INIT(depth_a, DEPTH >= SOURCES + 2 && DEPTH == (1 << PTR_W))

endmodule
