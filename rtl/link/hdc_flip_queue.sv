// Flip command queue: eight flips, the head one running.

`include "hdc_assert.svh"

module hdc_flip_queue
  import hdc_pkg::*;
  import hdc_flip_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pushes from the register block, which refuses them while full
    input logic      push_i,
    input flip_cmd_t cmd_i,

    // Head flip to the sequencer, retired when it finishes
    output logic      head_valid_o,
    output flip_cmd_t head_o,
    input  logic      running_i,
    input  logic      done_i,

    output flip_status_t status_o,
    output logic         done_o
);

  localparam int unsigned COUNT_W = $clog2(FLIP_QUEUE_DEPTH + 1);

  logic               in_ready;
  logic [COUNT_W-1:0] count;
  logic [       15:0] done_count_q;

  hdc_fifo #(
      .T    (flip_cmd_t),
      .DEPTH(FLIP_QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(head_valid_o),
      .out_ready_i(done_i),
      .out_data_o (head_o),
      .count_o    (count)
  );

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else if (done_i) begin
      done_count_q <= done_count_q + 16'd1;
    end
  end

  assign status_o.level = 4'(count);
  assign status_o.full = (count == COUNT_W'(FLIP_QUEUE_DEPTH));
  assign status_o.busy = running_i;
  assign status_o.done_count = done_count_q;
  assign done_o = done_i;

  // CHECKS
  `HDC_ASSERT_NEVER(push_full_a, push_i && !in_ready)
  `HDC_ASSERT_NEVER(done_empty_a, done_i && !head_valid_o)
  `HDC_ASSERT_NEVER(done_idle_a, done_i && !running_i)
  `HDC_ASSERT_NEVER(run_empty_a, running_i && !head_valid_o)
  `HDC_ASSERT(level_a, 32'(count) <= FLIP_QUEUE_DEPTH)
  `HDC_ASSERT(full_ready_a, status_o.full == !in_ready)
  `HDC_ASSERT_KNOWN(head_valid_known_a, {head_valid_o, done_o})
  `HDC_COVER(queue_full_c, status_o.full)
  `HDC_COVER(push_while_running_c, push_i && running_i)

endmodule
