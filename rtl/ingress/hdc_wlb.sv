// Write line buffer: W beats gathered into lines, issued when complete, pulled by the banks.

`include "hdc_assert.svh"

module hdc_wlb
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
#(
    parameter  int unsigned PORT    = 0,
    parameter  int unsigned DATA_W  = 512,
    parameter  int unsigned SLOTS   = 32,
    parameter  int unsigned BURSTS  = 32,
    localparam int unsigned STRB_W  = DATA_W / 8,
    localparam int unsigned USER_W  = DATA_W / 64,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned BURST_W = $clog2(BURSTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // W channel
    input  logic              wvalid_i,
    output logic              wready_o,
    input  logic [DATA_W-1:0] wdata_i,
    input  logic [STRB_W-1:0] wstrb_i,
    input  logic              wlast_i,
    input  logic [USER_W-1:0] wuser_i,

    // Line operations from the write split, one slot each
    input  logic                     open_valid_i,
    input  line_addr_t               open_line_i,
    input  axi_id_t                  open_id_i,
    input  logic       [BURST_W-1:0] open_entry_i,
    input  beat_plan_t               open_plan_i,
    output logic                     open_take_o,

    // Read-after-write check of a read line operation against older bursts
    input  line_addr_t              check_line_i,
    input  logic       [BURSTS-1:0] check_older_i,
    output logic                    check_hit_o,

    // Complete lines in gather order
    output logic                     issue_valid_o,
    output logic       [ SLOT_W-1:0] issue_slot_o,
    output line_addr_t               issue_line_o,
    output axi_id_t                  issue_id_o,
    output logic                     issue_partial_o,
    output logic       [BURST_W-1:0] issue_entry_o,
    input  logic                     issue_take_i,
    output page_addr_t [  SLOTS-1:0] slot_page_o,      // page of each slot's line from its open

    // Bank write completions
    input  logic               done_i,
    input  logic [ SLOT_W-1:0] done_slot_i,
    output logic               line_done_o,
    output logic [BURST_W-1:0] line_done_entry_o,

    // Pulls from the banks and their data
    input  logic     pull_valid_i,
    output logic     pull_ready_o,
    input  wr_pull_t pull_i,
    output logic     wdata_valid_o,
    input  logic     wdata_ready_i,
    output wr_data_t wdata_o,

    output err_event_t err_o,
    output err_event_t poison_o,      // one per line with a WUSER bit on any of its beats
    input  logic       poison_room_i
);

  localparam int unsigned META_W = LINE_BYTES + 1;  // byte mask and poison
  localparam int unsigned META_CHECK_W = hdc_secded_pkg::check_bits(META_W);
  localparam int unsigned ENTRY_W = LINE_BITS + LINE_CHECK_BITS + META_W + META_CHECK_W;
  localparam int unsigned LANE_COPIES = LINE_BYTES / STRB_W;
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    logic [META_CHECK_W-1:0] meta_check;
    logic                    poison;
    line_mask_t              mask;
    line_check_t             check;
    line_data_t              data;
  } entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    beat_plan_t        plan;
  } ring_t;

  // SLOTS
  logic       [  SLOTS-1:0] busy_q;
  line_addr_t               line_q      [SLOTS];
  axi_id_t                  id_q        [SLOTS];
  logic       [BURST_W-1:0] entry_q     [SLOTS];
  logic       [  SLOTS-1:0] partial_q;
  logic       [ SLOT_W-1:0] free_slot;
  logic                     slot_free;
  logic       [  SLOTS-1:0] check_match;

  always_comb begin
    free_slot = '0;
    for (int slot = int'(SLOTS) - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end
  assign slot_free   = !(&busy_q);
  assign open_take_o = open_valid_i && slot_free;

  always_comb begin
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      check_match[slot] = busy_q[slot] && check_older_i[entry_q[slot]]
          && (line_q[slot] == check_line_i);
    end
  end
  assign check_hit_o = |check_match;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_page
    assign slot_page_o[slot] = line_q[slot][LINE_ADDR_W-1:PAGE_LINES_W];
  end

  // GATHER ORDER
  // Slots enter the ring at allocation, leave the gather pointer when their
  // line is complete and the issue pointer when the line operation is sent.
  ring_t              ring_q                                                         [SLOTS];
  logic  [ PTR_W-1:0] open_ptr_q;
  logic  [ PTR_W-1:0] gather_ptr_q;
  logic  [ PTR_W-1:0] issue_ptr_q;
  ring_t              gather_head;
  logic               gather_ready;
  logic               line_write;
  logic               written_q;
  logic  [SLOT_W-1:0] written_slot_q;
  logic               written_partial_q;
  logic               written_late_poison_q;  // the tail of a WRAP revisit, poisoned
  logic  [ PTR_W-1:0] written_ptr_q;

  logic               gather_ready_q;

  assign gather_ready = gather_ready_q;

  // GATHER HEAD
  // The ring entry at the gather pointer is kept in a register, loaded from
  // the entry behind it when a line completes, or from the open when the
  // ring runs empty. An entry opened in this cycle is not in the ring yet.
  ring_t             gather_head_q;
  ring_t             open_ring;
  logic  [PTR_W-1:0] gather_next_ptr;

  assign open_ring = '{slot: free_slot, plan: open_plan_i};
  assign gather_next_ptr = gather_ptr_q + PTR_W'(1);

  logic gather_ready_d;

  assign gather_ready_d = ((line_write ? gather_next_ptr : gather_ptr_q) !=
                           (open_take_o ? open_ptr_q + PTR_W'(1) : open_ptr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_ready_q <= 1'b0;
    end else begin
      gather_ready_q <= gather_ready_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_head_q <= '0;
    end else if (line_write) begin
      if (gather_next_ptr == open_ptr_q) begin
        gather_head_q <= open_ring;
      end else begin
        gather_head_q <= ring_q[gather_next_ptr[SLOT_W-1:0]];
      end
    end else if (!gather_ready) begin
      gather_head_q <= open_ring;
    end
  end

  assign gather_head = gather_head_q;

  // W BEAT REGISTER
  logic              w_valid_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic              w_last_q;
  logic [USER_W-1:0] w_user_q;
  logic              w_use;

  assign w_use    = w_valid_q && gather_ready && poison_room_i;
  assign wready_o = enable_i && (!w_valid_q || (gather_ready && poison_room_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (wready_o) begin
      w_valid_q <= wvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wready_o && wvalid_i) begin
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
      w_last_q <= wlast_i;
      w_user_q <= wuser_i;
    end
  end

  // GATHER
  beat_count_t  beat_q;
  line_offset_t offset_q;
  line_data_t   acc_data_q;
  line_mask_t   acc_mask_q;
  logic         acc_poison_q;
  logic         first_beat;
  logic         line_end;
  line_offset_t beat_offset;
  line_mask_t   beat_mask;
  line_data_t   merged_data;
  line_mask_t   merged_mask;
  logic         merged_poison;

  assign first_beat  = (beat_q == '0);
  assign line_end    = (beat_q == gather_head.plan.beats_m1);
  assign beat_offset = first_beat ? gather_head.plan.offset : offset_q;
  assign beat_mask   = beat_bytes(beat_offset, gather_head.plan.size) & {LANE_COPIES{w_strb_q}};

  always_comb begin
    for (int byte_index = 0; byte_index < int'(LINE_BYTES); byte_index++) begin
      if (beat_mask[byte_index]) begin
        merged_data[byte_index*8+:8] = w_data_q[(byte_index%STRB_W)*8+:8];
      end else if (first_beat) begin
        merged_data[byte_index*8+:8] = '0;
      end else begin
        merged_data[byte_index*8+:8] = acc_data_q[byte_index*8+:8];
      end
    end
  end

  assign merged_mask   = (first_beat ? '0 : acc_mask_q) | beat_mask;
  assign merged_poison = (!first_beat && acc_poison_q) || (|w_user_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      offset_q <= '0;
    end else if (w_use) begin
      beat_q   <= line_end ? '0 : beat_q + beat_count_t'(1);
      offset_q <= next_offset(beat_offset, gather_head.plan.size, gather_head.plan.wrap_mask);
    end
  end

  // The gather register and the head slot's buffer row load whenever a beat
  // waits for an open line, used or not. A beat that is not used is merged
  // again in the next cycle with the same result, so the row holds the whole
  // line once its last beat is in. The load strobe has a register of its own,
  // which keeps the use strobe off the wide register and the buffer macros.
  logic gather_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_load_q <= 1'b0;
    end else begin
      gather_load_q <= (wready_o ? wvalid_i : w_valid_q) && gather_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_load_q) begin
      acc_data_q   <= merged_data;
      acc_mask_q   <= merged_mask;
      acc_poison_q <= merged_poison;
    end
  end

  // WRAP REVISITS
  // A WRAP burst that starts inside a line of a larger region writes that line twice, its
  // head beats first and the wrapped tail last. The head is issued only once the tail is
  // gathered, and each of the two carries the poison of both, because the rule for a line
  // covers every beat of the burst that falls in it.
  logic              revisit_open_q;  // head gathered, tail not yet
  logic [SLOT_W-1:0] revisit_slot_q;
  logic              revisit_poison_q;
  logic [ SLOTS-1:0] late_poison_q;  // poison of the tail, added to its head at the pull
  logic              line_poison;

  assign line_poison = merged_poison || (gather_head.plan.revisit_tail && revisit_poison_q);

  // BUFFER WRITE
  entry_t write_entry;

  assign line_write = w_use && line_end;
  assign write_entry.data = merged_data;
  assign write_entry.mask = merged_mask;
  assign write_entry.poison = line_poison;

  hdc_line_ecc_enc u_data_encode (
      .data_i (merged_data),
      .check_o(write_entry.check)
  );

  hdc_secded_enc #(
      .DATA_W(META_W)
  ) u_meta_encode (
      .data_i ({line_poison, merged_mask}),
      .check_o(write_entry.meta_check)
  );

  // Pull side signals used by the buffer read port
  logic                pull_take;
  logic   [SLOT_W-1:0] pull_slot;
  entry_t              read_entry;

  assign pull_take = pull_valid_i && pull_ready_o;
  assign pull_slot = pull_i.wslot[SLOT_W-1:0];

  hdc_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (pull_take),
      .raddr_i(pull_slot),
      .rdata_o(read_entry),
      .we_i   (gather_load_q),
      .waddr_i(gather_head.slot),
      .wdata_i(write_entry)
  );

  // SLOT TABLE AND POINTERS
  logic [SLOT_W-1:0] issue_head;
  logic              open_go;

  assign open_go = open_take_o;

  // ISSUE HEAD
  // The next lines in issue order are copied from the slot table into a
  // short queue, indexed by the low bits of the order pointers. The take only
  // moves the issue pointer, so that it selects no data. The copy is made in
  // the cycle after the open, ahead of the earliest cycle the line can be
  // written.
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD);

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    line_addr_t         line;
    axi_id_t            id;
    logic [BURST_W-1:0] entry;
  } issue_t;

  issue_t              ahead_q   [AHEAD];
  logic   [ PTR_W-1:0] fill_ptr_q;
  logic                fill;
  logic   [SLOT_W-1:0] fill_slot;
  issue_t              issue_head_entry;

  assign fill = (fill_ptr_q != open_ptr_q) && ((fill_ptr_q - issue_ptr_q) != PTR_W'(AHEAD));
  assign fill_slot = ring_q[fill_ptr_q[SLOT_W-1:0]].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= '0;
      for (int index = 0; index < int'(AHEAD); index++) begin
        ahead_q[index] <= '0;
      end
    end else if (fill) begin
      fill_ptr_q <= fill_ptr_q + PTR_W'(1);
      ahead_q[fill_ptr_q[AHEAD_W-1:0]] <= '{
          slot: fill_slot,
          line: line_q[fill_slot],
          id: id_q[fill_slot],
          entry: entry_q[fill_slot]
      };
    end
  end

  assign issue_head_entry = ahead_q[issue_ptr_q[AHEAD_W-1:0]];
  assign issue_head = issue_head_entry.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      partial_q    <= '0;
      open_ptr_q   <= '0;
      gather_ptr_q <= '0;
      issue_ptr_q  <= '0;
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        line_q[slot]  <= '0;
        id_q[slot]    <= '0;
        entry_q[slot] <= '0;
        ring_q[slot]  <= '0;
      end
    end else begin
      if (open_go) begin
        line_q[free_slot] <= open_line_i;
        id_q[free_slot] <= open_id_i;
        entry_q[free_slot] <= open_entry_i;
        ring_q[open_ptr_q[SLOT_W-1:0]] <= '{slot: free_slot, plan: open_plan_i};
        open_ptr_q <= open_ptr_q + PTR_W'(1);
      end
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        if (open_go && (free_slot == SLOT_W'(slot))) begin
          busy_q[slot] <= 1'b1;
        end else if (done_i && (done_slot_i == SLOT_W'(slot))) begin
          busy_q[slot] <= 1'b0;
        end
      end
      if (line_write) begin
        gather_ptr_q <= gather_ptr_q + PTR_W'(1);
      end
      if (written_q) begin
        partial_q[written_slot_q] <= written_partial_q;
      end
      if (issue_take_i) begin
        issue_ptr_q <= issue_ptr_q + PTR_W'(1);
      end
    end
  end

  // WRITTEN LINES
  // The slot table learns of a gathered line a cycle after the buffer write,
  // to keep the line strobe's load small. The line becomes issuable in that
  // same cycle, through its own pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= 1'b0;
      written_ptr_q <= '0;
    end else begin
      written_q <= line_write;
      if (written_q) begin
        written_ptr_q <= written_ptr_q + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    written_slot_q        <= gather_head.slot;
    written_partial_q     <= !(&merged_mask);
    written_late_poison_q <= gather_head.plan.revisit_tail && merged_poison;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revisit_open_q   <= 1'b0;
      revisit_slot_q   <= '0;
      revisit_poison_q <= 1'b0;
      late_poison_q    <= '0;
    end else begin
      if (line_write && gather_head.plan.revisit_head) begin
        revisit_open_q   <= 1'b1;
        revisit_slot_q   <= gather_head.slot;
        revisit_poison_q <= merged_poison;
      end else if (line_write && gather_head.plan.revisit_tail) begin
        revisit_open_q <= 1'b0;
      end
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        if (open_go && (free_slot == SLOT_W'(slot))) begin
          late_poison_q[slot] <= 1'b0;
        end else if (written_q && written_late_poison_q && (revisit_slot_q == SLOT_W'(slot))) begin
          late_poison_q[slot] <= 1'b1;
        end
      end
    end
  end

  assign issue_valid_o = (issue_ptr_q != written_ptr_q) &&
                         !(revisit_open_q && (issue_head == revisit_slot_q));
  assign issue_slot_o = issue_head;
  assign issue_line_o = issue_head_entry.line;
  assign issue_id_o = issue_head_entry.id;
  assign issue_partial_o = partial_q[issue_head];
  assign issue_entry_o = issue_head_entry.entry;

  // Completions reach the burst counts a cycle late, which only delays B
  logic               line_done_q;
  logic [BURST_W-1:0] line_done_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_done_q       <= 1'b0;
      line_done_entry_q <= '0;
    end else begin
      line_done_q       <= done_i;
      line_done_entry_q <= entry_q[done_slot_i];
    end
  end

  assign line_done_o = line_done_q;
  assign line_done_entry_o = line_done_entry_q;

  // PULL DATA
  // The read lands a cycle after the pull, then is corrected into the output queue.
  logic                                                         read_valid_q;
  logic                                                         read_late_poison_q;
  bank_id_t                                                     read_bank_q;
  lb_idx_t                                                      read_lb_q;
  logic       [             SLOT_W-1:0]                         read_slot_q;
  line_addr_t                                                   read_line;
  line_data_t                                                   fixed_data;
  logic       [           GRANULES-1:0][GRANULE_CHECK_BITS-1:0] data_syndrome;
  logic       [           GRANULES-1:0]                         data_corrected;
  logic       [           GRANULES-1:0]                         data_bad;
  logic       [             META_W-1:0]                         fixed_meta;
  logic       [       META_CHECK_W-1:0]                         meta_syndrome;
  logic                                                         meta_corrected;
  logic                                                         meta_bad;
  wr_data_t                                                     out_data;
  logic                                                         out_ready;
  logic       [$clog2(OUT_DEPTH+1)-1:0]                         out_count;
  logic                                                         out_pop;

  // The pull's fields are sampled in every cycle, so the late pull strobe
  // only has to reach the valid bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_late_poison_q <= 1'b0;
    end else begin
      read_valid_q <= pull_take;
      read_late_poison_q <= late_poison_q[pull_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_q <= pull_i.bank;
    read_lb_q   <= pull_i.lb;
    read_slot_q <= pull_slot;
  end

  // The line address is only logged, so it is read a cycle after the pull,
  // away from the late pull port. The pulled slot is busy, so no open writes
  // its line in the pull cycle.
  assign read_line = line_q[read_slot_q];

  hdc_line_ecc_dec u_data_decode (
      .data_i         (read_entry.data),
      .check_i        (read_entry.check),
      .data_o         (fixed_data),
      .syndrome_o     (data_syndrome),
      .corrected_o    (data_corrected),
      .uncorrectable_o(data_bad)
  );

  hdc_secded_dec #(
      .DATA_W(META_W)
  ) u_meta_decode (
      .data_i         ({read_entry.poison, read_entry.mask}),
      .check_i        (read_entry.meta_check),
      .data_o         (fixed_meta),
      .syndrome_o     (meta_syndrome),
      .corrected_o    (meta_corrected),
      .uncorrectable_o(meta_bad)
  );

  // A mask that cannot be trusted is widened to the whole line, and the line is
  // poisoned, so no byte changes without its poison.
  always_comb begin
    out_data.bank   = read_bank_q;
    out_data.lb     = read_lb_q;
    out_data.data   = fixed_data;
    out_data.mask   = meta_bad ? '1 : fixed_meta[LINE_BYTES-1:0];
    out_data.poison = meta_bad || (|data_bad) || fixed_meta[LINE_BYTES] || read_late_poison_q;
  end

  hdc_fifo #(
      .T    (wr_data_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(wdata_valid_o),
      .out_ready_i(wdata_ready_i),
      .out_data_o (wdata_o),
      .count_o    (out_count)
  );

  // A pull is taken only if its data has room when it lands
  assign out_pop = wdata_valid_o && wdata_ready_i;
  assign pull_ready_o = (int'(out_count) + int'(read_valid_q) - int'(out_pop)) < int'(OUT_DEPTH);

  // ERROR REPORT
  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= read_valid_q && (meta_bad || meta_corrected || (|data_bad) || (|data_corrected));
      err_q.cls <= (meta_bad || (|data_bad)) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
      err_q.src <= ESRC_WLB;
      err_q.unit <= 4'(PORT);
      err_q.addr <= read_line;
      err_q.syndrome <= meta_syndrome;
      for (int granule = int'(GRANULES) - 1; granule >= 0; granule--) begin
        if (data_bad[granule] || data_corrected[granule]) begin
          err_q.syndrome <= data_syndrome[granule];
        end
      end
    end
  end

  assign err_o = err_q;

  // POISONED INPUT
  // The two visits of a WRAP line make one event, sent with the tail.
  err_event_t poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else begin
      poison_q.valid <= line_write && line_poison && !gather_head.plan.revisit_head;
      poison_q.cls <= ERR_POISON_IN;
      poison_q.src <= ESRC_WLB;
      poison_q.unit <= 4'(PORT);
      poison_q.syndrome <= '0;
      poison_q.addr <= line_q[gather_head.slot];
    end
  end

  assign poison_o = poison_q;

  // CHECKS
  `HDC_ASSERT(open_room_a, open_go |-> ((open_ptr_q - issue_ptr_q) < PTR_W'(SLOTS)))
  `HDC_ASSERT(gather_order_a, (open_ptr_q - gather_ptr_q) <= (open_ptr_q - issue_ptr_q))
  `HDC_ASSERT(written_order_a, (open_ptr_q - written_ptr_q) <= (open_ptr_q - issue_ptr_q))
  `HDC_ASSERT(written_lag_a, (gather_ptr_q - written_ptr_q) == PTR_W'(written_q))
  `HDC_ASSERT(gather_load_a, gather_load_q == (w_valid_q && gather_ready_q))
  `HDC_ASSERT(gather_ready_a, gather_ready_q == (gather_ptr_q != open_ptr_q))
  `HDC_ASSERT(idle_first_beat_a, !gather_ready_q |-> (beat_q == '0))
  `HDC_ASSERT(gather_head_a, gather_ready |-> (gather_head_q == ring_q[gather_ptr_q[SLOT_W-1:0]]))
  `HDC_ASSERT(issue_head_a, (fill_ptr_q != issue_ptr_q) |-> (issue_head_entry == issue_t
                            '{slot: ring_q[issue_ptr_q[SLOT_W-1:0]].slot,
                            line: line_q[ring_q[issue_ptr_q[SLOT_W-1:0]].slot],
                            id: id_q[ring_q[issue_ptr_q[SLOT_W-1:0]].slot],
                            entry: entry_q[ring_q[issue_ptr_q[SLOT_W-1:0]].slot]}))
  `HDC_ASSERT(ahead_order_a, (open_ptr_q - fill_ptr_q) <= (open_ptr_q - issue_ptr_q))
  `HDC_ASSERT(written_ahead_a, (issue_ptr_q != written_ptr_q) |-> (fill_ptr_q != issue_ptr_q))
  `HDC_ASSERT(done_busy_a, done_i |-> busy_q[done_slot_i])
  `HDC_ASSERT(take_valid_a, issue_take_i |-> issue_valid_o)
  `HDC_ASSERT(out_room_a, read_valid_q |-> out_ready)
  `HDC_ASSERT(pull_port_a, pull_take |-> (pull_i.port == PORT_W'(PORT)))
  `HDC_ASSERT(pull_busy_a, pull_take |-> busy_q[pull_slot])
  `HDC_ASSERT(wlast_a, w_use |-> (w_last_q == (line_end && gather_head.plan.last)))
  `HDC_ASSERT(beat_inside_a, w_use |-> (beat_mask & ~beat_bytes(beat_offset, gather_head.plan.size
                             )) == '0)
  `HDC_ASSERT_STABLE(wdata_stable_a, wdata_valid_o, wdata_ready_i, wdata_o)
  `HDC_ASSERT(revisit_tail_a, (line_write && gather_head.plan.revisit_tail) |-> revisit_open_q)
  `HDC_ASSERT(revisit_head_a, (line_write && gather_head.plan.revisit_head) |-> !revisit_open_q)
  `HDC_COVER(revisit_poison_c, line_write && gather_head.plan.revisit_tail && line_poison)
  `HDC_COVER(narrow_gather_c, w_use && !line_end)
  `HDC_COVER(pull_back_to_back_c, pull_take && read_valid_q)
  `HDC_ASSERT_INIT(slot_width_a, SLOT_W <= WLB_SLOT_W)

endmodule
