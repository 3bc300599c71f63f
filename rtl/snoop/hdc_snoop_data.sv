// Snoop data buffer: staging of forwarded lines, the protected RAM and the data queue.

`include "hdc_assert.svh"

module hdc_snoop_data
  import hdc_pkg::*;
  import hdc_snoop_pkg::*;
#(
    parameter int unsigned BANKS = 8,
    parameter int unsigned SLOTS = 32,
    parameter  int unsigned STAGE_DEPTH = 2,  // snoops in flight per source, each with a staging place
    localparam int unsigned SOURCES = BANKS + 1  // banks, then the victim buffer
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Forwarded lines
    input logic      [BANKS-1:0] bank_data_valid_i,
    input snp_data_t [BANKS-1:0] bank_data_i,
    input logic                  vb_data_valid_i,
    input snp_data_t             vb_data_i,

    // Room for answers, reserved at issue
    input  logic [BANKS-1:0] bank_issue_i,    // snoop loaded for the bank
    input  logic [BANKS-1:0] bank_no_data_i,  // bank answer that brings no data
    output logic [BANKS-1:0] bank_room_o,
    input  logic             vb_issue_i,
    input  logic             vb_no_data_i,
    output logic             vb_room_o,

    // Snoop table
    output logic                   write_valid_o,  // line written into the buffer
    output snp_slot_t              write_slot_o,
    input  logic       [SLOTS-1:0] read_want_i,
    output logic                   read_issue_o,
    output snp_slot_t              read_slot_o,
    input  snp_tag_t   [SLOTS-1:0] tag_i,
    input  line_addr_t [SLOTS-1:0] addr_i,

    // Host link
    output logic      data_valid_o,
    input  logic      data_ready_i,
    output d2h_data_t data_o,
    output snp_slot_t data_slot_o,

    output err_event_t err_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned RAM_WIDTH = LINE_BITS + LINE_CHECK_BITS + 1;  // data, check, poison
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned VB_SOURCE = BANKS;

  typedef logic [SLOT_W-1:0] slot_addr_t;
  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;
  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  // STAGING
  // Banks have no ready on their data, so each source is given a snoop only while a staging
  // place is free for its answer. The buffer takes one line a cycle.
  logic         [SOURCES-1:0] stage_push;
  snp_data_t    [SOURCES-1:0] stage_in;
  logic         [SOURCES-1:0] stage_push_ready;
  logic         [SOURCES-1:0] stage_valid;
  snp_data_t    [SOURCES-1:0] stage_head;
  logic         [SOURCES-1:0] stage_grant;
  stage_count_t [SOURCES-1:0] stage_count;
  stage_count_t [SOURCES-1:0] reserved_q;
  logic         [SOURCES-1:0] reserve;
  logic         [SOURCES-1:0] unreserve;

  assign stage_push = {vb_data_valid_i, bank_data_valid_i};
  assign stage_in   = {vb_data_i, bank_data_i};
  assign reserve    = {vb_issue_i, bank_issue_i};
  assign unreserve  = {vb_no_data_i, bank_no_data_i};

  for (genvar source = 0; source < SOURCES; source++) begin : gen_stage
    hdc_fifo #(
        .T    (snp_data_t),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_push[source]),
        .in_ready_o (stage_push_ready[source]),
        .in_data_i  (stage_in[source]),
        .out_valid_o(stage_valid[source]),
        .out_ready_i(stage_grant[source]),
        .out_data_o (stage_head[source]),
        .count_o    (stage_count[source])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[source] <= '0;
      end else begin
        reserved_q[source] <= reserved_q[source] + stage_count_t'(reserve[source])
                              - stage_count_t'(unreserve[source])
                              - stage_count_t'(stage_grant[source]);
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_room
    assign bank_room_o[bank] = (reserved_q[bank] < stage_count_t'(STAGE_DEPTH));
  end

  assign vb_room_o = (reserved_q[VB_SOURCE] < stage_count_t'(STAGE_DEPTH));

  // BUFFER WRITE
  logic        write_any;
  snp_data_t   write_line;
  line_check_t write_check;
  snoop_word_t write_word;

  hdc_rr_arb #(
      .N(SOURCES)
  ) u_write_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (stage_valid),
      .gnt_o    (stage_grant),
      .advance_i(write_any)
  );

  assign write_any = |stage_valid;

  always_comb begin
    write_line = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (stage_grant[source]) write_line = write_line | stage_head[source];
    end
  end

  hdc_line_pecc_enc u_encode (
      .data_i  (write_line.data),
      .poison_i(write_line.poison),
      .check_o (write_check)
  );

  assign write_word.poison = write_line.poison;
  assign write_word.check  = write_check;
  assign write_word.data   = write_line.data;

  // The table marks the line present one cycle after the write, so a read never meets it.
  logic      written_q;
  snp_slot_t written_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= 1'b0;
      written_slot_q <= '0;
    end else begin
      written_q <= write_any;
      if (write_any) begin
        written_slot_q <= write_line.slot;
      end
    end
  end

  assign write_valid_o = written_q;
  assign write_slot_o  = written_slot_q;

  // BUFFER READ
  // The next line to send is picked into a register, and read from there. A line is read
  // only while the link can take one and no other line is on its way, so a line mostly waits
  // for its data credit in the RAM. The link's ready does not look at our valid.
  logic        [SLOTS-1:0] read_grant;
  logic                    pick_load;
  logic                    pick_valid_q;
  snp_slot_t               pick_slot;
  snp_slot_t               read_slot_q;  // picked slot, read when the link can take it
  logic                    read_go;
  out_count_t              out_reserved_q;
  snoop_word_t             ram_rdata;

  hdc_rr_arb #(
      .N(SLOTS)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (read_want_i),
      .gnt_o    (read_grant),
      .advance_i(pick_load)
  );

  always_comb begin
    pick_slot = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (read_grant[slot]) pick_slot = pick_slot | snp_slot_t'(slot);
    end
  end

  assign pick_load = (|read_want_i) && !pick_valid_q;
  assign read_go   = pick_valid_q && data_ready_i && (out_reserved_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      read_slot_q  <= '0;
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      read_slot_q  <= pick_slot;
    end else if (read_go) begin
      pick_valid_q <= 1'b0;
    end
  end

  assign read_issue_o = pick_load;
  assign read_slot_o  = pick_slot;

  hdc_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RAM_WIDTH)
  ) u_buffer_ram (
      .clk_i  (clk_i),
      .re_i   (read_go),
      .raddr_i(slot_addr_t'(read_slot_q)),
      .rdata_o(ram_rdata),
      .we_i   (write_any),
      .waddr_i(slot_addr_t'(write_line.slot)),
      .wdata_i(write_word)
  );

  // QUEUE WRITE
  // The line enters the queue as the RAM gave it, with its check bits and poison, and is
  // corrected as it leaves. The link can lose its credit to EVICT data after the read, so a
  // line can wait here for as long as the host holds its credits.
  logic       ram_valid_q;
  snp_slot_t  ram_slot_q;
  snoop_out_t out_in;
  snoop_out_t out_head;
  logic       out_push_ready;
  out_count_t out_count;
  logic       out_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q <= 1'b0;
      ram_slot_q  <= '0;
    end else begin
      ram_valid_q <= read_go;
      if (read_go) begin
        ram_slot_q <= read_slot_q;
      end
    end
  end

  // The table keeps the slot's tag and address until the line has left
  assign out_in.slot = ram_slot_q;
  assign out_in.tag = tag_i[slot_addr_t'(ram_slot_q)];
  assign out_in.contained = contain_i;
  assign out_in.word = ram_rdata;

  hdc_fifo #(
      .T    (snoop_out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ram_valid_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_in),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_fire = data_valid_o && data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_reserved_q <= '0;
    end else begin
      out_reserved_q <= out_reserved_q + out_count_t'(read_go) - out_count_t'(out_fire);
    end
  end

  // EXIT DECODE
  // The decode feeds the link's output register straight from the queue's flops. Containment
  // raised while the line waits is left to the link, which poisons at that register, because
  // the offered line must hold still.
  line_data_t                                                  exit_data;
  logic                                                        exit_poison_bit;
  logic       [          GRANULES-1:0][GRANULE_CHECK_BITS-1:0] exit_syndrome;
  logic       [          GRANULES-1:0]                         exit_corrected;
  logic       [          GRANULES-1:0]                         exit_uncorrectable;
  logic       [GRANULE_CHECK_BITS-1:0]                         exit_first_syndrome;

  hdc_line_pecc_dec u_decode (
      .data_i         (out_head.word.data),
      .poison_i       (out_head.word.poison),
      .check_i        (out_head.word.check),
      .data_o         (exit_data),
      .poison_o       (exit_poison_bit),
      .syndrome_o     (exit_syndrome),
      .corrected_o    (exit_corrected),
      .uncorrectable_o(exit_uncorrectable)
  );

  always_comb begin
    exit_first_syndrome = '0;
    for (int granule = GRANULES - 1; granule >= 0; granule--) begin
      if (exit_corrected[granule] || exit_uncorrectable[granule]) begin
        exit_first_syndrome = exit_syndrome[granule];
      end
    end
  end

  assign data_o.kind = D2H_DATA_SNOOP;
  assign data_o.tag = req_tag_t'(out_head.tag);
  assign data_o.poison = exit_poison_bit || (|exit_uncorrectable) || out_head.contained;
  assign data_o.data = exit_data;
  assign data_slot_o = out_head.slot;

  // ERRORS
  // The RAM and the queue hold one code word, so a line is reported once, as it leaves.
  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= out_fire && ((|exit_corrected) || (|exit_uncorrectable));
      err_q.cls <= (|exit_uncorrectable) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
      err_q.src <= ESRC_SNOOP;
      err_q.unit <= '0;
      err_q.syndrome <= exit_first_syndrome;
      err_q.addr <= addr_i[slot_addr_t'(out_head.slot)];
    end
  end

  assign err_o = err_q;

  // CHECKS
`ifndef SYNTHESIS
  for (genvar source = 0; source < SOURCES; source++) begin : gen_stage_checks
    `HDC_ASSERT_NEVER(stage_overflow_a, stage_push[source] && !stage_push_ready[source])
    `HDC_ASSERT(reserved_range_a, 32'(reserved_q[source]) <= STAGE_DEPTH)
    `HDC_ASSERT(reserved_covers_stage_a, reserved_q[source] >= stage_count[source])
    `HDC_ASSERT_NEVER(issue_without_room_a,
                      reserve[source] && (32'(reserved_q[source]) >= STAGE_DEPTH))
    `HDC_ASSERT_NEVER(release_unreserved_a, unreserve[source] && (reserved_q[source] == '0))
    `HDC_ASSERT_NEVER(data_unreserved_a, stage_push[source] && (reserved_q[source] == '0))
    `HDC_ASSERT_NEVER(stage_slot_range_a,
                      stage_push[source] && (32'(stage_in[source].slot) >= SLOTS))
  end
  `HDC_ASSERT_NEVER(out_overflow_a, ram_valid_q && !out_push_ready)
  `HDC_ASSERT(out_reserved_a, out_reserved_q >= out_count)
  `HDC_ASSERT_NEVER(read_while_written_a, read_go && write_any && (read_slot_q == write_line.slot))
  `HDC_ASSERT_STABLE(data_stable_a, data_valid_o, data_ready_i, data_o)
  `HDC_ASSERT(write_one_grant_a, $onehot0(stage_grant))
  `HDC_COVER(line_waits_c, data_valid_o && !data_ready_i)
  `HDC_COVER(exit_corrected_c, err_q.valid && (err_q.cls == ERR_CORRECTABLE))
  `HDC_COVER(exit_uncorrectable_c, err_q.valid && (err_q.cls == ERR_UNCORRECTABLE))
`endif

  `HDC_ASSERT_INIT(shape_a, SLOTS >= 2 && SLOTS <= (1 << SNP_SLOT_W) && STAGE_DEPTH >= 1)

endmodule
