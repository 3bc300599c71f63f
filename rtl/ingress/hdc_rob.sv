// Read reorder buffer and the R channel of one port.

`include "hdc_assert.svh"

module hdc_rob
  import hdc_pkg::*;
  import hdc_ingress_pkg::*;
#(
    parameter  int unsigned PORT   = 0,
    parameter  int unsigned DATA_W = 512,
    parameter  int unsigned SLOTS  = 64,
    localparam int unsigned USER_W = DATA_W / 64,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Slot for the next read line operation
    output logic                    slot_free_o,
    output logic       [SLOT_W-1:0] slot_o,
    input  logic                    open_i,
    input  line_addr_t              open_line_i,
    input  axi_id_t                 open_id_i,
    input  beat_plan_t              open_plan_i,

    // Write-after-read check of a write line operation
    input  line_addr_t check_line_i,
    output logic       check_hit_o,

    // Page of each slot's line, valid from the cycle after the open stage
    output page_addr_t [SLOTS-1:0] slot_page_o,

    // Read data from the banks
    input logic                    fill_i,
    input logic       [SLOT_W-1:0] fill_slot_i,
    input logic                    fill_poison_i,
    input line_data_t              fill_data_i,

    // The crossbar's pick of the fill that arrives in the next cycle
    input logic                    early_i,
    input logic       [SLOT_W-1:0] early_slot_i,
    input logic                    early_poison_i,
    input line_data_t              early_data_i,

    // R channel
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output axi_id_t              rid_o,
    output logic    [DATA_W-1:0] rdata_o,
    output logic    [       1:0] rresp_o,
    output logic                 rlast_o,
    output logic    [USER_W-1:0] ruser_o,

    output err_event_t err_o
);

  localparam int unsigned ENTRY_W = LINE_BITS + LINE_CHECK_BITS + 1;
  localparam int unsigned BUS_BYTES = DATA_W / 8;
  localparam int unsigned CHUNKS = LINE_BYTES / BUS_BYTES;
  localparam int unsigned CHUNK_LSB = $clog2(BUS_BYTES);
  // The pick counts no line leaving the queue in its own cycle, which keeps R
  // ready out of the pick. Two lines are on their way from the pick to the
  // queue, and two entries more keep a line per cycle.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Poison is the 65th data bit of granule 0's code
  typedef struct packed {
    logic        poison;
    line_check_t check;
    line_data_t  data;
  } entry_t;

  // A line on its way to R
  typedef struct packed {
    axi_id_t      id;
    beat_plan_t   plan;
    line_offset_t second_offset;
    logic         poison;
    line_data_t   data;
  } line_out_t;

  // SLOT STATE
  logic       [ SLOTS-1:0] busy_q;  // allocated and not yet sent to R
  logic       [ SLOTS-1:0] filled_q;  // data in the buffer
  line_addr_t              line_q                                                  [SLOTS];
  beat_plan_t              plan_q                                                  [SLOTS];
  line_offset_t            second_offset_q                                         [SLOTS];
  logic       [ SLOTS-1:0] head;
  logic       [ SLOTS-1:0] stay_head;
  logic       [ SLOTS-1:0] second;
  axi_id_t                 entry_id                                                [SLOTS];
  logic       [ SLOTS-1:0] ready;
  logic       [ SLOTS-1:0] grant;
  logic       [   IDS-1:0] id_ready;
  logic       [   IDS-1:0] id_grant;
  axi_id_t                 grant_id;
  logic       [ SLOTS-1:0] id_head;  // head of the granted ID
  logic       [SLOT_W-1:0] pick_slot;
  logic       [SLOT_W-1:0] grant_slot;
  logic       [ SLOTS-1:0] fill_onehot_q;  // fill_slot_i decoded
  logic                    address_valid_q;  // the buffer is read from pick_slot_q
  logic       [SLOT_W-1:0] pick_slot_q;
  logic       [SLOT_W-1:0] read_slot_q;
  logic                    pick;
  logic                    bypass;  // fill of the next cycle straight to R
  logic                    bypass_q;  // this cycle's fill went to R from the pick
  logic       [SLOT_W-1:0] bypass_slot_q;
  logic       [ SLOTS-1:0] check_match;

  // OPEN STAGE
  // A read's slot state is written a cycle after its open, off the late open
  // strobe. The slot counts as taken from the open on, and the
  // write-after-read check looks at the staged line meanwhile.
  logic                    stage_valid_q;
  logic       [SLOT_W-1:0] stage_slot_q;
  line_addr_t              stage_line_q;
  axi_id_t                 stage_id_q;
  beat_plan_t              stage_plan_q;
  logic       [ SLOTS-1:0] stage_onehot_q;
  logic       [ SLOTS-1:0] free_onehot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_onehot_q <= '0;
    end else begin
      stage_valid_q  <= open_i;
      stage_onehot_q <= open_i ? free_onehot_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_slot_q <= slot_o;
    stage_line_q <= open_line_i;
    stage_id_q   <= open_id_i;
    stage_plan_q <= open_plan_i;
  end

  // FREE SLOT
  // The slot for the next open is chosen a cycle ahead from the busy flops,
  // leaving out the staged slot and the slot being opened, so the open sees
  // a register. A slot freed in this cycle is offered from the next one. The
  // offered and staged slots are also kept one-hot, so that no slot index is
  // decoded in front of the search.
  logic [SLOT_W-1:0] free_slot_q;
  logic              free_valid_q;
  logic [ SLOTS-1:0] held_busy;
  logic [ SLOTS-1:0] taken_busy;
  logic [SLOT_W-1:0] first_free;
  logic [SLOT_W-1:0] second_free;

  assign held_busy  = busy_q | stage_onehot_q;
  assign taken_busy = held_busy | free_onehot_q;

  // Lowest free slot by a tree, so the choice is log-deep in the slots
  typedef logic [SLOTS-1:0] index_mask_t;
  typedef logic [SLOT_W-1:0] index_t;
  `include "hdc_first_index.svh"

  assign first_free  = first_index(~held_busy);
  assign second_free = first_index(~taken_busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_slot_q   <= '0;
      free_onehot_q <= SLOTS'(1);
      free_valid_q  <= 1'b1;
    end else if (open_i) begin
      free_slot_q   <= second_free;
      free_onehot_q <= SLOTS'(1) << second_free;
      free_valid_q  <= !(&taken_busy);
    end else begin
      free_slot_q   <= first_free;
      free_onehot_q <= SLOTS'(1) << first_free;
      free_valid_q  <= !(&held_busy);
    end
  end

  assign slot_o = free_slot_q;
  assign slot_free_o = free_valid_q;

  always_comb begin
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      check_match[slot] = busy_q[slot] && !filled_q[slot] && (line_q[slot] == check_line_i);
    end
  end
  assign check_hit_o = (|check_match) || (stage_valid_q && (stage_line_q == check_line_i));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_page
    assign slot_page_o[slot] = line_q[slot][LINE_ADDR_W-1:PAGE_LINES_W];
  end

  // The offset of a line's second beat is worked out as its slot is
  // written, so a first beat that comes straight from the crossbar's pick
  // only selects it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        line_q[slot]          <= '0;
        plan_q[slot]          <= '0;
        second_offset_q[slot] <= '0;
      end
    end else if (stage_valid_q) begin
      line_q[stage_slot_q] <= stage_line_q;
      plan_q[stage_slot_q] <= stage_plan_q;
      second_offset_q[stage_slot_q] <= next_offset(
          stage_plan_q.offset, stage_plan_q.size, stage_plan_q.wrap_mask
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      filled_q <= '0;
    end else begin
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        if (stage_onehot_q[slot]) begin
          busy_q[slot]   <= 1'b1;
          filled_q[slot] <= 1'b0;
        end else begin
          if ((pick && grant[slot]) || (bypass_q && fill_onehot_q[slot])) begin
            busy_q[slot] <= 1'b0;
          end
          if (fill_onehot_q[slot]) begin
            filled_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // ORDER PER ID
  // A bypassed line leaves its list in the cycle of its registered fill, off
  // a register. Until then it stays head of its ID without its data, so it
  // is never picked, and the line behind it waits in the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q      <= 1'b0;
      bypass_slot_q <= '0;
    end else begin
      bypass_q      <= bypass;
      bypass_slot_q <= early_slot_i;
    end
  end

  hdc_order_list #(
      .ENTRIES  (SLOTS),
      .IDS      (IDS),
      .POP_BY_ID(1'b1)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (stage_valid_q),
      .push_id_i      (stage_id_q),
      .push_entry_i   (stage_slot_q),
      .pop_i          (pick),
      .pop_select_i   (id_grant),
      .pop_entry_i    (pick_slot),
      .alt_pop_i      (bypass_q),
      .alt_pop_entry_i(bypass_slot_q),
      .head_o         (head),
      .stay_head_o    (stay_head),
      .second_o       (second),
      .entry_id_o     (entry_id)
  );

  // BUFFER
  entry_t fill_entry;
  entry_t read_entry;

  assign fill_entry.data   = fill_data_i;
  assign fill_entry.poison = fill_poison_i;

  hdc_line_pecc_enc u_encode (
      .data_i  (fill_data_i),
      .poison_i(fill_poison_i),
      .check_o (fill_entry.check)
  );

  // Bypassed lines are written too; the slot is free by then and the row is
  // dead. The buffer is read in the cycle after the pick from the registered
  // slot, so the arbiter does not reach the address pins of the macros.
  hdc_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (address_valid_q),
      .raddr_i(pick_slot_q),
      .rdata_o(read_entry),
      .we_i   (fill_i),
      .waddr_i(fill_slot_i),
      .wdata_i(fill_entry)
  );

  // R STAGE STATE
  logic                                     r_load;
  logic                                     beat_busy_q;
  line_out_t                                beat_line_q;
  beat_count_t                              beat_index_q;
  line_offset_t                             beat_offset_q;
  logic                                     queue_valid;
  logic                                     queue_pop;
  line_out_t                                queue_line;
  logic         [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic                                     read_valid_q;

  // PICK
  // The oldest line of an ID leaves straight for R when R is idle and no
  // buffered line is picked in the same cycle. It goes from the crossbar's
  // pick a cycle before its registered fill, which then only frees the slot.
  // A line that misses that chance goes through the buffer, because a second
  // bypass from the registered fill would hold a stream of one ID at every
  // other cycle. The pick does not look at the bypass, so the arbiter and
  // the order list start from flops.
  logic                                     r_idle;
  logic                                     credit;

  assign ready    = filled_q & head & busy_q;
  assign r_idle   = !queue_valid && !address_valid_q && !read_valid_q && !beat_busy_q && r_load;
  assign credit   = (int'(queue_count) + int'(address_valid_q) + int'(read_valid_q)) < int'(QUEUE_DEPTH);
  assign pick     = (|id_ready) && credit;
  assign bypass   = early_i && head[early_slot_i] && r_idle && !pick;

  // READY IDS
  // The arbiter takes turns among IDs, not slots, and reads one ready flag
  // per ID that says its head has data. Both outcomes of the pick (the head
  // stays, or the second entry takes its place) are worked out a cycle ahead
  // and registered, and a flop of the last grant selects between them, so the
  // grant reaches only that flop and the order list and the arbiter stay out
  // of each other's cycle. The slot of each ready head is kept the same way,
  // so the buffer address is a select by the grant.
  //
  // The fill's slot is decoded from the crossbar's pick and registered, so
  // the mask is a flop in the cycle of the fill. The crossbar loads its
  // response register on every pick, which makes the two agree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_onehot_q <= '0;
    end else begin
      fill_onehot_q <= early_i ? (SLOTS'(1) << early_slot_i) : '0;
    end
  end

  logic [SLOTS-1:0] filled_next;
  logic [SLOTS-1:0] kept_busy;
  logic [SLOTS-1:0] stay_ready;
  logic [SLOTS-1:0] second_ready;
  logic [  IDS-1:0] id_stay;
  logic [  IDS-1:0] id_second;
  logic [  IDS-1:0] id_stay_q;
  logic [  IDS-1:0] id_second_q;
  logic [  IDS-1:0] id_picked_q;  // the ID's head was picked in the last cycle
  logic [SLOT_W-1:0] stay_slot [IDS];
  logic [SLOT_W-1:0] second_slot [IDS];
  logic [SLOT_W-1:0] stay_slot_q [IDS];
  logic [SLOT_W-1:0] second_slot_q [IDS];
  logic [SLOT_W-1:0] head_slot [IDS];  // slot of the ID's head, while it is ready

  assign filled_next  = (filled_q | fill_onehot_q) & ~stage_onehot_q;
  assign kept_busy    = (busy_q & ~(bypass_q ? fill_onehot_q : '0)) | stage_onehot_q;
  assign stay_ready   = stay_head & filled_next & kept_busy;
  assign second_ready = second & filled_next & kept_busy;

  for (genvar id = 0; id < IDS; id++) begin : gen_id_ready
    logic [SLOTS-1:0] of_id;
    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
      assign of_id[slot] = entry_id[slot] == axi_id_t'(id);
    end
    assign id_stay[id]   = |(stay_ready & of_id);
    assign id_second[id] = |(second_ready & of_id);

    always_comb begin
      stay_slot[id]   = '0;
      second_slot[id] = '0;
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        stay_slot[id]   = stay_slot[id] | ((stay_ready[slot] && of_id[slot]) ? SLOT_W'(slot) : '0);
        second_slot[id] = second_slot[id] | ((second_ready[slot] && of_id[slot]) ? SLOT_W'(slot) : '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_stay_q   <= '0;
      id_second_q <= '0;
      id_picked_q <= '0;
    end else begin
      id_stay_q   <= id_stay;
      id_second_q <= id_second;
      id_picked_q <= pick ? id_grant : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    stay_slot_q   <= stay_slot;
    second_slot_q <= second_slot;
  end

  for (genvar id = 0; id < IDS; id++) begin : gen_id_head
    assign id_ready[id]  = id_picked_q[id] ? id_second_q[id] : id_stay_q[id];
    assign head_slot[id] = id_picked_q[id] ? second_slot_q[id] : stay_slot_q[id];
  end

  hdc_ingress_arb #(
      .N(IDS)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (id_ready),
      .gnt_o      (id_grant),
      .gnt_index_o(grant_id),
      .advance_i  (pick)
  );

  // An ID has one head, so the granted ID selects its slot. The buffer reads
  // only on a pick, so its address needs no gating. The registered slot is
  // selected by the gated grant instead, which leaves the address pins of the
  // buffer a net of their own.
  always_comb begin
    pick_slot  = '0;
    grant_slot = '0;
    for (int id = 0; id < int'(IDS); id++) begin
      pick_slot  = pick_slot | (id_grant[id] ? head_slot[id] : '0);
      grant_slot = grant_slot | ((pick && id_grant[id]) ? head_slot[id] : '0);
    end
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      id_head[slot] = head[slot] && id_grant[entry_id[slot]];
      grant[slot]   = pick && id_head[slot];
    end
  end


  // READ AND CORRECTION
  axi_id_t                                           read_id;
  beat_plan_t                                        read_plan;
  line_data_t                                        fixed_data;
  logic       [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome;
  logic       [GRANULES-1:0]                         corrected;
  logic       [GRANULES-1:0]                         bad;
  logic                                              stored_poison;
  line_out_t                                         read_line;
  logic                                              queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_valid_q <= 1'b0;
      read_valid_q    <= 1'b0;
    end else begin
      address_valid_q <= pick;
      read_valid_q    <= address_valid_q;
    end
  end

  // The slot's ID, plan and line are read two cycles after the pick, next to
  // the buffer data. A freed slot is opened again two cycles after its pick
  // at the earliest, and its state is written a cycle after the open.
  always_ff @(posedge clk_i) begin
    pick_slot_q <= grant_slot;
    read_slot_q <= pick_slot_q;
  end

  assign read_id   = entry_id[read_slot_q];
  assign read_plan = plan_q[read_slot_q];

  hdc_line_pecc_dec u_decode (
      .data_i         (read_entry.data),
      .poison_i       (read_entry.poison),
      .check_i        (read_entry.check),
      .data_o         (fixed_data),
      .poison_o       (stored_poison),
      .syndrome_o     (syndrome),
      .corrected_o    (corrected),
      .uncorrectable_o(bad)
  );

  assign read_line.id = read_id;
  assign read_line.plan = read_plan;
  assign read_line.second_offset = second_offset_q[read_slot_q];
  assign read_line.poison = stored_poison || (|bad);
  assign read_line.data = fixed_data;

  hdc_fifo #(
      .T    (line_out_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (read_line),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_line),
      .count_o    (queue_count)
  );

  // BEATS
  line_out_t    source;
  logic         source_valid;
  line_out_t    emit_line;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bits above the bus width select data; the next offset comes
  // from the registers or the slot
  line_offset_t emit_offset;
  // verilator lint_on UNUSEDSIGNAL
  beat_count_t  emit_index;
  logic         emit;
  logic         emit_end;

  assign r_load = !rvalid_o || rready_i;
  assign queue_pop = queue_valid && !beat_busy_q && r_load;

  always_comb begin
    source.id = entry_id[early_slot_i];
    source.plan = plan_q[early_slot_i];
    source.second_offset = second_offset_q[early_slot_i];
    source.poison = early_poison_i;
    source.data = early_data_i;
    if (queue_valid) begin
      source = queue_line;
    end
  end
  assign source_valid = queue_valid || bypass;

  always_comb begin
    if (beat_busy_q) begin
      emit_line   = beat_line_q;
      emit_offset = beat_offset_q;
      emit_index  = beat_index_q;
    end else begin
      emit_line   = source;
      emit_offset = source.plan.offset;
      emit_index  = '0;
    end
  end

  assign emit = r_load && (beat_busy_q || source_valid);
  assign emit_end = (emit_index == emit_line.plan.beats_m1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_busy_q   <= 1'b0;
      beat_index_q  <= '0;
      beat_offset_q <= '0;
    end else if (emit) begin
      beat_busy_q   <= !emit_end;
      beat_index_q  <= emit_index + beat_count_t'(1);
      beat_offset_q <= beat_busy_q ? next_offset(beat_offset_q, beat_line_q.plan.size, beat_line_q.plan.wrap_mask)
          : emit_line.second_offset;
    end
  end

  // The held line loads in every cycle that no line is part way out, so its
  // enable is a flop. It is read only after a first beat that did not end
  // its line.
  always_ff @(posedge clk_i) begin
    if (!beat_busy_q) begin
      beat_line_q <= source;
    end
  end

  // R REGISTER
  logic                 rvalid_q;
  axi_id_t              rid_q;
  logic    [DATA_W-1:0] rdata_q;
  logic                 rlast_q;
  logic                 rpoison_q;
  logic    [DATA_W-1:0] emit_data;

  if (CHUNKS > 1) begin : gen_chunk
    logic [$clog2(CHUNKS)-1:0] chunk;
    assign chunk = emit_offset[LINE_OFFSET_W-1:CHUNK_LSB];
    assign emit_data = emit_line.data[chunk*DATA_W+:DATA_W];
  end else begin : gen_whole
    assign emit_data = emit_line.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q  <= 1'b0;
      rid_q     <= '0;
      rlast_q   <= 1'b0;
      rpoison_q <= 1'b0;
    end else if (r_load) begin
      rvalid_q <= emit;
      if (emit) begin
        rid_q     <= emit_line.id;
        rlast_q   <= emit_end && emit_line.plan.last;
        rpoison_q <= emit_line.poison || contain_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      rdata_q <= emit_data;
    end
  end

  assign rvalid_o = rvalid_q;
  assign rid_o = rid_q;
  assign rdata_o = rdata_q;
  assign rlast_o = rlast_q;
  assign rresp_o = rpoison_q ? RESP_SLVERR : RESP_OKAY;
  assign ruser_o = {USER_W{rpoison_q}};

  // ERROR REPORT
  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= read_valid_q && ((|corrected) || (|bad));
      err_q.cls <= (|bad) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
      err_q.src <= ESRC_ROB;
      err_q.unit <= 4'(PORT);
      err_q.addr <= line_q[read_slot_q];
      err_q.syndrome <= '0;
      for (int granule = int'(GRANULES) - 1; granule >= 0; granule--) begin
        if (corrected[granule] || bad[granule]) begin
          err_q.syndrome <= syndrome[granule];
        end
      end
    end
  end

  assign err_o = err_q;

  // CHECKS
  `HDC_ASSERT(open_free_a, open_i |-> slot_free_o)
  `HDC_ASSERT(free_slot_a, free_valid_q |-> !held_busy[free_slot_q])
  `HDC_ASSERT(free_onehot_a, free_onehot_q == (SLOTS'(1) << free_slot_q))
  `HDC_ASSERT(stage_onehot_a, stage_onehot_q == (stage_valid_q ? (SLOTS'(1) << stage_slot_q) : '0))
  `HDC_ASSERT(fill_pending_a, fill_i |-> (busy_q[fill_slot_i] && !filled_q[fill_slot_i]))
  `HDC_ASSERT(fill_staged_a, fill_i |-> !(stage_valid_q && (fill_slot_i == stage_slot_q)))
  `HDC_ASSERT(queue_room_a, read_valid_q |-> queue_ready)
  `HDC_ASSERT(grant_onehot_a, $onehot0(grant))
  `HDC_ASSERT(grant_ready_a, (grant & ~ready) == '0)
  `HDC_ASSERT(grant_given_a, pick |-> $onehot(grant))
  `HDC_ASSERT(grant_slot_a, pick |-> (grant[pick_slot] && (grant_slot == pick_slot)))
  `HDC_ASSERT(grant_id_a, pick |-> (entry_id[pick_slot] == grant_id))

  logic [IDS-1:0] id_ready_reference;
  always_comb begin
    id_ready_reference = '0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (ready[slot]) id_ready_reference[entry_id[slot]] = 1'b1;
    end
  end
  `HDC_ASSERT(id_ready_a, id_ready == id_ready_reference)
  for (genvar id = 0; id < IDS; id++) begin : gen_head_slot_check
    `HDC_ASSERT(head_slot_a,
                id_ready[id] |-> (ready[head_slot[id]] && (entry_id[head_slot[id]] == axi_id_t'(id))))
  end
  `HDC_ASSERT(fill_onehot_a, fill_onehot_q == (fill_i ? (SLOTS'(1) << fill_slot_i) : '0))
  `HDC_ASSERT(head_busy_a, ((head | second) & ~busy_q) == '0)
  `HDC_ASSERT(bypass_alone_a, !(bypass && pick))
  `HDC_ASSERT(bypass_fill_a, bypass_q |-> (fill_i && (fill_slot_i == bypass_slot_q)))
  `HDC_ASSERT(bypass_pending_a, bypass |-> (busy_q[early_slot_i] && !filled_q[early_slot_i]))
  `HDC_ASSERT(credit_a,
              (int'(queue_count) + int'(address_valid_q) + int'(read_valid_q)) <= int'(QUEUE_DEPTH))
  `HDC_ASSERT_STABLE(r_stable_a, rvalid_o, rready_i, {rid_o, rdata_o, rresp_o, rlast_o, ruser_o})
  `HDC_COVER(bypass_c, bypass)
  `HDC_COVER(bypass_after_bypass_c, bypass && bypass_q)
  `HDC_COVER(bypass_multi_beat_c, bypass && (source.plan.beats_m1 != '0))
  `HDC_COVER(buffer_read_c, pick)
  `HDC_COVER(full_c, !slot_free_o && pick)
  `HDC_ASSERT_INIT(slot_width_a, SLOT_W <= ROB_SLOT_W)
  `HDC_ASSERT_INIT(bus_width_a, CHUNKS * BUS_BYTES == LINE_BYTES)

endmodule
