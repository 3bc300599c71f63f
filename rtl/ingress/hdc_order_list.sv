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

    // Remove a head entry
    input logic               pop_i,
    input logic [ENTRY_W-1:0] pop_entry_i,

    output logic [ENTRIES-1:0] head_o,     // entry is the oldest of its ID
    output logic [   ID_W-1:0] entry_id_o[ENTRIES]
);

  logic [ENTRY_W-1:0] next_q        [ENTRIES];
  logic [   ID_W-1:0] entry_id_q    [ENTRIES];
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] head_d;
  logic [ENTRIES-1:0] member_q;
  logic [ENTRIES-1:0] member_d;
  logic [ENTRY_W-1:0] tail_q        [    IDS];
  logic [    IDS-1:0] busy_q;
  logic [    IDS-1:0] busy_d;

  logic [   ID_W-1:0] pop_id;
  logic               pop_is_tail;
  logic               push_to_empty;

  assign pop_id = entry_id_q[pop_entry_i];
  assign pop_is_tail = (tail_q[pop_id] == pop_entry_i);
  assign push_to_empty = !busy_q[push_id_i] || (pop_i && pop_is_tail && (pop_id == push_id_i));

  // HEADS AND MEMBERSHIP
  always_comb begin
    head_d   = head_q;
    member_d = member_q;
    busy_d   = busy_q;
    if (pop_i) begin
      head_d[pop_entry_i]   = 1'b0;
      member_d[pop_entry_i] = 1'b0;
      if (pop_is_tail) begin
        busy_d[pop_id] = 1'b0;
      end else begin
        head_d[next_q[pop_entry_i]] = 1'b1;
      end
    end
    if (push_i) begin
      member_d[push_entry_i] = 1'b1;
      busy_d[push_id_i] = 1'b1;
      if (push_to_empty) begin
        head_d[push_entry_i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      member_q <= '0;
      busy_q   <= '0;
    end else begin
      head_q   <= head_d;
      member_q <= member_d;
      busy_q   <= busy_d;
    end
  end

  // LINKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        next_q[entry] <= '0;
        entry_id_q[entry] <= '0;
      end
      for (int id = 0; id < int'(IDS); id++) begin
        tail_q[id] <= '0;
      end
    end else if (push_i) begin
      entry_id_q[push_entry_i] <= push_id_i;
      tail_q[push_id_i] <= push_entry_i;
      if (!push_to_empty) begin
        next_q[tail_q[push_id_i]] <= push_entry_i;
      end
    end
  end

  assign head_o = head_q;
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_id
    assign entry_id_o[entry] = entry_id_q[entry];
  end

  // CHECKS
  `HDC_ASSERT(pop_head_a, pop_i |-> head_q[pop_entry_i])
  `HDC_ASSERT(push_free_a, push_i |-> !member_q[push_entry_i])
  `HDC_ASSERT(head_member_a, (head_q & ~member_q) == '0)
  `HDC_ASSERT(one_head_per_id_a, $countones(head_q) == $countones(busy_q))
  `HDC_ASSERT_INIT(shape_a, ENTRIES >= 2 && IDS >= 2)

endmodule
