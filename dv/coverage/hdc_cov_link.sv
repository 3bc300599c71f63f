// Cover points of the host link area, bound into its modules.

`include "hdc_assert.svh"

// The link sees a GO by its request tag, so the line of every tag is kept
// from the request that used it.
// Widths come from the bound module, because the cover files are read
// ahead of the packages.
module hdc_cov_link #(
    parameter int unsigned TAG_W  = 9,
    parameter int unsigned LINE_W = 40
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              req_valid_i,
    input logic [ TAG_W-1:0] req_tag_i,
    input logic [LINE_W-1:0] req_addr_i,
    input logic              go_valid_i,
    input logic [ TAG_W-1:0] go_tag_i,
    input logic              snoop_valid_i,
    input logic [LINE_W-1:0] snoop_addr_i
);

  localparam int unsigned TAGS = 2 ** TAG_W;

  // A GO names only tags that a request has used, so the table needs no reset
  logic [LINE_W-1:0] tag_line_q[TAGS];

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      tag_line_q[req_tag_i] <= req_addr_i;
    end
  end

  `HDC_COVER(cp_snoop_go_same_cycle,
             go_valid_i && snoop_valid_i && (tag_line_q[go_tag_i] == snoop_addr_i))

endmodule

module hdc_cov_victim_buf (
    input logic clk_i,
    input logic rst_ni,
    input logic dirty_served_i,
    input logic notice_met_i
);

  `HDC_COVER(cp_snoop_dirty_victim, dirty_served_i)
  `HDC_COVER(cp_snoop_clean_notice, notice_met_i)

endmodule

// Flush victims of the page that were in the buffer before the flush pass
module hdc_cov_flip_seq #(
    parameter int unsigned VB_ENTRIES = 32
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  idle_i,
    input logic                  before_flush_i,  // hold or drain
    input logic                  victims_i,       // flush waits for the page's victims
    input logic [VB_ENTRIES-1:0] victim_match_i,
    input logic                  switch_waits_write_i
);

  logic [VB_ENTRIES-1:0] prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q <= '0;
    end else if (idle_i) begin
      prior_q <= '0;
    end else if (before_flush_i) begin
      prior_q <= victim_match_i;
    end else begin
      prior_q <= prior_q & victim_match_i;
    end
  end

  `HDC_COVER(cp_flip_prior_victim, victims_i && (|(prior_q & victim_match_i)))
  `HDC_COVER(cp_flip_switch_waits_write, switch_waits_write_i)

endmodule

// The miss registers are passed one by one, four of them in both builds
module hdc_cov_bias_miss #(
    parameter int unsigned MSHRS = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] fill_waits_i,  // filled, not written, index pinned
    input logic       pin_active_i
);

  `HDC_ASSERT_INIT(four_mshrs_a, MSHRS == 4)

  `HDC_COVER(cp_flip_pinned_lookup, pin_active_i && (|fill_waits_i))

endmodule

// BINDS
bind hdc_link hdc_cov_link #(
    .TAG_W (REQ_TAG_W),
    .LINE_W(LINE_ADDR_W)
) u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (host_d2h_req_valid_o),
    .req_tag_i    (host_d2h_req_tag_o),
    .req_addr_i   (host_d2h_req_addr_o),
    .go_valid_i   (host_h2d_rsp_valid_i && (host_h2d_rsp_op_i <= 3'(H2D_GO_M))),
    .go_tag_i     (host_h2d_rsp_tag_i),
    .snoop_valid_i(host_h2d_snp_valid_i),
    .snoop_addr_i (host_h2d_snp_addr_i)
);

bind hdc_victim_buf hdc_cov_victim_buf u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dirty_served_i(snoop_advance && snoop_dirty),
    .notice_met_i  (snp_valid_i && snp_ready_o && state_q[snp_i.idx].valid &&
                    (state_q[snp_i.idx].kind == VB_CLEAN_NOTICE) &&
                    (addr_q[snp_i.idx] == snp_i.addr))
);

bind hdc_flip_seq hdc_cov_flip_seq #(
    .VB_ENTRIES(VB_ENTRIES)
) u_cov (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .idle_i              (state_q == FLIP_IDLE),
    .before_flush_i      ((state_q == FLIP_HOLD) || (state_q == FLIP_DRAIN)),
    .victims_i           ((state_q == FLIP_VICTIMS) && settled),
    .victim_match_i      (victim_match),
    .switch_waits_write_i((state_q == FLIP_SWITCH_WAIT) && write_acked_q &&
                          (|(switch_wr_q & hm_wr_busy_i)))
);

bind hdc_bias_miss hdc_cov_bias_miss #(
    .MSHRS(MSHRS)
) u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_waits_i({
      mshr_q[3].valid && mshr_q[3].data_valid && !mshr_q[3].written && pin_index_match_q[3],
      mshr_q[2].valid && mshr_q[2].data_valid && !mshr_q[2].written && pin_index_match_q[2],
      mshr_q[1].valid && mshr_q[1].data_valid && !mshr_q[1].written && pin_index_match_q[1],
      mshr_q[0].valid && mshr_q[0].data_valid && !mshr_q[0].written && pin_index_match_q[0]
    }),
    .pin_active_i(pin_active)
);

bind hdc_link hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_event[ERR_POOL].valid && (err_event[ERR_POOL].cls == ERR_UNCORRECTABLE))
);

bind hdc_victim_read hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i((decode_valid_o && (|decode_uncorrectable_o)) ||
                    (evict_err_valid_o && (evict_err_cls_o == ERR_UNCORRECTABLE)) ||
                    (hbm_report_push && hbm_report_in.uncorrectable))
);

bind hdc_dmi_return hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_o.valid && (err_o.cls == ERR_UNCORRECTABLE))
);

bind hdc_dmi hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_write_o.valid && (err_write_o.cls == ERR_UNCORRECTABLE))
);
