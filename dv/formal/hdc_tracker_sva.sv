// Protocol rules of one host tracker as concurrent assertions, bound into every tracker.

`include "hdc_assert.svh"

module hdc_tracker_sva
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        alloc_i,
    input trk_alloc_t  alloc_i_rec,
    input logic        alloc_devmem_i,
    input logic        go_i,
    input h2d_rsp_op_e go_op_i,
    input logic        bias_i,
    input bias_e       bias_value_i,
    input logic        fill_done_i,
    input logic        wdata_done_i,
    input logic        old_done_i,
    input logic        cancel_i,
    input logic        unlock_i,
    input logic        d2h_take_i,
    input d2h_req_op_e d2h_op_o,
    input logic        hbm_take_i,
    input logic        pass_take_i,
    input logic        pass_back_i,
    input logic        pass_done_i,
    input logic        flip_done_o,
    input trk_view_t   view_o,
    input logic        busy_q
);

  // RECORD OF THE ALLOCATION, FROM THE INPUTS
  trk_kind_e   kind_q;  // resolved by the bias answer
  logic        write_q;
  logic        full_q;
  logic        devmem_q;
  logic        has_way_q;
  logic        sent_q;
  logic        go_q;
  h2d_rsp_op_e go_op_q;
  logic        data_q;
  logic        wdata_q;
  logic        old_wait_q;
  logic        pass_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q     <= TRK_FREE;
      write_q    <= 1'b0;
      full_q     <= 1'b0;
      devmem_q   <= 1'b0;
      has_way_q  <= 1'b0;
      sent_q     <= 1'b0;
      go_q       <= 1'b0;
      go_op_q    <= H2D_GO_I;
      data_q     <= 1'b0;
      wdata_q    <= 1'b0;
      old_wait_q <= 1'b0;
      pass_out_q <= 1'b0;
    end else if (alloc_i) begin
      kind_q     <= alloc_i_rec.kind;
      write_q    <= alloc_i_rec.req.op == LOP_WRITE;
      full_q     <= !alloc_i_rec.req.partial;
      devmem_q   <= alloc_devmem_i;
      has_way_q  <= alloc_i_rec.has_way;
      sent_q     <= 1'b0;
      go_q       <= 1'b0;
      go_op_q    <= H2D_GO_I;
      data_q     <= 1'b0;
      wdata_q    <= 1'b0;
      old_wait_q <= alloc_i_rec.partial_hit;
      pass_out_q <= 1'b0;
    end else begin
      if (bias_i && kind_q == TRK_FREE) begin
        kind_q <= (bias_value_i == BIAS_DEVICE) ? TRK_FILL_HBM : TRK_OWN_DEVICE;
      end
      if (d2h_take_i) sent_q <= 1'b1;
      if (go_i) begin
        go_q    <= 1'b1;
        go_op_q <= go_op_i;
      end
      if (fill_done_i) data_q <= 1'b1;
      if (wdata_done_i) wdata_q <= 1'b1;
      if (old_done_i || cancel_i) old_wait_q <= 1'b0;
      if (pass_take_i) pass_out_q <= 1'b1;
      if (pass_back_i || pass_done_i) pass_out_q <= 1'b0;
    end
  end

  logic host_kind;
  logic needs_go;
  logic install;
  logic holds;
  mesi_e state;

  assign host_kind = kind_q inside {TRK_RD_SHARED, TRK_RD_CURR, TRK_RD_OWN};
  assign needs_go = host_kind || (kind_q inside {TRK_OWN_DEVICE, TRK_FLIP});
  assign install = has_way_q && !(host_kind && !write_q && go_op_q == H2D_GO_I);
  assign holds = busy_q && (kind_q == TRK_WRITE_LOCK || (needs_go && go_q && install));

  always_comb begin
    state = MESI_E;
    if (write_q) state = MESI_M;
    else if (host_kind && go_op_q == H2D_GO_S) state = MESI_S;
    else if (host_kind && go_op_q == H2D_GO_M) state = MESI_M;
  end

  // TRANSITIONS
  // HP-T-01: one request per allocation, and only from a kind that waits for a GO
  `HDC_ASSERT_NEVER(hp_t_01_request_once_a, d2h_take_i && !(busy_q && !sent_q && needs_go))
  // HP-T-02, HP-T-11: freed by its install pass, a dropped lock, the end of a
  // self-snoop lock or a flip's GO, and by nothing else
  `HDC_ASSERT(hp_t_02_free_cause_a,
              busy_q && !(pass_done_i || cancel_i || unlock_i || flip_done_o) |=> busy_q)
  `HDC_ASSERT(hp_t_02_freed_a, busy_q && (pass_done_i || cancel_i || flip_done_o) |=> !busy_q)
  `HDC_ASSERT(hp_t_11_flip_go_a, busy_q && kind_q == TRK_FLIP && go_i |-> flip_done_o)

  // ENABLES
  // HP-E-05: the opcode follows the kind, and no request goes out for a device-bias line
  `HDC_ASSERT_NEVER(hp_e_05_request_opcode_a,
                    d2h_take_i && !((kind_q == TRK_RD_SHARED && d2h_op_o == D2H_RD_SHARED && !devmem_q) ||
                                    (kind_q == TRK_RD_CURR && d2h_op_o == D2H_RD_CURR && !devmem_q) ||
                                    (kind_q == TRK_RD_OWN && d2h_op_o == D2H_RD_OWN && !devmem_q) ||
                                    (kind_q inside {TRK_OWN_DEVICE, TRK_FLIP} &&
                                     d2h_op_o == D2H_RD_OWN_NO_DATA && devmem_q)))
  // HP-L-09: the HBM read of a RdOwnNoData follows its GO-E
  `HDC_ASSERT_NEVER(hp_l_09_hbm_after_go_a, hbm_take_i && kind_q == TRK_OWN_DEVICE && !go_q)
  // HP-E-11, HP-E-12, HP-L-08: a snoop waits only on a GO-S, GO-E or GO-M held for an install, or a write lock
  `HDC_ASSERT(hp_e_12_holds_snoop_a, view_o.holds_snoop == holds)

  // BI-L-02: a device line keeps the bias of its lookup, host memory reads host
  `HDC_ASSERT_NEVER(bi_l_02_stored_bias_a,
                    busy_q && view_o.bias != ((kind_q == TRK_FILL_HBM) ? BIAS_DEVICE : BIAS_HOST))

  // LEGAL ENTRY
  // HP-L-06: the install pass comes only with its GO and its data
  `HDC_ASSERT_NEVER(hp_l_06_install_after_go_a, pass_take_i && needs_go && !go_q)
  `HDC_ASSERT_NEVER(hp_l_06_install_after_data_a,
                    pass_take_i && (host_kind || (kind_q inside {TRK_FILL_HBM, TRK_OWN_DEVICE} &&
                                                  !(write_q && full_q))) && !data_q)
  `HDC_ASSERT_NEVER(hp_l_06_install_after_write_data_a, pass_take_i && write_q && !wdata_q)
  `HDC_ASSERT_NEVER(hp_l_06_lock_after_old_line_a, pass_take_i && kind_q == TRK_WRITE_LOCK && old_wait_q)
  `HDC_ASSERT_NEVER(hp_l_06_no_pass_a, pass_take_i && (kind_q inside {TRK_FREE, TRK_SELF_SNOOP, TRK_FLIP}))
  // HP-L-01, HP-L-02, HP-L-03: the install state follows the GO
  `HDC_ASSERT_NEVER(hp_l_01_install_state_a, busy_q && install && view_o.state != state)

endmodule
