// Accelerator port ingress: AXI4 slave, bursts split into line operations.

`include "hdc_assert.svh"

module hdc_ingress
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned PORT = 0,
    localparam int unsigned DATA_W = CFG.port_data_bits,
    localparam int unsigned STRB_W = CFG.port_data_bits / 8,
    localparam int unsigned USER_W = CFG.port_data_bits / 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // tag initialization done; no ready before
    input logic contain_i, // fatal containment: every datum leaves poisoned

    // AXI4 slave
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awlock_i,
    input  logic [           3:0] awcache_i,
    input  logic [           2:0] awprot_i,
    input  logic [           3:0] awqos_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    input  logic [    DATA_W-1:0] wdata_i,
    input  logic [    STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic [    USER_W-1:0] wuser_i,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    output logic [  AXI_ID_W-1:0] bid_o,
    output logic [           1:0] bresp_o,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arlock_i,
    input  logic [           3:0] arcache_i,
    input  logic [           2:0] arprot_i,
    input  logic [           3:0] arqos_i,
    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic [  AXI_ID_W-1:0] rid_o,
    output logic [    DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic [    USER_W-1:0] ruser_o,

    // Line operations to the crossbar, which takes one every cycle
    output logic      req_valid_o,
    output line_req_t req_o,

    // Read data and write completions from the banks, always accepted, and
    // the crossbar's pick a cycle ahead of them
    input logic      rsp_valid_i,
    input port_rsp_t rsp_i,
    input logic      rsp_pick_valid_i,
    input port_rsp_t rsp_pick_i,

    // Write data pulls from the banks
    input  logic     pull_valid_i,
    output logic     pull_ready_o,
    input  wr_pull_t pull_i,
    output logic     wdata_valid_o,
    input  logic     wdata_ready_i,
    output wr_data_t wdata_o,

    // Flip hold and drain
    input  logic                      hold_valid_i,  // issue no line of the page
    input  page_addr_t                hold_page_i,
    output logic       [RD_SLOTS-1:0] rd_busy_o,     // line read of the page issued, no data yet
    output logic       [WR_SLOTS-1:0] wr_busy_o,     // line write of the page issued, not performed

    output err_event_t err_o
);

  import hdc_ingress_pkg::*;

  localparam int unsigned ROB_SLOTS = CFG.rob_entries;
  localparam int unsigned WLB_SLOTS = CFG.wlb_entries;
  localparam int unsigned BURSTS = CFG.wlb_entries;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned ROB_W = $clog2(ROB_SLOTS);
  localparam int unsigned WLB_W = $clog2(WLB_SLOTS);

  // Exclusive accesses are served as normal ones and answered OKAY, which AXI
  // reads as an exclusive failure. Protection and QoS carry no meaning here.
  logic unused_inputs;
  assign unused_inputs = ^{awlock_i, awcache_i, awprot_i, awqos_i, arlock_i, arcache_i[1:0], arprot_i, arqos_i};

  // READ SPLIT
  logic       rd_valid;
  line_addr_t rd_line;
  axi_id_t    rd_id;
  logic       rd_alloc;
  beat_plan_t rd_plan;
  logic       rd_take;
  logic       rd_held;
  line_span_t rd_span;
  logic       rd_span_wide;
  logic       next_held;
  line_span_t next_span;
  logic       next_span_wide;
  logic       ar_load_burst;
  logic       ar_load_next;
  logic       ar_promote;

  hdc_ingress_ar u_ar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .arvalid_i       (arvalid_i),
      .arready_o       (arready_o),
      .arid_i          (arid_i),
      .araddr_i        (araddr_i),
      .arlen_i         (arlen_i),
      .arsize_i        (arsize_i),
      .arburst_i       (arburst_i),
      .arcache_i       (arcache_i[3:2]),
      .op_valid_o      (rd_valid),
      .op_line_o       (rd_line),
      .op_id_o         (rd_id),
      .op_alloc_o      (rd_alloc),
      .op_plan_o       (rd_plan),
      .op_take_i       (rd_take),
      .held_o          (rd_held),
      .held_span_o     (rd_span),
      .held_span_wide_o(rd_span_wide),
      .next_held_o     (next_held),
      .next_span_o     (next_span),
      .next_span_wide_o(next_span_wide),
      .load_burst_o    (ar_load_burst),
      .load_next_o     (ar_load_next),
      .promote_o       (ar_promote)
  );

  // WRITE SPLIT
  logic                     entry_free;
  logic       [BURST_W-1:0] entry;
  logic                     entry_take;
  logic                     open_valid;
  line_addr_t               open_line;
  axi_id_t                  open_id;
  logic       [BURST_W-1:0] open_entry;
  beat_plan_t               open_plan;
  logic                     open_take;
  logic                     split_valid;
  logic       [BURST_W-1:0] split_entry;
  line_span_t               split_span;
  logic                     split_span_wide;
  logic                     aw_accept;
  page_addr_t               accept_page;

  hdc_ingress_aw #(
      .BURSTS(BURSTS)
  ) u_aw (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .awvalid_i        (awvalid_i),
      .awready_o        (awready_o),
      .awid_i           (awid_i),
      .awaddr_i         (awaddr_i),
      .awlen_i          (awlen_i),
      .awsize_i         (awsize_i),
      .awburst_i        (awburst_i),
      .entry_free_i     (entry_free),
      .entry_i          (entry),
      .entry_take_o     (entry_take),
      .op_valid_o       (open_valid),
      .op_line_o        (open_line),
      .op_id_o          (open_id),
      .op_entry_o       (open_entry),
      .op_plan_o        (open_plan),
      .op_take_i        (open_take),
      .split_valid_o    (split_valid),
      .split_entry_o    (split_entry),
      .split_span_o     (split_span),
      .split_span_wide_o(split_span_wide),
      .accept_o         (aw_accept),
      .accept_page_o    (accept_page)
  );

  // WRITE LINE BUFFER
  logic                       raw_slot_hit;
  logic                       issue_valid;
  logic       [    WLB_W-1:0] issue_slot;
  line_addr_t                 issue_line;
  axi_id_t                    issue_id;
  logic                       issue_partial;
  logic       [  BURST_W-1:0] issue_entry;
  logic                       wr_take;
  logic       [   BURSTS-1:0] older;
  logic                       write_done;
  logic                       line_done;
  logic       [  BURST_W-1:0] line_done_entry;
  err_event_t                 wlb_err;
  err_event_t                 poison_event;
  logic                       poison_room;

  page_addr_t [WLB_SLOTS-1:0] wlb_page;

  assign write_done = rsp_valid_i && (rsp_i.kind == PRSP_WRITE);

  hdc_wlb #(
      .PORT  (PORT),
      .DATA_W(DATA_W),
      .SLOTS (WLB_SLOTS),
      .BURSTS(BURSTS)
  ) u_wlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .wvalid_i         (wvalid_i),
      .wready_o         (wready_o),
      .wdata_i          (wdata_i),
      .wstrb_i          (wstrb_i),
      .wlast_i          (wlast_i),
      .wuser_i          (wuser_i),
      .open_valid_i     (open_valid),
      .open_line_i      (open_line),
      .open_id_i        (open_id),
      .open_entry_i     (open_entry),
      .open_plan_i      (open_plan),
      .open_take_o      (open_take),
      .check_line_i     (rd_line),
      .check_older_i    (older),
      .check_hit_o      (raw_slot_hit),
      .issue_valid_o    (issue_valid),
      .issue_slot_o     (issue_slot),
      .issue_line_o     (issue_line),
      .issue_id_o       (issue_id),
      .issue_partial_o  (issue_partial),
      .issue_entry_o    (issue_entry),
      .issue_take_i     (wr_take),
      .slot_page_o      (wlb_page),
      .done_i           (write_done),
      .done_slot_i      (rsp_i.slot[WLB_W-1:0]),
      .line_done_o      (line_done),
      .line_done_entry_o(line_done_entry),
      .pull_valid_i     (pull_valid_i),
      .pull_ready_o     (pull_ready_o),
      .pull_i           (pull_i),
      .wdata_valid_o    (wdata_valid_o),
      .wdata_ready_i    (wdata_ready_i),
      .wdata_o          (wdata_o),
      .err_o            (wlb_err),
      .poison_o         (poison_event),
      .poison_room_i    (poison_room)
  );

  // B CHANNEL
  logic [BURSTS-1:0] burst_busy;

  hdc_ingress_b #(
      .BURSTS(BURSTS),
      .LINES (WLB_SLOTS)
  ) u_b (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_free_o     (entry_free),
      .entry_o          (entry),
      .entry_take_i     (entry_take),
      .entry_id_i       (awid_i),
      .busy_o           (burst_busy),
      .line_open_i      (open_take),
      .line_open_entry_i(open_entry),
      .line_open_last_i (open_plan.last),
      .line_done_i      (line_done),
      .line_done_entry_i(line_done_entry),
      .bvalid_o         (bvalid_o),
      .bready_i         (bready_i),
      .bid_o            (bid_o),
      .bresp_o          (bresp_o)
  );

  // REORDER BUFFER AND R CHANNEL
  logic                       rob_free;
  logic       [    ROB_W-1:0] rob_slot;
  logic                       war_hit;
  logic                       read_fill;
  logic                       read_pick;
  err_event_t                 rob_err;

  page_addr_t [ROB_SLOTS-1:0] rob_page;

  assign read_fill = rsp_valid_i && (rsp_i.kind == PRSP_READ);
  assign read_pick = rsp_pick_valid_i && (rsp_pick_i.kind == PRSP_READ);

  hdc_rob #(
      .PORT  (PORT),
      .DATA_W(DATA_W),
      .SLOTS (ROB_SLOTS)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .contain_i     (contain_i),
      .slot_free_o   (rob_free),
      .slot_o        (rob_slot),
      .open_i        (rd_take),
      .open_line_i   (rd_line),
      .open_id_i     (rd_id),
      .open_plan_i   (rd_plan),
      .check_line_i  (issue_line),
      .check_hit_o   (war_hit),
      .slot_page_o   (rob_page),
      .fill_i        (read_fill),
      .fill_slot_i   (rsp_i.slot[ROB_W-1:0]),
      .fill_poison_i (rsp_i.poison),
      .fill_data_i   (rsp_i.data),
      .early_i       (read_pick),
      .early_slot_i  (rsp_pick_i.slot[ROB_W-1:0]),
      .early_poison_i(rsp_pick_i.poison),
      .early_data_i  (rsp_pick_i.data),
      .rvalid_o      (rvalid_o),
      .rready_i      (rready_i),
      .rid_o         (rid_o),
      .rdata_o       (rdata_o),
      .rresp_o       (rresp_o),
      .rlast_o       (rlast_o),
      .ruser_o       (ruser_o),
      .err_o         (rob_err)
  );

  // ORDER OF READS AND WRITES
  // Line operations of one line are performed in AR and AW handshake order,
  // and a write accepted in the same cycle as a read goes first. older_q marks
  // the write bursts accepted no later than the read burst being split, and
  // next_older_q those of the read burst waiting behind it.
  logic [BURSTS-1:0] older_q;
  logic [BURSTS-1:0] next_older_q;
  logic [BURSTS-1:0] taken;
  logic              raw_span_hit;
  logic              war_span_hit;
  logic              rd_ready;
  logic              wr_ready;

  assign taken = entry_take ? (BURSTS'(1) << entry) : '0;
  assign older = older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q      <= '0;
      next_older_q <= '0;
    end else begin
      if (ar_load_burst) begin
        older_q <= burst_busy | taken;
      end else if (ar_promote) begin
        older_q <= next_older_q & ~taken;
      end else begin
        older_q <= older_q & ~taken;
      end
      if (ar_load_next) begin
        next_older_q <= burst_busy | taken;
      end else begin
        next_older_q <= next_older_q & ~taken;
      end
    end
  end

  // A read waits for older writes of its line, including lines of a burst
  // still being split. The lines of a write burst are known from the second
  // cycle after its handshake, and before that the read waits for any write
  // burst of its page, so such a read loses a cycle or two. A read is never
  // issued in its own handshake cycle, so a write accepted with it is already
  // in the write split or the write line buffer.
  page_addr_t rd_page;
  page_addr_t issue_page;
  logic       split_line_hit;
  logic       held_line_hit;
  logic       next_line_hit;

  assign rd_page = rd_line[LINE_ADDR_W-1:PAGE_LINES_W];
  assign issue_page = issue_line[LINE_ADDR_W-1:PAGE_LINES_W];
  assign split_line_hit = split_span_wide ? (split_span.page == rd_page) : span_hit(
      split_span, rd_line
  );
  assign raw_span_hit = split_valid && older[split_entry] && split_line_hit;

  // A write waits for issued reads of its line and for an older read burst
  // that can still touch the line. Issued reads are always older, because a
  // younger read would still be waiting for this write.
  assign held_line_hit = rd_span_wide ? (rd_span.page == issue_page) : span_hit(
      rd_span, issue_line
  );
  assign next_line_hit = next_span_wide ? (next_span.page == issue_page) : span_hit(
      next_span, issue_line
  );
  assign war_span_hit = (rd_held && !older_q[issue_entry] && held_line_hit) ||
                        (next_held && !next_older_q[issue_entry] && next_line_hit);

  // FLIP HOLD
  // The page is compared at the line operation about to issue, so a burst accepted before
  // the hold stops at its first line of the page and everything behind it waits.
  logic rd_hold;
  logic wr_hold;

  assign rd_hold  = hold_valid_i && (rd_line[LINE_ADDR_W-1:PAGE_LINES_W] == hold_page_i);
  assign wr_hold  = hold_valid_i && (issue_line[LINE_ADDR_W-1:PAGE_LINES_W] == hold_page_i);

  assign rd_ready = rd_valid && rob_free && !raw_slot_hit && !raw_span_hit && !rd_hold;
  assign wr_ready = issue_valid && !war_hit && !war_span_hit && !wr_hold;

  // LINE OPERATION OUTPUT
  // Reads and writes take turns when both are ready. The crossbar queues
  // every operation by bank, so the output register needs no ready. The write
  // side looks at no read check of this cycle, so that its take starts from
  // flops: it goes when it has the turn, when no read is offered, or when the
  // offered read failed its checks in the previous cycle. The last case lets
  // a write go ahead of a read that waits for it. A read that has just become
  // ready can lose one cycle to it.
  logic      rd_blocked_q;
  logic      prefer_write_q;
  logic      push;
  line_req_t push_req;
  logic      out_valid_q;
  line_req_t out_q;

  assign wr_take = wr_ready && (prefer_write_q || !rd_valid || rd_blocked_q);
  assign rd_take = rd_ready && !wr_take;
  assign push    = rd_take || wr_take;

  // The slot field of the other kind is zero, as the crossbar's queues
  // rebuild it
  always_comb begin
    push_req.port    = PORT_W'(PORT);
    push_req.rob     = '0;
    push_req.wslot   = '0;
    push_req.alloc   = 1'b1;
    push_req.partial = 1'b0;
    if (wr_take) begin
      push_req.id      = issue_id;
      push_req.op      = LOP_WRITE;
      push_req.wslot   = issue_slot;
      push_req.partial = issue_partial;
      push_req.addr    = issue_line;
    end else begin
      push_req.id    = rd_id;
      push_req.op    = LOP_READ;
      push_req.rob   = rob_slot;
      push_req.alloc = rd_alloc;
      push_req.addr  = rd_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      prefer_write_q <= 1'b0;
      rd_blocked_q   <= 1'b0;
      out_q          <= '0;
    end else begin
      // The payload register loads without the late push strobe, which only
      // reaches the valid bit
      out_valid_q <= push;
      out_q       <= push_req;
      if (rd_valid && issue_valid && push) begin
        prefer_write_q <= rd_take;
      end
      rd_blocked_q <= rd_valid && !rd_ready;
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_o = out_q;

  // ISSUED OPERATIONS
  // The flip sequencer sees only the slots on the hold page, so its drain
  // waits for no other page.
  logic [ROB_SLOTS-1:0] rd_issued_busy;
  logic [ROB_SLOTS-1:0] rd_drain;
  logic [WLB_SLOTS-1:0] wr_issued_busy;
  logic [WLB_SLOTS-1:0] wr_drain;

  hdc_ingress_drain #(
      .RD_COUNT(ROB_SLOTS),
      .WR_COUNT(WLB_SLOTS)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hold_page_i    (hold_page_i),
      .rd_issue_i     (rd_take),
      .rd_issue_slot_i(rob_slot),
      .rd_issue_page_i(rd_page),
      .rd_done_i      (read_fill),
      .rd_done_slot_i (rsp_i.slot[ROB_W-1:0]),
      .rd_slot_page_i (rob_page),
      .rd_busy_o      (rd_issued_busy),
      .rd_drain_o     (rd_drain),
      .wr_issue_i     (wr_take),
      .wr_issue_slot_i(issue_slot),
      .wr_done_i      (write_done),
      .wr_done_slot_i (rsp_i.slot[WLB_W-1:0]),
      .wr_slot_page_i (wlb_page),
      .wr_busy_o      (wr_issued_busy),
      .wr_drain_o     (wr_drain)
  );

  assign rd_busy_o = RD_SLOTS'(rd_drain);
  assign wr_busy_o = WR_SLOTS'(wr_drain);

  // ERROR EVENTS
  // Each source has a short queue, and one event leaves per cycle with the
  // sources taking turns. An event that finds its queue full is dropped, except
  // that an uncorrectable one replaces the newest queued event. Poisoned-write
  // events are never dropped, because the write line buffer stops taking W beats
  // while their queue could not take one more.
  localparam int unsigned ERR_SOURCES = 3;  // reorder buffer, write line buffer, poison
  localparam int unsigned ERR_QUEUE = 2;  // events waiting per source
  localparam int unsigned POISON_SOURCE = 2;

  err_event_t [ERR_SOURCES-1:0]                source_event;
  err_event_t [ERR_SOURCES-1:0][ERR_QUEUE-1:0] err_queue_q;
  err_event_t [ERR_SOURCES-1:0][ERR_QUEUE-1:0] err_queue_d;
  err_event_t [ERR_SOURCES-1:0]                err_pending;
  logic       [ERR_SOURCES-1:0]                err_send;
  err_event_t                                  err_q;
  logic       [ERR_SOURCES-1:0]                turn_q;  // one-hot, first choice
  logic                                        err_placed;
  logic       [ERR_SOURCES-1:0]                pending_valid;
  logic       [ERR_SOURCES-1:0]                pending_first;
  logic       [ERR_SOURCES-1:0]                pending_any;
  err_event_t                                  err_next;

  assign source_event[0] = rob_err;
  assign source_event[1] = wlb_err;
  assign source_event[POISON_SOURCE] = poison_event;

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : gen_err_pending
    assign err_pending[source] = err_queue_q[source][0].valid ? err_queue_q[source][0] :
                                                                 source_event[source];
  end

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : gen_pending_valid
    assign pending_valid[source] = err_pending[source].valid;
  end

  // Round robin from turn_q: sources at or after the turn first, then the rest
  always_comb begin
    pending_first = '0;
    pending_any   = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (pending_valid[source]) begin
        pending_any = ERR_SOURCES'(1) << source;
      end
    end
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (pending_valid[source] && ((ERR_SOURCES'(1) << source) >= turn_q)) begin
        pending_first = ERR_SOURCES'(1) << source;
      end
    end
  end

  assign err_send = (|pending_first) ? pending_first : pending_any;

  always_comb begin
    err_next = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (err_send[source]) err_next = err_pending[source];
    end
  end

  // Room for one more poison event, counting the one that may arrive next cycle
  assign poison_room = !err_queue_q[POISON_SOURCE][ERR_QUEUE-1].valid &&
                       !(err_queue_q[POISON_SOURCE][ERR_QUEUE-2].valid &&
                         source_event[POISON_SOURCE].valid);

  always_comb begin
    err_queue_d = err_queue_q;
    err_placed  = 1'b0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      // Sent head leaves
      if (err_send[source] && err_queue_q[source][0].valid) begin
        for (int slot = 0; slot < ERR_QUEUE - 1; slot++) begin
          err_queue_d[source][slot] = err_queue_q[source][slot+1];
        end
        err_queue_d[source][ERR_QUEUE-1] = '0;
      end

      // New event, unless it went out directly
      err_placed = err_send[source] && !err_queue_q[source][0].valid;
      for (int slot = 0; slot < ERR_QUEUE; slot++) begin
        if (source_event[source].valid && !err_placed && !err_queue_d[source][slot].valid) begin
          err_queue_d[source][slot] = source_event[source];
          err_placed = 1'b1;
        end
      end
      if (source_event[source].valid && !err_placed &&
          (source_event[source].cls == ERR_UNCORRECTABLE)) begin
        err_queue_d[source][ERR_QUEUE-1] = source_event[source];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_queue_q <= '0;
      err_q       <= '0;
      turn_q      <= ERR_SOURCES'(1);
    end else begin
      err_queue_q <= err_queue_d;
      err_q <= err_next;
      if (|err_send) begin
        turn_q <= {err_send[ERR_SOURCES-2:0], err_send[ERR_SOURCES-1]};
      end
    end
  end

  assign err_o = err_q;

  // CHECKS
  `HDC_ASSERT(ar_size_a, (arvalid_i && arready_o) |-> (arsize_i <= 3'($clog2(STRB_W))))
  `HDC_ASSERT(aw_size_a, (awvalid_i && awready_o) |-> (awsize_i <= 3'($clog2(STRB_W))))
  `HDC_ASSERT_KNOWN(req_valid_known_a, req_valid_o)
  `HDC_ASSERT_KNOWN(r_valid_known_a, rvalid_o)
  `HDC_ASSERT_KNOWN(b_valid_known_a, bvalid_o)
  `HDC_ASSERT_KNOWN(wdata_valid_known_a, wdata_valid_o)
  `HDC_ASSERT(disabled_quiet_a, !enable_i |-> !(awready_o || wready_o || arready_o))
  `HDC_ASSERT(rsp_port_a, rsp_valid_i |-> (rsp_i.port == PORT_W'(PORT)))
  `HDC_ASSERT(rsp_pick_port_a, rsp_pick_valid_i |-> (rsp_pick_i.port == PORT_W'(PORT)))
  `HDC_ASSERT(rsp_after_pick_a, rsp_pick_valid_i |=> (rsp_valid_i && (rsp_i == $past(rsp_pick_i))))
  `HDC_ASSERT(one_side_a, !(rd_take && wr_take))
  `HDC_COVER(raw_wait_c, rd_valid && rob_free && (raw_slot_hit || raw_span_hit))
  `HDC_COVER(raw_same_cycle_c,
             ar_load_burst && aw_accept && (accept_page == araddr_i[ADDR_W-1:PAGE_OFFSET_W]))
  `HDC_COVER(war_next_wait_c,
             issue_valid && next_held && !next_older_q[issue_entry] && next_line_hit)
  `HDC_COVER(war_wait_c, issue_valid && war_hit)
  `HDC_COVER(war_span_wait_c, issue_valid && war_span_hit)
  `HDC_ASSERT(hold_read_a,
              (rd_take && hold_valid_i) |-> (rd_line[LINE_ADDR_W-1:PAGE_LINES_W] != hold_page_i))
  `HDC_ASSERT(hold_write_a,
              (wr_take && hold_valid_i) |-> (issue_line[LINE_ADDR_W-1:PAGE_LINES_W] != hold_page_i))
  `HDC_ASSERT(rd_drain_busy_a, (rd_drain & ~rd_issued_busy) == '0)
  `HDC_ASSERT(wr_drain_busy_a, (wr_drain & ~wr_issued_busy) == '0)
  `HDC_ASSERT_NEVER(
      poison_dropped_a,
      source_event[POISON_SOURCE].valid && err_queue_q[POISON_SOURCE][ERR_QUEUE-1].valid && !err_send[POISON_SOURCE])
  `HDC_ASSERT(err_send_onehot_a, $onehot0(err_send))
  `HDC_COVER(read_held_c, rd_valid && rd_hold)
  `HDC_COVER(write_held_c, issue_valid && wr_hold)
  `HDC_COVER(poison_stall_c, !poison_room)
  for (genvar source = 0; source < ERR_SOURCES; source++) begin : gen_err_checks
    `HDC_ASSERT_NEVER(err_queue_packed_a,
                      !err_queue_q[source][0].valid && err_queue_q[source][ERR_QUEUE-1].valid)
    `HDC_COVER(err_queue_full_c, err_queue_q[source][ERR_QUEUE-1].valid)
  end
  `HDC_ASSERT_INIT(port_a, PORT < CFG.ports)

endmodule
