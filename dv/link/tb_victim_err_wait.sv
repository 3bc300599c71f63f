// Victim buffer testbench: a write-back line report that waits while its entry is reused.

module tb_victim_err_wait;
  import hdc_pkg::*;
  import hdc_victim_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned ROUNDS = 24;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned DIRTY = CFG.dirty_victims;
  localparam int unsigned NOTICES = CFG.clean_notices;
  localparam int unsigned ENTRIES = DIRTY + NOTICES;
  localparam int unsigned CODE_BITS = GRANULE_BITS + GRANULE_CHECK_BITS;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned HOLD_CYCLES = 40;  // far longer than an HBM write here

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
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
  d2h_req_t                  req;
  logic                      d2h_data_valid;
  d2h_data_t                 d2h_data;
  logic                      hbm_valid;
  logic                      hbm_ready = 1'b0;
  hbm_wr_req_t               hbm_req;
  logic                      hbm_rsp_valid = 1'b0;
  hbm_wr_rsp_t               hbm_rsp = '0;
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
      .contain_i          (1'b0),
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
      .d2h_req_ready_i    (1'b1),
      .d2h_req_o          (req),
      .h2d_rsp_valid_i    (1'b0),
      .h2d_rsp_i          ('0),
      .d2h_data_valid_o   (d2h_data_valid),
      .d2h_data_ready_i   (1'b0),
      .d2h_data_o         (d2h_data),
      .hbm_wr_valid_o     (hbm_valid),
      .hbm_wr_ready_i     (hbm_ready),
      .hbm_wr_o           (hbm_req),
      .hbm_wr_rsp_valid_i (hbm_rsp_valid),
      .hbm_wr_rsp_i       (hbm_rsp),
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

  // ERROR QUEUE HOLD
  // The victim buffer's error queue is the error log's input queue for this unit. Its room
  // output is forced low to stand for a queue kept full by other reports.
  task automatic hold_queue();
    force dut.err_room = 1'b0;
  endtask

  task automatic free_queue();
    release dut.err_room;
  endtask

  // MONITOR AND HBM
  typedef struct {
    int id;
    longint unsigned at;
  } answer_t;

  typedef struct {
    err_event_t event_value;
    bit entry_valid;  // the failing entry held a victim as the event was logged
    line_addr_t entry_addr;
  } logged_t;

  answer_t answers[$];
  logged_t logged[$];
  int watched_idx = -1;
  int unsigned writes_seen = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (hbm_valid && hbm_ready) begin
        answer_t item;
        writes_seen++;
        item.id = int'(hbm_req.id);
        item.at = cycle + $urandom_range(1, 6);
        answers.push_back(item);
      end
      if (hbm_rsp_valid) hbm_rsp_valid <= 1'b0;
      if (answers.size() > 0 && answers[0].at <= cycle) begin
        hbm_rsp_valid <= 1'b1;
        hbm_rsp.id <= hbm_local_id_t'(answers[0].id);
        hbm_rsp.error <= 1'b0;
        void'(answers.pop_front());
      end
      if (err.valid) begin
        logged_t item;
        item.event_value = err;
        item.entry_valid = (watched_idx >= 0) && dut.state_q[watched_idx].valid;
        item.entry_addr  = (watched_idx >= 0) ? dut.addr_q[watched_idx] : '0;
        logged.push_back(item);
      end
      check(!d2h_data_valid && !snp_rsp_valid && !snp_data_valid && !req_valid,
            "output of a host path driven");
    end
  end

  // VICTIMS
  int unsigned next_line = 1;
  int owned[int];  // victim index to its address, for the victims of a round

  // One dirty device victim through a bank's grant, with its line a cycle later
  task automatic allocate(output int idx, output line_addr_t addr);
    int bank;
    bank = -1;
    idx  = -1;
    addr = '0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && bank < 0; waited++) begin
      @(negedge clk);
      for (int candidate = 0; candidate < int'(BANKS); candidate++) begin
        if (bank < 0 && dirty_grant[candidate].valid && !owned.exists(
                int'(dirty_grant[candidate].idx)
            )) begin
          bank = candidate;
        end
      end
    end
    check(bank >= 0, "no dirty grant came");
    if (bank < 0) return;
    idx = int'(dirty_grant[bank].idx);
    addr = {2'b10, 8'(bank), 32'(next_line++)};
    owned[idx] = 1;
    alloc_valid[bank] = 1'b1;
    alloc[bank].idx = vb_idx_t'(idx);
    alloc[bank].kind = VB_DIRTY_DEVICE;
    alloc[bank].addr = addr;
    @(negedge clk);
    alloc_valid[bank] = 1'b0;
    data_valid[bank] = 1'b1;
    data[bank].idx = vb_idx_t'(idx);
    data[bank].poison = 1'b0;
    data[bank].data = random_line();
    @(negedge clk);
    data_valid[bank] = 1'b0;
  endtask

  task automatic wait_until_empty();
    bit empty;
    empty = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !empty; waited++) begin
      @(negedge clk);
      empty = 1;
      for (int entry = 0; entry < int'(ENTRIES); entry++) if (dut.state_q[entry].valid) empty = 0;
    end
    check(empty, "entries not retired after their writes");
  endtask

  // ROUNDS
  // The failing line is flipped in the RAM while reads are held, waits at the HBM port, and
  // leaves while the error queue has no room, so its report waits. Its write is answered and
  // the entry retires. In a reuse round new victims then fill entries until one takes the
  // failing entry, before the queue frees.
  int unsigned reuse_rounds = 0;
  int unsigned idle_rounds = 0;

  task automatic run_round(int round);
    int failing_idx;
    line_addr_t failing_addr;
    bit uncorrectable;
    bit reuse;
    int granule;
    int first_bit;
    int second_bit;
    logic [GRANULE_CHECK_BITS-1:0] syndrome;
    bit reached;

    reuse = (round % 3 != 2);
    uncorrectable = (round % 2 == 1);
    owned.delete();
    logged.delete();
    watched_idx = -1;

    hold_queue();
    allocate(failing_idx, failing_addr);
    if (failing_idx < 0) return;
    watched_idx = failing_idx;
    repeat (2) @(negedge clk);
    check(dut.state_q[failing_idx].data_here && dut.state_q[failing_idx].write_back,
          "the failing line is not waiting in the RAM");

    granule   = $urandom_range(GRANULES - 1);
    first_bit = $urandom_range(CODE_BITS - 1);
    do second_bit = $urandom_range(CODE_BITS - 1); while (second_bit == first_bit);
    syndrome = flip_syndrome(first_bit);
    check(hdc_ram_flip_request(
          "u_data_ram",
          failing_idx,
          (first_bit < int'(GRANULE_BITS)) ?
          granule * GRANULE_BITS + first_bit :
          LINE_BITS + granule * GRANULE_CHECK_BITS + first_bit - GRANULE_BITS
          ) == 0, "RAM flip refused");
    if (uncorrectable) begin
      syndrome ^= flip_syndrome(second_bit);
      check(hdc_ram_flip_request(
            "u_data_ram",
            failing_idx,
            (second_bit < int'(GRANULE_BITS)) ?
            granule * GRANULE_BITS + second_bit :
            LINE_BITS + granule * GRANULE_CHECK_BITS + second_bit - GRANULE_BITS
            ) == 0, "RAM flip refused");
    end
    @(negedge clk);

    // The line goes to the HBM port, then the queue is held before HBM takes it
    free_queue();
    reached = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !reached; waited++) begin
      @(negedge clk);
      reached = hbm_valid;
    end
    check(reached, "the failing line never reached the HBM port");
    hold_queue();
    @(negedge clk);
    check(int'(hbm_req.id) == failing_idx, "another line at the HBM port");
    hbm_ready = 1'b1;
    @(negedge clk);
    hbm_ready = 1'b0;

    reached   = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !reached; waited++) begin
      @(negedge clk);
      reached = !dut.state_q[failing_idx].valid;
    end
    check(reached, "the failing entry did not retire while its report waited");
    check(logged.size() == 0, "a report was logged while the queue had no room");
    owned.delete(failing_idx);

    if (reuse) begin
      int idx;
      line_addr_t addr;
      idx = -1;
      for (int count = 0; count < int'(DIRTY) && idx != failing_idx; count++) begin
        allocate(idx, addr);
        if (idx < 0) break;
      end
      check(idx == failing_idx, "no new victim took the failing entry");
      check(dut.state_q[failing_idx].valid && dut.addr_q[failing_idx] != failing_addr,
            "the failing entry does not hold a new line");
      reuse_rounds++;
    end else begin
      idle_rounds++;
    end
    repeat (HOLD_CYCLES) @(negedge clk);
    check(logged.size() == 0, "a report was logged while the queue had no room");

    // The queue frees, the report is posted and the other lines are written clean
    free_queue();
    hbm_ready = 1'b1;
    wait_until_empty();
    hbm_ready = 1'b0;
    repeat (4) @(negedge clk);

    check(logged.size() == 1, $sformatf("%0d events logged, expected 1", logged.size()));
    if (logged.size() > 0) begin
      err_event_t event_value;
      event_value = logged[0].event_value;
      check(event_value.addr == failing_addr, $sformatf(
            "round %0d: logged address %h, failing line %h", round, event_value.addr, failing_addr
            ));
      check(
          event_value.src == ESRC_VICTIM && event_value.cls ==
            (uncorrectable ? ERR_UNCORRECTABLE : ERR_CORRECTABLE),
          $sformatf("round %0d: event class %0d source %0d", round, event_value.cls, event_value.src
          ));
      check(event_value.syndrome == syndrome, $sformatf(
            "round %0d: syndrome %h, expected %h", round, event_value.syndrome, syndrome));
      check(logged[0].entry_valid == reuse, $sformatf(
            "round %0d: failing entry %s when the event was logged",
            round,
            logged[0].entry_valid ? "held a victim" : "was empty"
            ));
      if (reuse) begin
        check(logged[0].entry_addr != failing_addr,
              "the reused entry held the failing address when the event was logged");
      end
    end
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

    check(reuse_rounds > 0 && idle_rounds > 0, "a kind of round did not run");
    $display(
        "tb_victim_err_wait %s: %0d rounds with the entry reused, %0d with it empty, %0d writes",
        (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", reuse_rounds, idle_rounds,
        writes_seen);
    $display("tb_victim_err_wait: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_victim_err_wait: FAIL");
    else $display("tb_victim_err_wait: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (ROUNDS * 8 * WAIT_LIMIT) @(posedge clk);
    $error("tb_victim_err_wait: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
