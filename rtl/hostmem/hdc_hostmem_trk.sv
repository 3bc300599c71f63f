// One tracker of the host memory engine, which steps one host access through to its completion.

`include "hdc_assert.svh"

module hdc_hostmem_trk
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter int unsigned SLOT_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Access taken last cycle, with its link
    input logic                    rd_new_i,
    input logic                    wr_new_i,
    input logic                    rd_devmem_i,
    input logic                    wr_devmem_i,
    input logic                    rd_wait_i,
    input logic                    wr_wait_i,
    input logic       [SLOT_W-1:0] rd_on_i,
    input logic       [SLOT_W-1:0] wr_on_i,
    input line_addr_t              rd_addr_i,
    input line_addr_t              wr_addr_i,
    input hm_tag_t                 rd_tag_i,
    input hm_tag_t                 wr_tag_i,
    input logic                    linked_behind_i, // a new access of the line waits on this one

    // Events of this tracker
    input logic     wake_i,             // the access ahead is performed
    input logic     start_i,
    input logic     performing_i,
    input logic     bias_sent_i,
    input logic     bias_answer_i,
    input logic     bias_device_i,
    input logic     ss_sent_i,
    input logic     ss_answer_i,
    input logic     answer_m_data_i,
    input logic     answer_locked_i,
    input trk_idx_t answer_lock_i,
    input logic     rd_sent_i,
    input logic     filled_i,
    input logic     fill_hbm_poison_i,
    input logic     wr_sent_i,
    input logic     wr_answer_i,
    input logic     wr_answer_error_i,
    input logic     unlock_sent_i,
    input logic     cpl_sent_i,
    input logic     presented_i,
    input logic     logged_i,
    input logic     retry_i,
    input logic     retired_i,

    // State
    output hm_step_e step_o,
    output logic busy_o,
    output logic write_o,
    output logic devmem_o,  // inside the window
    output logic bias_pend_o,  // lookup not yet sent
    output logic bias_done_o,
    output logic device_o,
    output logic tail_o,  // youngest access of its line
    output logic wait_o,  // an older access of the line is not yet performed
    output logic [SLOT_W-1:0] wait_on_o,
    output logic done_o,  // performed
    output logic shown_o,  // completion presented
    output logic locked_o,
    output trk_idx_t lock_o,
    output logic error_o,
    output logic log_o,  // HBM error not yet logged
    output line_addr_t addr_o,
    output hm_tag_t tag_o
);

  // STEPS
  hm_step_e                step_q;
  logic                    busy_q;
  logic                    write_q;
  logic                    devmem_q;
  logic                    bias_pend_q;
  logic                    bias_done_q;
  logic                    device_q;
  logic                    tail_q;
  logic                    wait_q;
  logic       [SLOT_W-1:0] wait_on_q;
  logic                    done_q;
  logic                    shown_q;
  logic                    locked_q;
  trk_idx_t                lock_q;
  logic                    error_q;
  logic                    log_q;
  line_addr_t              addr_q;
  hm_tag_t                 tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_FREE;
      busy_q <= 1'b0;
      write_q <= 1'b0;
      devmem_q <= 1'b0;
      bias_pend_q <= 1'b0;
      bias_done_q <= 1'b0;
      device_q <= 1'b0;
      tail_q <= 1'b0;
      wait_q <= 1'b1;
      wait_on_q <= '0;
      done_q <= 1'b0;
      shown_q <= 1'b0;
      locked_q <= 1'b0;
      lock_q <= '0;
      error_q <= 1'b0;
      log_q <= 1'b0;
      addr_q <= '0;
      tag_q <= '0;
    end else if (rd_new_i || wr_new_i) begin
      step_q <= STEP_HOLD;
      busy_q <= 1'b1;
      write_q <= wr_new_i;
      devmem_q <= wr_new_i ? wr_devmem_i : rd_devmem_i;
      bias_pend_q <= wr_new_i ? wr_devmem_i : rd_devmem_i;
      wait_q <= wr_new_i ? wr_wait_i : rd_wait_i;
      wait_on_q <= wr_new_i ? wr_on_i : rd_on_i;
      bias_done_q <= 1'b0;
      device_q <= 1'b0;
      done_q <= 1'b0;
      shown_q <= 1'b0;
      locked_q <= 1'b0;
      error_q <= 1'b0;
      log_q <= 1'b0;
      addr_q <= wr_new_i ? wr_addr_i : rd_addr_i;
      tag_q <= wr_new_i ? wr_tag_i : rd_tag_i;
      // A write taken with a read of its line is linked ahead of the read at once
      tail_q <= !(linked_behind_i);
    end else if (busy_q) begin
      if (linked_behind_i) tail_q <= 1'b0;
      if (wake_i) wait_q <= 1'b0;
      if (bias_sent_i) bias_pend_q <= 1'b0;
      if (bias_answer_i) begin
        bias_done_q <= 1'b1;
        device_q <= bias_device_i;
      end
      if (performing_i) done_q <= 1'b1;
      if (presented_i) shown_q <= 1'b1;
      if (logged_i) log_q <= 1'b0;

      unique case (step_q)
        STEP_HOLD: begin
          if (start_i) begin
            if (!devmem_q) step_q <= STEP_CPL;
            else if (device_q) step_q <= STEP_SS_SEND;
            else if (write_q) step_q <= STEP_WR_SEND;
            else step_q <= STEP_RD_SEND;
          end
        end
        STEP_SS_SEND: begin
          if (ss_sent_i) step_q <= STEP_SS_WAIT;
        end
        STEP_SS_WAIT: begin
          if (ss_answer_i) begin
            locked_q <= answer_locked_i;
            lock_q   <= answer_lock_i;
            if (answer_m_data_i) step_q <= STEP_FILL;
            else if (write_q) step_q <= STEP_WR_SEND;
            else step_q <= STEP_RD_SEND;
          end
        end
        STEP_RD_SEND: begin
          if (rd_sent_i) step_q <= STEP_FILL;
        end
        STEP_FILL: begin
          if (filled_i) begin
            log_q  <= fill_hbm_poison_i;
            step_q <= write_q ? STEP_WR_SEND : locked_q ? STEP_UNLOCK : STEP_CPL;
          end
        end
        STEP_WR_SEND: begin
          if (wr_sent_i) step_q <= STEP_WR_WAIT;
        end
        STEP_WR_WAIT: begin
          if (wr_answer_i) begin
            error_q <= wr_answer_error_i;
            log_q   <= wr_answer_error_i;
            step_q  <= locked_q ? STEP_UNLOCK : STEP_CPL;
          end
        end
        STEP_UNLOCK: begin
          if (unlock_sent_i) begin
            locked_q <= 1'b0;
            step_q   <= STEP_CPL;
          end
        end
        STEP_CPL: begin
          if (cpl_sent_i) step_q <= STEP_CPL_OUT;
        end
        STEP_CPL_OUT: begin
          if (retry_i) step_q <= STEP_CPL;
          if (retired_i) begin
            step_q <= STEP_FREE;
            busy_q <= 1'b0;
            tail_q <= 1'b0;
            wait_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end else begin
      // A free tracker waits, so the one taken next holds until its link is made
      wait_q <= 1'b1;
    end
  end

  // STATE
  assign step_o = step_q;
  assign busy_o = busy_q;
  assign write_o = write_q;
  assign devmem_o = devmem_q;
  assign bias_pend_o = bias_pend_q;
  assign bias_done_o = bias_done_q;
  assign device_o = device_q;
  assign tail_o = tail_q;
  assign wait_o = wait_q;
  assign wait_on_o = wait_on_q;
  assign done_o = done_q;
  assign shown_o = shown_q;
  assign locked_o = locked_q;
  assign lock_o = lock_q;
  assign error_o = error_q;
  assign log_o = log_q;
  assign addr_o = addr_q;
  assign tag_o = tag_q;

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_NEVER(new_while_busy_a, (rd_new_i || wr_new_i) && busy_q)
  `HDC_ASSERT_NEVER(new_twice_a, rd_new_i && wr_new_i)
`endif

endmodule
