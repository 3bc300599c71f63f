// The 32 host trackers of a bank, their lookup and their request channels.

`include "hdc_assert.svh"

module hdc_tracker_slice
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    localparam int unsigned TRACKER_COUNT = CFG.trackers_per_bank
) (
    input logic     clk_i,
    input logic     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the device memory base is needed here
    input csr_cfg_t csr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Lookup at stage 3
    input  line_addr_t                lookup_line_i,
    output logic                      lookup_hit_o,
    output trk_idx_t                  lookup_idx_o,
    output logic       [MAX_WAYS-1:0] lookup_reserved_o,
    output logic                      lookup_set_busy_o,
    output trk_idx_t                  lookup_set_trk_o,

    // Stage 5
    output logic                      room_o,
    output trk_idx_t                  free_idx_o,
    input  logic                      alloc_i,
    input  trk_alloc_t                alloc_rec_i,
    input  logic                      alloc_devmem_i,
    input  logic                      merge_i,
    input  trk_idx_t                  merge_idx_i,
    input  merge_t                    merge_target_i,
    input  trk_idx_t                  view_idx_i,
    output trk_view_t                 view_o,
    output logic       [TRACKER_COUNT-1:0] busy_o,
    output logic       [TRACKER_COUNT-1:0] mergeable_o,
    output logic       [TRACKER_COUNT-1:0] curr_mergeable_o,

    // Passes through the pipeline
    output logic       pass_valid_o,
    output trk_idx_t   pass_trk_o,
    output bank_op_e   pass_kind_o,
    output line_addr_t pass_line_o,
    output lb_idx_t    pass_lb_o,
    input  logic       pass_take_i,
    input  logic       pass_back_i,
    input  trk_idx_t   pass_back_idx_i,
    input  logic       pass_done_i,
    input  trk_idx_t   pass_done_idx_i,

    // After the data stages
    input logic     old_done_i,
    input trk_idx_t old_done_idx_i,
    input logic     cancel_i,
    input trk_idx_t cancel_idx_i,

    // Self-snoop locks and flip steps
    input  logic     unlock_valid_i,
    input  trk_idx_t unlock_i,
    output logic     any_free_o,       // kept trackers included
    output logic     flip_done_o,
    output logic     release_valid_o,  // one tracker freed, for the snoop engine
    output trk_idx_t release_o,

    // Line buffers
    input  logic    lb_free_valid_i,
    input  lb_idx_t lb_free_i,
    input  logic    lb_spare_i,
    output logic    lb_take_o,

    // Host link
    output logic       d2h_req_valid_o,
    input  logic       d2h_req_ready_i,
    output d2h_req_t   d2h_req_o,
    input  logic       h2d_rsp_valid_i,
    input  h2d_rsp_t   h2d_rsp_i,
    input  logic       rx_note_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Poison travels with the pool data, not the notice
    input  rx_note_t   rx_note_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       pool_rd_valid_o,
    input  logic       pool_rd_ready_i,
    output pool_rd_t   pool_rd_o,
    input  logic       pool_data_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The data goes to the line buffers
    input  pool_data_t pool_data_i,
    // verilator lint_on UNUSEDSIGNAL

    // Device memory
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,
    input  logic        hbm_rsp_valid_i,
    output logic        hbm_rsp_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // The data goes to the line buffers
    input  hbm_rd_rsp_t hbm_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        hbm_rsp_logged_i,
    output lb_idx_t     hbm_fill_lb_o,

    // Bias
    output logic      bias_req_valid_o,
    input  logic      bias_req_ready_i,
    output bias_req_t bias_req_o,
    input  logic      bias_rsp_valid_i,
    input  bias_rsp_t bias_rsp_i,

    // Write data
    output logic     pull_valid_o,
    input  logic     pull_ready_i,
    output wr_pull_t pull_o,
    input  logic     wdata_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the buffer index is needed; the data goes to the line buffers
    input  wr_data_t wdata_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [5:0] busy_count_o,
    output err_event_t hbm_poison_o
);

  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SET_BITS = CFG.set_bits;
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  typedef logic [TRACKER_COUNT-1:0] trk_mask_t;

  // Lowest set bit, searched as a tree of two-way choices
  typedef trk_mask_t index_mask_t;
  typedef trk_idx_t index_t;
  `include "hdc_first_index.svh"

  // Rotating pick over the trackers: the first request from start up, else
  // the first request
  function automatic trk_idx_t rotate_pick(trk_mask_t requests, trk_idx_t start);
    trk_mask_t upper;
    upper = requests & ~((trk_mask_t'(1) << start) - trk_mask_t'(1));
    return (|upper) ? first_index(upper) : first_index(requests);
  endfunction

  trk_view_t [TRACKER_COUNT-1:0] view;
  trk_mask_t busy;
  trk_mask_t has_way;
  trk_mask_t has_lb;
  trk_mask_t mergeable;
  trk_mask_t curr_mergeable;
  trk_mask_t d2h_req;
  trk_mask_t bias_req;
  trk_mask_t hbm_req;
  trk_mask_t pull_req;
  trk_mask_t pool_req;
  trk_mask_t lb_req;
  trk_mask_t pass_req;
  trk_mask_t flip_done;
  trk_mask_t freeing;
  d2h_req_op_e [TRACKER_COUNT-1:0] d2h_op;
  pool_idx_t [TRACKER_COUNT-1:0] pool_entry;

  trk_idx_t d2h_pick, bias_pick, hbm_pick, pull_pick, pool_pick, lb_pick, pass_pick;
  trk_idx_t d2h_next_q, bias_next_q, hbm_next_q, pull_next_q, pool_next_q, lb_next_q, pass_next_q;
  logic d2h_load, bias_load, hbm_load, pull_load, pool_load;
  logic go_valid;
  trk_idx_t go_idx;
  logic bias_valid;
  trk_idx_t bias_idx;
  trk_idx_t hbm_rsp_idx;
  logic hbm_fill;
  logic hbm_lb_take;

  // TRACKERS
  assign go_valid = h2d_rsp_valid_i && (h2d_rsp_i.op inside {H2D_GO_I, H2D_GO_S, H2D_GO_E, H2D_GO_M});
  assign go_idx = h2d_rsp_i.tag[TRK_IDX_W-1:0];
  assign bias_valid = bias_rsp_valid_i && (bias_rsp_i.tag[TRK_ID_W-1:TRK_IDX_W] == BANK_ID);
  assign bias_idx = bias_rsp_i.tag[TRK_IDX_W-1:0];

  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_trk
    localparam trk_idx_t IDX = trk_idx_t'(trk);
    logic fill_done;
    logic wdata_done;

    assign fill_done = (pool_data_valid_i && busy[trk] && has_lb[trk] &&
                        view[trk].lb == pool_data_i.lb) ||
                       (hbm_fill && hbm_rsp_i.id == hbm_local_id_t'(trk));
    assign wdata_done = wdata_valid_i && busy[trk] && has_lb[trk] && view[trk].is_write &&
                        view[trk].lb == wdata_i.lb;

    hdc_tracker u_trk (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_i       (alloc_i && free_idx_o == IDX),
        .alloc_i_rec   (alloc_rec_i),
        .alloc_devmem_i(alloc_devmem_i),
        .merge_i       (merge_i && merge_idx_i == IDX),
        .merge_target_i(merge_target_i),
        .go_i          (go_valid && go_idx == IDX),
        .go_op_i       (h2d_rsp_i.op),
        .note_i        (rx_note_valid_i && rx_note_i.trk == IDX),
        .note_entry_i  (rx_note_i.entry),
        .bias_i        (bias_valid && bias_idx == IDX),
        .bias_value_i  (bias_rsp_i.bias),
        .lb_take_i     ((lb_take_o && !hbm_lb_take && lb_pick == IDX) ||
                        (hbm_lb_take && hbm_rsp_idx == IDX)),
        .lb_take_idx_i (lb_free_i),
        .lb_spare_i    (lb_spare_i),
        .fill_done_i   (fill_done),
        .wdata_done_i  (wdata_done),
        .old_done_i    (old_done_i && old_done_idx_i == IDX),
        .cancel_i      (cancel_i && cancel_idx_i == IDX),
        .unlock_i      (unlock_valid_i && unlock_i == IDX),
        .d2h_req_o     (d2h_req[trk]),
        .d2h_op_o      (d2h_op[trk]),
        .d2h_take_i    (d2h_load && d2h_pick == IDX),
        .bias_req_o    (bias_req[trk]),
        .bias_take_i   (bias_load && bias_pick == IDX),
        .hbm_req_o     (hbm_req[trk]),
        .hbm_take_i    (hbm_load && hbm_pick == IDX),
        .pull_req_o    (pull_req[trk]),
        .pull_take_i   (pull_load && pull_pick == IDX),
        .pool_req_o    (pool_req[trk]),
        .pool_entry_o  (pool_entry[trk]),
        .pool_take_i   (pool_load && pool_pick == IDX),
        .lb_req_o      (lb_req[trk]),
        .pass_req_o    (pass_req[trk]),
        .pass_take_i   (pass_take_i && pass_pick == IDX),
        .pass_back_i   (pass_back_i && pass_back_idx_i == IDX),
        .pass_done_i   (pass_done_i && pass_done_idx_i == IDX),
        .busy_o        (busy[trk]),
        .has_way_o     (has_way[trk]),
        .has_lb_o      (has_lb[trk]),
        .mergeable_o   (mergeable[trk]),
        .curr_mergeable_o(curr_mergeable[trk]),
        .flip_done_o   (flip_done[trk]),
        .free_o        (freeing[trk]),
        .view_o        (view[trk])
    );
  end

  assign busy_o = busy;
  assign mergeable_o = mergeable;
  assign curr_mergeable_o = curr_mergeable;
  assign view_o = view[view_idx_i];
  assign busy_count_o = 6'($countones(busy));

  // FREE TRACKER
  // Port traffic leaves the kept trackers for host self-snoops.
  assign free_idx_o = first_index(~busy);

  // Port traffic may allocate while more than the kept trackers are free. The
  // flag is registered and counts this cycle's allocation, but a tracker that
  // frees is counted a cycle late, so a port request can park for one cycle
  // after a release.
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else begin
      room_q <= (TRACKER_COUNT - int'(busy_count_o) - int'(alloc_i)) > int'(CFG.self_snoop_trackers);
    end
  end

  assign room_o = room_q;
  assign any_free_o = !(&busy);
  assign flip_done_o = |flip_done;

  // RELEASES
  // Several trackers can free in one cycle, so each free is remembered until
  // its pulse has gone out. A waiting snoop may see a pulse late, never early.
  // The free is registered from its cause, as the tracker's busy flag is, so
  // the picks start from registers and the pulse still leaves the cycle after
  // busy falls.
  // Only a tracker that held snoops (GO for an install, or a write lock) can
  // have one parked on it, and the wake bound runs from its install or write,
  // so its pulse is urgent. A free that finds its tracker's last pulse still
  // waiting, and not leaving, keeps that pulse's kind. Urgent and other pulses each have a
  // round-robin pick, because a fixed order let a tracker wait without bound
  // while others kept freeing, and the two kinds take turns while both wait.
  // Installs free one tracker a cycle in bursts, and a plain turn in a burst
  // leaves an urgent pulse behind the next install's. Urgent pulses passed
  // over once, then twice, therefore go ahead of newer ones, which keeps them
  // in order through two plain turns of a burst.
  trk_mask_t holds_snoop;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bank's protocol checks
  trk_mask_t release_pending;  // freed, pulse not yet out
  // verilator lint_on UNUSEDSIGNAL
  trk_mask_t release_pending_q;
  trk_mask_t release_urgent_q;
  trk_mask_t urgent_passed_q;  // passed over by a pick
  trk_mask_t urgent_late_q;    // passed over by two picks
  trk_mask_t urgent_want;
  trk_mask_t release_plain;
  trk_mask_t urgent_grant;
  trk_mask_t plain_grant;
  trk_mask_t release_grant;
  trk_idx_t  release_pick;
  logic      urgent_turn;
  logic      plain_turn_q;  // a plain pulse goes next

  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_holds
    assign holds_snoop[trk] = view[trk].holds_snoop;
  end

  // A plain turn is taken only with a plain pulse waiting, so the turn comes
  // from a register and stays off the picks' paths.
  assign release_pending = release_pending_q;
  assign release_plain = release_pending_q & ~release_urgent_q;
  assign urgent_turn = (|release_urgent_q) && !plain_turn_q;

  always_comb begin
    urgent_want = release_urgent_q;
    if (|(release_urgent_q & urgent_late_q)) begin
      urgent_want = release_urgent_q & urgent_late_q;
    end else if (|(release_urgent_q & urgent_passed_q)) begin
      urgent_want = release_urgent_q & urgent_passed_q;
    end
  end

  hdc_rr_arb #(
      .N(TRACKER_COUNT)
  ) u_urgent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (urgent_want),
      .gnt_o    (urgent_grant),
      .advance_i(urgent_turn)
  );

  hdc_rr_arb #(
      .N(TRACKER_COUNT)
  ) u_release_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_plain),
      .gnt_o    (plain_grant),
      .advance_i((|release_plain) && !urgent_turn)
  );

  assign release_grant = urgent_turn ? urgent_grant : plain_grant;

  always_comb begin
    release_pick = '0;
    for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
      if (release_grant[trk]) release_pick = release_pick | trk_idx_t'(trk);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '0;
      release_urgent_q <= '0;
      urgent_passed_q <= '0;
      urgent_late_q <= '0;
      plain_turn_q <= 1'b0;
      release_valid_o <= 1'b0;
      release_o <= '0;
    end else begin
      release_pending_q <= (release_pending_q & ~release_grant) | freeing;
      release_urgent_q <= (release_urgent_q & ~release_grant) |
                          (freeing & holds_snoop & ~(release_pending_q & ~release_grant));
      urgent_passed_q <= release_urgent_q & ~release_grant;
      urgent_late_q <= release_urgent_q & ~release_grant & urgent_passed_q;
      plain_turn_q <= urgent_turn && (|release_plain);
      release_valid_o <= |release_pending_q;
      if (|release_pending_q) begin
        release_o <= release_pick;
      end
    end
  end

  // POISONED FILLS
  // The host link logs poisoned H2D data itself, so only HBM fills are logged
  // here, and not those the device memory interface poisoned and logged.
  // The event is registered, because whether the line is taken now depends
  // on its tracker.
  err_event_t hbm_poison;

  always_comb begin
    hbm_poison = '0;
    hbm_poison.valid = hbm_fill && hbm_rsp_i.poison && !hbm_rsp_logged_i;
    hbm_poison.cls = ERR_POISON_IN;
    hbm_poison.src = ESRC_HBM;
    hbm_poison.unit = 4'(BANK);
    hbm_poison.addr = view[hbm_rsp_i.id[TRK_IDX_W-1:0]].req.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hbm_poison_o <= '0;
    end else begin
      hbm_poison_o <= hbm_poison;
    end
  end

  // LOOKUP
  always_comb begin
    lookup_hit_o = 1'b0;
    lookup_idx_o = '0;
    lookup_reserved_o = '0;
    lookup_set_busy_o = 1'b0;
    lookup_set_trk_o = '0;
    for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
      if (busy[trk] && view[trk].req.addr == lookup_line_i) begin
        lookup_hit_o = 1'b1;
        lookup_idx_o = trk_idx_t'(trk);
      end
      if (has_way[trk] && view[trk].req.addr[BANK_BITS+:SET_BITS] ==
          lookup_line_i[BANK_BITS+:SET_BITS]) begin
        lookup_reserved_o[view[trk].way] = 1'b1;
        lookup_set_busy_o = 1'b1;
        lookup_set_trk_o = trk_idx_t'(trk);
      end
    end
  end

  // PASS REQUESTS
  assign pass_pick = rotate_pick(pass_req, pass_next_q);
  assign pass_valid_o = |pass_req;
  assign pass_trk_o = pass_pick;
  assign pass_kind_o = (view[pass_pick].kind == TRK_WRITE_LOCK) ? BOP_WRITE_PASS : BOP_INSTALL;
  assign pass_line_o = view[pass_pick].req.addr;
  assign pass_lb_o = view[pass_pick].lb;

  // LINE BUFFER REQUESTS
  assign lb_pick = rotate_pick(lb_req, lb_next_q);
  assign lb_take_o = ((|lb_req) || hbm_lb_take) && lb_free_valid_i;

  // OUTPUT CHANNELS
  // Each channel has one output register; a tracker counts as sent once its
  // request is loaded, because the register holds it until it is taken.
  assign d2h_pick = rotate_pick(d2h_req, d2h_next_q);
  assign bias_pick = rotate_pick(bias_req, bias_next_q);
  assign hbm_pick = rotate_pick(hbm_req, hbm_next_q);
  assign pull_pick = rotate_pick(pull_req, pull_next_q);
  assign pool_pick = rotate_pick(pool_req, pool_next_q);

  assign d2h_load = (|d2h_req) && (!d2h_req_valid_o || d2h_req_ready_i);
  assign bias_load = (|bias_req) && (!bias_req_valid_o || bias_req_ready_i);
  assign hbm_load = (|hbm_req) && (!hbm_rd_valid_o || hbm_rd_ready_i);
  assign pull_load = (|pull_req) && (!pull_valid_o || pull_ready_i);
  assign pool_load = (|pool_req) && (!pool_rd_valid_o || pool_rd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2h_req_valid_o <= 1'b0;
      d2h_req_o <= '0;
      bias_req_valid_o <= 1'b0;
      bias_req_o <= '0;
      hbm_rd_valid_o <= 1'b0;
      hbm_rd_o <= '0;
      pull_valid_o <= 1'b0;
      pull_o <= '0;
      pool_rd_valid_o <= 1'b0;
      pool_rd_o <= '0;
      d2h_next_q <= '0;
      bias_next_q <= '0;
      hbm_next_q <= '0;
      pull_next_q <= '0;
      pool_next_q <= '0;
      lb_next_q <= '0;
      pass_next_q <= '0;
    end else begin
      if (d2h_load) begin
        d2h_req_valid_o <= 1'b1;
        d2h_req_o.op <= d2h_op[d2h_pick];
        d2h_req_o.tag <= {TAG_SRC_TRACKER, BANK_ID, d2h_pick};
        d2h_req_o.addr <= view[d2h_pick].req.addr;
        d2h_next_q <= d2h_pick + trk_idx_t'(1);
      end else if (d2h_req_ready_i) begin
        d2h_req_valid_o <= 1'b0;
      end

      if (bias_load) begin
        bias_req_valid_o <= 1'b1;
        bias_req_o.tag <= {BANK_ID, bias_pick};
        bias_req_o.page <= view[bias_pick].req.addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
        bias_next_q <= bias_pick + trk_idx_t'(1);
      end else if (bias_req_ready_i) begin
        bias_req_valid_o <= 1'b0;
      end

      if (hbm_load) begin
        hbm_rd_valid_o <= 1'b1;
        hbm_rd_o.id <= hbm_local_id_t'(hbm_pick);
        hbm_rd_o.addr <= view[hbm_pick].req.addr -
            {csr_i.devmem_base, (PAGE_OFFSET_W - LINE_OFFSET_W)'(0)};
        hbm_next_q <= hbm_pick + trk_idx_t'(1);
      end else if (hbm_rd_ready_i) begin
        hbm_rd_valid_o <= 1'b0;
      end

      if (pull_load) begin
        pull_valid_o <= 1'b1;
        pull_o.port <= view[pull_pick].req.port;
        pull_o.wslot <= view[pull_pick].req.wslot;
        pull_o.bank <= BANK_ID;
        pull_o.lb <= view[pull_pick].lb;
        pull_next_q <= pull_pick + trk_idx_t'(1);
      end else if (pull_ready_i) begin
        pull_valid_o <= 1'b0;
      end

      if (pool_load) begin
        pool_rd_valid_o <= 1'b1;
        pool_rd_o.entry <= pool_entry[pool_pick];
        pool_rd_o.lb <= view[pool_pick].lb;
        pool_next_q <= pool_pick + trk_idx_t'(1);
      end else if (pool_rd_ready_i) begin
        pool_rd_valid_o <= 1'b0;
      end

      if (lb_take_o && !hbm_lb_take) begin
        lb_next_q <= lb_pick + trk_idx_t'(1);
      end
      if (pass_take_i) begin
        pass_next_q <= pass_pick + trk_idx_t'(1);
      end
    end
  end

  // HBM FILLS
  // A device read takes a buffer only when its line is accepted, ahead of the
  // trackers' takes, and needs two free as they do. A write miss holds its
  // buffer already. The bank's lines leave their return rows in arrival
  // order, so a read at the head may wait for a buffer with the fills of
  // write misses queued behind it. Those write misses take their buffers only
  // with three free, so they never hold more than six. Every other buffer is
  // freed by a pass that needs nothing from HBM, and then the read gets one.
  assign hbm_rsp_idx = hbm_rsp_i.id[TRK_IDX_W-1:0];
  assign hbm_rsp_ready_o = lb_free_valid_i || (hbm_rsp_valid_i && has_lb[hbm_rsp_idx]);
  assign hbm_fill = hbm_rsp_valid_i && hbm_rsp_ready_o;
  assign hbm_lb_take = hbm_rsp_valid_i && !has_lb[hbm_rsp_idx] && lb_free_valid_i;
  assign hbm_fill_lb_o = has_lb[hbm_rsp_idx] ? view[hbm_rsp_idx].lb : lb_free_i;

  // CHECKS
  for (genvar first = 0; first < TRACKER_COUNT; first++) begin : gen_one_writer
    for (genvar second = first + 1; second < TRACKER_COUNT; second++) begin : gen_pair
      `HDC_ASSERT_NEVER(
          one_writer_a,
          busy[first] && busy[second] && view[first].req.addr == view[second].req.addr)
    end
  end
  `HDC_ASSERT_NEVER(alloc_full_a, alloc_i && busy[free_idx_o])
  `HDC_ASSERT_NEVER(pass_take_idle_a, pass_take_i && !pass_valid_o)
  `HDC_ASSERT_NEVER(
      go_foreign_a,
      go_valid && (h2d_rsp_i.tag[REQ_TAG_W-1] != TAG_SRC_TRACKER || h2d_rsp_i.tag[TRK_ID_W-1:TRK_IDX_W] != BANK_ID))
  `HDC_ASSERT_NEVER(
      hbm_rsp_foreign_a,
      hbm_rsp_valid_i && (int'(hbm_rsp_i.id) >= TRACKER_COUNT || !busy[hbm_rsp_idx]))
  `HDC_ASSERT_STABLE(hbm_rsp_stable_a, hbm_rsp_valid_i, hbm_rsp_ready_o, hbm_rsp_i)
  `HDC_ASSERT_STABLE(d2h_stable_a, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o)
  `HDC_ASSERT_STABLE(bias_stable_a, bias_req_valid_o, bias_req_ready_i, bias_req_o)
  `HDC_ASSERT_STABLE(hbm_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd_o)
  `HDC_ASSERT_STABLE(pull_stable_a, pull_valid_o, pull_ready_i, pull_o)
  `HDC_ASSERT_STABLE(pool_stable_a, pool_rd_valid_o, pool_rd_ready_i, pool_rd_o)
  `HDC_ASSERT(busy_count_a, int'(busy_count_o) <= TRACKER_COUNT)
  `HDC_ASSERT_NEVER(room_over_a, room_o && (TRACKER_COUNT - int'(busy_count_o)) <= int'(CFG.self_snoop_trackers))
  `HDC_ASSERT_NEVER(unlock_idle_a, unlock_valid_i && !busy[unlock_i])
  `HDC_ASSERT_INIT(tracker_count_init_a,
                   TRACKER_COUNT <= TRACKERS && (TRACKER_COUNT & (TRACKER_COUNT - 1)) == 0)

`ifndef SYNTHESIS
  // Release wait
  // Cycles a pending pulse has not been picked. Each pick passes over every
  // other tracker of its kind at most once, and the kinds take turns, so a
  // pulse is out within twice the tracker count of cycles of its free.
  localparam int unsigned RELEASE_BOUND = 2 * TRACKER_COUNT;
  localparam int unsigned RELEASE_WAIT_W = $clog2(RELEASE_BOUND + 1);

  typedef logic [RELEASE_WAIT_W-1:0] release_wait_t;

  release_wait_t [TRACKER_COUNT-1:0] release_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_wait_q <= '0;
    end else begin
      for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
        if (!release_pending_q[trk] || release_grant[trk]) begin
          release_wait_q[trk] <= '0;
        end else if (release_wait_q[trk] != release_wait_t'(RELEASE_BOUND)) begin
          release_wait_q[trk] <= release_wait_q[trk] + release_wait_t'(1);
        end
      end
    end
  end

  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_release_wait
    `HDC_ASSERT_NEVER(release_bound_a, release_wait_q[trk] == release_wait_t'(RELEASE_BOUND))
  end

  `HDC_ASSERT(urgent_pending_a, (release_urgent_q & ~release_pending_q) == '0)
  `HDC_ASSERT(plain_turn_a, !plain_turn_q || (|release_plain))
  `HDC_ASSERT(urgent_late_a, (urgent_late_q & ~urgent_passed_q) == '0)
  `HDC_ASSERT(release_grant_a, $onehot0(release_grant)
              && ((release_grant & ~release_pending_q) == '0))

  // Urgent lag
  // The free of a tracker that held snoops has its pulse out the second
  // cycle after its install or write, and later only behind other urgent
  // pulses. The snoop engine's wake bound starts its count at RELEASE_LAG,
  // so each such pulse must leave within that many cycles of the free's
  // cause. A free whose tracker still has a plain pulse waiting is counted
  // too, from the free.
  localparam int unsigned RELEASE_LAG = 4;

  release_wait_t [TRACKER_COUNT-1:0] urgent_lag_q;
  release_wait_t                     urgent_lag_most_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_lag_q <= '0;
      urgent_lag_most_q <= '0;
    end else begin
      for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
        if (freeing[trk] && holds_snoop[trk] && (urgent_lag_q[trk] == '0 || release_grant[trk])) begin
          urgent_lag_q[trk] <= release_wait_t'(1);
        end else if (release_grant[trk]) begin
          urgent_lag_q[trk] <= '0;
        end else if (urgent_lag_q[trk] != '0 && urgent_lag_q[trk] != release_wait_t'(RELEASE_BOUND)) begin
          urgent_lag_q[trk] <= urgent_lag_q[trk] + release_wait_t'(1);
        end
        if (release_grant[trk] && urgent_lag_q[trk] > urgent_lag_most_q) begin
          urgent_lag_most_q <= urgent_lag_q[trk];
        end
      end
    end
  end

  // A pulse picked at count n leaves n + 1 cycles after the free's cause
  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_urgent_lag
    `HDC_ASSERT_NEVER(urgent_lag_a, 32'(urgent_lag_q[trk]) >= RELEASE_LAG)
  end

  final begin
    if (urgent_lag_most_q != '0) begin
      $display("%m: longest install to urgent release pulse %0d cycles, bound %0d",
               32'(urgent_lag_most_q) + 1, RELEASE_LAG);
    end
  end

  // Write misses that fill from HBM leave a buffer for the read fills
  trk_mask_t write_fill_lb;

  for (genvar trk = 0; trk < TRACKER_COUNT; trk++) begin : gen_write_fill
    assign write_fill_lb[trk] = busy[trk] && has_lb[trk] && view[trk].is_write &&
        view[trk].req.partial && (view[trk].kind inside {TRK_FILL_HBM, TRK_OWN_DEVICE});
  end

  `HDC_ASSERT(write_fill_reserve_a, $countones(write_fill_lb) <= LINE_BUFFERS - 2)
`endif

endmodule
