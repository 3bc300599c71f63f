// Read return of the device memory interface: return RAM, its decode and the readers' queues.

`include "hdc_assert.svh"

module hdc_dmi_return
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned READERS = BANKS + 2  // banks, bias, host memory engine
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads accepted for AR, one-hot by reader
    input  logic       [READERS-1:0] issue_i,
    input  hbm_id_t                  issue_id_i,
    input  line_addr_t               issue_addr_i,
    output logic       [READERS-1:0] room_o,        // a return row to spare

    // AXI4 read data
    input logic                 hbm_rvalid_i,
    input logic                 hbm_rready_i,
    input logic [ HBM_ID_W-1:0] hbm_rid_i,
    input logic [LINE_BITS-1:0] hbm_rdata_i,
    input logic                 hbm_rresp_i,   // error bit
    input logic [ GRANULES-1:0] hbm_ruser_i,

    // Lines to the readers
    output logic        [READERS-1:0] out_valid_o,
    input  logic        [READERS-1:0] out_ready_i,
    output hbm_rd_rsp_t [READERS-1:0] out_rsp_o,
    output logic        [READERS-1:0] out_logged_o, // poisoned by a RAM error logged here

    output err_event_t err_o
);

  localparam int unsigned READER_BIAS = BANKS;
  localparam int unsigned READER_HM = BANKS + 1;

  // Return rows per reader, which bound its reads in flight. A bank gets one
  // row per tracker, so its device-memory fills are bounded by its trackers.
  localparam int unsigned BANK_SLOTS = 1 << TRK_IDX_W;
  localparam int unsigned RETURN_SLOTS = 8;  // bias and host memory engine
  localparam int unsigned SLOT_W = $clog2(BANK_SLOTS);
  localparam int unsigned CREDIT_W = $clog2(BANK_SLOTS + 1);
  localparam int unsigned BANK_ROWS = BANKS * BANK_SLOTS;
  localparam int unsigned RETURN_ROWS = BANK_ROWS + 2 * RETURN_SLOTS;
  localparam int unsigned ROW_W = $clog2(RETURN_ROWS);
  localparam int unsigned READER_W = $clog2(READERS);
  localparam int unsigned IDS = 1 << HBM_ID_W;
  // Four entries let one reader take a line every cycle behind the registered
  // pick, the RAM read and the decode, since the pick counts the line taken in its cycle
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Output queue entry
  typedef struct packed {
    logic        logged;
    hbm_rd_rsp_t rsp;
  } out_entry_t;

  // Return RAM row, poison coded with granule 0
  typedef struct packed {
    hbm_local_id_t id;
    logic          poison;
    line_check_t   check;
    line_data_t    data;
  } return_word_t;

  function automatic hbm_id_t axi_id(hbm_client_e client, hbm_local_id_t local_id);
    return {client, local_id};
  endfunction

  // Rows of the banks first, then those of the bias reader and the engine
  function automatic int unsigned reader_slots(int unsigned reader);
    return (reader < BANKS) ? BANK_SLOTS : RETURN_SLOTS;
  endfunction

  function automatic int unsigned reader_base(int unsigned reader);
    return (reader < BANKS) ? reader * BANK_SLOTS : BANK_ROWS + (reader - BANKS) * RETURN_SLOTS;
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

  // READ RETURN
  // Each reader owns rows of one return RAM (BANK_SLOTS for a bank,
  // RETURN_SLOTS for the others) and may have a read outstanding only for a
  // row it holds, so R is never stalled and a reader that is not ready backs
  // up into its own rows alone. A row is given back when the reader takes the
  // line. Lines leave a reader's rows in arrival order. A bank can hold back
  // its head line while it waits for a line buffer, and its write misses
  // leave buffers free for that line, so it always moves.
  logic        [ READERS-1:0][CREDIT_W-1:0] credits_q;
  logic        [ READERS-1:0][  SLOT_W-1:0] tail_q;
  logic        [ READERS-1:0][  SLOT_W-1:0] head_q;
  logic        [ READERS-1:0][CREDIT_W-1:0] stored_q;
  logic        [ READERS-1:0]               out_room;
  logic        [ READERS-1:0]               out_take;

  // R beat, registered before it is written, with its row chosen on the way
  // in so that the address of the wide RAM comes from flops
  logic                                     r_valid_q;
  logic        [ READERS-1:0]               r_write_q;
  logic        [   ROW_W-1:0]               r_row_q;
  hbm_rd_rsp_t                              r_rsp_q;
  hbm_client_e                              r_client;
  logic        [READER_W-1:0]               r_reader;
  logic        [ READERS-1:0]               r_select;
  logic        [ READERS-1:0][   ROW_W-1:0] r_row_of;
  logic        [   ROW_W-1:0]               r_row;
  hbm_rd_rsp_t                              r_rsp;
  logic                                     r_take;

  assign r_take   = hbm_rvalid_i && hbm_rready_i;
  assign r_client = hbm_client_e'(hbm_rid_i[HBM_LOCAL_ID_W+:HBM_CLIENT_W]);

  always_comb begin
    r_reader = READER_W'(READER_HM);
    r_rsp.id = hbm_rid_i[HBM_LOCAL_ID_W-1:0];
    case (r_client)
      HBM_CLIENT_BANK: begin
        r_reader = READER_W'(hbm_rid_i[TRK_IDX_W+:BANK_W]);
        r_rsp.id = hbm_local_id_t'(hbm_rid_i[TRK_IDX_W-1:0]);
      end
      HBM_CLIENT_BIAS: r_reader = READER_W'(READER_BIAS);
      default: r_reader = READER_W'(READER_HM);
    endcase
  end

  assign r_rsp.poison = (|hbm_ruser_i) || hbm_rresp_i;
  assign r_rsp.data   = hbm_rdata_i;

  always_comb begin
    r_row = '0;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      r_row = r_row | r_row_of[reader];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_write_q <= '0;
      r_row_q   <= '0;
    end else begin
      r_valid_q <= r_take;
      r_write_q <= r_take ? r_select : '0;
      if (r_take) r_row_q <= r_row;
    end
  end

  // The beat is encoded before its register, which holds it with its code
  line_check_t r_check;
  line_check_t r_check_q;

  hdc_line_pecc_enc u_return_encode (
      .data_i  (r_rsp.data),
      .poison_i(r_rsp.poison),
      .check_o (r_check)
  );

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_rsp_q   <= r_rsp;
      r_check_q <= r_check;
    end
  end

  // RETURN RAM READ
  // The pick is registered before it addresses the RAM, whose address fans
  // out to every macro. A reader is picked when it has a stored line and its
  // output queue has room for that line beside the three already on their way,
  // counting the line it hands over in this cycle. A line being written counts
  // as stored, because the registered pick reads its row a cycle later. This
  // saves back the cycle that the decode costs.
  logic         [READERS-1:0]                  pick_request;
  logic         [READERS-1:0]                  pick;
  logic                                        read_any;
  logic                                        pick_valid_q;
  logic         [READERS-1:0]                  pick_reader_q;
  logic         [  ROW_W-1:0]                  pick_row_q;
  logic                                        read_valid_q;
  logic         [READERS-1:0]                  read_reader_q;
  logic                                        decode_valid_q;
  logic         [READERS-1:0]                  decode_reader_q;
  logic         [READERS-1:0][      ROW_W-1:0] pick_row;
  logic         [  ROW_W-1:0]                  read_row;
  logic         [READERS-1:0][OUT_COUNT_W-1:0] out_count;
  return_word_t                                ram_rdata;
  return_word_t                                ram_wdata;

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_pick
    logic [OUT_COUNT_W+1:0] out_claimed;
    logic                   out_free;
    logic                   out_free_on_take;

    assign out_claimed = (OUT_COUNT_W + 2)'(out_count[reader]) +
        (OUT_COUNT_W + 2)'(decode_valid_q && decode_reader_q[reader]) +
        (OUT_COUNT_W + 2)'(read_valid_q && read_reader_q[reader]) +
        (OUT_COUNT_W + 2)'(pick_valid_q && pick_reader_q[reader]);
    // The reader's ready comes late, so it enters only at the last gate
    assign out_free = (out_claimed < (OUT_COUNT_W + 2)'(OUT_DEPTH));
    assign out_free_on_take = (out_claimed == (OUT_COUNT_W + 2)'(OUT_DEPTH));
    assign pick_request[reader] = ((stored_q[reader] != '0) || r_write_q[reader]) &&
        (out_free || (out_free_on_take && out_take[reader]));
    // Every reader's rows start on a multiple of its row count
    assign pick_row[reader] = pick[reader] ? (ROW_W'(reader_base(
        reader
    )) | ROW_W'(head_q[reader])) : '0;
  end

  hdc_rr_arb #(
      .N(READERS)
  ) u_return_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pick_request),
      .gnt_o    (pick),
      .advance_i(read_any)
  );

  assign read_any = |pick_request;

  always_comb begin
    read_row = '0;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      read_row = read_row | pick_row[reader];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      pick_reader_q <= '0;
      pick_row_q    <= '0;
      read_valid_q  <= 1'b0;
      read_reader_q <= '0;
    end else begin
      pick_valid_q  <= read_any;
      pick_reader_q <= pick;
      if (read_any) pick_row_q <= read_row;
      read_valid_q  <= pick_valid_q;
      read_reader_q <= pick_reader_q;
    end
  end

  assign ram_wdata.id = r_rsp_q.id;
  assign ram_wdata.poison = r_rsp_q.poison;
  assign ram_wdata.data = r_rsp_q.data;
  assign ram_wdata.check = r_check_q;

  hdc_ram_1r1w #(
      .DEPTH(RETURN_ROWS),
      .WIDTH($bits(return_word_t))
  ) u_return_ram (
      // The reset terms keep a random start state, seen at the first edge of reset before
      // the flops clear, from reaching outside the rows.
      .clk_i  (clk_i),
      .re_i   (pick_valid_q && rst_ni),
      .raddr_i(pick_row_q),
      .rdata_o(ram_rdata),
      .we_i   (r_valid_q && rst_ni),
      .waddr_i(r_row_q),
      .wdata_i(ram_wdata)
  );

  // RETURN RAM DECODE
  // The corrected line is registered before it reaches the output queues.
  line_data_t                                        read_data;
  logic                                              read_poison_bit;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] read_syndrome;
  logic       [GRANULES-1:0]                         read_corrected;
  logic       [GRANULES-1:0]                         read_uncorrectable;
  out_entry_t                                        decode_rsp_q;
  logic                                              decode_error_q;
  logic       [GRANULES-1:0]                         decode_in_error_q;
  logic       [GRANULES-1:0]                         decode_bad_q;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] decode_syndrome_q;

  hdc_line_pecc_dec u_return_decode (
      .data_i         (ram_rdata.data),
      .poison_i       (ram_rdata.poison),
      .check_i        (ram_rdata.check),
      .data_o         (read_data),
      .poison_o       (read_poison_bit),
      .syndrome_o     (read_syndrome),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q  <= 1'b0;
      decode_reader_q <= '0;
      decode_error_q  <= 1'b0;
    end else begin
      decode_valid_q  <= read_valid_q;
      decode_reader_q <= read_reader_q;
      decode_error_q  <= read_valid_q && ((|read_corrected) || (|read_uncorrectable));
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      decode_rsp_q.logged <= |read_uncorrectable;
      decode_rsp_q.rsp.id <= ram_rdata.id;
      decode_rsp_q.rsp.poison <= read_poison_bit || (|read_uncorrectable);
      decode_rsp_q.rsp.data <= read_data;
      decode_in_error_q <= read_corrected | read_uncorrectable;
      decode_bad_q <= read_uncorrectable;
      decode_syndrome_q <= read_syndrome;
    end
  end

  // RETURN ADDRESSES
  // The HBM address of every open read, by AXI ID, for error reports. A row is read here in the
  // cycle after the return RAM gives its ID, and an ID is not reused before its line is taken.
  hbm_id_t    read_id;
  line_addr_t report_addr;

  always_comb begin
    read_id = axi_id(HBM_CLIENT_HOSTMEM, ram_rdata.id);
    for (int unsigned reader = 0; reader < BANKS; reader++) begin
      if (read_reader_q[reader]) begin
        read_id = axi_id(HBM_CLIENT_BANK, {BANK_W'(reader), ram_rdata.id[TRK_IDX_W-1:0]});
      end
    end
    if (read_reader_q[READER_BIAS]) read_id = axi_id(HBM_CLIENT_BIAS, ram_rdata.id);
  end

  hdc_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH(LINE_ADDR_W)
  ) u_address_ram (
      .clk_i  (clk_i),
      .re_i   (read_valid_q && rst_ni),
      .raddr_i(read_id),
      .rdata_o(report_addr),
      .we_i   ((|issue_i) && rst_ni),
      .waddr_i(issue_id_i),
      .wdata_i(issue_addr_i)
  );

  // RETURN RAM ERROR REPORT
  err_event_t err_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_read_q <= '0;
    end else begin
      err_read_q.valid <= decode_valid_q && decode_error_q;
      if (decode_valid_q) begin
        err_read_q.cls <= (|decode_bad_q) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
        err_read_q.src <= ESRC_DMI;
        err_read_q.unit <= '0;
        err_read_q.syndrome <= first_syndrome(decode_syndrome_q, decode_in_error_q);
        err_read_q.addr <= report_addr;
      end
    end
  end

  assign err_o = err_read_q;

  // PER-READER STATE AND OUTPUT QUEUES
  // A line poisoned by an uncorrectable return RAM error is logged here alone, and its flag
  // keeps the reader from logging it again as poisoned input.
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_return
    localparam logic [SLOT_W-1:0] SLOT_MASK = SLOT_W'(reader_slots(reader) - 1);
    out_entry_t              out_head;
    logic                    write_here;
    logic                    read_here;
    logic                    issued_here;
    logic       [SLOT_W-1:0] tail_next;

    assign write_here = r_write_q[reader];
    assign read_here = read_any && pick[reader];
    assign issued_here = issue_i[reader];

    // A beat taken now lands behind the one written now
    assign tail_next = write_here ? ((tail_q[reader] + 1'b1) & SLOT_MASK) : tail_q[reader];
    assign r_select[reader] = (r_reader == READER_W'(reader));
    assign r_row_of[reader] = r_select[reader] ? (ROW_W'(reader_base(
        reader
    )) | ROW_W'(tail_next)) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credits_q[reader] <= CREDIT_W'(reader_slots(reader));
        tail_q[reader]    <= '0;
        head_q[reader]    <= '0;
        stored_q[reader]  <= '0;
      end else begin
        if (issued_here && !out_take[reader]) begin
          credits_q[reader] <= credits_q[reader] - 1'b1;
        end else if (out_take[reader] && !issued_here) begin
          credits_q[reader] <= credits_q[reader] + 1'b1;
        end
        tail_q[reader] <= tail_next;
        if (read_here) head_q[reader] <= (head_q[reader] + 1'b1) & SLOT_MASK;
        if (write_here && !read_here) begin
          stored_q[reader] <= stored_q[reader] + 1'b1;
        end else if (read_here && !write_here) begin
          stored_q[reader] <= stored_q[reader] - 1'b1;
        end
      end
    end

    assign room_o[reader] = (credits_q[reader] != '0);

    hdc_fifo #(
        .T    (out_entry_t),
        .DEPTH(OUT_DEPTH)
    ) u_out_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (decode_valid_q && decode_reader_q[reader]),
        .in_ready_o (out_room[reader]),
        .in_data_i  (decode_rsp_q),
        .out_valid_o(out_valid_o[reader]),
        .out_ready_i(out_ready_i[reader]),
        .out_data_o (out_head),
        .count_o    (out_count[reader])
    );

    assign out_rsp_o[reader] = out_head.rsp;
    assign out_logged_o[reader] = out_head.logged;

    assign out_take[reader] = out_valid_o[reader] && out_ready_i[reader];
  end

  // CHECKS
`ifndef SYNTHESIS
  // Every return row of a reader is free, reserved by a read, or holds its line
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_return_checks
    logic [  CREDIT_W:0] outstanding_q;
    logic [CREDIT_W+2:0] rows_held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + (CREDIT_W + 1)'(issue_i[reader]) -
            (CREDIT_W + 1)'(r_take && (r_reader == READER_W'(reader)));
      end
    end

    assign rows_held = (CREDIT_W + 3)'(credits_q[reader]) + (CREDIT_W + 3)'(outstanding_q) +
        (CREDIT_W + 3)'(r_write_q[reader]) +
        (CREDIT_W + 3)'(stored_q[reader]) +
        (CREDIT_W + 3)'(pick_valid_q && pick_reader_q[reader]) +
        (CREDIT_W + 3)'(read_valid_q && read_reader_q[reader]) +
        (CREDIT_W + 3)'(decode_valid_q && decode_reader_q[reader]) +
        (CREDIT_W + 3)'(out_count[reader]);

    `HDC_ASSERT(return_rows_a, rows_held == (CREDIT_W + 3)'(reader_slots(reader)))
    `HDC_ASSERT_NEVER(out_overflow_a,
                      decode_valid_q && decode_reader_q[reader] && !out_room[reader])
    `HDC_ASSERT_NEVER(return_without_row_a, issue_i[reader] && credits_q[reader] == '0)
    `HDC_ASSERT_NEVER(logged_without_poison_a,
                      out_valid_o[reader] && out_logged_o[reader] && !out_rsp_o[reader].poison)
    if (reader < BANKS) begin : gen_bank_cover
      `HDC_COVER(bank_past_eight_reads_c, outstanding_q > (CREDIT_W + 1)'(RETURN_SLOTS))
    end
  end

  `HDC_ASSERT(return_one_pick_a, $onehot0(pick))
  `HDC_ASSERT(return_one_write_a, $onehot0(r_write_q) && (r_valid_q == (|r_write_q)))
  `HDC_COVER(return_passes_stalled_c, (|(out_valid_o & ~out_ready_i)) && read_any)
  `HDC_COVER(poison_in_c, hbm_rvalid_i && (|hbm_ruser_i))
  `HDC_COVER(return_corrected_c, err_o.valid && (err_o.cls == ERR_CORRECTABLE))
  `HDC_COVER(return_uncorrectable_c, err_o.valid && (err_o.cls == ERR_UNCORRECTABLE))
  `HDC_ASSERT_NEVER(read_to_victim_a, r_take && (r_client == HBM_CLIENT_VICTIM))
  if (BANKS < MAX_BANKS) begin : gen_bank_range_check
    `HDC_ASSERT_NEVER(read_rsp_bank_range_a,
                      r_take && (r_client == HBM_CLIENT_BANK) &&
        (hbm_rid_i[TRK_IDX_W+:BANK_W] >= bank_id_t'(BANKS)))
  end
  `HDC_ASSERT_NEVER(issue_two_a, !$onehot0(issue_i))
`endif

endmodule
