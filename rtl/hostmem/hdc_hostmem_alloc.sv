// Tracker allocation of the host memory engine, with the read limit that keeps trackers for writes.

`include "hdc_assert.svh"

module hdc_hostmem_alloc
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned TRACKERS = CFG.hm_trackers,
    localparam int unsigned SLOT_W = $clog2(TRACKERS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Host memory port requests
    input logic rd_req_valid_i,
    output logic rd_req_ready_o,
    input logic wr_req_valid_i,
    output logic wr_req_ready_o,
    input logic lb_block_i,  // a fill owns the line buffer write port
    input logic poison_room_i,

    // Trackers
    input  logic [TRACKERS-1:0] busy_i,
    input  logic [TRACKERS-1:0] write_i,
    input  logic [TRACKERS-1:0] retired_i,
    input  logic                rd_done_i,    // a read completion was taken
    output logic                rd_accept_o,
    output logic                wr_accept_o,
    output logic [TRACKERS-1:0] rd_alloc_o,
    output logic [TRACKERS-1:0] wr_alloc_o,
    output logic [  SLOT_W-1:0] wr_slot_o
);

  localparam int unsigned KEPT_FOR_WRITES = TRACKERS / 4;
  localparam int unsigned READ_LIMIT = TRACKERS - KEPT_FOR_WRITES;
  localparam int unsigned COUNT_W = $clog2(TRACKERS + 1);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic slot_t slot_of(trk_vec_t onehot);
    return slot_t'(trk_of(MAX_HM_TRACKERS'(onehot)));
  endfunction

  // Prefix OR in log steps rather than a carry chain
  function automatic trk_vec_t lowest_of(trk_vec_t vector);
    trk_vec_t below;
    below = vector << 1;
    for (int unsigned step = 1; step < TRACKERS; step = step * 2) below = below | (below << step);
    return vector & ~below;
  endfunction

  function automatic trk_vec_t highest_of(trk_vec_t vector);
    trk_vec_t reversed;
    trk_vec_t first;
    trk_vec_t result;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) reversed[trk] = vector[TRACKERS-1-trk];
    first = lowest_of(reversed);
    for (int unsigned trk = 0; trk < TRACKERS; trk++) result[trk] = first[TRACKERS-1-trk];
    return result;
  endfunction

  // PICKS
  // Reads take the lowest free tracker and writes the highest, so both can be accepted in
  // one cycle. A read leaves the last free tracker to a write presented with it. The next
  // picks are registered for every outcome of the two handshakes, and the outcome is
  // registered beside them and chooses among them in the next cycle. The request valids
  // then reach two flops, not the 128 pick bits.
  trk_vec_t       rd_pick;  // lowest free tracker, one-hot
  trk_vec_t       wr_pick;  // highest free tracker, one-hot
  trk_vec_t       rd_pick_q                                           [4];
  trk_vec_t       wr_pick_q                                           [4];
  logic     [3:0] free_any_q;  // a tracker to pick, for each outcome
  logic     [3:0] shared_q;  // one tracker left for both
  logic     [1:0] taken_q;  // bit 0 a read taken, bit 1 a write taken
  slot_t          wr_slot_q                                           [4];
  trk_vec_t       free_left;
  trk_vec_t       rd_pick_next                                        [4];
  trk_vec_t       wr_pick_next                                        [4];
  logic           pick_shared;
  logic           rd_open;
  logic           wr_open;
  count_t         read_count_q;

  assign rd_pick = rd_pick_q[taken_q];
  assign wr_pick = wr_pick_q[taken_q];
  assign pick_shared = shared_q[taken_q];

  // A tracker that retires is picked from the cycle after next, so the completion
  // handshakes stay off this path.
  assign free_left = ~busy_i & ~rd_pick & ~wr_pick;

  for (genvar taken = 0; taken < 4; taken++) begin : gen_pick_next
    trk_vec_t free_then;

    assign free_then = (free_left | rd_pick | wr_pick) &
                       ~((taken & 1) != 0 ? rd_pick : '0) & ~((taken & 2) != 0 ? wr_pick : '0);
    assign rd_pick_next[taken] = lowest_of(free_then);
    assign wr_pick_next[taken] = highest_of(free_then);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_pick_q[taken]  <= trk_vec_t'(1);
        wr_pick_q[taken]  <= trk_vec_t'(1) << (TRACKERS - 1);
        free_any_q[taken] <= 1'b1;
        shared_q[taken]   <= 1'b0;
        wr_slot_q[taken]  <= slot_t'(TRACKERS - 1);
      end else begin
        rd_pick_q[taken]  <= rd_pick_next[taken];
        wr_pick_q[taken]  <= wr_pick_next[taken];
        free_any_q[taken] <= |free_then;
        shared_q[taken]   <= rd_pick_next[taken] == wr_pick_next[taken];
        wr_slot_q[taken]  <= slot_of(wr_pick_next[taken]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= {wr_accept_o, rd_accept_o};
    end
  end

  // HANDSHAKES
  // The port opens a cycle after the enable, so the enable reaches the handshakes from a flop.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  assign wr_open = enable_q && free_any_q[taken_q] && !lb_block_i && poison_room_i;
  assign wr_req_ready_o = wr_open;
  assign wr_accept_o = wr_req_valid_i && wr_open;
  assign rd_open = enable_q && (read_count_q < count_t'(READ_LIMIT)) && free_any_q[taken_q];
  assign rd_req_ready_o = rd_open && !(pick_shared && wr_accept_o);
  assign rd_accept_o = rd_req_valid_i && rd_req_ready_o;

  // Only a tracker that both picks share looks at the write handshake
  assign wr_alloc_o = wr_accept_o ? wr_pick : '0;
  assign rd_alloc_o = (rd_req_valid_i && rd_open) ? (rd_pick & ~wr_alloc_o) : '0;
  assign wr_slot_o = wr_slot_q[taken_q];

  // READ COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
    end else begin
      read_count_q <= read_count_q + count_t'(rd_accept_o) - count_t'(rd_done_i);
    end
  end

  // The write and retire views serve the checks alone
  logic unused_view;
  assign unused_view = ^{write_i, retired_i};

  // CHECKS
`ifndef SYNTHESIS
  count_t   read_busy_count;
  count_t   pickable_count;
  trk_vec_t retired_last_q;
  slot_t    rd_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_last_q <= '0;
    end else begin
      retired_last_q <= retired_i;
    end
  end

  always_comb begin
    read_busy_count = '0;
    pickable_count  = '0;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      read_busy_count = read_busy_count + count_t'(busy_i[trk] && !write_i[trk]);
      pickable_count  = pickable_count + count_t'(!busy_i[trk] && !retired_last_q[trk]);
    end
  end

  assign rd_slot = slot_of(rd_pick);

  // A taken tracker is free, and the two handshakes never share one
  `HDC_ASSERT_NEVER(alloc_busy_a,
                    (rd_accept_o && busy_i[rd_slot]) || (wr_accept_o && busy_i[wr_slot_o]))
  `HDC_ASSERT_NEVER(alloc_same_a, rd_accept_o && wr_accept_o && (rd_slot == wr_slot_o))
  `HDC_ASSERT(alloc_onehot_a, $onehot0(rd_alloc_o) && $onehot0(wr_alloc_o))
  `HDC_ASSERT(alloc_accept_a, (rd_accept_o == (|rd_alloc_o)) && (wr_accept_o == (|wr_alloc_o)))
  `HDC_ASSERT(rd_pick_lowest_a, rd_pick == lowest_of(~busy_i & ~retired_last_q))
  `HDC_ASSERT(wr_pick_highest_a, wr_pick == highest_of(~busy_i & ~retired_last_q))
  `HDC_ASSERT_NEVER(ready_before_enable_a, (rd_req_ready_o || wr_req_ready_o) && !enable_i)

  // Trackers kept for writes. Reads never hold more than READ_LIMIT, and a write is refused
  // only for the line buffer, the poison queue or no tracker left to pick.
  `HDC_ASSERT(read_count_a, read_count_q == read_busy_count)
  `HDC_ASSERT(read_limit_a, 32'(read_count_q) <= READ_LIMIT)
  `HDC_ASSERT_NEVER(read_over_limit_a, rd_accept_o && (32'(read_count_q) >= READ_LIMIT))
  `HDC_ASSERT_NEVER(
      write_shut_out_a,
      enable_q && !lb_block_i && poison_room_i && (pickable_count != '0) && !wr_req_ready_o)

  `HDC_COVER(reads_full_c, read_count_q == count_t'(READ_LIMIT))
  `HDC_COVER(write_with_reads_full_c, wr_accept_o && (read_count_q == count_t'(READ_LIMIT)))
`endif

  `HDC_ASSERT_INIT(kept_for_writes_a,
                   KEPT_FOR_WRITES >= 1 && READ_LIMIT + KEPT_FOR_WRITES == TRACKERS)

endmodule
