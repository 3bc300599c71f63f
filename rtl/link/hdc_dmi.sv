// Device memory interface: AXI4 master to the HBM controller.

`include "hdc_assert.svh"

module hdc_dmi
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Bank fills, read only
    input  logic        [BANKS-1:0] bank_rd_valid_i,
    output logic        [BANKS-1:0] bank_rd_ready_o,
    input  hbm_rd_req_t [BANKS-1:0] bank_rd_i,
    output logic        [BANKS-1:0] bank_rsp_valid_o,
    input  logic        [BANKS-1:0] bank_rsp_ready_i,
    output hbm_rd_rsp_t [BANKS-1:0] bank_rsp_o,

    // Victim write-back, write only
    input  logic        vb_wr_valid_i,
    output logic        vb_wr_ready_o,
    input  hbm_wr_req_t vb_wr_i,
    output logic        vb_wr_rsp_valid_o,
    output hbm_wr_rsp_t vb_wr_rsp_o,

    // Bias table
    input  logic        bias_rd_valid_i,
    output logic        bias_rd_ready_o,
    input  hbm_rd_req_t bias_rd_i,
    output logic        bias_rd_rsp_valid_o,
    output hbm_rd_rsp_t bias_rd_rsp_o,
    input  logic        bias_wr_valid_i,
    output logic        bias_wr_ready_o,
    input  hbm_wr_req_t bias_wr_i,
    output logic        bias_wr_rsp_valid_o,
    output hbm_wr_rsp_t bias_wr_rsp_o,

    // Host memory engine
    input  logic        hm_rd_valid_i,
    output logic        hm_rd_ready_o,
    input  hbm_rd_req_t hm_rd_i,
    output logic        hm_rd_rsp_valid_o,
    input  logic        hm_rd_rsp_ready_i,
    output hbm_rd_rsp_t hm_rd_rsp_o,
    input  logic        hm_wr_valid_i,
    output logic        hm_wr_ready_o,
    input  hbm_wr_req_t hm_wr_i,
    output logic        hm_wr_rsp_valid_o,
    output hbm_wr_rsp_t hm_wr_rsp_o,

    // AXI4 master
    output logic                  hbm_awvalid_o,
    input  logic                  hbm_awready_i,
    output logic [  HBM_ID_W-1:0] hbm_awid_o,
    output logic [AXI_ADDR_W-1:0] hbm_awaddr_o,
    output logic [           7:0] hbm_awlen_o,
    output logic [           2:0] hbm_awsize_o,
    output logic [           1:0] hbm_awburst_o,
    output logic                  hbm_wvalid_o,
    input  logic                  hbm_wready_i,
    output logic [ LINE_BITS-1:0] hbm_wdata_o,
    output logic [LINE_BYTES-1:0] hbm_wstrb_o,
    output logic                  hbm_wlast_o,
    output logic [  GRANULES-1:0] hbm_wuser_o,
    input  logic                  hbm_bvalid_i,
    output logic                  hbm_bready_o,
    input  logic [  HBM_ID_W-1:0] hbm_bid_i,
    input  logic [           1:0] hbm_bresp_i,
    output logic                  hbm_arvalid_o,
    input  logic                  hbm_arready_i,
    output logic [  HBM_ID_W-1:0] hbm_arid_o,
    output logic [AXI_ADDR_W-1:0] hbm_araddr_o,
    output logic [           7:0] hbm_arlen_o,
    output logic [           2:0] hbm_arsize_o,
    output logic [           1:0] hbm_arburst_o,
    input  logic                  hbm_rvalid_i,
    output logic                  hbm_rready_o,
    input  logic [  HBM_ID_W-1:0] hbm_rid_i,
    input  logic [ LINE_BITS-1:0] hbm_rdata_i,
    input  logic [           1:0] hbm_rresp_i,
    input  logic                  hbm_rlast_i,
    input  logic [  GRANULES-1:0] hbm_ruser_i
);

  localparam int unsigned READERS = BANKS + 2;  // banks, bias, host memory engine
  localparam int unsigned READER_BIAS = BANKS;
  localparam int unsigned READER_HM = BANKS + 1;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned WRITER_VB = 0;
  localparam int unsigned WRITER_BIAS = 1;
  localparam int unsigned WRITER_HM = 2;
  localparam int unsigned W_DEPTH = 4;  // write data queued behind accepted AW
  localparam int unsigned A_DEPTH = 2;  // AR and AW queues
  localparam int unsigned A_COUNT_W = $clog2(A_DEPTH + 1);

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
  // Three entries let one reader take a line every cycle behind the registered
  // pick and the RAM read, since the pick counts the line taken in its cycle
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  localparam logic [7:0] AXI_LEN_ONE = 8'd0;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [GRANULES-1:0]   user;
    logic [LINE_BYTES-1:0] strb;
    line_data_t            data;
  } w_beat_t;

  typedef struct packed {
    hbm_id_t id;
    line_addr_t addr;
  } a_req_t;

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

  // READ ADDRESS
  // AR and AW leave through two-entry queues whose ready is a register, so
  // ARREADY and AWREADY reach no client handshake in the same cycle.
  logic   [  READERS-1:0] rd_valid;
  logic   [  READERS-1:0] rd_grant;
  a_req_t [  READERS-1:0] rd_req;
  a_req_t                 rd_winner;
  a_req_t                 ar_out;
  logic                   ar_room;
  logic                   ar_load;
  logic   [A_COUNT_W-1:0] ar_count;

  logic   [  READERS-1:0] rd_request;
  logic   [  READERS-1:0] rd_accept;
  logic   [  READERS-1:0] return_room;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_rd
    assign rd_request[bank] = bank_rd_valid_i[bank];
    assign rd_req[bank].id = axi_id(
        HBM_CLIENT_BANK, {BANK_W'(bank), bank_rd_i[bank].id[TRK_IDX_W-1:0]}
    );
    assign rd_req[bank].addr = bank_rd_i[bank].addr;
  end

  assign rd_request[READER_BIAS] = bias_rd_valid_i;
  assign rd_req[READER_BIAS].id = axi_id(HBM_CLIENT_BIAS, bias_rd_i.id);
  assign rd_req[READER_BIAS].addr = bias_rd_i.addr;
  assign rd_request[READER_HM] = hm_rd_valid_i;
  assign rd_req[READER_HM].id = axi_id(HBM_CLIENT_HOSTMEM, hm_rd_i.id);
  assign rd_req[READER_HM].addr = hm_rd_i.addr;

  // A reader competes for AR only while it has a return row to spare
  assign rd_valid = rd_request & return_room;
  assign ar_load = (|rd_valid) && ar_room;

  hdc_rr_arb #(
      .N(READERS)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_valid),
      .gnt_o    (rd_grant),
      .advance_i(ar_load)
  );

  always_comb begin
    rd_winner = '0;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (rd_grant[reader]) rd_winner = rd_winner | rd_req[reader];
    end
  end

  hdc_fifo #(
      .T    (a_req_t),
      .DEPTH(A_DEPTH)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_load),
      .in_ready_o (ar_room),
      .in_data_i  (rd_winner),
      .out_valid_o(hbm_arvalid_o),
      .out_ready_i(hbm_arready_i),
      .out_data_o (ar_out),
      .count_o    (ar_count)
  );

  assign rd_accept = rd_grant & {READERS{ar_load}};
  assign bank_rd_ready_o = rd_accept[BANKS-1:0];
  assign bias_rd_ready_o = rd_accept[READER_BIAS];
  assign hm_rd_ready_o = rd_accept[READER_HM];

  assign hbm_arid_o = ar_out.id;
  assign hbm_araddr_o = {ar_out.addr, LINE_OFFSET_W'(0)};
  assign hbm_arlen_o = AXI_LEN_ONE;
  assign hbm_arsize_o = AXI_SIZE_LINE;
  assign hbm_arburst_o = AXI_BURST_INCR;

  // WRITE ADDRESS AND DATA
  // W beats leave in AW order through one queue, so each beat follows its own AW.
  logic        [          WRITERS-1:0] wr_valid;
  logic        [          WRITERS-1:0] wr_grant;
  hbm_wr_req_t [          WRITERS-1:0] wr_req;
  hbm_client_e [          WRITERS-1:0] wr_client;
  hbm_wr_req_t                         wr_winner;
  hbm_client_e                         wr_winner_client;
  a_req_t                              aw_in;
  a_req_t                              aw_out;
  logic                                aw_room;
  logic        [        A_COUNT_W-1:0] aw_count;
  logic                                wr_load;
  logic                                w_ready;
  w_beat_t                             w_in;
  w_beat_t                             w_out;
  logic        [$clog2(W_DEPTH+1)-1:0] w_count;

  assign wr_valid = {hm_wr_valid_i, bias_wr_valid_i, vb_wr_valid_i};
  assign wr_req = {hm_wr_i, bias_wr_i, vb_wr_i};
  assign wr_client[WRITER_VB] = HBM_CLIENT_VICTIM;
  assign wr_client[WRITER_BIAS] = HBM_CLIENT_BIAS;
  assign wr_client[WRITER_HM] = HBM_CLIENT_HOSTMEM;

  assign wr_load = (|wr_valid) && aw_room && w_ready;

  hdc_rr_arb #(
      .N(WRITERS)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_valid),
      .gnt_o    (wr_grant),
      .advance_i(wr_load)
  );

  always_comb begin
    wr_winner = '0;
    wr_winner_client = HBM_CLIENT_BANK;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      if (wr_grant[writer]) begin
        wr_winner = wr_winner | wr_req[writer];
        wr_winner_client = hbm_client_e'(wr_winner_client | wr_client[writer]);
      end
    end
  end

  assign aw_in.id   = axi_id(wr_winner_client, wr_winner.id);
  assign aw_in.addr = wr_winner.addr;

  hdc_fifo #(
      .T    (a_req_t),
      .DEPTH(A_DEPTH)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_load),
      .in_ready_o (aw_room),
      .in_data_i  (aw_in),
      .out_valid_o(hbm_awvalid_o),
      .out_ready_i(hbm_awready_i),
      .out_data_o (aw_out),
      .count_o    (aw_count)
  );

  assign vb_wr_ready_o = wr_grant[WRITER_VB] && wr_load;
  assign bias_wr_ready_o = wr_grant[WRITER_BIAS] && wr_load;
  assign hm_wr_ready_o = wr_grant[WRITER_HM] && wr_load;

  assign w_in.user = {GRANULES{wr_winner.poison || contain_i}};
  assign w_in.strb = wr_winner.mask;
  assign w_in.data = wr_winner.data;

  hdc_fifo #(
      .T    (w_beat_t),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_load),
      .in_ready_o (w_ready),
      .in_data_i  (w_in),
      .out_valid_o(hbm_wvalid_o),
      .out_ready_i(hbm_wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign hbm_awid_o = aw_out.id;
  assign hbm_awaddr_o = {aw_out.addr, LINE_OFFSET_W'(0)};
  assign hbm_awlen_o = AXI_LEN_ONE;
  assign hbm_awsize_o = AXI_SIZE_LINE;
  assign hbm_awburst_o = AXI_BURST_INCR;
  assign hbm_wdata_o = w_out.data;
  assign hbm_wstrb_o = w_out.strb;
  assign hbm_wuser_o = w_out.user;
  assign hbm_wlast_o = 1'b1;

  // READY OUT OF RESET
  // RREADY and BREADY stay low while the block is in reset, as every ready output does.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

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
  logic        [ READERS-1:0]               out_valid;
  logic        [ READERS-1:0]               out_ready;
  logic        [ READERS-1:0]               out_room;
  logic        [ READERS-1:0]               out_take;
  hbm_rd_rsp_t [ READERS-1:0]               out_rsp;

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

  assign hbm_rready_o = active_q;
  assign r_take = hbm_rvalid_i && hbm_rready_o;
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

  assign r_rsp.poison = (|hbm_ruser_i) || hbm_rresp_i[1];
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

  always_ff @(posedge clk_i) begin
    if (r_take) r_rsp_q <= r_rsp;
  end

  // RETURN RAM READ
  // The pick is registered before it addresses the RAM, whose address fans
  // out to every macro. A reader is picked when it has a stored line and its
  // output queue has room for that line beside the two already on their way,
  // counting the line it hands over in this cycle.
  logic        [ READERS-1:0]                  pick_request;
  logic        [ READERS-1:0]                  pick;
  logic                                        read_any;
  logic                                        pick_valid_q;
  logic        [ READERS-1:0]                  pick_reader_q;
  logic        [   ROW_W-1:0]                  pick_row_q;
  logic                                        read_valid_q;
  logic        [ READERS-1:0]                  read_reader_q;
  logic        [ READERS-1:0][      ROW_W-1:0] pick_row;
  logic        [   ROW_W-1:0]                  read_row;
  logic        [ READERS-1:0][OUT_COUNT_W-1:0] out_count;
  hbm_rd_rsp_t                                 ram_rdata;

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_pick
    logic [OUT_COUNT_W+1:0] out_claimed;

    assign out_claimed = (OUT_COUNT_W + 2)'(out_count[reader]) +
        (OUT_COUNT_W + 2)'(read_valid_q && read_reader_q[reader]) +
        (OUT_COUNT_W + 2)'(pick_valid_q && pick_reader_q[reader]);
    assign pick_request[reader] = (stored_q[reader] != '0) &&
        (out_claimed < (OUT_COUNT_W + 2)'(OUT_DEPTH) + (OUT_COUNT_W + 2)'(out_take[reader]));
    // Every reader's rows start on a multiple of its row count
    assign pick_row[reader] = pick[reader] ?
        (ROW_W'(reader_base(reader)) | ROW_W'(head_q[reader])) : '0;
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

  hdc_ram_1r1w #(
      .DEPTH(RETURN_ROWS),
      .WIDTH($bits(hbm_rd_rsp_t))
  ) u_return_ram (
      // The reset terms keep a random start state, seen at the first edge of reset before
      // the flops clear, from reaching outside the rows.
      .clk_i  (clk_i),
      .re_i   (pick_valid_q && rst_ni),
      .raddr_i(pick_row_q),
      .rdata_o(ram_rdata),
      .we_i   (r_valid_q && rst_ni),
      .waddr_i(r_row_q),
      .wdata_i(r_rsp_q)
  );

  // PER-READER STATE AND OUTPUT QUEUES
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_return
    localparam logic [SLOT_W-1:0] SLOT_MASK = SLOT_W'(reader_slots(reader) - 1);
    logic              write_here;
    logic              read_here;
    logic              issued_here;
    logic [SLOT_W-1:0] tail_next;

    assign write_here  = r_write_q[reader];
    assign read_here   = read_any && pick[reader];
    assign issued_here = rd_accept[reader];

    // A beat taken now lands behind the one written now
    assign tail_next = write_here ? ((tail_q[reader] + 1'b1) & SLOT_MASK) : tail_q[reader];
    assign r_select[reader] = (r_reader == READER_W'(reader));
    assign r_row_of[reader] = r_select[reader] ?
        (ROW_W'(reader_base(reader)) | ROW_W'(tail_next)) : '0;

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

    assign return_room[reader] = (credits_q[reader] != '0);

    hdc_fifo #(
        .T    (hbm_rd_rsp_t),
        .DEPTH(OUT_DEPTH)
    ) u_out_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (read_valid_q && read_reader_q[reader]),
        .in_ready_o (out_room[reader]),
        .in_data_i  (ram_rdata),
        .out_valid_o(out_valid[reader]),
        .out_ready_i(out_ready[reader]),
        .out_data_o (out_rsp[reader]),
        .count_o    (out_count[reader])
    );

    assign out_take[reader] = out_valid[reader] && out_ready[reader];
  end

  // CLIENT RESPONSES
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_rsp
    assign out_ready[bank] = bank_rsp_ready_i[bank];
    assign bank_rsp_valid_o[bank] = out_valid[bank];
    assign bank_rsp_o[bank] = out_rsp[bank];
  end

  assign out_ready[READER_BIAS] = 1'b1;
  assign bias_rd_rsp_valid_o = out_valid[READER_BIAS];
  assign bias_rd_rsp_o = out_rsp[READER_BIAS];
  assign out_ready[READER_HM] = hm_rd_rsp_ready_i;
  assign hm_rd_rsp_valid_o = out_valid[READER_HM];
  assign hm_rd_rsp_o = out_rsp[READER_HM];

  // WRITE RESPONSES
  logic        b_valid_q;
  hbm_id_t     b_id_q;
  logic        b_error_q;
  hbm_client_e b_client;
  hbm_wr_rsp_t b_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= hbm_bvalid_i && hbm_bready_o;
      if (hbm_bvalid_i && hbm_bready_o) begin
        b_id_q    <= hbm_bid_i;
        b_error_q <= hbm_bresp_i[1];
      end
    end
  end

  assign hbm_bready_o = active_q;
  assign b_client = hbm_client_e'(b_id_q[HBM_LOCAL_ID_W+:HBM_CLIENT_W]);
  assign b_rsp.id = b_id_q[HBM_LOCAL_ID_W-1:0];
  assign b_rsp.error = b_error_q;

  assign vb_wr_rsp_valid_o = b_valid_q && (b_client == HBM_CLIENT_VICTIM);
  assign vb_wr_rsp_o = b_rsp;
  assign bias_wr_rsp_valid_o = b_valid_q && (b_client == HBM_CLIENT_BIAS);
  assign bias_wr_rsp_o = b_rsp;
  assign hm_wr_rsp_valid_o = b_valid_q && (b_client == HBM_CLIENT_HOSTMEM);
  assign hm_wr_rsp_o = b_rsp;

  // Only the error bit of RRESP and BRESP matters, because EXOKAY is never asked for
  logic unused_status;
  assign unused_status = ^{w_count, ar_count, aw_count, hbm_rresp_i[0], hbm_bresp_i[0]};

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned IDS = 1 << HBM_ID_W;

  logic [IDS-1:0] reads_open_q;
  logic [IDS-1:0] writes_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      if (hbm_arvalid_o && hbm_arready_i) reads_open_q[hbm_arid_o] <= 1'b1;
      if (hbm_rvalid_i && hbm_rready_o) reads_open_q[hbm_rid_i] <= 1'b0;
      if (hbm_awvalid_o && hbm_awready_i) writes_open_q[hbm_awid_o] <= 1'b1;
      if (hbm_bvalid_i && hbm_bready_o) writes_open_q[hbm_bid_i] <= 1'b0;
    end
  end

  // One transaction per ID on each channel, and no response without a request
  `HDC_ASSERT_NEVER(read_id_reused_a, hbm_arvalid_o && hbm_arready_i && reads_open_q[hbm_arid_o])
  `HDC_ASSERT_NEVER(write_id_reused_a, hbm_awvalid_o && hbm_awready_i && writes_open_q[hbm_awid_o])
  `HDC_ASSERT_NEVER(read_rsp_unknown_id_a, hbm_rvalid_i && hbm_rready_o && !reads_open_q[hbm_rid_i])
  `HDC_ASSERT_NEVER(write_rsp_unknown_id_a, hbm_bvalid_i && !writes_open_q[hbm_bid_i])
  `HDC_ASSERT_NEVER(read_single_beat_a, hbm_rvalid_i && !hbm_rlast_i)

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_NEVER(
        bank_tracker_range_a,
        bank_rd_valid_i[bank] && (bank_rd_i[bank].id[HBM_LOCAL_ID_W-1:TRK_IDX_W] != '0))
    `HDC_ASSERT_STABLE(bank_rd_stable_a, bank_rd_valid_i[bank], bank_rd_ready_o[bank],
                       bank_rd_i[bank])
    `HDC_ASSERT_STABLE(bank_rsp_stable_a, bank_rsp_valid_o[bank], bank_rsp_ready_i[bank],
                       bank_rsp_o[bank])
  end

  `HDC_ASSERT(ar_one_grant_a, $onehot0(rd_grant))
  `HDC_ASSERT(aw_one_grant_a, $onehot0(wr_grant))
  `HDC_ASSERT_STABLE(vb_wr_stable_a, vb_wr_valid_i, vb_wr_ready_o, vb_wr_i)
  `HDC_ASSERT_STABLE(bias_rd_stable_a, bias_rd_valid_i, bias_rd_ready_o, bias_rd_i)
  `HDC_ASSERT_STABLE(bias_wr_stable_a, bias_wr_valid_i, bias_wr_ready_o, bias_wr_i)
  `HDC_ASSERT_STABLE(hm_rd_stable_a, hm_rd_valid_i, hm_rd_ready_o, hm_rd_i)
  `HDC_ASSERT_STABLE(hm_wr_stable_a, hm_wr_valid_i, hm_wr_ready_o, hm_wr_i)
  `HDC_ASSERT_STABLE(hm_rsp_stable_a, hm_rd_rsp_valid_o, hm_rd_rsp_ready_i, hm_rd_rsp_o)
  `HDC_ASSERT_STABLE(ar_stable_a, hbm_arvalid_o, hbm_arready_i, {hbm_arid_o, hbm_araddr_o})
  `HDC_ASSERT_STABLE(aw_stable_a, hbm_awvalid_o, hbm_awready_i, {hbm_awid_o, hbm_awaddr_o})
  `HDC_ASSERT_STABLE(w_stable_a, hbm_wvalid_o, hbm_wready_i, {hbm_wdata_o, hbm_wstrb_o, hbm_wuser_o
                     })
  `HDC_ASSERT_NEVER(read_to_victim_a, r_take && (r_client == HBM_CLIENT_VICTIM))
  `HDC_ASSERT_NEVER(write_rsp_to_bank_a, b_valid_q && (b_client == HBM_CLIENT_BANK))
  if (BANKS < MAX_BANKS) begin : gen_bank_range_check
    `HDC_ASSERT_NEVER(read_rsp_bank_range_a,
                      r_take && (r_client == HBM_CLIENT_BANK) &&
        (hbm_rid_i[TRK_IDX_W+:BANK_W] >= bank_id_t'(BANKS)))
  end
  `HDC_ASSERT_KNOWN(axi_valid_known_a, {hbm_arvalid_o, hbm_awvalid_o, hbm_wvalid_o, hbm_rready_o,
                                        hbm_bready_o})


  // Every return row of a reader is free, reserved by a read, or holds its line
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_return_checks
    logic [  CREDIT_W:0] outstanding_q;
    logic [CREDIT_W+2:0] rows_held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + (CREDIT_W + 1)'(rd_accept[reader]) -
            (CREDIT_W + 1)'(r_take && (r_reader == READER_W'(reader)));
      end
    end

    assign rows_held = (CREDIT_W + 3)'(credits_q[reader]) + (CREDIT_W + 3)'(outstanding_q) +
        (CREDIT_W + 3)'(r_write_q[reader]) +
        (CREDIT_W + 3)'(stored_q[reader]) +
        (CREDIT_W + 3)'(pick_valid_q && pick_reader_q[reader]) +
        (CREDIT_W + 3)'(read_valid_q && read_reader_q[reader]) +
        (CREDIT_W + 3)'(out_count[reader]);

    `HDC_ASSERT(return_rows_a, rows_held == (CREDIT_W + 3)'(reader_slots(reader)))
    `HDC_ASSERT_NEVER(out_overflow_a, read_valid_q && read_reader_q[reader] && !out_room[reader])
    `HDC_ASSERT_NEVER(return_without_row_a, rd_accept[reader] && credits_q[reader] == '0)
    `HDC_COVER(reader_out_of_rows_c, rd_request[reader] && !return_room[reader])
    if (reader < BANKS) begin : gen_bank_cover
      `HDC_COVER(bank_past_eight_reads_c, outstanding_q > (CREDIT_W + 1)'(RETURN_SLOTS))
    end
  end

  `HDC_ASSERT(return_one_pick_a, $onehot0(pick))
  `HDC_ASSERT(return_one_write_a, $onehot0(r_write_q) && (r_valid_q == (|r_write_q)))
  `HDC_COVER(return_passes_stalled_c, (|(out_valid & ~out_ready)) && read_any)
  `HDC_COVER(poison_in_c, hbm_rvalid_i && (|hbm_ruser_i))
`endif

endmodule
