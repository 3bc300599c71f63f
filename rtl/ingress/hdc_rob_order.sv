// Reorder slots kept in issue order per AXI ID, popped by ID.

`include "hdc_assert.svh"

module hdc_rob_order #(
    parameter  int unsigned ENTRIES = 64,
    parameter  int unsigned IDS     = 16,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned ID_W    = $clog2(IDS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Append an entry to the list of its ID
    input logic               push_i,
    input logic [   ID_W-1:0] push_id_i,
    input logic [ENTRY_W-1:0] push_entry_i,

    // Remove head entries, of different IDs when both pop. The main pop names
    // its ID one-hot, the other pop its entry.
    input logic               pop_i,
    input logic [    IDS-1:0] pop_ids_i,
    input logic [ENTRY_W-1:0] pop_entry_i,      // for the checks
    input logic               alt_pop_i,
    input logic [ENTRY_W-1:0] alt_pop_entry_i,

    output logic [ENTRIES-1:0] head_o,       // entry is the oldest of its ID
    output logic [ENTRIES-1:0] stay_head_o,  // heads of the next cycle, but for the main pop
    output logic [ENTRIES-1:0] second_o,     // entry is next behind the head of its ID
    output logic [   ID_W-1:0] entry_id_o[ENTRIES]
);

  // Each entry points back at the one before it. The second entry of a list
  // is the one whose back pointer names a head, which is known from flops
  // before the pop. The main pop then promotes the second entry of its ID,
  // so the late ID only selects and is never encoded or compared.
  logic [ENTRY_W-1:0] prev_q        [ENTRIES];
  logic [   ID_W-1:0] entry_id_q    [ENTRIES];
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] member_q;
  logic [ENTRY_W-1:0] tail_q        [    IDS];

  logic [ENTRIES-1:0] pop_onehot;
  logic [ENTRIES-1:0] push_onehot;
  logic [ENTRIES-1:0] second;
  logic [ENTRIES-1:0] pop_select;
  logic [ENTRIES-1:0] successor;
  logic [ENTRIES-1:0] alt_successor;
  logic [ENTRIES-1:0] alt_pop_onehot;
  logic [ENTRY_W-1:0] push_tail;
  logic               push_live;
  logic               push_to_empty;

  assign push_onehot = push_i ? (ENTRIES'(1) << push_entry_i) : '0;

  // SUCCESSOR OF A POP
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_successor
    assign second[entry] = member_q[entry] && !head_q[entry] && head_q[prev_q[entry]];
    assign pop_select[entry] = pop_ids_i[entry_id_q[entry]];
    assign alt_successor[entry] = alt_pop_i && member_q[entry] && !head_q[entry]
        && (prev_q[entry] == alt_pop_entry_i);
    assign successor[entry] = (pop_i && second[entry] && pop_select[entry]) || alt_successor[entry];
  end

  // A popped entry is the head of the popped ID
  assign alt_pop_onehot = alt_pop_i ? (ENTRIES'(1) << alt_pop_entry_i) : '0;
  assign pop_onehot = (pop_i ? (head_q & pop_select) : '0) | alt_pop_onehot;

  // EMPTY LIST
  // The tail of an ID stays valid while its entry is a member of that ID. A
  // pop of that ID empties the list when its tail is also its head.
  assign push_tail = tail_q[push_id_i];
  assign push_live = member_q[push_tail] && (entry_id_q[push_tail] == push_id_i);
  assign push_to_empty = !push_live || (pop_i && pop_ids_i[push_id_i] && head_q[push_tail])
      || (alt_pop_i && (alt_pop_entry_i == push_tail));

  // HEADS AND MEMBERSHIP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      member_q <= '0;
    end else begin
      head_q   <= (head_q & ~pop_onehot) | successor | (push_to_empty ? push_onehot : '0);
      member_q <= (member_q & ~pop_onehot) | push_onehot;
    end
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
  assign stay_head_o = (head_q & ~alt_pop_onehot) | alt_successor | (push_to_empty ? push_onehot : '0);
  assign second_o = second;
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_id
    assign entry_id_o[entry] = entry_id_q[entry];
  end

  // CHECKS
  `HDC_ASSERT(pop_head_a, pop_i |-> head_q[pop_entry_i])
  `HDC_ASSERT(pop_ids_a, pop_i |-> (pop_ids_i == (IDS'(1) << entry_id_q[pop_entry_i])))
  `HDC_ASSERT(pop_one_head_a, pop_i |-> ((head_q & pop_select) == (ENTRIES'(1) << pop_entry_i)))
  `HDC_ASSERT(alt_pop_head_a, alt_pop_i |-> head_q[alt_pop_entry_i])
  `HDC_ASSERT(two_pops_a,
              (pop_i && alt_pop_i) |-> (entry_id_q[pop_entry_i] != entry_id_q[alt_pop_entry_i]))
  `HDC_ASSERT(push_free_a, push_i |-> !member_q[push_entry_i])
  `HDC_ASSERT(head_member_a, (head_q & ~member_q) == '0)
  `HDC_ASSERT(one_successor_a, !(pop_i && alt_pop_i) |-> $onehot0(successor))
  `HDC_ASSERT(one_second_a, pop_i |-> $onehot0(second & pop_select))
  `HDC_ASSERT(successor_same_id_a, (pop_i && !alt_pop_i && (successor != '0)) |-> (entry_id_q[$clog2
                                   (successor)] == entry_id_q[pop_entry_i]))
  `HDC_ASSERT(successor_behind_pop_a, (pop_i && !alt_pop_i && (successor != '0)) |-> (prev_q[$clog2
                                      (successor)] == pop_entry_i))
  `HDC_ASSERT(alt_successor_same_id_a,
              (alt_pop_i && !pop_i && (successor != '0)) |-> (entry_id_q[$clog2(successor)
              ] == entry_id_q[alt_pop_entry_i]))
  `HDC_COVER(push_behind_last_pop_c, push_i && push_live && pop_i && pop_ids_i[push_id_i] && head_q[push_tail])
  `HDC_COVER(push_behind_pop_c, push_i && push_live && pop_i && pop_ids_i[push_id_i] && !head_q[push_tail])
  `HDC_COVER(push_and_two_pops_c, push_i && pop_i && alt_pop_i)
  `HDC_ASSERT_INIT(shape_a, ENTRIES >= 2 && IDS >= 2)

endmodule
