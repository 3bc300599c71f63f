// Host link interface: the six coherence channels, credits and the receive pool.

`include "hdc_assert.svh"

module hdc_link
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned SNOOP_CREDITS = CFG.snoop_credits,
    localparam int unsigned BANKS = CFG.banks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // tag initialization done; credits start from zero
    input logic contain_i,

    // HOST COHERENCE PORT
    output logic                   host_d2h_req_valid_o,
    output logic [            2:0] host_d2h_req_op_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_req_tag_o,
    output logic [LINE_ADDR_W-1:0] host_d2h_req_addr_o,
    input  logic                   host_d2h_req_credit_i,
    output logic                   host_d2h_rsp_valid_o,
    output logic [            2:0] host_d2h_rsp_op_o,
    output logic [  SNP_TAG_W-1:0] host_d2h_rsp_tag_o,
    input  logic                   host_d2h_rsp_credit_i,
    output logic                   host_d2h_data_valid_o,
    output logic                   host_d2h_data_kind_o,
    output logic [  REQ_TAG_W-1:0] host_d2h_data_tag_o,
    output logic                   host_d2h_data_poison_o,
    output logic [  LINE_BITS-1:0] host_d2h_data_data_o,
    input  logic                   host_d2h_data_credit_i,
    input  logic                   host_h2d_snp_valid_i,
    input  logic [            1:0] host_h2d_snp_op_i,
    input  logic [  SNP_TAG_W-1:0] host_h2d_snp_tag_i,
    input  logic [LINE_ADDR_W-1:0] host_h2d_snp_addr_i,
    output logic                   host_h2d_snp_credit_o,
    input  logic                   host_h2d_rsp_valid_i,
    input  logic [            2:0] host_h2d_rsp_op_i,
    input  logic [  REQ_TAG_W-1:0] host_h2d_rsp_tag_i,
    output logic                   host_h2d_rsp_credit_o,
    input  logic                   host_h2d_data_valid_i,
    input  logic [  REQ_TAG_W-1:0] host_h2d_data_tag_i,
    input  logic                   host_h2d_data_poison_i,
    input  logic [  LINE_BITS-1:0] host_h2d_data_data_i,
    output logic                   host_h2d_data_credit_o,

    // Bank tracker slices
    input  logic       [BANKS-1:0] bank_req_valid_i,
    output logic       [BANKS-1:0] bank_req_ready_o,
    input  d2h_req_t   [BANKS-1:0] bank_req_i,
    output logic       [BANKS-1:0] bank_rsp_valid_o,
    output h2d_rsp_t   [BANKS-1:0] bank_rsp_o,
    output logic       [BANKS-1:0] bank_rx_note_valid_o,
    output rx_note_t   [BANKS-1:0] bank_rx_note_o,
    input  logic       [BANKS-1:0] bank_pool_rd_valid_i,
    output logic       [BANKS-1:0] bank_pool_rd_ready_o,
    input  pool_rd_t   [BANKS-1:0] bank_pool_rd_i,
    output logic       [BANKS-1:0] bank_pool_data_valid_o,
    output pool_data_t [BANKS-1:0] bank_pool_data_o,

    // Victim buffer
    input  logic      vb_req_valid_i,
    output logic      vb_req_ready_o,
    input  d2h_req_t  vb_req_i,
    output logic      vb_rsp_valid_o,
    output h2d_rsp_t  vb_rsp_o,
    input  logic      vb_data_valid_i,
    output logic      vb_data_ready_o,
    input  d2h_data_t vb_data_i,        // line taken in the cycle before

    // Snoop engine
    output logic      snp_valid_o,
    output h2d_snp_t  snp_o,
    input  logic      snp_free_i,        // a snoop is answered in full
    input  logic      snp_rsp_valid_i,
    output logic      snp_rsp_ready_o,
    input  d2h_rsp_t  snp_rsp_i,
    input  logic      snp_data_valid_i,
    output logic      snp_data_ready_o,
    input  d2h_data_t snp_data_i,

    output err_event_t err_o
);

  localparam int unsigned POOL_ENTRIES = CFG.rx_pool_entries;
  localparam int unsigned POOL_ADDR_W = $clog2(POOL_ENTRIES);
  localparam int unsigned RSP_CREDITS = CFG.h2d_rsp_credits;
  localparam int unsigned H2D_CREDIT_W = 8;

  localparam int unsigned POOL_WIDTH = LINE_BITS + LINE_CHECK_BITS + 1;  // data, check, poison

  typedef logic [H2D_CREDIT_W-1:0] h2d_credit_t;
  typedef logic [POOL_ADDR_W-1:0] pool_addr_t;

  typedef struct packed {
    logic        poison;
    line_check_t check;
    line_data_t  data;
  } pool_word_t;

  // ENABLE
  logic enabled_q;
  logic enable_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else if (enable_i) begin
      enabled_q <= 1'b1;
    end
  end

  assign enable_rise = enable_i && !enabled_q;

  // D2H CHANNELS
  hdc_link_d2h #(
      .BANKS(BANKS)
  ) u_d2h (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .contain_i             (contain_i),
      .host_d2h_req_valid_o  (host_d2h_req_valid_o),
      .host_d2h_req_op_o     (host_d2h_req_op_o),
      .host_d2h_req_tag_o    (host_d2h_req_tag_o),
      .host_d2h_req_addr_o   (host_d2h_req_addr_o),
      .host_d2h_req_credit_i (host_d2h_req_credit_i),
      .host_d2h_rsp_valid_o  (host_d2h_rsp_valid_o),
      .host_d2h_rsp_op_o     (host_d2h_rsp_op_o),
      .host_d2h_rsp_tag_o    (host_d2h_rsp_tag_o),
      .host_d2h_rsp_credit_i (host_d2h_rsp_credit_i),
      .host_d2h_data_valid_o (host_d2h_data_valid_o),
      .host_d2h_data_kind_o  (host_d2h_data_kind_o),
      .host_d2h_data_tag_o   (host_d2h_data_tag_o),
      .host_d2h_data_poison_o(host_d2h_data_poison_o),
      .host_d2h_data_data_o  (host_d2h_data_data_o),
      .host_d2h_data_credit_i(host_d2h_data_credit_i),
      .bank_req_valid_i      (bank_req_valid_i),
      .bank_req_ready_o      (bank_req_ready_o),
      .bank_req_i            (bank_req_i),
      .vb_req_valid_i        (vb_req_valid_i),
      .vb_req_ready_o        (vb_req_ready_o),
      .vb_req_i              (vb_req_i),
      .vb_data_valid_i       (vb_data_valid_i),
      .vb_data_ready_o       (vb_data_ready_o),
      .vb_data_i             (vb_data_i),
      .snp_rsp_valid_i       (snp_rsp_valid_i),
      .snp_rsp_ready_o       (snp_rsp_ready_o),
      .snp_rsp_i             (snp_rsp_i),
      .snp_data_valid_i      (snp_data_valid_i),
      .snp_data_ready_o      (snp_data_ready_o),
      .snp_data_i            (snp_data_i)
  );

  // H2D RESPONSE ROUTING
  logic                 rsp_valid_q;
  h2d_rsp_t             rsp_q;
  logic                 rsp_to_vb;
  bank_id_t             rsp_bank;
  logic     [BANKS-1:0] rsp_to_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= host_h2d_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_h2d_rsp_valid_i) begin
      rsp_q.op  <= h2d_rsp_op_e'(host_h2d_rsp_op_i);
      rsp_q.tag <= host_h2d_rsp_tag_i;
    end
  end

  assign rsp_to_vb = (rsp_q.tag[REQ_TAG_W-1] == TAG_SRC_VICTIM);
  assign rsp_bank  = rsp_q.tag[TRK_IDX_W+:BANK_W];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_rsp_route
    assign rsp_to_bank[bank] = rsp_valid_q && !rsp_to_vb && (rsp_bank == bank_id_t'(bank));
    assign bank_rsp_valid_o[bank] = rsp_to_bank[bank];
    assign bank_rsp_o[bank] = rsp_q;
  end

  assign vb_rsp_valid_o = rsp_valid_q && rsp_to_vb;
  assign vb_rsp_o = rsp_q;

  // RECEIVE POOL ALLOCATION
  logic       [POOL_ENTRIES-1:0] pool_free_q;
  logic       [POOL_ENTRIES-1:0] pool_alloc_onehot;
  logic       [POOL_ENTRIES-1:0] pool_release_onehot;
  pool_addr_t                    pool_alloc_entry;
  logic                          pool_any_free;

  always_comb begin
    pool_alloc_entry = '0;
    pool_any_free = 1'b0;
    for (int index = POOL_ENTRIES - 1; index >= 0; index--) begin
      if (pool_free_q[index]) begin
        pool_alloc_entry = pool_addr_t'(index);
        pool_any_free = 1'b1;
      end
    end
  end

  assign pool_alloc_onehot = host_h2d_data_valid_i ? (POOL_ENTRIES'(1) << pool_alloc_entry) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_free_q <= '1;
    end else begin
      pool_free_q <= (pool_free_q & ~pool_alloc_onehot) | pool_release_onehot;
    end
  end

  // RECEIVE POOL WRITE
  // Host data is registered before it is encoded and written. The note leaves one cycle after
  // the write, so a bank read issued on the note never meets the write in the same cycle.
  logic        land_valid_q;
  h2d_data_t   land_q;
  pool_addr_t  land_entry_q;
  line_check_t land_check;
  pool_word_t  land_word;
  logic        note_valid_q;
  rx_note_t    note_q;
  bank_id_t    note_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      note_valid_q <= 1'b0;
    end else begin
      land_valid_q <= host_h2d_data_valid_i;
      note_valid_q <= land_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_h2d_data_valid_i) begin
      land_q.tag    <= host_h2d_data_tag_i;
      land_q.poison <= host_h2d_data_poison_i;
      land_q.data   <= host_h2d_data_data_i;
      land_entry_q  <= pool_alloc_entry;
    end
    if (land_valid_q) begin
      note_q.trk    <= land_q.tag[TRK_IDX_W-1:0];
      note_q.entry  <= pool_idx_t'(land_entry_q);
      note_q.poison <= land_q.poison;
      note_bank_q   <= land_q.tag[TRK_IDX_W+:BANK_W];
    end
  end

  hdc_line_pecc_enc u_pool_encode (
      .data_i  (land_q.data),
      .poison_i(land_q.poison),
      .check_o (land_check)
  );

  assign land_word.poison = land_q.poison;
  assign land_word.check  = land_check;
  assign land_word.data   = land_q.data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_note
    assign bank_rx_note_valid_o[bank] = note_valid_q && (note_bank_q == bank_id_t'(bank));
    assign bank_rx_note_o[bank] = note_q;
  end

  // RECEIVE POOL READ
  logic                   err_room;
  logic       [BANKS-1:0] pool_rd_grant;
  logic                   pool_rd_fire;
  pool_rd_t               pool_rd_winner;
  bank_id_t               pool_rd_bank;
  pool_word_t             pool_rdata;

  hdc_rr_arb #(
      .N(BANKS)
  ) u_pool_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (bank_pool_rd_valid_i),
      .gnt_o    (pool_rd_grant),
      .advance_i(pool_rd_fire)
  );

  // A read starts only while the error queue has room for the report its decode may make.
  assign pool_rd_fire = (|bank_pool_rd_valid_i) && err_room;
  assign bank_pool_rd_ready_o = pool_rd_grant & {BANKS{err_room}};

  always_comb begin
    pool_rd_winner = '0;
    pool_rd_bank   = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (pool_rd_grant[bank]) begin
        pool_rd_winner = pool_rd_winner | bank_pool_rd_i[bank];
        pool_rd_bank   = pool_rd_bank | bank_id_t'(bank);
      end
    end
  end

  // The entry is freed a cycle after its read, off the path of the bank arbitration. Its credit
  // goes back to the host in the read's cycle, and the host cannot use it before the entry is
  // free again.
  // The grant and every bank's entry are registered apart from the winner's mux, which also
  // drives the pool RAM's address.
  logic                   release_valid_q;
  logic       [BANKS-1:0] release_grant_q;
  pool_addr_t [BANKS-1:0] release_entries_q;
  pool_addr_t             release_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q   <= 1'b0;
      release_grant_q   <= '0;
      release_entries_q <= '0;
    end else begin
      release_valid_q <= pool_rd_fire;
      release_grant_q <= pool_rd_grant;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        release_entries_q[bank] <= pool_addr_t'(bank_pool_rd_i[bank].entry);
      end
    end
  end

  always_comb begin
    release_entry = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (release_grant_q[bank]) release_entry = release_entry | release_entries_q[bank];
    end
  end

  assign pool_release_onehot = release_valid_q ? (POOL_ENTRIES'(1) << release_entry) : '0;

  hdc_ram_1r1w #(
      .DEPTH(POOL_ENTRIES),
      .WIDTH(POOL_WIDTH)
  ) u_pool_ram (
      .clk_i  (clk_i),
      .re_i   (pool_rd_fire),
      .raddr_i(pool_addr_t'(pool_rd_winner.entry)),
      .rdata_o(pool_rdata),
      .we_i   (land_valid_q),
      .waddr_i(land_entry_q),
      .wdata_i(land_word)
  );

  // RECEIVE POOL DECODE
  logic                                                        read_valid_q;
  bank_id_t                                                    read_bank_q;
  lb_idx_t                                                     read_lb_q;
  line_data_t                                                  read_data;
  logic       [          GRANULES-1:0][GRANULE_CHECK_BITS-1:0] read_syndrome;
  logic       [          GRANULES-1:0]                         read_corrected;
  logic       [          GRANULES-1:0]                         read_uncorrectable;
  logic                                                        read_poison_bit;
  logic                                                        read_poison;
  logic       [GRANULE_CHECK_BITS-1:0]                         read_first_syndrome;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pool_rd_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pool_rd_fire) begin
      read_bank_q <= pool_rd_bank;
      read_lb_q   <= pool_rd_winner.lb;
    end
  end

  hdc_line_pecc_dec u_pool_decode (
      .data_i         (pool_rdata.data),
      .poison_i       (pool_rdata.poison),
      .check_i        (pool_rdata.check),
      .data_o         (read_data),
      .poison_o       (read_poison_bit),
      .syndrome_o     (read_syndrome),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  assign read_poison = read_poison_bit || (|read_uncorrectable);

  always_comb begin
    read_first_syndrome = '0;
    for (int granule = GRANULES - 1; granule >= 0; granule--) begin
      if (read_corrected[granule] || read_uncorrectable[granule]) begin
        read_first_syndrome = read_syndrome[granule];
      end
    end
  end

  // POOL DATA TO THE BANKS
  // A line leaves two cycles after its read handshake, corrected or not.
  logic       data_valid_q;
  bank_id_t   data_bank_q;
  pool_data_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      data_bank_q   <= read_bank_q;
      data_q.lb     <= read_lb_q;
      data_q.poison <= read_poison;
      data_q.data   <= read_data;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_pool_data
    assign bank_pool_data_valid_o[bank] = data_valid_q && (data_bank_q == bank_id_t'(bank));
    assign bank_pool_data_o[bank] = data_q;
  end

  // ERRORS
  // A pool read error and a poisoned H2D line can report in one cycle, so both are queued.
  localparam int unsigned ERR_POOL = 0;
  localparam int unsigned ERR_POISON = 1;

  err_event_t [1:0] err_event;

  always_comb begin
    err_event = '0;
    err_event[ERR_POOL].valid = read_valid_q && ((|read_corrected) || (|read_uncorrectable));
    err_event[ERR_POOL].cls = (|read_uncorrectable) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
    err_event[ERR_POOL].src = ESRC_RX_POOL;
    err_event[ERR_POOL].unit = 4'(read_bank_q);
    err_event[ERR_POOL].syndrome = read_first_syndrome;
    err_event[ERR_POISON].valid = host_h2d_data_valid_i && host_h2d_data_poison_i;
    err_event[ERR_POISON].cls = ERR_POISON_IN;
    err_event[ERR_POISON].src = ESRC_RX_POOL;
    err_event[ERR_POISON].unit = 4'(host_h2d_data_tag_i[TRK_IDX_W+:BANK_W]);
  end

  hdc_err_queue #(
      .SOURCES(2),
      .DEPTH  (4)
  ) u_err_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(err_event),
      .room_o (err_room),
      .err_o  (err_o)
  );

  // H2D CREDITS TO THE HOST
  // Each channel owes the host its initial count from enable on, plus one for every slot freed.
  logic snoop_freed;
  logic rsp_freed;
  logic data_freed;

  assign snoop_freed = snp_free_i;
  assign rsp_freed   = host_h2d_rsp_valid_i;
  assign data_freed  = pool_rd_fire;

  h2d_credit_t snp_owed_q;
  h2d_credit_t rsp_owed_q;
  h2d_credit_t data_owed_q;
  h2d_credit_t snp_owed;
  h2d_credit_t rsp_owed;
  h2d_credit_t data_owed;
  logic        snp_credit_q;
  logic        rsp_credit_q;
  logic        data_credit_q;

  // A slot freed in the cycle is handed on at once and the count stays, otherwise one owed credit
  // goes out. The freed slot then only selects between values formed from the counts.
  assign snp_owed  = snoop_freed ? snp_owed_q : snp_owed_q - h2d_credit_t'(snp_owed_q != '0);
  assign rsp_owed  = rsp_freed ? rsp_owed_q : rsp_owed_q - h2d_credit_t'(rsp_owed_q != '0);
  assign data_owed = data_freed ? data_owed_q : data_owed_q - h2d_credit_t'(data_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_owed_q    <= '0;
      rsp_owed_q    <= '0;
      data_owed_q   <= '0;
      snp_credit_q  <= 1'b0;
      rsp_credit_q  <= 1'b0;
      data_credit_q <= 1'b0;
    end else if (enable_rise) begin
      snp_owed_q    <= h2d_credit_t'(SNOOP_CREDITS);
      rsp_owed_q    <= h2d_credit_t'(RSP_CREDITS);
      data_owed_q   <= h2d_credit_t'(POOL_ENTRIES);
      snp_credit_q  <= 1'b0;
      rsp_credit_q  <= 1'b0;
      data_credit_q <= 1'b0;
    end else begin
      snp_credit_q  <= snoop_freed || (snp_owed_q != '0);
      rsp_credit_q  <= rsp_freed || (rsp_owed_q != '0);
      data_credit_q <= data_freed || (data_owed_q != '0);
      snp_owed_q    <= snp_owed;
      rsp_owed_q    <= rsp_owed;
      data_owed_q   <= data_owed;
    end
  end

  assign host_h2d_snp_credit_o  = snp_credit_q;
  assign host_h2d_rsp_credit_o  = rsp_credit_q;
  assign host_h2d_data_credit_o = data_credit_q;

  // SNOOPS TO THE SNOOP ENGINE
  // Snoops are registered here like H2D responses. The engine adds its table write, so a snoop
  // reaches its bank after a GO presented in the same cycle (HP-E-14).
  logic     snp_valid_q;
  h2d_snp_t snp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= host_h2d_snp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_h2d_snp_valid_i) begin
      snp_q.op   <= h2d_snp_op_e'(host_h2d_snp_op_i);
      snp_q.tag  <= host_h2d_snp_tag_i;
      snp_q.addr <= host_h2d_snp_addr_i;
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o = snp_q;

  // CHECKS
`ifndef SYNTHESIS
  // Credits the host holds, counted from the pulses it was given
  h2d_credit_t host_snp_held_q;
  h2d_credit_t host_rsp_held_q;
  h2d_credit_t host_data_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_snp_held_q  <= '0;
      host_rsp_held_q  <= '0;
      host_data_held_q <= '0;
    end else begin
      host_snp_held_q  <= host_snp_held_q + h2d_credit_t'(snp_credit_q)
                          - h2d_credit_t'(host_h2d_snp_valid_i);
      host_rsp_held_q  <= host_rsp_held_q + h2d_credit_t'(rsp_credit_q)
                          - h2d_credit_t'(host_h2d_rsp_valid_i);
      host_data_held_q <= host_data_held_q + h2d_credit_t'(data_credit_q)
                          - h2d_credit_t'(host_h2d_data_valid_i);
    end
  end

  // Host protocol
  `HDC_ASSERT_NEVER(host_snp_without_credit_a, host_h2d_snp_valid_i && (host_snp_held_q == '0))
  `HDC_ASSERT_NEVER(host_rsp_without_credit_a, host_h2d_rsp_valid_i && (host_rsp_held_q == '0))
  `HDC_ASSERT_NEVER(host_data_without_credit_a, host_h2d_data_valid_i && (host_data_held_q == '0))
  `HDC_ASSERT_NEVER(host_data_to_victim_a,
                    host_h2d_data_valid_i && host_h2d_data_tag_i[REQ_TAG_W-1])
  if (BANKS < MAX_BANKS) begin : gen_bank_range_checks
    `HDC_ASSERT_NEVER(
        host_data_bank_range_a,
        host_h2d_data_valid_i && (host_h2d_data_tag_i[TRK_IDX_W+:BANK_W] >= bank_id_t'(BANKS)))
    `HDC_ASSERT_NEVER(host_rsp_bank_range_a,
                      host_h2d_rsp_valid_i && !host_h2d_rsp_tag_i[REQ_TAG_W-1] &&
                      (host_h2d_rsp_tag_i[TRK_IDX_W+:BANK_W] >= bank_id_t'(BANKS)))
  end
  `HDC_ASSERT_NEVER(
      host_rsp_victim_tag_a,
      host_h2d_rsp_valid_i && host_h2d_rsp_tag_i[REQ_TAG_W-1] && (host_h2d_rsp_tag_i[TRK_IDX_W+:BANK_W] != '0))

  // Credits given never exceed the slots behind them
  `HDC_ASSERT(
      data_credit_balance_a,
      !enabled_q || (32'(data_owed_q) + 32'(data_credit_q) + 32'(host_data_held_q) + 32'($countones
      (~pool_free_q)) - 32'(release_valid_q) == POOL_ENTRIES))
  `HDC_ASSERT(
      rsp_credit_balance_a,
      !enabled_q || (32'(rsp_owed_q) + 32'(rsp_credit_q) + 32'(host_rsp_held_q) == RSP_CREDITS))
  // Snoops passed to the engine and not yet freed
  h2d_credit_t snp_engine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_engine_q <= '0;
    end else begin
      snp_engine_q <= snp_engine_q + h2d_credit_t'(host_h2d_snp_valid_i) - h2d_credit_t'(snp_free_i);
    end
  end

  `HDC_ASSERT(
      snp_credit_balance_a,
      !enabled_q || (32'(snp_owed_q) + 32'(snp_credit_q) + 32'(host_snp_held_q) + 32'(snp_engine_q) == SNOOP_CREDITS))
  `HDC_ASSERT_NEVER(snp_free_unheld_a, snp_free_i && (snp_engine_q == '0))
  `HDC_ASSERT_NEVER(host_snp_reserved_op_a, host_h2d_snp_valid_i && (host_h2d_snp_op_i == 2'd3))
  `HDC_ASSERT_NEVER(enable_fall_a, enabled_q && !enable_i)
  `HDC_ASSERT_NEVER(credit_before_enable_a,
                    !enabled_q && (snp_credit_q || rsp_credit_q || data_credit_q))

  // Receive pool entries
  `HDC_ASSERT_NEVER(pool_alloc_none_free_a, host_h2d_data_valid_i && !pool_any_free)
  `HDC_ASSERT_NEVER(pool_read_free_entry_a,
                    pool_rd_fire && pool_free_q[pool_addr_t'(pool_rd_winner.entry)])
  `HDC_ASSERT_NEVER(
      pool_read_landing_entry_a,
      pool_rd_fire && land_valid_q && (pool_addr_t'(pool_rd_winner.entry) == land_entry_q))
  `HDC_ASSERT_NEVER(pool_entry_range_a, pool_rd_fire && (32'(pool_rd_winner.entry) >= POOL_ENTRIES))
  `HDC_ASSERT(pool_one_grant_a, $onehot0(pool_rd_grant))

  // Handshakes
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_handshake_checks
    `HDC_ASSERT_STABLE(bank_pool_rd_stable_a, bank_pool_rd_valid_i[bank],
                       bank_pool_rd_ready_o[bank], bank_pool_rd_i[bank])
  end
  `HDC_ASSERT_KNOWN(host_valid_known_a, {host_h2d_snp_valid_i, host_h2d_rsp_valid_i,
                                         host_h2d_data_valid_i})

  `HDC_COVER(pool_full_c, pool_free_q == '0)
`endif

  `HDC_ASSERT_INIT(pool_depth_a, POOL_ENTRIES <= (1 << POOL_IDX_W) && POOL_ENTRIES >= 2)
  `HDC_ASSERT_INIT(
      credit_width_a,
      POOL_ENTRIES < (1 << H2D_CREDIT_W) && RSP_CREDITS < (1 << H2D_CREDIT_W) && SNOOP_CREDITS < (1 << H2D_CREDIT_W))

endmodule
