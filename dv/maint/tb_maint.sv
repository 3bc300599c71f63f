// Maintenance engine testbench: commands, flips and scrub passes against a model of the banks.

module tb_maint;
  import hdc_pkg::*;

  parameter int unsigned BUILD = 0;
  parameter int unsigned COMMANDS = 60;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD));
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SETS = 128;
  localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices;
  localparam int unsigned PAGE_LINES = 64;
  localparam int unsigned DONE_BOUND = 16;  // conditions met to done_o
  // First line whose row has an all-zero low half, where the cursor's registered carry is used
  localparam line_addr_t ROW_WRAP_LINE =
      line_addr_t'(1) << ((LINE_ADDR_W - CFG.bank_bits + 1) / 2 + CFG.bank_bits);
  typedef logic [LINE_ADDR_W:0] line_end_t;  // a line number up to the top, inclusive
  localparam line_end_t LINE_TOP = {1'b1, LINE_ADDR_W'(0)};  // top of the 48-bit address space
  localparam line_addr_t LAST_BANK_BASE = line_addr_t'(42'h5000 + BANKS - 1);  // last bank's line

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  csr_cfg_t csr = '0;
  logic enable = 1'b0;

  logic start = 1'b0;
  maint_cmd_t cmd = '0;
  logic busy;
  logic done;

  logic flip_valid = 1'b0;
  logic flip_ready;
  flip_pass_t flip_pass = '0;
  logic flip_done;

  logic [BANKS-1:0] bank_valid;
  logic [BANKS-1:0] bank_ready = '0;
  bank_maint_req_t [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_done = '0;
  vb_view_t [VB_ENTRIES-1:0] vb_view = '0;

  hdc_maint #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .csr_i            (csr),
      .enable_i         (enable),
      .start_i          (start),
      .cmd_i            (cmd),
      .busy_o           (busy),
      .done_o           (done),
      .flip_pass_valid_i(flip_valid),
      .flip_pass_ready_o(flip_ready),
      .flip_pass_i      (flip_pass),
      .flip_pass_done_o (flip_done),
      .bank_valid_o     (bank_valid),
      .bank_ready_i     (bank_ready),
      .bank_o           (bank_req),
      .bank_done_i      (bank_done),
      .vb_view_i        (vb_view)
  );

  always #5 clk = !clk;

  int unsigned checks = 0;
  int unsigned failures = 0;
  int unsigned cycle = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $error("tb_maint: FAIL at cycle %0d: %s", cycle, message);
    end
  endfunction

  // BANK MODEL SETTINGS
  int unsigned ready_rate = 100;  // percent of cycles a free bank shows ready
  int unsigned min_latency = 1;  // accept to done
  int unsigned max_latency = 6;
  int unsigned victim_rate = 0;  // percent of flush passes that leave a victim entry
  int unsigned victim_life = 40;
  int unsigned ready_from = 0;  // no ready before this cycle

  // BANK MODEL STATE
  bit inflight[BANKS];
  int unsigned done_at[BANKS];
  bit presented[BANKS];  // a pass was shown and not yet taken
  bank_maint_req_t shown[BANKS];
  int unsigned shown_since[BANKS];
  int unsigned retire_at[VB_ENTRIES];
  bit reserved[VB_ENTRIES];  // shows on the view at appear_at
  int unsigned appear_at[VB_ENTRIES];
  line_addr_t appear_addr[VB_ENTRIES];

  // What the banks took, per kind of pass
  int unsigned range_seen[line_addr_t];
  int unsigned whole_seen[int unsigned];
  int unsigned flip_seen[line_addr_t];
  int unsigned command_passes = 0;
  int unsigned command_finished = 0;
  int unsigned flip_passes = 0;
  int unsigned flip_finished = 0;
  bit finished_is_command[BANKS];
  bit finished_is_flip[BANKS];
  maint_op_e command_op;
  maint_op_e flip_op;
  line_addr_t range_base;
  line_end_t range_end;  // base plus size, not wrapped
  bit range_whole;

  // Flip precedence
  bit flip_open = 0;
  int unsigned flip_accept_cycle;
  int unsigned flip_left[BANKS];
  int unsigned late_commands = 0;
  int unsigned commands_in_flip[BANKS];  // command passes taken while the bank owes flip passes

  // Scrub order and interval
  int unsigned scrub_set[BANKS];
  int unsigned scrub_way[BANKS];
  int unsigned scrub_count[BANKS];
  int unsigned scrub_last[BANKS];
  int unsigned scrub_gap_min[BANKS];
  int unsigned scrub_gap_max[BANKS];
  int unsigned scrub_total = 0;
  int unsigned scrub_wraps = 0;

  // Commands
  int unsigned done_count = 0;
  int unsigned flip_done_count = 0;

  function automatic bit in_range(line_addr_t addr);
    // A range that runs past the top of the address space covers no line
    return range_whole ||
        (range_end <= LINE_TOP && addr >= range_base && {1'b0, addr} < range_end);
  endfunction

  function automatic int unsigned free_entry();
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (!vb_view[entry].valid && !reserved[entry]) return entry;
    end
    return VB_ENTRIES;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      bank_ready <= '0;
      bank_done  <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        inflight[bank]  = 0;
        presented[bank] = 0;
      end
    end else begin
      monitor();
      if (flip_valid && flip_ready) flip_accept_cycle = cycle;
      for (int bank = 0; bank < BANKS; bank++) begin
        // A done pulse ends the pass in the cycle the engine takes it
        if (bank_done[bank]) begin
          inflight[bank] = 0;
          if (finished_is_command[bank]) command_finished++;
          if (finished_is_flip[bank]) flip_finished++;
        end

        // Handshake
        if (bank_valid[bank]) begin
          check(!inflight[bank], $sformatf("bank %0d shown a pass with one in flight", bank));
          if (presented[bank]) begin
            check(bank_req[bank] == shown[bank], $sformatf(
                  "bank %0d pass changed while waiting", bank));
          end else begin
            presented[bank] = 1;
            shown[bank] = bank_req[bank];
            shown_since[bank] = cycle;
          end
          if (bank_ready[bank]) begin
            presented[bank] = 0;
            inflight[bank]  = 1;
            done_at[bank]   = cycle + $urandom_range(min_latency, max_latency);
            take_pass(bank, bank_req[bank], shown_since[bank]);
          end
        end else begin
          check(!presented[bank], $sformatf("bank %0d valid dropped before ready", bank));
        end

        // Done pulse, one per taken pass
        // Ready may rise in the cycle of the done pulse, as the bank's does
        begin
          automatic bit finishing = inflight[bank] && !bank_done[bank] && cycle >= done_at[bank];
          bank_done[bank]  <= finishing;
          bank_ready[bank] <= (!inflight[bank] || finishing) && ($urandom_range(99) < ready_rate) &&
              cycle >= ready_from;
        end
      end

      // Victim entries show and retire
      for (int entry = 0; entry < VB_ENTRIES; entry++) begin
        if (reserved[entry] && cycle >= appear_at[entry]) begin
          vb_view[entry] <= '{valid: 1'b1, addr: appear_addr[entry]};
          reserved[entry] = 0;
        end else if (vb_view[entry].valid && cycle >= retire_at[entry]) begin
          vb_view[entry].valid <= 1'b0;
        end
      end
    end
  end

  task automatic take_pass(int bank, bank_maint_req_t pass, int unsigned since);
    finished_is_command[bank] = 0;
    finished_is_flip[bank] = 0;
    if (pass.op == MOP_SCRUB) begin
      check(pass.by_way && !pass.flip, "scrub pass not by set and way");
      check(int'(pass.set) == scrub_set[bank] && int'(pass.way) == scrub_way[bank], $sformatf(
            "bank %0d scrubs set %0d way %0d, expected set %0d way %0d",
            bank,
            pass.set,
            pass.way,
            scrub_set[bank],
            scrub_way[bank]
            ));
      if (scrub_count[bank] > 0) begin
        int unsigned gap = cycle - scrub_last[bank];
        if (gap < scrub_gap_min[bank]) scrub_gap_min[bank] = gap;
        if (gap > scrub_gap_max[bank]) scrub_gap_max[bank] = gap;
      end
      scrub_last[bank] = cycle;
      scrub_count[bank]++;
      scrub_total++;
      scrub_way[bank]++;
      if (scrub_way[bank] == WAYS) begin
        scrub_way[bank] = 0;
        scrub_set[bank]++;
        if (scrub_set[bank] == SETS) begin
          scrub_set[bank] = 0;
          scrub_wraps++;
        end
      end
    end else if (pass.flip) begin
      check(flip_open, "flip pass with no flip open");
      check(pass.op == flip_op && !pass.by_way, $sformatf(
            "flip pass op %0d by_way %0d", pass.op, pass.by_way));
      check(int'(pass.addr % BANKS) == bank, $sformatf(
            "flip line %h sent to bank %0d", pass.addr, bank));
      flip_seen[pass.addr]++;
      flip_passes++;
      finished_is_flip[bank] = 1;
      if (flip_left[bank] > 0) flip_left[bank]--;
    end else begin
      check(busy, "command pass while not busy");
      check(pass.op == command_op, $sformatf(
            "command pass op %0d, expected %0d", pass.op, command_op));
      command_passes++;
      finished_is_command[bank] = 1;
      // One command pass chosen before the flip arrived may still go first
      if (flip_open && flip_left[bank] > 0) begin
        commands_in_flip[bank]++;
        if (commands_in_flip[bank] > 1) late_commands++;
      end
      if (range_whole) begin
        check(pass.by_way && int'(pass.way) < WAYS, $sformatf("whole-cache pass way %0d", pass.way
              ));
        whole_seen[bank*SETS*WAYS+int'(pass.set)*WAYS+int'(pass.way)]++;
      end else begin
        check(!pass.by_way, "range pass by set and way");
        check(int'(pass.addr % BANKS) == bank, $sformatf(
              "range line %h sent to bank %0d", pass.addr, bank));
        check(in_range(pass.addr), $sformatf(
              "line %h outside [%h, %h)", pass.addr, range_base, range_end));
        range_seen[pass.addr]++;
        if (pass.op == MOP_FLUSH && $urandom_range(99) < victim_rate) begin
          int unsigned entry = free_entry();
          if (entry < VB_ENTRIES) begin
            // The entry shows on the view at the latest in the cycle after the done pulse
            reserved[entry] = 1;
            appear_at[entry] = $urandom_range(0, 1) ? cycle : done_at[bank] + 1;
            appear_addr[entry] = pass.addr;
            retire_at[entry] = done_at[bank] + $urandom_range(2, victim_life);
          end
        end
      end
    end
  endtask

  // DONE MONITOR
  // Runs at each rising edge before the bank model, so the counts hold the
  // done pulses the engine had taken before the cycle it shows done_o in.
  bit busy_before = 0;
  bit victims_before = 0;
  bit done_before = 0;

  function automatic bit victims_of_range();
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_view[entry].valid && in_range(vb_view[entry].addr)) return 1;
    end
    return 0;
  endfunction

  function automatic void monitor();
    check(!done || busy, "done_o while not busy");
    check(!(busy_before && !busy) || done_before, "busy_o fell without done_o");
    if (done) begin
      done_count++;
      check(command_finished == command_passes, $sformatf(
            "done_o with %0d of %0d passes finished", command_finished, command_passes));
      check(!victims_of_range() && !victims_before,
            "done_o while a victim entry of the range remains");
    end
    busy_before = busy;
    victims_before = victims_of_range();
    done_before = done;
    if (flip_done) begin
      flip_done_count++;
      check(flip_open, "flip_pass_done_o with no flip open");
      check(flip_finished == flip_passes && flip_passes == PAGE_LINES, $sformatf(
            "flip_pass_done_o with %0d of %0d passes finished", flip_finished, flip_passes));
      flip_open = 0;
    end
  endfunction

  // DRIVERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // The limit as the register block gives it: base plus size, kept at the top of the address
  // space and wrapped past it
  function automatic line_end_t limit_of(line_addr_t base, line_addr_t size);
    line_end_t sum;
    sum = {1'b0, base} + {1'b0, size};
    return (sum > LINE_TOP) ? {1'b0, sum[LINE_ADDR_W-1:0]} : sum;
  endfunction

  // ready_delay holds the banks' ready low for that many cycles after the start
  task automatic run_command(bit inval, bit whole, line_addr_t base, line_addr_t size,
                             int ready_delay = 0);
    int unsigned waited = 0;
    int unsigned expected = 0;
    int unsigned count_before = done_count;
    range_seen.delete();
    whole_seen.delete();
    command_passes = 0;
    command_finished = 0;
    command_op = inval ? MOP_INVAL : MOP_FLUSH;
    range_base = base;
    range_end = {1'b0, base} + {1'b0, size};
    range_whole = whole;
    // A victim entry of the range made before the command, which it must wait for
    if ($urandom_range(2) == 0 && size != 0 && !whole) begin
      int unsigned entry = free_entry();
      if (entry < VB_ENTRIES) begin
        vb_view[entry] <= '{valid: 1'b1, addr: base + line_addr_t'($urandom_range(size - 1))};
        retire_at[entry] = cycle + $urandom_range(1, 200);
      end
    end
    @(posedge clk);
    check(!busy, "busy before the start");
    start <= 1'b1;
    cmd   <= '{inval: inval, whole: whole, base: base, limit: limit_of(base, size)};
    ready_from = cycle + ready_delay;
    @(posedge clk);
    start <= 1'b0;
    cmd   <= '0;
    @(posedge clk);
    check(busy || done_count > count_before, "busy_o did not rise after the start");
    while (done_count == count_before && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    check(done_count == count_before + 1, $sformatf(
          "command never finished, %0d of %0d passes", command_finished, command_passes));
    @(posedge clk);
    check(!busy, "busy after done");
    // Every line or way exactly once
    if (whole) begin
      expected = BANKS * SETS * WAYS;
      check(whole_seen.num() == expected, $sformatf(
            "whole cache: %0d of %0d ways passed", whole_seen.num(), expected));
      foreach (whole_seen[key]) begin
        check(whole_seen[key] == 1, $sformatf("way key %0d passed %0d times", key, whole_seen[key]
              ));
      end
    end else begin
      expected = (range_end <= LINE_TOP) ? size : 0;
      check(range_seen.num() == expected, $sformatf(
            "range [%h, +%0d): %0d lines passed", base, size, range_seen.num()));
      foreach (range_seen[addr]) begin
        check(range_seen[addr] == 1, $sformatf("line %h passed %0d times", addr, range_seen[addr]));
      end
    end
    check(command_passes == expected, $sformatf(
          "%0d command passes, expected %0d", command_passes, expected));
  endtask

  task automatic offer_flip(flip_step_e step, page_addr_t page);
    int unsigned waited = 0;
    flip_valid <= 1'b1;
    flip_pass  <= '{step: step, page: page};
    do begin
      @(posedge clk);
      waited++;
    end while (!flip_ready && waited < 100000);
    check(flip_ready, "flip pass never taken");
    flip_seen.delete();
    flip_passes = 0;
    flip_finished = 0;
    flip_op = (step == FLIP_STEP_OWN) ? MOP_OWN : MOP_FLUSH;
    flip_open = 1;
    for (int bank = 0; bank < BANKS; bank++) begin
      flip_left[bank] = PAGE_LINES / BANKS;
      commands_in_flip[bank] = 0;
    end
    flip_valid <= 1'b0;
    flip_pass  <= '0;
  endtask

  task automatic finish_flip(page_addr_t page);
    int unsigned waited = 0;
    while (flip_open && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    check(!flip_open, "flip_pass_done_o never came");
    check(flip_seen.num() == PAGE_LINES, $sformatf("flip passed %0d lines", flip_seen.num()));
    foreach (flip_seen[addr]) begin
      check(addr[LINE_ADDR_W-1:PAGE_OFFSET_W-LINE_OFFSET_W] == page && flip_seen[addr] == 1,
            $sformatf("flip line %h passed %0d times", addr, flip_seen[addr]));
    end
  endtask

  task automatic scrub_reset_stats();
    for (int bank = 0; bank < BANKS; bank++) begin
      scrub_count[bank]   = 0;
      scrub_gap_min[bank] = '1;
      scrub_gap_max[bank] = 0;
    end
  endtask

  function automatic line_addr_t random_base();
    case ($urandom_range(
        3
    ))
      0: return line_addr_t'($urandom_range(4095));
      1: return {10'($urandom), 32'($urandom)};
      2: return {10'h3FF, 32'hFFFF_F000} + line_addr_t'($urandom_range(255));
      default: return {26'($urandom), 16'hFFFF} - line_addr_t'($urandom_range(200));
    endcase
  endfunction

  // SEQUENCE
  initial begin : sequence_main
    for (int bank = 0; bank < BANKS; bank++) begin
      scrub_set[bank] = 0;
      scrub_way[bank] = 0;
    end
    scrub_reset_stats();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Nothing is sent before the banks are initialized
    csr   <= '{scrub_en: 1'b1, scrub_interval: 32'd3, default: '0};
    cmd   <= '{inval: 1'b0, whole: 1'b0, base: 42'h100, limit: 43'h140};
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    wait_cycles(50);
    check(bank_valid == '0, "pass sent before enable_i");
    range_base  = 42'h100;
    range_end   = 43'h140;
    range_whole = 0;
    command_op  = MOP_FLUSH;
    enable <= 1'b1;
    begin
      automatic int unsigned waited = 0;
      while (done_count == 0 && waited < 10000) begin
        @(posedge clk);
        waited++;
      end
      check(done_count == 1, "first command never finished");
      check(range_seen.num() == 64 && command_passes == 64, $sformatf(
            "first command passed %0d lines", range_seen.num()));
    end
    csr <= '0;
    wait_cycles(20);

    // Range and whole-cache commands under backpressure and victim entries
    scrub_reset_stats();
    for (int n = 0; n < COMMANDS; n++) begin
      line_addr_t size;
      ready_rate  = (n % 4 == 0) ? 100 : $urandom_range(10, 90);
      max_latency = (n % 4 == 0) ? 1 : $urandom_range(2, 40);
      victim_rate = $urandom_range(0, 50);
      case (n % 6)
        0: size = 0;
        1: size = 1;
        2: size = line_addr_t'($urandom_range(2, BANKS * 3));
        default: size = line_addr_t'($urandom_range(1, 700));
      endcase
      if (n % 10 == 7) begin
        ready_rate  = 90;
        max_latency = 4;
        run_command(1'($urandom), 1'b1, '0, '0);
      end else begin
        run_command(1'($urandom), 1'b0, random_base(), size);
      end
    end
    for (int bank = 0; bank < BANKS; bank++) check(scrub_count[bank] == 0, "scrub while disabled");

    // Short ranges at every alignment, fast banks
    // A bank takes each pass at once and finishes it in a cycle, so it is
    // free again right after the cursor steps, while the limit compare of
    // the stepped cursor is still on its way. No pass may go past the limit.
    ready_rate  = 100;
    max_latency = 1;
    victim_rate = 0;
    for (int offset = 0; offset < 2 * BANKS; offset++) begin
      for (int size = 1; size <= 2 * BANKS + 1; size++) begin
        run_command(1'b0, 1'b0, line_addr_t'(42'h2000 + offset), line_addr_t'(size));
      end
    end

    // Ranges that each start one row of every bank below the last, so the base step and the
    // cursors the last command left all point inside the new range. A pass chosen before
    // the setup cycles end would pass a line twice or out of the range.
    for (int n = 0; n < 6; n++) begin
      run_command(1'b0, 1'b0, line_addr_t'(42'h3000 - n * BANKS - n % 3),
                  line_addr_t'(4 * BANKS + n));
    end

    // Ranges across the wrap of the rows' low half, at every alignment below it, so the carry
    // into the upper half is taken both by the setup's first row and by a step
    for (int offset = 1; offset <= BANKS + 1; offset++) begin
      run_command(1'b1, 1'b0, ROW_WRAP_LINE - line_addr_t'(offset),
                  line_addr_t'(2 * BANKS + offset));
    end

    // Ranges that end exactly at the top of the address space, at every alignment, cover
    // their lines. One that runs past the top covers none.
    for (int size = 1; size <= 2 * BANKS + 1; size++) begin
      run_command(1'b0, 1'b0, line_addr_t'(LINE_TOP - line_end_t'(size)), line_addr_t'(size));
    end
    victim_rate = 50;
    run_command(1'b0, 1'b0, line_addr_t'(LINE_TOP - 43'd64), 42'd64);
    run_command(1'b1, 1'b0, line_addr_t'(LINE_TOP - 43'd300), 42'd300);
    victim_rate = 0;
    run_command(1'b0, 1'b0, line_addr_t'(LINE_TOP - 43'd5), 42'd10);
    run_command(1'b0, 1'b0, line_addr_t'(LINE_TOP - 43'd1), line_addr_t'(BANKS));

    // Whole-cache commands after a range command, with the range left in place. The range
    // starts in the last bank, so the setup steps every other bank's cursor, and the banks
    // first take a pass at each delay around that step.
    for (int delay = 0; delay <= 4; delay++) begin
      run_command(1'b0, 1'b0, LAST_BANK_BASE, 42'd232);
      run_command(1'($urandom), 1'b1, LAST_BANK_BASE, 42'd232, delay);
    end

    // Flip passes alone, then during a command
    ready_rate  = 70;
    max_latency = 10;
    victim_rate = 20;
    for (int n = 0; n < 6; n++) begin
      automatic page_addr_t page = {4'($urandom), 32'($urandom)};
      offer_flip((n % 2) ? FLIP_STEP_OWN : FLIP_STEP_FLUSH, page);
      finish_flip(page);
    end
    late_commands = 0;
    for (int n = 0; n < 4; n++) begin
      automatic page_addr_t page = {4'($urandom), 32'($urandom)};
      fork
        run_command(1'b0, 1'b0, line_addr_t'($urandom_range(1 << 20)), 42'd2000);
        begin
          wait_cycles($urandom_range(20, 200));
          offer_flip(FLIP_STEP_FLUSH, page);
          finish_flip(page);
        end
      join
    end
    check(late_commands == 0, $sformatf(
          "%0d command passes chosen ahead of a waiting flip pass", late_commands));
    check(flip_done_count == 10, $sformatf("%0d flip done pulses for 10 flips", flip_done_count));

    // Scrub, fast banks: exactly one pass per bank per interval, through the wrap
    ready_rate  = 100;
    min_latency = 1;
    max_latency = 3;
    victim_rate = 0;
    scrub_reset_stats();
    csr <= '{scrub_en: 1'b1, scrub_interval: 32'd6, default: '0};
    wait_cycles(6 * (SETS * WAYS + 40));
    csr <= '0;
    wait_cycles(10);
    for (int bank = 0; bank < BANKS; bank++) begin
      check(scrub_gap_min[bank] == 6 && scrub_gap_max[bank] == 6, $sformatf(
            "bank %0d scrub gaps %0d to %0d, interval 6",
            bank,
            scrub_gap_min[bank],
            scrub_gap_max[bank]
            ));
      check(scrub_count[bank] >= SETS * WAYS + 30 && scrub_count[bank] <= SETS * WAYS + 41,
            $sformatf("bank %0d: %0d scrub passes", bank, scrub_count[bank]));
    end
    check(scrub_wraps >= BANKS, "the patrol never wrapped");

    // Interval zero or SCRUB_EN clear stops the patrol
    scrub_reset_stats();
    csr <= '{scrub_en: 1'b1, scrub_interval: 32'd0, default: '0};
    wait_cycles(200);
    csr <= '{scrub_en: 1'b0, scrub_interval: 32'd2, default: '0};
    wait_cycles(200);
    for (int bank = 0; bank < BANKS; bank++) check(scrub_count[bank] == 0, "scrub while stopped");

    // Scrub under backpressure and with commands: never more than one per interval
    scrub_reset_stats();
    ready_rate  = 30;
    max_latency = 12;
    csr <= '{scrub_en: 1'b1, scrub_interval: 32'd9, default: '0};
    begin
      automatic int unsigned began = cycle;
      for (int n = 0; n < 4; n++) run_command(1'b1, 1'b0, random_base(), 42'd300);
      wait_cycles(3000);
      csr <= '0;
      wait_cycles(2);
      for (int bank = 0; bank < BANKS; bank++) begin
        check(scrub_count[bank] <= (cycle - began) / 9 + 1 && scrub_count[bank] > 100, $sformatf(
              "bank %0d: %0d scrub passes in %0d cycles at interval 9",
              bank,
              scrub_count[bank],
              cycle - began
              ));
      end
    end

    // Interval 1, a pass whenever the bank is free
    scrub_reset_stats();
    ready_rate  = 100;
    max_latency = 1;
    csr <= '{scrub_en: 1'b1, scrub_interval: 32'd1, default: '0};
    wait_cycles(400);
    csr <= '0;
    wait_cycles(5);
    for (int bank = 0; bank < BANKS; bank++) begin
      check(scrub_count[bank] > 100, $sformatf(
            "bank %0d: %0d passes at interval 1", bank, scrub_count[bank]));
    end

    wait_cycles(50);
    check(bank_valid == '0 && !busy, "engine not idle at the end");
    $display("tb_maint %s: %0d commands, %0d flips, %0d scrub passes",
             (BUILD != 0) ? "small" : "large", done_count, flip_done_count, scrub_total);
    $display("tb_maint: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_maint: FAIL");
    else $display("tb_maint: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (3000000) @(posedge clk);
    $error("tb_maint: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
