// Burst tracker against its copy with split flags set by reset.

module hdc_ingress_b_equiv
  import hdc_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          entry_take_i,
    input axi_id_t       entry_id_i,
    input logic          line_open_i,
    input logic    [4:0] line_open_entry_i,
    input logic          line_open_last_i,
    input logic          line_done_i,
    input logic    [4:0] line_done_entry_i,
    input logic          bready_i
);

  logic gold_free, mutant_free;
  logic [4:0] gold_entry, mutant_entry;
  logic [31:0] gold_busy, mutant_busy;
  logic gold_bvalid, mutant_bvalid;
  axi_id_t gold_bid, mutant_bid;
  logic [1:0] gold_bresp, mutant_bresp;

  hdc_ingress_b #(
      .BURSTS(32),
      .LINES (32)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_free_o     (gold_free),
      .entry_o          (gold_entry),
      .entry_take_i     (entry_take_i),
      .entry_id_i       (entry_id_i),
      .busy_o           (gold_busy),
      .line_open_i      (line_open_i),
      .line_open_entry_i(line_open_entry_i),
      .line_open_last_i (line_open_last_i),
      .line_done_i      (line_done_i),
      .line_done_entry_i(line_done_entry_i),
      .bvalid_o         (gold_bvalid),
      .bready_i         (bready_i),
      .bid_o            (gold_bid),
      .bresp_o          (gold_bresp)
  );

  hdc_ingress_b_mutant #(
      .BURSTS(32),
      .LINES (32)
  ) u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_free_o     (mutant_free),
      .entry_o          (mutant_entry),
      .entry_take_i     (entry_take_i),
      .entry_id_i       (entry_id_i),
      .busy_o           (mutant_busy),
      .line_open_i      (line_open_i),
      .line_open_entry_i(line_open_entry_i),
      .line_open_last_i (line_open_last_i),
      .line_done_i      (line_done_i),
      .line_done_entry_i(line_done_entry_i),
      .bvalid_o         (mutant_bvalid),
      .bready_i         (bready_i),
      .bid_o            (mutant_bid),
      .bresp_o          (mutant_bresp)
  );

  // RESET FIRST, INPUTS FREE
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // OUTPUTS
  always_comb begin
    assert (gold_free == mutant_free);
    assert (gold_entry == mutant_entry);
    assert (gold_busy == mutant_busy);
    assert (gold_bvalid == mutant_bvalid);
    assert (gold_bid == mutant_bid);
    assert (gold_bresp == mutant_bresp);
  end

  // INDUCTIVE INVARIANT
  // Every register is the same in both copies except the split flag of an
  // idle entry, which a new burst overwrites before it is read.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_gold.busy_q == u_mutant.busy_q);
      assert (u_gold.bvalid_q == u_mutant.bvalid_q);
      assert (u_gold.bid_q == u_mutant.bid_q);
      assert (u_gold.u_arb.priority_q == u_mutant.u_arb.priority_q);
      assert (u_gold.u_order.head_q == u_mutant.u_order.head_q);
      assert (u_gold.u_order.member_q == u_mutant.u_order.member_q);
      assert (u_gold.u_order.late_q == u_mutant.u_order.late_q);
      assert (u_gold.u_order.occupied_q == u_mutant.u_order.occupied_q);
      assert (!u_gold.u_order.late_q || (u_gold.u_order.late_entry_q == u_mutant.u_order.late_entry_q));
      assert (!u_gold.u_order.late_q || (u_gold.u_order.late_prev_q == u_mutant.u_order.late_prev_q));
      assert (u_gold.u_order.late_onehot_q == u_mutant.u_order.late_onehot_q);
      assert (!u_gold.u_order.late_q || (u_gold.u_order.late_prev_onehot_q == u_mutant.u_order.late_prev_onehot_q));
      assert (u_gold.done_q == u_mutant.done_q);
      assert (u_gold.push_q == u_mutant.push_q);
      assert (u_gold.push_id_q == u_mutant.push_id_q);
      assert (u_gold.push_entry_q == u_mutant.push_entry_q);
      for (int entry = 0; entry < 32; entry++) begin
        assert (u_gold.open_q[entry] == u_mutant.open_q[entry]);
        assert (u_gold.u_order.prev_q[entry] == u_mutant.u_order.prev_q[entry]);
        assert (u_gold.u_order.entry_id_q[entry] == u_mutant.u_order.entry_id_q[entry]);
        assert (!u_gold.busy_q[entry] || u_gold.split_q[entry] == u_mutant.split_q[entry]);
      end
      for (int id = 0; id < 16; id++) begin
        assert (u_gold.u_order.tail_q[id] == u_mutant.u_order.tail_q[id]);
      end
    end
  end

endmodule
