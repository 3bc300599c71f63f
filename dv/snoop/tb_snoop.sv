// Snoop engine testbench: bank and victim buffer models, host snoops, parking, data buffer flips.

module tb_snoop;
  import hdc_pkg::*;
  import hdc_snoop_pkg::snoop_out_t;
  import hdc_snoop_pkg::snoop_word_t;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 24000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned SLOTS = CFG.snoop_credits;
  localparam int unsigned LINES = 64;  // lines the host snoops, spread over every bank
  localparam int unsigned TRACKERS = 32;  // per bank
  localparam int unsigned VICTIMS = 32;  // victim indices
  localparam int unsigned IDLE_LIMIT = 14;  // snoop in to response out, 16 at the ports less the link's two registers
  localparam int unsigned PARK_LIMIT = 62;  // release to response out, 64 at the ports less the link's register
  localparam int unsigned QUEUE_ROUNDS = 72;  // lines held in the data queue while flips land
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned WATCHDOG = CYCLES + 20000 + QUEUE_ROUNDS * 400;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  // DUT PORTS
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      contain = 1'b0;
  logic                      snp_valid = 1'b0;
  h2d_snp_t                  snp = '0;
  logic                      snp_free;
  logic                      rsp_valid;
  logic                      rsp_ready = 1'b0;
  d2h_rsp_t                  rsp;
  logic                      data_valid;
  logic                      data_ready = 1'b0;
  d2h_data_t                 data;
  logic          [BANKS-1:0] bank_snp_valid;
  logic          [BANKS-1:0] bank_snp_ready = '0;
  bank_snp_req_t [BANKS-1:0] bank_snp;
  logic          [BANKS-1:0] bank_rsp_valid = '0;
  bank_snp_rsp_t [BANKS-1:0] bank_rsp = '0;
  logic          [BANKS-1:0] bank_data_valid = '0;
  snp_data_t     [BANKS-1:0] bank_data = '0;
  logic          [BANKS-1:0] release_valid = '0;
  trk_idx_t      [BANKS-1:0] release_trk = '0;
  logic                      vb_snp_valid;
  logic                      vb_snp_ready = 1'b0;
  vb_snp_req_t               vb_snp;
  logic                      vb_rsp_valid = 1'b0;
  vb_snp_rsp_t               vb_rsp = '0;
  logic                      vb_data_valid = 1'b0;
  snp_data_t                 vb_data = '0;
  err_event_t                err;

  hdc_snoop #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .contain_i           (contain),
      .snp_valid_i         (snp_valid),
      .snp_i               (snp),
      .snp_free_o          (snp_free),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready),
      .rsp_o               (rsp),
      .data_valid_o        (data_valid),
      .data_ready_i        (data_ready),
      .data_o              (data),
      .bank_snp_valid_o    (bank_snp_valid),
      .bank_snp_ready_i    (bank_snp_ready),
      .bank_snp_o          (bank_snp),
      .bank_rsp_valid_i    (bank_rsp_valid),
      .bank_rsp_i          (bank_rsp),
      .bank_data_valid_i   (bank_data_valid),
      .bank_data_i         (bank_data),
      .bank_release_valid_i(release_valid),
      .bank_release_i      (release_trk),
      .vb_snp_valid_o      (vb_snp_valid),
      .vb_snp_ready_i      (vb_snp_ready),
      .vb_snp_o            (vb_snp),
      .vb_rsp_valid_i      (vb_rsp_valid),
      .vb_rsp_i            (vb_rsp),
      .vb_data_valid_i     (vb_data_valid),
      .vb_data_i           (vb_data),
      .err_o               (err)
  );

  always #1 clk = !clk;

  // SCOREBOARD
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

  function automatic line_addr_t addr_of(int line);
    return {10'h2A5, 26'(line / BANKS), 6'(0)} | line_addr_t'(line % BANKS);
  endfunction

  function automatic int bank_of(line_addr_t addr);
    return int'(addr[2:0]) % int'(BANKS);
  endfunction

  function automatic int line_of(line_addr_t addr);
    return int'(addr[26:6]) * int'(BANKS) + bank_of(addr);
  endfunction

  // REFERENCE LINES
  typedef enum int {
    HELD_CACHE,   // in the cache in its MESI state
    HELD_VICTIM,  // dirty victim awaiting the host's answer
    HELD_NOTICE,  // clean-evict notice
    HELD_DEVICE   // device-bias line, invisible to the host
  } held_e;

  typedef struct {
    held_e held;
    mesi_e state;
    line_data_t data;
    logic poison;
    int lock;  // tracker that locks the line, or -1
    longint unsigned unlock_at;
    int victim;  // victim index while a victim
    bit forwarded;
    bit snooped;  // a host snoop of the line is in flight
  } line_t;

  line_t lines[LINES];
  bit tracker_busy[BANKS][TRACKERS];

  // Expected answer of each snoop, by host tag
  typedef struct {
    bit live;
    int line;
    h2d_snp_op_e op;
    longint unsigned sent;
    bit answered;  // the models have answered, expectation known
    d2h_rsp_op_e rsp;
    bit forward;
    line_data_t data;
    logic poison;
    bit rsp_seen;
    bit data_seen;
    int flip;  // flip kind in the data buffer, or -1
    logic [GRANULES-1:0] undefined;  // granules whose data an uncorrectable error leaves undefined
    longint unsigned released;  // release that woke it, for the parking bound
  } snoop_t;

  snoop_t snoops[256];
  int unsigned host_credits = SLOTS;
  int unsigned completed_unfreed = 0;
  int unsigned snoops_sent = 0;
  int unsigned snoops_done = 0;
  int unsigned frees = 0;
  int unsigned answers_by_result[4];
  int unsigned parked_wakes_same_cycle = 0;
  int unsigned idle_worst = 0;
  int unsigned idle_count = 0;
  int unsigned park_worst = 0;
  int unsigned park_count = 0;
  int unsigned victim_forwards = 0;
  int unsigned errors_expected[2];
  int unsigned errors_seen[2];
  int unsigned flips_seen[5];
  logic contain_low[256];  // containment held low through the snoop's life so far
  logic contain_high[256];  // containment held high through the snoop's life so far

  // Parking, by slot: tracker and answer cycle, and whether a release has come since
  int park_trk[SLOTS];
  int park_bank[SLOTS];
  bit park_released[SLOTS];
  longint unsigned park_release_cycle[SLOTS];
  int slot_tag[SLOTS];

  // BANK MODELS
  typedef struct {
    int slot;
    h2d_snp_op_e op;
    line_addr_t addr;
    longint unsigned due;
  } pass_t;
  pass_t bank_pipe[BANKS][$];

  typedef struct {
    int slot;
    line_data_t data;
    logic poison;
    longint unsigned due;
  } fwd_t;
  fwd_t bank_fwd[BANKS][$];

  pass_t vb_pipe[$];
  typedef struct {
    vb_snp_rsp_t rsp;
    snp_data_t data;
    longint unsigned due;
  } vb_answer_t;
  vb_answer_t vb_answers[$];
  longint unsigned vb_last_due = 0;

  // PHASES
  int snoop_rate = 30;
  int ready_rate = 70;  // bank and victim buffer ready
  int out_rate = 70;  // response and data ready, standing for the link's credits
  int retry_rate = 8;
  int lock_rate = 6;
  int latency_min = 4;
  int latency_max = 12;
  bit idle_phase = 0;  // fixed timing, idle latency measured
  bit hold_data = 0;  // data ready held low so lines sit in the buffer
  bit data_pulse = 0;  // data ready for one cycle, which lets one line read into the queue
  bit line_events = 1;  // locks, evictions and new line states at random
  bit capture_events = 0;
  err_event_t events[$];
  d2h_data_t last_data;
  int forced_line = -1;  // line of the next host snoop in the idle phase

  // Flip kinds in the data buffer
  typedef enum int {
    FLIP_BIT,
    FLIP_TWO_BITS,
    FLIP_POISON,
    FLIP_POISON_FIRST,
    FLIP_POISON_OTHER
  } flip_e;
  localparam int unsigned POISON_BIT = LINE_BITS + LINE_CHECK_BITS;

  function automatic int granule_bit(int granule, int index);
    return (index < GRANULE_BITS) ? granule * GRANULE_BITS + index :
        LINE_BITS + granule * GRANULE_CHECK_BITS + index - GRANULE_BITS;
  endfunction

  function automatic bit flip_uncorrectable(int kind);
    return (kind == int'(FLIP_TWO_BITS)) || (kind == int'(FLIP_POISON_FIRST));
  endfunction

  // The snoop table of the interface, applied to a cached line
  task automatic answer_from_cache(input int line, input h2d_snp_op_e op,
                                   output d2h_rsp_op_e result, output bit forward);
    forward = 0;
    result  = RSP_I_HIT_I;
    if (lines[line].held == HELD_DEVICE || lines[line].state == MESI_I) return;
    if (lines[line].state == MESI_M) begin
      forward = 1;
      if (op == SNP_CUR) begin
        result = RSP_V_FWD_V;
      end else begin
        result = RSP_I_FWD_M;
        lines[line].state = MESI_I;
      end
    end else if (op == SNP_DATA) begin
      result = RSP_S_HIT_SE;
      lines[line].state = MESI_S;
    end else if (op == SNP_INV) begin
      result = RSP_I_HIT_SE;
      lines[line].state = MESI_I;
    end else begin
      result = RSP_V_HIT_V;
    end
  endtask

  task automatic expect_answer(input int slot, input d2h_rsp_op_e result, input bit forward,
                               input line_data_t line_data, input logic poison);
    int tag;
    tag = slot_tag[slot];
    check(tag >= 0 && snoops[tag].live && !snoops[tag].answered, $sformatf(
          "answer for slot %0d that holds no unanswered snoop", slot));
    if (tag < 0) return;
    snoops[tag].answered = 1;
    snoops[tag].rsp = result;
    snoops[tag].forward = forward;
    snoops[tag].data = line_data;
    snoops[tag].poison = poison;
  endtask

  // MAIN LOOP
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // The engine may take containment at any point of a snoop's life, so its data poison
      // is only fixed by containment that stayed the same from the snoop's issue to its data.
      for (int tag = 0; tag < 256; tag++) begin
        if (snoops[tag].live) begin
          contain_low[tag] &= !contain;
          contain_high[tag] &= contain;
        end
      end

      // HOST SIDE: RESPONSES AND DATA
      if (rsp_valid && rsp_ready) begin
        int tag;
        tag = int'(rsp.tag);
        check(snoops[tag].live && snoops[tag].answered && !snoops[tag].rsp_seen, $sformatf(
              "response for tag %0d that expects none", tag));
        if (snoops[tag].live) begin
          check(rsp.op == snoops[tag].rsp, $sformatf(
                "tag %0d answered %0d, expected %0d", tag, rsp.op, snoops[tag].rsp));
          snoops[tag].rsp_seen = 1;
          if (idle_phase) begin
            int unsigned latency;
            latency = int'(cycle - snoops[tag].sent);
            if (snoops[tag].released != 0) begin
              latency = int'(cycle - snoops[tag].released);
              park_worst = (latency > park_worst) ? latency : park_worst;
              park_count++;
              check(latency <= PARK_LIMIT, $sformatf(
                    "parked snoop answered %0d cycles after its release", latency));
            end else begin
              idle_worst = (latency > idle_worst) ? latency : idle_worst;
              idle_count++;
              check(latency <= IDLE_LIMIT, $sformatf("idle snoop answered in %0d cycles", latency));
            end
          end
        end
      end
      if (data_valid && data_ready) begin
        int tag;
        tag = int'(data.tag);
        check(data.kind == D2H_DATA_SNOOP && data.tag[8] == 1'b0, "snoop data kind or tag form");
        check(
            snoops[tag].live && snoops[tag].answered && snoops[tag].forward &&
                !snoops[tag].data_seen,
            $sformatf("data for tag %0d that expects none", tag));
        if (snoops[tag].live) begin
          line_data_t seen;
          logic want_poison;
          seen = data.data;
          want_poison = snoops[tag].poison || (snoops[tag].undefined != '0);
          if (snoops[tag].flip >= 0) flips_seen[snoops[tag].flip]++;
          for (int granule = 0; granule < int'(GRANULES); granule++) begin
            if (snoops[tag].undefined[granule]) begin
              seen[granule*GRANULE_BITS+:GRANULE_BITS] =
                  snoops[tag].data[granule*GRANULE_BITS+:GRANULE_BITS];
            end
          end
          check(seen == snoops[tag].data, $sformatf("snoop data of tag %0d differs", tag));
          if (contain_low[tag] || contain_high[tag]) begin
            check(data.poison == (want_poison || contain_high[tag]), $sformatf(
                  "snoop data poison %0b, expected %0b", data.poison,
                  want_poison || contain_high[tag]));
          end else begin
            check(data.poison || !want_poison, $sformatf(
                  "snoop data of a poisoned line lost its poison while containment changed"));
          end
          snoops[tag].data_seen = 1;
          last_data = data;
        end
      end
      for (int tag = 0; tag < 256; tag++) begin
        if (snoops[tag].live && snoops[tag].rsp_seen &&
            (snoops[tag].data_seen || !snoops[tag].forward)) begin
          snoops[tag].live = 0;
          lines[snoops[tag].line].snooped = 0;
          completed_unfreed++;
          snoops_done++;
        end
      end
      if (snp_free) begin
        check(completed_unfreed > 0, "snoop freed before its answer was sent");
        if (completed_unfreed > 0) completed_unfreed--;
        host_credits++;
        frees++;
      end
      check(host_credits <= SLOTS, "more snoop credits than slots");

      // ERRORS
      if (err.valid) begin
        check(err.src == ESRC_SNOOP && (err.cls == ERR_CORRECTABLE || err.cls == ERR_UNCORRECTABLE),
              "snoop error of a foreign source or class");
        if (err.cls == ERR_UNCORRECTABLE) errors_seen[1]++;
        else errors_seen[0]++;
        if (capture_events) events.push_back(err);
      end

      // BANK PASSES ACCEPTED
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_snp_valid[bank] && bank_snp_ready[bank]) begin
          pass_t pass;
          int slot;
          slot = int'(bank_snp[bank].slot);
          check(bank_of(bank_snp[bank].addr) == bank, "snoop sent to the wrong bank");
          check(slot < int'(SLOTS) && slot_tag[slot] >= 0, "snoop of an empty slot");
          if (slot < int'(SLOTS) && slot_tag[slot] >= 0) begin
            check(bank_snp[bank].addr == addr_of(snoops[slot_tag[slot]].line
                  ) && bank_snp[bank].op == snoops[slot_tag[slot]].op, "snoop payload differs");
          end
          if (slot < int'(SLOTS) && park_trk[slot] >= 0) begin
            check(park_released[slot], $sformatf(
                  "slot %0d issued again before tracker %0d released", slot, park_trk[slot]));
            if (idle_phase && slot_tag[slot] >= 0) begin
              snoops[slot_tag[slot]].released = park_release_cycle[slot];
            end
            park_trk[slot] = -1;
          end
          pass.slot = slot;
          pass.op   = bank_snp[bank].op;
          pass.addr = bank_snp[bank].addr;
          // Stage 5 answers four cycles after stage 1 takes the snoop
          pass.due  = cycle + (idle_phase ? 3 : $urandom_range(latency_min, latency_max));
          bank_pipe[bank].push_back(pass);
        end
        bank_snp_ready[bank] <= idle_phase || ($urandom_range(99) < ready_rate);
      end

      // BANK ANSWERS
      // Releases are decided first, so a lock given up in this cycle is not seen by an answer,
      // and a WAIT answer and its release can share the cycle.
      release_valid <= '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        int fired;
        fired = -1;
        for (int line = bank; line < int'(LINES); line += int'(BANKS)) begin
          if (fired < 0 && lines[line].lock >= 0 && lines[line].unlock_at <= cycle) begin
            fired = lines[line].lock;
            tracker_busy[bank][fired] = 0;
            lines[line].lock = -1;
            // An install leaves the line in a new state
            if (lines[line].held == HELD_CACHE && $urandom_range(1) == 1) begin
              lines[line].state  = mesi_e'($urandom_range(3));
              lines[line].data   = random_line();
              lines[line].poison = ($urandom_range(7) == 0);
            end
          end
        end
        if (fired < 0 && $urandom_range(99) < 3) begin
          fired = $urandom_range(TRACKERS - 1);
          if (tracker_busy[bank][fired]) fired = -1;
        end
        if (fired >= 0) begin
          release_valid[bank] <= 1'b1;
          release_trk[bank]   <= trk_idx_t'(fired);
          for (int slot = 0; slot < int'(SLOTS); slot++) begin
            if (park_trk[slot] == fired && park_bank[slot] == bank && !park_released[slot]) begin
              park_released[slot] = 1;
              park_release_cycle[slot] = cycle + 1;
            end
          end
        end

        bank_rsp_valid[bank] <= 1'b0;
        if (bank_pipe[bank].size() > 0 && bank_pipe[bank][0].due <= cycle) begin
          pass_t pass;
          bank_snp_rsp_t answer;
          int line;
          pass = bank_pipe[bank].pop_front();
          line = line_of(pass.addr);
          answer = '0;
          answer.slot = snp_slot_t'(pass.slot);
          if (!idle_phase && $urandom_range(99) < retry_rate) begin
            answer.result = SNR_RETRY;
          end else if (lines[line].lock >= 0) begin
            answer.result = SNR_WAIT;
            answer.trk = trk_idx_t'(lines[line].lock);
            park_trk[pass.slot] = lines[line].lock;
            park_bank[pass.slot] = bank;
            park_released[pass.slot] = 0;
            // Some locks go in the cycle of the answer
            if (fired < 0 && $urandom_range(3) == 0) begin
              fired = lines[line].lock;
              tracker_busy[bank][fired] = 0;
              lines[line].lock = -1;
              release_valid[bank] <= 1'b1;
              release_trk[bank]   <= trk_idx_t'(fired);
              park_released[pass.slot] = 1;
              park_release_cycle[pass.slot] = cycle + 1;
            end
          end else if (lines[line].held == HELD_VICTIM || lines[line].held == HELD_NOTICE) begin
            answer.result = SNR_VICTIM;
            answer.vb = vb_idx_t'(lines[line].victim);
          end else begin
            d2h_rsp_op_e result;
            bit forward;
            line_data_t line_data;
            logic poison;
            line_data = lines[line].data;
            poison = lines[line].poison;
            answer_from_cache(line, pass.op, result, forward);
            answer.result = SNR_ANSWER;
            answer.rsp = result;
            answer.data = forward;
            expect_answer(pass.slot, result, forward, line_data, poison);
            if (forward) begin
              fwd_t item;
              longint unsigned due;
              due = cycle + (idle_phase ? 2 : $urandom_range(0, 3));
              if (bank_fwd[bank].size() > 0 && bank_fwd[bank][$].due >= due) begin
                due = bank_fwd[bank][$].due + 1;
              end
              item.slot = pass.slot;
              item.data = line_data;
              item.poison = poison;
              item.due = due;
              bank_fwd[bank].push_back(item);
            end
          end
          answers_by_result[answer.result]++;
          bank_rsp_valid[bank] <= 1'b1;
          bank_rsp[bank] <= answer;
        end

        // Data follows its answer, at the earliest in the cycle after the answer is decided
        bank_data_valid[bank] <= 1'b0;
        if (bank_fwd[bank].size() > 0 && bank_fwd[bank][0].due <= cycle) begin
          fwd_t item;
          item = bank_fwd[bank].pop_front();
          bank_data_valid[bank]  <= 1'b1;
          bank_data[bank].slot   <= snp_slot_t'(item.slot);
          bank_data[bank].poison <= item.poison;
          bank_data[bank].data   <= item.data;
        end
      end

      // Wake cycle: a release in the same cycle as the WAIT answer
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_rsp_valid[bank] && bank_rsp[bank].result == SNR_WAIT && release_valid[bank] &&
            release_trk[bank] == bank_rsp[bank].trk) begin
          parked_wakes_same_cycle++;
        end
      end

      // VICTIM BUFFER MODEL
      if (vb_snp_valid && vb_snp_ready) begin
        int slot;
        int line;
        vb_answer_t item;
        slot = int'(vb_snp.slot);
        line = line_of(vb_snp.addr);
        check(slot_tag[slot] >= 0 && vb_snp.addr == addr_of(snoops[slot_tag[slot]].line
              ) && vb_snp.op == snoops[slot_tag[slot]].op, "victim snoop payload differs");
        check(int'(vb_snp.idx) == lines[line].victim, "victim snoop names the wrong entry");
        item.rsp = '0;
        item.rsp.slot = vb_snp.slot;
        item.data = '0;
        if (lines[line].held == HELD_VICTIM && !lines[line].forwarded) begin
          item.rsp.data = 1'b1;
          item.rsp.rsp  = (vb_snp.op == SNP_CUR) ? RSP_V_FWD_V : RSP_I_FWD_M;
          if (vb_snp.op != SNP_CUR) lines[line].forwarded = 1;
          item.data.slot   = vb_snp.slot;
          item.data.data   = lines[line].data;
          item.data.poison = lines[line].poison;
          victim_forwards++;
        end else begin
          item.rsp.rsp = RSP_I_HIT_I;
        end
        expect_answer(slot, item.rsp.rsp, item.rsp.data, lines[line].data, lines[line].poison);
        item.due = cycle + (idle_phase ? 1 : $urandom_range(1, 4));
        if (item.due <= vb_last_due) item.due = vb_last_due + 1;
        vb_last_due = item.due;
        vb_answers.push_back(item);
      end
      vb_snp_ready  <= idle_phase || ($urandom_range(99) < ready_rate);
      vb_rsp_valid  <= 1'b0;
      vb_data_valid <= 1'b0;
      if (vb_answers.size() > 0 && vb_answers[0].due <= cycle) begin
        vb_answer_t item;
        item = vb_answers.pop_front();
        vb_rsp_valid <= 1'b1;
        vb_rsp <= item.rsp;
        vb_data_valid <= item.rsp.data;
        vb_data <= item.data;
      end

      // LINE EVENTS: LOCKS, EVICTIONS, HOST ANSWERS TO EVICTIONS
      if (line_events && (!idle_phase || $urandom_range(99) < 50)) begin
        int line;
        int bank;
        line = $urandom_range(LINES - 1);
        bank = line % int'(BANKS);
        if (lines[line].lock < 0 && $urandom_range(99) < lock_rate) begin
          int trk;
          trk = $urandom_range(TRACKERS - 1);
          if (!tracker_busy[bank][trk]) begin
            tracker_busy[bank][trk] = 1;
            lines[line].lock = trk;
            lines[line].unlock_at = cycle + $urandom_range(3, 50);
          end
        end else if (lines[line].lock < 0 && lines[line].held == HELD_CACHE &&
                     !lines[line].snooped && $urandom_range(
                99
            ) < 3) begin
          // Evicted: an M line waits for the host's answer, an E line sends a notice
          if (lines[line].state == MESI_M) begin
            lines[line].held = HELD_VICTIM;
            lines[line].victim = $urandom_range(VICTIMS / 2 - 1);
            lines[line].forwarded = 0;
          end else if (lines[line].state == MESI_E) begin
            lines[line].held   = HELD_NOTICE;
            lines[line].victim = $urandom_range(VICTIMS / 2, VICTIMS - 1);
          end
        end else if ((lines[line].held == HELD_VICTIM || lines[line].held == HELD_NOTICE) &&
                     !lines[line].snooped && $urandom_range(
                99
            ) < 20) begin
          // The host answers only while no snoop of the line is in flight
          lines[line].held  = HELD_CACHE;
          lines[line].state = MESI_I;
        end else if (lines[line].held == HELD_CACHE && lines[line].state == MESI_I &&
                     lines[line].lock < 0 && $urandom_range(
                99
            ) < 10) begin
          lines[line].held   = ($urandom_range(9) == 0) ? HELD_DEVICE : HELD_CACHE;
          lines[line].state  = mesi_e'($urandom_range(1, 3));
          lines[line].data   = random_line();
          lines[line].poison = ($urandom_range(9) == 0);
        end else if (lines[line].held == HELD_DEVICE && $urandom_range(99) < 10) begin
          lines[line].held  = HELD_CACHE;
          lines[line].state = MESI_I;
        end
      end

      // HOST SNOOPS
      snp_valid <= 1'b0;
      if (host_credits > 0 && $urandom_range(99) < snoop_rate) begin
        int line;
        int tag;
        line = (forced_line >= 0) ? forced_line : $urandom_range(LINES - 1);
        tag  = $urandom_range(255);
        if (!lines[line].snooped && !snoops[tag].live) begin
          snoop_t item;
          forced_line = -1;
          item.live = 1;
          item.line = line;
          item.op = h2d_snp_op_e'($urandom_range(2));
          item.sent = cycle + 1;
          item.answered = 0;
          item.rsp_seen = 0;
          item.data_seen = 0;
          item.forward = 0;
          item.flip = -1;
          item.undefined = '0;
          item.released = 0;
          snoops[tag] = item;
          contain_low[tag] = !contain;
          contain_high[tag] = contain;
          lines[line].snooped = 1;
          host_credits--;
          snoops_sent++;
          snp_valid <= 1'b1;
          snp.op <= item.op;
          snp.tag <= snp_tag_t'(tag);
          snp.addr <= addr_of(line);
        end
      end

      rsp_ready  <= idle_phase || ($urandom_range(99) < out_rate);
      data_ready <= data_pulse || (!hold_data && (idle_phase || ($urandom_range(99) < out_rate)));
    end
  end

  // Slot of each tag, followed from the table so the models can name the snoop
  always @(negedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        if (dut.entry_q[slot].state == hdc_snoop_pkg::SLOT_FREE) slot_tag[slot] = -1;
        else slot_tag[slot] = int'(dut.entry_q[slot].tag);
      end
    end
  end

  // Flips land in lines that wait in the data buffer while the host holds data ready low
  task automatic inject_flips(input int count);
    int done;
    done = 0;
    for (int attempt = 0; attempt < 200 && done < count; attempt++) begin
      int candidates[$];
      int slot;
      int tag;
      flip_e kind;
      int granule;
      int other;
      int bit_a;
      int bit_b;
      @(negedge clk);
      for (int index = 0; index < int'(SLOTS); index++) begin
        if (dut.entry_q[index].data_here && !dut.entry_q[index].data_read &&
            !data_ready && snoops[int'(dut.entry_q[index].tag)].flip < 0) begin
          candidates.push_back(index);
        end
      end
      if (candidates.size() == 0) continue;
      slot = candidates[$urandom_range(candidates.size()-1)];
      tag = int'(dut.entry_q[slot].tag);
      kind = flip_e'($urandom_range(4));
      granule = (kind == FLIP_POISON_FIRST) ? 0 : $urandom_range(GRANULES - 1);
      other = $urandom_range(1, GRANULES - 1);
      bit_a = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
      do begin
        bit_b = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
      end while (bit_b == bit_a);
      case (kind)
        FLIP_BIT: void'(hdc_ram_flip_request("u_buffer_ram", slot, bit_a));
        FLIP_TWO_BITS: begin
          void'(hdc_ram_flip_request("u_buffer_ram", slot, bit_a));
          void'(hdc_ram_flip_request("u_buffer_ram", slot, bit_b));
        end
        FLIP_POISON: void'(hdc_ram_flip_request("u_buffer_ram", slot, POISON_BIT));
        FLIP_POISON_FIRST: begin
          void'(hdc_ram_flip_request("u_buffer_ram", slot, POISON_BIT));
          void'(hdc_ram_flip_request("u_buffer_ram", slot, bit_a));
        end
        default: begin
          void'(hdc_ram_flip_request("u_buffer_ram", slot, POISON_BIT));
          void'(hdc_ram_flip_request(
              "u_buffer_ram", slot, granule_bit(other, $urandom_range(GRANULE_BITS - 1))
          ));
        end
      endcase
      snoops[tag].flip = int'(kind);
      if (flip_uncorrectable(kind)) snoops[tag].undefined[granule] = 1'b1;
      errors_expected[flip_uncorrectable(kind)]++;
      done++;
    end
  endtask

  // REFERENCE CODE
  localparam int unsigned CODE_BITS = GRANULE_BITS + GRANULE_CHECK_BITS;  // one granule's word
  localparam int unsigned POISON_POSITION = CODE_BITS;  // poison, in granule 0's word only

  `include "hdc_tb_hsiao.svh"

  function automatic snoop_word_t encode(line_data_t line, logic poison);
    snoop_word_t word;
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

  function automatic snoop_word_t flip_word(snoop_word_t word, int granule, int position);
    snoop_word_t result;
    int check_bit;
    result = word;
    check_bit = granule * GRANULE_CHECK_BITS + position - GRANULE_BITS;
    if (position < int'(GRANULE_BITS)) begin
      result.data[granule*GRANULE_BITS+position] = !word.data[granule*GRANULE_BITS+position];
    end else if (position < int'(CODE_BITS)) begin
      result.check[check_bit] = !word.check[check_bit];
    end else begin
      result.poison = !word.poison;
    end
    return result;
  endfunction

  function automatic int ram_bit(int granule, int position);
    if (position < int'(GRANULE_BITS)) return granule * GRANULE_BITS + position;
    if (position < int'(CODE_BITS)) begin
      return LINE_BITS + granule * GRANULE_CHECK_BITS + position - GRANULE_BITS;
    end
    return POISON_BIT;
  endfunction

  function automatic int random_position(int granule);
    return $urandom_range((granule == 0) ? CODE_BITS : CODE_BITS - 1);
  endfunction

  // QUEUE FLIPS
  typedef enum int {
    QUEUE_NONE,
    QUEUE_DATA,  // one data bit
    QUEUE_CHECK,  // one check bit
    QUEUE_POISON,  // the poison bit
    QUEUE_TWO_BITS,  // two bits of one granule
    QUEUE_TWO_GRANULES,  // one bit in each of two granules
    QUEUE_POISON_FIRST,  // the poison bit and another bit of granule 0
    QUEUE_RAM_SAME,  // a bit in the RAM and another of the same granule in the queue
    QUEUE_RAM_OTHER  // a bit in the RAM and one of another granule in the queue
  } queue_flip_e;
  localparam int unsigned QUEUE_KINDS = 9;

  typedef struct {
    int granule;
    int position;
    bit in_ram;
  } flip_t;

  int unsigned queue_runs[QUEUE_KINDS][2];  // by kind and stored poison
  int unsigned queue_events = 0;
  int unsigned queue_contained = 0;
  int unsigned queue_contain_late = 0;

  function automatic flip_t make_flip(int granule, int position, bit in_ram);
    flip_t flip;
    flip.granule  = granule;
    flip.position = position;
    flip.in_ram   = in_ram;
    return flip;
  endfunction

  flip_t flips[$];  // flips of the current queue round

  // The flips of a kind, RAM flips first
  function automatic void choose_queue_flips(queue_flip_e kind);
    int granule;
    int other;
    int first;
    int second;
    granule = $urandom_range(GRANULES - 1);
    do other = $urandom_range(GRANULES - 1); while (other == granule);
    first = random_position(granule);
    do second = random_position(granule); while (second == first);
    case (kind)
      QUEUE_DATA: flips.push_back(make_flip(granule, $urandom_range(GRANULE_BITS - 1), 0));
      QUEUE_CHECK:
      flips.push_back(make_flip(granule, $urandom_range(GRANULE_BITS, CODE_BITS - 1), 0));
      QUEUE_POISON: flips.push_back(make_flip(0, POISON_POSITION, 0));
      QUEUE_TWO_BITS: begin
        flips.push_back(make_flip(granule, first, 0));
        flips.push_back(make_flip(granule, second, 0));
      end
      QUEUE_TWO_GRANULES: begin
        flips.push_back(make_flip(granule, first, 0));
        flips.push_back(make_flip(other, random_position(other), 0));
      end
      QUEUE_POISON_FIRST: begin
        flips.push_back(make_flip(0, POISON_POSITION, 0));
        flips.push_back(make_flip(0, $urandom_range(CODE_BITS - 1), 0));
      end
      QUEUE_RAM_SAME: begin
        flips.push_back(make_flip(granule, first, 1));
        flips.push_back(make_flip(granule, second, 0));
      end
      QUEUE_RAM_OTHER: begin
        flips.push_back(make_flip(granule, first, 1));
        flips.push_back(make_flip(other, random_position(other), 0));
      end
      default: ;
    endcase
  endfunction

  // Slot of a live snoop, from the table
  function automatic int slot_of_tag(int tag);
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (dut.entry_q[slot].state != hdc_snoop_pkg::SLOT_FREE && int'(dut.entry_q[slot].tag) == tag) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // The flip lands on the entry as it stands, and the queue keeps the new value. The checks that
  // an offered line holds still are off for the edge that sees the flip.
  snoop_out_t flip_value;

  task automatic flip_queue_entry(snoop_out_t entry);
    $assertkill(0, dut.u_data.u_out_queue.out_stable_a);
    $assertkill(0, dut.u_data.data_stable_a);
    flip_value = entry;
    force dut.u_data.u_out_queue.storage_q[0] = flip_value;
    release dut.u_data.u_out_queue.storage_q[0];
  endtask

  // One M line snooped while the host holds its data credits, read into the queue by a single
  // cycle of data ready, then flipped there and let go. Every eighth round runs under
  // containment, and in another the containment comes while the line waits in the queue.
  task automatic queue_round(int round);
    queue_flip_e kind;
    int line;
    int tag;
    int slot;
    bit done;
    bit contain_late;
    logic stored_poison;
    logic [GRANULES-1:0][GRANULE_CHECK_BITS-1:0] syndrome;
    logic [GRANULES-1:0] lost;
    int first;
    logic want_poison;
    snoop_out_t entry;
    snoop_word_t expected;

    kind = queue_flip_e'(round % QUEUE_KINDS);
    stored_poison = ((round / QUEUE_KINDS) % 2 == 1);
    contain_late = (round % 8 == 3);
    contain = (round % 8 == 7);
    flips.delete();
    choose_queue_flips(kind);

    // The reference outcome: syndromes per granule, lost granules, first granule in error
    syndrome = '0;
    foreach (flips[index]) syndrome[flips[index].granule] ^= flip_syndrome(flips[index].position);
    lost  = '0;
    first = -1;
    for (int granule = int'(GRANULES) - 1; granule >= 0; granule--) begin
      lost[granule] = (syndrome[granule] != '0) && ($countones(syndrome[granule]) % 2 == 0);
      if (syndrome[granule] != '0) first = granule;
    end
    want_poison = stored_poison || (lost != '0) || contain;

    // An unlocked line in M, snooped while data ready is held low
    line = -1;
    for (int attempt = 0; attempt < 1000 && line < 0; attempt++) begin
      int candidate;
      candidate = $urandom_range(LINES - 1);
      if (!lines[candidate].snooped && lines[candidate].lock < 0) line = candidate;
    end
    check(line >= 0, "no line free for a queue round");
    if (line < 0) return;
    @(negedge clk);
    hold_data = 1;
    lines[line].held = HELD_CACHE;
    lines[line].state = MESI_M;
    lines[line].data = random_line();
    lines[line].poison = stored_poison;
    forced_line = line;
    snoop_rate = 100;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !lines[line].snooped; waited++) begin
      @(negedge clk);
    end
    snoop_rate = 0;
    check(lines[line].snooped, "queue round snoop not sent");
    tag = -1;
    for (int index = 0; index < 256; index++) begin
      if (snoops[index].live && snoops[index].line == line) tag = index;
    end
    if (tag < 0) return;

    // Wait for the line in the buffer, picked as the next to read
    done = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !done; waited++) begin
      @(negedge clk);
      slot = slot_of_tag(tag);
      done = (slot >= 0) && dut.entry_q[slot].data_here && dut.u_data.pick_valid_q &&
          (int'(dut.u_data.read_slot_q) == slot);
    end
    check(done, "queue round line never reached the buffer");
    if (!done) return;
    foreach (flips[index]) begin
      if (flips[index].in_ram) begin
        check(hdc_ram_flip_request(
              "u_buffer_ram", slot, ram_bit(flips[index].granule, flips[index].position)) == 0,
              "RAM flip refused");
      end
    end
    @(negedge clk);
    snoops[tag].undefined = lost;

    // One cycle of data ready reads the line into the queue, where it then waits
    data_pulse = 1;
    @(negedge clk);
    data_pulse = 0;
    done = 0;
    for (int waited = 0; waited < 10 && !done; waited++) begin
      @(negedge clk);
      done = data_valid;
    end
    check(done, "line not offered after its read");
    if (!done) return;
    repeat ($urandom_range(1, 6)) @(negedge clk);
    check(data_valid && !data_ready && !snoops[tag].data_seen, "line left the queue without ready");
    if (contain_late) contain = 1;

    // The entry against the reference encoding, then the queue flips
    entry = dut.u_data.u_out_queue.storage_q[0];
    expected = encode(lines[line].data, stored_poison);
    foreach (flips[index]) begin
      if (flips[index].in_ram) begin
        expected = flip_word(expected, flips[index].granule, flips[index].position);
      end
    end
    check(int'(entry.slot) == slot && int'(entry.tag) == tag, $sformatf(
          "queue holds slot %0d tag %0d, expected %0d and %0d", entry.slot, entry.tag, slot, tag));
    check(entry.word == expected, $sformatf(
          "queue round %0d: the entry is not the line as the RAM gave it", round));
    foreach (flips[index]) begin
      if (!flips[index].in_ram) begin
        entry.word = flip_word(entry.word, flips[index].granule, flips[index].position);
      end
    end
    capture_events = 1;
    flip_queue_entry(entry);
    @(negedge clk);
    $asserton(0, dut.u_data.u_out_queue.out_stable_a);
    $asserton(0, dut.u_data.data_stable_a);
    repeat ($urandom_range(0, 4)) @(negedge clk);

    // Credits come back: the line, its poison and one event by the reference
    hold_data = 0;
    done = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !done; waited++) begin
      @(negedge clk);
      done = snoops[tag].data_seen || !snoops[tag].live;
    end
    check(done, "queue round line not sent once data ready came back");
    repeat (4) @(negedge clk);
    capture_events = 0;
    if (done) begin
      check(last_data.poison == want_poison, $sformatf(
            "queue round %0d after %s: poison %0b, expected %0b",
            round,
            kind.name(),
            last_data.poison,
            want_poison
            ));
      for (int granule = 0; granule < int'(GRANULES); granule++) begin
        if (lost[granule]) continue;
        check(
            last_data.data[granule*GRANULE_BITS+:GRANULE_BITS] ==
                  lines[line].data[granule*GRANULE_BITS+:GRANULE_BITS],
            $sformatf("queue round %0d after %s: granule %0d differs", round, kind.name(), granule
            ));
      end
    end
    if (first < 0) begin
      check(events.size() == 0, $sformatf(
            "queue round %0d after %s: %0d events, expected none", round, kind.name(), events.size()
            ));
    end else begin
      check(events.size() == 1, $sformatf(
            "queue round %0d after %s: %0d events, expected one", round, kind.name(), events.size()
            ));
      if (events.size() > 0) begin
        check(events[0].src == ESRC_SNOOP && events[0].addr == addr_of(line
              ) && events[0].cls == ((lost != '0) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE), $sformatf(
              "queue round %0d after %s: event source %0d class %0d address %h",
              round,
              kind.name(),
              events[0].src,
              events[0].cls,
              events[0].addr
              ));
        check(events[0].syndrome == syndrome[first], $sformatf(
              "queue round %0d after %s: syndrome %h, expected %h of granule %0d",
              round,
              kind.name(),
              events[0].syndrome,
              syndrome[first],
              first
              ));
      end
      errors_expected[lost!='0]++;
      queue_events++;
    end
    events.delete();
    queue_runs[kind][stored_poison]++;
    if (contain_late) queue_contain_late++;
    else if (contain) queue_contained++;
    contain = 0;
  endtask

  // SEQUENCE
  initial begin : sequence_main
    build_columns();
    for (int line = 0; line < int'(LINES); line++) begin
      lines[line].held = HELD_CACHE;
      lines[line].state = mesi_e'($urandom_range(3));
      lines[line].data = random_line();
      lines[line].poison = ($urandom_range(9) == 0);
      lines[line].lock = -1;
      lines[line].unlock_at = 0;
      lines[line].victim = -1;
      lines[line].forwarded = 0;
      lines[line].snooped = 0;
    end
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      park_trk[slot] = -1;
      slot_tag[slot] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Random phases: readiness, bank latency, retries, locks, containment, data held in the buffer
    for (int phase = 0; phase < 10; phase++) begin
      snoop_rate = (phase % 3 == 0) ? 90 : 30;
      ready_rate = (phase % 4 == 1) ? 15 : 80;
      out_rate = (phase % 5 == 2) ? 10 : 75;
      lock_rate = (phase % 2 == 0) ? 20 : 5;
      latency_max = (phase % 3 == 1) ? 30 : 10;
      contain <= (phase == 7);
      if (phase % 3 == 2) begin
        repeat (CYCLES / 40) @(posedge clk);
        hold_data = 1;
        repeat (60) @(posedge clk);
        inject_flips(6);
        repeat (4) @(posedge clk);
        hold_data = 0;
        repeat (CYCLES / 40) @(posedge clk);
      end else begin
        repeat (CYCLES / 20) @(posedge clk);
      end
    end
    contain <= 1'b0;

    // Idle phase: single snoops with fixed bank timing, parked ones woken by a lock release
    snoop_rate = 0;
    repeat (300) @(posedge clk);
    idle_phase = 1;
    lock_rate  = 0;
    for (int index = 0; index < 200; index++) begin
      int line;
      int bank;
      int trk;
      @(negedge clk);
      line = $urandom_range(LINES - 1);
      bank = line % int'(BANKS);
      trk  = $urandom_range(TRACKERS - 1);
      if (index % 2 == 0 && lines[line].lock < 0 && !tracker_busy[bank][trk]) begin
        tracker_busy[bank][trk] = 1;
        lines[line].lock = trk;
        lines[line].unlock_at = cycle + $urandom_range(8, 40);
      end
      forced_line = line;
      snoop_rate  = 100;
      @(posedge clk);
      @(negedge clk);
      snoop_rate = 0;
      repeat (80) @(posedge clk);
    end
    idle_phase = 0;

    // Drain
    snoop_rate = 0;
    lock_rate  = 0;
    out_rate   = 100;
    ready_rate = 100;
    repeat (600) @(posedge clk);

    // Queue phase: lines held in the data queue while flips land there
    line_events = 0;
    for (int round = 0; round < int'(QUEUE_ROUNDS); round++) queue_round(round);
    line_events = 1;
    repeat (100) @(posedge clk);

    begin
      int live;
      live = 0;
      for (int tag = 0; tag < 256; tag++) if (snoops[tag].live) live++;
      check(live == 0, $sformatf("%0d snoops never answered", live));
    end
    check(host_credits == SLOTS, $sformatf("host holds %0d snoop credits at the end", host_credits
          ));
    check(frees == snoops_sent, $sformatf("%0d frees for %0d snoops", frees, snoops_sent));
    check(errors_seen[0] == errors_expected[0] && errors_seen[1] == errors_expected[1], $sformatf(
          "errors seen %0d/%0d, expected %0d/%0d",
          errors_seen[0],
          errors_seen[1],
          errors_expected[0],
          errors_expected[1]
          ));
    check(
        snoops_sent > 2000 && answers_by_result[SNR_WAIT] > 100 &&
            answers_by_result[SNR_VICTIM] > 20 && answers_by_result[SNR_RETRY] > 50 &&
            victim_forwards > 5,
        "too little traffic of some kind to mean anything");
    check(parked_wakes_same_cycle > 0, "no release came in the cycle of its WAIT answer");
    check(errors_expected[0] > 0 && errors_expected[1] > 0, "no flips landed");
    check(idle_count > 50 && park_count > 20, "too few idle snoops measured");
    for (int kind = 0; kind < int'(QUEUE_KINDS); kind++) begin
      check(queue_runs[kind][0] > 0 && queue_runs[kind][1] > 0, $sformatf(
            "queue flip kind %0d not run with and without stored poison", kind));
    end
    check(queue_contained > 0 && queue_contain_late > 0, "no queue round under containment");

    $display("tb_snoop %s: %0d snoops, answers %0d/%0d/%0d/%0d (answer/victim/wait/retry)",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", snoops_sent,
             answers_by_result[SNR_ANSWER], answers_by_result[SNR_VICTIM],
             answers_by_result[SNR_WAIT], answers_by_result[SNR_RETRY]);
    $display("tb_snoop: %0d victim forwards, %0d same-cycle wakes, %0d/%0d errors",
             victim_forwards, parked_wakes_same_cycle, errors_seen[0], errors_seen[1]);
    $display("tb_snoop: %0d queue rounds, %0d queue events, %0d contained, %0d contained late",
             QUEUE_ROUNDS, queue_events, queue_contained, queue_contain_late);
    $display("FIGURE snoop_idle_engine_cycles %0d limit %0d (%0d snoops)", idle_worst, IDLE_LIMIT,
             idle_count);
    $display("FIGURE snoop_release_to_response_cycles %0d limit %0d (%0d snoops)", park_worst,
             PARK_LIMIT, park_count);
    $display("tb_snoop: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_snoop: FAIL");
    else $display("tb_snoop: PASS");
    $finish;
  end

  // WATCHDOG
  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_snoop: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
