// Victim buffer: dirty victims with data and clean-evict notices.

`include "hdc_assert.svh"

module hdc_victim_buf
  import hdc_pkg::*;
  import hdc_victim_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,
    input logic     contain_i,

    // Banks
    output vb_grant_t  [     BANKS-1:0] bank_dirty_grant_o,
    output vb_grant_t  [     BANKS-1:0] bank_notice_grant_o,
    input  logic       [     BANKS-1:0] bank_alloc_valid_i,
    input  vb_alloc_t  [     BANKS-1:0] bank_alloc_i,
    input  logic       [     BANKS-1:0] bank_data_valid_i,
    input  vb_data_t   [     BANKS-1:0] bank_data_i,
    output vb_view_t   [VB_ENTRIES-1:0] view_o,
    output logic                        retire_valid_o,
    output line_addr_t                  retire_addr_o,

    // Host link
    output logic      d2h_req_valid_o,
    input  logic      d2h_req_ready_i,
    output d2h_req_t  d2h_req_o,
    input  logic      h2d_rsp_valid_i,
    input  h2d_rsp_t  h2d_rsp_i,
    output logic      d2h_data_valid_o,
    input  logic      d2h_data_ready_i,
    output d2h_data_t d2h_data_o,        // line taken in the cycle before

    // Device memory write-back
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i,
    input  hbm_wr_rsp_t hbm_wr_rsp_i,

    // Snoops served from the buffer
    input  logic        snp_valid_i,
    output logic        snp_ready_o,
    input  vb_snp_req_t snp_i,
    output logic        snp_rsp_valid_o,
    output vb_snp_rsp_t snp_rsp_o,
    output logic        snp_data_valid_o,
    output snp_data_t   snp_data_o,

    output err_event_t err_o
);

  // view_o uses the internal entry numbering, so in the small build view_o[4] is notice index 16.
  localparam int unsigned DIRTY = CFG.dirty_victims;
  localparam int unsigned NOTICES = CFG.clean_notices;
  localparam int unsigned ENTRIES = VB_ENTRIES;
  localparam int unsigned NOTICE_BASE = VB_NOTICE_BASE;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DIRTY_W = $clog2(DIRTY);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [DIRTY_W-1:0] dirty_t;

  typedef struct packed {
    logic     valid;
    vb_kind_e kind;
    logic     req_wait;    // eviction request not yet taken for the host
    logic     req_sent;
    logic     answered;    // host answer received
    logic     data_here;   // line written into the data RAM
    logic     pull;        // data owed to the host
    logic     write_back;  // HBM write owed
    logic     forwarded;   // a snoop took the data, WritePullDrop retires it
    logic     done;        // waits only for retirement
  } entry_state_t;

  function automatic entry_t entry_of(vb_idx_t idx);
    return entry_t'(vb_entry_of(idx, DIRTY));
  endfunction

  function automatic vb_idx_t idx_of(entry_t entry);
    return vb_idx_of(32'(entry), DIRTY);
  endfunction

  entry_state_t [ENTRIES-1:0] state_q;
  line_addr_t   [ENTRIES-1:0] addr_q;
  logic         [ENTRIES-1:0] held_q;  // granted to a bank or allocated

  // GRANTS AND DATA STAGING
  logic                       dirty_take;
  entry_t                     dirty_take_entry;
  logic                       notice_take;
  entry_t                     notice_take_entry;
  entry_t       [  BANKS-1:0] alloc_entry;
  logic                       stage_write;
  entry_t                     stage_entry;
  victim_word_t               stage_word;

  hdc_victim_grant #(
      .BANKS  (BANKS),
      .DIRTY  (DIRTY),
      .ENTRIES(ENTRIES)
  ) u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bank_dirty_grant_o (bank_dirty_grant_o),
      .bank_notice_grant_o(bank_notice_grant_o),
      .bank_alloc_valid_i (bank_alloc_valid_i),
      .bank_alloc_i       (bank_alloc_i),
      .bank_data_valid_i  (bank_data_valid_i),
      .bank_data_i        (bank_data_i),
      .held_i             (held_q),
      .dirty_take_o       (dirty_take),
      .dirty_take_entry_o (dirty_take_entry),
      .notice_take_o      (notice_take),
      .notice_take_entry_o(notice_take_entry),
      .alloc_entry_o      (alloc_entry),
      .stage_write_o      (stage_write),
      .stage_entry_o      (stage_entry),
      .stage_word_o       (stage_word)
  );

  // EVICTION REQUESTS
  // Requests wait for the link in a two-place queue, so the link's ready only moves the
  // queue and one request a cycle still goes out.
  localparam int unsigned REQ_DEPTH = 2;

  logic     [ENTRIES-1:0] req_wait;
  logic     [ENTRIES-1:0] req_pick;
  logic                   req_load;
  logic                   req_room;
  d2h_req_t               req_in;
  logic     [        1:0] req_count;
  entry_t                 req_sent_entry;
  entry_t                 req_pick_entry;
  logic                   req_fire;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_req_wait
    assign req_wait[entry] = state_q[entry].valid && state_q[entry].req_wait;
  end

  hdc_rr_arb #(
      .N(ENTRIES)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_wait),
      .gnt_o    (req_pick),
      .advance_i(req_load)
  );

  always_comb begin
    req_pick_entry = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (req_pick[entry]) req_pick_entry = req_pick_entry | entry_t'(entry);
    end
  end

  assign req_load = (|req_wait) && req_room;
  assign req_in.op = (state_q[req_pick_entry].kind == VB_CLEAN_NOTICE) ?
                     D2H_CLEAN_EVICT : D2H_DIRTY_EVICT;
  assign req_in.tag = {TAG_SRC_VICTIM, 3'b000, idx_of(req_pick_entry)};
  assign req_in.addr = addr_q[req_pick_entry];

  hdc_fifo #(
      .T    (d2h_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_load),
      .in_ready_o (req_room),
      .in_data_i  (req_in),
      .out_valid_o(d2h_req_valid_o),
      .out_ready_i(d2h_req_ready_i),
      .out_data_o (d2h_req_o),
      .count_o    (req_count)
  );

  assign req_fire = d2h_req_valid_o && d2h_req_ready_i;
  assign req_sent_entry = entry_of(d2h_req_o.tag[VB_IDX_W-1:0]);

  // HOST ANSWERS
  entry_t rsp_entry;
  logic   rsp_pull;
  logic   rsp_drop;
  logic   rsp_evicted;

  assign rsp_entry = entry_of(h2d_rsp_i.tag[VB_IDX_W-1:0]);
  assign rsp_pull = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_WRITE_PULL);
  assign rsp_drop = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_WRITE_PULL_DROP);
  assign rsp_evicted = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_GO_I);

  // SNOOPS
  // The line is compared as a snoop enters stage A, and the entry's state is checked in A. A
  // snoop that forwards waits there until the entry's line is in the RAM, and reads it ahead
  // of the other readers. Stage B presents the answer with the line from the decode. An entry
  // that matched at entry and is still valid holds the same victim, because an entry is empty
  // for at least a cycle between two victims.
  logic                    err_room;
  logic                    snoop_a_valid_q;
  snp_slot_t               snoop_a_slot_q;
  h2d_snp_op_e             snoop_a_op_q;
  entry_t                  snoop_a_entry_q;
  logic                    snoop_a_hit_q;  // dirty host victim of the line at entry
  logic        [DIRTY-1:0] snoop_a_pick_q;  // entry of the snoop, one-hot
  logic                    snoop_hit_in;
  logic        [DIRTY-1:0] snoop_live;
  logic        [DIRTY-1:0] snoop_here;
  dirty_t                  snoop_in_entry;
  entry_t                  snoop_entry;
  logic                    snoop_dirty;
  logic                    snoop_forward;
  logic                    snoop_read_want;
  logic                    snoop_read_go;
  logic                    snoop_advance;
  logic                    snoop_marks;
  logic                    snoop_read_valid;
  logic                    snoop_read_poison;
  line_data_t              snoop_read_data;
  logic                    snoop_b_valid_q;
  vb_snp_rsp_t             snoop_b_q;

  // Banks name the entry by its place in view_o, not by its victim tag.
  assign snoop_in_entry = dirty_t'(snp_i.idx);
  assign snoop_hit_in = (32'(snp_i.idx) < DIRTY) && state_q[snoop_in_entry].valid &&
                        (state_q[snoop_in_entry].kind == VB_DIRTY_HOST) &&
                        (addr_q[snoop_in_entry] == snp_i.addr);

  for (genvar entry = 0; entry < DIRTY; entry++) begin : gen_snoop_live
    assign snoop_live[entry] = state_q[entry].valid && !state_q[entry].forwarded &&
                               !state_q[entry].done;
    assign snoop_here[entry] = state_q[entry].data_here;
  end

  assign snoop_entry = snoop_a_entry_q;
  assign snoop_dirty = snoop_a_hit_q && (|(snoop_a_pick_q & snoop_live));
  assign snoop_forward = snoop_a_valid_q && snoop_dirty;
  assign snoop_read_want = snoop_forward && (|(snoop_a_pick_q & snoop_here));
  assign snoop_advance = snoop_a_valid_q && (!snoop_dirty || snoop_read_go);
  assign snoop_marks = snoop_advance && snoop_dirty && (snoop_a_op_q != SNP_CUR);
  assign snp_ready_o = !snoop_a_valid_q || snoop_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_a_valid_q <= 1'b0;
      snoop_a_slot_q <= '0;
      snoop_a_op_q <= SNP_DATA;
      snoop_a_entry_q <= '0;
      snoop_a_hit_q <= 1'b0;
      snoop_a_pick_q <= '0;
      snoop_b_valid_q <= 1'b0;
      snoop_b_q <= '0;
    end else begin
      if (snp_valid_i && snp_ready_o) begin
        snoop_a_valid_q <= 1'b1;
        snoop_a_slot_q <= snp_i.slot;
        snoop_a_op_q <= snp_i.op;
        snoop_a_entry_q <= entry_t'(snp_i.idx);
        snoop_a_hit_q <= snoop_hit_in;
        snoop_a_pick_q <= (DIRTY)'(1) << snoop_in_entry;
      end else if (snoop_advance) begin
        snoop_a_valid_q <= 1'b0;
      end
      snoop_b_valid_q <= snoop_advance;
      if (snoop_advance) begin
        snoop_b_q.slot <= snoop_a_slot_q;
        snoop_b_q.data <= snoop_dirty;
        if (!snoop_dirty) begin
          snoop_b_q.rsp <= RSP_I_HIT_I;
        end else if (snoop_a_op_q == SNP_CUR) begin
          snoop_b_q.rsp <= RSP_V_FWD_V;
        end else begin
          snoop_b_q.rsp <= RSP_I_FWD_M;
        end
      end
    end
  end

  assign snp_rsp_valid_o = snoop_b_valid_q;
  assign snp_rsp_o = snoop_b_q;
  assign snp_data_valid_o = snoop_b_valid_q && snoop_b_q.data;
  assign snp_data_o.slot = snoop_b_q.slot;
  assign snp_data_o.poison = snoop_read_poison;
  assign snp_data_o.data = snoop_read_data;

  // READ PORT AND OUTPUT QUEUES
  logic   [             DIRTY-1:0] host_read_want;
  logic   [             DIRTY-1:0] hbm_read_want;
  logic   [             DIRTY-1:0] read_pick;
  logic                            decode_valid;
  entry_t                          decode_entry;
  logic   [          GRANULES-1:0] read_corrected;
  logic   [          GRANULES-1:0] read_uncorrectable;
  logic   [GRANULE_CHECK_BITS-1:0] read_first_syndrome;
  logic                            host_fire;

  for (genvar entry = 0; entry < DIRTY; entry++) begin : gen_read_want
    assign host_read_want[entry] = state_q[entry].valid && state_q[entry].pull &&
                                   state_q[entry].data_here;
    assign hbm_read_want[entry] = state_q[entry].valid && state_q[entry].write_back &&
                                  state_q[entry].data_here;
  end

  // EVICT line reports
  logic                                evict_err_valid;
  vb_idx_t                             evict_err_idx;
  logic                                evict_err_write_back;
  line_addr_t                          evict_err_addr;
  entry_t                              evict_err_entry;
  err_class_e                          evict_err_cls;
  logic       [GRANULE_CHECK_BITS-1:0] evict_err_syndrome;

  hdc_victim_read #(
      .DIRTY  (DIRTY),
      .ENTRIES(ENTRIES)
  ) u_read (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .contain_i             (contain_i),
      .devmem_base_i         (csr_i.devmem_base),
      .host_want_i           (host_read_want),
      .hbm_want_i            (hbm_read_want),
      .addr_i                (addr_q),
      .read_hold_i           (!err_room),
      .snoop_want_i          (snoop_read_want),
      .snoop_entry_i         (snoop_entry),
      .snoop_pick_i          (snoop_a_pick_q),
      .read_pick_o           (read_pick),
      .snoop_go_o            (snoop_read_go),
      .snoop_valid_o         (snoop_read_valid),
      .snoop_poison_o        (snoop_read_poison),
      .snoop_data_o          (snoop_read_data),
      .write_i               (stage_write),
      .write_entry_i         (stage_entry),
      .write_word_i          (stage_word),
      .decode_valid_o        (decode_valid),
      .decode_entry_o        (decode_entry),
      .decode_corrected_o    (read_corrected),
      .decode_uncorrectable_o(read_uncorrectable),
      .decode_syndrome_o     (read_first_syndrome),
      .evict_err_valid_o     (evict_err_valid),
      .evict_err_idx_o       (evict_err_idx),
      .evict_err_write_back_o(evict_err_write_back),
      .evict_err_addr_o      (evict_err_addr),
      .evict_err_cls_o       (evict_err_cls),
      .evict_err_syndrome_o  (evict_err_syndrome),
      .d2h_data_valid_o      (d2h_data_valid_o),
      .d2h_data_ready_i      (d2h_data_ready_i),
      .d2h_data_sent_o       (host_fire),
      .d2h_data_o            (d2h_data_o),
      .hbm_wr_valid_o        (hbm_wr_valid_o),
      .hbm_wr_ready_i        (hbm_wr_ready_i),
      .hbm_wr_o              (hbm_wr_o)
  );

  assign evict_err_entry = entry_of(evict_err_idx);

  entry_t host_sent_entry;
  entry_t hbm_done_entry;
  logic   hbm_done;

  assign host_sent_entry = entry_of(d2h_data_o.tag[VB_IDX_W-1:0]);
  assign hbm_done_entry = entry_of(hbm_wr_rsp_i.id[VB_IDX_W-1:0]);
  assign hbm_done = hbm_wr_rsp_valid_i;

  // RETIREMENT
  logic       [ENTRIES-1:0] retire_ready;
  logic       [ENTRIES-1:0] retire_below;
  logic       [ENTRIES-1:0] retire_onehot;
  entry_t                   retire_entry;
  logic                     retire_pick;
  logic                     retire_valid_q;
  line_addr_t               retire_addr_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_retire_ready
    assign retire_ready[entry] = state_q[entry].valid && state_q[entry].done &&
        (state_q[entry].data_here || (state_q[entry].kind == VB_CLEAN_NOTICE));
  end

  // Lowest ready entry, by a prefix OR in log steps
  always_comb begin
    retire_below = retire_ready << 1;
    for (int unsigned step = 1; step < ENTRIES; step = step * 2) begin
      retire_below = retire_below | (retire_below << step);
    end
    retire_onehot = retire_ready & ~retire_below;
    retire_entry  = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (retire_onehot[entry]) retire_entry = retire_entry | entry_t'(entry);
    end
  end

  assign retire_pick = |retire_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_addr_q  <= '0;
    end else begin
      retire_valid_q <= retire_pick;
      if (retire_pick) begin
        retire_addr_q <= addr_q[retire_entry];
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_addr_o  = retire_addr_q;

  // ENTRY STATE
  logic [ENTRIES-1:0] snoop_mark;
  logic [ENTRIES-1:0] read_clear;

  assign snoop_mark = ENTRIES'(snoop_a_pick_q);
  assign read_clear = ENTRIES'(read_pick);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    logic      alloc;
    vb_alloc_t alloc_info;
    logic      refill;
    logic      data_write;

    always_comb begin
      alloc = 1'b0;
      alloc_info = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_alloc_valid_i[bank] && (alloc_entry[bank] == entry_t'(entry))) begin
          alloc = 1'b1;
          alloc_info = alloc_info | bank_alloc_i[bank];
        end
      end
    end

    if (entry < DIRTY) begin : gen_dirty_refill
      assign refill = dirty_take && (dirty_take_entry == entry_t'(entry));
      assign data_write = stage_write && (stage_entry == entry_t'(entry));
    end else begin : gen_notice_refill
      assign refill = notice_take && (notice_take_entry == entry_t'(entry));
      assign data_write = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[entry] <= '0;
        held_q[entry]  <= 1'b0;
        addr_q[entry]  <= '0;
      end else begin
        if (refill) begin
          held_q[entry] <= 1'b1;
        end
        if (alloc) begin
          state_q[entry].valid <= 1'b1;
          state_q[entry].kind <= alloc_info.kind;
          state_q[entry].req_wait <= (alloc_info.kind != VB_DIRTY_DEVICE);
          state_q[entry].write_back <= (alloc_info.kind == VB_DIRTY_DEVICE);
          addr_q[entry] <= alloc_info.addr;
        end
        if (req_load && req_pick[entry]) begin
          state_q[entry].req_wait <= 1'b0;
        end
        if (req_fire && (req_sent_entry == entry_t'(entry))) begin
          state_q[entry].req_sent <= 1'b1;
        end
        if (data_write) begin
          state_q[entry].data_here <= 1'b1;
        end
        if (h2d_rsp_valid_i && (rsp_entry == entry_t'(entry))) begin
          state_q[entry].answered <= 1'b1;
        end
        if (rsp_pull && (rsp_entry == entry_t'(entry))) begin
          state_q[entry].pull <= 1'b1;
        end
        if (snoop_marks && snoop_mark[entry]) begin
          state_q[entry].forwarded <= 1'b1;
        end
        if (read_clear[entry]) begin
          state_q[entry].pull <= 1'b0;
          state_q[entry].write_back <= 1'b0;
        end
        if (((rsp_drop || rsp_evicted) && (rsp_entry == entry_t'(entry))) ||
            (host_fire && (host_sent_entry == entry_t'(entry))) ||
            (hbm_done && (hbm_done_entry == entry_t'(entry)))) begin
          state_q[entry].done <= 1'b1;
        end
        if (retire_onehot[entry]) begin
          state_q[entry] <= '0;
          held_q[entry]  <= 1'b0;
        end
      end
    end

    assign view_o[entry].valid = state_q[entry].valid;
    assign view_o[entry].addr  = addr_q[entry];
  end

  // The queue's own ready stands in for its count
  logic unused_req_count;
  assign unused_req_count = ^req_count;

  logic unused_csr;
  assign unused_csr = ^{csr_i.devmem_limit, csr_i.bias_table_base, csr_i.scrub_interval,
                       csr_i.scrub_en};

  // ERRORS
  // A read error, an EVICT line error and an HBM write error can report in one cycle, so all
  // are queued. Reads start and EVICT lines leave only while the queue has room for their report.
  localparam int unsigned ERR_READ = 0;
  localparam int unsigned ERR_HBM_WRITE = 1;
  localparam int unsigned ERR_EVICT = 2;
  localparam int unsigned ERR_SOURCES = 3;

  err_event_t [ERR_SOURCES-1:0] err_event;

  always_comb begin
    err_event = '0;
    err_event[ERR_READ].valid = decode_valid && ((|read_corrected) || (|read_uncorrectable));
    err_event[ERR_READ].cls = (|read_uncorrectable) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
    err_event[ERR_READ].src = ESRC_VICTIM;
    err_event[ERR_READ].syndrome = read_first_syndrome;
    err_event[ERR_READ].addr = addr_q[decode_entry];
    err_event[ERR_HBM_WRITE].valid = hbm_done && hbm_wr_rsp_i.error;
    err_event[ERR_HBM_WRITE].cls = ERR_UNCORRECTABLE;
    err_event[ERR_HBM_WRITE].src = ESRC_VICTIM;
    err_event[ERR_HBM_WRITE].addr = addr_q[hbm_done_entry];
    err_event[ERR_EVICT].valid = evict_err_valid;
    err_event[ERR_EVICT].cls = evict_err_cls;
    err_event[ERR_EVICT].src = ESRC_VICTIM;
    err_event[ERR_EVICT].syndrome = evict_err_syndrome;
    err_event[ERR_EVICT].addr = evict_err_addr;
  end

  hdc_err_queue #(
      .SOURCES(ERR_SOURCES),
      .DEPTH  (8)
  ) u_err_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(err_event),
      .room_o (err_room),
      .err_o  (err_o)
  );

  // CHECKS
`ifndef SYNTHESIS
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_checks
    `HDC_ASSERT_NEVER(valid_without_held_a, state_q[entry].valid && !held_q[entry])
    `HDC_ASSERT_NEVER(double_alloc_a, gen_entry[entry].alloc && state_q[entry].valid)
  end

  // Host answers
  `HDC_ASSERT_NEVER(answer_unknown_op_a, h2d_rsp_valid_i && !rsp_pull && !rsp_drop && !rsp_evicted)
  `HDC_ASSERT_NEVER(go_i_to_dirty_a, rsp_evicted && (state_q[rsp_entry].kind != VB_CLEAN_NOTICE))
  `HDC_ASSERT_NEVER(drop_of_notice_a, rsp_drop && (state_q[rsp_entry].kind == VB_CLEAN_NOTICE))
  `HDC_ASSERT_NEVER(
      answer_tag_form_a,
      h2d_rsp_valid_i && ((h2d_rsp_i.tag[REQ_TAG_W-1] != TAG_SRC_VICTIM) || (h2d_rsp_i.tag[VB_IDX_W+:3] != 3'b000)))
  `HDC_ASSERT_NEVER(
      answer_range_a,
      h2d_rsp_valid_i && (32'(rsp_entry) >= ENTRIES || ((32'(h2d_rsp_i.tag[VB_IDX_W-1:0]) >= DIRTY) && (32'(h2d_rsp_i.tag[VB_IDX_W-1:0]) < NOTICE_BASE))))
  `HDC_ASSERT_NEVER(
      answer_not_sent_a,
      h2d_rsp_valid_i && (!state_q[rsp_entry].valid || !state_q[rsp_entry].req_sent || state_q[rsp_entry].answered))
  `HDC_ASSERT_NEVER(pull_of_notice_a, rsp_pull && (state_q[rsp_entry].kind != VB_DIRTY_HOST))
  `HDC_ASSERT_NEVER(host_pull_after_forward_a, rsp_pull && state_q[rsp_entry].forwarded)

  // Snoops. The line compared at entry is kept here to check that the entry still holds it.
  line_addr_t snoop_check_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_check_addr_q <= '0;
    end else if (snp_valid_i && snp_ready_o) begin
      snoop_check_addr_q <= snp_i.addr;
    end
  end

  `HDC_ASSERT_NEVER(
      snoop_lookup_differs_a,
      snoop_a_valid_q && (snoop_dirty != ((32'(snoop_entry) < DIRTY) && state_q[snoop_entry].valid && (state_q[snoop_entry].kind == VB_DIRTY_HOST) && !state_q[snoop_entry].forwarded && !state_q[snoop_entry].done && (addr_q[snoop_entry] == snoop_check_addr_q))))
  `HDC_ASSERT_NEVER(host_snoop_during_pull_a, snoop_forward && state_q[snoop_entry].pull)
  `HDC_ASSERT_NEVER(snoop_idx_range_a, snp_valid_i && (32'(snp_i.idx) >= ENTRIES))
  `HDC_ASSERT_NEVER(snoop_data_lost_a, snoop_b_valid_q && snoop_b_q.data && !snoop_read_valid)
  `HDC_ASSERT_NEVER(snoop_read_unclaimed_a,
                    snoop_read_valid && !(snoop_b_valid_q && snoop_b_q.data))
  `HDC_ASSERT_STABLE(snoop_in_stable_a, snp_valid_i, snp_ready_o, snp_i)
  `HDC_COVER(snoop_forward_c, snoop_marks)
  `HDC_COVER(snoop_waits_for_data_c, snoop_forward && !state_q[snoop_entry].data_here)

  // Device memory write responses
  `HDC_ASSERT_NEVER(
      hbm_rsp_unexpected_a,
      hbm_done && (!state_q[hbm_done_entry].valid || (state_q[hbm_done_entry].kind != VB_DIRTY_DEVICE) || state_q[hbm_done_entry].write_back || state_q[hbm_done_entry].done))

  // Host data
  `HDC_ASSERT_NEVER(host_data_of_idle_entry_a, host_fire && !state_q[host_sent_entry].valid)

  // Handshakes
  `HDC_ASSERT_STABLE(req_stable_a, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o)
  `HDC_ASSERT_NEVER(evict_error_of_idle_entry_a,
                    evict_err_valid && !evict_err_write_back && !state_q[evict_err_entry].valid)
  `HDC_ASSERT_NEVER(
      evict_error_address_a,
      evict_err_valid && !evict_err_write_back && (evict_err_addr != addr_q[evict_err_entry]))
  `HDC_ASSERT_STABLE(hbm_stable_a, hbm_wr_valid_o, hbm_wr_ready_i, hbm_wr_o)
  `HDC_ASSERT_KNOWN(valid_known_a, {d2h_req_valid_o, d2h_data_valid_o, hbm_wr_valid_o,
                                    retire_valid_o})

  `HDC_COVER(buffer_full_c, &held_q)
  `HDC_COVER(pull_before_data_c, rsp_pull && !state_q[rsp_entry].data_here)
  `HDC_COVER(
      drop_before_data_c,
      rsp_drop && !state_q[rsp_entry].data_here && (state_q[rsp_entry].kind == VB_DIRTY_HOST))
`endif

  `HDC_ASSERT_INIT(entry_count_a,
                   DIRTY >= 2 && DIRTY <= NOTICE_BASE && NOTICES >= 1 && NOTICES <= NOTICE_BASE)

endmodule
