// Error log testbench: random events from every source against a model of the register map.

module tb_err_log;
  import hdc_pkg::*;

  parameter int unsigned SOURCES = 25;
  parameter int unsigned ROUNDS = 300;

  localparam int unsigned CLASSES = 4;
  localparam int unsigned LOG_BOUND = 16;  // event to counter and record
  localparam int unsigned IRQ_BOUND = 20;  // event to interrupt
  localparam int unsigned COUNT_MAX = 16'hFFFF;

  // Register words, from the register map
  localparam logic [4:0] WORD_STATUS = 5'h00;
  localparam logic [4:0] WORD_IRQ_ENABLE = 5'h01;
  localparam logic [4:0] WORD_COUNT = 5'h02;
  localparam logic [4:0] WORD_FIRST_INFO = 5'h08;
  localparam logic [4:0] WORD_FIRST_ADDR_LO = 5'h09;
  localparam logic [4:0] WORD_FIRST_ADDR_HI = 5'h0A;
  localparam logic [4:0] WORD_LAST_INFO = 5'h0C;
  localparam logic [4:0] WORD_LAST_ADDR_LO = 5'h0D;
  localparam logic [4:0] WORD_LAST_ADDR_HI = 5'h0E;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  err_event_t [SOURCES-1:0] events = '0;
  logic reg_sel = 1'b0;
  logic reg_write = 1'b0;
  logic [4:0] reg_word = '0;
  logic [31:0] reg_wdata = '0;
  logic [3:0] reg_strb = '0;
  logic [31:0] reg_rdata;
  logic reg_error;
  logic irq_correctable;
  logic irq_uncorrectable;

  hdc_err_log #(
      .SOURCES(SOURCES)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .err_i              (events),
      .reg_sel_i          (reg_sel),
      .reg_write_i        (reg_write),
      .reg_word_i         (reg_word),
      .reg_wdata_i        (reg_wdata),
      .reg_strb_i         (reg_strb),
      .reg_rdata_o        (reg_rdata),
      .reg_error_o        (reg_error),
      .irq_correctable_o  (irq_correctable),
      .irq_uncorrectable_o(irq_uncorrectable)
  );

  always #5 clk = !clk;

  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $error("tb_err_log: FAIL: %s", message);
    end
  endfunction

  // MODEL
  int unsigned model_count[CLASSES];
  bit model_status[CLASSES];
  bit model_enable[CLASSES];
  bit first_valid;
  bit first_overflow;
  err_event_t first_candidates[$];  // the record holds one of these
  bit last_valid;
  err_event_t last_candidates[$];
  err_event_t last_excluded[$];  // taken by the first record in the same cycle
  int unsigned serial = 0;
  int unsigned several_cycles = 0;

  function automatic void model_reset();
    for (int cls = 0; cls < CLASSES; cls++) begin
      model_count[cls]  = 0;
      model_status[cls] = 0;
      model_enable[cls] = 0;
    end
    first_valid = 0;
    first_overflow = 0;
    last_valid = 0;
    first_candidates.delete();
    last_candidates.delete();
    last_excluded.delete();
  endfunction

  function automatic void model_events(err_event_t batch[$]);
    if (batch.size() == 0) return;
    if (batch.size() > 1) several_cycles++;
    foreach (batch[i]) begin
      int cls = int'(batch[i].cls);
      if (model_count[cls] < COUNT_MAX) model_count[cls]++;
      model_status[cls] = 1;
    end
    last_excluded.delete();
    if (!first_valid) begin
      first_valid = 1;
      first_candidates = batch;
      first_overflow = batch.size() > 1;
      if (batch.size() > 1) last_excluded = batch;
    end else begin
      first_overflow = 1;
    end
    last_valid = 1;
    last_candidates = batch;
  endfunction

  function automatic err_event_t random_event(int source, int cls);
    err_event_t item;
    serial++;
    item.valid = 1'b1;
    item.cls = err_class_e'(cls);
    item.src = err_src_e'($urandom_range(12));
    item.unit = 4'($urandom);
    item.syndrome = 8'($urandom);
    // Every event is told apart by its address
    item.addr = {10'($urandom), 8'(source), 24'(serial)};
    return item;
  endfunction

  // DRIVERS
  // Inputs change after the falling edge and outputs are sampled before the
  // rising edge that takes them.
  task automatic present(err_event_t batch[$], bit [SOURCES-1:0] where);
    int next = 0;
    @(negedge clk);
    events = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (where[source]) begin
        events[source] = batch[next];
        next++;
      end
    end
    @(posedge clk);
    #1 events = '0;
  endtask

  // One random cycle of events: each source fires with the given percentage
  task automatic random_cycle(int percent, int only_class = -1);
    err_event_t batch[$];
    bit [SOURCES-1:0] where = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if ($urandom_range(99) < percent) begin
        int cls = (only_class >= 0) ? only_class : $urandom_range(CLASSES - 1);
        where[source] = 1'b1;
        batch.push_back(random_event(source, cls));
      end
    end
    model_events(batch);
    present(batch, where);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic access (input bit write, input logic [4:0] word, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    @(negedge clk);
    reg_sel   = 1'b1;
    reg_write = write;
    reg_word  = word;
    reg_wdata = data;
    reg_strb  = strobe;
    #2;
    rdata = reg_rdata;
    error = reg_error;
    @(posedge clk);
    #1 reg_sel = 1'b0;
    reg_write = 1'b0;
  endtask

  function automatic bit word_mapped(logic [4:0] word);
    return word <= 5'h05 || (word >= 5'h08 && word <= 5'h0A) || (word >= 5'h0C && word <= 5'h0E);
  endfunction

  function automatic bit word_read_only(logic [4:0] word);
    return word == WORD_FIRST_ADDR_LO || word == WORD_FIRST_ADDR_HI || word == WORD_LAST_ADDR_LO
        || word == WORD_LAST_ADDR_HI;
  endfunction

  task automatic read_word(logic [4:0] word, output logic [31:0] data);
    bit error;
    access (0, word, $urandom, '0, data, error);
    check(!error, $sformatf("read of word %0d refused", word));
  endtask

  task automatic write_word(logic [4:0] word, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit error;
    access (1, word, data, strobe, rdata, error);
    check(error == word_read_only(word), $sformatf("write of word %0d: error %0d", word, error));
  endtask

  function automatic logic [31:0] info_of(err_event_t item);
    return {8'd0, 6'd0, item.cls, 4'd0, item.src, 4'd0, item.unit, item.syndrome};
  endfunction

  // Compare a record against the events it may hold
  task automatic check_record(string name, logic [4:0] info_word, bit valid, bit overflow,
                              err_event_t candidates[$], err_event_t excluded_value[$],
                              output err_event_t held);
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [41:0] addr;
    bit found = 0;
    read_word(info_word, info);
    read_word(info_word + 5'd1, lo);
    read_word(info_word + 5'd2, hi);
    addr = {hi[15:0], lo[31:6]};
    check(info[31] == valid, $sformatf("%s VALID %0d, expected %0d", name, info[31], valid));
    check(info[30] == overflow, $sformatf("%s OVERFLOW %0d, expected %0d", name, info[30], overflow
          ));
    check(
        lo[5:0] == 0 && hi[31:16] == 0 && info[29:26] == 0 && info[23:20] == 0 && info[15:12] == 0,
        $sformatf("%s reserved bits set: %h %h %h", name, info, lo, hi));
    held = '0;
    if (!valid) return;
    foreach (candidates[i]) begin
      if (addr == candidates[i].addr && info[29:0] == info_of(candidates[i])) begin
        found = 1;
        held  = candidates[i];
      end
    end
    check(found, $sformatf(
          "%s holds %h at %h, which is none of %0d events", name, info, addr, candidates.size()));
    foreach (excluded_value[i]) begin
      if (excluded_value[i] == held) begin
        check(0, $sformatf("%s holds the same event as the first record", name));
      end
    end
  endtask

  task automatic check_all(string when);
    logic [31:0] data;
    err_event_t first_held;
    err_event_t last_held;
    err_event_t none[$];
    err_event_t first_list[$];
    read_word(WORD_STATUS, data);
    for (int cls = 0; cls < CLASSES; cls++) begin
      check(data[cls] == model_status[cls], $sformatf(
            "%s: status bit %0d is %0d, expected %0d", when, cls, data[cls], model_status[cls]));
    end
    check(data[31:4] == 0, $sformatf("%s: status reserved bits %h", when, data));
    read_word(WORD_IRQ_ENABLE, data);
    for (int cls = 0; cls < CLASSES; cls++) begin
      check(data[cls] == model_enable[cls], $sformatf("%s: enable bit %0d", when, cls));
    end
    for (int cls = 0; cls < CLASSES; cls++) begin
      read_word(WORD_COUNT + 5'(cls), data);
      check(data == model_count[cls], $sformatf(
            "%s: count %0d is %0d, expected %0d", when, cls, data, model_count[cls]));
    end
    check_record({when, ": first record"}, WORD_FIRST_INFO, first_valid, first_overflow,
                 first_candidates, none, first_held);
    // Only when the first record took an event of the same cycle must the last differ
    if (last_excluded.size() > 0) first_list.push_back(first_held);
    check_record({when, ": last record"}, WORD_LAST_INFO, last_valid, 0, last_candidates,
                 first_list, last_held);
    check(irq_correctable == (model_status[0] && model_enable[0]), $sformatf(
          "%s: irq_correctable %0d", when, irq_correctable));
    check(irq_uncorrectable == (model_status[1] && model_enable[1]), $sformatf(
          "%s: irq_uncorrectable %0d", when, irq_uncorrectable));
  endtask

  // SEQUENCE
  initial begin : sequence_main
    logic [31:0] data;
    bit error;
    err_event_t one[$];

    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    idle(2);

    // Reset values and an idle map
    check(!irq_correctable && !irq_uncorrectable, "interrupt high after reset");
    check_all("after reset");

    // Unmapped words and read-only writes
    for (int word = 0; word < 32; word++) begin
      access (0, 5'(word), '0, '0, data, error);
      check(error == !word_mapped(5'(word)), $sformatf("read of word %0d: error %0d", word, error));
      if (!word_mapped(5'(word)))
        check(data == 0, $sformatf("unmapped word %0d read %h", word, data));
      if (!word_mapped(5'(word)) || word_read_only(5'(word))) begin
        access (1, 5'(word), '1, 4'hF, data, error);
        check(error, $sformatf("write of word %0d not refused", word));
      end
    end
    check_all("after refused writes");

    // Single events, one class each, with the latency bounds
    write_word(WORD_IRQ_ENABLE, 32'hF);
    for (int c = 0; c < CLASSES; c++) model_enable[c] = 1;
    for (int cls = 0; cls < CLASSES; cls++) begin
      automatic int waited = 0;
      automatic int source = $urandom_range(SOURCES - 1);
      automatic err_event_t item = random_event(source, cls);
      automatic bit [SOURCES-1:0] where = '0;
      one.delete();
      one.push_back(item);
      where[source] = 1'b1;
      model_events(one);
      present(one, where);
      // Poll the counter of the class until it moves
      forever begin
        read_word(WORD_COUNT + 5'(cls), data);
        waited += 1;
        if (data == model_count[cls] || waited > int'(LOG_BOUND)) break;
      end
      check(waited <= int'(LOG_BOUND), $sformatf("class %0d counted after %0d cycles", cls, waited
            ));
      if (waited < int'(IRQ_BOUND)) idle(int'(IRQ_BOUND) - waited);
      if (cls < 2) begin
        check(cls == 0 ? irq_correctable : irq_uncorrectable, $sformatf(
              "class %0d raised no interrupt within %0d cycles", cls, IRQ_BOUND));
      end
      check_all($sformatf("after one event of class %0d", cls));
    end

    // FATAL and POISON never interrupt, enables gate CORR and UNCORR
    write_word(WORD_STATUS, 32'hF);
    for (int c = 0; c < CLASSES; c++) model_status[c] = 0;
    write_word(WORD_IRQ_ENABLE, 32'hC);
    for (int c = 0; c < CLASSES; c++) model_enable[c] = (c >= 2);
    check_all("enables of FATAL and POISON only");
    random_cycle(100);
    idle(IRQ_BOUND);
    check(!irq_correctable && !irq_uncorrectable, "interrupt without its enable");
    check_all("events without their enables");
    write_word(WORD_IRQ_ENABLE, 32'h1);
    for (int c = 0; c < CLASSES; c++) model_enable[c] = (c == 0);
    check_all("CORR enabled");
    write_word(WORD_IRQ_ENABLE, 32'h2);
    for (int c = 0; c < CLASSES; c++) model_enable[c] = (c == 1);
    check_all("UNCORR enabled");

    // W1C of single status bits and of the record VALID bits
    for (int cls = 0; cls < CLASSES; cls++) begin
      write_word(WORD_STATUS, 32'(1 << cls));
      model_status[cls] = 0;
      check_all($sformatf("status bit %0d cleared", cls));
    end
    write_word(WORD_FIRST_INFO, 32'h7FFF_FFFF);  // VALID written 0 changes nothing
    check_all("first record written without VALID");
    write_word(WORD_FIRST_INFO, 32'h8000_0000, 4'h7);  // strobe of VALID's byte clear
    check_all("first record written without the strobe");
    write_word(WORD_FIRST_INFO, 32'h8000_0000);
    first_valid = 0;
    first_overflow = 0;
    write_word(WORD_LAST_INFO, 32'h8000_0000);
    last_valid = 0;
    check_all("records cleared");

    // Counters: a write with no strobe keeps them, a full write clears them
    write_word(WORD_COUNT, 32'hFFFF_FFFF, 4'h0);
    check_all("counter written without strobes");
    for (int cls = 0; cls < CLASSES; cls++) begin
      write_word(WORD_COUNT + 5'(cls), $urandom);
      model_count[cls] = 0;
    end
    check_all("counters cleared");

    // Random traffic, several events in most cycles, checked in quiet periods
    for (int round = 0; round < ROUNDS; round++) begin
      automatic int burst = $urandom_range(1, 12);
      automatic int percent = (round % 3 == 0) ? 100 : $urandom_range(2, 40);
      for (int cycle = 0; cycle < burst; cycle++) begin
        random_cycle(percent);
      end
      idle(LOG_BOUND);
      check_all($sformatf("round %0d", round));
      // Clears of records and status bits, and new enables, between rounds
      case ($urandom_range(
          5
      ))
        0: begin
          write_word(WORD_FIRST_INFO, 32'h8000_0000);
          first_valid = 0;
          first_overflow = 0;
        end
        1: begin
          write_word(WORD_LAST_INFO, 32'h8000_0000);
          last_valid = 0;
        end
        2: begin
          automatic logic [3:0] bits = 4'($urandom);
          write_word(WORD_STATUS, {28'd0, bits});
          for (int c = 0; c < CLASSES; c++) if (bits[c]) model_status[c] = 0;
        end
        3: begin
          automatic logic [3:0] bits = 4'($urandom);
          write_word(WORD_IRQ_ENABLE, {28'($urandom), bits});
          for (int c = 0; c < CLASSES; c++) model_enable[c] = bits[c];
        end
        4: begin
          // One byte of a counter cleared, the other kept
          automatic int cls = $urandom_range(CLASSES - 1);
          automatic logic [3:0] lanes = $urandom_range(1) ? 4'h1 : 4'h2;
          write_word(WORD_COUNT + 5'(cls), $urandom, lanes);
          model_count[cls] = model_count[cls] & (lanes[0] ? 32'hFF00 : 32'h00FF);
        end
        default: ;
      endcase
      if ($urandom_range(3) == 0) begin
        write_word(WORD_FIRST_INFO, 32'h8000_0000);
        write_word(WORD_LAST_INFO, 32'h8000_0000);
        first_valid = 0;
        first_overflow = 0;
        last_valid = 0;
      end
      check_all($sformatf("after the writes of round %0d", round));
    end
    check(several_cycles > 50, $sformatf("only %0d cycles with several events", several_cycles));

    // Clears under traffic: events arrive in every cycle, also in the cycle of
    // each clear, and none of them may be lost or leave an old record behind.
    begin
      automatic err_event_t before_list[$];
      automatic err_event_t stream[$];
      automatic err_event_t old_first;
      automatic logic [31:0] info;
      automatic bit clear_done = 0;
      write_word(WORD_STATUS, 32'hF);
      for (int c = 0; c < CLASSES; c++) model_status[c] = 0;
      random_cycle(30);
      idle(LOG_BOUND);
      check_all("before the clears under traffic");
      fork
        begin
          for (int cycle = 0; cycle < 60; cycle++) begin
            automatic err_event_t batch[$];
            automatic bit [SOURCES-1:0] where = '0;
            automatic int source = $urandom_range(SOURCES - 1);
            batch.push_back(random_event(source, cycle % CLASSES));
            where[source] = 1'b1;
            stream.push_back(batch[0]);
            model_events(batch);
            present(batch, where);
          end
        end
        begin
          idle(20);
          write_word(WORD_FIRST_INFO, 32'h8000_0000);
          write_word(WORD_STATUS, 32'hF);
          write_word(WORD_LAST_INFO, 32'h8000_0000);
          clear_done = 1;
        end
      join
      idle(LOG_BOUND);
      // The records and status bits hold events of the stream after the clears
      first_valid = 1;
      first_overflow = 1;
      first_candidates = stream;
      last_valid = 1;
      last_candidates.delete();
      last_candidates.push_back(stream[$]);
      last_excluded.delete();
      for (int c = 0; c < CLASSES; c++) model_status[c] = 1;
      check(clear_done, "clears not written");
      check_all("after clears under traffic");
      read_word(WORD_FIRST_INFO, info);
      check(info[31], "first record empty after a clear under traffic");
    end

    // Saturation: every source fires, all of one class, until past 0xFFFF
    for (int cls = 0; cls < CLASSES; cls++) begin
      write_word(WORD_COUNT + 5'(cls), 0);
      model_count[cls] = 0;
    end
    while (model_count[ERR_CORRECTABLE] < COUNT_MAX || model_count[ERR_POISON_IN] < COUNT_MAX) begin
      random_cycle(100, (model_count[ERR_CORRECTABLE] < COUNT_MAX) ? 0 : 3);
    end
    repeat (10) random_cycle(100, 0);
    idle(LOG_BOUND);
    check_all("saturated");
    read_word(WORD_COUNT, data);
    check(data == COUNT_MAX, $sformatf("saturated counter reads %h", data));

    $display("tb_err_log %0d sources: %0d events, %0d cycles with several", SOURCES, serial,
             several_cycles);
    $display("tb_err_log: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_err_log: FAIL");
    else $display("tb_err_log: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (2000000) @(posedge clk);
    $error("tb_err_log: watchdog expired");
    $finish;
  end

endmodule
