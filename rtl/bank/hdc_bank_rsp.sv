// Response queue of a bank: read data and write completions for the ports.

`include "hdc_assert.svh"

module hdc_bank_rsp
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned DEPTH = 8,  // behind the output register
    localparam int unsigned SLOTS = DEPTH + 1,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots are reserved at stage 1 and given back when no answer follows
    output logic room_o,
    input  logic reserve_i,
    input  logic unreserve_late_i,
    input  logic unreserve_data_i,

    // Answers from the second data stage
    input logic       push_i,
    input rsp_head_t  push_head_i,
    input logic       push_poison_i,
    input line_data_t push_data_i,

    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output port_rsp_t rsp_o
);

  typedef struct packed {
    rsp_head_t  head;
    logic       poison;
    line_data_t data;
  } entry_t;

  entry_t [DEPTH-1:0] fifo_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [COUNT_W-1:0] fifo_count_q;
  logic [COUNT_W-1:0] used_q;
  entry_t out_q;
  logic [1:0] target_q;
  logic out_last;
  logic out_done;
  logic load_out;
  logic from_fifo;
  logic fifo_push;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  // SLOT COUNT
  assign room_o = int'(used_q) < SLOTS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + COUNT_W'(reserve_i) - COUNT_W'(unreserve_late_i) -
          COUNT_W'(unreserve_data_i) - COUNT_W'(out_done);
    end
  end

  // OUTPUT REGISTER
  assign out_last  = (target_q == out_q.head.last);
  assign out_done  = rsp_valid_o && rsp_ready_i && out_last;
  assign load_out  = !rsp_valid_o || out_done;
  assign from_fifo = load_out && (fifo_count_q != '0);
  assign fifo_push = push_i && !(load_out && fifo_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      target_q <= '0;
    end else begin
      if (load_out) begin
        rsp_valid_o <= from_fifo || push_i;
        target_q <= '0;
      end else if (rsp_ready_i) begin
        target_q <= target_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_out) begin
      if (from_fifo) begin
        out_q <= fifo_q[read_q];
      end else if (push_i) begin
        out_q <= '{head: push_head_i, poison: push_poison_i, data: push_data_i};
      end
    end
  end

  always_comb begin
    rsp_o.port   = out_q.head.target[target_q].port;
    rsp_o.kind   = out_q.head.kind;
    rsp_o.slot   = out_q.head.target[target_q].slot;
    rsp_o.poison = out_q.poison;
    rsp_o.data   = out_q.data;
  end

  // QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      write_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (from_fifo) begin
        read_q <= next_ptr(read_q);
      end
      if (fifo_push) begin
        write_q <= next_ptr(write_q);
      end
      fifo_count_q <= fifo_count_q + COUNT_W'(fifo_push) - COUNT_W'(from_fifo);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[write_q] <= '{head: push_head_i, poison: push_poison_i, data: push_data_i};
    end
  end

  // CHECKS
  `HDC_ASSERT(used_bound_a, int'(used_q) <= SLOTS)
  `HDC_ASSERT_NEVER(fifo_overflow_a, fifo_push && int'(fifo_count_q) == DEPTH && !from_fifo)
  `HDC_ASSERT_NEVER(reserve_full_a, reserve_i && !room_o)
  `HDC_ASSERT(answers_reserved_a, int'(fifo_count_q) + int'(rsp_valid_o) <= int'(used_q))
  `HDC_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)

endmodule
