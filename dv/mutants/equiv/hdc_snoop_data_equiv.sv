// Snoop data buffer against its copy with the pick loop run one pass past its end.

module hdc_snoop_data_equiv
  import hdc_pkg::*;
  import hdc_snoop_pkg::*;
#(
    parameter int unsigned BANKS = 8,
    parameter int unsigned SLOTS = 32
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   contain_i,
    input logic       [BANKS-1:0] bank_data_valid_i,
    input snp_data_t  [BANKS-1:0] bank_data_i,
    input logic                   vb_data_valid_i,
    input snp_data_t              vb_data_i,
    input logic       [BANKS-1:0] bank_issue_i,
    input logic       [BANKS-1:0] bank_no_data_i,
    input logic                   vb_issue_i,
    input logic                   vb_no_data_i,
    input logic       [SLOTS-1:0] read_want_i,
    input snp_tag_t   [SLOTS-1:0] tag_i,
    input line_addr_t [SLOTS-1:0] addr_i,
    input logic                   data_ready_i
);

  logic [BANKS-1:0] gold_bank_room, mutant_bank_room;
  logic gold_vb_room, mutant_vb_room;
  logic gold_write_valid, mutant_write_valid;
  snp_slot_t gold_write_slot, mutant_write_slot;
  logic gold_read_issue, mutant_read_issue;
  snp_slot_t gold_read_slot, mutant_read_slot;
  logic gold_data_valid, mutant_data_valid;
  d2h_data_t gold_data, mutant_data;
  snp_slot_t gold_data_slot, mutant_data_slot;
  err_event_t gold_err, mutant_err;

  hdc_snoop_data #(
      .BANKS(BANKS),
      .SLOTS(SLOTS)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .contain_i        (contain_i),
      .bank_data_valid_i(bank_data_valid_i),
      .bank_data_i      (bank_data_i),
      .vb_data_valid_i  (vb_data_valid_i),
      .vb_data_i        (vb_data_i),
      .bank_issue_i     (bank_issue_i),
      .bank_no_data_i   (bank_no_data_i),
      .bank_room_o      (gold_bank_room),
      .vb_issue_i       (vb_issue_i),
      .vb_no_data_i     (vb_no_data_i),
      .vb_room_o        (gold_vb_room),
      .write_valid_o    (gold_write_valid),
      .write_slot_o     (gold_write_slot),
      .read_want_i      (read_want_i),
      .read_issue_o     (gold_read_issue),
      .read_slot_o      (gold_read_slot),
      .tag_i            (tag_i),
      .addr_i           (addr_i),
      .data_valid_o     (gold_data_valid),
      .data_ready_i     (data_ready_i),
      .data_o           (gold_data),
      .data_slot_o      (gold_data_slot),
      .err_o            (gold_err)
  );

  hdc_snoop_data_mutant #(
      .BANKS(BANKS),
      .SLOTS(SLOTS)
  ) u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .contain_i        (contain_i),
      .bank_data_valid_i(bank_data_valid_i),
      .bank_data_i      (bank_data_i),
      .vb_data_valid_i  (vb_data_valid_i),
      .vb_data_i        (vb_data_i),
      .bank_issue_i     (bank_issue_i),
      .bank_no_data_i   (bank_no_data_i),
      .bank_room_o      (mutant_bank_room),
      .vb_issue_i       (vb_issue_i),
      .vb_no_data_i     (vb_no_data_i),
      .vb_room_o        (mutant_vb_room),
      .write_valid_o    (mutant_write_valid),
      .write_slot_o     (mutant_write_slot),
      .read_want_i      (read_want_i),
      .read_issue_o     (mutant_read_issue),
      .read_slot_o      (mutant_read_slot),
      .tag_i            (tag_i),
      .addr_i           (addr_i),
      .data_valid_o     (mutant_data_valid),
      .data_ready_i     (data_ready_i),
      .data_o           (mutant_data),
      .data_slot_o      (mutant_data_slot),
      .err_o            (mutant_err)
  );

  // RESET FIRST
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // SAME RAM
  // Both buffer RAMs are boxes. Their pins are proved equal below, so both
  // hold the same rows and give the same read data.
  always_comb assume (u_gold.ram_rdata == u_mutant.ram_rdata);

  // The encoder and the exit decoder are boxes too, each taken as the same function in both
  always_comb begin
    if (u_gold.write_line.data == u_mutant.write_line.data &&
        u_gold.write_line.poison == u_mutant.write_line.poison) begin
      assume (u_gold.write_check == u_mutant.write_check);
    end
  end

  always_comb begin
    if (u_gold.out_head.word == u_mutant.out_head.word) begin
      assume (u_gold.exit_data == u_mutant.exit_data);
      assume (u_gold.exit_poison_bit == u_mutant.exit_poison_bit);
      assume (u_gold.exit_syndrome == u_mutant.exit_syndrome);
      assume (u_gold.exit_corrected == u_mutant.exit_corrected);
      assume (u_gold.exit_uncorrectable == u_mutant.exit_uncorrectable);
    end
  end

  // OUTPUTS
  always_comb begin
    if (started_q && rst_ni) begin
      assert (gold_bank_room == mutant_bank_room);
      assert (gold_vb_room == mutant_vb_room);
      assert (gold_write_valid == mutant_write_valid);
      assert (gold_write_slot == mutant_write_slot);
      assert (gold_read_issue == mutant_read_issue);
      assert (gold_read_slot == mutant_read_slot);
      assert (gold_data_valid == mutant_data_valid);
      assert (!gold_data_valid || gold_data == mutant_data);
      assert (!gold_data_valid || gold_data_slot == mutant_data_slot);
      assert (gold_err.valid == mutant_err.valid);
      assert (!gold_err.valid || gold_err == mutant_err);
      assert (u_gold.read_go == u_mutant.read_go);
      assert (u_gold.read_slot_q == u_mutant.read_slot_q);
      assert (u_gold.write_any == u_mutant.write_any);
      assert (!u_gold.write_any || u_gold.write_word == u_mutant.write_word);
      assert (!u_gold.write_any || u_gold.write_line.slot == u_mutant.write_line.slot);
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

  for (genvar source = 0; source < BANKS + 1; source++) begin : gen_source
    `HDC_SAME(u_gold.gen_stage[source].u_stage.write_ptr_q,
              u_mutant.gen_stage[source].u_stage.write_ptr_q)
    `HDC_SAME(u_gold.gen_stage[source].u_stage.read_ptr_q,
              u_mutant.gen_stage[source].u_stage.read_ptr_q)
    `HDC_SAME(u_gold.gen_stage[source].u_stage.count_q, u_mutant.gen_stage[source].u_stage.count_q)
    `HDC_SAME(u_gold.gen_stage[source].u_stage.storage_q[0],
              u_mutant.gen_stage[source].u_stage.storage_q[0])
    `HDC_SAME(u_gold.gen_stage[source].u_stage.storage_q[1],
              u_mutant.gen_stage[source].u_stage.storage_q[1])
  end

  `HDC_SAME(u_gold.reserved_q, u_mutant.reserved_q)
  `HDC_SAME(u_gold.u_write_arb.priority_q, u_mutant.u_write_arb.priority_q)
  `HDC_SAME(u_gold.written_q, u_mutant.written_q)
  `HDC_SAME(u_gold.written_slot_q, u_mutant.written_slot_q)
  `HDC_SAME(u_gold.u_read_arb.priority_q, u_mutant.u_read_arb.priority_q)
  `HDC_SAME(u_gold.pick_valid_q, u_mutant.pick_valid_q)
  `HDC_SAME(u_gold.read_slot_q, u_mutant.read_slot_q)
  `HDC_SAME(u_gold.ram_valid_q, u_mutant.ram_valid_q)
  `HDC_SAME(u_gold.ram_slot_q, u_mutant.ram_slot_q)
  `HDC_SAME(u_gold.out_reserved_q, u_mutant.out_reserved_q)
  `HDC_SAME(u_gold.u_out_queue.write_ptr_q, u_mutant.u_out_queue.write_ptr_q)
  `HDC_SAME(u_gold.u_out_queue.read_ptr_q, u_mutant.u_out_queue.read_ptr_q)
  `HDC_SAME(u_gold.u_out_queue.count_q, u_mutant.u_out_queue.count_q)
  `HDC_SAME(u_gold.u_out_queue.storage_q[0], u_mutant.u_out_queue.storage_q[0])
  `HDC_SAME(u_gold.err_q, u_mutant.err_q)

  `undef HDC_SAME

endmodule
