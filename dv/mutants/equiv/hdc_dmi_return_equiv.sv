// Read return of the device memory interface against its copy with the address RAM read on every cycle.

module hdc_dmi_return_equiv
  import hdc_pkg::*;
#(
    parameter  int unsigned             BUILD   = 1,  // 0 large, 1 small
    localparam hdc_cfg_pkg::hdc_cfg_t   CFG     = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD)),
    localparam int unsigned             READERS = CFG.banks + 2
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                  [READERS-1:0] issue_i,
    input hbm_id_t                             issue_id_i,
    input line_addr_t                          issue_addr_i,
    input logic                                hbm_rvalid_i,
    input logic                                hbm_rready_i,
    input logic                  [HBM_ID_W-1:0] hbm_rid_i,
    input logic                  [LINE_BITS-1:0] hbm_rdata_i,
    input logic                                hbm_rresp_i,
    input logic                  [GRANULES-1:0] hbm_ruser_i,
    input logic                  [READERS-1:0] out_ready_i
);

  logic [READERS-1:0] gold_room, mutant_room;
  logic [READERS-1:0] gold_out_valid, mutant_out_valid;
  hbm_rd_rsp_t [READERS-1:0] gold_out_rsp, mutant_out_rsp;
  logic [READERS-1:0] gold_out_logged, mutant_out_logged;
  err_event_t gold_err, mutant_err;

  hdc_dmi_return #(
      .CFG(CFG)
  ) u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (issue_i),
      .issue_id_i  (issue_id_i),
      .issue_addr_i(issue_addr_i),
      .room_o      (gold_room),
      .hbm_rvalid_i(hbm_rvalid_i),
      .hbm_rready_i(hbm_rready_i),
      .hbm_rid_i   (hbm_rid_i),
      .hbm_rdata_i (hbm_rdata_i),
      .hbm_rresp_i (hbm_rresp_i),
      .hbm_ruser_i (hbm_ruser_i),
      .out_valid_o (gold_out_valid),
      .out_ready_i (out_ready_i),
      .out_rsp_o   (gold_out_rsp),
      .out_logged_o(gold_out_logged),
      .err_o       (gold_err)
  );

  hdc_dmi_return_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (issue_i),
      .issue_id_i  (issue_id_i),
      .issue_addr_i(issue_addr_i),
      .room_o      (mutant_room),
      .hbm_rvalid_i(hbm_rvalid_i),
      .hbm_rready_i(hbm_rready_i),
      .hbm_rid_i   (hbm_rid_i),
      .hbm_rdata_i (hbm_rdata_i),
      .hbm_rresp_i (hbm_rresp_i),
      .hbm_ruser_i (hbm_ruser_i),
      .out_valid_o (mutant_out_valid),
      .out_ready_i (out_ready_i),
      .out_rsp_o   (mutant_out_rsp),
      .out_logged_o(mutant_out_logged),
      .err_o       (mutant_err)
  );

  // RESET FIRST
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // RETURN RAM
  // Both return RAMs are boxes. Every pin comes from registers that the
  // invariant keeps equal, so both hold the same rows and give the same data.
  always_comb assume (u_gold.ram_rdata == u_mutant.ram_rdata);

  // ADDRESS RAM
  // Both address RAMs are boxes with the same writes. Their read data is
  // taken as equal only after an edge at which both read the same row, which
  // is all that a RAM promises. The gold copy holds its data on other cycles
  // and the mutant does not, so the data may differ there.
  logic gold_address_re, mutant_address_re;
  logic both_read_q = 1'b0;

  assign gold_address_re   = u_gold.u_address_ram.re_i;
  assign mutant_address_re = u_mutant.u_address_ram.re_i;

  always_ff @(posedge clk_i) begin
    both_read_q <= gold_address_re && mutant_address_re && (u_gold.read_id == u_mutant.read_id);
  end

  always_comb if (both_read_q) assume (u_gold.report_addr == u_mutant.report_addr);

  // ENCODER AND DECODER
  // Both are boxes, each taken as the same function in both copies
  always_comb begin
    if (u_gold.r_rsp.data == u_mutant.r_rsp.data && u_gold.r_rsp.poison == u_mutant.r_rsp.poison) begin
      assume (u_gold.r_check == u_mutant.r_check);
    end
  end

  always_comb begin
    if (u_gold.ram_rdata == u_mutant.ram_rdata) begin
      assume (u_gold.read_data == u_mutant.read_data);
      assume (u_gold.read_poison_bit == u_mutant.read_poison_bit);
      assume (u_gold.read_syndrome == u_mutant.read_syndrome);
      assume (u_gold.read_corrected == u_mutant.read_corrected);
      assume (u_gold.read_uncorrectable == u_mutant.read_uncorrectable);
    end
  end

  // OUTPUTS AND RAM PINS
  always_comb begin
    if (started_q && rst_ni) begin
      assert (gold_room == mutant_room);
      assert (gold_out_valid == mutant_out_valid);
      assert (gold_out_logged == mutant_out_logged);
      assert (gold_err.valid == mutant_err.valid);
      assert (!gold_err.valid || gold_err == mutant_err);
      assert (u_gold.ram_wdata == u_mutant.ram_wdata);
      assert (u_gold.read_id == u_mutant.read_id);
      assert (!u_gold.decode_valid_q || both_read_q);
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_out
    always_comb begin
      if (started_q && rst_ni && gold_out_valid[reader]) begin
        assert (gold_out_rsp[reader] == mutant_out_rsp[reader]);
      end
    end
  end

  // INDUCTIVE INVARIANT
  // Both copies start from the same state, which holds for the registers that
  // reset leaves alone, and keep every register equal.
  `define HDC_SAME(gold, mutant) \
  always_comb begin \
    if (!started_q) assume (gold == mutant); \
    else assert (gold == mutant); \
  end

  `HDC_SAME(u_gold.credits_q, u_mutant.credits_q)
  `HDC_SAME(u_gold.tail_q, u_mutant.tail_q)
  `HDC_SAME(u_gold.head_q, u_mutant.head_q)
  `HDC_SAME(u_gold.stored_q, u_mutant.stored_q)
  `HDC_SAME(u_gold.r_valid_q, u_mutant.r_valid_q)
  `HDC_SAME(u_gold.r_write_q, u_mutant.r_write_q)
  `HDC_SAME(u_gold.r_row_q, u_mutant.r_row_q)
  `HDC_SAME(u_gold.r_rsp_q, u_mutant.r_rsp_q)
  `HDC_SAME(u_gold.r_check_q, u_mutant.r_check_q)
  `HDC_SAME(u_gold.u_return_arb.priority_q, u_mutant.u_return_arb.priority_q)
  `HDC_SAME(u_gold.pick_valid_q, u_mutant.pick_valid_q)
  `HDC_SAME(u_gold.pick_reader_q, u_mutant.pick_reader_q)
  `HDC_SAME(u_gold.pick_row_q, u_mutant.pick_row_q)
  `HDC_SAME(u_gold.read_valid_q, u_mutant.read_valid_q)
  `HDC_SAME(u_gold.read_reader_q, u_mutant.read_reader_q)
  `HDC_SAME(u_gold.decode_valid_q, u_mutant.decode_valid_q)
  `HDC_SAME(u_gold.decode_reader_q, u_mutant.decode_reader_q)
  `HDC_SAME(u_gold.decode_error_q, u_mutant.decode_error_q)
  `HDC_SAME(u_gold.decode_rsp_q, u_mutant.decode_rsp_q)
  `HDC_SAME(u_gold.decode_in_error_q, u_mutant.decode_in_error_q)
  `HDC_SAME(u_gold.decode_bad_q, u_mutant.decode_bad_q)
  `HDC_SAME(u_gold.decode_syndrome_q, u_mutant.decode_syndrome_q)
  `HDC_SAME(u_gold.err_read_q, u_mutant.err_read_q)

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_queue
    `HDC_SAME(u_gold.gen_return[reader].u_out_queue.write_ptr_q,
              u_mutant.gen_return[reader].u_out_queue.write_ptr_q)
    `HDC_SAME(u_gold.gen_return[reader].u_out_queue.read_ptr_q,
              u_mutant.gen_return[reader].u_out_queue.read_ptr_q)
    `HDC_SAME(u_gold.gen_return[reader].u_out_queue.count_q,
              u_mutant.gen_return[reader].u_out_queue.count_q)
    for (genvar entry = 0; entry < 4; entry++) begin : gen_entry
      `HDC_SAME(u_gold.gen_return[reader].u_out_queue.storage_q[entry],
                u_mutant.gen_return[reader].u_out_queue.storage_q[entry])
    end
  end

  `undef HDC_SAME

endmodule
