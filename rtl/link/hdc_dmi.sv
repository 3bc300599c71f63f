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
    output logic        [BANKS-1:0] bank_rsp_logged_o, // poison already logged here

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
    output logic        bias_rd_rsp_logged_o,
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
    output logic        hm_rd_rsp_logged_o,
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
    input  logic [  GRANULES-1:0] hbm_ruser_i,

    // Return RAM and W queue errors
    output err_event_t err_read_o,
    output err_event_t err_write_o
);

  localparam int unsigned READERS = BANKS + 2;  // banks, bias, host memory engine
  localparam int unsigned READER_BIAS = BANKS;
  localparam int unsigned READER_HM = BANKS + 1;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned WRITER_VB = 0;
  localparam int unsigned WRITER_BIAS = 1;
  localparam int unsigned WRITER_HM = 2;
  localparam int unsigned W_DEPTH = 2;  // write data queued behind accepted AW, before the skid
  localparam int unsigned A_DEPTH = 2;  // AR and AW queues
  localparam int unsigned A_COUNT_W = $clog2(A_DEPTH + 1);

  localparam int unsigned META_W = LINE_BYTES + 1;  // strobes and poison
  localparam int unsigned META_CHECK_W = hdc_secded_pkg::check_bits(META_W);

  localparam logic [7:0] AXI_LEN_ONE = 8'd0;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Strobes and poison share one code, the data has one per granule
  typedef struct packed {
    line_addr_t              addr;        // for error reports
    logic [META_CHECK_W-1:0] meta_check;
    logic                    poison;
    line_mask_t              strb;
    line_check_t             check;
    line_data_t              data;
  } w_beat_t;

  typedef struct packed {
    hbm_id_t id;
    line_addr_t addr;
  } a_req_t;

  function automatic hbm_id_t axi_id(hbm_client_e client, hbm_local_id_t local_id);
    return {client, local_id};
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
  logic                                w_queued_valid;
  logic                                w_queued_ready;
  w_beat_t                             w_queued;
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

  // W QUEUE ENCODE
  assign w_in.addr = wr_winner.addr;
  assign w_in.poison = wr_winner.poison || contain_i;
  assign w_in.strb = wr_winner.mask;
  assign w_in.data = wr_winner.data;

  hdc_line_ecc_enc u_w_encode (
      .data_i (w_in.data),
      .check_o(w_in.check)
  );

  hdc_secded_enc #(
      .DATA_W(META_W)
  ) u_w_meta_encode (
      .data_i ({w_in.poison, w_in.strb}),
      .check_o(w_in.meta_check)
  );

  hdc_fifo #(
      .T    (w_beat_t),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_load),
      .in_ready_o (w_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_queued_valid),
      .out_ready_i(w_queued_ready),
      .out_data_o (w_queued),
      .count_o    (w_count)
  );

  // W OUTPUT STAGE
  // The last two places are an output register and a spare behind it, so the beat is decoded
  // straight from flops. The spare's ready is a register.
  logic    w_out_valid_q;
  logic    w_spare_valid_q;
  w_beat_t w_out_q;
  w_beat_t w_spare_q;
  w_beat_t w_next;  // the beat the output register takes on a load
  logic    w_load;
  logic    w_take;

  assign w_queued_ready = !w_spare_valid_q;
  assign w_take = w_queued_valid && w_queued_ready;
  assign w_load = hbm_wready_i || !w_out_valid_q;
  assign w_next = w_spare_valid_q ? w_spare_q : w_queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_valid_q   <= 1'b0;
      w_spare_valid_q <= 1'b0;
    end else if (w_load) begin
      w_out_valid_q   <= w_spare_valid_q || w_take;
      w_spare_valid_q <= 1'b0;
    end else if (w_take) begin
      w_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) w_out_q <= w_next;
    if (w_take && !w_load) w_spare_q <= w_queued;
  end

  assign hbm_wvalid_o = w_out_valid_q;
  assign w_out = w_out_q;

  assign hbm_awid_o = aw_out.id;
  assign hbm_awaddr_o = {aw_out.addr, LINE_OFFSET_W'(0)};
  assign hbm_awlen_o = AXI_LEN_ONE;
  assign hbm_awsize_o = AXI_SIZE_LINE;
  assign hbm_awburst_o = AXI_BURST_INCR;
  assign hbm_wlast_o = 1'b1;

  // W QUEUE DECODE
  // The head is corrected on its way to the W channel, so no line waits for WREADY without
  // its code. The head is stable while it waits, and so is the corrected beat.
  logic [    GRANULES-1:0][GRANULE_CHECK_BITS-1:0] w_syndrome;
  logic [    GRANULES-1:0]                         w_corrected;
  logic [    GRANULES-1:0]                         w_uncorrectable;
  logic [      META_W-1:0]                         w_meta;
  logic [META_CHECK_W-1:0]                         w_meta_syndrome;
  logic                                            w_meta_corrected;
  logic                                            w_meta_uncorrectable;
  logic                                            w_fire;
  logic                                            w_error;
  logic                                            w_bad;
  logic                                            w_poison;

  hdc_line_ecc_dec u_w_decode (
      .data_i         (w_out.data),
      .check_i        (w_out.check),
      .data_o         (hbm_wdata_o),
      .syndrome_o     (w_syndrome),
      .corrected_o    (w_corrected),
      .uncorrectable_o(w_uncorrectable)
  );

  hdc_secded_dec #(
      .DATA_W(META_W)
  ) u_w_meta_decode (
      .data_i         ({w_out.poison, w_out.strb}),
      .check_i        (w_out.meta_check),
      .data_o         (w_meta),
      .syndrome_o     (w_meta_syndrome),
      .corrected_o    (w_meta_corrected),
      .uncorrectable_o(w_meta_uncorrectable)
  );

  // Strobes that cannot be trusted are widened to the whole line, which is poisoned
  assign w_bad = w_meta_uncorrectable || (|w_uncorrectable);
  assign w_error = w_bad || w_meta_corrected || (|w_corrected);
  assign w_poison = w_meta[LINE_BYTES] || w_bad;
  assign hbm_wstrb_o = w_meta_uncorrectable ? '1 : w_meta[LINE_BYTES-1:0];
  assign w_fire = hbm_wvalid_o && hbm_wready_i;

  // W POISON
  // WUSER waits on every granule's decode, too long a path to the port, so it comes from a
  // register. The register is written every cycle from the decode of the beat the output
  // register holds in the next cycle, which makes it a pipelined copy of the code word's
  // verdict rather than a poison bit kept apart from its code.
  line_data_t                                            w_next_data;
  logic       [    GRANULES-1:0][GRANULE_CHECK_BITS-1:0] w_next_syndrome;
  logic       [    GRANULES-1:0]                         w_next_corrected;
  logic       [    GRANULES-1:0]                         w_next_uncorrectable;
  logic       [      META_W-1:0]                         w_next_meta;
  logic       [META_CHECK_W-1:0]                         w_next_meta_syndrome;
  logic                                                  w_next_meta_corrected;
  logic                                                  w_next_meta_uncorrectable;
  logic                                                  w_next_poison;
  logic                                                  w_poison_q;

  hdc_line_ecc_dec u_w_next_decode (
      .data_i         (w_next.data),
      .check_i        (w_next.check),
      .data_o         (w_next_data),
      .syndrome_o     (w_next_syndrome),
      .corrected_o    (w_next_corrected),
      .uncorrectable_o(w_next_uncorrectable)
  );

  hdc_secded_dec #(
      .DATA_W(META_W)
  ) u_w_next_meta_decode (
      .data_i         ({w_next.poison, w_next.strb}),
      .check_i        (w_next.meta_check),
      .data_o         (w_next_meta),
      .syndrome_o     (w_next_meta_syndrome),
      .corrected_o    (w_next_meta_corrected),
      .uncorrectable_o(w_next_meta_uncorrectable)
  );

  assign w_next_poison = w_next_meta[LINE_BYTES] || w_next_meta_uncorrectable ||
      (|w_next_uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_poison_q <= 1'b0;
    end else begin
      w_poison_q <= w_load ? w_next_poison : w_poison;
    end
  end

  assign hbm_wuser_o = {GRANULES{w_poison_q}};

  // Only the verdict of the next beat is used
  logic unused_next;
  assign unused_next = ^{w_next_data, w_next_syndrome, w_next_corrected, w_next_meta[LINE_BYTES-1:0],
                         w_next_meta_syndrome, w_next_meta_corrected};

  // W QUEUE ERROR REPORT
  err_event_t err_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_write_q <= '0;
    end else begin
      err_write_q.valid <= w_fire && w_error;
      if (w_fire) begin
        err_write_q.cls <= w_bad ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
        err_write_q.src <= ESRC_DMI;
        err_write_q.unit <= '0;
        err_write_q.syndrome <= ((|w_corrected) || (|w_uncorrectable)) ? first_syndrome(
            w_syndrome, w_corrected | w_uncorrectable
        ) : w_meta_syndrome;
        err_write_q.addr <= w_out.addr;
      end
    end
  end

  assign err_write_o = err_write_q;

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
  logic        [READERS-1:0] out_valid;
  logic        [READERS-1:0] out_ready;
  hbm_rd_rsp_t [READERS-1:0] out_rsp;
  logic        [READERS-1:0] out_logged;

  assign hbm_rready_o = active_q;

  hdc_dmi_return #(
      .CFG(CFG)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (rd_accept),
      .issue_id_i  (rd_winner.id),
      .issue_addr_i(rd_winner.addr),
      .room_o      (return_room),
      .hbm_rvalid_i(hbm_rvalid_i),
      .hbm_rready_i(hbm_rready_o),
      .hbm_rid_i   (hbm_rid_i),
      .hbm_rdata_i (hbm_rdata_i),
      .hbm_rresp_i (hbm_rresp_i[1]),
      .hbm_ruser_i (hbm_ruser_i),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_rsp_o   (out_rsp),
      .out_logged_o(out_logged),
      .err_o       (err_read_o)
  );

  // CLIENT RESPONSES
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_rsp
    assign out_ready[bank] = bank_rsp_ready_i[bank];
    assign bank_rsp_valid_o[bank] = out_valid[bank];
    assign bank_rsp_o[bank] = out_rsp[bank];
    assign bank_rsp_logged_o[bank] = out_logged[bank];
  end

  assign out_ready[READER_BIAS] = 1'b1;
  assign bias_rd_rsp_valid_o = out_valid[READER_BIAS];
  assign bias_rd_rsp_o = out_rsp[READER_BIAS];
  assign bias_rd_rsp_logged_o = out_logged[READER_BIAS];
  assign out_ready[READER_HM] = hm_rd_rsp_ready_i;
  assign hm_rd_rsp_valid_o = out_valid[READER_HM];
  assign hm_rd_rsp_o = out_rsp[READER_HM];
  assign hm_rd_rsp_logged_o = out_logged[READER_HM];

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
  `HDC_ASSERT_NEVER(write_rsp_to_bank_a, b_valid_q && (b_client == HBM_CLIENT_BANK))
  `HDC_ASSERT_KNOWN(axi_valid_known_a, {hbm_arvalid_o, hbm_awvalid_o, hbm_wvalid_o, hbm_rready_o,
                                        hbm_bready_o})
  `HDC_ASSERT_NEVER(w_spare_alone_a, w_spare_valid_q && !w_out_valid_q)
  `HDC_ASSERT_NEVER(w_poison_stale_a, hbm_wvalid_o && (w_poison_q != w_poison))
  `HDC_COVER(w_corrected_c, err_write_o.valid && (err_write_o.cls == ERR_CORRECTABLE))
  `HDC_COVER(w_uncorrectable_c, err_write_o.valid && (err_write_o.cls == ERR_UNCORRECTABLE))

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_reader_covers
    `HDC_COVER(reader_out_of_rows_c, rd_request[reader] && !return_room[reader])
  end
`endif

endmodule
