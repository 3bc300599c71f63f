// Host memory engine: host reads and writes of device memory, with self-snoops.

`include "hdc_assert.svh"

module hdc_hostmem
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,
    input logic     enable_i,  // tag initialization done; no ready before
    input logic     contain_i,

    // Host memory port
    input  logic       rd_req_valid_i,
    output logic       rd_req_ready_o,
    input  hm_rd_req_t rd_req_i,
    input  logic       wr_req_valid_i,
    output logic       wr_req_ready_o,
    input  hm_wr_req_t wr_req_i,
    output logic       rd_cpl_valid_o,
    input  logic       rd_cpl_ready_i,
    output hm_rd_cpl_t rd_cpl_o,
    output logic       wr_cpl_valid_o,
    input  logic       wr_cpl_ready_i,
    output hm_wr_cpl_t wr_cpl_o,

    // Bias lookups
    output logic      bias_req_valid_o,
    input  logic      bias_req_ready_i,
    output bias_req_t bias_req_o,        // tag is the host-memory tracker
    input  logic      bias_rsp_valid_i,
    input  bias_rsp_t bias_rsp_i,

    // Self-snoops through the banks
    output logic         [BANKS-1:0] ss_valid_o,
    input  logic         [BANKS-1:0] ss_ready_i,
    output bank_ss_req_t [BANKS-1:0] ss_o,
    input  logic         [BANKS-1:0] ss_rsp_valid_i,
    input  bank_ss_rsp_t [BANKS-1:0] ss_rsp_i,
    input  logic         [BANKS-1:0] ss_data_valid_i,
    input  ss_data_t     [BANKS-1:0] ss_data_i,
    output logic         [BANKS-1:0] ss_unlock_valid_o,
    output trk_idx_t     [BANKS-1:0] ss_unlock_o,

    // Device memory, local ID is the host-memory tracker
    output logic        hbm_rd_valid_o,
    input  logic        hbm_rd_ready_i,
    output hbm_rd_req_t hbm_rd_o,
    input  logic        hbm_rd_rsp_valid_i,
    output logic        hbm_rd_rsp_ready_o,
    input  hbm_rd_rsp_t hbm_rd_rsp_i,
    input  logic        hbm_rd_rsp_logged_i,  // poison logged by the device memory interface
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i,
    input  hbm_wr_rsp_t hbm_wr_rsp_i,

    // Flip sequencer
    input logic flip_active_i,  // reads of the page complete with keep clear
    input page_addr_t flip_page_i,
    output logic [MAX_HM_TRACKERS-1:0] rd_busy_o,  // accepted, completion not yet presented
    output logic [MAX_HM_TRACKERS-1:0] wr_busy_o,

    output err_event_t err_o
);

  localparam int unsigned TRACKERS = CFG.hm_trackers;
  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SLOT_W = $clog2(TRACKERS);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t slot_of(trk_vec_t onehot);
    return slot_t'(trk_of(MAX_HM_TRACKERS'(onehot)));
  endfunction

  // TRACKER STATE
  hm_step_e                  step_q                                                      [TRACKERS];
  line_addr_t                addr_q                                                      [TRACKERS];
  hm_tag_t                   tag_q                                                       [TRACKERS];
  slot_t                     wait_on_q                                                   [TRACKERS];
  trk_idx_t                  lock_q                                                      [TRACKERS];
  trk_vec_t                  busy_q;
  trk_vec_t                  write_q;
  trk_vec_t                  devmem_q;  // inside the window
  trk_vec_t                  bias_pend_q;  // lookup not yet sent
  trk_vec_t                  bias_done_q;
  trk_vec_t                  device_q;
  trk_vec_t                  tail_q;  // youngest access of its line
  trk_vec_t                  wait_q;  // an older access of the line is not yet performed
  trk_vec_t                  done_q;  // performed
  trk_vec_t                  shown_q;  // completion presented
  trk_vec_t                  locked_q;
  trk_vec_t                  error_q;
  trk_vec_t                  log_q;  // HBM error not yet logged
  line_addr_t [TRACKERS-1:0] addr_view;

  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_addr_view
    assign addr_view[trk] = addr_q[trk];
  end

  // EVENTS, ONE BIT PER TRACKER
  trk_vec_t rd_alloc;
  trk_vec_t wr_alloc;
  trk_vec_t bias_sent;
  trk_vec_t bias_answer;
  trk_vec_t start;
  trk_vec_t ss_sent;
  trk_vec_t ss_answer;
  trk_vec_t rd_sent;
  trk_vec_t filled;
  trk_vec_t wr_sent;
  trk_vec_t wr_answer;
  trk_vec_t unlock_sent;
  trk_vec_t rd_cpl_sent;
  trk_vec_t wr_cpl_sent;
  trk_vec_t presented;
  trk_vec_t retired;
  trk_vec_t logged;
  trk_vec_t performing;
  trk_vec_t rd_retry;
  logic     rd_retry_valid;
  slot_t    rd_retry_trk;
  logic     wr_cpl_done;
  slot_t    wr_cpl_done_trk;

  // ACCEPT
  logic     rd_accept;
  logic     wr_accept;
  slot_t    wr_slot;
  logic     lb_host_block;
  logic     poison_room;
  logic     rd_done_valid;
  trk_vec_t alloc_busy;  // busy, or taken last cycle
  trk_vec_t alloc_write;

  hdc_hostmem_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .lb_block_i    (lb_host_block),
      .poison_room_i (poison_room),
      .busy_i        (alloc_busy),
      .write_i       (alloc_write),
      .retired_i     (retired),
      .rd_done_i     (rd_done_valid),
      .rd_accept_o   (rd_accept),
      .wr_accept_o   (wr_accept),
      .rd_alloc_o    (rd_alloc),
      .wr_alloc_o    (wr_alloc),
      .wr_slot_o     (wr_slot)
  );

  // LINE ORDER
  // A tracker is written in the cycle after its handshake, together with its link, from
  // registered copies of the request. The port's valids then reach only the allocator and
  // these registers, not the enables of every tracker's state.
  trk_vec_t   link_rd_new_q;  // accepted last cycle, link still open
  trk_vec_t   link_wr_new_q;
  line_addr_t link_rd_addr;
  line_addr_t link_wr_addr;
  hm_tag_t    link_rd_tag_q;
  hm_tag_t    link_wr_tag_q;
  trk_vec_t   link_rd_hit;
  trk_vec_t   link_wr_hit;
  logic       rd_devmem;
  logic       wr_devmem;
  logic       link_rd_wait;
  logic       link_wr_wait;
  slot_t      link_rd_on;
  slot_t      link_wr_on;

  hdc_hostmem_order #(
      .CFG(CFG)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_i       (csr_i),
      .rd_accept_i (rd_accept),
      .wr_accept_i (wr_accept),
      .rd_alloc_i  (rd_alloc),
      .wr_alloc_i  (wr_alloc),
      .rd_addr_i   (rd_req_i.addr),
      .wr_addr_i   (wr_req_i.addr),
      .busy_i      (busy_q),
      .tail_i      (tail_q),
      .done_i      (done_q),
      .addr_i      (addr_view),
      .performing_i(performing),
      .rd_new_o    (link_rd_new_q),
      .wr_new_o    (link_wr_new_q),
      .rd_addr_o   (link_rd_addr),
      .wr_addr_o   (link_wr_addr),
      .rd_hit_o    (link_rd_hit),
      .wr_hit_o    (link_wr_hit),
      .rd_devmem_o (rd_devmem),
      .wr_devmem_o (wr_devmem),
      .rd_wait_o   (link_rd_wait),
      .wr_wait_o   (link_wr_wait),
      .rd_on_o     (link_rd_on),
      .wr_on_o     (link_wr_on)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rd_tag_q <= '0;
      link_wr_tag_q <= '0;
    end else begin
      link_rd_tag_q <= rd_req_i.tag;
      link_wr_tag_q <= wr_req_i.tag;
    end
  end

  assign alloc_busy  = busy_q | link_rd_new_q | link_wr_new_q;
  assign alloc_write = (write_q & ~link_rd_new_q) | link_wr_new_q;

  assign bias_answer = bias_rsp_valid_i ? (trk_vec_t'(1) << bias_rsp_i.tag[SLOT_W-1:0]) : '0;

  // START
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      start[trk] = (step_q[trk] == STEP_HOLD) && !wait_q[trk] &&
          (!devmem_q[trk] || bias_done_q[trk]);
    end
  end

  // RETIRE
  logic  presented_valid;
  slot_t presented_trk;
  slot_t rd_done_trk;

  always_comb begin
    presented = wr_cpl_sent;
    if (presented_valid) presented[presented_trk] = 1'b1;
    retired = '0;
    if (wr_cpl_done) retired[wr_cpl_done_trk] = 1'b1;
    if (rd_done_valid) retired[rd_done_trk] = 1'b1;
  end

  // ISSUE
  page_addr_t                  window_base_q;
  trk_vec_t                    ss_ask;
  trk_vec_t                    rd_ask;
  trk_vec_t                    wr_ask;
  trk_vec_t                    unlock_ask;
  trk_vec_t                    rd_cpl_ask;
  trk_vec_t                    wr_cpl_ask;
  logic                        wr_answer_error;
  logic                        wr_pick_ready;
  logic                        hbm_pick_valid;
  hbm_wr_pick_t                hbm_pick;
  logic                        cpl_req_ready;
  logic                        cpl_req_valid;
  cpl_req_t                    cpl_req;
  logic         [   BANKS-1:0] stage_pop;
  logic                        buf_err_valid;
  logic                        buf_err_ready;
  err_event_t                  buf_err;
  hm_tag_t      [TRACKERS-1:0] tag_view;
  trk_idx_t     [TRACKERS-1:0] lock_view;

  // The window registers never change with an access in flight, so the HBM address
  // subtractions take a registered copy of the base rather than the register file's output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_base_q <= '0;
    end else begin
      window_base_q <= csr_i.devmem_base;
    end
  end

  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      ss_ask[trk] = (step_q[trk] == STEP_SS_SEND);
      rd_ask[trk] = (step_q[trk] == STEP_RD_SEND);
      wr_ask[trk] = (step_q[trk] == STEP_WR_SEND);
      unlock_ask[trk] = (step_q[trk] == STEP_UNLOCK);
      // An access whose HBM error is still to be logged holds its completion, so its
      // tracker, which gives the event its line, is never reused before the event has left.
      rd_cpl_ask[trk] = (step_q[trk] == STEP_CPL) && !write_q[trk] && !log_q[trk];
      wr_cpl_ask[trk] = (step_q[trk] == STEP_CPL) && write_q[trk] && !log_q[trk];
      tag_view[trk] = tag_q[trk];
      lock_view[trk] = lock_q[trk];
    end
  end

  hdc_hostmem_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .window_base_i     (window_base_q),
      .trk_addr_i        (addr_view),
      .trk_tag_i         (tag_view),
      .trk_lock_i        (lock_view),
      .trk_write_i       (write_q),
      .trk_devmem_i      (devmem_q),
      .trk_device_i      (device_q),
      .trk_error_i       (error_q),
      .bias_ask_i        (bias_pend_q),
      .ss_ask_i          (ss_ask),
      .rd_ask_i          (rd_ask),
      .wr_ask_i          (wr_ask),
      .unlock_ask_i      (unlock_ask),
      .rd_cpl_ask_i      (rd_cpl_ask),
      .wr_cpl_ask_i      (wr_cpl_ask),
      .log_ask_i         (log_q),
      .bias_sent_o       (bias_sent),
      .ss_sent_o         (ss_sent),
      .rd_sent_o         (rd_sent),
      .wr_sent_o         (wr_sent),
      .unlock_sent_o     (unlock_sent),
      .rd_cpl_sent_o     (rd_cpl_sent),
      .wr_cpl_sent_o     (wr_cpl_sent),
      .logged_o          (logged),
      .ss_answer_o       (ss_answer),
      .wr_answer_o       (wr_answer),
      .wr_answer_error_o (wr_answer_error),
      .wr_cpl_done_o     (wr_cpl_done),
      .wr_cpl_done_trk_o (wr_cpl_done_trk),
      .bias_req_valid_o  (bias_req_valid_o),
      .bias_req_ready_i  (bias_req_ready_i),
      .bias_req_o        (bias_req_o),
      .ss_valid_o        (ss_valid_o),
      .ss_ready_i        (ss_ready_i),
      .ss_o              (ss_o),
      .ss_rsp_valid_i    (ss_rsp_valid_i),
      .ss_rsp_i          (ss_rsp_i),
      .stage_pop_i       (stage_pop),
      .ss_unlock_valid_o (ss_unlock_valid_o),
      .ss_unlock_o       (ss_unlock_o),
      .hbm_rd_valid_o    (hbm_rd_valid_o),
      .hbm_rd_ready_i    (hbm_rd_ready_i),
      .hbm_rd_o          (hbm_rd_o),
      .hbm_wr_rsp_valid_i(hbm_wr_rsp_valid_i),
      .hbm_wr_rsp_i      (hbm_wr_rsp_i),
      .wr_pick_valid_o   (hbm_pick_valid),
      .wr_pick_ready_i   (wr_pick_ready),
      .wr_pick_o         (hbm_pick),
      .cpl_req_valid_o   (cpl_req_valid),
      .cpl_req_ready_i   (cpl_req_ready),
      .cpl_req_o         (cpl_req),
      .wr_cpl_valid_o    (wr_cpl_valid_o),
      .wr_cpl_ready_i    (wr_cpl_ready_i),
      .wr_cpl_o          (wr_cpl_o),
      .poison_valid_i    (wr_accept && wr_req_i.poison),
      .poison_addr_i     (wr_req_i.addr),
      .poison_room_o     (poison_room),
      .buf_err_valid_i   (buf_err_valid),
      .buf_err_ready_o   (buf_err_ready),
      .buf_err_i         (buf_err),
      .err_o             (err_o)
  );

  // LINE BUFFER
  logic  fill_valid;
  slot_t fill_trk;
  logic  fill_hbm_poison;

  assign filled = fill_valid ? (trk_vec_t'(1) << fill_trk) : '0;

  hdc_hostmem_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .contain_i        (contain_i),
      .flip_active_i    (flip_active_i),
      .flip_page_i      (flip_page_i),
      .trk_write_i      (write_q),
      .trk_addr_i       (addr_view),
      .host_we_i        (wr_accept),
      .host_trk_i       (wr_slot),
      .host_data_i      (wr_req_i.data),
      .host_mask_i      (wr_req_i.mask),
      .host_poison_i    (wr_req_i.poison),
      .host_wait_i      (wr_req_valid_i),
      .host_block_o     (lb_host_block),
      .hbm_rsp_valid_i  (hbm_rd_rsp_valid_i),
      .hbm_rsp_ready_o  (hbm_rd_rsp_ready_o),
      .hbm_rsp_i        (hbm_rd_rsp_i),
      .hbm_rsp_logged_i (hbm_rd_rsp_logged_i),
      .ss_data_valid_i  (ss_data_valid_i),
      .ss_data_i        (ss_data_i),
      .stage_pop_o      (stage_pop),
      .fill_valid_o     (fill_valid),
      .fill_trk_o       (fill_trk),
      .fill_hbm_poison_o(fill_hbm_poison),
      .cpl_req_valid_i  (cpl_req_valid),
      .cpl_req_ready_o  (cpl_req_ready),
      .cpl_req_i        (cpl_req),
      .rd_cpl_valid_o   (rd_cpl_valid_o),
      .rd_cpl_ready_i   (rd_cpl_ready_i),
      .rd_cpl_o         (rd_cpl_o),
      .presented_valid_o(presented_valid),
      .presented_trk_o  (presented_trk),
      .retry_valid_o    (rd_retry_valid),
      .retry_trk_o      (rd_retry_trk),
      .done_valid_o     (rd_done_valid),
      .done_trk_o       (rd_done_trk),
      .wr_pick_valid_i  (hbm_pick_valid),
      .wr_pick_ready_o  (wr_pick_ready),
      .wr_pick_i        (hbm_pick),
      .hbm_wr_valid_o   (hbm_wr_valid_o),
      .hbm_wr_ready_i   (hbm_wr_ready_i),
      .hbm_wr_o         (hbm_wr_o),
      .err_valid_o      (buf_err_valid),
      .err_ready_i      (buf_err_ready),
      .err_o            (buf_err)
  );

  assign rd_retry = rd_retry_valid ? (trk_vec_t'(1) << rd_retry_trk) : '0;

  // PERFORM
  // A read is performed when its line is in the buffer, and a write at its HBM answer.
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      performing[trk] = (start[trk] && !devmem_q[trk]) || (filled[trk] && !write_q[trk]) ||
          (wr_answer[trk] && (step_q[trk] == STEP_WR_WAIT));
    end
  end

  // TRACKER UPDATE
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_trk
    logic [BANK_BITS-1:0] bank;  // bank of the line, which answers its self-snoop

    assign bank = addr_q[trk][BANK_BITS-1:0];

    hdc_hostmem_trk #(
        .SLOT_W(SLOT_W)
    ) u_trk (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .rd_new_i         (link_rd_new_q[trk]),
        .wr_new_i         (link_wr_new_q[trk]),
        .rd_devmem_i      (rd_devmem),
        .wr_devmem_i      (wr_devmem),
        .rd_wait_i        (link_rd_wait),
        .wr_wait_i        (link_wr_wait),
        .rd_on_i          (link_rd_on),
        .wr_on_i          (link_wr_on),
        .rd_addr_i        (link_rd_addr),
        .wr_addr_i        (link_wr_addr),
        .rd_tag_i         (link_rd_tag_q),
        .wr_tag_i         (link_wr_tag_q),
        .linked_behind_i  (link_rd_hit[trk] || link_wr_hit[trk]),
        .wake_i           (performing[wait_on_q[trk]]),
        .start_i          (start[trk]),
        .performing_i     (performing[trk]),
        .bias_sent_i      (bias_sent[trk]),
        .bias_answer_i    (bias_answer[trk]),
        .bias_device_i    (bias_rsp_i.bias == BIAS_DEVICE),
        .ss_sent_i        (ss_sent[trk]),
        .ss_answer_i      (ss_answer[trk]),
        .answer_m_data_i  (ss_rsp_i[bank].m_data),
        .answer_locked_i  (ss_rsp_i[bank].locked),
        .answer_lock_i    (ss_rsp_i[bank].lock),
        .rd_sent_i        (rd_sent[trk]),
        .filled_i         (filled[trk]),
        .fill_hbm_poison_i(fill_hbm_poison),
        .wr_sent_i        (wr_sent[trk]),
        .wr_answer_i      (wr_answer[trk]),
        .wr_answer_error_i(wr_answer_error),
        .unlock_sent_i    (unlock_sent[trk]),
        .cpl_sent_i       (rd_cpl_sent[trk] || wr_cpl_sent[trk]),
        .presented_i      (presented[trk]),
        .logged_i         (logged[trk]),
        .retry_i          (rd_retry[trk]),
        .retired_i        (retired[trk]),
        .step_o           (step_q[trk]),
        .busy_o           (busy_q[trk]),
        .write_o          (write_q[trk]),
        .devmem_o         (devmem_q[trk]),
        .bias_pend_o      (bias_pend_q[trk]),
        .bias_done_o      (bias_done_q[trk]),
        .device_o         (device_q[trk]),
        .tail_o           (tail_q[trk]),
        .wait_o           (wait_q[trk]),
        .wait_on_o        (wait_on_q[trk]),
        .done_o           (done_q[trk]),
        .shown_o          (shown_q[trk]),
        .locked_o         (locked_q[trk]),
        .lock_o           (lock_q[trk]),
        .error_o          (error_q[trk]),
        .log_o            (log_q[trk]),
        .addr_o           (addr_q[trk]),
        .tag_o            (tag_q[trk])
    );
  end

  // FLIP VIEW
  trk_vec_t rd_busy;
  trk_vec_t wr_busy;

  assign rd_busy   = (busy_q & ~write_q & ~shown_q) | link_rd_new_q;
  assign wr_busy   = (busy_q & write_q & ~shown_q) | link_wr_new_q;
  assign rd_busy_o = MAX_HM_TRACKERS'(rd_busy);
  assign wr_busy_o = MAX_HM_TRACKERS'(wr_busy);

  logic unused_count;
  assign unused_count = ^(done_q & ~busy_q);

  // CHECKS
`ifndef SYNTHESIS
  trk_vec_t wr_waiting;
  trk_vec_t cpl_step;
  trk_vec_t cpl_out_step;
  trk_vec_t lock_step;  // steps that may hold a line lock

  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      wr_waiting[trk] = (step_q[trk] == STEP_WR_WAIT);
      cpl_step[trk] = (step_q[trk] == STEP_CPL);
      cpl_out_step[trk] = (step_q[trk] == STEP_CPL_OUT);
      lock_step[trk] = (step_q[trk] inside {STEP_RD_SEND, STEP_FILL, STEP_WR_SEND, STEP_WR_WAIT,
                                            STEP_UNLOCK});
    end
  end

  // Tracker allocation, checked further in the allocator
  `HDC_ASSERT_NEVER(alloc_busy_a, |((rd_alloc | wr_alloc) & alloc_busy))
  `HDC_ASSERT_NEVER(link_of_busy_a, |((link_rd_new_q | link_wr_new_q) & busy_q))

  // One answer, one completion and one retirement per access
  `HDC_ASSERT_NEVER(bias_answer_unasked_a,
                    |(bias_answer & ~(busy_q & devmem_q & ~bias_pend_q & ~bias_done_q)))
  `HDC_ASSERT_NEVER(ss_answer_unasked_a, |(ss_answer & ~busy_q))
  `HDC_ASSERT_NEVER(fill_unasked_a, fill_valid && (step_q[fill_trk] != STEP_FILL))
  `HDC_ASSERT_NEVER(fill_log_write_a, fill_hbm_poison && write_q[fill_trk])
  `HDC_ASSERT_NEVER(write_answer_unasked_a, |(wr_answer & ~wr_waiting))
  `HDC_ASSERT_NEVER(retire_unsent_a, |(retired & ~presented & ~shown_q))
  `HDC_ASSERT_NEVER(retire_twice_a,
                    wr_cpl_done && rd_done_valid && (wr_cpl_done_trk == rd_done_trk))
  `HDC_ASSERT_NEVER(present_twice_a, |(presented & shown_q))
  `HDC_ASSERT_NEVER(retry_shown_a, |(rd_retry & (shown_q | presented)))
  `HDC_ASSERT_NEVER(cpl_unasked_a, |((rd_cpl_sent | wr_cpl_sent) & ~(busy_q & cpl_step)))
  `HDC_ASSERT_NEVER(cpl_kind_a, |(rd_cpl_sent & write_q) || |(wr_cpl_sent & ~write_q))
  `HDC_ASSERT_NEVER(cpl_before_log_a, |((rd_cpl_sent | wr_cpl_sent) & log_q))
  `HDC_ASSERT_NEVER(present_free_a, |(presented & ~busy_q))
  `HDC_ASSERT_NEVER(retire_early_a, |(retired & ~cpl_out_step))
  `HDC_ASSERT_NEVER(log_unasked_a, |(logged & ~log_q))

  // A line lock is held from the self-snoop answer until the unlock that follows
  // the write's HBM answer or the read's HBM data, and is given back before the
  // access completes.
  `HDC_ASSERT_NEVER(lock_step_a, |(locked_q & ~lock_step))
  `HDC_ASSERT_NEVER(cpl_locked_a, |((rd_cpl_sent | wr_cpl_sent) & locked_q))
  `HDC_ASSERT_NEVER(retire_locked_a, |(retired & locked_q))
  `HDC_ASSERT_NEVER(unlock_unlocked_a, |(unlock_sent & ~locked_q))

  // Per-line order: one access of a line at work at a time
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : gen_order_checks
    `HDC_ASSERT_NEVER(start_out_of_order_a, start[trk] && wait_q[trk] && busy_q[wait_on_q[trk]])
  end

  // Handshakes
  `HDC_ASSERT_KNOWN(ready_known_a, {rd_req_ready_o, wr_req_ready_o})
  `HDC_ASSERT_KNOWN(valid_known_a, {rd_cpl_valid_o, wr_cpl_valid_o, hbm_rd_valid_o, hbm_wr_valid_o})

  `HDC_COVER(all_busy_c, busy_q == '1)
  `HDC_COVER(read_error_logged_c, |(logged & ~write_q))
`endif

  `HDC_ASSERT_INIT(trackers_a, TRACKERS >= 4 && TRACKERS <= MAX_HM_TRACKERS && TRACKERS % 4 == 0)
  `HDC_ASSERT_INIT(banks_a, BANKS == (1 << BANK_BITS) && BANKS <= MAX_BANKS)

endmodule
