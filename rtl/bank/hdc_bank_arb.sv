// Bank input queue and arbiter: picks the operation for stage 1.

`include "hdc_assert.svh"

module hdc_bank_arb
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // tag initialization done
    input logic block_i,   // stage 1 left empty for a tag write

    // Port requests
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  line_req_t req_i,
    input  logic      port_room_i,  // wait-buffer reservation free
    input  logic      rsp_room_i,   // response slot free

    // Tracker passes and fix-ups
    input  logic     fix_valid_i,
    input  bank_op_t fix_op_i,
    output logic     fix_take_o,
    input  logic     pass_valid_i,
    input  bank_op_t pass_op_i,
    output logic     pass_take_o,

    // Wait-buffer releases
    input  logic     release_valid_i,
    input  bank_op_t release_op_i,
    output logic     release_take_o,

    // Stage 1
    output logic     s1_valid_o,
    output bank_op_t s1_op_o,
    output logic     s1_wait_reserve_o,
    output logic     s1_rsp_reserve_o
);

  localparam int unsigned QUEUE = 2;
  localparam int unsigned AGE_LIMIT = 15;

  typedef enum logic [1:0] {
    CLASS_TRACKER = 2'd0,
    CLASS_WAIT    = 2'd1,
    CLASS_PORT    = 2'd2
  } class_e;

  // INPUT QUEUE, bypassed when empty
  line_req_t [QUEUE-1:0] queue_q;
  logic [1:0] count_q;
  logic read_q;
  logic write_q;
  logic head_valid;
  line_req_t head;
  logic push;
  logic pop;
  logic bypass;

  assign req_ready_o = enable_i && (int'(count_q) < QUEUE);
  assign head_valid = (count_q != '0) || (req_valid_i && req_ready_o);
  assign head = (count_q != '0) ? queue_q[read_q] : req_i;
  assign bypass = (count_q == '0) && pop;
  assign push = req_valid_i && req_ready_o && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= !write_q;
      end
      if (pop && !bypass) begin
        read_q <= !read_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop && !bypass);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_q] <= req_i;
    end
  end

  // CANDIDATES
  bank_op_t port_op;
  logic [2:0] ready;
  logic aged_wait;
  logic aged_port;
  logic [2:0] grant;
  logic [$clog2(AGE_LIMIT+1)-1:0] age_q[3];

  always_comb begin
    port_op = '0;
    port_op.cls = OPC_PORT;
    port_op.kind = (head.op == LOP_WRITE) ? BOP_WRITE : BOP_READ;
    port_op.req = head;
    port_op.wait_res = 1'b1;
    port_op.rsp_res = (head.op == LOP_READ);
  end

  assign ready[CLASS_TRACKER] = fix_valid_i || (pass_valid_i && rsp_room_i);
  assign ready[CLASS_WAIT] = release_valid_i && (release_op_i.kind != BOP_READ || rsp_room_i);
  assign ready[CLASS_PORT] = head_valid && port_room_i && (head.op != LOP_READ || rsp_room_i);

  assign aged_wait = ready[CLASS_WAIT] && (int'(age_q[CLASS_WAIT]) >= AGE_LIMIT);
  assign aged_port = ready[CLASS_PORT] && (int'(age_q[CLASS_PORT]) >= AGE_LIMIT);

  // Classes in priority order, except that one kept waiting too long goes first
  always_comb begin
    grant = '0;
    if (enable_i && !block_i) begin
      if (aged_wait) grant[CLASS_WAIT] = 1'b1;
      else if (aged_port) grant[CLASS_PORT] = 1'b1;
      else if (ready[CLASS_TRACKER]) grant[CLASS_TRACKER] = 1'b1;
      else if (ready[CLASS_WAIT]) grant[CLASS_WAIT] = 1'b1;
      else if (ready[CLASS_PORT]) grant[CLASS_PORT] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cls = 0; cls < 3; cls++) begin
        age_q[cls] <= '0;
      end
    end else begin
      for (int cls = 0; cls < 3; cls++) begin
        if (!ready[cls] || grant[cls]) begin
          age_q[cls] <= '0;
        end else if (!block_i && int'(age_q[cls]) < AGE_LIMIT) begin
          age_q[cls] <= age_q[cls] + 1'b1;
        end
      end
    end
  end

  // STAGE 1
  assign fix_take_o = grant[CLASS_TRACKER] && fix_valid_i;
  assign pass_take_o = grant[CLASS_TRACKER] && !fix_valid_i;
  assign release_take_o = grant[CLASS_WAIT];
  assign pop = grant[CLASS_PORT];

  always_comb begin
    s1_valid_o = |grant;
    s1_op_o = port_op;
    if (fix_take_o) s1_op_o = fix_op_i;
    else if (pass_take_o) s1_op_o = pass_op_i;
    else if (release_take_o) s1_op_o = release_op_i;
    s1_wait_reserve_o = pop;
    s1_rsp_reserve_o = (pop && head.op == LOP_READ) || pass_take_o ||
                       (release_take_o && release_op_i.kind == BOP_READ);
    if (release_take_o) begin
      s1_op_o.rsp_res = (release_op_i.kind == BOP_READ);
    end
  end

  // CHECKS
  `HDC_ASSERT(one_grant_a, $onehot0(grant))
  `HDC_ASSERT_NEVER(grant_blocked_a, (|grant) && block_i)
  `HDC_ASSERT_NEVER(ready_before_init_a, req_ready_o && !enable_i)
  `HDC_ASSERT(queue_bound_a, int'(count_q) <= QUEUE)
  `HDC_ASSERT_KNOWN(req_ready_known_a, req_ready_o)

endmodule
