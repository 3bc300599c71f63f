// EVICT queue testbench: bit flips in lines that wait there for a D2H credit.

module tb_victim_queue;
  import hdc_pkg::*;
  import hdc_victim_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned ROUNDS = 240;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned DIRTY = CFG.dirty_victims;
  localparam int unsigned NOTICES = CFG.clean_notices;
  localparam int unsigned ENTRIES = DIRTY + NOTICES;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned CODE_BITS = GRANULE_BITS + GRANULE_CHECK_BITS;  // one granule's word
  localparam int unsigned POISON_POSITION = CODE_BITS;  // poison, in granule 0's word only
  localparam int unsigned RAM_POISON_BIT = LINE_BITS + LINE_CHECK_BITS;
  localparam int unsigned WAIT_LIMIT = 2000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      contain = 1'b0;
  csr_cfg_t                  csr = '0;

  vb_grant_t   [  BANKS-1:0] dirty_grant;
  vb_grant_t   [  BANKS-1:0] notice_grant;
  logic        [  BANKS-1:0] alloc_valid = '0;
  vb_alloc_t   [  BANKS-1:0] alloc = '0;
  logic        [  BANKS-1:0] data_valid = '0;
  vb_data_t    [  BANKS-1:0] data = '0;
  vb_view_t    [ENTRIES-1:0] view;
  logic                      retire_valid;
  line_addr_t                retire_addr;
  logic                      req_valid;
  logic                      req_ready = 1'b1;
  d2h_req_t                  req;
  logic                      rsp_valid = 1'b0;
  h2d_rsp_t                  rsp = '0;
  logic                      d2h_data_valid;
  logic                      d2h_data_ready = 1'b0;
  d2h_data_t                 d2h_data;
  logic                      hbm_valid;
  hbm_wr_req_t               hbm_req;
  logic                      snp_ready;
  logic                      snp_rsp_valid;
  vb_snp_rsp_t               snp_rsp;
  logic                      snp_data_valid;
  snp_data_t                 snp_data;
  err_event_t                err;

  hdc_victim_buf #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .csr_i              (csr),
      .contain_i          (contain),
      .bank_dirty_grant_o (dirty_grant),
      .bank_notice_grant_o(notice_grant),
      .bank_alloc_valid_i (alloc_valid),
      .bank_alloc_i       (alloc),
      .bank_data_valid_i  (data_valid),
      .bank_data_i        (data),
      .view_o             (view),
      .retire_valid_o     (retire_valid),
      .retire_addr_o      (retire_addr),
      .d2h_req_valid_o    (req_valid),
      .d2h_req_ready_i    (req_ready),
      .d2h_req_o          (req),
      .h2d_rsp_valid_i    (rsp_valid),
      .h2d_rsp_i          (rsp),
      .d2h_data_valid_o   (d2h_data_valid),
      .d2h_data_ready_i   (d2h_data_ready),
      .d2h_data_o         (d2h_data),
      .hbm_wr_valid_o     (hbm_valid),
      .hbm_wr_ready_i     (1'b1),
      .hbm_wr_o           (hbm_req),
      .hbm_wr_rsp_valid_i (1'b0),
      .hbm_wr_rsp_i       ('0),
      .snp_valid_i        (1'b0),
      .snp_ready_o        (snp_ready),
      .snp_i              ('0),
      .snp_rsp_valid_o    (snp_rsp_valid),
      .snp_rsp_o          (snp_rsp),
      .snp_data_valid_o   (snp_data_valid),
      .snp_data_o         (snp_data),
      .err_o              (err)
  );

  always #1 clk = !clk;

  int unsigned failures = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LINE_BITS / 32; word++) line[word*32+:32] = $urandom;
    return line;
  endfunction

  // REFERENCE CODE
  `include "hdc_tb_hsiao.svh"

  function automatic victim_word_t encode(line_data_t line, logic poison);
    victim_word_t word;
    word.data   = line;
    word.poison = poison;
    word.check  = '0;
    for (int granule = 0; granule < int'(GRANULES); granule++) begin
      for (int index = 0; index < int'(GRANULE_BITS); index++) begin
        if (line[granule*GRANULE_BITS+index]) begin
          word.check[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] ^= columns[index];
        end
      end
    end
    if (poison) word.check[GRANULE_CHECK_BITS-1:0] ^= columns[GRANULE_BITS];
    return word;
  endfunction

  function automatic victim_word_t flip_word(victim_word_t word, int granule, int position);
    victim_word_t result;
    result = word;
    if (position < int'(GRANULE_BITS)) begin
      result.data[granule*GRANULE_BITS+position] = !word.data[granule*GRANULE_BITS+position];
    end else if (position < int'(CODE_BITS)) begin
      result.check[granule*GRANULE_CHECK_BITS+position-GRANULE_BITS] =
          !word.check[granule*GRANULE_CHECK_BITS+position-GRANULE_BITS];
    end else begin
      result.poison = !word.poison;
    end
    return result;
  endfunction

  function automatic int ram_bit(int granule, int position);
    int check_bit;
    check_bit = granule * GRANULE_CHECK_BITS + position - GRANULE_BITS;
    if (position < int'(GRANULE_BITS)) return granule * GRANULE_BITS + position;
    if (position < int'(CODE_BITS)) return LINE_BITS + check_bit;
    return RAM_POISON_BIT;
  endfunction

  function automatic int random_position(int granule);
    return $urandom_range((granule == 0) ? CODE_BITS : CODE_BITS - 1);
  endfunction

  // FLIP KINDS
  typedef enum int {
    FLIP_NONE,
    FLIP_DATA,  // one data bit
    FLIP_CHECK,  // one check bit
    FLIP_POISON,  // the poison bit
    FLIP_TWO_BITS,  // two bits of one granule
    FLIP_TWO_GRANULES,  // one bit in each of two granules
    FLIP_POISON_FIRST,  // the poison bit and another bit of granule 0
    FLIP_RAM_SAME,  // a bit in the RAM and another of the same granule in the queue
    FLIP_RAM_OTHER  // a bit in the RAM and one of another granule in the queue
  } flip_e;
  localparam int unsigned FLIP_KINDS = 9;

  typedef struct {
    int granule;
    int position;
    bit in_ram;
  } flip_t;

  typedef struct {
    int idx;
    line_addr_t addr;
    line_data_t line;
    logic poison;
    flip_e kind;
    flip_t flips[$];
    bit contained;
    // expected at the exit
    logic [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome;
    bit seen;
  } victim_t;

  victim_t victims[int];  // by victim index
  int unsigned next_line = 1;
  int unsigned kind_runs[FLIP_KINDS][2];  // by kind and stored poison
  int unsigned events_expected = 0;
  int unsigned events_matched = 0;
  int unsigned lines_seen = 0;
  int unsigned retired = 0;

  function automatic flip_t make_flip(int granule, int position, bit in_ram);
    flip_t flip;
    flip.granule  = granule;
    flip.position = position;
    flip.in_ram   = in_ram;
    return flip;
  endfunction

  // The flips of a kind, RAM flips first
  function automatic void choose_flips(int idx);
    int granule;
    int other;
    int first;
    int second;
    flip_e kind;
    kind = victims[idx].kind;
    granule = $urandom_range(GRANULES - 1);
    do other = $urandom_range(GRANULES - 1); while (other == granule);
    first = random_position(granule);
    do second = random_position(granule); while (second == first);
    case (kind)
      FLIP_DATA: begin
        victims[idx].flips.push_back(make_flip(granule, $urandom_range(GRANULE_BITS - 1), 0));
      end
      FLIP_CHECK: begin
        first = $urandom_range(GRANULE_BITS, CODE_BITS - 1);
        victims[idx].flips.push_back(make_flip(granule, first, 0));
      end
      FLIP_POISON: victims[idx].flips.push_back(make_flip(0, POISON_POSITION, 0));
      FLIP_TWO_BITS: begin
        victims[idx].flips.push_back(make_flip(granule, first, 0));
        victims[idx].flips.push_back(make_flip(granule, second, 0));
      end
      FLIP_TWO_GRANULES: begin
        victims[idx].flips.push_back(make_flip(granule, first, 0));
        victims[idx].flips.push_back(make_flip(other, random_position(other), 0));
      end
      FLIP_POISON_FIRST: begin
        victims[idx].flips.push_back(make_flip(0, POISON_POSITION, 0));
        victims[idx].flips.push_back(make_flip(0, $urandom_range(CODE_BITS - 1), 0));
      end
      FLIP_RAM_SAME: begin
        victims[idx].flips.push_back(make_flip(granule, first, 1));
        victims[idx].flips.push_back(make_flip(granule, second, 0));
      end
      FLIP_RAM_OTHER: begin
        victims[idx].flips.push_back(make_flip(granule, first, 1));
        victims[idx].flips.push_back(make_flip(other, random_position(other), 0));
      end
      default: ;
    endcase
    victims[idx].syndrome = '0;
    foreach (victims[idx].flips[index]) begin
      flip_t flip;
      flip = victims[idx].flips[index];
      victims[idx].syndrome[flip.granule] ^= flip_syndrome(flip.position);
    end
  endfunction

  function automatic bit granule_uncorrectable(int idx, int granule);
    logic [GRANULE_CHECK_BITS-1:0] syndrome;
    syndrome = victims[idx].syndrome[granule];
    return syndrome != '0 && ($countones(syndrome) % 2 == 0);
  endfunction

  function automatic bit any_uncorrectable(int idx);
    for (int granule = 0; granule < int'(GRANULES); granule++) begin
      if (granule_uncorrectable(idx, granule)) return 1;
    end
    return 0;
  endfunction

  // MONITOR
  bit data_due = 0;
  err_event_t events[$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (data_due) begin
        int idx;
        idx = int'(d2h_data.tag[VB_IDX_W-1:0]);
        lines_seen++;
        check(d2h_data.kind == D2H_DATA_EVICT && d2h_data.tag[REQ_TAG_W-1-:4] == 4'b1000,
              "EVICT data tag form");
        check(victims.exists(idx) && !victims[idx].seen, $sformatf(
              "EVICT data of entry %0d that owes none", idx));
        if (victims.exists(idx) && !victims[idx].seen) begin
          logic expected_poison;
          victims[idx].seen = 1;
          expected_poison = victims[idx].poison || any_uncorrectable(idx) || victims[idx].contained;
          check(d2h_data.poison == expected_poison, $sformatf(
                "entry %0d after %s: poison %0b, expected %0b",
                idx,
                victims[idx].kind.name(),
                d2h_data.poison,
                expected_poison
                ));
          if (!victims[idx].contained) begin
            for (int granule = 0; granule < int'(GRANULES); granule++) begin
              if (granule_uncorrectable(idx, granule)) continue;
              check(
                  d2h_data.data[granule*GRANULE_BITS+:GRANULE_BITS] ==
                        victims[idx].line[granule*GRANULE_BITS+:GRANULE_BITS],
                  $sformatf(
                  "entry %0d after %s: granule %0d differs", idx, victims[idx].kind.name(), granule
                  ));
            end
          end
        end
      end
      data_due = d2h_data_valid && d2h_data_ready;
      if (err.valid) events.push_back(err);
      if (retire_valid) retired++;
      check(!hbm_valid && !snp_rsp_valid && !snp_data_valid, "output of a path not driven");
    end
  end

  // The event a line should log: the first granule in error names the syndrome
  task automatic match_event(int idx);
    int first;
    bit uncorrectable;
    first = -1;
    for (int granule = int'(GRANULES) - 1; granule >= 0; granule--) begin
      if (victims[idx].syndrome[granule] != '0) first = granule;
    end
    if (first < 0) return;
    uncorrectable = any_uncorrectable(idx);
    events_expected++;
    for (int index = 0; index < events.size(); index++) begin
      if (events[index].addr == victims[idx].addr) begin
        check(
            events[index].src == ESRC_VICTIM && events[index].cls ==
                  (uncorrectable ? ERR_UNCORRECTABLE : ERR_CORRECTABLE),
            $sformatf(
            "entry %0d after %s: event class %0d source %0d",
            idx,
            victims[idx].kind.name(),
            events[index].cls,
            events[index].src
            ));
        check(events[index].syndrome == victims[idx].syndrome[first], $sformatf(
              "entry %0d after %s: syndrome %h, expected %h of granule %0d",
              idx,
              victims[idx].kind.name(),
              events[index].syndrome,
              victims[idx].syndrome[first],
              first
              ));
        events_matched++;
        events.delete(index);
        return;
      end
    end
    check(0, $sformatf("entry %0d after %s logged no event", idx, victims[idx].kind.name()));
  endtask

  // SEQUENCE STEPS
  task automatic wait_for(input string what, ref bit done);
    int waited;
    waited = 0;
    while (!done && waited < int'(WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    check(done, {"timed out waiting for ", what});
  endtask

  // One dirty host victim through a bank's grant, with its line a cycle later
  task automatic allocate(output int idx);
    int bank;
    bank = -1;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && bank < 0; waited++) begin
      @(negedge clk);
      for (int candidate = 0; candidate < int'(BANKS); candidate++) begin
        if (bank < 0 && dirty_grant[candidate].valid && !victims.exists(
                int'(dirty_grant[candidate].idx)
            )) begin
          bank = candidate;
        end
      end
    end
    check(bank >= 0, "no dirty grant came");
    idx = -1;
    if (bank < 0) return;
    idx = int'(dirty_grant[bank].idx);
    begin
      victim_t victim;
      victim.idx = idx;
      victim.addr = {2'b10, 8'(bank), 32'(next_line++)};
      victim.line = random_line();
      victim.poison = ($urandom_range(3) == 0);
      victim.kind = FLIP_NONE;
      victim.contained = 0;
      victim.syndrome = '0;
      victim.seen = 0;
      victims[idx] = victim;
    end
    alloc_valid[bank] = 1'b1;
    alloc[bank].idx   = vb_idx_t'(idx);
    alloc[bank].kind  = VB_DIRTY_HOST;
    alloc[bank].addr  = victims[idx].addr;
    @(negedge clk);
    alloc_valid[bank] = 1'b0;
    data_valid[bank] = 1'b1;
    data[bank].idx = vb_idx_t'(idx);
    data[bank].poison = victims[idx].poison;
    data[bank].data = victims[idx].line;
    @(negedge clk);
    data_valid[bank] = 1'b0;
  endtask

  task automatic answer(int idx, h2d_rsp_op_e op);
    rsp_valid = 1'b1;
    rsp.op = op;
    rsp.tag = {TAG_SRC_VICTIM, 3'b000, vb_idx_t'(idx)};
    @(negedge clk);
    rsp_valid = 1'b0;
  endtask

  // The flip lands on the entry as it stands, and the queue keeps the new value. The queue's
  // own check that a waiting entry holds still is off for the edge that sees the flip.
  victim_evict_t flip_value;

  task automatic flip_entry(int slot, victim_evict_t entry);
    $assertkill(0, dut.u_read.u_host_queue.out_stable_a);
    flip_value = entry;
    case (slot)
      0: begin
        force dut.u_read.u_host_queue.storage_q[0] = flip_value;
        release dut.u_read.u_host_queue.storage_q[0];
      end
      default: begin
        force dut.u_read.u_host_queue.storage_q[1] = flip_value;
        release dut.u_read.u_host_queue.storage_q[1];
      end
    endcase
  endtask

  task automatic run_round(int round);
    int line_idx[QUEUE_DEPTH];
    bit requests_seen;
    bit queue_full;
    bit lines_out;
    bit all_retired;
    int retired_before;

    contain = (round % 8 == 7);

    // Lines, their requests and their flips in the RAM
    for (int line = 0; line < int'(QUEUE_DEPTH); line++) begin
      allocate(line_idx[line]);
      if (line_idx[line] < 0) return;
      victims[line_idx[line]].kind = flip_e'((round * QUEUE_DEPTH + line) % FLIP_KINDS);
      victims[line_idx[line]].contained = contain;
      choose_flips(line_idx[line]);
    end
    requests_seen = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !requests_seen; waited++) begin
      @(negedge clk);
      requests_seen = 1;
      for (int line = 0; line < int'(QUEUE_DEPTH); line++) begin
        if (!dut.state_q[line_idx[line]].req_sent) requests_seen = 0;
      end
    end
    check(requests_seen, "DirtyEvict requests not sent");
    foreach (line_idx[line]) begin
      int idx;
      idx = line_idx[line];
      foreach (victims[idx].flips[index]) begin
        if (victims[idx].flips[index].in_ram) begin
          check(hdc_ram_flip_request(
                "u_data_ram",
                idx,
                ram_bit(
                    victims[idx].flips[index].granule, victims[idx].flips[index].position)
                ) == 0, "RAM flip refused");
        end
      end
    end
    repeat (2) @(negedge clk);

    // Write-pulls fill the queue while the credits are held back
    foreach (line_idx[line]) answer(line_idx[line], H2D_WRITE_PULL);
    queue_full = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !queue_full; waited++) begin
      @(negedge clk);
      queue_full = (dut.u_read.host_count == QUEUE_DEPTH);
    end
    check(queue_full, "EVICT queue never filled");
    repeat ($urandom_range(1, 6)) @(negedge clk);
    check(lines_seen == 2 * round, "a line left without a credit");
    check(d2h_data_valid, "EVICT data not offered while waiting");

    // Queue flips, after a check of each entry against the reference encoding
    for (int slot = 0; slot < int'(QUEUE_DEPTH); slot++) begin
      victim_evict_t entry;
      victim_word_t expected;
      int idx;
      entry = dut.u_read.u_host_queue.storage_q[slot];
      idx   = int'(entry.idx);
      check(victims.exists(idx) && (idx == line_idx[0] || idx == line_idx[1]), $sformatf(
            "queue slot %0d holds entry %0d", slot, idx));
      if (!victims.exists(idx)) continue;
      expected = encode(victims[idx].line, victims[idx].poison);
      foreach (victims[idx].flips[index]) begin
        if (victims[idx].flips[index].in_ram) begin
          expected = flip_word(expected, victims[idx].flips[index].granule,
                               victims[idx].flips[index].position);
        end
      end
      check(entry.word == expected, $sformatf(
            "queue slot %0d: entry %0d does not hold the line as the RAM gave it", slot, idx));
      foreach (victims[idx].flips[index]) begin
        if (!victims[idx].flips[index].in_ram) begin
          entry.word = flip_word(entry.word, victims[idx].flips[index].granule,
                                 victims[idx].flips[index].position);
        end
      end
      flip_entry(slot, entry);
      kind_runs[victims[idx].kind][victims[idx].poison]++;
    end
    @(negedge clk);
    $asserton(0, dut.u_read.u_host_queue.out_stable_a);

    // Credits come back, with gaps
    lines_out = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !lines_out; waited++) begin
      d2h_data_ready = ($urandom_range(99) < 60);
      @(negedge clk);
      lines_out = victims[line_idx[0]].seen && victims[line_idx[1]].seen;
    end
    d2h_data_ready = 1'b0;
    check(lines_out, "EVICT data not sent once credits returned");
    repeat (4) @(negedge clk);
    foreach (line_idx[line]) match_event(line_idx[line]);
    check(events.size() == 0, $sformatf("%0d events nobody expected", events.size()));
    events.delete();

    // Retirement frees the entries for the next round
    retired_before = retired;
    all_retired = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !all_retired; waited++) begin
      @(negedge clk);
      all_retired = (retired >= retired_before + QUEUE_DEPTH) ||
          (!dut.state_q[line_idx[0]].valid && !dut.state_q[line_idx[1]].valid);
    end
    check(all_retired, "entries not retired after their data");
    foreach (line_idx[line]) victims.delete(line_idx[line]);
  endtask

  initial begin : sequence_main
    build_columns();
    csr.devmem_base = 36'h8_0000_0000;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    for (int round = 0; round < int'(ROUNDS); round++) begin
      run_round(round);
      if (failures > 20) break;
    end

    for (int kind = 0; kind < int'(FLIP_KINDS); kind++) begin
      flip_e value;
      value = flip_e'(kind);
      $display("tb_victim_queue: %s on %0d clean and %0d poisoned lines", value.name(),
               kind_runs[kind][0], kind_runs[kind][1]);
      check(kind_runs[kind][0] > 0 && kind_runs[kind][1] > 0, {
            value.name(), " not run on both clean and poisoned lines"});
    end
    check(lines_seen == 2 * ROUNDS, $sformatf("%0d lines seen of %0d", lines_seen, 2 * ROUNDS));
    check(events_matched == events_expected && events_expected > ROUNDS, $sformatf(
          "%0d events matched of %0d expected", events_matched, events_expected));
    $display("tb_victim_queue %s: %0d lines, %0d events, %0d retired",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", lines_seen, events_matched,
             retired);
    $display("tb_victim_queue: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_victim_queue: FAIL");
    else $display("tb_victim_queue: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (ROUNDS * 4 * WAIT_LIMIT) @(posedge clk);
    $error("tb_victim_queue: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
