// Write bursts in flight and the B channel, in AW order per ID.

`include "hdc_assert.svh"

module hdc_ingress_b
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
#(
    parameter int unsigned BURSTS = 32,
    parameter int unsigned LINES = 32,  // line writes in flight
    localparam int unsigned BURST_W = $clog2(BURSTS),
    localparam int unsigned COUNT_W = $clog2(LINES + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry for a burst at its AW handshake
    output logic                  entry_free_o,
    output logic    [BURST_W-1:0] entry_o,
    input  logic                  entry_take_i,
    input  axi_id_t               entry_id_i,
    output logic    [ BURSTS-1:0] busy_o,

    // A line operation of a burst got its write slot
    input logic               line_open_i,
    input logic [BURST_W-1:0] line_open_entry_i,
    input logic               line_open_last_i,

    // A line write of a burst completed
    input logic               line_done_i,
    input logic [BURST_W-1:0] line_done_entry_i,

    output logic          bvalid_o,
    input  logic          bready_i,
    output axi_id_t       bid_o,
    output logic    [1:0] bresp_o
);

  logic    [ BURSTS-1:0] busy_q;
  logic    [ BURSTS-1:0] split_q;  // every line operation has its slot
  logic    [COUNT_W-1:0] open_q                                        [BURSTS];
  logic    [ BURSTS-1:0] done;
  logic    [ BURSTS-1:0] head;
  // verilator lint_off UNUSEDSIGNAL
  // The look-ahead outputs of the order list serve the reorder buffer only
  logic    [ BURSTS-1:0] stay_head;
  logic    [ BURSTS-1:0] second;
  // verilator lint_on UNUSEDSIGNAL
  axi_id_t               entry_id                                      [BURSTS];
  logic    [ BURSTS-1:0] ready;
  logic    [ BURSTS-1:0] grant;
  logic    [BURST_W-1:0] grant_entry;
  logic                  b_load;
  logic                  b_pick;
  logic                  bvalid_q;
  axi_id_t               bid_q;

  // FREE ENTRY
  always_comb begin
    entry_o = '0;
    for (int entry = int'(BURSTS) - 1; entry >= 0; entry--) begin
      if (!busy_q[entry]) begin
        entry_o = BURST_W'(entry);
      end
    end
  end
  assign entry_free_o = !(&busy_q);

  // LINE COUNTS
  for (genvar entry = 0; entry < BURSTS; entry++) begin : gen_entry
    logic opened;
    logic closed;
    assign opened = line_open_i && (line_open_entry_i == BURST_W'(entry));
    assign closed = line_done_i && (line_done_entry_i == BURST_W'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[entry]  <= '0;
        split_q[entry] <= 1'b0;
      end else begin
        if (opened && !closed) begin
          open_q[entry] <= open_q[entry] + COUNT_W'(1);
        end else if (closed && !opened) begin
          open_q[entry] <= open_q[entry] - COUNT_W'(1);
        end
        if (entry_take_i && (entry_o == BURST_W'(entry))) begin
          split_q[entry] <= 1'b0;
        end else if (opened && line_open_last_i) begin
          split_q[entry] <= 1'b1;
        end
      end
    end

    assign done[entry] = busy_q[entry] && split_q[entry] && (open_q[entry] == '0);

    `HDC_ASSERT(count_low_a, closed |-> (open_q[entry] != '0) || opened)
    // A completion is counted a cycle after its slot frees, so the count can
    // pass the slot count by one
    `HDC_ASSERT(count_high_a, opened |-> (open_q[entry] <= COUNT_W'(LINES)))
    `HDC_ASSERT(open_busy_a, opened |-> busy_q[entry])
    `HDC_ASSERT(split_once_a, opened |-> !split_q[entry])
  end

  // ORDER PER ID
  // A burst joins its ID's list a cycle after its AW handshake, long before
  // its first line can complete.
  logic                  push_q;
  axi_id_t               push_id_q;
  logic    [BURST_W-1:0] push_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= entry_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    push_id_q    <= entry_id_i;
    push_entry_q <= entry_o;
  end

  hdc_order_list #(
      .ENTRIES  (BURSTS),
      .IDS      (1 << AXI_ID_W),
      .POP_BY_ID(1'b0)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_q),
      .push_id_i      (push_id_q),
      .push_entry_i   (push_entry_q),
      .pop_i          (b_pick),
      .pop_select_i   (grant),
      .pop_entry_i    (grant_entry),
      .alt_pop_i      (1'b0),
      .alt_pop_entry_i('0),
      .head_o         (head),
      .stay_head_o    (stay_head),
      .second_o       (second),
      .entry_id_o     (entry_id)
  );

  // B CHANNEL
  // The done bits are registered, so B goes out a cycle after the last line
  // completes. A picked entry is no longer busy, which masks its stale bit.
  logic [BURSTS-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done;
    end
  end

  assign ready  = done_q & head & busy_q;
  assign b_load = !bvalid_q || bready_i;
  assign b_pick = b_load && (|ready);

  hdc_ingress_arb #(
      .N(BURSTS)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready),
      .gnt_o      (grant),
      .gnt_index_o(grant_entry),
      .advance_i  (b_pick)
  );


  // ID of the granted entry, selected by the one-hot grant
  axi_id_t grant_id;

  always_comb begin
    grant_id = '0;
    for (int entry = 0; entry < int'(BURSTS); entry++) begin
      grant_id = grant_id | (grant[entry] ? entry_id[entry] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      bvalid_q <= 1'b0;
      bid_q    <= '0;
    end else begin
      if (b_load) begin
        bvalid_q <= |ready;
      end
      if (b_pick) begin
        bid_q <= grant_id;
      end
      for (int entry = 0; entry < int'(BURSTS); entry++) begin
        if (entry_take_i && (entry_o == BURST_W'(entry))) begin
          busy_q[entry] <= 1'b1;
        end else if (b_pick && grant[entry]) begin
          busy_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign bvalid_o = bvalid_q;
  assign bid_o = bid_q;
  assign bresp_o = RESP_OKAY;

  // CHECKS
  `HDC_ASSERT(take_free_a, entry_take_i |-> entry_free_o)
  `HDC_ASSERT(grant_onehot_a, $onehot0(grant))
  `HDC_ASSERT(grant_ready_a, (grant & ~ready) == '0)
  `HDC_ASSERT(pick_pushed_a, b_pick |-> !(push_q && (grant_entry == push_entry_q)))
  `HDC_ASSERT(done_closed_a, line_done_i |-> busy_q[line_done_entry_i])
  `HDC_ASSERT_STABLE(b_stable_a, bvalid_o, bready_i, {bid_o, bresp_o})
  `HDC_COVER(b_stall_c, bvalid_o && !bready_i && (|ready))

endmodule
