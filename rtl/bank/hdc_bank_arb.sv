// Bank input queue and arbiter: picks the operation for stage 1.

`include "hdc_assert.svh"

module hdc_bank_arb
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE
) (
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

    // Passes from the engines around the bank
    input  logic     snp_valid_i,
    input  bank_op_t snp_op_i,
    input  logic     snp_marked_i,     // sent back by a replay, waits for its set to drain
    input  logic     snp_line_busy_i,  // a read or poison mark of the snoop's line in flight
    output logic     snp_take_o,
    input  logic     ss_valid_i,
    input  bank_op_t ss_op_i,
    input  logic     ss_room_i,
    output logic     ss_take_o,
    input  logic     maint_valid_i,
    input  bank_op_t maint_op_i,
    input  logic     maint_room_i,
    output logic     maint_take_o,

    // Stage 5, seen by the snoop's set check
    input logic st5_valid_i,
    input set_t st5_set_i,

    // Stage 1
    output logic     s1_valid_o,
    output bank_op_t s1_op_o,
    output logic     s1_wait_reserve_o,
    output logic     s1_rsp_reserve_o
);

  localparam int unsigned QUEUE = 2;
  localparam int unsigned AGE_LIMIT = 15;
  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SET_BITS = CFG.set_bits;
  localparam int unsigned EARLY_STAGES = 4;  // stages 1 to 4, ahead of stage 5

  localparam int unsigned CLASSES = 6;

  typedef enum logic [2:0] {
    CLASS_SNOOP      = 3'd0,
    CLASS_TRACKER    = 3'd1,
    CLASS_WAIT       = 3'd2,
    CLASS_SELF_SNOOP = 3'd3,
    CLASS_PORT       = 3'd4,
    CLASS_MAINT      = 3'd5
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

  // verilator lint_off UNUSEDSIGNAL
  // Only the set bits of the line are read
  function automatic set_t set_of(line_addr_t addr);
    return set_t'(addr[BANK_BITS+:SET_BITS]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CANDIDATES
  bank_op_t port_op;
  logic [CLASSES-1:0] ready;
  logic [CLASSES-1:0] aged;
  logic [CLASSES-1:0] open;
  logic [CLASSES-1:0] grant;
  logic [$clog2(AGE_LIMIT+1)-1:0] age_q[CLASSES];

  always_comb begin
    port_op = '0;
    port_op.cls = OPC_PORT;
    port_op.kind = (head.op == LOP_WRITE) ? BOP_WRITE : BOP_READ;
    port_op.req = head;
    port_op.wait_res = 1'b1;
    port_op.rsp_res = (head.op == LOP_READ);
  end

  assign ready[CLASS_SNOOP] = snp_valid_i;
  assign ready[CLASS_TRACKER] = fix_valid_i || (pass_valid_i && rsp_room_i);
  assign ready[CLASS_SELF_SNOOP] = ss_valid_i && ss_room_i;
  assign ready[CLASS_MAINT] = maint_valid_i && maint_room_i;
  assign ready[CLASS_WAIT] = release_valid_i && (release_op_i.kind != BOP_READ || rsp_room_i);
  assign ready[CLASS_PORT] = head_valid && port_room_i && (head.op != LOP_READ || rsp_room_i);

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      aged[cls] = ready[cls] && (int'(age_q[cls]) >= AGE_LIMIT);
    end
  end

  // SNOOP SET DRAIN
  // An older operation of its set that changes the tag row or a tracker at
  // stage 5 replays a snoop behind it, and the snoop goes back to the engine,
  // which issues it again behind newer work of the set. A snoop sent back
  // once (marked) therefore enters stage 1 only when no operation of its set
  // is in stages 1 to 5 and no read or poison mark of its line is in flight.
  // Until it enters, new operations of its set are held back. Fix-ups are
  // not, because a poison mark of the line clears only at its fix-up's pass.
  // A held class kept waiting too long still goes while the set drains,
  // until the snoop has itself waited that long, but never in the cycle the
  // set is clear, which would start the drain again.
  logic [EARLY_STAGES-1:0] stage_valid_q;  // copies of stages 1 to 4
  set_t [EARLY_STAGES-1:0] stage_set_q;
  set_t                    snp_set;
  logic                    snp_set_busy;
  logic                    snp_clear;
  logic                    snp_waits;
  logic [     CLASSES-1:0] same_set;
  logic [     CLASSES-1:0] held;

  // Stage 1 holds its operation while the arbiter is blocked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_set_q   <= '0;
    end else begin
      if (!block_i) begin
        stage_valid_q[0] <= |grant;
        stage_set_q[0]   <= set_of(s1_op_o.req.addr);
      end
      stage_valid_q[1] <= stage_valid_q[0] && !block_i;
      stage_set_q[1]   <= stage_set_q[0];
      for (int stage = 2; stage < EARLY_STAGES; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
        stage_set_q[stage]   <= stage_set_q[stage-1];
      end
    end
  end

  assign snp_set = set_of(snp_op_i.req.addr);

  always_comb begin
    snp_set_busy = st5_valid_i && st5_set_i == snp_set;
    for (int stage = 0; stage < EARLY_STAGES; stage++) begin
      if (stage_valid_q[stage] && stage_set_q[stage] == snp_set) snp_set_busy = 1'b1;
    end
  end

  assign snp_clear = !snp_marked_i || (!snp_set_busy && !snp_line_busy_i);
  assign snp_waits = snp_valid_i && !snp_clear;

  assign same_set[CLASS_SNOOP] = 1'b0;
  assign same_set[CLASS_TRACKER] = !fix_valid_i && set_of(pass_op_i.req.addr) == snp_set;
  assign same_set[CLASS_WAIT] = set_of(release_op_i.req.addr) == snp_set;
  assign same_set[CLASS_SELF_SNOOP] = set_of(ss_op_i.req.addr) == snp_set;
  assign same_set[CLASS_PORT] = set_of(head.addr) == snp_set;
  assign same_set[CLASS_MAINT] = set_of(maint_op_i.req.addr) == snp_set;

  always_comb begin
    held = (snp_valid_i && snp_marked_i) ? same_set : '0;
    if (!snp_clear && !aged[CLASS_SNOOP]) held = held & ~aged;
  end

  always_comb begin
    open = ready & ~held;
    open[CLASS_SNOOP] = ready[CLASS_SNOOP] && snp_clear;
  end

  // Classes in priority order, except that one kept waiting too long goes first
  always_comb begin
    grant = '0;
    if (enable_i && !block_i) begin
      if (|(aged & open)) begin
        for (int cls = CLASSES - 1; cls >= 0; cls--) begin
          if (aged[cls] && open[cls]) grant = CLASSES'(1) << cls;
        end
      end else begin
        for (int cls = CLASSES - 1; cls >= 0; cls--) begin
          if (open[cls]) grant = CLASSES'(1) << cls;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        age_q[cls] <= '0;
      end
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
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
  assign snp_take_o = grant[CLASS_SNOOP];
  assign ss_take_o = grant[CLASS_SELF_SNOOP];
  assign maint_take_o = grant[CLASS_MAINT];

  always_comb begin
    s1_valid_o = |grant;
    s1_op_o = port_op;
    if (snp_take_o) s1_op_o = snp_op_i;
    else if (fix_take_o) s1_op_o = fix_op_i;
    else if (pass_take_o) s1_op_o = pass_op_i;
    else if (release_take_o) s1_op_o = release_op_i;
    else if (ss_take_o) s1_op_o = ss_op_i;
    else if (maint_take_o) s1_op_o = maint_op_i;
    s1_wait_reserve_o = pop || ss_take_o || maint_take_o;
    s1_rsp_reserve_o = (pop && head.op == LOP_READ) || pass_take_o ||
                       (release_take_o && release_op_i.kind == BOP_READ);
    if (release_take_o) begin
      s1_op_o.rsp_res = (release_op_i.kind == BOP_READ);
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  // The copy of stage 4 reaches stage 5 a cycle later
  logic copy_valid_q;
  set_t copy_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      copy_set_q   <= '0;
    end else begin
      copy_valid_q <= stage_valid_q[EARLY_STAGES-1];
      copy_set_q   <= stage_set_q[EARLY_STAGES-1];
    end
  end

  `HDC_ASSERT(stage_copy_a, copy_valid_q == st5_valid_i && (!copy_valid_q || copy_set_q == st5_set_i))
  `HDC_ASSERT_NEVER(snoop_into_busy_set_a, snp_take_o && !snp_clear)
  `HDC_ASSERT_NEVER(held_class_taken_a, (|(grant & held)))
  `HDC_COVER(snoop_waits_c, snp_waits && (|(ready & same_set)))
  `HDC_COVER(held_aged_class_taken_c, snp_waits && (|(grant & same_set)))
`endif
  `HDC_ASSERT(one_grant_a, $onehot0(grant))
  `HDC_ASSERT_NEVER(port_takes_kept_entry_a, pop && !port_room_i)
  `HDC_ASSERT_NEVER(ss_takes_maint_entry_a, ss_take_o && !ss_room_i)
  `HDC_ASSERT_NEVER(grant_blocked_a, (|grant) && block_i)
  `HDC_ASSERT_NEVER(ready_before_init_a, req_ready_o && !enable_i)
  `HDC_ASSERT(queue_bound_a, int'(count_q) <= QUEUE)
  `HDC_ASSERT_KNOWN(req_ready_known_a, req_ready_o)

endmodule
