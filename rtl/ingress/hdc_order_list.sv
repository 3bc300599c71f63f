// Entries kept in arrival order per AXI ID as linked lists, popped from the head.

`include "hdc_assert.svh"

module hdc_order_list #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned IDS = 16,
    parameter bit POP_BY_ID = 1'b1,  // pop_select_i one-hot by ID, else by entry
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned ID_W = $clog2(IDS),
    localparam int unsigned SELECT_W = POP_BY_ID ? IDS : ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Append an entry to the list of its ID
    input logic               push_i,
    input logic [   ID_W-1:0] push_id_i,
    input logic [ENTRY_W-1:0] push_entry_i,

    // Remove head entries, of different IDs when both pop. The main pop names
    // its head one-hot, by ID or by entry, and the other pop by its index.
    input logic                pop_i,
    input logic [SELECT_W-1:0] pop_select_i,
    input logic [ ENTRY_W-1:0] pop_entry_i,     // for the checks
    input logic                alt_pop_i,
    input logic [ ENTRY_W-1:0] alt_pop_entry_i,

    output logic [ENTRIES-1:0] head_o,  // entry is the oldest of its ID
    output logic [ENTRIES-1:0] stay_head_o,  // next heads, but for the main pop and the push
    output logic [ENTRIES-1:0] second_o,  // entry is next behind the head of its ID
    output logic [ID_W-1:0] entry_id_o[ENTRIES]
);

  // Each entry points back at the one before it. The second entry of a list
  // is the one whose back pointer names a head, which is known from flops
  // before the pop, so the main pop only selects its successor.
  logic [ENTRY_W-1:0] prev_q             [ENTRIES];
  logic [   ID_W-1:0] entry_id_q         [ENTRIES];
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] member_q;
  logic [ENTRY_W-1:0] tail_q             [    IDS];
  // Entry pushed behind a live tail in the last cycle, and that tail, one-hot
  logic               late_q;
  logic [ENTRIES-1:0] late_onehot_q;
  logic [ENTRIES-1:0] late_prev_onehot_q;
  logic [ENTRY_W-1:0] late_entry_q;
  logic [ENTRY_W-1:0] late_prev_q;

  logic [ENTRIES-1:0] push_onehot;
  logic [ENTRIES-1:0] late_onehot;
  logic [ENTRIES-1:0] alt_pop_onehot;
  logic [ENTRIES-1:0] popped;
  logic [ENTRIES-1:0] second;
  logic [ENTRIES-1:0] successor;
  logic [ENTRIES-1:0] alt_successor;
  logic [ENTRY_W-1:0] push_tail;
  logic [    IDS-1:0] push_ids;
  logic [    IDS-1:0] occupied_q;
  logic [    IDS-1:0] tail_popped;
  logic [    IDS-1:0] tail_alt_popped;
  logic               push_to_empty;
  logic               late_gone;
  logic               late_head;

  assign push_onehot    = push_i ? (ENTRIES'(1) << push_entry_i) : '0;
  assign push_ids       = push_i ? (IDS'(1) << push_id_i) : '0;
  assign late_onehot    = late_gone ? late_onehot_q : '0;
  assign alt_pop_onehot = alt_pop_i ? (ENTRIES'(1) << alt_pop_entry_i) : '0;

  // SUCCESSORS
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_second
    assign second[entry] = member_q[entry] && !head_q[entry] && head_q[prev_q[entry]];
    assign alt_successor[entry] = alt_pop_i && member_q[entry] && !head_q[entry]
        && (prev_q[entry] == alt_pop_entry_i);
  end

  assign push_tail = tail_q[push_id_i];

  if (POP_BY_ID) begin : gen_pop_by_id
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
      logic of_popped_id;
      assign of_popped_id     = pop_select_i[entry_id_q[entry]];
      assign popped[entry]    = pop_i && head_q[entry] && of_popped_id;
      assign successor[entry] = pop_i && second[entry] && of_popped_id;
    end
    for (genvar id = 0; id < IDS; id++) begin : gen_id
      assign tail_popped[id] = pop_i && pop_select_i[id] && head_q[tail_q[id]];
    end
  end else begin : gen_pop_by_entry
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
      assign successor[entry] = pop_i && second[entry] && pop_select_i[prev_q[entry]];
    end
    for (genvar id = 0; id < IDS; id++) begin : gen_id
      assign tail_popped[id] = pop_i && pop_select_i[tail_q[id]];
    end
    assign popped = pop_i ? pop_select_i : '0;
  end

  // EMPTY LIST
  // Each ID keeps a flag that its list holds an entry, so the push tells
  // from flops whether it starts a list. A pop takes the tail only when the
  // tail is also the head. The main pop is left out of the push's test, so
  // the pick never reaches the head bit of a pushed entry. An entry pushed
  // behind a tail that the main pop takes in the same cycle becomes head one
  // cycle later, when late_q finds its predecessor gone. Until then its ID
  // has no head and nothing of it can be popped. A popped entry is pushed
  // again two cycles later at the earliest, so a predecessor that is no
  // member in the cycle after the push was popped in the push cycle.
  for (genvar id = 0; id < IDS; id++) begin : gen_tail_alt_popped
    assign tail_alt_popped[id] = alt_pop_i && (alt_pop_entry_i == tail_q[id]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else begin
      occupied_q <= push_ids | (occupied_q & ~tail_popped & ~tail_alt_popped);
    end
  end

  assign push_to_empty = !occupied_q[push_id_i] || tail_alt_popped[push_id_i];
  assign late_gone = !(|(member_q & late_prev_onehot_q));
  assign late_head = late_q && late_gone;

  // HEADS AND MEMBERSHIP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      member_q <= '0;
      late_q <= 1'b0;
      late_onehot_q <= '0;
    end else begin
      head_q <= (head_q & ~popped & ~alt_pop_onehot) | successor | alt_successor
          | (push_to_empty ? push_onehot : '0) | late_onehot;
      member_q <= (member_q & ~popped & ~alt_pop_onehot) | push_onehot;
      late_q <= push_i && !push_to_empty;
      late_onehot_q <= push_to_empty ? '0 : push_onehot;
    end
  end

  always_ff @(posedge clk_i) begin
    late_entry_q <= push_entry_i;
    late_prev_q <= push_tail;
    late_prev_onehot_q <= ENTRIES'(1) << push_tail;
  end

  // LINKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        prev_q[entry] <= '0;
        entry_id_q[entry] <= '0;
      end
      for (int id = 0; id < int'(IDS); id++) begin
        tail_q[id] <= '0;
      end
    end else if (push_i) begin
      entry_id_q[push_entry_i] <= push_id_i;
      prev_q[push_entry_i] <= push_tail;
      tail_q[push_id_i] <= push_entry_i;
    end
  end

  assign head_o = head_q;
  // An entry pushed in this cycle holds no data yet, so its head bit is left out
  assign stay_head_o = (head_q & ~alt_pop_onehot) | alt_successor | late_onehot;
  assign second_o = second;
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_id
    assign entry_id_o[entry] = entry_id_q[entry];
  end

  // CHECKS
  logic [ENTRIES-1:0] late_same_id;
  logic [    IDS-1:0] tail_live;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_late_same_id
    assign late_same_id[entry] = entry_id_q[entry] == entry_id_q[late_entry_q];
  end

  for (genvar id = 0; id < IDS; id++) begin : gen_tail_live
    assign tail_live[id] = member_q[tail_q[id]] && (entry_id_q[tail_q[id]] == ID_W'(id));
  end

  `HDC_ASSERT(pop_head_a, pop_i |-> head_q[pop_entry_i])
  `HDC_ASSERT(pop_one_head_a, pop_i |-> (popped == (ENTRIES'(1) << pop_entry_i)))
  `HDC_ASSERT(alt_pop_head_a, alt_pop_i |-> head_q[alt_pop_entry_i])
  `HDC_ASSERT(two_pops_a,
              (pop_i && alt_pop_i) |-> (entry_id_q[pop_entry_i] != entry_id_q[alt_pop_entry_i]))
  `HDC_ASSERT(push_free_a, push_i |-> !member_q[push_entry_i])
  `HDC_ASSERT(head_member_a, (head_q & ~member_q) == '0)
  `HDC_ASSERT(occupied_a, occupied_q == tail_live)
  `HDC_ASSERT(late_member_a,
              late_q |-> (member_q[late_entry_q] && (prev_q[late_entry_q] == late_prev_q)))
  `HDC_ASSERT(late_alone_a, late_head |-> ((head_q & late_same_id) == '0))
  `HDC_ASSERT(late_not_head_a, late_q |-> !head_q[late_entry_q])
  `HDC_ASSERT(late_onehot_a, late_onehot_q == (late_q ? (ENTRIES'(1) << late_entry_q) : '0))
  `HDC_ASSERT(late_prev_onehot_a, late_prev_onehot_q == (ENTRIES'(1) << late_prev_q))
  `HDC_ASSERT(late_tail_a, late_q |-> (tail_q[entry_id_q[late_entry_q]] == late_entry_q))
  `HDC_ASSERT(late_popped_a, late_head |-> ($past(pop_i) && ($past(pop_entry_i) == late_prev_q)))
  `HDC_ASSERT(one_successor_a, !(pop_i && alt_pop_i) |-> $onehot0(successor | alt_successor))
  `HDC_ASSERT(successor_same_id_a, (pop_i && (successor != '0)) |-> (entry_id_q[$clog2(successor)
                                   ] == entry_id_q[pop_entry_i]))
  `HDC_ASSERT(successor_behind_pop_a, (pop_i && (successor != '0)) |-> (prev_q[$clog2(successor)
                                      ] == pop_entry_i))
  `HDC_ASSERT(alt_successor_same_id_a, (alt_pop_i && (alt_successor != '0)) |-> (entry_id_q[$clog2
                                       (alt_successor)] == entry_id_q[alt_pop_entry_i]))
  `HDC_COVER(push_behind_last_pop_c, late_head)
  `HDC_COVER(
      push_behind_pop_c,
      push_i && occupied_q[push_id_i] && pop_i && !tail_popped[push_id_i] && (successor != '0))
  `HDC_COVER(push_late_beside_alt_pop_c,
             push_i && occupied_q[push_id_i] && tail_popped[push_id_i] && alt_pop_i)
  `HDC_COVER(push_and_two_pops_c, push_i && pop_i && alt_pop_i)
  `HDC_ASSERT_INIT(shape_a, ENTRIES >= 2 && IDS >= 2)

endmodule
