// Victim buffer: dirty victims with data and clean-evict notices.

`include "hdc_assert.svh"

module hdc_victim_buf
  import hdc_pkg::*;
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
    output d2h_data_t d2h_data_o,

    // Device memory write-back
    output logic        hbm_wr_valid_o,
    input  logic        hbm_wr_ready_i,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_rsp_valid_i,
    input  hbm_wr_rsp_t hbm_wr_rsp_i,

    output err_event_t err_o
);

  // Entries are numbered internally with the dirty victims first and the notices packed after
  // them. view_o uses this numbering, so in the small build view_o[4] is notice index 16.
  localparam int unsigned DIRTY = CFG.dirty_victims;
  localparam int unsigned NOTICES = CFG.clean_notices;
  localparam int unsigned ENTRIES = VB_ENTRIES;
  localparam int unsigned NOTICE_BASE = 1 << (VB_IDX_W - 1);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DIRTY_W = $clog2(DIRTY);
  localparam int unsigned PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;
  localparam int unsigned RAM_WIDTH = LINE_BITS + LINE_CHECK_BITS + 1;  // data, check, poison
  localparam int unsigned OUT_DEPTH = 2;  // per output queue, reserved at read issue
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [DIRTY_W-1:0] dirty_addr_t;
  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  typedef struct packed {
    logic        poison;
    line_check_t check;
    line_data_t  data;
  } victim_word_t;

  typedef struct packed {
    logic     valid;
    vb_kind_e kind;
    logic     req_wait;    // eviction request not yet taken for the host
    logic     req_sent;
    logic     answered;    // host answer received
    logic     data_here;   // line written into the data RAM
    logic     pull;        // data owed to the host
    logic     write_back;  // HBM write owed
    logic     done;        // waits only for retirement
  } entry_state_t;

  function automatic entry_t entry_of(vb_idx_t idx);
    return (32'(idx) >= NOTICE_BASE) ? entry_t'(32'(idx) - NOTICE_BASE + DIRTY) : entry_t'(idx);
  endfunction

  function automatic vb_idx_t idx_of(entry_t entry);
    return (32'(entry) >= DIRTY) ? vb_idx_t'(32'(entry) - DIRTY + NOTICE_BASE) : vb_idx_t'(entry);
  endfunction

  entry_state_t [ENTRIES-1:0] state_q;
  line_addr_t   [ENTRIES-1:0] addr_q;
  logic         [ENTRIES-1:0] held_q;  // granted to a bank or allocated

  // GRANTS IN ADVANCE
  // A bank gets a new dirty grant only once the data of its last dirty victim is in the RAM.
  // The bank's staging register then never holds two lines, because it cannot allocate again.
  logic         [  BANKS-1:0] dirty_grant_valid_q;
  entry_t       [  BANKS-1:0] dirty_grant_q;
  logic         [  BANKS-1:0] notice_grant_valid_q;
  entry_t       [  BANKS-1:0] notice_grant_q;
  logic         [  BANKS-1:0] awaiting_data_q;

  logic         [  BANKS-1:0] dirty_need;
  logic         [  BANKS-1:0] notice_need;
  logic         [  BANKS-1:0] dirty_refill;
  logic         [  BANKS-1:0] notice_refill;
  entry_t                     dirty_free;
  entry_t                     notice_free;
  logic                       dirty_free_found;
  logic                       notice_free_found;

  always_comb begin
    dirty_free = '0;
    dirty_free_found = 1'b0;
    for (int entry = int'(DIRTY) - 1; entry >= 0; entry--) begin
      if (!held_q[entry]) begin
        dirty_free = entry_t'(entry);
        dirty_free_found = 1'b1;
      end
    end
    notice_free = '0;
    notice_free_found = 1'b0;
    for (int entry = int'(ENTRIES) - 1; entry >= int'(DIRTY); entry--) begin
      if (!held_q[entry]) begin
        notice_free = entry_t'(entry);
        notice_free_found = 1'b1;
      end
    end
  end

  assign dirty_need  = ~dirty_grant_valid_q & ~awaiting_data_q & {BANKS{dirty_free_found}};
  assign notice_need = ~notice_grant_valid_q & {BANKS{notice_free_found}};

  hdc_rr_arb #(
      .N(BANKS)
  ) u_dirty_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dirty_need),
      .gnt_o    (dirty_refill),
      .advance_i(|dirty_need)
  );

  hdc_rr_arb #(
      .N(BANKS)
  ) u_notice_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (notice_need),
      .gnt_o    (notice_refill),
      .advance_i(|notice_need)
  );

  // BANK ALLOCATIONS
  logic   [BANKS-1:0] alloc_dirty;
  logic   [BANKS-1:0] alloc_notice;
  entry_t [BANKS-1:0] alloc_entry;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_alloc
    assign alloc_entry[bank] = entry_of(bank_alloc_i[bank].idx);
    assign alloc_dirty[bank] = bank_alloc_valid_i[bank] &&
                               (bank_alloc_i[bank].kind != VB_CLEAN_NOTICE);
    assign alloc_notice[bank] = bank_alloc_valid_i[bank] &&
                                (bank_alloc_i[bank].kind == VB_CLEAN_NOTICE);
  end

  // DATA STAGING
  // Every bank can deliver a line in the same cycle, and the RAM takes one write a cycle.
  logic         [BANKS-1:0] stage_valid_q;
  vb_data_t     [BANKS-1:0] stage_q;
  logic         [BANKS-1:0] stage_grant;
  logic                     stage_write;
  vb_data_t                 stage_winner;
  entry_t                   stage_entry;
  line_check_t              stage_check;
  victim_word_t             stage_word;

  hdc_rr_arb #(
      .N(BANKS)
  ) u_stage_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (stage_valid_q),
      .gnt_o    (stage_grant),
      .advance_i(stage_write)
  );

  assign stage_write = |stage_valid_q;

  always_comb begin
    stage_winner = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (stage_grant[bank]) stage_winner = stage_winner | stage_q[bank];
    end
  end

  assign stage_entry = entry_of(stage_winner.idx);

  hdc_line_pecc_enc u_encode (
      .data_i  (stage_winner.data),
      .poison_i(stage_winner.poison),
      .check_o (stage_check)
  );

  assign stage_word.poison = stage_winner.poison;
  assign stage_word.check  = stage_check;
  assign stage_word.data   = stage_winner.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= (stage_valid_q & ~stage_grant) | bank_data_valid_i;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_stage
    always_ff @(posedge clk_i) begin
      if (bank_data_valid_i[bank]) begin
        stage_q[bank] <= bank_data_i[bank];
      end
    end
  end

  // GRANT AND AWAITING REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_grant_valid_q  <= '0;
      dirty_grant_q        <= '0;
      notice_grant_valid_q <= '0;
      notice_grant_q       <= '0;
      awaiting_data_q      <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (dirty_refill[bank]) begin
          dirty_grant_valid_q[bank] <= 1'b1;
          dirty_grant_q[bank] <= dirty_free;
        end else if (alloc_dirty[bank]) begin
          dirty_grant_valid_q[bank] <= 1'b0;
        end
        if (notice_refill[bank]) begin
          notice_grant_valid_q[bank] <= 1'b1;
          notice_grant_q[bank] <= notice_free;
        end else if (alloc_notice[bank]) begin
          notice_grant_valid_q[bank] <= 1'b0;
        end
        if (alloc_dirty[bank]) begin
          awaiting_data_q[bank] <= 1'b1;
        end else if (stage_grant[bank]) begin
          awaiting_data_q[bank] <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_grant_out
    assign bank_dirty_grant_o[bank].valid = dirty_grant_valid_q[bank];
    assign bank_dirty_grant_o[bank].idx = idx_of(dirty_grant_q[bank]);
    assign bank_notice_grant_o[bank].valid = notice_grant_valid_q[bank];
    assign bank_notice_grant_o[bank].idx = idx_of(notice_grant_q[bank]);
  end

  // EVICTION REQUESTS
  logic     [ENTRIES-1:0] req_wait;
  logic     [ENTRIES-1:0] req_pick;
  logic                   req_load;
  logic                   req_slot_valid_q;
  d2h_req_t               req_slot_q;
  entry_t                 req_slot_entry_q;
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

  assign req_fire = req_slot_valid_q && d2h_req_ready_i;
  assign req_load = (|req_wait) && (!req_slot_valid_q || d2h_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_slot_valid_q <= 1'b0;
      req_slot_q       <= '0;
      req_slot_entry_q <= '0;
    end else if (req_load) begin
      req_slot_valid_q <= 1'b1;
      req_slot_q.op    <= (state_q[req_pick_entry].kind == VB_CLEAN_NOTICE) ?
                          D2H_CLEAN_EVICT : D2H_DIRTY_EVICT;
      req_slot_q.tag <= {TAG_SRC_VICTIM, 3'b000, idx_of(req_pick_entry)};
      req_slot_q.addr <= addr_q[req_pick_entry];
      req_slot_entry_q <= req_pick_entry;
    end else if (req_fire) begin
      req_slot_valid_q <= 1'b0;
    end
  end

  assign d2h_req_valid_o = req_slot_valid_q;
  assign d2h_req_o = req_slot_q;

  // HOST ANSWERS
  entry_t rsp_entry;
  logic   rsp_pull;
  logic   rsp_drop;
  logic   rsp_evicted;

  assign rsp_entry = entry_of(h2d_rsp_i.tag[VB_IDX_W-1:0]);
  assign rsp_pull = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_WRITE_PULL);
  assign rsp_drop = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_WRITE_PULL_DROP);
  assign rsp_evicted = h2d_rsp_valid_i && (h2d_rsp_i.op == H2D_GO_I);

  // READ PORT
  // Host data and HBM write-back take turns at the read port. A snoop served from the buffer
  // joins here as a third reader with its own output queue.
  logic       [ENTRIES-1:0] host_read_want;
  logic       [ENTRIES-1:0] hbm_read_want;
  entry_t                   host_read_entry;
  entry_t                   hbm_read_entry;
  logic                     host_read_found;
  logic                     hbm_read_found;
  out_count_t               host_reserved_q;
  out_count_t               hbm_reserved_q;
  logic                     host_read_go;
  logic                     hbm_read_go;
  logic                     read_turn_q;  // host first when set
  logic                     read_issue;
  entry_t                   read_entry;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_read_want
    assign host_read_want[entry] = state_q[entry].valid && state_q[entry].pull &&
                                   state_q[entry].data_here;
    assign hbm_read_want[entry] = state_q[entry].valid && state_q[entry].write_back &&
                                  state_q[entry].data_here;
  end

  always_comb begin
    host_read_entry = '0;
    host_read_found = 1'b0;
    hbm_read_entry  = '0;
    hbm_read_found  = 1'b0;
    for (int entry = int'(DIRTY) - 1; entry >= 0; entry--) begin
      if (host_read_want[entry]) begin
        host_read_entry = entry_t'(entry);
        host_read_found = 1'b1;
      end
      if (hbm_read_want[entry]) begin
        hbm_read_entry = entry_t'(entry);
        hbm_read_found = 1'b1;
      end
    end
  end

  always_comb begin
    host_read_go = 1'b0;
    hbm_read_go  = 1'b0;
    if (host_read_found && (host_reserved_q < out_count_t'(OUT_DEPTH)) &&
        (read_turn_q || !hbm_read_found || (hbm_reserved_q >= out_count_t'(OUT_DEPTH)))) begin
      host_read_go = 1'b1;
    end else if (hbm_read_found && (hbm_reserved_q < out_count_t'(OUT_DEPTH))) begin
      hbm_read_go = 1'b1;
    end
  end

  assign read_issue = host_read_go || hbm_read_go;
  assign read_entry = host_read_go ? host_read_entry : hbm_read_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b1;
    end else if (read_issue) begin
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
      .we_i   (stage_write),
      .waddr_i(dirty_addr_t'(stage_entry)),
      .wdata_i(stage_word)
  );

  // READ DECODE
  logic                                                        read_valid_q;
  logic                                                        read_to_host_q;
  entry_t                                                      read_entry_q;
  line_data_t                                                  read_data;
  logic       [          GRANULES-1:0][GRANULE_CHECK_BITS-1:0] read_syndrome;
  logic       [          GRANULES-1:0]                         read_corrected;
  logic       [          GRANULES-1:0]                         read_uncorrectable;
  logic                                                        read_poison_bit;
  logic                                                        read_poison;
  logic       [GRANULE_CHECK_BITS-1:0]                         read_first_syndrome;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_to_host_q <= 1'b0;
      read_entry_q   <= '0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) begin
        read_to_host_q <= host_read_go;
        read_entry_q   <= read_entry;
      end
    end
  end

  hdc_line_pecc_dec u_decode (
      .data_i         (ram_rdata.data),
      .poison_i       (ram_rdata.poison),
      .check_i        (ram_rdata.check),
      .data_o         (read_data),
      .poison_o       (read_poison_bit),
      .syndrome_o     (read_syndrome),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  assign read_poison = read_poison_bit || (|read_uncorrectable) || contain_i;

  always_comb begin
    read_first_syndrome = '0;
    for (int granule = GRANULES - 1; granule >= 0; granule--) begin
      if (read_corrected[granule] || read_uncorrectable[granule]) begin
        read_first_syndrome = read_syndrome[granule];
      end
    end
  end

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
  assign hbm_push = read_valid_q && !read_to_host_q;

  assign host_out.kind = D2H_DATA_EVICT;
  assign host_out.tag = {TAG_SRC_VICTIM, 3'b000, idx_of(read_entry_q)};
  assign host_out.poison = read_poison;
  assign host_out.data = read_data;

  assign hbm_out.id = hbm_local_id_t'(idx_of(read_entry_q));
  assign hbm_out.addr = addr_q[read_entry_q] - {csr_i.devmem_base, {PAGE_LINE_W{1'b0}}};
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

  entry_t host_sent_entry;
  entry_t hbm_done_entry;
  logic   hbm_done;

  assign host_sent_entry = entry_of(d2h_data_o.tag[VB_IDX_W-1:0]);
  assign hbm_done_entry = entry_of(hbm_wr_rsp_i.id[VB_IDX_W-1:0]);
  assign hbm_done = hbm_wr_rsp_valid_i;

  // RETIREMENT
  logic       [ENTRIES-1:0] retire_ready;
  entry_t                   retire_entry;
  logic                     retire_pick;
  logic                     retire_valid_q;
  line_addr_t               retire_addr_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_retire_ready
    assign retire_ready[entry] = state_q[entry].valid && state_q[entry].done &&
        (state_q[entry].data_here || (state_q[entry].kind == VB_CLEAN_NOTICE));
  end

  always_comb begin
    retire_entry = '0;
    retire_pick  = 1'b0;
    for (int entry = int'(ENTRIES) - 1; entry >= 0; entry--) begin
      if (retire_ready[entry]) begin
        retire_entry = entry_t'(entry);
        retire_pick  = 1'b1;
      end
    end
  end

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
      assign refill = (|dirty_refill) && (dirty_free == entry_t'(entry));
      assign data_write = stage_write && (stage_entry == entry_t'(entry));
    end else begin : gen_notice_refill
      assign refill = (|notice_refill) && (notice_free == entry_t'(entry));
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
        if (req_load && (req_pick_entry == entry_t'(entry))) begin
          state_q[entry].req_wait <= 1'b0;
        end
        if (req_fire && (req_slot_entry_q == entry_t'(entry))) begin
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
        if (read_issue && (read_entry == entry_t'(entry))) begin
          state_q[entry].pull <= 1'b0;
          state_q[entry].write_back <= 1'b0;
        end
        if (((rsp_drop || rsp_evicted) && (rsp_entry == entry_t'(entry))) ||
            (host_fire && (host_sent_entry == entry_t'(entry))) ||
            (hbm_done && (hbm_done_entry == entry_t'(entry)))) begin
          state_q[entry].done <= 1'b1;
        end
        if (retire_pick && (retire_entry == entry_t'(entry))) begin
          state_q[entry] <= '0;
          held_q[entry]  <= 1'b0;
        end
      end
    end

    assign view_o[entry].valid = state_q[entry].valid;
    assign view_o[entry].addr  = addr_q[entry];
  end

  logic unused_csr;
  assign unused_csr = ^{csr_i.devmem_limit, csr_i.bias_table_base, csr_i.scrub_interval};

  // ERRORS
  err_event_t err_q;
  logic       hbm_error_pending_q;
  line_addr_t hbm_error_addr_q;
  logic       read_error;

  assign read_error = read_valid_q && ((|read_corrected) || (|read_uncorrectable));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      hbm_error_pending_q <= 1'b0;
      hbm_error_addr_q <= '0;
    end else begin
      err_q.valid <= 1'b0;
      if (read_error) begin
        err_q.valid <= 1'b1;
        err_q.cls <= (|read_uncorrectable) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
        err_q.src <= ESRC_VICTIM;
        err_q.unit <= '0;
        err_q.syndrome <= read_first_syndrome;
        err_q.addr <= addr_q[read_entry_q];
      end else if (hbm_error_pending_q) begin
        err_q.valid <= 1'b1;
        err_q.cls <= ERR_UNCORRECTABLE;
        err_q.src <= ESRC_HBM;
        err_q.unit <= '0;
        err_q.syndrome <= '0;
        err_q.addr <= hbm_error_addr_q;
      end
      if (hbm_done && hbm_wr_rsp_i.error) begin
        hbm_error_pending_q <= 1'b1;
        hbm_error_addr_q <= addr_q[hbm_done_entry];
      end else if (!read_error) begin
        hbm_error_pending_q <= 1'b0;
      end
    end
  end

  assign err_o = err_q;

  // CHECKS
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_checks
    `HDC_ASSERT_NEVER(alloc_dirty_without_grant_a,
                      alloc_dirty[bank] && (!dirty_grant_valid_q[bank] ||
                      (alloc_entry[bank] != dirty_grant_q[bank])))
    `HDC_ASSERT_NEVER(alloc_notice_without_grant_a,
                      alloc_notice[bank] && (!notice_grant_valid_q[bank] ||
                      (alloc_entry[bank] != notice_grant_q[bank])))
    `HDC_ASSERT_NEVER(alloc_kind_known_a,
                      bank_alloc_valid_i[bank] && (bank_alloc_i[bank].kind != VB_DIRTY_HOST) &&
                      (bank_alloc_i[bank].kind != VB_DIRTY_DEVICE) &&
                      (bank_alloc_i[bank].kind != VB_CLEAN_NOTICE))
    `HDC_ASSERT_NEVER(data_without_victim_a, bank_data_valid_i[bank] && !awaiting_data_q[bank])
    `HDC_ASSERT_NEVER(data_wrong_entry_a,
                      bank_data_valid_i[bank] && (32'(bank_data_i[bank].idx) >= DIRTY))
    `HDC_ASSERT_NEVER(stage_overrun_a,
                      bank_data_valid_i[bank] && stage_valid_q[bank] && !stage_grant[bank])
    `HDC_ASSERT_NEVER(grant_while_awaiting_a, dirty_refill[bank] && awaiting_data_q[bank])
  end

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

  // Device memory write responses
  `HDC_ASSERT_NEVER(
      hbm_rsp_unexpected_a,
      hbm_done && (!state_q[hbm_done_entry].valid || (state_q[hbm_done_entry].kind != VB_DIRTY_DEVICE) || state_q[hbm_done_entry].write_back || state_q[hbm_done_entry].done))

  // Read port and output queues
  `HDC_ASSERT_NEVER(host_queue_overflow_a, host_push && !host_push_ready)
  `HDC_ASSERT_NEVER(hbm_queue_overflow_a, hbm_push && !hbm_push_ready)
  `HDC_ASSERT(host_reserved_a, 32'(host_reserved_q) <= OUT_DEPTH && host_reserved_q >= host_count)
  `HDC_ASSERT(hbm_reserved_a, 32'(hbm_reserved_q) <= OUT_DEPTH && hbm_reserved_q >= hbm_count)
  `HDC_ASSERT_NEVER(read_two_a, host_read_go && hbm_read_go)
  `HDC_ASSERT_NEVER(host_data_of_idle_entry_a, host_fire && !state_q[host_sent_entry].valid)

  // Handshakes
  `HDC_ASSERT_STABLE(req_stable_a, d2h_req_valid_o, d2h_req_ready_i, d2h_req_o)
  `HDC_ASSERT_STABLE(data_stable_a, d2h_data_valid_o, d2h_data_ready_i, d2h_data_o)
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
