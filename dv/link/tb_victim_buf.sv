// Victim buffer testbench: grants, message sequences, write-back, view and retirement.

module tb_victim_buf;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 20000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned DIRTY = CFG.dirty_victims;
  localparam int unsigned NOTICES = CFG.clean_notices;
  localparam int unsigned ENTRIES = DIRTY + NOTICES;
  localparam int unsigned NOTICE_BASE = 16;
  localparam int unsigned WATCHDOG = CYCLES + 5000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      contain = 1'b0;
  csr_cfg_t                  csr;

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
  logic                      req_ready = 1'b0;
  d2h_req_t                  req;
  logic                      rsp_valid = 1'b0;
  h2d_rsp_t                  rsp = '0;
  logic                      d2h_data_valid;
  logic                      d2h_data_ready = 1'b0;
  bit                        d2h_data_due = 0;
  d2h_data_t                 d2h_data;
  logic                      hbm_valid;
  logic                      hbm_ready = 1'b0;
  hbm_wr_req_t               hbm_req;
  logic                      hbm_rsp_valid = 1'b0;
  hbm_wr_rsp_t               hbm_rsp = '0;
  logic                      snp_valid = 1'b0;
  logic                      snp_ready;
  vb_snp_req_t               snp = '0;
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
      .hbm_wr_ready_i     (hbm_ready),
      .hbm_wr_o           (hbm_req),
      .hbm_wr_rsp_valid_i (hbm_rsp_valid),
      .hbm_wr_rsp_i       (hbm_rsp),
      .snp_valid_i        (snp_valid),
      .snp_ready_o        (snp_ready),
      .snp_i              (snp),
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

  function automatic int view_index(int idx);
    return (idx >= int'(NOTICE_BASE)) ? idx - int'(NOTICE_BASE) + int'(DIRTY) : idx;
  endfunction

  // MODEL OF THE ENTRIES
  typedef enum int {
    STEP_NEW,  // allocated, request not yet seen
    STEP_SENT,  // request seen by the host
    STEP_ANSWERED,  // host answer sent
    STEP_WRITING,  // HBM write seen, response owed
    STEP_DONE  // may retire
  } step_e;

  typedef struct {
    vb_kind_e kind;
    line_addr_t addr;
    line_data_t line;
    logic poison;
    bit data_sent;  // bank has delivered the line
    longint unsigned data_time;
    longint unsigned visible_at;
    step_e step;
    bit pulled;  // WritePull, data owed
    int flip;  // flip kind, or -1
    int flip_granule;
    bit forwarded;  // a snoop took the line, the host answers WritePullDrop
    bit snooped;  // a snoop of the entry is in flight, the host holds its answer
  } victim_t;

  // Flips requested in the data RAM of a pulled line before it is read
  typedef enum int {
    FLIP_BIT,  // one data or check bit
    FLIP_TWO_BITS,  // two bits of one granule
    FLIP_POISON,  // the poison bit
    FLIP_POISON_FIRST,  // the poison bit and a bit of granule 0
    FLIP_POISON_OTHER  // the poison bit and a bit of another granule
  } flip_e;
  localparam int unsigned FLIP_KINDS = 5;
  localparam int unsigned POISON_BIT = LINE_BITS + LINE_CHECK_BITS;

  int unsigned flips_sent[FLIP_KINDS][2];  // by kind and stored poison, seen by the host

  // Entry bit of one of the 72 bits of a granule's code word, data first
  function automatic int granule_bit(int granule, int index);
    return (index < GRANULE_BITS) ? granule * GRANULE_BITS + index :
        LINE_BITS + granule * GRANULE_CHECK_BITS + index - GRANULE_BITS;
  endfunction

  function automatic string flip_name(int kind);
    flip_e value;
    value = flip_e'(kind);
    return value.name();
  endfunction

  function automatic bit flip_uncorrectable(int kind);
    return (kind == int'(FLIP_TWO_BITS)) || (kind == int'(FLIP_POISON_FIRST));
  endfunction

  victim_t victims[int];  // by victim index
  int unsigned next_line = 1;
  int unsigned retired[3];
  int unsigned allocated[3];
  int unsigned errors_expected[4];  // by class
  int unsigned errors_seen[4];
  int unsigned contain_steady = 0;
  int unsigned contain_clear = 0;

  // One flip anywhere is corrected with the poison bit kept. Two in one granule poison the line,
  // and that granule is compared only through the poison bit.
  function automatic line_data_t compared_data(int idx, line_data_t seen);
    line_data_t result;
    result = seen;
    if (victims[idx].flip >= 0 && flip_uncorrectable(victims[idx].flip)) begin
      result[victims[idx].flip_granule*64+:64] =
          victims[idx].line[victims[idx].flip_granule*64+:64];
    end
    return result;
  endfunction

  function automatic logic expected_poison(int idx);
    return victims[idx].poison || (victims[idx].flip >= 0 && flip_uncorrectable(victims[idx].flip));
  endfunction

  // Per bank
  int bank_used_dirty[BANKS];  // grant index just used, until the grant changes
  int bank_used_notice[BANKS];
  int bank_data_due_idx[BANKS];
  longint unsigned bank_data_due[BANKS];

  // Host and HBM
  typedef struct {
    int idx;
    h2d_rsp_op_e op;
    longint unsigned at;
  } answer_t;
  answer_t answers[$];
  typedef struct {
    int idx;
    logic error;
    longint unsigned at;
  } hbm_answer_t;
  hbm_answer_t hbm_answers[$];

  // Snoops from the snoop engine, by slot
  typedef struct {
    bit live;
    int idx;
    line_addr_t addr;
    h2d_snp_op_e op;
    d2h_rsp_op_e rsp;
    bit forward;
    line_data_t line;
    logic poison;
    bit rsp_seen;
    bit data_seen;
  } vb_snoop_t;
  vb_snoop_t vb_snoops[32];
  int unsigned snoops_sent = 0;
  int unsigned snoop_answers[8];
  int unsigned snoop_forwards = 0;
  int unsigned snoop_waited = 0;  // cycles a forwarding snoop waited for its line
  int snoop_rate = 10;

  int alloc_rate = 20;
  int ready_rate = 70;
  bit traffic = 0;

  always @(posedge clk) begin
    cycle++;
    contain_steady = contain ? contain_steady + 1 : 0;
    contain_clear  = contain ? 0 : contain_clear + 1;
    if (rst_n) begin
      // GRANTS
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (dirty_grant[bank].valid) begin
          int idx;
          idx = int'(dirty_grant[bank].idx);
          check(idx < int'(DIRTY), "dirty grant outside the dirty entries");
          check(!victims.exists(idx) || idx == bank_used_dirty[bank], $sformatf(
                "dirty grant %0d of an entry in use", idx));
          for (int other = 0; other < bank; other++) begin
            check(!dirty_grant[other].valid || dirty_grant[other].idx != dirty_grant[bank].idx,
                  "one dirty entry granted to two banks");
          end
        end else begin
          bank_used_dirty[bank] = -1;
        end
        if (notice_grant[bank].valid) begin
          int idx;
          idx = int'(notice_grant[bank].idx);
          check(idx >= int'(NOTICE_BASE) && idx < int'(NOTICE_BASE + NOTICES),
                "notice grant outside the notice entries");
          check(!victims.exists(idx) || idx == bank_used_notice[bank], $sformatf(
                "notice grant %0d of an entry in use", idx));
          for (int other = 0; other < bank; other++) begin
            check(!notice_grant[other].valid || notice_grant[other].idx != notice_grant[bank].idx,
                  "one notice entry granted to two banks");
          end
        end else begin
          bank_used_notice[bank] = -1;
        end
      end

      // RETIREMENT
      if (retire_valid) begin
        int found;
        found = -1;
        foreach (victims[idx]) if (victims[idx].addr == retire_addr) found = idx;
        check(found >= 0, "retirement of an unknown line");
        if (found >= 0) begin
          check(victims[found].step == STEP_DONE, $sformatf(
                "entry %0d retired in step %s", found, victims[found].step.name()));
          check(victims[found].data_sent || victims[found].kind == VB_CLEAN_NOTICE,
                "dirty entry retired before its data arrived");
          retired[victims[found].kind]++;
          victims.delete(found);
        end
      end

      // VIEW
      for (int index = 0; index < int'(ENTRIES); index++) begin
        int idx;
        bit expect_valid;
        idx = (index >= int'(DIRTY)) ? index - int'(DIRTY) + int'(NOTICE_BASE) : index;
        expect_valid = victims.exists(idx) && victims[idx].visible_at <= cycle;
        if (victims.exists(idx) && victims[idx].visible_at > cycle) continue;
        check(view[index].valid == expect_valid, $sformatf(
              "view of entry %0d valid %0b", idx, view[index].valid));
        if (expect_valid) check(view[index].addr == victims[idx].addr, "view address differs");
      end

      // REQUESTS TO THE HOST
      if (req_valid && req_ready) begin
        int idx;
        idx = int'(req.tag[4:0]);
        check(req.tag[8:5] == 4'b1000, "victim tag form");
        check(victims.exists(idx
              ) && victims[idx].step == STEP_NEW && victims[idx].kind != VB_DIRTY_DEVICE,
              "request of no waiting entry");
        if (victims.exists(idx)) begin
          check(req.addr == victims[idx].addr, "request address differs");
          check(
              req.op == ((victims[idx].kind == VB_CLEAN_NOTICE) ? D2H_CLEAN_EVICT :
                D2H_DIRTY_EVICT),
              "request opcode differs");
          victims[idx].step = STEP_SENT;
          begin
            answer_t answer;
            answer.idx = idx;
            answer.op = (victims[idx].kind == VB_CLEAN_NOTICE) ?
                H2D_GO_I : ($urandom_range(3) == 0) ? H2D_WRITE_PULL_DROP : H2D_WRITE_PULL;
            if (victims[idx].forwarded) answer.op = H2D_WRITE_PULL_DROP;
            answer.at = cycle + $urandom_range(1, 40);
            answers.push_back(answer);
          end
        end
      end
      req_ready <= ($urandom_range(99) < ready_rate);

      // EVICT DATA TO THE HOST
      // The line follows its handshake by a cycle
      if (d2h_data_due) begin
        int idx;
        idx = int'(d2h_data.tag[4:0]);
        check(d2h_data.tag[8:5] == 4'b1000 && d2h_data.kind == D2H_DATA_EVICT, "data tag form");
        check(victims.exists(idx) && victims[idx].pulled, "data without a write-pull");
        if (victims.exists(idx)) begin
          check(compared_data(idx, d2h_data.data) == victims[idx].line, $sformatf(
                "evict data of entry %0d differs", idx));
          if (contain_steady > 20) begin
            check(d2h_data.poison, "evict data not poisoned under containment");
          end else if (contain_clear > 20) begin
            check(d2h_data.poison == expected_poison(idx), $sformatf(
                  "evict data poison %0b, expected %0b", d2h_data.poison, expected_poison(idx)));
            if (victims[idx].flip >= 0) flips_sent[victims[idx].flip][victims[idx].poison]++;
          end
          victims[idx].pulled = 0;
          victims[idx].step   = STEP_DONE;
        end
      end
      d2h_data_due = d2h_data_valid && d2h_data_ready;
      d2h_data_ready <= ($urandom_range(99) < ready_rate);

      // HBM WRITE-BACK
      if (hbm_valid && hbm_ready) begin
        int idx;
        idx = int'(hbm_req.id);
        check(victims.exists(idx
              ) && victims[idx].kind == VB_DIRTY_DEVICE && victims[idx].step == STEP_NEW &&
                  victims[idx].data_sent,
              "HBM write of no entry");
        if (victims.exists(idx)) begin
          check(hbm_req.addr == victims[idx].addr - {csr.devmem_base, 6'b0},
                "HBM address is not the device memory offset");
          check(hbm_req.mask == '1 && compared_data(idx, hbm_req.data) == victims[idx].line,
                "HBM write data differs");
          if (contain_steady > 20) begin
            check(hbm_req.poison, "HBM write not poisoned under containment");
          end else if (contain_clear > 20) begin
            check(hbm_req.poison == expected_poison(idx), "HBM write poison differs");
          end
          victims[idx].step = STEP_WRITING;
          begin
            hbm_answer_t answer;
            answer.idx = idx;
            answer.error = ($urandom_range(19) == 0);
            answer.at = cycle + $urandom_range(1, 30);
            hbm_answers.push_back(answer);
          end
        end
      end
      hbm_ready <= ($urandom_range(99) < ready_rate);

      hbm_rsp_valid <= 1'b0;
      if (hbm_answers.size() > 0 && hbm_answers[0].at <= cycle) begin
        hbm_answer_t answer;
        answer = hbm_answers.pop_front();
        hbm_rsp_valid <= 1'b1;
        hbm_rsp.id <= hbm_local_id_t'(answer.idx);
        hbm_rsp.error <= answer.error;
        if (answer.error) errors_expected[ERR_UNCORRECTABLE]++;
        victims[answer.idx].step = STEP_DONE;
      end

      // HOST ANSWERS
      // A write-pull is answered only after the data is in the buffer long enough for a flip
      // to land in the RAM first.
      rsp_valid <= 1'b0;
      if (answers.size() > 0 && answers[0].at <= cycle) begin
        answer_t answer;
        int idx;
        answer = answers[0];
        idx = answer.idx;
        if (victims[idx].forwarded) answer.op = H2D_WRITE_PULL_DROP;
        if (!victims[idx].snooped && (answer.op != H2D_WRITE_PULL || (victims[idx].data_sent &&
            cycle > victims[idx].data_time + 12))) begin
          void'(answers.pop_front());
          rsp_valid <= 1'b1;
          rsp.op <= answer.op;
          rsp.tag <= {1'b1, 3'b000, 5'(idx)};
          if (answer.op == H2D_WRITE_PULL) begin
            victims[idx].pulled = 1;
            victims[idx].step   = STEP_ANSWERED;
            // Poisoned lines are flipped more often, so the poison bit is flipped from both values
            if ($urandom_range(99) < (victims[idx].poison ? 60 : 20)) begin
              flip_e kind;
              int granule;
              int other;
              int bit_a;
              int bit_b;
              kind = flip_e'($urandom_range(FLIP_KINDS - 1));
              granule = (kind == FLIP_POISON_FIRST) ? 0 : $urandom_range(GRANULES - 1);
              other = $urandom_range(1, GRANULES - 1);
              bit_a = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
              do begin
                bit_b = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
              end while (bit_b == bit_a);
              case (kind)
                FLIP_BIT: begin
                  check(hdc_ram_flip_request("u_data_ram", idx, bit_a) == 0, "flip refused");
                end
                FLIP_TWO_BITS: begin
                  check(hdc_ram_flip_request("u_data_ram", idx, bit_a) == 0, "flip refused");
                  check(hdc_ram_flip_request("u_data_ram", idx, bit_b) == 0, "flip refused");
                end
                FLIP_POISON: begin
                  check(hdc_ram_flip_request("u_data_ram", idx, POISON_BIT) == 0, "flip refused");
                end
                FLIP_POISON_FIRST: begin
                  check(hdc_ram_flip_request("u_data_ram", idx, POISON_BIT) == 0, "flip refused");
                  check(hdc_ram_flip_request("u_data_ram", idx, bit_a) == 0, "flip refused");
                end
                default: begin
                  check(hdc_ram_flip_request("u_data_ram", idx, POISON_BIT) == 0, "flip refused");
                  check(hdc_ram_flip_request(
                        "u_data_ram", idx, granule_bit(other, $urandom_range(GRANULE_BITS - 1))
                        ) == 0, "flip refused");
                end
              endcase
              victims[idx].flip = int'(kind);
              victims[idx].flip_granule = granule;
              errors_expected[flip_uncorrectable(kind)?ERR_UNCORRECTABLE : ERR_CORRECTABLE]++;
            end
          end else begin
            victims[idx].step = STEP_DONE;
          end
        end
      end

      // ERRORS
      if (err.valid) begin
        check(err.src == ESRC_VICTIM, "error of a foreign source");
        errors_seen[err.cls]++;
      end

      // SNOOP ANSWERS
      if (snp_rsp_valid) begin
        int slot;
        slot = int'(snp_rsp.slot);
        check(vb_snoops[slot].live && !vb_snoops[slot].rsp_seen, $sformatf(
              "snoop answer for slot %0d that waits for none", slot));
        if (vb_snoops[slot].live) begin
          check(snp_rsp.rsp == vb_snoops[slot].rsp && snp_rsp.data == vb_snoops[slot].forward,
                $sformatf(
                "snoop of entry %0d answered %0d data %0b, expected %0d data %0b",
                vb_snoops[slot].idx,
                snp_rsp.rsp,
                snp_rsp.data,
                vb_snoops[slot].rsp,
                vb_snoops[slot].forward
                ));
          vb_snoops[slot].rsp_seen = 1;
          snoop_answers[snp_rsp.rsp]++;
        end
      end
      if (snp_data_valid) begin
        int slot;
        slot = int'(snp_data.slot);
        check(vb_snoops[slot].live && vb_snoops[slot].forward && !vb_snoops[slot].data_seen,
              $sformatf("snoop data for slot %0d that expects none", slot));
        if (vb_snoops[slot].live) begin
          check(snp_data.data == vb_snoops[slot].line, "snoop data differs from the victim");
          if (contain_steady > 20) begin
            check(snp_data.poison, "snoop data not poisoned under containment");
          end else if (contain_clear > 20) begin
            check(snp_data.poison == vb_snoops[slot].poison, $sformatf(
                  "snoop data poison %0b, expected %0b", snp_data.poison, vb_snoops[slot].poison));
          end
          vb_snoops[slot].data_seen = 1;
          snoop_forwards++;
        end
      end
      for (int slot = 0; slot < 32; slot++) begin
        if (vb_snoops[slot].live && vb_snoops[slot].rsp_seen &&
            (vb_snoops[slot].data_seen || !vb_snoops[slot].forward)) begin
          vb_snoops[slot].live = 0;
          if (victims.exists(
                  vb_snoops[slot].idx
              ) && victims[vb_snoops[slot].idx].addr == vb_snoops[slot].addr) begin
            victims[vb_snoops[slot].idx].snooped = 0;
          end
        end
      end
      if (dut.snoop_forward && !dut.state_q[dut.snoop_entry].data_here) snoop_waited++;

      // SNOOPS TO THE BUFFER
      // The expected answer is fixed at the handshake, because the host answers no eviction of
      // a line while its snoop is in flight.
      if (snp_valid && snp_ready) begin
        int slot;
        int idx;
        slot = int'(snp.slot);
        idx = (int'(snp.idx) >= int'(DIRTY)) ? int'(snp.idx) - int'(DIRTY) + int'(NOTICE_BASE) :
            int'(snp.idx);
        vb_snoops[slot].live = 1;
        vb_snoops[slot].idx = idx;
        vb_snoops[slot].addr = snp.addr;
        vb_snoops[slot].op = snp.op;
        vb_snoops[slot].rsp_seen = 0;
        vb_snoops[slot].data_seen = 0;
        vb_snoops[slot].forward = 0;
        vb_snoops[slot].rsp = RSP_I_HIT_I;
        if (victims.exists(
                idx
            ) && victims[idx].addr == snp.addr && victims[idx].kind == VB_DIRTY_HOST &&
                !victims[idx].forwarded &&
                (victims[idx].step == STEP_NEW || victims[idx].step == STEP_SENT)) begin
          vb_snoops[slot].forward = 1;
          vb_snoops[slot].rsp = (snp.op == SNP_CUR) ? RSP_V_FWD_V : RSP_I_FWD_M;
          vb_snoops[slot].line = victims[idx].line;
          vb_snoops[slot].poison = victims[idx].poison;
          if (snp.op != SNP_CUR) victims[idx].forwarded = 1;
        end
        snp_valid <= 1'b0;
        snoops_sent++;
      end
      if ((!snp_valid || snp_ready) && traffic && $urandom_range(99) < snoop_rate) begin
        int slot;
        int idx;
        line_addr_t addr;
        slot = $urandom_range(31);
        idx = ($urandom_range(1) == 0) ? $urandom_range(DIRTY - 1) :
            $urandom_range(NOTICE_BASE, NOTICE_BASE + NOTICES - 1);
        // One snoop per line and per slot, and none while the line's write-pull data is owed
        if (!vb_snoops[slot].live && !(snp_valid && int'(snp.slot) == slot) && !(victims.exists(
                idx
            ) && (victims[idx].snooped || victims[idx].step == STEP_ANSWERED)) &&
                !(snp_valid && int'(snp.idx) == idx)) begin
          snp_valid <= 1'b1;
          snp.slot <= snp_slot_t'(slot);
          snp.op <= h2d_snp_op_e'($urandom_range(2));
          snp.idx <= vb_idx_t'(view_index(idx));
          // Mostly the entry's own line, sometimes a line the entry does not hold. The host holds
          // its answer to the eviction from the moment it sends the snoop.
          if (victims.exists(idx) && $urandom_range(9) != 0) begin
            addr = victims[idx].addr;
            victims[idx].snooped = 1;
          end else begin
            addr = {2'b01, 8'($urandom), 32'($urandom)};
          end
          snp.addr <= addr;
        end
      end

      // BANK DATA
      data_valid <= '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_data_due_idx[bank] >= 0 && bank_data_due[bank] <= cycle) begin
          int idx;
          idx = bank_data_due_idx[bank];
          data_valid[bank] <= 1'b1;
          data[bank].idx <= vb_idx_t'(idx);
          data[bank].poison <= victims[idx].poison;
          data[bank].data <= victims[idx].line;
          victims[idx].data_sent  = 1;
          victims[idx].data_time  = cycle;
          bank_data_due_idx[bank] = -1;
        end
      end

      // BANK ALLOCATIONS
      alloc_valid <= '0;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (traffic && $urandom_range(99) < alloc_rate) begin
          vb_kind_e kind;
          int idx;
          kind = vb_kind_e'($urandom_range(2));
          idx  = -1;
          if (kind == VB_CLEAN_NOTICE && notice_grant[bank].valid &&
              int'(notice_grant[bank].idx) != bank_used_notice[bank]) begin
            idx = int'(notice_grant[bank].idx);
            bank_used_notice[bank] = idx;
          end else if (kind != VB_CLEAN_NOTICE && dirty_grant[bank].valid &&
                       int'(dirty_grant[bank].idx) != bank_used_dirty[bank] &&
                       bank_data_due_idx[bank] < 0) begin
            idx = int'(dirty_grant[bank].idx);
            bank_used_dirty[bank] = idx;
            bank_data_due_idx[bank] = idx;
            // Some lines come late, so the host can answer before the data is here
            bank_data_due[bank] = cycle +
                (($urandom_range(3) == 0) ? $urandom_range(20, 60) : $urandom_range(1, 8));
          end
          if (idx >= 0) begin
            victim_t victim;
            victim.kind = kind;
            victim.addr = {2'b10, 8'(bank), 32'(next_line++)};
            victim.line = random_line();
            victim.poison = ($urandom_range(7) == 0);
            victim.data_sent = (kind == VB_CLEAN_NOTICE);
            victim.data_time = cycle;
            victim.visible_at = cycle + 2;
            victim.step = STEP_NEW;
            victim.pulled = 0;
            victim.flip = -1;
            victim.flip_granule = 0;
            victim.forwarded = 0;
            victim.snooped = 0;
            victims[idx] = victim;
            allocated[kind]++;
            alloc_valid[bank] <= 1'b1;
            alloc[bank].idx   <= vb_idx_t'(idx);
            alloc[bank].kind  <= kind;
            alloc[bank].addr  <= victim.addr;
          end
        end
      end
    end
  end

  initial begin : sequence_main
    csr = '0;
    csr.devmem_base = 36'h8_0000_0000 + 36'($urandom_range(1 << 20));
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      bank_used_dirty[bank]   = -1;
      bank_used_notice[bank]  = -1;
      bank_data_due_idx[bank] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // Every bank holds a dirty and a notice grant once the buffer has settled
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      check(dirty_grant[bank].valid == (bank < int'(DIRTY)) && notice_grant[bank].valid, $sformatf(
            "bank %0d holds no grant after reset", bank));
    end

    traffic = 1;
    for (int phase = 0; phase < 8; phase++) begin
      alloc_rate = (phase % 2 == 0) ? 30 : 5;
      snoop_rate = (phase % 4 == 1) ? 20 : ((phase % 4 == 3) ? 0 : 8);
      ready_rate = (phase % 3 == 2) ? 10 : 80;
      contain <= (phase == 6);
      repeat (CYCLES / 8) @(posedge clk);
    end

    traffic = 0;
    contain <= 1'b0;
    ready_rate = 100;
    repeat (500) @(posedge clk);
    for (int slot = 0; slot < 32; slot++) begin
      check(!vb_snoops[slot].live, $sformatf("snoop of slot %0d never answered", slot));
    end
    check(
        snoops_sent > 500 && snoop_answers[RSP_I_FWD_M] > 20 && snoop_answers[RSP_V_FWD_V] > 10 &&
            snoop_answers[RSP_I_HIT_I] > 100 && snoop_waited > 0,
        "too few snoops of each kind to mean anything");
    check(victims.num() == 0, $sformatf("%0d entries never retired", victims.num()));
    for (int kind = 0; kind < 3; kind++) begin
      check(retired[kind] == allocated[kind] && allocated[kind] > 100, $sformatf(
            "kind %0d: %0d allocated, %0d retired", kind, allocated[kind], retired[kind]));
    end
    check(
        errors_seen[ERR_CORRECTABLE] == errors_expected[ERR_CORRECTABLE] &&
          errors_seen[ERR_UNCORRECTABLE] == errors_expected[ERR_UNCORRECTABLE] &&
          errors_expected[ERR_CORRECTABLE] > 0 && errors_expected[ERR_UNCORRECTABLE] > 0,
        $sformatf(
        "errors seen %0d/%0d, expected %0d/%0d",
        errors_seen[ERR_CORRECTABLE],
        errors_seen[ERR_UNCORRECTABLE],
        errors_expected[ERR_CORRECTABLE],
        errors_expected[ERR_UNCORRECTABLE]
        ));
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      check(dirty_grant[bank].valid == (bank < int'(DIRTY)) && notice_grant[bank].valid, $sformatf(
            "bank %0d holds no grant at the end", bank));
    end
    for (int kind = 0; kind < int'(FLIP_KINDS); kind++) begin
      string name;
      name = flip_name(kind);
      $display("tb_victim_buf: %s sent on %0d clean and %0d poisoned lines", name,
               flips_sent[kind][0], flips_sent[kind][1]);
      check(flips_sent[kind][0] + flips_sent[kind][1] > 0, {"no line sent after ", name});
      if (kind >= int'(FLIP_POISON)) begin
        check(flips_sent[kind][0] > 0 && flips_sent[kind][1] > 0, {
              name, " not sent on both clean and poisoned lines"});
      end
    end

    $display("tb_victim_buf %s: %0d/%0d/%0d retired, %0d/%0d errors",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", retired[VB_DIRTY_HOST],
             retired[VB_DIRTY_DEVICE], retired[VB_CLEAN_NOTICE], errors_seen[ERR_CORRECTABLE],
             errors_seen[ERR_UNCORRECTABLE]);
    $display(
        "tb_victim_buf: %0d snoops, %0d RspIFwdM, %0d RspVFwdV, %0d RspIHitI, %0d cycles waiting for a line",
        snoops_sent, snoop_answers[RSP_I_FWD_M], snoop_answers[RSP_V_FWD_V],
        snoop_answers[RSP_I_HIT_I], snoop_waited);
    $display("tb_victim_buf: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_victim_buf: FAIL");
    else $display("tb_victim_buf: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_victim_buf: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
