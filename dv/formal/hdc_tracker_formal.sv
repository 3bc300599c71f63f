// Tracker slice at four trackers and two sets, with stage 5, the host and HBM as constrained inputs.

module hdc_tracker_formal
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_FORMAL,
    localparam int unsigned BANK = 0,
    localparam int unsigned COUNT = CFG.trackers_per_bank,
    localparam int unsigned SEL_W = $clog2(COUNT),
    localparam int unsigned LINE_W = 3,  // eight lines, in two sets
    localparam int unsigned AGE_W = 4,
    localparam int unsigned RELEASE_BOUND = 2 * COUNT  // free to its release pulse
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,

    input line_addr_t lookup_line_i,

    input logic       alloc_i,
    input trk_alloc_t alloc_rec_i,
    input logic       alloc_devmem_i,
    input logic       merge_i,
    input trk_idx_t   merge_idx_i,
    input merge_t     merge_target_i,
    input trk_idx_t   view_idx_i,

    input logic     pass_take_i,
    input logic     pass_back_i,
    input trk_idx_t pass_back_idx_i,
    input logic     pass_done_i,
    input trk_idx_t pass_done_idx_i,
    input logic     old_done_i,
    input trk_idx_t old_done_idx_i,
    input logic     cancel_i,
    input trk_idx_t cancel_idx_i,
    input logic     unlock_valid_i,
    input trk_idx_t unlock_i,

    input logic    lb_free_valid_i,
    input lb_idx_t lb_free_i,
    input logic    lb_spare_i,

    input logic        d2h_req_ready_i,
    input logic        h2d_rsp_valid_i,
    input h2d_rsp_t    h2d_rsp_i,
    input logic        rx_note_valid_i,
    input rx_note_t    rx_note_i,
    input logic        pool_rd_ready_i,
    input logic        pool_data_valid_i,
    input pool_data_t  pool_data_i,
    input logic        hbm_rd_ready_i,
    input logic        hbm_rsp_valid_i,
    input hbm_rd_rsp_t hbm_rsp_i,
    input logic        bias_req_ready_i,
    input logic        bias_rsp_valid_i,
    input bias_rsp_t   bias_rsp_i,
    input logic        pull_ready_i,
    input logic        wdata_valid_i,
    input wr_data_t    wdata_i
);

  typedef logic [SEL_W-1:0] sel_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT-1:0] mask_t;

  logic                        lookup_hit;
  trk_idx_t                    lookup_idx;
  logic        [MAX_WAYS-1:0]  lookup_reserved;
  logic                        lookup_set_busy;
  trk_idx_t                    lookup_set_trk;
  logic                        room;
  trk_idx_t                    free_idx;
  trk_view_t                   view;
  mask_t                       busy;
  mask_t                       mergeable;
  mask_t                       curr_mergeable;
  logic                        pass_valid;
  trk_idx_t                    pass_trk;
  bank_op_e                    pass_kind;
  line_addr_t                  pass_line;
  lb_idx_t                     pass_lb;
  logic                        any_free;
  logic                        flip_done;
  logic                        release_valid;
  trk_idx_t                    release_idx;
  logic                        lb_take;
  logic                        d2h_req_valid;
  d2h_req_t                    d2h_req;
  logic                        pool_rd_valid;
  pool_rd_t                    pool_rd;
  logic                        hbm_rd_valid;
  hbm_rd_req_t                 hbm_rd;
  logic                        hbm_rsp_ready;
  lb_idx_t                     hbm_fill_lb;
  logic                        bias_req_valid;
  bias_req_t                   bias_req;
  logic                        pull_valid;
  wr_pull_t                    pull;
  logic        [          5:0] busy_count;
  err_event_t                  hbm_poison;

  hdc_tracker_slice #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_i            (csr_i),
      .lookup_line_i    (lookup_line_i),
      .lookup_hit_o     (lookup_hit),
      .lookup_idx_o     (lookup_idx),
      .lookup_reserved_o(lookup_reserved),
      .lookup_set_busy_o(lookup_set_busy),
      .lookup_set_trk_o (lookup_set_trk),
      .room_o           (room),
      .free_idx_o       (free_idx),
      .alloc_i          (alloc_i),
      .alloc_rec_i      (alloc_rec_i),
      .alloc_devmem_i   (alloc_devmem_i),
      .merge_i          (merge_i),
      .merge_idx_i      (merge_idx_i),
      .merge_target_i   (merge_target_i),
      .view_idx_i       (view_idx_i),
      .view_o           (view),
      .busy_o           (busy),
      .mergeable_o      (mergeable),
      .curr_mergeable_o (curr_mergeable),
      .pass_valid_o     (pass_valid),
      .pass_trk_o       (pass_trk),
      .pass_kind_o      (pass_kind),
      .pass_line_o      (pass_line),
      .pass_lb_o        (pass_lb),
      .pass_take_i      (pass_take_i),
      .pass_back_i      (pass_back_i),
      .pass_back_idx_i  (pass_back_idx_i),
      .pass_done_i      (pass_done_i),
      .pass_done_idx_i  (pass_done_idx_i),
      .old_done_i       (old_done_i),
      .old_done_idx_i   (old_done_idx_i),
      .cancel_i         (cancel_i),
      .cancel_idx_i     (cancel_idx_i),
      .unlock_valid_i   (unlock_valid_i),
      .unlock_i         (unlock_i),
      .any_free_o       (any_free),
      .flip_done_o      (flip_done),
      .release_valid_o  (release_valid),
      .release_o        (release_idx),
      .lb_free_valid_i  (lb_free_valid_i),
      .lb_free_i        (lb_free_i),
      .lb_spare_i       (lb_spare_i),
      .lb_take_o        (lb_take),
      .d2h_req_valid_o  (d2h_req_valid),
      .d2h_req_ready_i  (d2h_req_ready_i),
      .d2h_req_o        (d2h_req),
      .h2d_rsp_valid_i  (h2d_rsp_valid_i),
      .h2d_rsp_i        (h2d_rsp_i),
      .rx_note_valid_i  (rx_note_valid_i),
      .rx_note_i        (rx_note_i),
      .pool_rd_valid_o  (pool_rd_valid),
      .pool_rd_ready_i  (pool_rd_ready_i),
      .pool_rd_o        (pool_rd),
      .pool_data_valid_i(pool_data_valid_i),
      .pool_data_i      (pool_data_i),
      .hbm_rd_valid_o   (hbm_rd_valid),
      .hbm_rd_ready_i   (hbm_rd_ready_i),
      .hbm_rd_o         (hbm_rd),
      .hbm_rsp_valid_i  (hbm_rsp_valid_i),
      .hbm_rsp_ready_o  (hbm_rsp_ready),
      .hbm_rsp_i        (hbm_rsp_i),
      .hbm_fill_lb_o    (hbm_fill_lb),
      .bias_req_valid_o (bias_req_valid),
      .bias_req_ready_i (bias_req_ready_i),
      .bias_req_o       (bias_req),
      .bias_rsp_valid_i (bias_rsp_valid_i),
      .bias_rsp_i       (bias_rsp_i),
      .pull_valid_o     (pull_valid),
      .pull_ready_i     (pull_ready_i),
      .pull_o           (pull),
      .wdata_valid_i    (wdata_valid_i),
      .wdata_i          (wdata_i),
      .busy_count_o     (busy_count),
      .hbm_poison_o     (hbm_poison)
  );

  // RESET FIRST
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  logic live;
  assign live = started_q && rst_ni;

  // EVENTS AT THE PORTS
  logic go;
  sel_t go_idx;
  logic d2h_fire;
  sel_t d2h_idx;
  logic pool_fire;
  logic hbm_fire;
  logic bias_fire;
  logic pull_fire;
  logic hbm_fill;
  sel_t alloc_idx;

  assign go = h2d_rsp_valid_i && (h2d_rsp_i.op inside {H2D_GO_I, H2D_GO_S, H2D_GO_E, H2D_GO_M});
  assign go_idx = sel_t'(h2d_rsp_i.tag);
  assign d2h_fire = d2h_req_valid && d2h_req_ready_i;
  assign d2h_idx = sel_t'(d2h_req.tag);
  assign pool_fire = pool_rd_valid && pool_rd_ready_i;
  assign hbm_fire = hbm_rd_valid && hbm_rd_ready_i;
  assign bias_fire = bias_req_valid && bias_req_ready_i;
  assign pull_fire = pull_valid && pull_ready_i;
  assign hbm_fill = hbm_rsp_valid_i && hbm_rsp_ready;
  assign alloc_idx = sel_t'(free_idx);

  // TRACKER RECORDS FROM THE PORTS
  trk_kind_e   [COUNT-1:0] kind_q;  // resolved by the bias answer
  logic        [COUNT-1:0] write_q;
  logic        [COUNT-1:0] full_q;
  logic        [COUNT-1:0] devmem_q;
  logic        [COUNT-1:0] has_way_q;
  line_addr_t  [COUNT-1:0] line_q;
  wlb_slot_t   [COUNT-1:0] wslot_q;
  port_id_t    [COUNT-1:0] port_q;
  logic        [COUNT-1:0] bias_wait_q;
  logic        [COUNT-1:0] bias_out_q;
  logic        [COUNT-1:0] req_sent_q;
  d2h_req_op_e [COUNT-1:0] req_op_q;
  logic        [COUNT-1:0] go_q;
  h2d_rsp_op_e [COUNT-1:0] go_op_q;
  logic        [COUNT-1:0] note_q;
  pool_idx_t   [COUNT-1:0] entry_q;
  logic        [COUNT-1:0] pool_asked_q;
  logic        [COUNT-1:0] data_q;  // line data in its buffer
  logic        [COUNT-1:0] hbm_out_q;
  logic        [COUNT-1:0] wdata_q;
  logic        [COUNT-1:0] old_wait_q;
  logic        [COUNT-1:0] pass_out_q;
  logic        [COUNT-1:0] release_owed_q;
  logic        [COUNT-1:0] freed_q;  // freed since its last release pulse
  age_t        [COUNT-1:0] release_age_q;
  mask_t                   busy_last_q;
  logic [LINE_BUFFERS-1:0] pool_lb_q;  // line buffers with a pool read outstanding
  sel_t [LINE_BUFFERS-1:0] pool_trk_q;
  logic [LINE_BUFFERS-1:0] pull_lb_q;  // line buffers with a pull outstanding
  sel_t [LINE_BUFFERS-1:0] pull_trk_q;

  function automatic logic host_kind(trk_kind_e kind);
    return kind inside {TRK_RD_SHARED, TRK_RD_CURR, TRK_RD_OWN};
  endfunction

  function automatic logic needs_go(trk_kind_e kind);
    return host_kind(kind) || kind inside {TRK_OWN_DEVICE, TRK_FLIP};
  endfunction

  function automatic logic go_allowed(d2h_req_op_e op, h2d_rsp_op_e rsp);
    unique case (op)
      D2H_RD_SHARED: return rsp inside {H2D_GO_S, H2D_GO_E};
      D2H_RD_OWN:    return rsp inside {H2D_GO_E, H2D_GO_M};
      D2H_RD_CURR:   return rsp == H2D_GO_I;
      default:       return rsp == H2D_GO_E;
    endcase
  endfunction

  // STAGE 5 DUTIES
  // Stage 5 allocates a free tracker for a line no tracker holds, merges only
  // into a mergeable tracker and hands out a line buffer that no tracker holds.
  // Passes it takes come back as done or replayed.
  logic lb_held;
  logic alloc_lb_held;
  logic line_held;
  logic wslot_held;

  always_comb begin
    lb_held = 1'b0;
    alloc_lb_held = 1'b0;
    line_held = 1'b0;
    wslot_held = 1'b0;
    for (int trk = 0; trk < COUNT; trk++) begin
      if (u_dut.has_lb[trk] && u_dut.view[trk].lb == lb_free_i) lb_held = 1'b1;
      if (u_dut.has_lb[trk] && u_dut.view[trk].lb == alloc_rec_i.lb) alloc_lb_held = 1'b1;
      if (busy[trk] && line_q[trk] == alloc_rec_i.req.addr) line_held = 1'b1;
      if (busy[trk] && write_q[trk] && port_q[trk] == alloc_rec_i.req.port &&
          wslot_q[trk] == alloc_rec_i.req.wslot) begin
        wslot_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (live) begin
      assume (alloc_rec_i.req.addr[LINE_ADDR_W-1:LINE_W] == '0);
      assume (lookup_line_i[LINE_ADDR_W-1:LINE_W] == '0);
      assume (32'(view_idx_i) < COUNT);
      if (lb_free_valid_i) assume (!lb_held);
      if (alloc_i) begin
        assume (any_free && !line_held && !merge_i);
        assume (alloc_rec_i.req.op != LOP_WRITE || !wslot_held);
        assume (alloc_rec_i.kind inside {TRK_FREE, TRK_RD_SHARED, TRK_RD_CURR, TRK_RD_OWN,
                                         TRK_WRITE_LOCK, TRK_SELF_SNOOP, TRK_FLIP});
        if (alloc_rec_i.kind != TRK_WRITE_LOCK) begin
          assume (alloc_devmem_i == (alloc_rec_i.kind inside {TRK_FREE, TRK_FLIP, TRK_SELF_SNOOP}));
        end
        assume ((alloc_rec_i.req.op == LOP_WRITE) ==
                (alloc_rec_i.kind inside {TRK_RD_OWN, TRK_WRITE_LOCK, TRK_SELF_SNOOP} ||
                 (alloc_rec_i.kind == TRK_FREE && alloc_rec_i.req.op == LOP_WRITE)));
        assume (alloc_rec_i.has_lb == (alloc_rec_i.kind == TRK_WRITE_LOCK));
        // Stage 5 takes its buffer from the low end of the free list, the slice from the high end
        assume (!alloc_rec_i.has_lb || (!alloc_lb_held && !(lb_free_valid_i && alloc_rec_i.lb == lb_free_i)));
        assume (!alloc_rec_i.partial_hit ||
                (alloc_rec_i.kind == TRK_WRITE_LOCK && alloc_rec_i.req.partial));
        assume (!alloc_rec_i.has_way || !(alloc_rec_i.kind inside {TRK_RD_CURR, TRK_SELF_SNOOP, TRK_FLIP}));
        assume (alloc_rec_i.has_way || alloc_rec_i.kind != TRK_WRITE_LOCK);
      end
      if (merge_i) assume (32'(merge_idx_i) < COUNT && (mergeable[sel_t'(merge_idx_i)] || curr_mergeable[sel_t'(merge_idx_i)]));
      if (pass_take_i) assume (pass_valid);
      if (pass_back_i) assume (32'(pass_back_idx_i) < COUNT && pass_out_q[sel_t'(pass_back_idx_i)]);
      if (pass_done_i) assume (32'(pass_done_idx_i) < COUNT && pass_out_q[sel_t'(pass_done_idx_i)]);
      assume (!(pass_back_i && pass_done_i));
      if (old_done_i) assume (32'(old_done_idx_i) < COUNT && old_wait_q[sel_t'(old_done_idx_i)]);
      if (cancel_i) assume (32'(cancel_idx_i) < COUNT && old_wait_q[sel_t'(cancel_idx_i)]);
      assume (!(old_done_i && cancel_i));
      if (unlock_valid_i) begin
        assume (32'(unlock_i) < COUNT && busy[sel_t'(unlock_i)] &&
                kind_q[sel_t'(unlock_i)] == TRK_SELF_SNOOP);
      end
    end
  end

  // HOST AND HBM DUTIES (HP-E-19)
  // GO and data come only for a request that was sent, GO once and as the
  // request table allows. A pool entry belongs to one tracker until it is read.
  logic entry_held;

  always_comb begin
    entry_held = 1'b0;
    for (int trk = 0; trk < COUNT; trk++) begin
      if (busy[trk] && note_q[trk] && !pool_asked_q[trk] && entry_q[trk] == rx_note_i.entry) begin
        entry_held = 1'b1;
      end
    end
  end

  logic hbm_wait_q;
  hbm_rd_rsp_t hbm_last_q;

  always_comb begin
    if (live) begin
      if (go) begin
        assume (h2d_rsp_i.tag[REQ_TAG_W-1] == TAG_SRC_TRACKER);
        assume (h2d_rsp_i.tag[TRK_ID_W-1:TRK_IDX_W] == BANK_W'(BANK));
        assume (32'(h2d_rsp_i.tag[TRK_IDX_W-1:0]) < COUNT);
        assume (busy[go_idx] && req_sent_q[go_idx] && !go_q[go_idx]);
        assume (go_allowed(req_op_q[go_idx], h2d_rsp_i.op));
      end
      if (rx_note_valid_i) begin
        assume (32'(rx_note_i.trk) < COUNT);
        assume (busy[sel_t'(rx_note_i.trk)] && req_sent_q[sel_t'(rx_note_i.trk)]);
        assume (!note_q[sel_t'(rx_note_i.trk)]);
        assume (req_op_q[sel_t'(rx_note_i.trk)] != D2H_RD_OWN_NO_DATA);
        assume (!entry_held);
      end
      if (pool_data_valid_i) assume (pool_lb_q[pool_data_i.lb]);
      if (hbm_rsp_valid_i) begin
        assume (32'(hbm_rsp_i.id) < COUNT && hbm_out_q[sel_t'(hbm_rsp_i.id)]);
      end
      if (hbm_wait_q) assume (hbm_rsp_valid_i && hbm_rsp_i == hbm_last_q);
      if (bias_rsp_valid_i) begin
        assume (bias_rsp_i.tag[TRK_ID_W-1:TRK_IDX_W] == BANK_W'(BANK));
        assume (32'(bias_rsp_i.tag[TRK_IDX_W-1:0]) < COUNT);
        assume (bias_out_q[sel_t'(bias_rsp_i.tag)]);
      end
      if (wdata_valid_i) assume (pull_lb_q[wdata_i.lb]);
    end
  end

  // HELPER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q         <= '{default: TRK_FREE};
      write_q        <= '0;
      full_q         <= '0;
      devmem_q       <= '0;
      has_way_q      <= '0;
      line_q         <= '0;
      wslot_q        <= '0;
      port_q         <= '0;
      bias_wait_q    <= '0;
      bias_out_q     <= '0;
      req_sent_q     <= '0;
      req_op_q       <= '{default: D2H_RD_SHARED};
      go_q           <= '0;
      go_op_q        <= '{default: H2D_GO_I};
      note_q         <= '0;
      entry_q        <= '0;
      pool_asked_q   <= '0;
      data_q         <= '0;
      hbm_out_q      <= '0;
      wdata_q        <= '0;
      old_wait_q     <= '0;
      pass_out_q     <= '0;
      release_owed_q <= '0;
      freed_q        <= '0;
      release_age_q  <= '0;
      busy_last_q    <= '0;
      pool_lb_q      <= '0;
      pool_trk_q     <= '0;
      pull_lb_q      <= '0;
      pull_trk_q     <= '0;
      hbm_wait_q     <= 1'b0;
      hbm_last_q     <= '0;
    end else begin
      busy_last_q <= busy;
      hbm_wait_q  <= hbm_rsp_valid_i && !hbm_rsp_ready;
      hbm_last_q  <= hbm_rsp_i;

      if (alloc_i) begin
        kind_q[alloc_idx]       <= alloc_rec_i.kind;
        write_q[alloc_idx]      <= alloc_rec_i.req.op == LOP_WRITE;
        full_q[alloc_idx]       <= !alloc_rec_i.req.partial;
        devmem_q[alloc_idx]     <= alloc_devmem_i;
        has_way_q[alloc_idx]    <= alloc_rec_i.has_way;
        line_q[alloc_idx]       <= alloc_rec_i.req.addr;
        wslot_q[alloc_idx]      <= alloc_rec_i.req.wslot;
        port_q[alloc_idx]       <= alloc_rec_i.req.port;
        bias_wait_q[alloc_idx]  <= alloc_rec_i.kind == TRK_FREE;
        bias_out_q[alloc_idx]   <= 1'b0;
        req_sent_q[alloc_idx]   <= 1'b0;
        go_q[alloc_idx]         <= 1'b0;
        go_op_q[alloc_idx]      <= H2D_GO_I;
        note_q[alloc_idx]       <= 1'b0;
        pool_asked_q[alloc_idx] <= 1'b0;
        data_q[alloc_idx]       <= 1'b0;
        hbm_out_q[alloc_idx]    <= 1'b0;
        wdata_q[alloc_idx]      <= 1'b0;
        old_wait_q[alloc_idx]   <= alloc_rec_i.partial_hit;
        pass_out_q[alloc_idx]   <= 1'b0;
      end
      if (bias_fire) bias_out_q[sel_t'(bias_req.tag)] <= 1'b1;
      if (bias_rsp_valid_i) begin
        bias_out_q[sel_t'(bias_rsp_i.tag)]  <= 1'b0;
        bias_wait_q[sel_t'(bias_rsp_i.tag)] <= 1'b0;
        kind_q[sel_t'(bias_rsp_i.tag)] <= (bias_rsp_i.bias == BIAS_DEVICE) ? TRK_FILL_HBM : TRK_OWN_DEVICE;
      end
      if (d2h_fire) begin
        req_sent_q[d2h_idx] <= 1'b1;
        req_op_q[d2h_idx]   <= d2h_req.op;
      end
      if (go) begin
        go_q[go_idx]    <= 1'b1;
        go_op_q[go_idx] <= h2d_rsp_i.op;
      end
      if (rx_note_valid_i) begin
        note_q[sel_t'(rx_note_i.trk)]  <= 1'b1;
        entry_q[sel_t'(rx_note_i.trk)] <= rx_note_i.entry;
      end
      for (int trk = 0; trk < COUNT; trk++) begin
        if (pool_fire && busy[trk] && note_q[trk] && !pool_asked_q[trk] && entry_q[trk] == pool_rd.entry &&
            u_dut.view[trk].lb == pool_rd.lb) begin
          pool_asked_q[trk]      <= 1'b1;
          pool_lb_q[pool_rd.lb]  <= 1'b1;
          pool_trk_q[pool_rd.lb] <= sel_t'(trk);
        end
        if (pull_fire && busy[trk] && write_q[trk] && port_q[trk] == pull.port &&
            wslot_q[trk] == pull.wslot) begin
          pull_lb_q[pull.lb]  <= 1'b1;
          pull_trk_q[pull.lb] <= sel_t'(trk);
        end
      end
      if (pool_data_valid_i) begin
        pool_lb_q[pool_data_i.lb]         <= 1'b0;
        data_q[pool_trk_q[pool_data_i.lb]] <= 1'b1;
      end
      if (hbm_fire) hbm_out_q[sel_t'(hbm_rd.id)] <= 1'b1;
      if (hbm_fill) begin
        hbm_out_q[sel_t'(hbm_rsp_i.id)] <= 1'b0;
        data_q[sel_t'(hbm_rsp_i.id)]    <= 1'b1;
      end
      if (wdata_valid_i) begin
        pull_lb_q[wdata_i.lb]         <= 1'b0;
        wdata_q[pull_trk_q[wdata_i.lb]] <= 1'b1;
      end
      if (old_done_i) old_wait_q[sel_t'(old_done_idx_i)] <= 1'b0;
      if (cancel_i) old_wait_q[sel_t'(cancel_idx_i)] <= 1'b0;
      if (pass_take_i) pass_out_q[sel_t'(pass_trk)] <= 1'b1;
      if (pass_back_i) pass_out_q[sel_t'(pass_back_idx_i)] <= 1'b0;
      if (pass_done_i) pass_out_q[sel_t'(pass_done_idx_i)] <= 1'b0;

      for (int trk = 0; trk < COUNT; trk++) begin
        if (busy_last_q[trk] && !busy[trk]) begin
          freed_q[trk] <= 1'b1;
          release_owed_q[trk] <= 1'b1;
        end
        if (release_owed_q[trk]) release_age_q[trk] <= release_age_q[trk] + age_t'(1);
        if (release_valid && sel_t'(release_idx) == sel_t'(trk)) begin
          freed_q[trk] <= busy_last_q[trk] && !busy[trk];
          release_owed_q[trk] <= busy_last_q[trk] && !busy[trk];
          release_age_q[trk] <= '0;
        end
      end
    end
  end

  // EVENTS OF THE LAST CYCLE
  logic  pass_done_last_q;
  sel_t  pass_done_idx_last_q;
  logic  cancel_last_q;
  sel_t  cancel_idx_last_q;
  logic  unlock_last_q;
  sel_t  unlock_idx_last_q;
  mask_t flip_go_last_q;
  logic  checks_q = 1'b0;

  always_ff @(posedge clk_i) checks_q <= live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_done_last_q     <= 1'b0;
      pass_done_idx_last_q <= '0;
      cancel_last_q        <= 1'b0;
      cancel_idx_last_q    <= '0;
      unlock_last_q        <= 1'b0;
      unlock_idx_last_q    <= '0;
      flip_go_last_q       <= '0;
    end else begin
      pass_done_last_q     <= pass_done_i;
      pass_done_idx_last_q <= sel_t'(pass_done_idx_i);
      cancel_last_q        <= cancel_i;
      cancel_idx_last_q    <= sel_t'(cancel_idx_i);
      unlock_last_q        <= unlock_valid_i;
      unlock_idx_last_q    <= sel_t'(unlock_i);
      for (int trk = 0; trk < COUNT; trk++) begin
        flip_go_last_q[trk] <= go && go_idx == sel_t'(trk) && kind_q[trk] == TRK_FLIP;
      end
    end
  end

  // EXPECTED VIEW OF ONE TRACKER
  sel_t  view_sel;
  logic  view_install;
  logic  view_holds;
  mesi_e view_state;

  assign view_sel = sel_t'(view_idx_i);
  assign view_install = has_way_q[view_sel] &&
                        !(host_kind(kind_q[view_sel]) && !write_q[view_sel] && go_op_q[view_sel] == H2D_GO_I);
  assign view_holds = busy[view_sel] && (kind_q[view_sel] == TRK_WRITE_LOCK ||
                      (needs_go(kind_q[view_sel]) && go_q[view_sel] && view_install));

  always_comb begin
    view_state = MESI_E;
    if (write_q[view_sel]) view_state = MESI_M;
    else if (host_kind(kind_q[view_sel]) && go_op_q[view_sel] == H2D_GO_S) view_state = MESI_S;
    else if (host_kind(kind_q[view_sel]) && go_op_q[view_sel] == H2D_GO_M) view_state = MESI_M;
  end

  // TRANSITIONS
  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_transitions
    always_comb begin
`ifndef HDC_RELEASE_ONLY
      if (live && checks_q) begin
        // HP-T-02, HP-T-11: a tracker is freed by its install pass, a dropped
        // lock, the end of a self-snoop lock or the GO of a flip, and by nothing else
        if (busy_last_q[trk] && !busy[trk]) begin
          hp_t_02_free_cause: assert ((pass_done_last_q && pass_done_idx_last_q == sel_t'(trk)) ||
                  (cancel_last_q && cancel_idx_last_q == sel_t'(trk)) ||
                  (unlock_last_q && unlock_idx_last_q == sel_t'(trk)) ||
                  flip_go_last_q[trk]);
        end
        if ((pass_done_last_q && pass_done_idx_last_q == sel_t'(trk)) ||
            (cancel_last_q && cancel_idx_last_q == sel_t'(trk)) ||
            flip_go_last_q[trk]) begin
          hp_t_02_freed: assert (!busy[trk]);
        end
      end
`endif
      if (live) begin
        inv_release: assert ((freed_q[trk] || (busy_last_q[trk] && !busy[trk])) ==
                             (u_dut.release_pending_q[trk] ||
                              (release_valid && sel_t'(release_idx) == sel_t'(trk))));
        inv_release_urgent: assert (!u_dut.release_urgent_q[trk] || u_dut.release_pending_q[trk]);
        inv_release_owed: assert (release_owed_q[trk] == freed_q[trk]);
        if (!release_owed_q[trk]) inv_release_age: assert (release_age_q[trk] == '0);

        // HP-T-10: every free is reported on the release output, within
        // twice the tracker count of cycles, and only a free. The bound needs a deeper
        // induction than the rest, so it is proved in a run of its own.
`ifdef HDC_RELEASE_BOUND
        hp_t_10_release_bound: assert (release_age_q[trk] < age_t'(RELEASE_BOUND));
`else
        if (release_valid && sel_t'(release_idx) == sel_t'(trk)) hp_t_10_release_of_free: assert (freed_q[trk]);
        // HP-T-11: a flip's tracker is done on its GO
        if (go && go_idx == sel_t'(trk) && kind_q[trk] == TRK_FLIP) hp_t_11_flip_go: assert (flip_done);
`endif
      end
    end
  end

  always_comb begin
    if (live) inv_plain_turn: assert (!u_dut.plain_turn_q || (|u_dut.release_plain));
  end

`ifndef HDC_RELEASE_ONLY
  // ENABLES AND LEGAL ENTRY
  always_comb begin
    if (live) begin
      hp_t_10_release_index: assert (32'(release_idx) < COUNT);

      // HP-T-01, HP-E-05: one request per allocation, of the kind's opcode, and
      // none for a device-bias line
      if (d2h_fire) begin
        hp_t_01_request_tag: assert (d2h_req.tag == {TAG_SRC_TRACKER, BANK_W'(BANK), trk_idx_t'(d2h_idx)});
        hp_t_01_request_index: assert (32'(d2h_req.tag[TRK_IDX_W-1:0]) < COUNT);
        hp_t_01_request_once: assert (busy[d2h_idx] && !req_sent_q[d2h_idx] && needs_go(kind_q[d2h_idx]));
        hp_t_01_request_line: assert (d2h_req.addr == line_q[d2h_idx]);
        unique case (kind_q[d2h_idx])
          TRK_RD_SHARED: hp_e_05_rd_shared: assert (d2h_req.op == D2H_RD_SHARED && !devmem_q[d2h_idx]);
          TRK_RD_CURR:   hp_e_05_rd_curr: assert (d2h_req.op == D2H_RD_CURR && !devmem_q[d2h_idx]);
          TRK_RD_OWN:    hp_e_05_rd_own: assert (d2h_req.op == D2H_RD_OWN && !devmem_q[d2h_idx]);
          default:       hp_e_05_rd_own_no_data: assert (d2h_req.op == D2H_RD_OWN_NO_DATA && devmem_q[d2h_idx]);
        endcase
      end
      if (bias_fire) begin
        hp_t_01_bias_index: assert (32'(bias_req.tag[TRK_IDX_W-1:0]) < COUNT);
        hp_t_01_bias_once: assert (busy[sel_t'(bias_req.tag)] && bias_wait_q[sel_t'(bias_req.tag)] &&
                !bias_out_q[sel_t'(bias_req.tag)]);
      end
      if (hbm_fire) begin
        hp_l_09_hbm_once: assert (32'(hbm_rd.id) < COUNT && !hbm_out_q[sel_t'(hbm_rd.id)]);
        hp_l_09_hbm_after_go: assert (kind_q[sel_t'(hbm_rd.id)] == TRK_FILL_HBM ||
                (kind_q[sel_t'(hbm_rd.id)] == TRK_OWN_DEVICE && go_q[sel_t'(hbm_rd.id)]));
      end

      // HP-E-04: one tracker per line
      for (int first = 0; first < COUNT; first++) begin
        for (int second = first + 1; second < COUNT; second++) begin
          assert (!(busy[first] && busy[second] && line_q[first] == line_q[second]));
        end
      end

      // HP-T-03: a lookup matches exactly the busy tracker of its line
      if (lookup_hit) begin
        hp_t_03_lookup_index: assert (32'(lookup_idx) < COUNT);
        hp_t_03_lookup_exact: assert (busy[sel_t'(lookup_idx)] && line_q[sel_t'(lookup_idx)] == lookup_line_i);
      end
      for (int trk = 0; trk < COUNT; trk++) begin
        if (busy[trk] && line_q[trk] == lookup_line_i) assert (lookup_hit);
      end

      // HP-L-06, HP-T-01: the install pass comes only with GO and data
      if (pass_valid) begin
        hp_l_06_pass_index: assert (32'(pass_trk) < COUNT);
        hp_l_06_pass_busy: assert (busy[sel_t'(pass_trk)] && !pass_out_q[sel_t'(pass_trk)]);
        hp_l_06_pass_line: assert (pass_line == line_q[sel_t'(pass_trk)]);
        hp_l_06_pass_kind: assert ((pass_kind == BOP_WRITE_PASS) == (kind_q[sel_t'(pass_trk)] == TRK_WRITE_LOCK));
        hp_l_06_no_pass: assert (!(kind_q[sel_t'(pass_trk)] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP}));
        if (needs_go(kind_q[sel_t'(pass_trk)])) hp_l_06_install_after_go: assert (go_q[sel_t'(pass_trk)]);
        if (host_kind(kind_q[sel_t'(pass_trk)])) hp_l_06_install_after_data: assert (data_q[sel_t'(pass_trk)]);
        if (kind_q[sel_t'(pass_trk)] inside {TRK_FILL_HBM, TRK_OWN_DEVICE} &&
            !(write_q[sel_t'(pass_trk)] && full_q[sel_t'(pass_trk)])) begin
          hp_l_06_install_after_hbm_data: assert (data_q[sel_t'(pass_trk)]);
        end
        if (write_q[sel_t'(pass_trk)]) hp_l_06_install_after_write_data: assert (wdata_q[sel_t'(pass_trk)]);
        if (kind_q[sel_t'(pass_trk)] == TRK_WRITE_LOCK) hp_l_06_lock_after_old_line: assert (!old_wait_q[sel_t'(pass_trk)]);
      end

      // HP-E-11, HP-E-12, HP-L-08: a snoop waits on a tracker only while it holds
      // GO-S, GO-E or GO-M for an install, or a write lock
      hp_e_12_holds_snoop: assert (view.holds_snoop == view_holds);
      // HP-L-01, HP-L-02, HP-L-03: the install state follows the GO
      if (busy[view_sel] && view_install) hp_l_01_install_state: assert (view.state == view_state);
      hp_t_03_view_busy: assert (view.busy == busy[view_sel]);
      if (busy[view_sel]) hp_t_03_view_line: assert (view.req.addr == line_q[view_sel]);
      // BI-L-02: a device line keeps the bias of its lookup, host memory reads host
      if (busy[view_sel]) begin
        bi_l_02_stored_bias: assert (view.bias == ((kind_q[view_sel] == TRK_FILL_HBM) ? BIAS_DEVICE : BIAS_HOST));
      end
    end
  end

  // INVARIANTS FOR THE INDUCTION
  int pool_rd_owners;
  int pull_owners;
  mask_t pool_sent;
  mask_t pull_sent;

  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_sent
    assign pool_sent[trk] = u_dut.gen_trk[trk].u_trk.pool_sent_q;
    assign pull_sent[trk] = u_dut.gen_trk[trk].u_trk.pull_sent_q;
  end

  always_comb begin
    pool_rd_owners = 0;
    pull_owners = 0;
    for (int trk = 0; trk < COUNT; trk++) begin
      if (busy[trk] && pool_sent[trk] && !pool_asked_q[trk] &&
          entry_q[trk] == pool_rd.entry && u_dut.view[trk].lb == pool_rd.lb) begin
        pool_rd_owners = pool_rd_owners + 1;
      end
      if (busy[trk] && write_q[trk] && pull_sent[trk] && !wdata_q[trk] &&
          port_q[trk] == pull.port && wslot_q[trk] == pull.wslot && u_dut.view[trk].lb == pull.lb &&
          !(pull_lb_q[pull.lb] && pull_trk_q[pull.lb] == sel_t'(trk))) begin
        pull_owners = pull_owners + 1;
      end
    end
  end

  // The records kept from the ports agree with the trackers' own registers.
  for (genvar trk = 0; trk < COUNT; trk++) begin : gen_invariant
    always_comb begin
      if (live && busy[trk]) begin
        inv_kind: assert (u_dut.gen_trk[trk].u_trk.kind_q == kind_q[trk]);
        inv_line: assert (u_dut.gen_trk[trk].u_trk.req_q.addr == line_q[trk]);
        inv_write: assert (u_dut.gen_trk[trk].u_trk.is_write == write_q[trk]);
        inv_full: assert (u_dut.gen_trk[trk].u_trk.req_q.partial == !full_q[trk]);
        inv_port: assert (u_dut.gen_trk[trk].u_trk.req_q.port == port_q[trk] &&
                          u_dut.gen_trk[trk].u_trk.req_q.wslot == wslot_q[trk]);
        inv_devmem: assert (u_dut.gen_trk[trk].u_trk.devmem_q == devmem_q[trk]);
        if (kind_q[trk] != TRK_WRITE_LOCK) inv_devmem_kind: assert (devmem_q[trk] == !host_kind(kind_q[trk]));
        inv_kind_legal: assert (kind_q[trk] != TRK_UPGRADE && 32'(kind_q[trk]) <= 32'(TRK_FLIP));
        inv_bias_kind: assert (bias_wait_q[trk] == (kind_q[trk] == TRK_FREE));
        inv_bias_value: assert (u_dut.gen_trk[trk].u_trk.bias_q ==
                                ((kind_q[trk] == TRK_FILL_HBM) ? BIAS_DEVICE : BIAS_HOST));
        if (bias_out_q[trk]) inv_bias_out_wait: assert (bias_wait_q[trk] && u_dut.gen_trk[trk].u_trk.bias_sent_q);
        inv_way: assert (u_dut.gen_trk[trk].u_trk.has_way_q == has_way_q[trk]);
        inv_go: assert (u_dut.gen_trk[trk].u_trk.go_q == go_q[trk]);
        inv_go_op: assert (u_dut.gen_trk[trk].u_trk.go_op_q == go_op_q[trk]);
        inv_sent: assert (u_dut.gen_trk[trk].u_trk.d2h_sent_q ==
                          (req_sent_q[trk] || (d2h_req_valid && d2h_idx == sel_t'(trk))));
        if (req_sent_q[trk]) inv_sent_op: assert (req_op_q[trk] == u_dut.d2h_op[trk]);
        inv_bias_wait: assert (u_dut.gen_trk[trk].u_trk.bias_wait_q == bias_wait_q[trk]);
        if (bias_wait_q[trk]) begin
          inv_bias_sent: assert (u_dut.gen_trk[trk].u_trk.bias_sent_q ==
                                 (bias_out_q[trk] || (bias_req_valid && sel_t'(bias_req.tag) == sel_t'(trk))));
        end
        inv_note: assert (u_dut.gen_trk[trk].u_trk.note_q == note_q[trk]);
        if (note_q[trk]) inv_entry: assert (u_dut.gen_trk[trk].u_trk.note_entry_q == entry_q[trk]);
        inv_pass: assert (u_dut.gen_trk[trk].u_trk.pass_issued_q == pass_out_q[trk]);
        if (old_wait_q[trk]) inv_old_kind: assert (kind_q[trk] == TRK_WRITE_LOCK && !pass_out_q[trk]);
        if (pass_out_q[trk]) begin
          inv_pass_ready: assert (!(kind_q[trk] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP}) &&
                                  (!needs_go(kind_q[trk]) || go_q[trk]) && (!write_q[trk] || wdata_q[trk]));
          inv_pass_data: assert (!(host_kind(kind_q[trk]) || (kind_q[trk] inside {TRK_FILL_HBM, TRK_OWN_DEVICE} &&
                                   !(write_q[trk] && full_q[trk]))) || data_q[trk]);
        end
        if (go_q[trk]) inv_go_sent: assert (req_sent_q[trk] && needs_go(kind_q[trk]));
        if (req_sent_q[trk]) inv_sent_kind: assert (needs_go(kind_q[trk]) && !bias_wait_q[trk] &&
                                                    u_dut.gen_trk[trk].u_trk.d2h_sent_q);
        if (note_q[trk]) inv_note_sent: assert (req_sent_q[trk] && host_kind(kind_q[trk]));
        inv_old: assert (u_dut.gen_trk[trk].u_trk.old_wait_q == old_wait_q[trk]);
        inv_fill: assert (u_dut.gen_trk[trk].u_trk.fill_q == data_q[trk]);
        if (data_q[trk] && kind_q[trk] inside {TRK_FILL_HBM, TRK_OWN_DEVICE}) begin
          inv_fill_hbm: assert (u_dut.gen_trk[trk].u_trk.hbm_sent_q && !hbm_out_q[trk] &&
                                !(hbm_rd_valid && sel_t'(hbm_rd.id) == sel_t'(trk)));
        end
        if (data_q[trk] && host_kind(kind_q[trk])) inv_fill_pool: assert (pool_asked_q[trk]);
        if (data_q[trk]) inv_fill_kind: assert (!(kind_q[trk] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP, TRK_WRITE_LOCK}));
        inv_wdata: assert (u_dut.gen_trk[trk].u_trk.wdata_q == wdata_q[trk]);
        if (!u_dut.gen_trk[trk].u_trk.hbm_sent_q) begin
          inv_hbm_idle: assert (!hbm_out_q[trk] && !(hbm_rd_valid && sel_t'(hbm_rd.id) == sel_t'(trk)));
        end
        if (u_dut.gen_trk[trk].u_trk.hbm_sent_q) begin
          inv_hbm_sent_kind: assert ((kind_q[trk] == TRK_FILL_HBM || (kind_q[trk] == TRK_OWN_DEVICE && go_q[trk])) &&
                                     !(write_q[trk] && full_q[trk]));
        end
        if (hbm_out_q[trk]) begin
          inv_hbm_out: assert (!u_dut.gen_trk[trk].u_trk.fill_q);
          inv_hbm_out_kind: assert (kind_q[trk] == TRK_FILL_HBM || (kind_q[trk] == TRK_OWN_DEVICE && go_q[trk]));
        end
        if (!u_dut.gen_trk[trk].u_trk.pool_sent_q) inv_pool_idle: assert (!pool_asked_q[trk]);
        if (u_dut.gen_trk[trk].u_trk.pool_sent_q) begin
          inv_pool_sent: assert (note_q[trk] && host_kind(kind_q[trk]) && u_dut.has_lb[trk] && go_q[trk]);
          inv_pool_where: assert (data_q[trk] ||
                                  (pool_asked_q[trk] && pool_lb_q[u_dut.view[trk].lb] &&
                                   pool_trk_q[u_dut.view[trk].lb] == sel_t'(trk)) ||
                                  (!pool_asked_q[trk] && pool_rd_valid && pool_rd.entry == entry_q[trk] &&
                                   pool_rd.lb == u_dut.view[trk].lb));
        end
        if (write_q[trk] && u_dut.gen_trk[trk].u_trk.pull_sent_q) begin
          inv_pull_where: assert (wdata_q[trk] ||
                                  (pull_lb_q[u_dut.view[trk].lb] && pull_trk_q[u_dut.view[trk].lb] == sel_t'(trk)) ||
                                  (pull_valid && pull.port == port_q[trk] && pull.wslot == wslot_q[trk] &&
                                   pull.lb == u_dut.view[trk].lb));
          inv_pull_lb_held: assert (u_dut.has_lb[trk]);
        end
        if (!u_dut.gen_trk[trk].u_trk.pull_sent_q) inv_pull_none: assert (!wdata_q[trk]);
        if (u_dut.gen_trk[trk].u_trk.pull_sent_q) begin
          inv_pull_sent: assert (write_q[trk] && u_dut.has_lb[trk] && !old_wait_q[trk]);
        end
        if (u_dut.has_lb[trk]) inv_lb_kind: assert (!(kind_q[trk] inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP}));
        if (!u_dut.gen_trk[trk].u_trk.pool_sent_q && host_kind(kind_q[trk])) inv_pool_none: assert (!data_q[trk]);
        if (!u_dut.gen_trk[trk].u_trk.pull_sent_q) begin
          for (int lb = 0; lb < LINE_BUFFERS; lb++) begin
            assert (!(pull_lb_q[lb] && pull_trk_q[lb] == sel_t'(trk)));
          end
        end
      end
      if (live && !busy[trk]) begin
        inv_free_hbm: assert (!hbm_out_q[trk]);
        inv_free_bias: assert (!bias_out_q[trk]);
        inv_free_pass: assert (!pass_out_q[trk]);
        inv_free_old: assert (!old_wait_q[trk]);
        inv_free_lb: assert (!u_dut.has_lb[trk]);
      end
    end
  end

  always_comb begin
    if (live) begin
      if (d2h_req_valid) begin
        inv_d2h_out: assert (32'(d2h_req.tag[TRK_IDX_W-1:0]) < COUNT && busy[d2h_idx] && !req_sent_q[d2h_idx]);
        inv_d2h_out_tag: assert (d2h_req.tag[REQ_TAG_W-1:TRK_IDX_W] == {TAG_SRC_TRACKER, BANK_W'(BANK)});
        inv_d2h_out_kind: assert (needs_go(kind_q[d2h_idx]) && !bias_wait_q[d2h_idx]);
        inv_d2h_out_line: assert (d2h_req.addr == line_q[d2h_idx] && d2h_req.op == u_dut.d2h_op[d2h_idx]);
      end
      if (bias_req_valid) begin
        inv_bias_out: assert (32'(bias_req.tag[TRK_IDX_W-1:0]) < COUNT && busy[sel_t'(bias_req.tag)] &&
                              bias_wait_q[sel_t'(bias_req.tag)] && !bias_out_q[sel_t'(bias_req.tag)]);
      end
      if (hbm_rd_valid) begin
        inv_hbm_rd_out: assert (32'(hbm_rd.id) < COUNT && busy[sel_t'(hbm_rd.id)] && !hbm_out_q[sel_t'(hbm_rd.id)]);
        inv_hbm_rd_kind: assert (kind_q[sel_t'(hbm_rd.id)] == TRK_FILL_HBM ||
                                 (kind_q[sel_t'(hbm_rd.id)] == TRK_OWN_DEVICE && go_q[sel_t'(hbm_rd.id)]));
        inv_hbm_rd_sent: assert (u_dut.view[sel_t'(hbm_rd.id)].busy && !data_q[sel_t'(hbm_rd.id)]);
      end
      for (int lb = 0; lb < LINE_BUFFERS; lb++) begin
        if (pool_lb_q[lb]) begin
          assert (host_kind(kind_q[pool_trk_q[lb]]) && pool_asked_q[pool_trk_q[lb]] && pool_sent[pool_trk_q[lb]]);
          assert (busy[pool_trk_q[lb]] && u_dut.has_lb[pool_trk_q[lb]] &&
                               u_dut.view[pool_trk_q[lb]].lb == lb_idx_t'(lb) && !data_q[pool_trk_q[lb]]);
        end
        if (pull_lb_q[lb]) begin
          assert (write_q[pull_trk_q[lb]] && pull_sent[pull_trk_q[lb]]);
          assert (busy[pull_trk_q[lb]] && u_dut.has_lb[pull_trk_q[lb]] &&
                               u_dut.view[pull_trk_q[lb]].lb == lb_idx_t'(lb) && !wdata_q[pull_trk_q[lb]]);
        end
        for (int other = lb + 1; other < LINE_BUFFERS; other++) begin
          assert (!(pool_lb_q[lb] && pool_lb_q[other] && pool_trk_q[lb] == pool_trk_q[other]));
        end
      end
      for (int trk = 0; trk < COUNT; trk++) begin
        for (int other = trk + 1; other < COUNT; other++) begin
          assert (!(u_dut.has_lb[trk] && u_dut.has_lb[other] &&
                                u_dut.view[trk].lb == u_dut.view[other].lb));
          assert (!(busy[trk] && busy[other] && write_q[trk] && write_q[other] &&
                    port_q[trk] == port_q[other] && wslot_q[trk] == wslot_q[other]));
          assert (!(busy[trk] && busy[other] && note_q[trk] && note_q[other] && !pool_asked_q[trk] &&
                    !pool_asked_q[other] && entry_q[trk] == entry_q[other]));
        end
      end
      if (pool_rd_valid) begin
        inv_pool_rd_out: assert (!pool_lb_q[pool_rd.lb]);
        inv_pool_rd_owner: assert (pool_rd_owners == 1);
      end
      if (pull_valid) begin
        inv_pull_owner: assert (pull_owners == 1);
        inv_pull_out: assert (!pull_lb_q[pull.lb]);
      end
    end
  end

`endif

endmodule
