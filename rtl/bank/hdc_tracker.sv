// One host tracker: miss, upgrade, write lock, self-snoop lock or flip step on one line.

`include "hdc_assert.svh"

module hdc_tracker
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation and merges from stage 5
    input logic       alloc_i,
    input trk_alloc_t alloc_i_rec,
    input logic       alloc_devmem_i,
    input logic       merge_i,
    input merge_t     merge_target_i,

    // Host link and bias answers
    input logic        go_i,
    input h2d_rsp_op_e go_op_i,
    input logic        note_i,
    input pool_idx_t   note_entry_i,
    input logic        bias_i,
    input bias_e       bias_value_i,

    // Line buffer events
    input logic    lb_take_i,
    input lb_idx_t lb_take_idx_i,
    input logic    lb_spare_i,  // three buffers free
    input logic    fill_done_i,
    input logic    wdata_done_i,
    input logic    old_done_i,
    input logic    cancel_i,  // partial write hit found a clean line it cannot read
    input logic    unlock_i,  // host memory engine ends a self-snoop lock

    // Requests and their grants
    output logic        d2h_req_o,
    output d2h_req_op_e d2h_op_o,
    input  logic        d2h_take_i,
    output logic        bias_req_o,
    input  logic        bias_take_i,
    output logic        hbm_req_o,
    input  logic        hbm_take_i,
    output logic        pull_req_o,
    input  logic        pull_take_i,
    output logic        pool_req_o,
    output pool_idx_t   pool_entry_o,
    input  logic        pool_take_i,
    output logic        lb_req_o,
    output logic        pass_req_o,
    input  logic        pass_take_i,
    input  logic        pass_back_i,   // the pass was replayed
    input  logic        pass_done_i,

    // State
    output logic      busy_o,
    output logic      has_way_o,
    output logic      has_lb_o,
    output logic      mergeable_o,       // any read may merge
    output logic      curr_mergeable_o,  // a no-allocate read may merge into this RdCurr
    output logic      flip_done_o,
    output logic      free_o,       // frees at this clock edge
    output trk_view_t view_o
);

  logic                     busy_q;
  trk_kind_e                kind_q;
  line_req_t                req_q;
  way_t                     way_q;
  logic                     has_way_q;
  logic                     devmem_q;
  logic                     bias_wait_q;
  logic                     bias_sent_q;
  bias_e                    bias_q;
  logic                     d2h_sent_q;
  logic                     go_q;
  h2d_rsp_op_e              go_op_q;
  logic                     note_q;
  pool_idx_t                note_entry_q;
  logic                     pool_sent_q;
  logic                     hbm_sent_q;
  logic                     fill_q;
  logic                     has_lb_q;
  lb_idx_t                  lb_q;
  logic                     pull_sent_q;
  logic                     wdata_q;
  logic                     old_wait_q;
  logic                     pass_issued_q;
  logic        [       1:0] merges_q;
  merge_t      [MERGES-1:0] merge_q;

  logic                     is_write;
  logic                     full_write;
  logic                     host_fill;  // data comes from the host through the receive pool
  logic                     hbm_fill;
  logic                     device_fill;  // line from HBM, or a full write of a device line
  logic                     needs_go;
  logic                     go_ready;
  logic                     fill_ready;
  mesi_e                    install_state;
  logic                     install_tag;
  logic                     merge_open;

  // KIND DECODE
  assign is_write = (req_q.op == LOP_WRITE);
  assign full_write = is_write && !req_q.partial;
  assign host_fill = (kind_q == TRK_RD_SHARED) || (kind_q == TRK_RD_CURR) || (kind_q == TRK_RD_OWN);
  assign device_fill = (kind_q == TRK_FILL_HBM) || (kind_q == TRK_OWN_DEVICE);
  assign hbm_fill = device_fill && !full_write;
  assign needs_go = host_fill || (kind_q == TRK_OWN_DEVICE) || (kind_q == TRK_FLIP);
  assign go_ready = !needs_go || go_q;
  assign fill_ready = fill_q || (kind_q == TRK_WRITE_LOCK && !old_wait_q) ||
                      ((kind_q == TRK_FILL_HBM || kind_q == TRK_OWN_DEVICE) && full_write);

  always_comb begin
    install_state = MESI_E;
    if (is_write) begin
      install_state = MESI_M;
    end else if (host_fill) begin
      unique case (go_op_q)
        H2D_GO_S: install_state = MESI_S;
        H2D_GO_M: install_state = MESI_M;
        default:  install_state = MESI_E;
      endcase
    end
  end

  assign install_tag = has_way_q && !(host_fill && !is_write && go_op_q == H2D_GO_I);

  // REQUESTS
  always_comb begin
    unique case (kind_q)
      TRK_RD_SHARED: d2h_op_o = D2H_RD_SHARED;
      TRK_RD_CURR:   d2h_op_o = D2H_RD_CURR;
      TRK_RD_OWN:    d2h_op_o = D2H_RD_OWN;
      default:       d2h_op_o = D2H_RD_OWN_NO_DATA;
    endcase
  end

  assign d2h_req_o = busy_q && needs_go && !d2h_sent_q;
  assign bias_req_o = busy_q && bias_wait_q && !bias_sent_q;
  assign hbm_req_o = busy_q && hbm_fill && (has_lb_q || !is_write) && !hbm_sent_q &&
                     ((kind_q == TRK_FILL_HBM) || go_q);
  assign pull_req_o = busy_q && is_write && has_lb_q && !old_wait_q && !pull_sent_q;
  assign pool_req_o = busy_q && host_fill && go_q && note_q && has_lb_q && !pool_sent_q;
  assign pool_entry_o = note_entry_q;
  // A miss, write or read, takes its line buffer only once its fill can be
  // read. A buffer held across the host round trip could wait for data that
  // waits in a full receive pool for a buffer. A device read takes its buffer
  // with the HBM data instead. A write that waits for HBM data leaves a
  // buffer for it, because that data can be queued ahead of its own fill.
  assign lb_req_o = busy_q && !has_lb_q &&
                    ((host_fill && go_q && note_q) ||
                     (device_fill && is_write && (full_write || lb_spare_i) &&
                      ((kind_q == TRK_FILL_HBM) || go_q)));
  assign pass_req_o = busy_q && !bias_wait_q && !pass_issued_q && go_ready && fill_ready &&
                      (!is_write || wdata_q);

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      kind_q <= TRK_FREE;
      req_q <= '0;
      way_q <= '0;
      has_way_q <= 1'b0;
      devmem_q <= 1'b0;
      bias_wait_q <= 1'b0;
      bias_sent_q <= 1'b0;
      bias_q <= BIAS_HOST;
      d2h_sent_q <= 1'b0;
      go_q <= 1'b0;
      go_op_q <= H2D_GO_I;
      note_q <= 1'b0;
      note_entry_q <= '0;
      pool_sent_q <= 1'b0;
      hbm_sent_q <= 1'b0;
      fill_q <= 1'b0;
      has_lb_q <= 1'b0;
      lb_q <= '0;
      pull_sent_q <= 1'b0;
      wdata_q <= 1'b0;
      old_wait_q <= 1'b0;
      pass_issued_q <= 1'b0;
      merges_q <= '0;
      merge_q <= '0;
    end else if (alloc_i) begin
      busy_q <= 1'b1;
      kind_q <= alloc_i_rec.kind;
      req_q <= alloc_i_rec.req;
      way_q <= alloc_i_rec.way;
      has_way_q <= alloc_i_rec.has_way;
      devmem_q <= alloc_devmem_i;
      bias_wait_q <= (alloc_i_rec.kind == TRK_FREE);
      bias_sent_q <= 1'b0;
      bias_q <= BIAS_HOST;
      d2h_sent_q <= 1'b0;
      go_q <= 1'b0;
      go_op_q <= H2D_GO_I;
      note_q <= 1'b0;
      note_entry_q <= '0;
      pool_sent_q <= 1'b0;
      hbm_sent_q <= 1'b0;
      fill_q <= 1'b0;
      has_lb_q <= alloc_i_rec.has_lb;
      lb_q <= alloc_i_rec.lb;
      pull_sent_q <= 1'b0;
      wdata_q <= 1'b0;
      old_wait_q <= alloc_i_rec.partial_hit;
      pass_issued_q <= 1'b0;
      merges_q <= '0;
      merge_q <= '0;
    end else if (busy_q) begin
      if (pass_done_i || cancel_i || unlock_i || flip_done_o) begin
        busy_q   <= 1'b0;
        kind_q   <= TRK_FREE;
        has_lb_q <= 1'b0;
      end
      if (bias_take_i) begin
        bias_sent_q <= 1'b1;
      end
      if (bias_i && bias_wait_q) begin
        bias_wait_q <= 1'b0;
        bias_q <= bias_value_i;
        kind_q <= (bias_value_i == BIAS_DEVICE) ? TRK_FILL_HBM : TRK_OWN_DEVICE;
      end
      if (d2h_take_i) begin
        d2h_sent_q <= 1'b1;
      end
      if (go_i) begin
        go_q <= 1'b1;
        go_op_q <= go_op_i;
      end
      if (note_i) begin
        note_q <= 1'b1;
        note_entry_q <= note_entry_i;
      end
      if (lb_take_i) begin
        has_lb_q <= 1'b1;
        lb_q <= lb_take_idx_i;
      end
      if (pool_take_i) begin
        pool_sent_q <= 1'b1;
      end
      if (hbm_take_i) begin
        hbm_sent_q <= 1'b1;
      end
      if (fill_done_i) begin
        fill_q <= 1'b1;
      end
      if (old_done_i) begin
        old_wait_q <= 1'b0;
      end
      if (pull_take_i) begin
        pull_sent_q <= 1'b1;
      end
      if (wdata_done_i) begin
        wdata_q <= 1'b1;
      end
      if (pass_take_i) begin
        pass_issued_q <= 1'b1;
      end
      if (pass_back_i) begin
        pass_issued_q <= 1'b0;
      end
      if (merge_i) begin
        merge_q[merges_q] <= merge_target_i;
        merges_q <= merges_q + 2'd1;
      end
    end
  end

  // VIEW
  assign busy_o = busy_q;
  assign has_way_o = busy_q && has_way_q;
  assign has_lb_o = has_lb_q;
  // A RdCurr installs nothing, so an allocating read parks on it and misses afterwards
  assign merge_open = busy_q && !is_write && !pass_issued_q && (int'(merges_q) < MERGES) &&
                      !(kind_q inside {TRK_WRITE_LOCK, TRK_SELF_SNOOP, TRK_FLIP});
  assign mergeable_o = merge_open && (kind_q != TRK_RD_CURR);
  assign curr_mergeable_o = merge_open && (kind_q == TRK_RD_CURR);

  // A flip's RdOwnNoData installs nothing and frees on its GO
  assign flip_done_o = busy_q && go_i && (kind_q == TRK_FLIP);
  assign free_o = busy_q && (pass_done_i || cancel_i || unlock_i || flip_done_o);

  always_comb begin
    view_o.busy = busy_q;
    // A self-snoop lock holds a device-bias line, which a snoop answers at once
    view_o.holds_snoop = busy_q && ((kind_q == TRK_WRITE_LOCK) || (needs_go && go_q && install_tag));
    view_o.kind = kind_q;
    view_o.is_write = is_write;
    view_o.install = install_tag;
    view_o.state = install_state;
    view_o.bias = devmem_q ? bias_q : BIAS_HOST;
    view_o.way = way_q;
    view_o.lb = lb_q;
    view_o.req = req_q;
    view_o.merges = merges_q;
    view_o.merge = merge_q;
  end

  // CHECKS
  `HDC_ASSERT_NEVER(alloc_busy_a, alloc_i && busy_q)
  `HDC_ASSERT_NEVER(merge_closed_a, merge_i && !merge_open)
  `HDC_ASSERT_NEVER(go_idle_a, go_i && !busy_q)
  `HDC_ASSERT_NEVER(go_twice_a, go_i && go_q)
  `HDC_ASSERT_NEVER(note_twice_a, note_i && note_q)
  `HDC_ASSERT_NEVER(fill_no_lb_a, fill_done_i && !has_lb_q && !lb_take_i)
  `HDC_ASSERT_NEVER(read_fill_early_lb_a, busy_q && hbm_fill && !is_write && has_lb_q && !fill_q)
  `HDC_ASSERT_NEVER(wdata_read_a, wdata_done_i && !is_write)
  `HDC_ASSERT_NEVER(pass_twice_a, pass_take_i && pass_issued_q)
  `HDC_ASSERT_NEVER(unlock_other_a, unlock_i && !(busy_q && kind_q == TRK_SELF_SNOOP))
  `HDC_ASSERT(lock_held_a, (busy_q && kind_q == TRK_SELF_SNOOP && !unlock_i) |=> busy_q)
  `HDC_ASSERT(free_a, free_o |=> !busy_q)
  `HDC_ASSERT_NEVER(
      lock_pass_a,
      busy_q && (kind_q inside {TRK_SELF_SNOOP, TRK_FLIP}) && (pass_req_o || lb_req_o || has_lb_q))

endmodule
