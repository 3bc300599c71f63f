// Per-bank queues of one port's line operations inside the crossbar.

`include "hdc_assert.svh"

module hdc_xbar_queue
  import hdc_pkg::*;
#(
    parameter  int unsigned PORT         = 0,
    parameter  int unsigned BANKS        = 8,
    parameter  int unsigned BANK_SEL_W   = 3,
    localparam int unsigned NODES        = RD_SLOTS + WR_SLOTS,
    localparam int unsigned NODE_W       = $clog2(NODES),
    localparam int unsigned BANK_INDEX_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // The port's line operation register, taken every cycle
    input logic      in_valid_i,
    input line_req_t in_i,

    // Head of each bank's queue, to the bank arbiters
    output logic      [BANKS-1:0] head_valid_o,
    output line_req_t [BANKS-1:0] head_o,
    input  logic      [BANKS-1:0] head_take_i
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned HIGH_W = LINE_ADDR_W - BANK_SEL_W;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [BANK_INDEX_W-1:0] bank_index_t;

  // Fields a node keeps. The bank bits are the queue's own, the operation and
  // slot are the node index, and the flag is the allocate hint of a read or
  // the partial flag of a write.
  typedef struct packed {
    axi_id_t           id;
    logic              flag;
    logic [HIGH_W-1:0] line_high;
  } fields_t;

  function automatic node_t node_of(lop_e op, rob_slot_t rob, wlb_slot_t wslot);
    if (op == LOP_WRITE) begin
      return NODE_W'(RD_SLOTS) + NODE_W'(wslot);
    end
    return NODE_W'(rob);
  endfunction

  // FIELDS
  // Written when an operation joins a list. Reads and writes have an array
  // each, indexed by their slot.
  fields_t read_fields_q [RD_SLOTS];
  fields_t write_fields_q[WR_SLOTS];
  node_t   in_node;
  fields_t in_fields;

  assign in_node = node_of(in_i.op, in_i.rob, in_i.wslot);
  assign in_fields = '{
          id: in_i.id,
          flag: (in_i.op == LOP_WRITE) ? in_i.partial : in_i.alloc,
          line_high: in_i.addr[LINE_ADDR_W-1:BANK_SEL_W]
      };

  // The fields come in as an argument, so that every array read sits in a
  // process of its own and simulation follows it as the netlist does
  function automatic line_req_t request_of(node_t node, fields_t fields, bank_index_t bank);
    line_req_t req;
    req      = '0;
    req.port = PORT_W'(PORT);
    if (node >= NODE_W'(RD_SLOTS)) begin
      req.op      = LOP_WRITE;
      req.wslot   = WLB_SLOT_W'(node - NODE_W'(RD_SLOTS));
      req.alloc   = 1'b1;
      req.partial = fields.flag;
    end else begin
      req.op    = LOP_READ;
      req.rob   = ROB_SLOT_W'(node);
      req.alloc = fields.flag;
    end
    req.id   = fields.id;
    req.addr = {fields.line_high, BANK_SEL_W'(bank)};
    return req;
  endfunction

  // LINKS
  // Every list links nodes through one array per slot kind; a node is in at
  // most one list. Each array is indexed by a slot, so no read passes its
  // end.
  node_t next_read_q [RD_SLOTS];
  node_t next_write_q[WR_SLOTS];

  function automatic node_t next_of(node_t node);
    if (node >= NODE_W'(RD_SLOTS)) begin
      return next_write_q[WLB_SLOT_W'(node-NODE_W'(RD_SLOTS))];
    end
    return next_read_q[ROB_SLOT_W'(node)];
  endfunction

  // INCOMING OPERATION
  bank_index_t               in_bank;
  logic        [  BANKS-1:0] list_used_q;
  logic        [  BANKS-1:0] fifo_valid;
  logic        [COUNT_W-1:0] fifo_count  [BANKS];
  logic        [  BANKS-1:0] in_here;
  logic                      in_direct;
  logic                      in_to_fifo;
  logic                      in_to_list;

  assign in_bank = bank_index_t'(in_i.addr[BANK_SEL_W-1:0]);

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_here
    assign in_here[bank] = in_valid_i && (in_bank == bank_index_t'(bank));
  end

  // An operation whose queue is empty goes to its bank at once; one that
  // loses there waits in the FIFO, and it joins the list once the list holds
  // anything or the FIFO is full, so the queue stays in order.
  assign in_direct = in_valid_i && !fifo_valid[in_bank] && !list_used_q[in_bank] &&
      head_take_i[in_bank];
  assign in_to_fifo = in_valid_i && !in_direct && !list_used_q[in_bank] &&
      (int'(fifo_count[in_bank]) < FIFO_DEPTH);
  assign in_to_list = in_valid_i && !in_direct && !in_to_fifo;

  always_ff @(posedge clk_i) begin
    if (in_to_list) begin
      if (in_i.op == LOP_WRITE) begin
        write_fields_q[in_i.wslot] <= in_fields;
      end else begin
        read_fields_q[in_i.rob] <= in_fields;
      end
    end
  end

  // REFILL
  // One list head a cycle moves into its FIFO, among the banks whose FIFO has
  // room by its registered count.
  node_t                   head_node_q  [BANKS];
  node_t                   tail_node_q  [BANKS];
  logic        [BANKS-1:0] refill_want;
  logic        [BANKS-1:0] refill_grant;
  logic                    refill;
  bank_index_t             refill_bank;
  node_t                   refill_node;
  line_req_t               refill_req;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_refill_want
    assign refill_want[bank] = list_used_q[bank] && (int'(fifo_count[bank]) < FIFO_DEPTH);
  end

  hdc_rr_arb #(
      .N(BANKS)
  ) u_refill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (refill_want),
      .gnt_o    (refill_grant),
      .advance_i(refill)
  );

  assign refill = |refill_want;

  // The grant selects the head node as a one-hot OR, which keeps the
  // arbiter's encode off the path to the field arrays
  logic [BANKS-1:0] list_single;  // the list holds one node

  always_comb begin
    refill_bank = '0;
    refill_node = '0;
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      list_single[bank] = (head_node_q[bank] == tail_node_q[bank]);
      if (refill_grant[bank]) refill_bank = bank_index_t'(bank);
      refill_node = refill_node | (refill_grant[bank] ? head_node_q[bank] : '0);
    end
  end

  fields_t refill_fields;

  always_comb begin
    if (refill_node >= NODE_W'(RD_SLOTS)) begin
      refill_fields = write_fields_q[WLB_SLOT_W'(refill_node-NODE_W'(RD_SLOTS))];
    end else begin
      refill_fields = read_fields_q[ROB_SLOT_W'(refill_node)];
    end
  end

  assign refill_req = request_of(refill_node, refill_fields, refill_bank);

  logic refill_last;
  logic push_meets_last;  // the list's only node leaves as another joins

  assign refill_last = |(refill_grant & list_single);
  assign push_meets_last = in_to_list && refill_grant[in_bank] && list_single[in_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_used_q <= '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        head_node_q[bank] <= '0;
        tail_node_q[bank] <= '0;
      end
    end else begin
      if (refill) begin
        if (refill_last) begin
          list_used_q[refill_bank] <= 1'b0;
        end else begin
          head_node_q[refill_bank] <= next_of(refill_node);
        end
      end
      if (in_to_list) begin
        tail_node_q[in_bank] <= in_node;
        list_used_q[in_bank] <= 1'b1;
        if (!list_used_q[in_bank] || push_meets_last) begin
          head_node_q[in_bank] <= in_node;
        end
      end
    end
  end

  // NEXT LINKS
  logic  link_in;
  node_t link_in_tail;

  assign link_in = in_to_list && list_used_q[in_bank] && !push_meets_last;
  assign link_in_tail = tail_node_q[in_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < int'(RD_SLOTS); slot++) begin
        next_read_q[slot] <= '0;
      end
      for (int slot = 0; slot < int'(WR_SLOTS); slot++) begin
        next_write_q[slot] <= '0;
      end
    end else if (link_in && (link_in_tail >= NODE_W'(RD_SLOTS))) begin
      next_write_q[WLB_SLOT_W'(link_in_tail-NODE_W'(RD_SLOTS))] <= in_node;
    end else if (link_in) begin
      next_read_q[ROB_SLOT_W'(link_in_tail)] <= in_node;
    end
  end

  // HEAD FIFOS
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_fifo
    logic      fifo_push;
    line_req_t fifo_in;
    line_req_t fifo_out;
    logic      fifo_ready;
    logic      fifo_pop;

    assign fifo_push = (in_to_fifo && in_here[bank]) || (refill && refill_grant[bank]);
    assign fifo_in   = (refill && refill_grant[bank]) ? refill_req : in_i;
    assign fifo_pop  = head_take_i[bank] && fifo_valid[bank];

    hdc_fifo #(
        .T    (line_req_t),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fifo_push),
        .in_ready_o (fifo_ready),
        .in_data_i  (fifo_in),
        .out_valid_o(fifo_valid[bank]),
        .out_ready_i(fifo_pop),
        .out_data_o (fifo_out),
        .count_o    (fifo_count[bank])
    );

    assign head_valid_o[bank] = fifo_valid[bank] || (in_here[bank] && !list_used_q[bank]);
    assign head_o[bank] = fifo_valid[bank] ? fifo_out : in_i;

    `HDC_ASSERT(fifo_room_a, fifo_push |-> fifo_ready)
    `HDC_ASSERT(take_valid_a, head_take_i[bank] |-> head_valid_o[bank])
    `HDC_ASSERT(one_fill_a, !((in_to_fifo && in_here[bank]) && (refill && refill_grant[bank])))
    `HDC_ASSERT(head_bank_a,
                head_valid_o[bank] |-> (int'(head_o[bank].addr[BANK_SEL_W-1:0]) == bank))
    `HDC_COVER(fifo_full_c, int'(fifo_count[bank]) == FIFO_DEPTH)
    `HDC_COVER(list_wait_c, list_used_q[bank] && !head_take_i[bank])
  end

  // CHECKS
`ifndef SYNTHESIS
  // Nodes waiting in a list or a FIFO, kept for the checks only
  logic [NODES-1:0] queued_q;
  logic [NODES-1:0] leaving;
  logic [NODES-1:0] joining;

  always_comb begin
    leaving = '0;
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      if (head_take_i[bank]) begin
        leaving[node_of(head_o[bank].op, head_o[bank].rob, head_o[bank].wslot)] = 1'b1;
      end
    end
    joining = '0;
    if (in_valid_i && !in_direct) joining[in_node] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= (queued_q & ~leaving) | joining;
    end
  end

  `HDC_ASSERT(node_once_a, in_valid_i |-> !queued_q[in_node])
  `HDC_ASSERT(leave_queued_a,
              (leaving & ~queued_q & ~(in_direct ? (NODES'(1) << in_node) : '0)) == '0)
`endif
  `HDC_ASSERT(one_way_a, $onehot0({in_direct, in_to_fifo, in_to_list}))
  `HDC_ASSERT(refill_onehot_a, $onehot0(refill_grant))
  `HDC_ASSERT(refill_list_a, refill |-> list_used_q[refill_bank])
  `HDC_COVER(refill_with_push_c, push_meets_last)
  `HDC_ASSERT_INIT(node_count_a, NODES <= (1 << NODE_W) && BANKS == (1 << BANK_SEL_W))

endmodule
