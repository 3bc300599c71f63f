// Error event queue of a bank: several sources a cycle, one event out a cycle.

`include "hdc_assert.svh"

module hdc_bank_err
  import hdc_pkg::*;
#(
    parameter  int unsigned SOURCES = 3,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input err_event_t [SOURCES-1:0] event_i,

    output err_event_t err_o
);

  err_event_t [DEPTH-1:0] queue_q;
  err_event_t [SOURCES-1:0] held_q;  // events of the cycle before, not queued yet
  err_event_t [SOURCES-1:0] held_d;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] pushes;
  logic [SOURCES-1:0] push;
  logic [SOURCES-1:0][PTR_W-1:0] slot;
  logic held_any;
  logic direct;
  err_event_t direct_event;
  logic pop;

  // OUTPUT ORDER
  // The queue holds the oldest events, then the held ones, then those of this
  // cycle. Events are queued only from the held registers, so the queue write
  // sees no source logic. When the queue is empty the oldest held event, or
  // else the first new one, goes straight to the output register, which keeps
  // the latency of a lone event at one cycle.
  assign pop = count_q != '0;

  always_comb begin
    held_any = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      held_any = held_any || held_q[source].valid;
    end

    direct = 1'b0;
    direct_event = '0;
    pushes = '0;
    for (int source = 0; source < SOURCES; source++) begin
      push[source] = held_q[source].valid;
      if (held_q[source].valid && !pop && !direct) begin
        direct = 1'b1;
        direct_event = held_q[source];
        push[source] = 1'b0;
      end
      slot[source] = write_q + PTR_W'(pushes);
      pushes = pushes + COUNT_W'(push[source]);
    end

    held_d = event_i;
    for (int source = 0; source < SOURCES; source++) begin
      if (event_i[source].valid && !pop && !held_any && !direct) begin
        direct = 1'b1;
        direct_event = event_i[source];
        held_d[source].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      err_o   <= '0;
      held_q  <= '0;
    end else begin
      held_q <= held_d;
      err_o  <= direct_event;
      if (pop) begin
        err_o  <= queue_q[read_q];
        read_q <= read_q + PTR_W'(1);
      end
      write_q <= write_q + PTR_W'(pushes);
      count_q <= count_q + pushes - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (push[source]) begin
        queue_q[slot[source]] <= held_q[source];
      end
    end
  end

  // CHECKS
  // Every source is bounded by the line buffers and the one stage-5 operation
  // a cycle, so the queue stays well short of full
  `HDC_ASSERT(no_overflow_a, int'(count_q) + int'(pushes) <= DEPTH + int'(pop))
  `HDC_ASSERT_NEVER(direct_while_queued_a, direct && pop)
  `HDC_ASSERT_NEVER(held_passed_a, held_any && !pop && !direct)
  `HDC_ASSERT_INIT(depth_power_a, DEPTH == (1 << PTR_W))

endmodule
