// Bias lookup testbench: lookups, table reads, entry ECC, fatal reads, and the flip queue and sequencer.

module tb_bias;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 20000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ENTRIES = CFG.bias_entries;
  localparam int unsigned READS = CFG.bias_reads;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices;
  localparam int unsigned HM_TRACKERS = MAX_HM_TRACKERS;
  localparam int unsigned HIT_LATENCY = 3;  // lookup handshake to answer on a hit
  localparam int unsigned WATCHDOG = CYCLES + 600000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  csr_cfg_t                                     csr;

  logic         [      BANKS-1:0]               req_valid = '0;
  logic         [      BANKS-1:0]               req_ready;
  bias_req_t    [      BANKS-1:0]               req = '0;
  logic         [      BANKS-1:0]               rsp_valid;
  bias_rsp_t    [      BANKS-1:0]               rsp;
  logic                                         rd_valid;
  logic                                         rd_ready = 1'b0;
  hbm_rd_req_t                                  rd;
  logic                                         rd_rsp_valid = 1'b0;
  hbm_rd_rsp_t                                  rd_rsp = '0;
  logic                                         wr_valid;
  logic                                         wr_ready = 1'b0;
  hbm_wr_req_t                                  wr;
  logic                                         wr_rsp_valid = 1'b0;
  hbm_wr_rsp_t                                  wr_rsp = '0;
  err_event_t                                   err;
  logic                                         fatal;

  // Host memory engine lookups
  logic                                         hm_valid = 1'b0;
  logic                                         hm_ready;
  bias_req_t                                    hm_req = '0;
  logic                                         hm_rsp_valid;
  bias_rsp_t                                    hm_rsp;

  // Flip queue and sequencer surroundings
  logic                                         flip_push = 1'b0;
  flip_cmd_t                                    flip_cmd = '0;
  flip_status_t                                 flip_status;
  logic                                         flip_done;
  logic                                         hold_valid;
  page_addr_t                                   hold_page;
  logic         [      PORTS-1:0][RD_SLOTS-1:0] port_rd_busy = '0;
  logic         [      PORTS-1:0][WR_SLOTS-1:0] port_wr_busy = '0;
  logic                                         pass_valid;
  logic                                         pass_ready = 1'b0;
  flip_pass_t                                   pass;
  logic                                         pass_done = 1'b0;
  vb_view_t     [ VB_ENTRIES-1:0]               vb_view = '0;
  logic                                         hm_flip_active;
  logic         [HM_TRACKERS-1:0]               hm_rd_busy = '0;
  logic         [HM_TRACKERS-1:0]               hm_wr_busy = '0;

  hdc_bias #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .csr_i             (csr),
      .bank_req_valid_i  (req_valid),
      .bank_req_ready_o  (req_ready),
      .bank_req_i        (req),
      .bank_rsp_valid_o  (rsp_valid),
      .bank_rsp_o        (rsp),
      .hbm_rd_valid_o    (rd_valid),
      .hbm_rd_ready_i    (rd_ready),
      .hbm_rd_o          (rd),
      .hbm_rd_rsp_valid_i(rd_rsp_valid),
      .hbm_rd_rsp_i      (rd_rsp),
      .hbm_rd_rsp_logged_i(1'b0),
      .hbm_wr_valid_o    (wr_valid),
      .hbm_wr_ready_i    (wr_ready),
      .hbm_wr_o          (wr),
      .hbm_wr_rsp_valid_i(wr_rsp_valid),
      .hbm_wr_rsp_i      (wr_rsp),
      .hm_req_valid_i    (hm_valid),
      .hm_req_ready_o    (hm_ready),
      .hm_req_i          (hm_req),
      .hm_rsp_valid_o    (hm_rsp_valid),
      .hm_rsp_o          (hm_rsp),
      .flip_push_i       (flip_push),
      .flip_cmd_i        (flip_cmd),
      .flip_status_o     (flip_status),
      .flip_done_o       (flip_done),
      .hold_valid_o      (hold_valid),
      .hold_page_o       (hold_page),
      .port_rd_busy_i    (port_rd_busy),
      .port_wr_busy_i    (port_wr_busy),
      .flip_pass_valid_o (pass_valid),
      .flip_pass_ready_i (pass_ready),
      .flip_pass_o       (pass),
      .flip_pass_done_i  (pass_done),
      .vb_view_i         (vb_view),
      .hm_flip_active_o  (hm_flip_active),
      .hm_rd_busy_i      (hm_rd_busy),
      .hm_wr_busy_i      (hm_wr_busy),
      .err_o             (err),
      .fatal_o           (fatal)
  );

  always #1 clk = !clk;

  int unsigned failures = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // BIAS TABLE MODEL
  // Table word w holds the bits of pages 64w to 64w+63 past DEVMEM_BASE.
  function automatic logic [63:0] table_word(longint unsigned word);
    logic [63:0] value;
    value = {32'(word * 32'h9e3779b9), 32'(word ^ 32'h5bd1e995)};
    return value ^ (value << 13) ^ (value >> 7);
  endfunction

  // Flips change words. The bias cache must show a change from the cycle the table write is
  // first presented (the bit changes the cycle before), and HBM holds it from the B response.
  typedef struct {
    longint unsigned at;
    logic [63:0] value;
  } change_t;
  change_t changes[longint unsigned][$];  // by word, oldest first
  logic [63:0] hbm_words[longint unsigned];  // words HBM holds after acknowledged writes

  function automatic logic [63:0] word_at(longint unsigned word, longint unsigned when);
    logic [63:0] value;
    value = table_word(word);
    if (changes.exists(word)) begin
      for (int change = 0; change < changes[word].size(); change++) begin
        if (changes[word][change].at <= when) value = changes[word][change].value;
      end
    end
    return value;
  endfunction

  function automatic logic [63:0] hbm_word(longint unsigned word);
    return hbm_words.exists(word) ? hbm_words[word] : table_word(word);
  endfunction

  function automatic longint unsigned word_of(page_addr_t page);
    return longint'(page - csr.devmem_base) >> 6;
  endfunction

  function automatic bias_e expected_bias(page_addr_t page);
    page_addr_t index;
    index = page - csr.devmem_base;
    return bias_e'(word_at(longint'(index >> 6), cycle) [index[5:0]]);
  endfunction

  // The window as the register description gives it: every page from the base up to, not
  // including, base plus size, and no page when that sum runs past the top
  typedef logic [PAGE_ADDR_W:0] page_end_t;  // a page number up to the top, inclusive
  page_end_t window_end;

  function automatic logic in_window(page_addr_t page);
    return (window_end <= {1'b1, PAGE_ADDR_W'(0)}) && (page >= csr.devmem_base) &&
        ({1'b0, page} < window_end);
  endfunction

  // The registered limit: base plus size, kept at the top and wrapped past it
  task automatic set_window(input page_addr_t base, input page_addr_t size);
    csr.devmem_base = base;
    window_end = {1'b0, base} + {1'b0, size};
    csr.devmem_limit = (window_end > {1'b1, PAGE_ADDR_W'(0)}) ?
        {1'b0, window_end[PAGE_ADDR_W-1:0]} : window_end;
  endtask

  // A lookup in flight across a change may see either value, one accepted later only the new
  function automatic logic bias_allowed(page_addr_t page, longint unsigned accepted, bias_e bias);
    page_addr_t index;
    longint unsigned word;
    logic allowed;
    if (!in_window(page)) return bias == BIAS_HOST;
    index = page - csr.devmem_base;
    word = longint'(index >> 6);
    allowed = (word_at(word, accepted) [index[5:0]] == bias);
    if (changes.exists(word)) begin
      for (int change = 0; change < changes[word].size(); change++) begin
        if (changes[word][change].at > accepted && changes[word][change].value[index[5:0]] == bias) begin
          allowed = 1;
        end
      end
    end
    return allowed;
  endfunction

  // LOOKUPS
  typedef struct {
    page_addr_t page;
    longint unsigned accepted;
  } lookup_t;
  lookup_t open_lookups[int];  // by tag {bank, tracker}
  int unsigned answered = 0;
  longint unsigned last_latency = 0;
  int unsigned table_reads = 0;
  int unsigned reads_out = 0;
  int unsigned reads_out_peak = 0;
  int unsigned errors_seen[4];
  int unsigned fatal_reports = 0;
  bit poison_next_read = 0;
  bit poison_answer_armed = 0;  // the next answer comes from a poisoned table read
  int unsigned poison_answers = 0;
  bit reads_held = 0;  // slave holds every answer
  bit traffic = 0;
  int request_rate = 30;
  longint unsigned word_pool[$];  // table words the random lookups use

  // A table read returns HBM as it stands at the read handshake, so a read that overtakes an
  // outstanding table write returns the old word.
  typedef struct {
    hbm_local_id_t id;
    line_addr_t addr;
    longint unsigned at;
    line_data_t data;
  } table_read_t;
  table_read_t table_pending[$];

  function automatic page_addr_t page_of_word(longint unsigned word);
    return csr.devmem_base + page_addr_t'(word * 64 + $urandom_range(63));
  endfunction

  // Lookups queued by the directed tests, one bank at a time
  typedef struct {
    int bank;
    page_addr_t page;
  } directed_t;
  directed_t directed[$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // ANSWERS
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (rsp_valid[bank]) begin
          int tag;
          tag = int'(rsp[bank].tag);
          check(rsp[bank].tag[7:5] == 3'(bank), "answer sent to the wrong bank");
          check(open_lookups.exists(tag), $sformatf("answer for tag %h with no lookup", tag));
          if (open_lookups.exists(tag) && poison_answer_armed) begin
            check(rsp[bank].bias == BIAS_DEVICE, "a poisoned table read not answered as device bias");
            poison_answers++;
            open_lookups.delete(tag);
            answered++;
          end else if (open_lookups.exists(tag)) begin
            check(bias_allowed(open_lookups[tag].page, open_lookups[tag].accepted, rsp[bank].bias),
                  $sformatf(
                  "bias of page %h (word %0d, looked up at %0d) is %0d, expected %0d",
                  open_lookups[tag].page,
                  word_of(
                      open_lookups[tag].page
                  ),
                  open_lookups[tag].accepted,
                  rsp[bank].bias,
                  expected_bias(
                      open_lookups[tag].page
                  )
                  ));
            last_latency = cycle - open_lookups[tag].accepted;
            open_lookups.delete(tag);
            answered++;
          end
        end
      end

      // LOOKUP HANDSHAKES AND NEW LOOKUPS
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (req_valid[bank] && req_ready[bank]) begin
          lookup_t lookup;
          lookup.page = req[bank].page;
          lookup.accepted = cycle;
          open_lookups[int'(req[bank].tag)] = lookup;
          req_valid[bank] <= 1'b0;
        end
        if (!req_valid[bank] || req_ready[bank]) begin
          int pick;
          pick = -1;
          foreach (directed[index]) if (pick < 0 && directed[index].bank == bank) pick = index;
          if (pick >= 0 || (traffic && $urandom_range(99) < request_rate)) begin
            int tracker;
            int tries;
            tries = 0;
            do begin
              tracker = $urandom_range(31);
              tries++;
            end while ((open_lookups.exists(
                {bank[2:0], 5'(tracker)}
            ) || (req_valid[bank] && req[bank].tag[4:0] == 5'(tracker))) && tries < 64);
            if (!open_lookups.exists(
                    {bank[2:0], 5'(tracker)}
                ) && !(req_valid[bank] && req[bank].tag[4:0] == 5'(tracker))) begin
              req_valid[bank] <= 1'b1;
              req[bank].tag   <= {3'(bank), 5'(tracker)};
              if (pick >= 0) begin
                req[bank].page <= directed[pick].page;
                directed.delete(pick);
              end else begin
                req[bank].page <= page_of_word(word_pool[$urandom_range(word_pool.size()-1)]);
              end
            end
          end
        end
      end

      // TABLE READS
      if (rd_valid && rd_ready) begin
        table_read_t item;
        longint unsigned first_word;
        item.id = rd.id;
        item.addr = rd.addr;
        item.at = cycle + $urandom_range(4, 60);
        first_word = longint'(rd.addr - csr.bias_table_base) * 8;
        for (int granule = 0; granule < GRANULES; granule++) begin
          item.data[granule*64+:64] = hbm_word(first_word + granule);
        end
        check_table_read(rd.addr);
        foreach (table_pending[index]) begin
          check(table_pending[index].id != rd.id, "table read id reused while open");
        end
        table_pending.push_back(item);
        table_reads++;
        reads_out++;
        if (reads_out > reads_out_peak) reads_out_peak = reads_out;
        check(reads_out <= READS, $sformatf("%0d table reads outstanding", reads_out));
      end
      rd_ready <= ($urandom_range(99) < 70);

      rd_rsp_valid <= 1'b0;
      if (!reads_held && table_pending.size() > 0) begin
        int pick;
        pick = $urandom_range(table_pending.size() - 1);
        if (table_pending[pick].at <= cycle) begin
          table_read_t item;
          item = table_pending[pick];
          table_pending.delete(pick);
          rd_rsp_valid <= 1'b1;
          rd_rsp.id <= item.id;
          rd_rsp.data <= item.data;
          rd_rsp.poison <= poison_next_read;
          poison_next_read = 0;
          reads_out--;
        end
      end

      // ERRORS
      if (err.valid) begin
        errors_seen[err.cls]++;
        if (err.cls == ERR_FATAL) begin
          check(err.src == ESRC_BIAS_HBM, "fatal error of the wrong source");
          fatal_reports++;
        end else begin
          check(err.src == ESRC_BIAS, "entry error of the wrong source");
        end
      end
    end
  end


  // HOST MEMORY ENGINE LOOKUPS
  // The tag is the host-memory tracker. A page outside the window is answered as host bias.
  lookup_t open_hm[int];
  int unsigned hm_answered = 0;
  int unsigned hm_rate = 0;
  page_addr_t hm_directed[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (hm_rsp_valid) begin
        int tag;
        tag = int'(hm_rsp.tag);
        check(open_hm.exists(tag), $sformatf("host answer for tag %h with no lookup", tag));
        if (open_hm.exists(tag)) begin
          check(bias_allowed(open_hm[tag].page, open_hm[tag].accepted, hm_rsp.bias), $sformatf(
                "host lookup of page %h answered %0d", open_hm[tag].page, hm_rsp.bias));
          open_hm.delete(tag);
          hm_answered++;
        end
      end
      if (hm_valid && hm_ready) begin
        lookup_t lookup;
        lookup.page = hm_req.page;
        lookup.accepted = cycle;
        open_hm[int'(hm_req.tag)] = lookup;
        hm_valid <= 1'b0;
      end
      if (!hm_valid || hm_ready) begin
        if (hm_directed.size() > 0 || (traffic && $urandom_range(99) < hm_rate)) begin
          int tracker;
          int tries;
          tries = 0;
          do begin
            tracker = $urandom_range(HM_TRACKERS - 1);
            tries++;
          end while ((open_hm.exists(
              tracker
          ) || (hm_valid && int'(hm_req.tag) == tracker)) && tries < 64);
          if (!open_hm.exists(tracker) && !(hm_valid && int'(hm_req.tag) == tracker)) begin
            hm_valid   <= 1'b1;
            hm_req.tag <= trk_id_t'(tracker);
            if (hm_directed.size() > 0) begin
              hm_req.page <= hm_directed.pop_front();
            end else if ($urandom_range(99) < 15) begin
              hm_req.page <= ($urandom_range(1)) ? page_addr_t'(window_end) + page_addr_t
                  '($urandom_range(4095)) : csr.devmem_base - page_addr_t'($urandom_range(1, 4095));
            end else begin
              hm_req.page <= page_of_word(word_pool[$urandom_range(word_pool.size()-1)]);
            end
          end
        end
      end
    end
  end

  // PORT AND HOST MEMORY ENGINE BUSY BITMAPS
  // Bits rise at random and clear after a random time. A few live very long, to show that a
  // step waits only for what was busy when it looked.
  longint unsigned rd_expire[PORTS][RD_SLOTS];
  longint unsigned wr_expire[PORTS][WR_SLOTS];
  longint unsigned hm_rd_expire[HM_TRACKERS];
  longint unsigned hm_wr_expire[HM_TRACKERS];
  int unsigned busy_rate = 0;  // percent per port and cycle
  int unsigned busy_life = 150;
  int unsigned long_busy_rate = 0;  // per mille, lives 4000 cycles

  function automatic longint unsigned busy_lifetime();
    if ($urandom_range(999) < long_busy_rate) return 4000;
    return longint'($urandom_range(1, busy_life));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      port_rd_busy <= '0;
      port_wr_busy <= '0;
      hm_rd_busy   <= '0;
      hm_wr_busy   <= '0;
    end else begin
      for (int port = 0; port < int'(PORTS); port++) begin
        for (int slot = 0; slot < int'(RD_SLOTS); slot++) begin
          if (port_rd_busy[port][slot] && rd_expire[port][slot] <= cycle)
            port_rd_busy[port][slot] <= 1'b0;
        end
        for (int slot = 0; slot < int'(WR_SLOTS); slot++) begin
          if (port_wr_busy[port][slot] && wr_expire[port][slot] <= cycle)
            port_wr_busy[port][slot] <= 1'b0;
        end
        if ($urandom_range(99) < busy_rate) begin
          int slot;
          slot = $urandom_range(RD_SLOTS - 1);
          if (!port_rd_busy[port][slot]) begin
            port_rd_busy[port][slot] <= 1'b1;
            rd_expire[port][slot] = cycle + busy_lifetime();
          end
          slot = $urandom_range(WR_SLOTS - 1);
          if (!port_wr_busy[port][slot]) begin
            port_wr_busy[port][slot] <= 1'b1;
            wr_expire[port][slot] = cycle + busy_lifetime();
          end
        end
      end
      for (int tracker = 0; tracker < int'(HM_TRACKERS); tracker++) begin
        if (hm_rd_busy[tracker] && hm_rd_expire[tracker] <= cycle) hm_rd_busy[tracker] <= 1'b0;
        if (hm_wr_busy[tracker] && hm_wr_expire[tracker] <= cycle) hm_wr_busy[tracker] <= 1'b0;
      end
      if ($urandom_range(99) < busy_rate) begin
        int tracker;
        tracker = $urandom_range(HM_TRACKERS - 1);
        if (!hm_rd_busy[tracker]) begin
          hm_rd_busy[tracker] <= 1'b1;
          hm_rd_expire[tracker] = cycle + busy_lifetime();
        end
        tracker = $urandom_range(HM_TRACKERS - 1);
        if (!hm_wr_busy[tracker]) begin
          hm_wr_busy[tracker] <= 1'b1;
          hm_wr_expire[tracker] = cycle + busy_lifetime();
        end
      end
    end
  end

  // VICTIM VIEW
  // Background entries hold lines of random pages, at times of the page being flipped, until
  // its flush has been asked for. A flush pass leaves up to three entries of its page.
  longint unsigned vb_expire[VB_ENTRIES];
  bit vb_live[VB_ENTRIES];  // claimed this cycle or earlier
  int unsigned victim_rate = 0;  // percent per cycle
  page_addr_t flip_page_now = '0;
  bit flip_page_live = 0;  // background entries of the flipping page still allowed

  task automatic add_victim(input page_addr_t page, input int unsigned life);
    for (int entry = 0; entry < int'(VB_ENTRIES); entry++) begin
      if (!vb_live[entry]) begin
        vb_live[entry] = 1;
        vb_view[entry].valid <= 1'b1;
        vb_view[entry].addr  <= {page, 6'($urandom_range(63))};
        vb_expire[entry] = cycle + longint'(life);
        return;
      end
    end
  endtask

  // MAINTENANCE ENGINE
  bit passes_frozen = 0;
  bit pass_busy = 0;
  longint unsigned pass_done_at = 0;
  flip_pass_t pass_taken;

  // HBM TABLE WRITES
  bit b_held = 0;  // hold the B response of the table write
  bit fail_next_write = 0;
  bit write_open = 0;  // presented and not yet acknowledged
  bit write_taken = 0;
  longint unsigned b_at = 0;
  line_addr_t write_addr;
  longint unsigned write_word;
  logic [63:0] write_value;
  int unsigned table_writes = 0;
  int unsigned write_errors = 0;

  // FLIP MONITOR
  typedef struct {
    page_addr_t page;
    bias_e to;
  } flip_t;
  typedef enum {
    MON_IDLE,
    MON_HOLD,
    MON_FLUSH,
    MON_FLUSHED,
    MON_OWN,
    MON_OWNED,
    MON_WRITE,
    MON_ACKED
  } mon_e;

  flip_t flips_queued[$];
  mon_e mon = MON_IDLE;
  int unsigned flips_done = 0;
  int unsigned flips_pushed = 0;
  int unsigned own_passes = 0;
  int unsigned flush_passes = 0;
  logic [PORTS-1:0][RD_SLOTS-1:0] hold_rd_pending;
  logic [PORTS-1:0][WR_SLOTS-1:0] hold_wr_pending;
  logic [HM_TRACKERS-1:0] own_rd_pending;
  logic [HM_TRACKERS-1:0] switch_rd_pending;
  logic [HM_TRACKERS-1:0] switch_wr_pending;
  logic [HM_TRACKERS-1:0] hm_rd_busy_last;
  logic [HM_TRACKERS-1:0] hm_wr_busy_last;
  longint unsigned hold_rise = 0;
  longint unsigned ready_since = 0;  // the monitor's view of when the next step may start
  bit ready_seen = 0;
  bit hold_last = 0;
  bit pass_valid_last = 0;
  int unsigned longest_step_wait = 0;
  localparam int unsigned STEP_REACTION = 10;  // cycles from a step's condition to its start
  localparam int unsigned SWITCH_REACTION = 300;  // includes the word fetch, which can miss

  function automatic logic page_victims(page_addr_t page);
    for (int entry = 0; entry < int'(VB_ENTRIES); entry++) begin
      if (vb_view[entry].valid && vb_view[entry].addr[LINE_ADDR_W-1:6] == page) return 1;
    end
    return 0;
  endfunction

  // A table read of the line of a word whose write is outstanding is allowed only for another
  // word of that line that a lookup is waiting for
  function automatic void check_table_read(line_addr_t addr);
    bit other;
    if (!write_open || addr != write_addr) return;
    other = 0;
    foreach (open_lookups[tag]) begin
      if (word_of(
              open_lookups[tag].page
          ) != write_word && (word_of(
              open_lookups[tag].page
          ) >> 3) == (write_word >> 3))
        other = 1;
    end
    foreach (open_hm[tag]) begin
      if (in_window(
              open_hm[tag].page
          ) && word_of(
              open_hm[tag].page
          ) != write_word && (word_of(
              open_hm[tag].page
          ) >> 3) == (write_word >> 3))
        other = 1;
    end
    check(other, $sformatf("table read of word %0d sent while its write is outstanding", write_word
          ));
  endfunction

  // The next step may start once its condition holds; note when it first did
  function automatic void step_ready(bit condition);
    if (!condition) begin
      ready_seen = 0;
    end else if (!ready_seen) begin
      ready_seen  = 1;
      ready_since = cycle;
    end
  endfunction

  function automatic void step_started(string what, int unsigned limit = STEP_REACTION);
    int unsigned waited;
    check(ready_seen, $sformatf("%s started before its condition held", what));
    waited = ready_seen ? int'(cycle - ready_since) : 0;
    if (limit == STEP_REACTION && waited > longest_step_wait) longest_step_wait = waited;
    check(waited <= limit, $sformatf("%s started %0d cycles after its condition held", what, waited
          ));
    ready_seen = 0;
  endfunction

  int unsigned level_model = 0;
  int unsigned done_count_model = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_ready <= 1'b0;
      pass_done <= 1'b0;
      wr_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      vb_view <= '0;
      foreach (vb_live[entry]) vb_live[entry] = 0;
    end else begin
      // QUEUE STATUS
      check(flip_status.level == 4'(level_model), $sformatf(
            "queue level %0d, expected %0d", flip_status.level, level_model));
      check(flip_status.full == (level_model == 8), "queue full flag wrong");
      check(flip_status.done_count == 16'(done_count_model), "finished flip count wrong");
      check(!flip_push || !flip_status.full, "push while the queue is full");
      check(flip_status.busy || !hold_valid, "hold without a running flip");
      check(level_model != 0 || !flip_status.busy, "busy with an empty queue");
      check(hm_flip_active == hold_valid, "host flip flag differs from the hold");
      if (flip_push) begin
        flip_t item;
        item.page = flip_cmd.page;
        item.to   = flip_cmd.to;
        flips_queued.push_back(item);
        flips_pushed++;
      end

      // VICTIM VIEW
      for (int entry = 0; entry < int'(VB_ENTRIES); entry++) begin
        if (vb_live[entry] && vb_expire[entry] <= cycle) begin
          vb_view[entry].valid <= 1'b0;
          vb_live[entry] = 0;
        end
      end
      // Once its flush has been asked for, no line of the flipping page can become a victim
      if ($urandom_range(99) < victim_rate) begin
        page_addr_t victim_page;
        victim_page = page_of_word(word_pool[$urandom_range(word_pool.size()-1)]);
        if (flip_page_live && $urandom_range(3) == 0)
          add_victim(flip_page_now, $urandom_range(5, 150));
        else if (flip_page_live || mon == MON_IDLE || victim_page != flip_page_now)
          add_victim(victim_page, $urandom_range(5, 150));
      end

      // MAINTENANCE ENGINE MODEL
      pass_done <= 1'b0;
      if (pass_valid && pass_ready) begin
        check(!pass_busy, "second pass while one is running");
        pass_busy = 1;
        pass_taken = pass;
        pass_done_at = cycle + $urandom_range(3, 80);
      end
      if (pass_busy && pass_done_at <= cycle) begin
        pass_busy = 0;
        pass_done <= 1'b1;
        if (pass_taken.step == FLIP_STEP_FLUSH) begin
          flip_page_live = 0;
          for (int made = $urandom_range(3); made > 0; made--)
          add_victim(pass_taken.page, $urandom_range(5, 100));
          mon = MON_FLUSHED;
        end else begin
          mon = MON_OWNED;
        end
        ready_seen = 0;
      end
      pass_ready   <= !passes_frozen && ($urandom_range(99) < 60);

      // TABLE WRITE MODEL
      wr_rsp_valid <= 1'b0;
      if (wr_valid && wr_ready) begin
        check(!write_taken, "second table write while one is open");
        write_taken = 1;
        b_at = cycle + $urandom_range(2, 40);
      end
      if (write_taken && !b_held && b_at <= cycle) begin
        write_taken = 0;
        write_open  = 0;
        wr_rsp_valid <= 1'b1;
        wr_rsp.id <= wr.id;
        wr_rsp.error <= fail_next_write;
        if (fail_next_write) write_errors++;
        fail_next_write = 0;
        hbm_words[write_word] = write_value;
        mon = MON_ACKED;
        ready_seen = 0;
      end
      wr_ready <= ($urandom_range(99) < 50);

      // FLIP STEPS
      if (hold_valid && !hold_last) begin
        check(flips_queued.size() > 0 && mon == MON_IDLE, "hold with no flip to run");
        if (flips_queued.size() > 0) begin
          check(hold_page == flips_queued[0].page, "hold names another page than the flip's");
          check(in_window(flips_queued[0].page), "hold for a page outside the window");
        end
        hold_rise = cycle;
        flip_page_now = hold_page;
        flip_page_live = 1;
        hold_rd_pending = port_rd_busy;
        hold_wr_pending = port_wr_busy;
        own_rd_pending = hm_rd_busy;
        mon = MON_HOLD;
        ready_seen = 0;
      end else if (hold_valid && cycle <= hold_rise + 3) begin
        // The bias unit looks at the bitmaps once every port has seen the hold, three cycles
        // after raising it, and waits for what it finds busy then (host reads included)
        hold_rd_pending = port_rd_busy;
        hold_wr_pending = port_wr_busy;
        own_rd_pending  = hm_rd_busy;
      end
      hold_rd_pending &= port_rd_busy;
      hold_wr_pending &= port_wr_busy;
      own_rd_pending &= hm_rd_busy;
      switch_rd_pending &= hm_rd_busy;
      switch_wr_pending &= hm_wr_busy;
      if (hold_valid && hold_last) begin
        check(flips_queued.size() > 0 && hold_page == flips_queued[0].page, "hold page changed");
      end

      unique case (mon)
        MON_HOLD:
        step_ready(cycle >= hold_rise + 3 && hold_rd_pending == '0 && hold_wr_pending == '0);
        MON_FLUSHED: begin
          if (flips_queued.size() == 0) step_ready(0);
          else if (flips_queued[0].to == BIAS_DEVICE)
            step_ready(!page_victims(flips_queued[0].page) && own_rd_pending == '0);
          else step_ready(!page_victims(flips_queued[0].page));
        end
        MON_OWNED: step_ready(1);
        MON_ACKED: step_ready(switch_rd_pending == '0 && switch_wr_pending == '0);
        default: ;
      endcase

      if (pass_valid && !pass_valid_last) begin
        check(flips_queued.size() > 0, "pass with no flip");
        if (flips_queued.size() > 0) begin
          check(pass.page == flips_queued[0].page, "pass for another page");
          if (pass.step == FLIP_STEP_FLUSH) begin
            check(mon == MON_HOLD, "flush pass out of step order");
            check(hold_rd_pending == '0 && hold_wr_pending == '0,
                  "flush before every line issued before the hold was performed");
            step_started("flush");
            mon = MON_FLUSH;
            flush_passes++;
          end else begin
            check(flips_queued[0].to == BIAS_DEVICE, "own pass in a flip to host bias");
            check(mon == MON_FLUSHED, "own pass out of step order");
            check(!page_victims(flips_queued[0].page),
                  "own pass while a victim of the page remains");
            check(own_rd_pending == '0,
                  "own pass before the host reads accepted before hold completed");
            step_started("own");
            mon = MON_OWN;
            own_passes++;
          end
        end
      end

      if (wr_valid && !write_open) begin
        logic [63:0] expected;
        page_addr_t index;
        check(flips_queued.size() > 0, "table write with no flip");
        if (flips_queued.size() > 0) begin
          index = flips_queued[0].page - csr.devmem_base;
          write_word = longint'(index >> 6);
          check(mon == ((flips_queued[0].to == BIAS_DEVICE) ? MON_OWNED : MON_FLUSHED),
                "table write out of step order");
          check(!page_victims(flips_queued[0].page),
                "table write while a victim of the page remains");
          step_started("switch", SWITCH_REACTION);
          expected = word_at(write_word, cycle);
          expected[index[5:0]] = flips_queued[0].to;
          write_addr = csr.bias_table_base + line_addr_t'(write_word >> 3);
          write_value = expected;
          check(wr.addr == write_addr, $sformatf(
                "table write to %h, expected %h", wr.addr, write_addr));
          check(wr.mask == (line_mask_t'(8'hff) << (8 * (write_word % 8))), $sformatf(
                "table write strobes %h for word %0d", wr.mask, write_word));
          check(wr.data[64*(write_word%8)+:64] == expected, $sformatf(
                "table word %0d written as %h, expected %h",
                write_word,
                wr.data[64*(write_word%8)+:64],
                expected
                ));
          check(!wr.poison, "table write poisoned by the bias unit");
          changes[write_word].push_back('{at: cycle, value: expected});
          if ($test$plusargs("flip_trace")) begin
            $display("FLIP %0d: word %0d page %h to %0d, %h -> %h", cycle, write_word,
                     flips_queued[0].page, flips_queued[0].to, word_at(write_word, cycle - 1),
                     expected);
          end
          // Host accesses that were busy when the bit changed, the cycle before the write
          switch_rd_pending = hm_rd_busy & hm_rd_busy_last;
          switch_wr_pending = hm_wr_busy & hm_wr_busy_last;
        end
        write_open = 1;
        table_writes++;
        mon = MON_WRITE;
      end

      if (flip_done) begin
        check(flips_queued.size() > 0, "flip done with none queued");
        if (flips_queued.size() > 0) begin
          if (in_window(flips_queued[0].page)) begin
            check(mon == MON_ACKED, "flip done before its table write was acknowledged");
            check(switch_rd_pending == '0 && switch_wr_pending == '0,
                  "flip done before host accesses under the old bit completed");
            check(!hold_valid && hold_last, "hold not released as the flip finished");
            step_started("release");
          end else begin
            check(mon == MON_IDLE && !hold_last, "flip outside the window ran steps");
          end
          flips_queued.pop_front();
        end
        flips_done++;
        done_count_model++;
        mon = MON_IDLE;
        ready_seen = 0;
      end
      level_model = level_model + (flip_push ? 1 : 0) - (flip_done ? 1 : 0);
      hold_last = hold_valid;
      pass_valid_last = pass_valid;
      hm_rd_busy_last = hm_rd_busy;
      hm_wr_busy_last = hm_wr_busy;
    end
  end

  // Flip pushes, at the falling edge as the register block does on a write of FLIP_CMD
  task automatic push_flip(input page_addr_t page, input bias_e to);
    @(negedge clk);
    while (flip_status.full) @(negedge clk);
    flip_push = 1'b1;
    flip_cmd.page = page;
    flip_cmd.to = to;
    @(negedge clk);
    flip_push = 1'b0;
  endtask

  task automatic wait_flips(input int unsigned guard_cycles);
    int guard;
    guard = 0;
    while (flips_queued.size() != 0 && guard < guard_cycles) begin
      @(posedge clk);
      guard++;
    end
    check(guard < guard_cycles, $sformatf("%0d flips not finished", flips_queued.size()));
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((open_lookups.num() != 0 || directed.size() != 0 || req_valid != '0 ||
            table_pending.size() != 0 || open_hm.num() != 0 || hm_valid || hm_directed.size() != 0)
           && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    check(guard < 5000, "lookups did not drain");
  endtask

  task automatic lookup_one(input int bank, input page_addr_t page);
    directed_t item;
    item.bank = bank;
    item.page = page;
    directed.push_back(item);
  endtask

  initial begin : sequence_main
    int reads_before;
    int unsigned errors_before[4];
    longint unsigned word;
    int index;
    int first_flip;

    csr = '0;
    set_window(36'h4_0000_0000 + 36'($urandom_range(1 << 16)), 36'h100_0000);
    csr.bias_table_base = 42'h000_1000_0000 + 42'($urandom_range(1 << 12));
    for (int pool = 0; pool < 48; pool++) word_pool.push_back($urandom_range(4 * ENTRIES));
    // Words that share a cache index with others of the pool
    for (int pool = 0; pool < 8; pool++) word_pool.push_back(word_pool[pool] + ENTRIES);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A cold word, then the same word again: one table read, then a hit in a few cycles
    word = 4 * ENTRIES + 100;
    reads_before = table_reads;
    lookup_one(0, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before + 1, "a cold lookup made no single table read");
    lookup_one(BANKS - 1, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before + 1, "a hit read the table");
    check(last_latency == HIT_LATENCY, $sformatf("hit answered after %0d cycles", last_latency));

    // Lookups of one word from every bank while its read is out: one read answers them all
    word = 4 * ENTRIES + 300;
    reads_before = table_reads;
    reads_held = 1;
    for (int round = 0; round < 3; round++) begin
      for (int bank = 0; bank < int'(BANKS); bank++) lookup_one(bank, page_of_word(word));
    end
    repeat (40) @(posedge clk);
    check(table_reads == reads_before + 1, "lookups of one word made more than one read");
    reads_held = 0;
    wait_idle();

    // Four cold words and more: the reads overlap up to the limit
    reads_before = table_reads;
    reads_out_peak = 0;
    reads_held = 1;
    for (int lookup = 0; lookup < 8; lookup++) begin
      lookup_one(lookup % BANKS, page_of_word(5 * ENTRIES + 64 * lookup));
    end
    repeat (60) @(posedge clk);
    check(reads_out_peak == READS, $sformatf(
          "%0d table reads overlapped, expected %0d", reads_out_peak, READS));
    reads_held = 0;
    wait_idle();
    check(table_reads == reads_before + 8, "cold words not each read once");

    // SECDED on a cached entry: one flipped bit is corrected, two are dropped and read again
    word  = 6 * ENTRIES + 17;
    index = int'(word % ENTRIES);
    lookup_one(0, page_of_word(word));
    wait_idle();
    reads_before = table_reads;
    errors_before = errors_seen;
    first_flip = $urandom_range(63);
    check(hdc_ram_flip_request("u_cache_ram", index, first_flip) == 0, "flip refused");
    @(posedge clk);
    lookup_one(0, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before, "a corrected entry was read again");
    check(errors_seen[ERR_CORRECTABLE] == errors_before[ERR_CORRECTABLE] + 1,
          "single flip not reported as correctable");
    // The corrected entry is not rewritten, so a second bit makes two
    check(hdc_ram_flip_request("u_cache_ram", index, (first_flip + 1) % 64) == 0, "flip refused");
    @(posedge clk);
    errors_before = errors_seen;
    lookup_one(0, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before + 1, "an uncorrectable entry was not read again");
    check(errors_seen[ERR_UNCORRECTABLE] == errors_before[ERR_UNCORRECTABLE] + 1,
          "double flip not reported as uncorrectable");
    lookup_one(0, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before + 1, "the refilled entry missed");

    // Random traffic
    traffic = 1;
    for (int phase = 0; phase < 4; phase++) begin
      request_rate = (phase % 2 == 0) ? 60 : 10;
      repeat (CYCLES / 4) @(posedge clk);
    end
    traffic = 0;
    wait_idle();
    check(fatal == 1'b0 && fatal_reports == 0, "fatal without a poisoned read");
    check(errors_seen[ERR_CORRECTABLE] == 1 && errors_seen[ERR_UNCORRECTABLE] == 1, $sformatf(
          "%0d correctable and %0d uncorrectable entry errors, one each injected",
          errors_seen[ERR_CORRECTABLE],
          errors_seen[ERR_UNCORRECTABLE]
          ));

    // A poisoned table read is fatal, held, reported once, and answered as device bias
    poison_next_read = 1;
    poison_answer_armed = 1;
    lookup_one(0, page_of_word(7 * ENTRIES + 5));
    wait_idle();
    check(fatal == 1'b1, "poisoned table read did not raise fatal");
    repeat (20) @(posedge clk);
    poison_next_read = 1;
    lookup_one(BANKS - 1, page_of_word(7 * ENTRIES + 900));
    wait_idle();
    poison_answer_armed = 0;
    repeat (20) @(posedge clk);
    check(fatal == 1'b1 && fatal_reports == 1, "fatal not held, or reported more than once");
    check(poison_answers == 2, $sformatf("%0d answers from poisoned reads, 2 expected", poison_answers));

    check(open_lookups.num() == 0 && answered > 1000, $sformatf("%0d lookups answered", answered));
    $display("tb_bias %s: %0d lookups, %0d table reads, peak %0d out, errors %0d/%0d/%0d",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", answered, table_reads,
             reads_out_peak, errors_seen[ERR_CORRECTABLE], errors_seen[ERR_UNCORRECTABLE],
             errors_seen[ERR_FATAL]);

    // FLIPS, FROM A FRESH RESET
    // HBM keeps the table across the reset, and the bias cache starts empty.
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    fatal_reports = 0;
    check(fatal == 1'b0, "fatal survived the reset");

    // Host memory engine lookups share the cache, and pages outside the window read as host
    reads_before = table_reads;
    word = 8 * ENTRIES + 11;
    for (int lookup = 0; lookup < 4; lookup++) hm_directed.push_back(page_of_word(word));
    hm_directed.push_back(page_addr_t'(window_end));
    hm_directed.push_back(csr.devmem_base - 1);
    wait_idle();
    check(hm_answered == 6, $sformatf("%0d of 6 host lookups answered", hm_answered));
    check(table_reads == reads_before + 1,
          "host lookups of one word and outside pages made other than one read");
    lookup_one(0, page_of_word(word));
    wait_idle();
    check(table_reads == reads_before + 1, "a bank lookup missed a word the host engine had read");

    // One flip each way, then a flip to the bias the page has, which runs every step
    begin
      page_addr_t page;
      bias_e was;
      int writes_before;
      int flushes_before;
      int owns_before;
      page = page_of_word(word);
      was  = expected_bias(page);
      for (int round = 0; round < 3; round++) begin
        bias_e to;
        to = (round == 2) ? expected_bias(page) : bias_e'(!expected_bias(page));
        writes_before = table_writes;
        flushes_before = flush_passes;
        owns_before = own_passes;
        push_flip(page, to);
        wait_flips(5000);
        check(expected_bias(page) == to, $sformatf(
              "round %0d: page reads %0d after a flip to %0d", round, expected_bias(page), to));
        check(table_writes == writes_before + 1 && flush_passes == flushes_before + 1, $sformatf(
              "round %0d: %0d table writes and %0d flush passes",
              round,
              table_writes - writes_before,
              flush_passes - flushes_before
              ));
        check(own_passes == owns_before + ((to == BIAS_DEVICE) ? 1 : 0), $sformatf(
              "round %0d: %0d own passes in a flip to %0d", round, own_passes - owns_before, to));
        lookup_one(1 % BANKS, page);
        hm_directed.push_back(page);
        wait_idle();
      end

      // Pages outside the window change nothing and finish in order with the others
      writes_before  = table_writes;
      flushes_before = flush_passes;
      push_flip(page_addr_t'(window_end) + 7, BIAS_DEVICE);
      push_flip(csr.devmem_base - 1, BIAS_HOST);
      wait_flips(100);
      check(table_writes == writes_before && flush_passes == flushes_before,
            "a flip outside the window ran steps");
    end

    // Eight flips queue up behind a maintenance engine that takes no pass
    begin
      int done_before;
      done_before   = flips_done;
      passes_frozen = 1;
      for (int flip = 0; flip < 8; flip++) begin
        push_flip(page_of_word(word_pool[flip]), bias_e'($urandom_range(1)));
      end
      repeat (10) @(negedge clk);
      check(flip_status.full && flip_status.level == 4'd8 && flip_status.busy, $sformatf(
            "eight flips show level %0d full %0d busy %0d",
            flip_status.level,
            flip_status.full,
            flip_status.busy
            ));
      passes_frozen = 0;
      wait_flips(40000);
      check(flips_done == done_before + 8 && flip_status.level == 0 && !flip_status.full,
            "queued flips did not all finish");
    end

    // Flips under lookups of their words, busy ports and host engine, and victim traffic
    busy_rate = 20;
    victim_rate = 10;
    hm_rate = 30;
    long_busy_rate = 1;
    request_rate = 40;
    traffic = 1;
    for (int flip = 0; flip < 40; flip++) begin
      page_addr_t page;
      page = page_of_word(word_pool[$urandom_range(word_pool.size()-1)]);
      push_flip(page, bias_e'($urandom_range(1)));
      if ($urandom_range(3) == 0) wait_flips(60000);
    end
    wait_flips(200000);
    traffic = 0;
    busy_rate = 0;
    victim_rate = 0;
    long_busy_rate = 0;
    wait_idle();

    // A pinned entry that goes bad is rebuilt from the flip's copy, with no table read
    begin
      page_addr_t page;
      page_addr_t other;
      int errors_before_pin;
      word  = 9 * ENTRIES + 3;
      index = int'(word % ENTRIES);
      page  = page_of_word(word);
      other = page_of_word(word + ENTRIES);
      lookup_one(0, page);
      wait_idle();
      b_held = 1;
      push_flip(page, bias_e'(!expected_bias(page)));
      while (!write_taken) @(posedge clk);
      repeat (3) @(posedge clk);
      errors_before_pin = errors_seen[ERR_UNCORRECTABLE];
      reads_before = table_reads;
      check(hdc_ram_flip_request("u_cache_ram", index, 3) == 0, "flip refused");
      check(hdc_ram_flip_request("u_cache_ram", index, 17) == 0, "flip refused");
      @(posedge clk);
      lookup_one(0, page);
      hm_directed.push_back(page);
      repeat (30) @(posedge clk);
      check(open_lookups.num() == 0 && open_hm.num() == 0,
            "lookups of the pinned word not answered");
      check(table_reads == reads_before, "table read of a word whose write is outstanding");
      check(errors_seen[ERR_UNCORRECTABLE] > errors_before_pin,
            "corrupted pinned entry not logged");

      // Another word of the same cache entry is read and answered, and waits to be cached
      lookup_one(BANKS - 1, other);
      repeat (100) @(posedge clk);
      check(open_lookups.num() == 0, "lookup of a word sharing the pinned entry not answered");
      check(table_reads == reads_before + 1, "word sharing the pinned entry not read once");
      lookup_one(0, page);
      repeat (30) @(posedge clk);
      check(table_reads == reads_before + 1, "pinned word read from the table");
      b_held = 0;
      wait_flips(5000);
      wait_idle();

      // Released: the rebuilt entry or the other word's fill may own the index now
      lookup_one(0, page);
      lookup_one(1 % BANKS, other);
      wait_idle();
      check(table_reads <= reads_before + 2, "more than one refill after the pin");
    end

    // The rebuilt entry holds the new word: a flip, a bad entry, release, and a hit
    begin
      page_addr_t page;
      word  = 10 * ENTRIES + 5;
      index = int'(word % ENTRIES);
      page  = page_of_word(word);
      lookup_one(0, page);
      wait_idle();
      b_held = 1;
      push_flip(page, bias_e'(!expected_bias(page)));
      while (!write_taken) @(posedge clk);
      check(hdc_ram_flip_request("u_cache_ram", index, 8) == 0, "flip refused");
      check(hdc_ram_flip_request("u_cache_ram", index, 9) == 0, "flip refused");
      @(posedge clk);
      lookup_one(0, page);
      repeat (30) @(posedge clk);
      b_held = 0;
      wait_flips(5000);
      reads_before = table_reads;
      lookup_one(0, page);
      wait_idle();
      check(table_reads == reads_before, "rebuilt entry missed after the pin");
    end

    // A failed table write is fatal, and the flip finishes as usual
    begin
      page_addr_t page;
      bias_e to;
      page = page_of_word(word_pool[3]);
      to = bias_e'(!expected_bias(page));
      fail_next_write = 1;
      push_flip(page, to);
      wait_flips(5000);
      repeat (10) @(posedge clk);
      check(write_errors == 1 && fatal == 1'b1 && fatal_reports == 1,
            "failed table write not fatal or not reported once");
      lookup_one(0, page);
      wait_idle();
      check(expected_bias(page) == to, "flip with a failed write did not finish");
    end

    // A WINDOW AT THE TOP OF THE ADDRESS SPACE
    // The last 1 MiB: every page is looked up by a bank and by the host engine, and a flip of
    // the last page runs its steps. Then a window that runs past the top matches no page.
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    set_window(36'hF_FFFF_FF00, 36'h100);
    done_count_model = 0;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    fatal_reports = 0;
    begin
      int answered_before;
      int hm_before;
      int writes_before;
      int flushes_before;
      page_addr_t last;
      bias_e to;
      answered_before = answered;
      hm_before = hm_answered;
      for (int page = 0; page < 256; page++) begin
        lookup_one(page % BANKS, 36'hF_FFFF_FF00 + page_addr_t'(page));
        hm_directed.push_back(36'hF_FFFF_FF00 + page_addr_t'(page));
      end
      hm_directed.push_back(36'hF_FFFF_FEFF);
      wait_idle();
      check(answered == answered_before + 256 && hm_answered == hm_before + 257, $sformatf(
            "%0d bank and %0d host lookups of the top window answered",
            answered - answered_before,
            hm_answered - hm_before
            ));
      last = '1;
      to = bias_e'(!expected_bias(last));
      writes_before = table_writes;
      flushes_before = flush_passes;
      push_flip(last, to);
      wait_flips(5000);
      check(table_writes == writes_before + 1 && flush_passes == flushes_before + 1, $sformatf(
            "flip of the last page: %0d table writes and %0d flush passes",
            table_writes - writes_before,
            flush_passes - flushes_before
            ));
      check(expected_bias(last) == to, "flip of the last page did not change its bit");
      lookup_one(0, last);
      hm_directed.push_back(last);
      wait_idle();

      // One page past the top: nothing is device memory
      set_window(36'hF_FFFF_FF00, 36'h101);
      hm_before = hm_answered;
      writes_before = table_writes;
      for (int page = 0; page < 256; page += 17) hm_directed.push_back(36'hF_FFFF_FF00 + page);
      hm_directed.push_back(last);
      wait_idle();
      push_flip(last, bias_e'(!to));
      wait_flips(1000);
      check(hm_answered == hm_before + 17 && table_writes == writes_before,
            "a window past the top matched a page");
    end

    $display(
        "tb_bias %s flips: %0d done, %0d table writes, %0d flush and %0d own passes, %0d host lookups, longest step wait %0d",
        (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", flips_done, table_writes,
        flush_passes, own_passes, hm_answered, longest_step_wait);
    check(flips_done == flips_pushed && flips_done >= 50 && own_passes > 10 && hm_answered > 100,
          $sformatf("%0d of %0d flips finished", flips_done, flips_pushed));
    $display("tb_bias: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_bias: FAIL");
    else $display("tb_bias: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_bias: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
