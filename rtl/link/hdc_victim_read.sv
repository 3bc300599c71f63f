// Victim buffer data RAM with its read port and output queues.

`include "hdc_assert.svh"

module hdc_victim_read
  import hdc_pkg::*;
  import hdc_victim_pkg::*;
#(
    parameter  int unsigned DIRTY   = 16,
    parameter  int unsigned ENTRIES = 32,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       contain_i,
    input page_addr_t devmem_base_i,

    // Entry table
    input logic       [  DIRTY-1:0] host_want_i,  // data owed to the host and in the RAM
    input logic       [  DIRTY-1:0] hbm_want_i,   // write-back owed and data in the RAM
    input line_addr_t [ENTRIES-1:0] addr_i,
    input logic                     read_hold_i,  // no read may start and no line leave

    // Snoop reads, ahead of the other readers
    input  logic                     snoop_want_i,
    input  logic       [ENTRY_W-1:0] snoop_entry_i,
    input  logic       [  DIRTY-1:0] snoop_pick_i,    // snoop_entry_i, one-hot
    output logic       [  DIRTY-1:0] read_pick_o,     // entry read this cycle, one-hot
    output logic                     snoop_go_o,
    output logic                     snoop_valid_o,   // decoded snoop read
    output logic                     snoop_poison_o,
    output line_data_t               snoop_data_o,

    // Write port
    input logic                       write_i,
    input logic         [ENTRY_W-1:0] write_entry_i,
    input victim_word_t               write_word_i,

    // Decoded read, for error reports
    output logic                          decode_valid_o,
    output logic [           ENTRY_W-1:0] decode_entry_o,
    output logic [          GRANULES-1:0] decode_corrected_o,
    output logic [          GRANULES-1:0] decode_uncorrectable_o,
    output logic [GRANULE_CHECK_BITS-1:0] decode_syndrome_o,       // first granule in error

    // Decoded EVICT line, for error reports
    output logic evict_err_valid_o,
    output vb_idx_t evict_err_idx_o,
    output logic evict_err_write_back_o,
    output line_addr_t evict_err_addr_o,
    output err_class_e evict_err_cls_o,
    output logic [GRANULE_CHECK_BITS-1:0] evict_err_syndrome_o,

    // Host data, the line one cycle after its handshake, and device memory writes
    output logic        d2h_data_valid_o,
    input  logic        d2h_data_ready_i,
    output logic        d2h_data_sent_o,   // d2h_data_o holds the line taken last cycle
    output d2h_data_t   d2h_data_o,
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o
);

  localparam int unsigned DIRTY_W = $clog2(DIRTY);
  localparam int unsigned PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;
  localparam int unsigned RAM_WIDTH = LINE_BITS + LINE_CHECK_BITS + 1;  // data, check, poison
  localparam int unsigned OUT_DEPTH = 2;  // per output queue, reserved at read issue
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [ENTRY_W-1:0] entry_t;

  // Write-back queue entry, the word exactly as the data RAM gave it
  typedef struct packed {
    line_addr_t   addr;
    vb_idx_t      idx;
    victim_word_t word;
  } hbm_entry_t;

  // Write-back line error, waiting for the EVICT report register
  typedef struct packed {
    line_addr_t                    addr;
    vb_idx_t                       idx;
    logic                          uncorrectable;
    logic [GRANULE_CHECK_BITS-1:0] syndrome;
  } hbm_report_t;
  typedef logic [DIRTY_W-1:0] dirty_addr_t;
  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  function automatic vb_idx_t idx_of(entry_t entry);
    return vb_idx_of(32'(entry), DIRTY);
  endfunction

  function automatic logic [GRANULE_CHECK_BITS-1:0] first_syndrome(
      logic [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome, logic [GRANULES-1:0] in_error);
    logic [GRANULE_CHECK_BITS-1:0] first;
    first = '0;
    for (int granule = GRANULES - 1; granule >= 0; granule--) begin
      if (in_error[granule]) first = syndrome[granule];
    end
    return first;
  endfunction

  // READ PORT
  // Host data and HBM write-back take turns at the read port. A snoop read goes first, and its
  // line leaves straight from the decode, because the snoop engine keeps room for it.
  logic                   read_issue;
  entry_t                 read_entry;
  entry_t                 host_read_entry;
  entry_t                 hbm_read_entry;
  logic                   host_read_found;
  logic                   hbm_read_found;
  out_count_t             host_reserved_q;
  out_count_t             hbm_reserved_q;
  logic                   host_read_go;
  logic                   hbm_read_go;
  logic                   read_turn_q;  // host first when set

  // Lowest wanting entry of each reader, one-hot by a prefix OR in log steps
  logic       [DIRTY-1:0] host_below;
  logic       [DIRTY-1:0] hbm_below;
  logic       [DIRTY-1:0] host_read_pick;
  logic       [DIRTY-1:0] hbm_read_pick;

  always_comb begin
    host_below = host_want_i << 1;
    hbm_below  = hbm_want_i << 1;
    for (int unsigned step = 1; step < DIRTY; step = step * 2) begin
      host_below = host_below | (host_below << step);
      hbm_below  = hbm_below | (hbm_below << step);
    end
    host_read_pick  = host_want_i & ~host_below;
    hbm_read_pick   = hbm_want_i & ~hbm_below;
    host_read_entry = '0;
    hbm_read_entry  = '0;
    for (int unsigned entry = 0; entry < DIRTY; entry++) begin
      if (host_read_pick[entry]) host_read_entry = host_read_entry | entry_t'(entry);
      if (hbm_read_pick[entry]) hbm_read_entry = hbm_read_entry | entry_t'(entry);
    end
  end

  assign host_read_found = |host_want_i;
  assign hbm_read_found = |hbm_want_i;

  assign snoop_go_o = snoop_want_i && !read_hold_i;

  // The choice between host data and write-back is made apart from the snoop, which only
  // holds both back, so the address select does not wait for the snoop's lookup.
  logic host_room;
  logic hbm_room;
  logic host_first;
  logic hbm_first;

  assign host_room = (host_reserved_q < out_count_t'(OUT_DEPTH));
  assign hbm_room = (hbm_reserved_q < out_count_t'(OUT_DEPTH));
  assign host_first = host_read_found && host_room && (read_turn_q || !hbm_read_found || !hbm_room);
  assign hbm_first = !host_first && hbm_read_found && hbm_room;
  assign host_read_go = host_first && !read_hold_i && !snoop_want_i;
  assign hbm_read_go = hbm_first && !read_hold_i && !snoop_want_i;

  assign read_issue = snoop_go_o || host_read_go || hbm_read_go;
  assign read_pick_o = ({DIRTY{snoop_go_o}} & snoop_pick_i) |
                       ({DIRTY{host_read_go}} & host_read_pick) |
                       ({DIRTY{hbm_read_go}} & hbm_read_pick);

  always_comb begin
    if (snoop_want_i) begin
      read_entry = snoop_entry_i;
    end else if (host_first) begin
      read_entry = host_read_entry;
    end else begin
      read_entry = hbm_read_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b1;
    end else if (host_read_go || hbm_read_go) begin
      read_turn_q <= hbm_read_go;
    end
  end

  victim_word_t ram_rdata;

  hdc_ram_1r1w #(
      .DEPTH(DIRTY),
      .WIDTH(RAM_WIDTH)
  ) u_data_ram (
      .clk_i  (clk_i),
      .re_i   (read_issue),
      .raddr_i(dirty_addr_t'(read_entry)),
      .rdata_o(ram_rdata),
      .we_i   (write_i),
      .waddr_i(dirty_addr_t'(write_entry_i)),
      .wdata_i(write_word_i)
  );

  // READ DECODE
  logic                                              read_valid_q;
  logic                                              read_to_host_q;
  logic                                              read_to_snoop_q;
  entry_t                                            read_entry_q;
  line_data_t                                        read_data;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] read_syndrome;
  logic                                              read_poison_bit;
  logic                                              read_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_to_host_q  <= 1'b0;
      read_to_snoop_q <= 1'b0;
      read_entry_q    <= '0;
    end else begin
      // Only the valid flag is qualified, which keeps the read decision's fan-out small
      read_valid_q    <= read_issue;
      read_to_host_q  <= host_read_go;
      read_to_snoop_q <= snoop_go_o;
      read_entry_q    <= read_entry;
    end
  end

  hdc_line_pecc_dec u_decode (
      .data_i         (ram_rdata.data),
      .poison_i       (ram_rdata.poison),
      .check_i        (ram_rdata.check),
      .data_o         (read_data),
      .poison_o       (read_poison_bit),
      .syndrome_o     (read_syndrome),
      .corrected_o    (decode_corrected_o),
      .uncorrectable_o(decode_uncorrectable_o)
  );

  assign read_poison = read_poison_bit || (|decode_uncorrectable_o) || contain_i;

  assign decode_syndrome_o = first_syndrome(
      read_syndrome, decode_corrected_o | decode_uncorrectable_o
  );

  // Host and write-back lines are reported as they leave their queues
  assign decode_valid_o = read_valid_q && read_to_snoop_q;
  assign decode_entry_o = read_entry_q;

  assign snoop_valid_o = read_valid_q && read_to_snoop_q;
  assign snoop_poison_o = read_poison;
  assign snoop_data_o = read_data;

  // EVICT QUEUE
  // Host lines wait for a D2H credit as the RAM gave them, with check bits and poison, and are
  // corrected as they leave. A line leaves only on a credit the link has committed to it, and
  // the link takes it from the output register in the next cycle, so no line waits for a credit
  // unprotected. The RAM and the queue hold one code word, so the line is reported once, at the
  // exit.
  victim_evict_t evict_in;
  victim_evict_t evict_head;
  logic          evict_head_valid;
  logic          host_push;
  logic          host_push_ready;
  logic          host_pop;
  out_count_t    host_count;

  assign host_push = read_valid_q && read_to_host_q;
  assign evict_in.idx = idx_of(read_entry_q);
  assign evict_in.word = ram_rdata;

  hdc_fifo #(
      .T    (victim_evict_t),
      .DEPTH(OUT_DEPTH)
  ) u_host_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (host_push),
      .in_ready_o (host_push_ready),
      .in_data_i  (evict_in),
      .out_valid_o(evict_head_valid),
      .out_ready_i(host_pop),
      .out_data_o (evict_head),
      .count_o    (host_count)
  );

  // A write-back report waiting for the report register holds EVICT lines back
  logic        hbm_report_wait;
  logic        hbm_report_post;
  hbm_report_t hbm_report_head;

  assign d2h_data_valid_o = evict_head_valid && !read_hold_i && !hbm_report_wait;
  assign host_pop = d2h_data_valid_o && d2h_data_ready_i;

  // EVICT DECODE
  line_data_t                                        evict_data;
  logic                                              evict_poison_bit;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] evict_syndrome;
  logic       [GRANULES-1:0]                         evict_corrected;
  logic       [GRANULES-1:0]                         evict_uncorrectable;

  hdc_line_pecc_dec u_evict_decode (
      .data_i         (evict_head.word.data),
      .poison_i       (evict_head.word.poison),
      .check_i        (evict_head.word.check),
      .data_o         (evict_data),
      .poison_o       (evict_poison_bit),
      .syndrome_o     (evict_syndrome),
      .corrected_o    (evict_corrected),
      .uncorrectable_o(evict_uncorrectable)
  );

  // EVICT OUTPUT REGISTER
  logic                                evict_valid_q;
  d2h_data_t                           evict_q;
  logic                                evict_report_valid_q;
  vb_idx_t                             evict_report_idx_q;
  logic                                evict_report_write_back_q;
  line_addr_t                          evict_report_addr_q;
  logic                                evict_report_uncorrectable_q;
  logic       [GRANULE_CHECK_BITS-1:0] evict_report_syndrome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q        <= 1'b0;
      evict_report_valid_q <= 1'b0;
    end else begin
      evict_valid_q <= host_pop;
      evict_report_valid_q <= (host_pop && ((|evict_corrected) || (|evict_uncorrectable))) ||
          hbm_report_post;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_pop) begin
      evict_q.kind <= D2H_DATA_EVICT;
      evict_q.tag <= {TAG_SRC_VICTIM, 3'b000, evict_head.idx};
      evict_q.poison <= evict_poison_bit || (|evict_uncorrectable) || contain_i;
      evict_q.data <= evict_data;
    end
    if (hbm_report_post) begin
      evict_report_idx_q <= hbm_report_head.idx;
      evict_report_write_back_q <= 1'b1;
      evict_report_addr_q <= hbm_report_head.addr;
      evict_report_uncorrectable_q <= hbm_report_head.uncorrectable;
      evict_report_syndrome_q <= hbm_report_head.syndrome;
    end else if (host_pop) begin
      evict_report_idx_q <= evict_head.idx;
      evict_report_write_back_q <= 1'b0;
      evict_report_addr_q <= addr_i[dirty_addr_t'(evict_head.idx)];
      evict_report_uncorrectable_q <= |evict_uncorrectable;
      evict_report_syndrome_q <= first_syndrome(
          evict_syndrome, evict_corrected | evict_uncorrectable
      );
    end
  end

  assign d2h_data_sent_o = evict_valid_q;
  assign d2h_data_o = evict_q;

  assign evict_err_valid_o = evict_report_valid_q;
  assign evict_err_idx_o = evict_report_idx_q;
  assign evict_err_write_back_o = evict_report_write_back_q;
  assign evict_err_addr_o = evict_report_addr_q;
  assign evict_err_cls_o = evict_report_uncorrectable_q ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
  assign evict_err_syndrome_o = evict_report_syndrome_q;

  // WRITE-BACK QUEUE
  // Lines wait for the device memory interface as the RAM gave them and are corrected as they
  // leave, as EVICT lines are. The report of a corrected line waits for the EVICT report
  // register, and its place in the queue is given back only when the report is posted.
  hbm_entry_t hbm_in;
  hbm_entry_t hbm_head;
  logic       hbm_push;
  logic       hbm_push_ready;
  logic       hbm_fire;
  logic       hbm_release;  // a line without a report leaves
  out_count_t hbm_count;

  assign hbm_push = read_valid_q && !read_to_host_q && !read_to_snoop_q;

  assign hbm_in.addr = addr_i[dirty_addr_t'(read_entry_q)];
  assign hbm_in.idx = idx_of(read_entry_q);
  assign hbm_in.word = ram_rdata;

  // A skid register of two places, so the head is decoded straight from flops
  hdc_skid #(
      .T(hbm_entry_t)
  ) u_hbm_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hbm_push),
      .in_ready_o (hbm_push_ready),
      .in_data_i  (hbm_in),
      .out_valid_o(hbm_wr_valid_o),
      .out_ready_i(hbm_wr_ready_i),
      .out_data_o (hbm_head)
  );

  assign hbm_count = out_count_t'(hbm_wr_valid_o) + out_count_t'(!hbm_push_ready);

  assign hbm_fire  = hbm_wr_valid_o && hbm_wr_ready_i;

  // WRITE-BACK DECODE
  line_data_t                                        hbm_data;
  logic                                              hbm_poison_bit;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] hbm_syndrome;
  logic       [GRANULES-1:0]                         hbm_corrected;
  logic       [GRANULES-1:0]                         hbm_uncorrectable;
  logic                                              hbm_error;

  hdc_line_pecc_dec u_hbm_decode (
      .data_i         (hbm_head.word.data),
      .poison_i       (hbm_head.word.poison),
      .check_i        (hbm_head.word.check),
      .data_o         (hbm_data),
      .poison_o       (hbm_poison_bit),
      .syndrome_o     (hbm_syndrome),
      .corrected_o    (hbm_corrected),
      .uncorrectable_o(hbm_uncorrectable)
  );

  assign hbm_error = (|hbm_corrected) || (|hbm_uncorrectable);

  // Containment is taken in the first cycle a line is shown and held while it waits
  logic hbm_shown_q;
  logic hbm_contain_q;
  logic hbm_contain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hbm_shown_q   <= 1'b0;
      hbm_contain_q <= 1'b0;
    end else begin
      hbm_shown_q <= hbm_wr_valid_o && !hbm_wr_ready_i;
      if (hbm_wr_valid_o && !hbm_shown_q) hbm_contain_q <= contain_i;
    end
  end

  assign hbm_contain = hbm_shown_q ? hbm_contain_q : contain_i;

  assign hbm_wr_o.id = hbm_local_id_t'(hbm_head.idx);
  // The device memory offset is taken on the way out, off the path from the read port
  assign hbm_wr_o.addr = hbm_head.addr - {devmem_base_i, {PAGE_LINE_W{1'b0}}};
  assign hbm_wr_o.poison = hbm_poison_bit || (|hbm_uncorrectable) || hbm_contain;
  assign hbm_wr_o.mask = '1;
  assign hbm_wr_o.data = hbm_data;

  // WRITE-BACK REPORTS
  // The report keeps the line's address. While the error queue stays short of room, the write
  // response can free the entry and a new victim can take it before the report is posted.
  hbm_report_t hbm_report_in;
  logic        hbm_report_push;
  logic        hbm_report_ready;
  out_count_t  hbm_report_count;

  assign hbm_report_push = hbm_fire && hbm_error;
  assign hbm_report_in.addr = hbm_head.addr;
  assign hbm_report_in.idx = hbm_head.idx;
  assign hbm_report_in.uncorrectable = |hbm_uncorrectable;
  assign hbm_report_in.syndrome = first_syndrome(hbm_syndrome, hbm_corrected | hbm_uncorrectable);

  hdc_fifo #(
      .T    (hbm_report_t),
      .DEPTH(OUT_DEPTH)
  ) u_hbm_report_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hbm_report_push),
      .in_ready_o (hbm_report_ready),
      .in_data_i  (hbm_report_in),
      .out_valid_o(hbm_report_wait),
      .out_ready_i(hbm_report_post),
      .out_data_o (hbm_report_head),
      .count_o    (hbm_report_count)
  );

  assign hbm_report_post = hbm_report_wait && !read_hold_i;
  assign hbm_release = hbm_fire && !hbm_error;

  // A host line gives back its place in the queue as it leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_reserved_q <= '0;
      hbm_reserved_q  <= '0;
    end else begin
      host_reserved_q <= host_reserved_q + out_count_t'(host_read_go) - out_count_t'(host_pop);
      hbm_reserved_q  <= hbm_reserved_q + out_count_t'(hbm_read_go) - out_count_t'(hbm_release) -
          out_count_t'(hbm_report_post);
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_NEVER(host_queue_overflow_a, host_push && !host_push_ready)
  `HDC_ASSERT_NEVER(hbm_queue_overflow_a, hbm_push && !hbm_push_ready)
  `HDC_ASSERT(host_reserved_a, 32'(host_reserved_q) <= OUT_DEPTH && host_reserved_q >= host_count)
  `HDC_ASSERT(
      hbm_reserved_a,
      32'(hbm_reserved_q) <= OUT_DEPTH && 32'(hbm_reserved_q) >= 32'(hbm_count) + 32'(hbm_report_count))
  `HDC_ASSERT_NEVER(hbm_report_overflow_a, hbm_report_push && !hbm_report_ready)
  `HDC_ASSERT_NEVER(report_collision_a, hbm_report_post && host_pop)
  `HDC_ASSERT_STABLE(hbm_out_stable_a, hbm_wr_valid_o, hbm_wr_ready_i, hbm_wr_o)
  `HDC_ASSERT_NEVER(read_two_a, host_read_go && hbm_read_go)
  `HDC_ASSERT_NEVER(read_held_a, read_hold_i && read_issue)
  `HDC_ASSERT_NEVER(snoop_read_range_a, snoop_go_o && (32'(snoop_entry_i) >= DIRTY))
  `HDC_ASSERT_NEVER(write_range_a, write_i && (32'(write_entry_i) >= DIRTY))
  `HDC_ASSERT_NEVER(evict_pop_held_a, host_pop && read_hold_i)
  `HDC_ASSERT_KNOWN(evict_valid_known_a, {d2h_data_valid_o, d2h_data_sent_o})
  `HDC_COVER(evict_queue_full_c, host_count == out_count_t'(OUT_DEPTH))
  `HDC_COVER(evict_corrected_c, evict_report_valid_q && !evict_report_uncorrectable_q)
  `HDC_COVER(evict_uncorrectable_c, evict_report_valid_q && evict_report_uncorrectable_q)
  `HDC_COVER(hbm_report_waits_c, hbm_report_wait && read_hold_i)
  `HDC_COVER(hbm_corrected_c, hbm_report_push && !hbm_report_in.uncorrectable)
  `HDC_COVER(hbm_uncorrectable_c, hbm_report_push && hbm_report_in.uncorrectable)
`endif

  `HDC_ASSERT_INIT(dirty_count_a, DIRTY >= 2 && DIRTY <= ENTRIES)
  `HDC_ASSERT_INIT(hbm_queue_depth_a, OUT_DEPTH == 2)

endmodule
