// Flip sequencer: one flip at a time through Hold, Drain, Flush, Own and Switch.

`include "hdc_assert.svh"

module hdc_flip_seq
  import hdc_pkg::*;
  import hdc_flip_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,

    // Head of the flip command queue
    input  logic      head_valid_i,
    input  flip_cmd_t head_i,
    output logic      running_o,
    output logic      done_o,

    // Hold and drain at the ports
    output logic                                 hold_valid_o,
    output page_addr_t                           hold_page_o,
    input  logic       [PORTS-1:0][RD_SLOTS-1:0] port_rd_busy_i,
    input  logic       [PORTS-1:0][WR_SLOTS-1:0] port_wr_busy_i,

    // Host memory engine
    output logic                       hm_flip_active_o,
    input  logic [MAX_HM_TRACKERS-1:0] hm_rd_busy_i,
    input  logic [MAX_HM_TRACKERS-1:0] hm_wr_busy_i,

    // Flush and Own passes through the maintenance engine
    output logic                        flip_pass_valid_o,
    input  logic                        flip_pass_ready_i,
    output flip_pass_t                  flip_pass_o,
    input  logic                        flip_pass_done_i,
    input  vb_view_t   [VB_ENTRIES-1:0] vb_view_i,

    // Bias cache
    output flip_cache_req_t cache_o,
    input  flip_cache_rsp_t cache_i,

    // Table write
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i
);

  localparam int unsigned SETTLE_CYCLES = 3;  // hold to every port, victim view after a pass
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned GRANULE_W = $clog2(GRANULES);

  flip_state_e                                     state_q;
  flip_state_e                                     state_d;
  flip_cmd_t                                       cmd_q;
  logic        [       SETTLE_W-1:0]               settle_q;
  logic                                            settled;
  logic                                            in_window;
  page_addr_t                                      head_index;
  page_addr_t                                      page_index_q;
  logic        [          PORTS-1:0][RD_SLOTS-1:0] drain_rd_q;
  logic        [          PORTS-1:0][WR_SLOTS-1:0] drain_wr_q;
  logic        [MAX_HM_TRACKERS-1:0]               own_rd_q;  // host reads accepted before Hold
  logic        [MAX_HM_TRACKERS-1:0]               switch_rd_q;  // host accesses under the old bit
  logic        [MAX_HM_TRACKERS-1:0]               switch_wr_q;
  logic                                            drained;
  logic                                            own_reads_done;
  logic                                            switch_accesses_done;
  logic        [     VB_ENTRIES-1:0]               victim_match;
  logic                                            victim_match_q;
  table_word_t                                     word_q;
  logic                                            pin_q;
  logic                                            write_valid_q;
  logic                                            write_acked_q;
  logic                                            hold_q;
  logic                                            snapshot;

  // WINDOW AND TABLE POSITION
  logic        [      PAGE_ADDR_W:0]               head_from_base;
  logic        [      PAGE_ADDR_W:0]               head_from_limit;

  assign head_from_base = page_offset(head_i.page, csr_i.devmem_base);
  assign head_from_limit = page_offset(head_i.page, csr_i.devmem_limit[PAGE_ADDR_W-1:0]);
  assign in_window = head_from_base[PAGE_ADDR_W] &&
      (csr_i.devmem_limit[PAGE_ADDR_W] || !head_from_limit[PAGE_ADDR_W]);
  assign head_index = head_from_base[PAGE_ADDR_W-1:0];

  // STEP CONDITIONS
  assign settled = (settle_q == SETTLE_W'(SETTLE_CYCLES));
  assign snapshot = (state_q == FLIP_HOLD) && settled;
  assign drained = !(|(drain_rd_q & port_rd_busy_i)) && !(|(drain_wr_q & port_wr_busy_i));
  assign own_reads_done = !(|(own_rd_q & hm_rd_busy_i));
  assign switch_accesses_done = !(|(switch_rd_q & hm_rd_busy_i)) &&
                                !(|(switch_wr_q & hm_wr_busy_i));

  for (genvar entry = 0; entry < VB_ENTRIES; entry++) begin : gen_victim_match
    assign victim_match[entry] = vb_view_i[entry].valid &&
        (vb_view_i[entry].addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W] == cmd_q.page);
  end

  // STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FLIP_IDLE: begin
        if (head_valid_i) state_d = in_window ? FLIP_HOLD : FLIP_DONE;
      end
      FLIP_HOLD: begin
        if (settled) state_d = FLIP_DRAIN;
      end
      FLIP_DRAIN: begin
        if (drained) state_d = FLIP_FLUSH;
      end
      FLIP_FLUSH: begin
        if (flip_pass_ready_i) state_d = FLIP_FLUSH_WAIT;
      end
      FLIP_FLUSH_WAIT: begin
        if (flip_pass_done_i) state_d = FLIP_VICTIMS;
      end
      FLIP_VICTIMS: begin
        if (settled && !victim_match_q) begin
          state_d = (cmd_q.to == BIAS_DEVICE) ? FLIP_OWN_READS : FLIP_FETCH;
        end
      end
      FLIP_OWN_READS: begin
        if (own_reads_done) state_d = FLIP_OWN;
      end
      FLIP_OWN: begin
        if (flip_pass_ready_i) state_d = FLIP_OWN_WAIT;
      end
      FLIP_OWN_WAIT: begin
        if (flip_pass_done_i) state_d = FLIP_FETCH;
      end
      FLIP_FETCH: begin
        if (cache_i.fetch_accept) state_d = FLIP_FETCH_WAIT;
      end
      FLIP_FETCH_WAIT: begin
        if (cache_i.fetch_done) state_d = FLIP_UPDATE;
      end
      FLIP_UPDATE: begin
        if (cache_i.update_done) state_d = FLIP_SWITCH_WAIT;
      end
      FLIP_SWITCH_WAIT: begin
        if (write_acked_q && switch_accesses_done) state_d = FLIP_DONE;
      end
      FLIP_DONE: begin
        state_d = FLIP_IDLE;
      end
      default: state_d = FLIP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FLIP_IDLE;
      cmd_q <= '0;
      page_index_q <= '0;
      settle_q <= '0;
      hold_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == FLIP_IDLE) && head_valid_i) begin
        cmd_q <= head_i;
        page_index_q <= head_index;
      end
      if (state_d != state_q) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + SETTLE_W'(1);
      end
      if (state_d == FLIP_HOLD) begin
        hold_q <= 1'b1;
      end else if (state_d == FLIP_DONE) begin
        hold_q <= 1'b0;
      end
    end
  end

  // SNAPSHOTS
  // Each snapshot bit clears for good the first cycle its slot or tracker is idle, so a slot
  // that is freed and used again is not waited for twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rd_q <= '0;
      drain_wr_q <= '0;
      own_rd_q <= '0;
      switch_rd_q <= '0;
      switch_wr_q <= '0;
      victim_match_q <= 1'b0;
    end else begin
      victim_match_q <= |victim_match;
      if (snapshot) begin
        drain_rd_q <= port_rd_busy_i;
        drain_wr_q <= port_wr_busy_i;
        own_rd_q   <= hm_rd_busy_i;
      end else begin
        drain_rd_q <= drain_rd_q & port_rd_busy_i;
        drain_wr_q <= drain_wr_q & port_wr_busy_i;
        own_rd_q   <= own_rd_q & hm_rd_busy_i;
      end
      if (cache_i.update_done) begin
        switch_rd_q <= hm_rd_busy_i;
        switch_wr_q <= hm_wr_busy_i;
      end else begin
        switch_rd_q <= switch_rd_q & hm_rd_busy_i;
        switch_wr_q <= switch_wr_q & hm_wr_busy_i;
      end
    end
  end

  // NEW WORD AND TABLE WRITE
  table_word_t new_word;

  always_comb begin
    new_word = cache_i.fetch_word;
    new_word[page_index_q[TABLE_BIT_W-1:0]] = cmd_q.to;
  end

  // The table address is registered so that the sum stays off the device memory interface's
  // input. The page is fixed from the start of the flip, long before the write goes out.
  line_addr_t write_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else begin
      write_addr_q <= line_addr_t'(lookahead_sum(
          SUM_W'(csr_i.bias_table_base),
          SUM_W'(page_index_q[PAGE_ADDR_W-1:TABLE_BIT_W+GRANULE_W]),
          1'b0
      ));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      pin_q <= 1'b0;
      write_valid_q <= 1'b0;
      write_acked_q <= 1'b0;
    end else begin
      if ((state_q == FLIP_FETCH_WAIT) && cache_i.fetch_done) begin
        word_q <= new_word;
      end
      if (cache_i.update_done) begin
        pin_q <= 1'b1;
        write_valid_q <= 1'b1;
        write_acked_q <= 1'b0;
      end else begin
        if (hbm_wr_valid_o && hbm_wr_ready_i) begin
          write_valid_q <= 1'b0;
        end
        if (hbm_wr_rsp_valid_i) begin
          pin_q <= 1'b0;
          write_acked_q <= 1'b1;
        end
      end
    end
  end

  assign hbm_wr_valid_o = write_valid_q;
  assign hbm_wr_o.id = '0;
  assign hbm_wr_o.addr = write_addr_q;
  assign hbm_wr_o.poison = 1'b0;
  assign hbm_wr_o.mask = line_mask_t'(8'hff) << {page_index_q[TABLE_BIT_W+:GRANULE_W], 3'd0};
  assign hbm_wr_o.data = {GRANULES{word_q}};

  logic unused_csr;
  assign unused_csr = ^{csr_i.scrub_interval, csr_i.scrub_en};

  // OUTPUTS
  assign running_o = (state_q != FLIP_IDLE);
  assign done_o = (state_q == FLIP_DONE);
  assign hold_valid_o = hold_q;
  assign hold_page_o = cmd_q.page;
  assign hm_flip_active_o = hold_q;

  assign flip_pass_valid_o = (state_q == FLIP_FLUSH) || (state_q == FLIP_OWN);
  assign flip_pass_o.step = (state_q == FLIP_OWN) ? FLIP_STEP_OWN : FLIP_STEP_FLUSH;
  assign flip_pass_o.page = cmd_q.page;

  assign cache_o.fetch = (state_q == FLIP_FETCH);
  assign cache_o.update = (state_q == FLIP_UPDATE);
  assign cache_o.pin = pin_q;
  assign cache_o.page = cmd_q.page;
  assign cache_o.word_index = page_index_q[PAGE_ADDR_W-1:TABLE_BIT_W];
  assign cache_o.word = word_q;

  // CHECKS
`ifndef SYNTHESIS
  function automatic logic step_allowed(flip_state_e from, flip_state_e to);
    unique case (from)
      FLIP_IDLE:        return (to == FLIP_HOLD) || (to == FLIP_DONE);
      FLIP_HOLD:        return to == FLIP_DRAIN;
      FLIP_DRAIN:       return to == FLIP_FLUSH;
      FLIP_FLUSH:       return to == FLIP_FLUSH_WAIT;
      FLIP_FLUSH_WAIT:  return to == FLIP_VICTIMS;
      FLIP_VICTIMS:     return (to == FLIP_OWN_READS) || (to == FLIP_FETCH);
      FLIP_OWN_READS:   return to == FLIP_OWN;
      FLIP_OWN:         return to == FLIP_OWN_WAIT;
      FLIP_OWN_WAIT:    return to == FLIP_FETCH;
      FLIP_FETCH:       return to == FLIP_FETCH_WAIT;
      FLIP_FETCH_WAIT:  return to == FLIP_UPDATE;
      FLIP_UPDATE:      return to == FLIP_SWITCH_WAIT;
      FLIP_SWITCH_WAIT: return to == FLIP_DONE;
      FLIP_DONE:        return to == FLIP_IDLE;
      default:          return 1'b0;
    endcase
  endfunction

  `HDC_ASSERT(step_order_a, (state_q != $past(state_q)) |-> step_allowed($past(state_q), state_q))
  `HDC_ASSERT(own_to_device_a, (state_q == FLIP_OWN_READS) |-> (cmd_q.to == BIAS_DEVICE))
  `HDC_ASSERT(switch_entry_a, ((state_q == FLIP_FETCH) && ($past(state_q)
                              != FLIP_FETCH)) |-> ($past(state_q)
                              == ((cmd_q.to == BIAS_DEVICE) ? FLIP_OWN_WAIT : FLIP_VICTIMS)))
  `HDC_ASSERT(one_flip_a, running_o |-> head_valid_i)
  `HDC_ASSERT(head_steady_a, (running_o && $past(running_o) && !$past(done_o)) |-> $stable(head_i))
  `HDC_ASSERT(hold_span_a, hold_valid_o == ((state_q != FLIP_IDLE) && (state_q != FLIP_DONE)))
  `HDC_ASSERT(hold_page_steady_a, (hold_valid_o && $past(hold_valid_o)) |-> $stable(hold_page_o))
  `HDC_ASSERT(hold_released_a, (state_q == FLIP_DONE) |-> !hold_valid_o)
  `HDC_ASSERT(drain_held_a, (state_q == FLIP_DRAIN) |-> hold_valid_o)
  `HDC_ASSERT_STABLE(pass_stable_a, flip_pass_valid_o, flip_pass_ready_i, flip_pass_o)
  `HDC_ASSERT_NEVER(
      pass_done_idle_a,
      flip_pass_done_i && !((state_q == FLIP_FLUSH_WAIT) || (state_q == FLIP_OWN_WAIT)))
  `HDC_ASSERT_NEVER(update_unasked_a, cache_i.update_done && (state_q != FLIP_UPDATE))
  `HDC_ASSERT_NEVER(fetch_unasked_a, cache_i.fetch_done && (state_q != FLIP_FETCH_WAIT))
  `HDC_ASSERT_STABLE(write_stable_a, hbm_wr_valid_o, hbm_wr_ready_i, hbm_wr_o)
  `HDC_ASSERT_NEVER(write_rsp_unasked_a, hbm_wr_rsp_valid_i && (!pin_q || write_valid_q))
  `HDC_ASSERT(pin_span_a, pin_q |-> (state_q == FLIP_SWITCH_WAIT))
  `HDC_ASSERT(
      head_math_a,
      head_valid_i |-> ((head_index == head_i.page - csr_i.devmem_base) && (in_window == ((head_i.page >= csr_i.devmem_base) && ({1'b0, head_i.page} < csr_i.devmem_limit)))))
  `HDC_ASSERT(write_after_change_a, hbm_wr_valid_o |-> pin_q)
  `HDC_ASSERT(
      write_addr_a,
      hbm_wr_valid_o |-> (hbm_wr_o.addr == csr_i.bias_table_base + line_addr_t'(page_index_q[PAGE_ADDR_W-1:TABLE_BIT_W+GRANULE_W])))
  `HDC_ASSERT_KNOWN(outputs_known_a, {hold_valid_o, flip_pass_valid_o, hbm_wr_valid_o, done_o})

  `HDC_COVER(to_device_done_c, done_o && (cmd_q.to == BIAS_DEVICE))
  `HDC_COVER(outside_window_c, (state_q == FLIP_IDLE) && head_valid_i && !in_window)
  `HDC_COVER(drain_waits_c, (state_q == FLIP_DRAIN) && !drained)
  `HDC_COVER(victims_wait_c, (state_q == FLIP_VICTIMS) && settled && victim_match_q)
  `HDC_COVER(switch_waits_host_c,
             (state_q == FLIP_SWITCH_WAIT) && write_acked_q && !switch_accesses_done)
`endif

endmodule
