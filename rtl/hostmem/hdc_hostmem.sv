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
  logic     same_line;
  logic     rd_done_valid;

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
      .busy_i        (busy_q),
      .write_i       (write_q),
      .retired_i     (retired),
      .rd_done_i     (rd_done_valid),
      .rd_accept_o   (rd_accept),
      .wr_accept_o   (wr_accept),
      .rd_alloc_o    (rd_alloc),
      .wr_alloc_o    (wr_alloc),
      .wr_slot_o     (wr_slot)
  );

  // LINE ORDER
  // Each line keeps a chain of its accesses in handshake order, and an access starts only
  // when the one ahead of it is performed. A new access is linked in the cycle after its
  // handshake, while it still waits: its line is looked up among the tails then, and the
  // tail it finds gives up its mark at the end of that cycle. Accesses taken in the same
  // cycle are left out of the lookup, and a read taken with a write of its line is ordered
  // behind the write. An access ahead that is performed in the linking cycle is not waited
  // for, because its wake-up passes before the link is made.
  trk_vec_t   live_tail;
  trk_vec_t   rd_tail_hit;
  trk_vec_t   wr_tail_hit;
  trk_vec_t   link_rd_new_q;  // accepted last cycle, link still open
  trk_vec_t   link_wr_new_q;
  logic       link_rd_valid_q;
  logic       link_wr_valid_q;
  logic       link_same_q;  // read and write of one line
  line_addr_t link_rd_addr_q;
  line_addr_t link_wr_addr_q;
  logic       rd_devmem;
  logic       wr_devmem;
  trk_vec_t   link_rd_hit;
  trk_vec_t   link_wr_hit;
  trk_vec_t   link_rd_ahead;
  trk_vec_t   link_wr_ahead;
  logic       link_rd_wait;
  logic       link_wr_wait;
  slot_t      link_rd_on;
  slot_t      link_wr_on;

  assign same_line = (rd_req_i.addr == wr_req_i.addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rd_new_q   <= '0;
      link_wr_new_q   <= '0;
      link_rd_valid_q <= 1'b0;
      link_wr_valid_q <= 1'b0;
      link_same_q     <= 1'b0;
      link_rd_addr_q  <= '0;
      link_wr_addr_q  <= '0;
    end else begin
      link_rd_new_q   <= rd_alloc;
      link_wr_new_q   <= wr_alloc;
      link_rd_valid_q <= rd_accept;
      link_wr_valid_q <= wr_accept;
      link_same_q     <= same_line;
      link_rd_addr_q  <= rd_req_i.addr;
      link_wr_addr_q  <= wr_req_i.addr;
    end
  end

  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      live_tail[trk] = busy_q[trk] && tail_q[trk] && !done_q[trk] && !link_rd_new_q[trk] &&
          !link_wr_new_q[trk];
      rd_tail_hit[trk] = live_tail[trk] && (addr_q[trk] == link_rd_addr_q);
      wr_tail_hit[trk] = live_tail[trk] && (addr_q[trk] == link_wr_addr_q);
    end
  end

  assign link_rd_hit   = !link_rd_valid_q ? '0 :
                         (link_wr_valid_q && link_same_q) ? link_wr_new_q : rd_tail_hit;
  assign link_wr_hit = link_wr_valid_q ? wr_tail_hit : '0;
  assign rd_devmem = is_devmem(csr_i, link_rd_addr_q);
  assign wr_devmem = is_devmem(csr_i, link_wr_addr_q);
  assign link_rd_ahead = link_rd_hit & ~performing;
  assign link_wr_ahead = link_wr_hit & ~performing;
  assign link_rd_wait = |link_rd_ahead;
  assign link_wr_wait = |link_wr_ahead;
  assign link_rd_on = slot_of(link_rd_hit);
  assign link_wr_on = slot_of(link_wr_hit);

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
  line_addr_t                  window_base;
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

  assign window_base = {csr_i.devmem_base, (PAGE_OFFSET_W - LINE_OFFSET_W)'(0)};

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
      .window_base_i     (window_base),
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
    logic     rd_new;
    logic     wr_new;
    logic     wake;
    logic     answer_m_data;
    logic     answer_locked;
    trk_idx_t answer_lock;

    assign rd_new = rd_alloc[trk];
    assign wr_new = wr_alloc[trk];
    assign wake = performing[wait_on_q[trk]];
    assign answer_m_data = ss_rsp_i[addr_q[trk][BANK_BITS-1:0]].m_data;
    assign answer_locked = ss_rsp_i[addr_q[trk][BANK_BITS-1:0]].locked;
    assign answer_lock = ss_rsp_i[addr_q[trk][BANK_BITS-1:0]].lock;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[trk] <= STEP_FREE;
        busy_q[trk] <= 1'b0;
        write_q[trk] <= 1'b0;
        devmem_q[trk] <= 1'b0;
        bias_pend_q[trk] <= 1'b0;
        bias_done_q[trk] <= 1'b0;
        device_q[trk] <= 1'b0;
        tail_q[trk] <= 1'b0;
        wait_q[trk] <= 1'b1;
        wait_on_q[trk] <= '0;
        done_q[trk] <= 1'b0;
        shown_q[trk] <= 1'b0;
        locked_q[trk] <= 1'b0;
        lock_q[trk] <= '0;
        error_q[trk] <= 1'b0;
        log_q[trk] <= 1'b0;
        addr_q[trk] <= '0;
        tag_q[trk] <= '0;
      end else if (rd_new || wr_new) begin
        step_q[trk] <= STEP_HOLD;
        busy_q[trk] <= 1'b1;
        write_q[trk] <= wr_new;
        devmem_q[trk] <= 1'b0;
        bias_pend_q[trk] <= 1'b0;
        bias_done_q[trk] <= 1'b0;
        device_q[trk] <= 1'b0;
        done_q[trk] <= 1'b0;
        shown_q[trk] <= 1'b0;
        locked_q[trk] <= 1'b0;
        error_q[trk] <= 1'b0;
        log_q[trk] <= 1'b0;
        addr_q[trk] <= wr_new ? wr_req_i.addr : rd_req_i.addr;
        tag_q[trk] <= wr_new ? wr_req_i.tag : rd_req_i.tag;
        tail_q[trk] <= 1'b1;
      end else if (busy_q[trk]) begin
        if (link_rd_hit[trk] || link_wr_hit[trk]) tail_q[trk] <= 1'b0;
        if (link_rd_new_q[trk]) begin
          devmem_q[trk] <= rd_devmem;
          bias_pend_q[trk] <= rd_devmem;
          wait_q[trk] <= link_rd_wait;
          wait_on_q[trk] <= link_rd_on;
        end else if (link_wr_new_q[trk]) begin
          devmem_q[trk] <= wr_devmem;
          bias_pend_q[trk] <= wr_devmem;
          wait_q[trk] <= link_wr_wait;
          wait_on_q[trk] <= link_wr_on;
        end else if (wake) begin
          wait_q[trk] <= 1'b0;
        end
        if (bias_sent[trk]) bias_pend_q[trk] <= 1'b0;
        if (bias_answer[trk]) begin
          bias_done_q[trk] <= 1'b1;
          device_q[trk] <= (bias_rsp_i.bias == BIAS_DEVICE);
        end
        if (performing[trk]) done_q[trk] <= 1'b1;
        if (presented[trk]) shown_q[trk] <= 1'b1;
        if (logged[trk]) log_q[trk] <= 1'b0;

        unique case (step_q[trk])
          STEP_HOLD: begin
            if (start[trk]) begin
              if (!devmem_q[trk]) step_q[trk] <= STEP_CPL;
              else if (device_q[trk]) step_q[trk] <= STEP_SS_SEND;
              else if (write_q[trk]) step_q[trk] <= STEP_WR_SEND;
              else step_q[trk] <= STEP_RD_SEND;
            end
          end
          STEP_SS_SEND: begin
            if (ss_sent[trk]) step_q[trk] <= STEP_SS_WAIT;
          end
          STEP_SS_WAIT: begin
            if (ss_answer[trk]) begin
              locked_q[trk] <= write_q[trk] && answer_locked;
              lock_q[trk]   <= answer_lock;
              if (answer_m_data) step_q[trk] <= STEP_FILL;
              else if (write_q[trk]) step_q[trk] <= STEP_WR_SEND;
              else step_q[trk] <= STEP_RD_SEND;
            end
          end
          STEP_RD_SEND: begin
            if (rd_sent[trk]) step_q[trk] <= STEP_FILL;
          end
          STEP_FILL: begin
            if (filled[trk]) begin
              log_q[trk]  <= fill_hbm_poison;
              step_q[trk] <= write_q[trk] ? STEP_WR_SEND : STEP_CPL;
            end
          end
          STEP_WR_SEND: begin
            if (wr_sent[trk]) step_q[trk] <= STEP_WR_WAIT;
          end
          STEP_WR_WAIT: begin
            if (wr_answer[trk]) begin
              error_q[trk] <= wr_answer_error;
              log_q[trk]   <= wr_answer_error;
              step_q[trk]  <= locked_q[trk] ? STEP_UNLOCK : STEP_CPL;
            end
          end
          STEP_UNLOCK: begin
            if (unlock_sent[trk]) begin
              locked_q[trk] <= 1'b0;
              step_q[trk]   <= STEP_CPL;
            end
          end
          STEP_CPL: begin
            if (rd_cpl_sent[trk] || wr_cpl_sent[trk]) step_q[trk] <= STEP_CPL_OUT;
          end
          STEP_CPL_OUT: begin
            if (rd_retry[trk]) step_q[trk] <= STEP_CPL;
            if (retired[trk]) begin
              step_q[trk] <= STEP_FREE;
              busy_q[trk] <= 1'b0;
              tail_q[trk] <= 1'b0;
              wait_q[trk] <= 1'b1;
            end
          end
          default: ;
        endcase
      end else begin
        // A free tracker waits, so the one taken next holds until its link is made
        wait_q[trk] <= 1'b1;
      end
    end
  end

  // FLIP VIEW
  trk_vec_t rd_busy;
  trk_vec_t wr_busy;

  assign rd_busy   = busy_q & ~write_q & ~shown_q;
  assign wr_busy   = busy_q & write_q & ~shown_q;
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
      lock_step[trk] = (step_q[trk] inside {STEP_FILL, STEP_WR_SEND, STEP_WR_WAIT, STEP_UNLOCK});
    end
  end

  // Tracker allocation, checked further in the allocator
  `HDC_ASSERT_NEVER(alloc_busy_a, |((rd_alloc | wr_alloc) & busy_q))
  `HDC_ASSERT_NEVER(link_ahead_twice_a, !$onehot0(link_rd_hit) || !$onehot0(link_wr_hit))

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

  // A line lock is held by a write alone, from its self-snoop answer until the unlock
  // that follows its HBM answer, and is given back before the write completes.
  `HDC_ASSERT_NEVER(lock_read_a, |(locked_q & ~write_q))
  `HDC_ASSERT_NEVER(lock_step_a, |(locked_q & ~lock_step))
  `HDC_ASSERT_NEVER(cpl_locked_a, |(wr_cpl_sent & locked_q))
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
  `HDC_COVER(same_cycle_line_c, rd_accept && wr_accept && same_line)
  `HDC_COVER(read_error_logged_c, |(logged & ~write_q))
`endif

  `HDC_ASSERT_INIT(trackers_a, TRACKERS >= 4 && TRACKERS <= MAX_HM_TRACKERS && TRACKERS % 4 == 0)
  `HDC_ASSERT_INIT(banks_a, BANKS == (1 << BANK_BITS) && BANKS <= MAX_BANKS)

endmodule
