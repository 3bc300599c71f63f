// Per-line order of the host memory engine: each new access linked behind its line's tail.

`include "hdc_assert.svh"

// Each line keeps a chain of its accesses in handshake order, and an access starts only when
// the one ahead of it is performed. A new access is linked in the cycle after its handshake,
// while it still waits: its line is looked up among the tails then, and the tail it finds
// gives up its mark at the end of that cycle. Accesses taken in the same cycle are left out
// of the lookup, and a read taken with a write of its line is ordered behind the write. An
// access ahead that is performed in the linking cycle is not waited for, because its wake-up
// passes before the link is made.
module hdc_hostmem_order
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned TRACKERS = CFG.hm_trackers,
    localparam int unsigned SLOT_W = $clog2(TRACKERS)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,

    // Accesses taken this cycle
    input logic                      rd_accept_i,
    input logic                      wr_accept_i,
    input logic       [TRACKERS-1:0] rd_alloc_i,
    input logic       [TRACKERS-1:0] wr_alloc_i,
    input line_addr_t                rd_addr_i,
    input line_addr_t                wr_addr_i,

    // Trackers
    input logic       [TRACKERS-1:0] busy_i,
    input logic       [TRACKERS-1:0] tail_i,
    input logic       [TRACKERS-1:0] done_i,
    input line_addr_t [TRACKERS-1:0] addr_i,
    input logic       [TRACKERS-1:0] performing_i,

    // Links of the accesses taken last cycle
    output logic       [TRACKERS-1:0] rd_new_o,
    output logic       [TRACKERS-1:0] wr_new_o,
    output line_addr_t                rd_addr_o,    // line of the read taken last cycle
    output line_addr_t                wr_addr_o,
    output logic       [TRACKERS-1:0] rd_hit_o,     // tail the read is linked behind
    output logic       [TRACKERS-1:0] wr_hit_o,
    output logic                      rd_devmem_o,
    output logic                      wr_devmem_o,
    output logic                      rd_wait_o,
    output logic                      wr_wait_o,
    output logic       [  SLOT_W-1:0] rd_on_o,
    output logic       [  SLOT_W-1:0] wr_on_o
);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t slot_of(trk_vec_t onehot);
    return slot_t'(trk_of(MAX_HM_TRACKERS'(onehot)));
  endfunction

  // LINK REGISTERS
  trk_vec_t   rd_new_q;  // accepted last cycle, link still open
  trk_vec_t   wr_new_q;
  logic       rd_valid_q;
  logic       wr_valid_q;
  logic       same_q;  // read and write of one line
  line_addr_t rd_addr_q;
  line_addr_t wr_addr_q;

  logic       same_line;

  assign same_line = (rd_addr_i == wr_addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_new_q   <= '0;
      wr_new_q   <= '0;
      rd_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      same_q     <= 1'b0;
      rd_addr_q  <= '0;
      wr_addr_q  <= '0;
    end else begin
      rd_new_q   <= rd_alloc_i;
      wr_new_q   <= wr_alloc_i;
      rd_valid_q <= rd_accept_i;
      wr_valid_q <= wr_accept_i;
      same_q     <= same_line;
      rd_addr_q  <= rd_addr_i;
      wr_addr_q  <= wr_addr_i;
    end
  end

  // TAIL LOOKUP
  trk_vec_t live_tail;
  trk_vec_t rd_tail_hit;
  trk_vec_t wr_tail_hit;
  trk_vec_t rd_ahead;
  trk_vec_t wr_ahead;

  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      live_tail[trk] = busy_i[trk] && tail_i[trk] && !done_i[trk] && !rd_new_q[trk] &&
          !wr_new_q[trk];
      rd_tail_hit[trk] = live_tail[trk] && (addr_i[trk] == rd_addr_q);
      wr_tail_hit[trk] = live_tail[trk] && (addr_i[trk] == wr_addr_q);
    end
  end

  assign rd_hit_o = !rd_valid_q ? '0 : (wr_valid_q && same_q) ? wr_new_q : rd_tail_hit;
  assign wr_hit_o = wr_valid_q ? wr_tail_hit : '0;
  assign rd_devmem_o = is_devmem(csr_i, rd_addr_q);
  assign wr_devmem_o = is_devmem(csr_i, wr_addr_q);
  assign rd_ahead = rd_hit_o & ~performing_i;
  assign wr_ahead = wr_hit_o & ~performing_i;
  assign rd_wait_o = |rd_ahead;
  assign wr_wait_o = |wr_ahead;
  assign rd_on_o = slot_of(rd_hit_o);
  assign wr_on_o = slot_of(wr_hit_o);
  assign rd_new_o = rd_new_q;
  assign wr_new_o = wr_new_q;
  assign rd_addr_o = rd_addr_q;
  assign wr_addr_o = wr_addr_q;

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_NEVER(link_ahead_twice_a, !$onehot0(rd_hit_o) || !$onehot0(wr_hit_o))
  `HDC_ASSERT_NEVER(link_new_twice_a, |(rd_new_q & wr_new_q))
  `HDC_COVER(same_cycle_line_c, rd_accept_i && wr_accept_i && same_line)
`endif

endmodule
