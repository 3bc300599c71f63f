// Cover points of the ingress, the host memory engine and the snoop engine, bound into their modules.

`include "hdc_assert.svh"

// A read burst is between lines once a line that is not its last has issued
module hdc_cov_ingress (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic take_last_i,
    input logic held_line_i  // the next line waits on the hold page
);

  logic mid_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_burst_q <= 1'b0;
    end else if (take_i) begin
      mid_burst_q <= !take_last_i;
    end
  end

  `HDC_COVER(cp_flip_hold_in_burst, mid_burst_q && held_line_i)

endmodule

module hdc_cov_rob (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,
    input logic beat_waits_i
);

  `HDC_COVER(cp_containment_waiting_beat, $rose(contain_i) && beat_waits_i)

endmodule

module hdc_cov_hostmem_alloc (
    input logic clk_i,
    input logic rst_ni,
    input logic reads_full_i
);

  `HDC_COVER(cp_host_memory_reads_limited, reads_full_i)

endmodule

module hdc_cov_hostmem_buf (
    input logic clk_i,
    input logic rst_ni,
    input logic keep_cleared_i
);

  `HDC_COVER(cp_flip_host_read_keep0, keep_cleared_i)

endmodule

// BINDS
bind hdc_ingress hdc_cov_ingress u_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take_i     (rd_take),
    .take_last_i(rd_plan.last),
    .held_line_i(rd_valid && rd_hold)
);

bind hdc_rob hdc_cov_rob u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .contain_i   (contain_i),
    .beat_waits_i(rvalid_o && !rready_i)
);

bind hdc_hostmem_alloc hdc_cov_hostmem_alloc u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .reads_full_i(int'(read_count_q) == int'(READ_LIMIT))
);

bind hdc_hostmem_buf hdc_cov_hostmem_buf u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .keep_cleared_i(rd_cpl_valid_o && out_fresh_q && out_flip_hit && out_keep_q)
);

bind hdc_rob hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_q.valid && (err_q.cls == ERR_UNCORRECTABLE))
);

bind hdc_wlb hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_q.valid && (err_q.cls == ERR_UNCORRECTABLE))
);

bind hdc_hostmem_buf hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(event_push && read_bad)
);

bind hdc_snoop_data hdc_cov_line_ram u_cov_line_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .double_error_i(err_q.valid && (err_q.cls == ERR_UNCORRECTABLE))
);
