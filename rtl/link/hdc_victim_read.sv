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
    input logic                     read_hold_i,  // no read may start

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

    // Host data and device memory writes
    output logic        d2h_data_valid_o,
    input  logic        d2h_data_ready_i,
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
  typedef logic [DIRTY_W-1:0] dirty_addr_t;
  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  function automatic vb_idx_t idx_of(entry_t entry);
    return vb_idx_of(32'(entry), DIRTY);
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

  always_comb begin
    decode_syndrome_o = '0;
    for (int granule = GRANULES - 1; granule >= 0; granule--) begin
      if (decode_corrected_o[granule] || decode_uncorrectable_o[granule]) begin
        decode_syndrome_o = read_syndrome[granule];
      end
    end
  end

  assign decode_valid_o = read_valid_q;
  assign decode_entry_o = read_entry_q;

  assign snoop_valid_o  = read_valid_q && read_to_snoop_q;
  assign snoop_poison_o = read_poison;
  assign snoop_data_o   = read_data;

  // OUTPUT QUEUES
  d2h_data_t   host_out;
  hbm_wr_req_t hbm_out;
  logic        host_push;
  logic        hbm_push;
  logic        host_push_ready;
  logic        hbm_push_ready;
  logic        host_fire;
  logic        hbm_fire;
  out_count_t  host_count;
  out_count_t  hbm_count;

  assign host_push = read_valid_q && read_to_host_q;
  assign hbm_push = read_valid_q && !read_to_host_q && !read_to_snoop_q;

  assign host_out.kind = D2H_DATA_EVICT;
  assign host_out.tag = {TAG_SRC_VICTIM, 3'b000, idx_of(read_entry_q)};
  assign host_out.poison = read_poison;
  assign host_out.data = read_data;

  assign hbm_out.id = hbm_local_id_t'(idx_of(read_entry_q));
  assign hbm_out.addr = addr_i[dirty_addr_t'(read_entry_q)] - {devmem_base_i, {PAGE_LINE_W{1'b0}}};
  assign hbm_out.poison = read_poison;
  assign hbm_out.mask = '1;
  assign hbm_out.data = read_data;

  hdc_fifo #(
      .T    (d2h_data_t),
      .DEPTH(OUT_DEPTH)
  ) u_host_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (host_push),
      .in_ready_o (host_push_ready),
      .in_data_i  (host_out),
      .out_valid_o(d2h_data_valid_o),
      .out_ready_i(d2h_data_ready_i),
      .out_data_o (d2h_data_o),
      .count_o    (host_count)
  );

  hdc_fifo #(
      .T    (hbm_wr_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_hbm_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hbm_push),
      .in_ready_o (hbm_push_ready),
      .in_data_i  (hbm_out),
      .out_valid_o(hbm_wr_valid_o),
      .out_ready_i(hbm_wr_ready_i),
      .out_data_o (hbm_wr_o),
      .count_o    (hbm_count)
  );

  assign host_fire = d2h_data_valid_o && d2h_data_ready_i;
  assign hbm_fire  = hbm_wr_valid_o && hbm_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_reserved_q <= '0;
      hbm_reserved_q  <= '0;
    end else begin
      host_reserved_q <= host_reserved_q + out_count_t'(host_read_go) - out_count_t'(host_fire);
      hbm_reserved_q  <= hbm_reserved_q + out_count_t'(hbm_read_go) - out_count_t'(hbm_fire);
    end
  end

  // CHECKS
`ifndef SYNTHESIS
  `HDC_ASSERT_NEVER(host_queue_overflow_a, host_push && !host_push_ready)
  `HDC_ASSERT_NEVER(hbm_queue_overflow_a, hbm_push && !hbm_push_ready)
  `HDC_ASSERT(host_reserved_a, 32'(host_reserved_q) <= OUT_DEPTH && host_reserved_q >= host_count)
  `HDC_ASSERT(hbm_reserved_a, 32'(hbm_reserved_q) <= OUT_DEPTH && hbm_reserved_q >= hbm_count)
  `HDC_ASSERT_NEVER(read_two_a, host_read_go && hbm_read_go)
  `HDC_ASSERT_NEVER(read_held_a, read_hold_i && read_issue)
  `HDC_ASSERT_NEVER(snoop_read_range_a, snoop_go_o && (32'(snoop_entry_i) >= DIRTY))
  `HDC_ASSERT_NEVER(write_range_a, write_i && (32'(write_entry_i) >= DIRTY))
`endif

  `HDC_ASSERT_INIT(dirty_count_a, DIRTY >= 2 && DIRTY <= ENTRIES)

endmodule
