// Tag pipeline stages 2 to 4: tag RAM, syndromes, lookups, compare and victim choice.

`include "hdc_assert.svh"

module hdc_tag_pipe
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned VB_ENTRIES = 32
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  csr_cfg_t csr_i,
    output logic     init_done_o,

    // Arbiter pick, registered into stage 1
    input  logic     s1_valid_i,
    input  bank_op_t s1_op_i,
    output logic     s1_held_o,   // stage 1 waits for a tag write

    // Tag row write from stage 5
    input logic                     tag_we_i,
    input tag_word_t [MAX_WAYS-1:0] tag_row_i,

    // Stage-5 actions seen by younger operations
    input logic       replay_i,
    input set_t       replay_set_i,
    input logic       park_new_i,
    input line_addr_t park_line_i,
    input wait_idx_t  park_idx_i,
    input logic       insert_valid_i,    // the park of the cycle before is written now
    input line_addr_t insert_line_i,
    input wait_idx_t  insert_idx_i,
    input logic       free_i,
    input wait_idx_t  free_idx_i,
    input logic       free_data_i,
    input wait_idx_t  free_data_idx_i,
    input logic       park_data_new_i,   // a reader replays from the correct stage
    input line_addr_t park_data_line_i,
    input wait_idx_t  park_data_idx_i,

    // Lines younger changes must not pass
    input logic       [ DATA_STAGES-1:0] data_read_i,     // data stages hold a line read
    input line_addr_t [ DATA_STAGES-1:0] data_line_i,
    input logic       [      FIXUPS-1:0] mark_valid_i,    // poison marks not yet written
    input line_addr_t [      FIXUPS-1:0] mark_line_i,
    input logic       [WAIT_ENTRIES-1:0] wait_pred_i,
    input logic       [WAIT_ENTRIES-1:0] wait_replayed_i,

    // Wait-buffer entry that leaves, handing its predecessor on
    input logic      leave_i,
    input wait_idx_t leave_idx_i,
    input logic      leave_pred_valid_i,
    input wait_idx_t leave_pred_i,

    // Stage-3 lookups
    output line_addr_t                  lookup_line_o,
    input  logic                        trk_hit_i,
    input  trk_idx_t                    trk_idx_i,
    input  logic       [  MAX_WAYS-1:0] reserved_i,
    input  logic                        set_busy_i,
    input  trk_idx_t                    set_trk_i,
    input  logic                        wait_valid_i,
    input  wait_idx_t                   wait_tail_i,
    input  logic                        wait_pass_i,
    input  vb_view_t   [VB_ENTRIES-1:0] vb_view_i,

    // Pseudo-LRU update from stage 5
    input logic plru_update_i,
    input set_t plru_set_i,
    input way_t plru_way_i,

    output stage5_t st5_o,
    output lb_idx_t st4_lb_o  // line buffer that stage 5 will read next cycle
);

  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SETS = CFG.sets_per_bank;
  localparam int unsigned TAG_BITS = CFG.tag_bits;
  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned SET_BITS = CFG.set_bits;
  localparam int unsigned WORD_DATA_W = TAG_BITS + 4;  // tag, state, poison, bias
  localparam int unsigned WORD_W = WORD_DATA_W + TAG_CHECK_W;
  localparam int unsigned ROW_W = WAYS * WORD_W;
  localparam int unsigned NODES = WAYS - 1;
  localparam hdc_secded_pkg::matrix_t COLUMNS = hdc_secded_pkg::hsiao_columns(WORD_DATA_W);

  typedef logic [WORD_DATA_W-1:0] word_data_t;
  typedef logic [TAG_CHECK_W-1:0] word_check_t;

  typedef struct packed {
    logic     valid;
    logic     replay;
    bank_op_t op;
    set_t     set;
  } stage_t;

  function automatic word_data_t pack_word(tag_word_t word);
    return {word.tag[TAG_BITS-1:0], word.state, word.poison, word.bias};
  endfunction

  function automatic tag_word_t unpack_word(word_data_t data);
    tag_word_t word;
    word = '0;
    word.tag[TAG_BITS-1:0] = data[WORD_DATA_W-1-:TAG_BITS];
    word.state = mesi_e'(data[3:2]);
    word.poison = data[1];
    word.bias = bias_e'(data[0]);
    return word;
  endfunction

  // Victim by the tree, steered away from subtrees without a candidate
  function automatic way_t plru_victim(logic [NODES-1:0] bits, logic [WAYS-1:0] candidates);
    int unsigned node;
    int unsigned base;
    int unsigned size;
    logic left_has;
    logic right_has;
    logic go_right;
    node = 0;
    base = 0;
    size = WAYS;
    for (int level = 0; level < $clog2(WAYS); level++) begin
      left_has  = 1'b0;
      right_has = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (way >= int'(base) && way < int'(base + size / 2) && candidates[way]) left_has = 1'b1;
        if (way >= int'(base + size / 2) && way < int'(base + size) && candidates[way]) begin
          right_has = 1'b1;
        end
      end
      go_right = !bits[node];
      if (go_right && !right_has) go_right = 1'b0;
      if (!go_right && !left_has) go_right = 1'b1;
      node = 2 * node + 1 + int'(go_right);
      size = size / 2;
      if (go_right) base = base + size;
    end
    return way_t'(base);
  endfunction

  // INITIALIZATION
  // An all-zero word is invalid and its check bits are zero, so a zero row is clean.
  logic init_busy_q;
  set_t init_set_q;
  logic init_busy_d;
  set_t init_set_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + set_t'(1);
      if (int'(init_set_q) == SETS - 1) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_d = init_busy_q && int'(init_set_q) != SETS - 1;
  assign init_set_d  = init_set_q + set_t'(1);

  assign init_done_o = !init_busy_q;

  // STAGE 1 REGISTER
  // The arbiter's pick is registered here. It holds while stage 5 writes the
  // tag row, and the arbiter picks nothing while it holds. A held operation
  // is replayed by a stage-5 action to its set, as it would be one stage
  // further on. It must not reach stage 5 sooner after that action than an
  // operation picked after it, because a snoop's answer would otherwise be
  // overtaken by a request for its line.
  stage_t st1_q, st2_q, st3_q, st4_q;
  logic ram_slot;
  logic st1_go;
  logic st1_next_valid;
  set_t st1_next_set;
  set_t s1_set;

  assign s1_set = set_t'(s1_op_i.req.addr[BANK_BITS+:SET_BITS]);
  assign ram_slot = st5_o.valid && st5_o.tag_slot;
  assign s1_held_o = ram_slot && st1_q.valid;
  assign st1_go = st1_q.valid && !ram_slot;
  assign st1_next_valid = s1_held_o || s1_valid_i;
  assign st1_next_set = s1_held_o ? st1_q.set : s1_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_q <= '0;
    end else if (!s1_held_o) begin
      st1_q.valid <= s1_valid_i;
      st1_q.replay <= 1'b0;
      st1_q.op <= s1_op_i;
      st1_q.set <= s1_set;
    end else if (replay_i && st1_q.set == replay_set_i) begin
      st1_q.replay <= 1'b1;
    end
  end

  // TAG RAM
  logic ram_we;
  logic ram_ce_q;
  set_t ram_set_q;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;
  logic tag_slot4;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      word_data_t  data;
      word_check_t check;
      data = pack_word(tag_row_i[way]);
      for (int row = 0; row < TAG_CHECK_W; row++) begin
        logic parity;
        parity = 1'b0;
        for (int bit_index = 0; bit_index < WORD_DATA_W; bit_index++) begin
          if (COLUMNS[bit_index][row]) parity = parity ^ data[bit_index];
        end
        check[row] = parity;
      end
      ram_wdata[way*WORD_W+:WORD_W] = {check, data};
    end
    if (init_busy_q) begin
      ram_wdata = '0;
    end
  end

  // Address and enable are registered a cycle ahead. The row that stage 5 may
  // write is chosen by the slot that stage 4 reserves, so stage 5's own
  // decision only drives the write enable and data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_ce_q  <= 1'b1;
      ram_set_q <= '0;
    end else begin
      ram_ce_q <= init_busy_d || tag_slot4 || st1_next_valid;
      if (init_busy_d) begin
        ram_set_q <= init_set_d;
      end else if (tag_slot4) begin
        ram_set_q <= st4_q.set;
      end else begin
        ram_set_q <= st1_next_set;
      end
    end
  end

  assign ram_we = init_busy_q || tag_we_i;

  hdc_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (ram_ce_q),
      .we_i   (ram_we),
      .addr_i (ram_set_q[$clog2(SETS)-1:0]),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // STAGE 2: SRAM READ
  logic [ROW_W-1:0] raw_row_q;

  function automatic logic kill(logic valid, set_t set);
    return replay_i && valid && set == replay_set_i;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st2_q <= '0;
      st3_q <= '0;
      st4_q <= '0;
    end else begin
      st2_q.valid <= st1_go;
      st2_q.op <= st1_q.op;
      st2_q.set <= st1_q.set;
      st2_q.replay <= st1_q.replay || kill(st1_go, st1_q.set);
      st3_q <= st2_q;
      st3_q.replay <= st2_q.replay || kill(st2_q.valid, st2_q.set);
      st4_q <= st3_q;
      st4_q.replay <= st3_q.replay || kill(st3_q.valid, st3_q.set);
    end
  end

  // The device-memory window is fixed while operations are in flight, so the
  // operation's own test is made a stage early. The wait-buffer and tracker
  // lookups take their own copy of the stage-3 line, so their wide compares do
  // not load the pipeline's address flops.
  logic devmem2;
  logic devmem3_q;
  line_addr_t lookup_line_q;

  assign devmem2 = is_devmem(csr_i, st2_q.op.req.addr);

  always_ff @(posedge clk_i) begin
    raw_row_q <= ram_rdata;
    devmem3_q <= devmem2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_line_q <= '0;
    end else begin
      lookup_line_q <= st2_q.op.req.addr;
    end
  end

  // STAGE 3: SYNDROMES AND LOOKUPS
  word_check_t [WAYS-1:0] syndrome3;
  word_check_t [WAYS-1:0] syndrome_q;
  logic [ROW_W-1:0] raw4_q;
  logic trk_hit_q;
  trk_idx_t trk_idx_q;
  // verilator lint_off UNUSEDSIGNAL
  // Ways above the build's count are never reserved
  logic [MAX_WAYS-1:0] reserved_q;
  // verilator lint_on UNUSEDSIGNAL
  logic set_busy_q;
  trk_idx_t set_trk_q;
  logic vb_hit3;
  vb_idx_t vb_idx3;
  logic vb_hit_q;
  vb_idx_t vb_idx_q;
  logic devmem_q;
  logic [NODES-1:0] plru_bits;
  logic plru_new;
  logic [NODES-1:0] plru_new_bits;
  logic [NODES-1:0] plru_bits3;
  logic [NODES-1:0] plru_q;
  logic wait_pass_q;
  logic wait_valid_q;
  wait_idx_t wait_tail_q;
  logic new_q;
  logic [WAIT_ENTRIES-1:0] tail_live_q;
  logic [WAIT_ENTRIES-1:0] tail_replayed_q;
  logic free_q;
  wait_idx_t free_idx_q;
  logic free_data_q;
  wait_idx_t free_data_idx_q;
  logic park_q;
  wait_idx_t park_idx_q;
  logic leave_q;
  wait_idx_t leave_idx_q;
  wait_idx_t leave_pred_q;
  logic fixed_q;
  logic data_q;
  wait_idx_t other_q;
  logic [WAYS-1:0] devmem_ways3;
  logic [WAYS-1:0] devmem_ways_q;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      word_data_t  data;
      word_check_t check;
      data  = raw_row_q[way*WORD_W+:WORD_DATA_W];
      check = raw_row_q[way*WORD_W+WORD_DATA_W+:TAG_CHECK_W];
      for (int row = 0; row < TAG_CHECK_W; row++) begin
        logic parity;
        parity = check[row];
        for (int bit_index = 0; bit_index < WORD_DATA_W; bit_index++) begin
          if (COLUMNS[bit_index][row]) parity = parity ^ data[bit_index];
        end
        syndrome3[way][row] = parity;
      end
    end
  end

  // Device memory test of every way, from the raw words. A row with an error
  // is rewritten and replayed, so its words are never used for the test.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      devmem_ways3[way] = is_devmem(
        csr_i,
        {
          raw_row_q[way*WORD_W+WORD_DATA_W-1-:TAG_BITS], st3_q.set[SET_BITS-1:0], BANK_BITS'(BANK)
        }
      );
    end
  end

  assign lookup_line_o = lookup_line_q;

  always_comb begin
    vb_hit3 = 1'b0;
    vb_idx3 = '0;
    for (int vb = 0; vb < VB_ENTRIES; vb++) begin
      if (vb_view_i[vb].valid && vb_view_i[vb].addr == st3_q.op.req.addr) begin
        vb_hit3 = 1'b1;
        vb_idx3 = vb_idx_t'(vb);
      end
    end
  end

  // PREDECESSOR OF A NEW OPERATION
  // A released operation heads its line, so only new operations look for a
  // predecessor. An operation parking now becomes the tail of its line.
  //
  // The wait buffer's tail lookup arrives late in stage 3, so it is registered
  // as it comes and the predecessor is selected at the start of stage 4. What
  // the stage-3 leaves and inserts do to each entry as a tail is worked out
  // here from inputs that do not depend on the lookup, and is registered beside
  // it. The frees and the park of stage 5 are late as well, so they are
  // registered as they come and applied at stage 4.
  logic [WAIT_ENTRIES-1:0] tail_live3;  // entry as tail still gives a predecessor
  logic [WAIT_ENTRIES-1:0] tail_replayed3;
  logic new3;
  logic insert3;
  logic park3;
  logic park_data3;
  logic fixed3;  // the predecessor does not depend on the lookup
  logic data3;  // the replaying reader is the predecessor if it may link
  wait_idx_t other3;

  always_comb begin
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      if (leave_i && leave_idx_i == wait_idx_t'(entry)) begin
        tail_live3[entry] = leave_pred_valid_i;
        tail_replayed3[entry] = wait_replayed_i[leave_pred_i];
      end else begin
        tail_live3[entry] = 1'b1;
        tail_replayed3[entry] = wait_replayed_i[entry];
      end
    end
  end

  // Line compares against stage-5 and insert records
  assign new3 = !st3_q.op.wait_held;
  assign insert3 = insert_valid_i && insert_line_i == st3_q.op.req.addr && new3;
  assign park3 = park_new_i && park_line_i == st3_q.op.req.addr && new3;
  assign park_data3 = park_data_new_i && park_data_line_i == st3_q.op.req.addr && new3;

  // The entry being written is not in the lookup yet, and is the newest of its line
  always_comb begin
    fixed3 = 1'b0;
    data3  = 1'b0;
    other3 = park_data_idx_i;
    if (insert3) begin
      fixed3 = 1'b1;
      if (park_data3 && wait_replayed_i[insert_idx_i]) begin
        data3 = 1'b1;
      end else begin
        other3 = insert_idx_i;
      end
    end else begin
      data3 = park_data3;
    end
  end

  assign plru_bits3 = plru_new ? plru_new_bits : plru_bits;

  hdc_plru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_plru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_set_i  (st2_q.set),
      .read_bits_o (plru_bits),
      .read_new_o  (plru_new),
      .new_bits_o  (plru_new_bits),
      .update_i    (plru_update_i),
      .update_set_i(plru_set_i),
      .update_way_i(plru_way_i)
  );

  always_ff @(posedge clk_i) begin
    raw4_q <= raw_row_q;
    syndrome_q <= syndrome3;
    trk_hit_q <= trk_hit_i;
    trk_idx_q <= trk_idx_i;
    reserved_q <= reserved_i;
    set_busy_q <= set_busy_i;
    set_trk_q <= set_trk_i;
    vb_hit_q <= vb_hit3;
    vb_idx_q <= vb_idx3;
    devmem_q <= devmem3_q;
    plru_q <= plru_bits3;
    wait_pass_q <= wait_pass_i;
    devmem_ways_q <= devmem_ways3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_tail_q <= '0;
      new_q <= 1'b0;
      tail_live_q <= '0;
      tail_replayed_q <= '0;
      free_q <= 1'b0;
      free_idx_q <= '0;
      free_data_q <= 1'b0;
      free_data_idx_q <= '0;
      park_q <= 1'b0;
      park_idx_q <= '0;
      leave_q <= 1'b0;
      leave_idx_q <= '0;
      leave_pred_q <= '0;
      fixed_q <= 1'b0;
      data_q <= 1'b0;
      other_q <= '0;
    end else begin
      wait_valid_q <= wait_valid_i;
      wait_tail_q <= wait_tail_i;
      new_q <= new3;
      tail_live_q <= tail_live3;
      tail_replayed_q <= tail_replayed3;
      free_q <= free_i;
      free_idx_q <= free_idx_i;
      free_data_q <= free_data_i;
      free_data_idx_q <= free_data_idx_i;
      park_q <= park3;
      park_idx_q <= park_idx_i;
      leave_q <= leave_i;
      leave_idx_q <= leave_idx_i;
      leave_pred_q <= leave_pred_i;
      fixed_q <= fixed3;
      data_q <= data3;
      other_q <= other3;
    end
  end

  // STAGE 4: CORRECT, COMPARE AND CHOOSE THE VICTIM
  tag_word_t [MAX_WAYS-1:0] row4;
  logic [MAX_WAYS-1:0] bad4;
  logic fixed4;
  logic [7:0] syndrome4;
  logic [WAYS-1:0] hits4;
  logic hit4;
  way_t hit_way4;
  logic [WAYS-1:0] candidates;
  logic [WAYS-1:0] invalid_candidates;
  logic [WAYS-1:0] raw_invalid4;
  logic victim_ok4;
  way_t victim_way4;
  logic lookup_valid4;
  wait_idx_t lookup_pred4;
  logic from_data4;
  logic pred_valid4;
  wait_idx_t pred4;
  logic needs_victim4;
  logic [TAG_BITS-1:0] op_tag4;
  // verilator lint_off UNUSEDSIGNAL
  // Poison and bias of the named way are read at stage 5
  tag_word_t way_word4;
  // verilator lint_on UNUSEDSIGNAL
  line_addr_t way_line4;
  way_t data_way4;
  logic data_ce4;
  logic dirty_way4;
  logic snoop_write4;
  logic maint_write4;

  assign op_tag4 = st4_q.op.req.addr[LINE_ADDR_W-1-:TAG_BITS];

  always_comb begin
    row4 = '0;
    bad4 = '0;
    fixed4 = 1'b0;
    syndrome4 = '0;
    for (int way = 0; way < WAYS; way++) begin
      word_data_t data;
      logic flipped;
      data = raw4_q[way*WORD_W+:WORD_DATA_W];
      flipped = 1'b0;
      for (int bit_index = 0; bit_index < WORD_DATA_W; bit_index++) begin
        if (syndrome_q[way] == COLUMNS[bit_index][TAG_CHECK_W-1:0]) begin
          data[bit_index] = !data[bit_index];
          flipped = 1'b1;
        end
      end
      if (flipped || $onehot(syndrome_q[way])) begin
        fixed4 = 1'b1;
        syndrome4 = 8'(syndrome_q[way]);
      end else if (|syndrome_q[way]) begin
        bad4[way] = 1'b1;
        syndrome4 = 8'(syndrome_q[way]);
      end
      row4[way] = unpack_word(data);
      if (bad4[way]) begin
        row4[way] = '0;
      end
    end
  end

  // COMPARE ON THE RAW ROW
  // A row with any nonzero syndrome is rewritten and replayed at stage 5,
  // which then uses no compare result, and a row without one is already
  // correct. The compare and the words it selects therefore use the raw row
  // and do not wait for the correction.
  logic row_error4;
  tag_word_t hit_word4;
  mesi_e raw_way_state4;
  tag_word_t victim_word4;

  always_comb begin
    row_error4 = 1'b0;
    raw_way_state4 = MESI_I;
    for (int way = 0; way < WAYS; way++) begin
      mesi_e state;
      state = mesi_e'(raw4_q[way*WORD_W+2+:2]);
      row_error4 = row_error4 || (|syndrome_q[way]);
      hits4[way] = state != MESI_I && raw4_q[way*WORD_W+WORD_DATA_W-1-:TAG_BITS] == op_tag4;
      if (way_t'(way) == st4_q.op.pass.way) begin
        raw_way_state4 = state;
      end
    end
    hit4 = |hits4;
    hit_way4 = '0;
    hit_word4 = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (hits4[way]) begin
        hit_way4  = way_t'(way);
        hit_word4 = unpack_word(raw4_q[way*WORD_W+:WORD_DATA_W]);
      end
    end
  end

  // Victim from the raw state bits, in parallel with the compare
  always_comb begin
    candidates = ~reserved_q[WAYS-1:0];
    for (int way = 0; way < WAYS; way++) begin
      raw_invalid4[way] = (raw4_q[way*WORD_W+2+:2] == MESI_I);
      invalid_candidates[way] = candidates[way] && raw_invalid4[way];
    end
    victim_ok4  = |candidates;
    victim_way4 = plru_victim(plru_q, candidates);
    for (int way = int'(WAYS) - 1; way >= 0; way--) begin
      if (invalid_candidates[way]) victim_way4 = way_t'(way);
    end
    victim_word4 = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_t'(way) == victim_way4) victim_word4 = unpack_word(raw4_q[way*WORD_W+:WORD_DATA_W]);
    end
  end

  // Line of the way that a set-and-way pass names
  assign way_word4 = row4[st4_q.op.pass.way];
  assign way_line4 = {way_word4.tag[TAG_BITS-1:0], st4_q.set[SET_BITS-1:0], BANK_BITS'(BANK)};

  // Way of a data array access, for every kind but an install or write pass
  always_comb begin
    unique case (st4_q.op.kind)
      BOP_READ, BOP_WRITE: data_way4 = hit4 ? hit_way4 : victim_way4;
      BOP_FIXUP: data_way4 = st4_q.op.pass.way;
      BOP_MAINT: begin
        data_way4 = hit_way4;
        if (st4_q.op.pass.by_way || st4_q.op.pass.maint_op == MOP_SCRUB) begin
          data_way4 = st4_q.op.pass.way;
        end
      end
      default: data_way4 = hit_way4;
    endcase
  end

  // The data array is enabled for every operation that may use it, so its
  // enable is a flop. A read that stage 5 then does not use is harmless.
  always_comb begin
    dirty_way4 = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (raw4_q[way*WORD_W+2+:2] == MESI_M) dirty_way4 = 1'b1;
    end
    data_ce4 = st4_q.valid && !row_error4 &&
        (hit4 || (st4_q.op.kind inside {BOP_INSTALL, BOP_WRITE_PASS, BOP_FIXUP, BOP_MAINT}) ||
         (st4_q.op.kind inside {BOP_READ, BOP_WRITE} && dirty_way4));
  end

  // Passes that may rewrite the row
  always_comb begin
    snoop_write4 = hit4 && (!devmem_q || hit_word4.bias == BIAS_HOST) &&
        (st4_q.op.pass.snp_op == SNP_INV ||
         (st4_q.op.pass.snp_op == SNP_DATA && hit_word4.state != MESI_S));
    maint_write4 = (st4_q.op.pass.maint_op inside {MOP_FLUSH, MOP_INVAL}) &&
        (st4_q.op.pass.by_way ? (raw_way_state4 != MESI_I) : hit4);
  end

  // Predecessor from the stage-3 lookup. The registered frees are applied to
  // every entry before the tail selects, so they add no depth behind it.
  logic [WAIT_ENTRIES-1:0] freeing4;
  logic [WAIT_ENTRIES-1:0] tail_live4;
  logic [WAIT_ENTRIES-1:0] tail_link4;  // a replaying reader may link behind it

  always_comb begin
    logic leave_freed;
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      freeing4[entry] = (free_q && free_idx_q == wait_idx_t'(entry)) ||
          (free_data_q && free_data_idx_q == wait_idx_t'(entry));
    end
    leave_freed = (free_q && free_idx_q == leave_pred_q) ||
        (free_data_q && free_data_idx_q == leave_pred_q);
    for (int entry = 0; entry < WAIT_ENTRIES; entry++) begin
      if (leave_q && leave_idx_q == wait_idx_t'(entry)) begin
        tail_live4[entry] = tail_live_q[entry] && !leave_freed;
      end else begin
        tail_live4[entry] = tail_live_q[entry] && !freeing4[entry];
      end
      tail_link4[entry] = !tail_live4[entry] || tail_replayed_q[entry];
    end
  end

  always_comb begin
    logic take_other;
    lookup_pred4 = (leave_q && leave_idx_q == wait_tail_q) ? leave_pred_q : wait_tail_q;
    lookup_valid4 = wait_valid_q && new_q && tail_live4[wait_tail_q];
    take_other = fixed_q || (data_q && (!(wait_valid_q && new_q) || tail_link4[wait_tail_q]));
    from_data4 = data_q && take_other && !park_q;
    if (park_q) begin
      lookup_valid4 = 1'b1;
      lookup_pred4 = park_idx_q;
    end else if (take_other) begin
      lookup_valid4 = 1'b1;
      lookup_pred4 = other_q;
    end
  end

  always_comb begin
    pred_valid4 = lookup_valid4;
    pred4 = lookup_pred4;
    if (leave_i && leave_idx_i == pred4) begin
      pred_valid4 = pred_valid4 && leave_pred_valid_i;
      pred4 = leave_pred_i;
    end
    if ((free_i && free_idx_i == pred4) || (free_data_i && free_data_idx_i == pred4)) begin
      pred_valid4 = 1'b0;
    end
    if (park_new_i && park_line_i == st4_q.op.req.addr && !st4_q.op.wait_held) begin
      pred_valid4 = 1'b1;
      pred4 = park_idx_i;
    end else if (park_data_new_i && park_data_line_i == st4_q.op.req.addr &&
                 !st4_q.op.wait_held && (!pred_valid4 || wait_replayed_i[pred4])) begin
      pred_valid4 = 1'b1;
      pred4 = park_data_idx_i;
    end
  end

  // LINE ORDER BEHIND THE DATA STAGES
  // A read in stage 5 or the data stages can still replay, or mark its dirty line
  // poisoned, after younger operations have passed stage 5. An operation that
  // would change the line or its tag therefore replays until the read has left
  // the correct stage and its poison mark is written. Reads go on, because they
  // read the same granules and find the same error. A released operation that
  // a replaying reader was linked ahead of replays too.
  logic read5;
  logic line_busy4;
  logic order_hold4;

  assign read5 = st5_o.valid && !st5_o.replay &&
      ((st5_o.hit && (st5_o.op.kind inside {BOP_READ, BOP_WRITE, BOP_SNOOP, BOP_SELF_SNOOP})) ||
       (st5_o.op.kind == BOP_MAINT && st5_o.op.pass.maint_op == MOP_SCRUB));

  always_comb begin
    line_busy4 = read5 && st4_q.op.req.addr ==
        ((st5_o.op.kind == BOP_MAINT) ? st5_o.way_line : st5_o.op.req.addr);
    for (int stage = 0; stage < DATA_STAGES; stage++) begin
      if (data_read_i[stage] && data_line_i[stage] == st4_q.op.req.addr) begin
        line_busy4 = 1'b1;
      end
    end
    for (int entry = 0; entry < FIXUPS; entry++) begin
      if (mark_valid_i[entry] && mark_line_i[entry] == st4_q.op.req.addr) begin
        line_busy4 = 1'b1;
      end
    end
  end

  assign order_hold4 = st4_q.valid &&
      ((st4_q.op.wait_held && wait_pred_i[st4_q.op.wait_idx]) ||
       (line_busy4 && st4_q.op.kind != BOP_READ && st4_q.op.kind != BOP_FIXUP));

  // Stage 1 is left empty for the write that stage 5 may make
  assign needs_victim4 = !(st4_q.op.kind == BOP_READ && !st4_q.op.req.alloc && !devmem_q);
  always_comb begin
    tag_slot4 = 1'b0;
    if (st4_q.valid && !st4_q.replay && !kill(st4_q.valid, st4_q.set) && !order_hold4) begin
      if (row_error4) begin
        tag_slot4 = 1'b1;
      end else begin
        unique case (st4_q.op.kind)
          BOP_INSTALL, BOP_WRITE_PASS: tag_slot4 = 1'b1;
          BOP_FIXUP: tag_slot4 = hit4;
          BOP_SNOOP: tag_slot4 = snoop_write4;
          BOP_SELF_SNOOP: tag_slot4 = st4_q.op.pass.ss_write && hit4;
          BOP_MAINT: tag_slot4 = maint_write4;
          default: begin
            tag_slot4 = !hit4 && !trk_hit_q && !pred_valid4 && !vb_hit_q && needs_victim4 &&
                victim_ok4 && !(|invalid_candidates);
          end
        endcase
      end
    end
  end

  assign st4_lb_o = st4_q.op.fix_lb;

  // STAGE 5 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st5_o <= '0;
    end else begin
      st5_o.valid <= st4_q.valid;
      st5_o.replay <= st4_q.replay || kill(st4_q.valid, st4_q.set) || order_hold4;
      st5_o.op <= st4_q.op;
      st5_o.set <= st4_q.set;
      st5_o.tag_slot <= tag_slot4;
      st5_o.hit <= hit4;
      st5_o.hit_way <= hit_way4;
      st5_o.hit_word <= hit_word4;
      st5_o.row <= row4;
      st5_o.row_bad <= bad4;
      st5_o.row_fixed <= fixed4;
      st5_o.syndrome <= syndrome4;
      st5_o.victim_ok <= victim_ok4;
      st5_o.victim_way <= victim_way4;
      st5_o.data_way <= data_way4;
      st5_o.data_ce <= data_ce4;
      st5_o.data_set <= st4_q.set;
      st5_o.victim_word <= victim_word4;
      st5_o.victim_devmem <= devmem_ways_q[victim_way4[$clog2(WAYS)-1:0]];
      st5_o.trk_hit <= trk_hit_q;
      st5_o.trk_idx <= trk_idx_q;
      st5_o.set_trk_valid <= set_busy_q;
      st5_o.set_trk <= set_trk_q;
      st5_o.pred_valid <= pred_valid4;
      st5_o.pred <= pred4;
      st5_o.vb_hit <= vb_hit_q;
      st5_o.vb_idx <= vb_idx_q;
      st5_o.devmem <= devmem_q;
      st5_o.reserved <= reserved_q;
      st5_o.wait_pass <= wait_pass_q;
      st5_o.way_line <= way_line4;
      st5_o.way_devmem <= devmem_ways_q[st4_q.op.pass.way[$clog2(WAYS)-1:0]];
    end
  end

  // CHECKS
  `HDC_ASSERT_NEVER(stage1_during_write_a, st1_go && (tag_we_i || init_busy_q))
  `HDC_ASSERT_NEVER(pick_while_held_a, s1_valid_i && s1_held_o)
  `HDC_ASSERT_NEVER(ram_enable_a, (st1_go || ram_we) && !ram_ce_q)
  `HDC_ASSERT_NEVER(ram_read_set_a, st1_go && ram_set_q != st1_q.set)
  `HDC_ASSERT_NEVER(ram_write_set_a, ram_we && ram_set_q != (init_busy_q ? init_set_q : st5_o.set))
  `HDC_COVER(order_hold_new_c, order_hold4 && !st4_q.op.wait_held)
  `HDC_COVER(order_hold_released_c, order_hold4 && st4_q.op.wait_held)
  `HDC_COVER(pred_from_data_park_c, st4_q.valid && from_data4)
  `HDC_ASSERT_NEVER(lookup_copy_a, st3_q.valid && lookup_line_q != st3_q.op.req.addr)
  `HDC_ASSERT_NEVER(write_without_slot_a, tag_we_i && !(st5_o.valid && st5_o.tag_slot))
  `HDC_ASSERT_KNOWN(stage_valid_known_a, {st1_q.valid, st2_q.valid, st3_q.valid, st4_q.valid,
                                          st5_o.valid})
  `HDC_ASSERT_NEVER(row_error_a, st4_q.valid && (row_error4 != (fixed4 || (|bad4))))
  `HDC_ASSERT_INIT(word_code_a, hdc_secded_pkg::check_bits(WORD_DATA_W) == TAG_CHECK_W)
  `HDC_ASSERT_INIT(ways_a, WAYS <= MAX_WAYS && SET_BITS <= SET_W)

endmodule
