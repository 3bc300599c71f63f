// Entries kept in arrival order per AXI ID as linked lists.

`include "hdc_assert.svh"

module hdc_order_list #(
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

    // Remove head entries, of different IDs when both pop
    input logic               pop_i,
    input logic [ENTRY_W-1:0] pop_entry_i,
    input logic [ENTRIES-1:0] pop_onehot_i,    // pop_entry_i decoded, for the heads
    input logic               alt_pop_i,
    input logic [ENTRY_W-1:0] alt_pop_entry_i,

    output logic [ENTRIES-1:0] head_o,     // entry is the oldest of its ID
    output logic [   ID_W-1:0] entry_id_o[ENTRIES]
);

  // Each entry points back at the one before it. A pop then finds its
  // successor by comparing the popped index with every back pointer, which
  // is shorter than reading the popped entry's ID and forward link.
  logic [ENTRY_W-1:0] prev_q        [ENTRIES];
  logic [   ID_W-1:0] entry_id_q    [ENTRIES];
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] member_q;
  logic [ENTRY_W-1:0] tail_q        [    IDS];

  logic [ENTRIES-1:0] pop_onehot;
  logic [ENTRIES-1:0] push_onehot;
  logic [ENTRIES-1:0] successor;
  logic [ENTRY_W-1:0] push_tail;
  logic               push_to_empty;

  assign pop_onehot  = (pop_i ? pop_onehot_i : '0) | (alt_pop_i ? (ENTRIES'(1) << alt_pop_entry_i) : '0);
  assign push_onehot = push_i ? (ENTRIES'(1) << push_entry_i) : '0;

  // SUCCESSOR OF A POP
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_successor
    assign successor[entry] = member_q[entry] && !head_q[entry]
        && ((pop_i && (prev_q[entry] == pop_entry_i))
         || (alt_pop_i && (prev_q[entry] == alt_pop_entry_i)));
  end

  // EMPTY LIST
  // The tail of an ID stays valid while its entry is a member of that ID; a
  // tail popped in this cycle leaves the list empty. Whether a list is empty
  // after the pops is worked out for every ID and then selected by the push,
  // so the late pop does not wait for the tail lookup of the pushed ID.
  logic [IDS-1:0] list_empty;

  for (genvar id = 0; id < IDS; id++) begin : gen_empty
    assign list_empty[id] = !member_q[tail_q[id]] || (entry_id_q[tail_q[id]] != ID_W'(id))
        || (pop_i && pop_onehot_i[tail_q[id]]) || (alt_pop_i && (alt_pop_entry_i == tail_q[id]));
  end

  assign push_tail = tail_q[push_id_i];
  assign push_to_empty = list_empty[push_id_i];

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
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_id
    assign entry_id_o[entry] = entry_id_q[entry];
  end

  // CHECKS
  `HDC_ASSERT(pop_head_a, pop_i |-> head_q[pop_entry_i])
  `HDC_ASSERT(pop_onehot_a, pop_i |-> (pop_onehot_i == (ENTRIES'(1) << pop_entry_i)))
  `HDC_ASSERT(alt_pop_head_a, alt_pop_i |-> head_q[alt_pop_entry_i])
  `HDC_ASSERT(two_pops_a,
              (pop_i && alt_pop_i) |-> (entry_id_q[pop_entry_i] != entry_id_q[alt_pop_entry_i]))
  `HDC_ASSERT(push_free_a, push_i |-> !member_q[push_entry_i])
  `HDC_ASSERT(head_member_a, (head_q & ~member_q) == '0)
  `HDC_ASSERT(one_successor_a, !(pop_i && alt_pop_i) |-> $onehot0(successor))
  `HDC_ASSERT(successor_same_id_a, (pop_i && !alt_pop_i && (successor != '0)) |-> (entry_id_q[$clog2
                                   (successor)] == entry_id_q[pop_entry_i]))
  `HDC_ASSERT(alt_successor_same_id_a,
              (alt_pop_i && !pop_i && (successor != '0)) |-> (entry_id_q[$clog2(successor)
              ] == entry_id_q[alt_pop_entry_i]))
  `HDC_ASSERT_INIT(shape_a, ENTRIES >= 2 && IDS >= 2)

endmodule
