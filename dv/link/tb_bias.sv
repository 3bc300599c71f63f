// Bias lookup testbench: hits, misses, outstanding table reads, entry ECC and fatal reads.

module tb_bias;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 20000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ENTRIES = CFG.bias_entries;
  localparam int unsigned READS = CFG.bias_reads;
  localparam int unsigned HIT_LATENCY = 3;  // lookup handshake to answer on a hit
  localparam int unsigned WATCHDOG = CYCLES + 20000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  csr_cfg_t                csr;

  logic        [BANKS-1:0] req_valid = '0;
  logic        [BANKS-1:0] req_ready;
  bias_req_t   [BANKS-1:0] req = '0;
  logic        [BANKS-1:0] rsp_valid;
  bias_rsp_t   [BANKS-1:0] rsp;
  logic                    rd_valid;
  logic                    rd_ready = 1'b0;
  hbm_rd_req_t             rd;
  logic                    rd_rsp_valid = 1'b0;
  hbm_rd_rsp_t             rd_rsp = '0;
  logic                    wr_valid;
  hbm_wr_req_t             wr;
  err_event_t              err;
  logic                    fatal;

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
      .hbm_wr_valid_o    (wr_valid),
      .hbm_wr_ready_i    (1'b1),
      .hbm_wr_o          (wr),
      .hbm_wr_rsp_valid_i(1'b0),
      .hbm_wr_rsp_i      ('0),
      .err_o             (err),
      .fatal_o           (fatal)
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

  // BIAS TABLE MODEL
  // Table word w holds the bits of pages 64w to 64w+63 past DEVMEM_BASE.
  function automatic logic [63:0] table_word(longint unsigned word);
    logic [63:0] value;
    value = {32'(word * 32'h9e3779b9), 32'(word ^ 32'h5bd1e995)};
    return value ^ (value << 13) ^ (value >> 7);
  endfunction

  function automatic bias_e expected_bias(page_addr_t page);
    page_addr_t index;
    index = page - csr.devmem_base;
    return bias_e'(table_word(longint'(index >> 6)) [index[5:0]]);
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
  bit reads_held = 0;  // slave holds every answer
  bit traffic = 0;
  int request_rate = 30;
  longint unsigned word_pool[$];  // table words the random lookups use

  typedef struct {
    hbm_local_id_t id;
    line_addr_t addr;
    longint unsigned at;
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
          if (open_lookups.exists(tag)) begin
            check(rsp[bank].bias == expected_bias(open_lookups[tag].page), $sformatf(
                  "bias of page %h is %0d, expected %0d",
                  open_lookups[tag].page,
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
        item.id   = rd.id;
        item.addr = rd.addr;
        item.at   = cycle + $urandom_range(4, 60);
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
          line_data_t line;
          longint unsigned first_word;
          item = table_pending[pick];
          table_pending.delete(pick);
          first_word = longint'(item.addr - csr.bias_table_base) * 8;
          for (int granule = 0; granule < GRANULES; granule++) begin
            line[granule*64+:64] = table_word(first_word + granule);
          end
          rd_rsp_valid <= 1'b1;
          rd_rsp.id <= item.id;
          rd_rsp.data <= line;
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
      check(!wr_valid, "table write with no flip unit");
    end
  end

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((open_lookups.num() != 0 || directed.size() != 0 || req_valid != '0 ||
            table_pending.size() != 0) && guard < 5000) begin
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
    int errors_before[4];
    longint unsigned word;
    int index;
    int first_flip;

    csr = '0;
    csr.devmem_base = 36'h4_0000_0000 + 36'($urandom_range(1 << 16));
    csr.devmem_limit = csr.devmem_base + 36'h100_0000;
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

    // A poisoned table read is fatal, held, and reported once
    poison_next_read = 1;
    lookup_one(0, page_of_word(7 * ENTRIES + 5));
    wait_idle();
    check(fatal == 1'b1, "poisoned table read did not raise fatal");
    repeat (20) @(posedge clk);
    poison_next_read = 1;
    lookup_one(BANKS - 1, page_of_word(7 * ENTRIES + 900));
    wait_idle();
    repeat (20) @(posedge clk);
    check(fatal == 1'b1 && fatal_reports == 1, "fatal not held, or reported more than once");

    check(open_lookups.num() == 0 && answered > 1000, $sformatf("%0d lookups answered", answered));
    $display("tb_bias %s: %0d lookups, %0d table reads, peak %0d out, errors %0d/%0d/%0d",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", answered, table_reads,
             reads_out_peak, errors_seen[ERR_CORRECTABLE], errors_seen[ERR_UNCORRECTABLE],
             errors_seen[ERR_FATAL]);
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
