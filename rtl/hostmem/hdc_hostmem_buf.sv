// Line buffer of the host memory engine, with its fill, merge and read-out paths.

`include "hdc_assert.svh"

module hdc_hostmem_buf
  import hdc_pkg::*;
  import hdc_hostmem_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned TRACKERS = CFG.hm_trackers,
    localparam int unsigned ROW_W = $clog2(TRACKERS)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       contain_i,
    input logic       flip_active_i,
    input page_addr_t flip_page_i,

    // Tracker view
    input logic       [TRACKERS-1:0] trk_write_i,
    input line_addr_t [TRACKERS-1:0] trk_addr_i,

    // Host write data
    input  logic                   host_we_i,
    input  logic       [ROW_W-1:0] host_trk_i,
    input  line_data_t             host_data_i,
    input  line_mask_t             host_mask_i,
    input  logic                   host_poison_i,
    input  logic                   host_wait_i,    // a host write is presented
    output logic                   host_block_o,   // a fill owns the write port this cycle

    // Fills from HBM and from the banks
    input  logic                    hbm_rsp_valid_i,
    output logic                    hbm_rsp_ready_o,
    input  hbm_rd_rsp_t             hbm_rsp_i,
    input  logic                    hbm_rsp_logged_i,
    input  logic        [BANKS-1:0] ss_data_valid_i,
    input  ss_data_t    [BANKS-1:0] ss_data_i,
    output logic        [BANKS-1:0] stage_pop_o,
    output logic                    fill_valid_o,
    output logic        [ROW_W-1:0] fill_trk_o,
    output logic                    fill_hbm_poison_o, // poisoned or failed HBM read

    // Read completions
    input  logic                   cpl_req_valid_i,
    output logic                   cpl_req_ready_o,
    input  cpl_req_t               cpl_req_i,
    output logic                   rd_cpl_valid_o,
    input  logic                   rd_cpl_ready_i,
    output hm_rd_cpl_t             rd_cpl_o,
    output logic                   presented_valid_o,  // loaded into the output register
    output logic       [ROW_W-1:0] presented_trk_o,
    output logic                   retry_valid_o,      // read dropped, the output was busy
    output logic       [ROW_W-1:0] retry_trk_o,
    output logic                   done_valid_o,
    output logic       [ROW_W-1:0] done_trk_o,

    // Host bytes to HBM
    input  logic         wr_pick_valid_i,
    output logic         wr_pick_ready_o,
    input  hbm_wr_pick_t wr_pick_i,
    output logic         hbm_wr_valid_o,
    input  logic         hbm_wr_ready_i,
    output hbm_wr_req_t  hbm_wr_o,

    // Errors found in the buffer
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_event_t err_o
);

  localparam int unsigned STAGE_DEPTH = CFG.self_snoop_trackers;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned SOURCES = BANKS + 1;  // staged bank data, then HBM
  localparam int unsigned SOURCE_HBM = BANKS;

  // SELF-SNOOP DATA STAGING
  // Bank data comes without a ready. The engine keeps at most STAGE_DEPTH self-snoops
  // outstanding per bank, so each bank's queue always has room.
  logic     [BANKS-1:0]                    stage_valid;
  logic     [BANKS-1:0]                    stage_room;
  ss_data_t [BANKS-1:0]                    stage_head;
  logic     [BANKS-1:0][STAGE_COUNT_W-1:0] stage_count;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_stage
    hdc_fifo #(
        .T    (ss_data_t),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ss_data_valid_i[bank]),
        .in_ready_o (stage_room[bank]),
        .in_data_i  (ss_data_i[bank]),
        .out_valid_o(stage_valid[bank]),
        .out_ready_i(stage_pop_o[bank]),
        .out_data_o (stage_head[bank]),
        .count_o    (stage_count[bank])
    );
  end

  // FILL SELECT
  logic     [SOURCES-1:0] source_valid;
  logic     [SOURCES-1:0] source_grant;
  logic     [SOURCES-1:0] source_merge;
  ss_data_t [SOURCES-1:0] source;
  ss_data_t               winner;
  logic                   winner_merge;
  logic                   f0_go;
  logic                   merge_read;
  logic                   f1_valid_q;
  logic                   f1_pend_q;  // merge whose host bytes are not yet read
  logic                   f1_merge_q;  // host bytes of the merge arrive
  logic                   f1_hbm_q;  // read from HBM, its poison not yet logged
  ss_data_t               f1_q;
  logic                   f1_write;
  logic                   host_turn_q;  // a host write was held for the fill last time
  logic                   event_room;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_source
    assign source_valid[bank] = stage_valid[bank];
    assign source[bank] = stage_head[bank];
    assign source_merge[bank] = trk_write_i[stage_head[bank].trk[ROW_W-1:0]];
  end

  assign source_valid[SOURCE_HBM] = hbm_rsp_valid_i;
  assign source[SOURCE_HBM] = '{
          trk: hbm_rsp_i.id[HM_TRK_W-1:0],
          poison: hbm_rsp_i.poison,
          data: hbm_rsp_i.data
      };
  assign source_merge[SOURCE_HBM] = 1'b0;

  hdc_rr_arb #(
      .N(SOURCES)
  ) u_fill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (source_valid),
      .gnt_o    (source_grant),
      .advance_i(f0_go)
  );

  always_comb begin
    winner = '0;
    for (int unsigned index = 0; index < SOURCES; index++) begin
      if (source_grant[index]) winner = winner | source[index];
    end
  end

  // Fills move into the stage as it writes. A merge reads the host bytes from the stage,
  // ahead of the other readers, so the read port is settled from flops.
  assign winner_merge = |(source_grant & source_merge);
  assign f1_write = f1_valid_q && !f1_pend_q && !f1_merge_q && !host_turn_q;
  assign f0_go = (|source_valid) && (!f1_valid_q || f1_write);
  assign merge_read = f1_pend_q && event_room;
  assign stage_pop_o = source_grant[BANKS-1:0] & {BANKS{f0_go}};
  assign hbm_rsp_ready_o = source_grant[SOURCE_HBM] && f0_go;

  // FILL STAGE
  line_data_t merged_data;
  logic       merged_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_pend_q  <= 1'b0;
      f1_merge_q <= 1'b0;
      f1_hbm_q   <= 1'b0;
    end else if (f0_go) begin
      f1_valid_q <= 1'b1;
      f1_pend_q  <= winner_merge;
      f1_merge_q <= 1'b0;
      f1_hbm_q   <= source_grant[SOURCE_HBM] && !hbm_rsp_logged_i;
    end else begin
      if (f1_write) f1_valid_q <= 1'b0;
      if (merge_read) f1_pend_q <= 1'b0;
      f1_merge_q <= merge_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_go) begin
      f1_q <= winner;
    end else if (f1_merge_q) begin
      f1_q.data   <= merged_data;
      f1_q.poison <= merged_poison;
    end
  end

  // WRITE PORT
  // Fills and host writes share the port. A fill owns it unless a host write was held
  // for it last time, so neither side waits more than one cycle. The fill gives the host's
  // turn up even when the write is not taken, so that its write does not wait for the
  // host handshake.
  logic                   buffer_we;
  logic       [ROW_W-1:0] buffer_wtrk;
  lb_word_t               buffer_wword;
  logic                   write_we_q;
  logic       [ROW_W-1:0] write_trk_q;
  line_data_t             write_data_q;
  line_mask_t             write_mask_q;
  logic                   write_poison_q;

  assign host_block_o = f1_valid_q && !f1_pend_q && !f1_merge_q && !host_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_turn_q <= 1'b0;
    end else if (host_block_o && host_wait_i) begin
      host_turn_q <= 1'b1;
    end else if (f1_valid_q && !f1_pend_q && !f1_merge_q) begin
      host_turn_q <= 1'b0;
    end
  end

  // The write is registered ahead of the RAM, so the host port's valid and data reach
  // flops only. A row lands one cycle after its write is chosen. This is safe because no
  // read of a row is issued in the cycle after its write, which read_before_land_a checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_we_q <= 1'b0;
    end else begin
      write_we_q <= host_we_i || f1_write;
    end
  end

  always_ff @(posedge clk_i) begin
    write_trk_q    <= host_we_i ? host_trk_i : f1_q.trk[ROW_W-1:0];
    write_data_q   <= host_we_i ? host_data_i : f1_q.data;
    write_mask_q   <= host_we_i ? host_mask_i : '1;
    write_poison_q <= host_we_i ? host_poison_i : f1_q.poison;
  end

  assign buffer_we = write_we_q;
  assign buffer_wtrk = write_trk_q;
  assign buffer_wword.data = write_data_q;
  assign buffer_wword.mask = write_mask_q;
  assign buffer_wword.poison = write_poison_q;

  hdc_line_ecc_enc u_data_encode (
      .data_i (buffer_wword.data),
      .check_o(buffer_wword.check)
  );

  hdc_secded_enc #(
      .DATA_W(LB_META_W)
  ) u_meta_encode (
      .data_i ({write_poison_q, write_mask_q}),
      .check_o(buffer_wword.meta_check)
  );

  assign fill_valid_o = f1_write;
  assign fill_trk_o = f1_q.trk[ROW_W-1:0];
  assign fill_hbm_poison_o = f1_write && f1_hbm_q && f1_q.poison;

  // READ PORT
  // A merge has the port first. Completions and HBM writes take turns for the rest, and
  // each is issued only when its queue and the error queue have room for the result.
  logic                             out_valid_q;
  logic                             ready_seen_q;
  logic         [  OUT_COUNT_W-1:0] write_count;
  logic         [EVENT_COUNT_W-1:0] event_count;
  logic                             cpl_can;
  logic                             write_can;
  logic         [              1:0] read_grant;
  logic                             cpl_take;
  logic                             write_take;
  logic                             buffer_re;
  logic         [        ROW_W-1:0] buffer_rtrk;
  lb_word_t                         buffer_rword;
  lb_read_e                         read_kind_q;
  logic         [        ROW_W-1:0] read_trk_q;
  cpl_req_t                         read_cpl_q;
  hbm_wr_pick_t                     read_write_q;

  assign event_room = (32'(event_count) + 32'(read_kind_q != READ_NONE)) < EVENT_DEPTH;
  assign cpl_can = cpl_req_valid_i && !merge_read && event_room && (!out_valid_q || ready_seen_q);
  assign write_can = wr_pick_valid_i && !merge_read && event_room &&
      ((32'(write_count) + 32'(read_kind_q == READ_WRITE)) < OUT_DEPTH);

  hdc_rr_arb #(
      .N(2)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ({write_can, cpl_can}),
      .gnt_o    (read_grant),
      .advance_i(cpl_take || write_take)
  );

  assign cpl_take = read_grant[0];
  assign write_take = read_grant[1];
  assign cpl_req_ready_o = cpl_take;
  assign wr_pick_ready_o = write_take;

  assign buffer_re = merge_read || (cpl_take && !cpl_req_i.zero) || write_take;
  always_comb begin
    buffer_rtrk = wr_pick_i.trk[ROW_W-1:0];
    if (merge_read) begin
      buffer_rtrk = f1_q.trk[ROW_W-1:0];
    end else if (cpl_take) begin
      buffer_rtrk = cpl_req_i.trk[ROW_W-1:0];
    end
  end

  hdc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH($bits(lb_word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (buffer_re),
      .raddr_i(buffer_rtrk),
      .rdata_o(buffer_rword),
      .we_i   (buffer_we),
      .waddr_i(buffer_wtrk),
      .wdata_i(buffer_wword)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q <= READ_NONE;
    end else if (merge_read) begin
      read_kind_q <= READ_MERGE;
    end else if (cpl_take) begin
      read_kind_q <= READ_CPL;
    end else if (write_take) begin
      read_kind_q <= READ_WRITE;
    end else begin
      read_kind_q <= READ_NONE;
    end
  end

  // The read's fields are loaded every cycle and used only when read_kind_q names them, so
  // the late grant reaches the read address alone and not the enables of these registers.
  always_ff @(posedge clk_i) begin
    read_trk_q   <= buffer_rtrk;
    read_cpl_q   <= cpl_req_i;
    read_write_q <= wr_pick_i;
  end

  // CORRECTION
  line_data_t                                               fixed_data;
  logic       [       GRANULES-1:0][GRANULE_CHECK_BITS-1:0] data_syndrome;
  logic       [       GRANULES-1:0]                         data_corrected;
  logic       [       GRANULES-1:0]                         data_bad;
  logic       [      LB_META_W-1:0]                         fixed_meta;
  logic       [LB_META_CHECK_W-1:0]                         meta_syndrome;
  logic                                                     meta_corrected;
  logic                                                     meta_bad;
  logic                                                     read_zero;
  logic                                                     read_bad;
  logic                                                     read_fixed;
  line_mask_t                                               read_mask;
  logic                                                     read_poison;

  hdc_line_ecc_dec u_data_decode (
      .data_i         (buffer_rword.data),
      .check_i        (buffer_rword.check),
      .data_o         (fixed_data),
      .syndrome_o     (data_syndrome),
      .corrected_o    (data_corrected),
      .uncorrectable_o(data_bad)
  );

  hdc_secded_dec #(
      .DATA_W(LB_META_W)
  ) u_meta_decode (
      .data_i         ({buffer_rword.poison, buffer_rword.mask}),
      .check_i        (buffer_rword.meta_check),
      .data_o         (fixed_meta),
      .syndrome_o     (meta_syndrome),
      .corrected_o    (meta_corrected),
      .uncorrectable_o(meta_bad)
  );

  // A mask that cannot be trusted is widened to the whole line, which is poisoned.
  assign read_zero = (read_kind_q == READ_CPL) && read_cpl_q.zero;
  assign read_bad = meta_bad || (|data_bad);
  assign read_fixed = meta_corrected || (|data_corrected);
  assign read_mask = meta_bad ? '1 : fixed_meta[LINE_BYTES-1:0];
  assign read_poison = fixed_meta[LINE_BYTES] || read_bad;

  // MERGE
  // Host bytes over the modified line. A poisoned cached line stays poisoned unless the
  // host writes every byte.
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      merged_data[byte_index*8+:8] = read_mask[byte_index] ?
          fixed_data[byte_index*8+:8] : f1_q.data[byte_index*8+:8];
    end
  end

  assign merged_poison = read_poison || (f1_q.poison && (read_mask != '1));

  // READ COMPLETION
  // A completion stays in its row until the output register takes it, so no line waits
  // in flops without its code. A read that finds the register still busy is dropped and
  // its tracker asks again. Reads are issued only while the host took the last completion
  // or the register is empty, so a stalled host costs no buffer reads.
  cpl_entry_t cpl_in;
  logic       cpl_arrive;
  logic       cpl_load;

  assign cpl_in.trk = read_cpl_q.trk;
  assign cpl_in.page = read_cpl_q.addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
  assign cpl_in.cpl.tag = read_cpl_q.tag;
  assign cpl_in.cpl.keep = read_cpl_q.keep;
  assign cpl_in.cpl.poison = read_zero || read_poison;
  assign cpl_in.cpl.data = read_zero ? '0 : fixed_data;
  assign cpl_arrive = (read_kind_q == READ_CPL);

  // READ COMPLETION OUTPUT
  // Keep and poison are settled in the first cycle a completion is shown, from the flip
  // and containment inputs of that cycle, and held after.
  logic       out_fresh_q;
  logic       out_keep_q;
  logic       out_poison_q;
  cpl_entry_t out_q;
  logic       out_take;
  logic       out_flip_hit;
  logic       show_keep;
  logic       show_poison;

  assign out_take = out_valid_q && rd_cpl_ready_i;
  assign cpl_load = cpl_arrive && (!out_valid_q || out_take);
  assign out_flip_hit = flip_active_i && (out_q.page == flip_page_i);
  assign show_keep = out_keep_q && !(out_fresh_q && out_flip_hit);
  assign show_poison = out_poison_q || (out_fresh_q && contain_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_fresh_q  <= 1'b0;
      out_keep_q   <= 1'b0;
      out_poison_q <= 1'b0;
    end else if (cpl_load) begin
      out_valid_q  <= 1'b1;
      out_fresh_q  <= 1'b1;
      out_keep_q   <= cpl_in.cpl.keep;
      out_poison_q <= cpl_in.cpl.poison;
    end else begin
      out_valid_q  <= out_valid_q && !out_take;
      out_fresh_q  <= 1'b0;
      out_keep_q   <= show_keep;
      out_poison_q <= show_poison;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_seen_q <= 1'b0;
    end else begin
      ready_seen_q <= rd_cpl_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_load) begin
      out_q <= cpl_in;
    end
  end

  assign rd_cpl_valid_o = out_valid_q;
  assign rd_cpl_o.tag = out_q.cpl.tag;
  assign rd_cpl_o.keep = show_keep;
  assign rd_cpl_o.poison = show_poison;
  assign rd_cpl_o.data = out_q.cpl.data;
  assign presented_valid_o = cpl_load;
  assign presented_trk_o = cpl_in.trk[ROW_W-1:0];
  assign retry_valid_o = cpl_arrive && !cpl_load;
  assign retry_trk_o = cpl_in.trk[ROW_W-1:0];
  assign done_valid_o = out_take;
  assign done_trk_o = out_q.trk[ROW_W-1:0];

  // HBM WRITE QUEUE
  hbm_wr_req_t write_in;
  logic        write_queue_room;

  assign write_in.id = hbm_local_id_t'(read_write_q.trk);
  assign write_in.addr = read_write_q.hbm_addr;
  assign write_in.poison = read_poison;
  assign write_in.mask = read_mask;
  assign write_in.data = fixed_data;

  hdc_fifo #(
      .T    (hbm_wr_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_kind_q == READ_WRITE),
      .in_ready_o (write_queue_room),
      .in_data_i  (write_in),
      .out_valid_o(hbm_wr_valid_o),
      .out_ready_i(hbm_wr_ready_i),
      .out_data_o (hbm_wr_o),
      .count_o    (write_count)
  );

  // ERROR EVENTS
  err_event_t event_in;
  logic       event_push;
  logic       event_queue_room;

  assign event_push = (read_kind_q != READ_NONE) && !read_zero && (read_bad || read_fixed) &&
      !retry_valid_o;

  always_comb begin
    event_in = '0;
    event_in.valid = 1'b1;
    event_in.cls = read_bad ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
    event_in.src = ESRC_HOSTMEM;
    event_in.addr = trk_addr_i[read_trk_q];
    event_in.syndrome = meta_syndrome;
    for (int granule = int'(GRANULES) - 1; granule >= 0; granule--) begin
      if (data_bad[granule] || data_corrected[granule]) event_in.syndrome = data_syndrome[granule];
    end
  end

  hdc_fifo #(
      .T    (err_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (event_push),
      .in_ready_o (event_queue_room),
      .in_data_i  (event_in),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      .count_o    (event_count)
  );

  // Only the data of a merge's own read is merged, and the counts above stand in for the
  // queues' ready flags.
  logic unused_ready;
  assign unused_ready = ^{stage_count, write_queue_room, event_queue_room};

  // CHECKS
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_stage_checks
    `HDC_ASSERT_NEVER(stage_overflow_a, ss_data_valid_i[bank] && !stage_room[bank])
  end
  `HDC_ASSERT_NEVER(write_overflow_a, (read_kind_q == READ_WRITE) && !write_queue_room)
  `HDC_ASSERT_NEVER(event_overflow_a, event_push && !event_queue_room)
  `HDC_ASSERT(merge_has_read_a, f1_merge_q |-> (read_kind_q == READ_MERGE))
  `HDC_ASSERT_NEVER(merge_from_hbm_a, hbm_rsp_ready_o && trk_write_i[hbm_rsp_i.id[ROW_W-1:0]])
  `HDC_ASSERT_NEVER(port_clash_a, host_we_i && host_block_o)
  `HDC_ASSERT_NEVER(read_before_land_a, buffer_we && buffer_re && (buffer_wtrk == buffer_rtrk))
  `HDC_ASSERT_NEVER(fill_row_range_a, f1_valid_q && (32'(f1_q.trk) >= TRACKERS))
  `HDC_ASSERT_NEVER(
      read_row_range_a,
      (cpl_take && (32'(cpl_req_i.trk) >= TRACKERS)) || (write_take && (32'(wr_pick_i.trk) >= TRACKERS)))
  `HDC_ASSERT_STABLE(rd_cpl_stable_a, rd_cpl_valid_o, rd_cpl_ready_i, rd_cpl_o)
  `HDC_ASSERT_STABLE(hbm_wr_stable_a, hbm_wr_valid_o, hbm_wr_ready_i, hbm_wr_o)
  `HDC_COVER(merge_c, f1_merge_q)
  `HDC_COVER(port_shared_c, host_block_o && host_wait_i)
`endif

  `HDC_ASSERT_INIT(meta_code_a, hdc_secded_pkg::check_bits(LB_META_W) == LB_META_CHECK_W)
  `HDC_ASSERT_INIT(rows_a, TRACKERS >= 4 && TRACKERS <= MAX_HM_TRACKERS)

endmodule
