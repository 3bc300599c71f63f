// Device memory interface testbench: bit flips in return RAM rows and W queue entries.

module tb_dmi_ecc;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned ROUNDS = 160;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned READERS = BANKS + 2;  // banks, bias, host memory engine
  localparam int unsigned READER_BIAS = BANKS;
  localparam int unsigned READER_HM = BANKS + 1;
  localparam int unsigned WRITERS = 3;  // victim, bias, host memory engine
  localparam int unsigned OUT_DEPTH = 4;  // output queue of a reader
  localparam int unsigned HELD_LINES = OUT_DEPTH + 1;  // the last one stays in the RAM
  localparam int unsigned W_DEPTH = 4;  // two in the queue, two in the skid register behind it
  localparam int unsigned CODE_BITS = GRANULE_BITS + GRANULE_CHECK_BITS;  // one granule's word
  localparam int unsigned POISON_POSITION = CODE_BITS;  // poison, in granule 0's word only
  localparam int unsigned RAM_POISON_BIT = LINE_BITS + LINE_CHECK_BITS;
  localparam int unsigned META_BITS = LINE_BYTES + 1;  // strobes, then poison
  localparam logic [3:0] SOURCE_DMI = 4'd13;  // SOURCE field, from the register map
  localparam int unsigned WAIT_LIMIT = 2000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );
  import "DPI-C" function int hdc_ram_find(input string path_suffix);
  import "DPI-C" function int hdc_ram_depth(input int ram);

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;

  logic        [   READERS-1:0] rd_valid = '0;
  logic        [   READERS-1:0] rd_ready;
  hbm_rd_req_t [   READERS-1:0] rd_req = '0;
  logic        [   READERS-1:0] rsp_valid;
  logic        [   READERS-1:0] rsp_ready = '1;
  hbm_rd_rsp_t [   READERS-1:0] rsp;
  logic        [   READERS-1:0] rsp_logged;
  logic        [   WRITERS-1:0] wr_valid = '0;
  logic        [   WRITERS-1:0] wr_ready;
  hbm_wr_req_t [   WRITERS-1:0] wr_req = '0;
  logic        [   WRITERS-1:0] wr_rsp_valid;
  hbm_wr_rsp_t [   WRITERS-1:0] wr_rsp;

  logic                         awvalid;
  logic        [  HBM_ID_W-1:0] awid;
  logic        [AXI_ADDR_W-1:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         wvalid;
  logic                         wready = 1'b0;
  logic        [ LINE_BITS-1:0] wdata;
  logic        [LINE_BYTES-1:0] wstrb;
  logic                         wlast;
  logic        [  GRANULES-1:0] wuser;
  logic                         bvalid = 1'b0;
  logic                         bready;
  logic        [  HBM_ID_W-1:0] bid = '0;
  logic                         arvalid;
  logic        [  HBM_ID_W-1:0] arid;
  logic        [AXI_ADDR_W-1:0] araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic                         rvalid = 1'b0;
  logic                         rready;
  logic        [  HBM_ID_W-1:0] rid = '0;
  logic        [ LINE_BITS-1:0] rdata = '0;
  logic        [           1:0] rresp = '0;
  logic        [  GRANULES-1:0] ruser = '0;
  err_event_t                   err_read;
  err_event_t                   err_write;

  hdc_dmi #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .contain_i          (1'b0),
      .bank_rd_valid_i    (rd_valid[BANKS-1:0]),
      .bank_rd_ready_o    (rd_ready[BANKS-1:0]),
      .bank_rd_i          (rd_req[BANKS-1:0]),
      .bank_rsp_valid_o   (rsp_valid[BANKS-1:0]),
      .bank_rsp_ready_i   (rsp_ready[BANKS-1:0]),
      .bank_rsp_o         (rsp[BANKS-1:0]),
      .bank_rsp_logged_o  (rsp_logged[BANKS-1:0]),
      .vb_wr_valid_i      (wr_valid[0]),
      .vb_wr_ready_o      (wr_ready[0]),
      .vb_wr_i            (wr_req[0]),
      .vb_wr_rsp_valid_o  (wr_rsp_valid[0]),
      .vb_wr_rsp_o        (wr_rsp[0]),
      .bias_rd_valid_i    (rd_valid[READER_BIAS]),
      .bias_rd_ready_o    (rd_ready[READER_BIAS]),
      .bias_rd_i          (rd_req[READER_BIAS]),
      .bias_rd_rsp_valid_o(rsp_valid[READER_BIAS]),
      .bias_rd_rsp_o      (rsp[READER_BIAS]),
      .bias_rd_rsp_logged_o(rsp_logged[READER_BIAS]),
      .bias_wr_valid_i    (wr_valid[1]),
      .bias_wr_ready_o    (wr_ready[1]),
      .bias_wr_i          (wr_req[1]),
      .bias_wr_rsp_valid_o(wr_rsp_valid[1]),
      .bias_wr_rsp_o      (wr_rsp[1]),
      .hm_rd_valid_i      (rd_valid[READER_HM]),
      .hm_rd_ready_o      (rd_ready[READER_HM]),
      .hm_rd_i            (rd_req[READER_HM]),
      .hm_rd_rsp_valid_o  (rsp_valid[READER_HM]),
      .hm_rd_rsp_ready_i  (rsp_ready[READER_HM]),
      .hm_rd_rsp_o        (rsp[READER_HM]),
      .hm_rd_rsp_logged_o (rsp_logged[READER_HM]),
      .hm_wr_valid_i      (wr_valid[2]),
      .hm_wr_ready_o      (wr_ready[2]),
      .hm_wr_i            (wr_req[2]),
      .hm_wr_rsp_valid_o  (wr_rsp_valid[2]),
      .hm_wr_rsp_o        (wr_rsp[2]),
      .hbm_awvalid_o      (awvalid),
      .hbm_awready_i      (1'b1),
      .hbm_awid_o         (awid),
      .hbm_awaddr_o       (awaddr),
      .hbm_awlen_o        (awlen),
      .hbm_awsize_o       (awsize),
      .hbm_awburst_o      (awburst),
      .hbm_wvalid_o       (wvalid),
      .hbm_wready_i       (wready),
      .hbm_wdata_o        (wdata),
      .hbm_wstrb_o        (wstrb),
      .hbm_wlast_o        (wlast),
      .hbm_wuser_o        (wuser),
      .hbm_bvalid_i       (bvalid),
      .hbm_bready_o       (bready),
      .hbm_bid_i          (bid),
      .hbm_bresp_i        (2'b00),
      .hbm_arvalid_o      (arvalid),
      .hbm_arready_i      (1'b1),
      .hbm_arid_o         (arid),
      .hbm_araddr_o       (araddr),
      .hbm_arlen_o        (arlen),
      .hbm_arsize_o       (arsize),
      .hbm_arburst_o      (arburst),
      .hbm_rvalid_i       (rvalid),
      .hbm_rready_o       (rready),
      .hbm_rid_i          (rid),
      .hbm_rdata_i        (rdata),
      .hbm_rresp_i        (rresp),
      .hbm_rlast_i        (1'b1),
      .hbm_ruser_i        (ruser),
      .err_read_o         (err_read),
      .err_write_o        (err_write)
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

  function automatic logic [GRANULE_CHECK_BITS-1:0] code_of(logic [COLUMNS-1:0] word, int bits);
    logic [GRANULE_CHECK_BITS-1:0] check_bits;
    check_bits = '0;
    for (int index = 0; index < bits; index++) begin
      if (word[index]) check_bits ^= columns[index];
    end
    return check_bits;
  endfunction

  function automatic line_check_t line_code(line_data_t line, logic poison);
    line_check_t check_bits;
    for (int granule = 0; granule < int'(GRANULES); granule++) begin
      check_bits[granule*GRANULE_CHECK_BITS+:GRANULE_CHECK_BITS] =
          code_of(COLUMNS'(line[granule*GRANULE_BITS+:GRANULE_BITS]), GRANULE_BITS);
    end
    if (poison) check_bits[GRANULE_CHECK_BITS-1:0] ^= columns[GRANULE_BITS];
    return check_bits;
  endfunction

  function automatic bit uncorrectable(logic [GRANULE_CHECK_BITS-1:0] syndrome);
    return syndrome != '0 && ($countones(syndrome) % 2 == 0);
  endfunction

  // FLIP KINDS
  // Word GRANULES stands for the W queue's strobe and poison code, whose positions are the
  // strobes (0 to 63), its check bits (64 to 71) and the poison bit (72).
  typedef enum int {
    FLIP_NONE,
    FLIP_DATA,  // one data bit
    FLIP_CHECK,  // one check bit
    FLIP_POISON,  // the poison bit
    FLIP_TWO_BITS,  // two bits of one word
    FLIP_TWO_GRANULES,  // one bit in each of two words
    FLIP_POISON_FIRST,  // the poison bit and another bit of its word
    FLIP_META  // one strobe or strobe check bit, W queue only
  } flip_e;
  localparam int unsigned FLIP_KINDS = 8;

  typedef struct {
    int word;
    int position;
  } flip_t;

  typedef logic [GRANULES:0][GRANULE_CHECK_BITS-1:0] syndromes_t;  // granules, then strobes

  function automatic flip_t make_flip(int word, int position);
    flip_t flip;
    flip.word = word;
    flip.position = position;
    return flip;
  endfunction

  // Word with poison: granule 0 of a return row, the strobe word of a W entry
  function automatic void choose_flips(flip_e kind, bit w_entry, ref flip_t flips[$]);
    int poison_word;
    int word;
    int other;
    int first;
    int second;
    int words;
    poison_word = w_entry ? int'(GRANULES) : 0;
    words = w_entry ? int'(GRANULES) + 1 : int'(GRANULES);
    word = $urandom_range(words - 1);
    do other = $urandom_range(words - 1); while (other == word);
    first = $urandom_range((word == poison_word) ? CODE_BITS : CODE_BITS - 1);
    do second = $urandom_range((word == poison_word) ? CODE_BITS : CODE_BITS - 1);
    while (second == first);
    flips.delete();
    case (kind)
      FLIP_DATA: flips.push_back(make_flip($urandom_range(GRANULES - 1), $urandom_range(GRANULE_BITS - 1)));
      FLIP_CHECK: begin
        flips.push_back(make_flip($urandom_range(GRANULES - 1),
                                  $urandom_range(GRANULE_BITS, CODE_BITS - 1)));
      end
      FLIP_POISON: flips.push_back(make_flip(poison_word, POISON_POSITION));
      FLIP_TWO_BITS: begin
        flips.push_back(make_flip(word, first));
        flips.push_back(make_flip(word, second));
      end
      FLIP_TWO_GRANULES: begin
        flips.push_back(make_flip(word, first));
        flips.push_back(make_flip(other, $urandom_range(
                                  (other == poison_word) ? CODE_BITS : CODE_BITS - 1)));
      end
      FLIP_POISON_FIRST: begin
        flips.push_back(make_flip(poison_word, POISON_POSITION));
        flips.push_back(make_flip(poison_word, $urandom_range(CODE_BITS - 1)));
      end
      FLIP_META: begin
        if (w_entry) flips.push_back(make_flip(GRANULES, $urandom_range(CODE_BITS - 1)));
      end
      default: ;
    endcase
  endfunction

  function automatic syndromes_t syndromes_of(flip_t flips[$]);
    syndromes_t syndromes;
    syndromes = '0;
    foreach (flips[index]) syndromes[flips[index].word] ^= flip_syndrome(flips[index].position);
    return syndromes;
  endfunction

  // MONITORS
  typedef struct {
    int reader;
    hbm_rd_rsp_t rsp;
    logic logged;
  } taken_t;

  taken_t taken[$];
  err_event_t read_events[$];
  err_event_t write_events[$];
  typedef struct {
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] strb;
    logic [GRANULES-1:0]   user;
  } beat_t;
  beat_t beats[$];
  int unsigned reads_accepted[READERS];
  int unsigned writes_accepted[WRITERS];

  // HBM read answers, in AR order, with the line and poison the test chose for each ID
  typedef struct {
    line_data_t line;
    logic [GRANULES-1:0] user;
    logic [1:0] resp;
  } answer_t;

  answer_t answers[int];
  int ar_ids[$];
  int aw_ids[$];
  int unsigned b_owed = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int reader = 0; reader < int'(READERS); reader++) begin
        if (rsp_valid[reader] && (rsp_ready[reader] || reader == int'(READER_BIAS))) begin
          taken_t item;
          item.reader = reader;
          item.rsp = rsp[reader];
          item.logged = rsp_logged[reader];
          taken.push_back(item);
        end
        if (rd_valid[reader] && rd_ready[reader]) reads_accepted[reader]++;
      end
      for (int writer = 0; writer < int'(WRITERS); writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) writes_accepted[writer]++;
      end
      if (err_read.valid) read_events.push_back(err_read);
      if (err_write.valid) write_events.push_back(err_write);

      // AXI slave
      if (arvalid) begin
        ar_ids.push_back(int'(arid));
      end
      if (rvalid && rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && ar_ids.size() > 0) begin
        int id;
        id = ar_ids.pop_front();
        rvalid <= 1'b1;
        rid <= HBM_ID_W'(id);
        rdata <= answers[id].line;
        ruser <= answers[id].user;
        rresp <= answers[id].resp;
      end
      if (awvalid) aw_ids.push_back(int'(awid));
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.user = wuser;
        beats.push_back(beat);
        b_owed++;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_owed > 0 && aw_ids.size() > 0) begin
        bvalid <= 1'b1;
        bid <= HBM_ID_W'(aw_ids.pop_front());
        b_owed--;
      end
    end
  end

  task automatic wait_until(input string what, ref bit done);
    int waited;
    waited = 0;
    while (!done && waited < int'(WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    check(done, {"timed out waiting for ", what});
  endtask

  function automatic hbm_id_t full_id(int reader, int local_id);
    if (reader < int'(BANKS)) return {HBM_CLIENT_BANK, 3'(reader), 5'(local_id)};
    if (reader == int'(READER_BIAS)) return {HBM_CLIENT_BIAS, 8'(local_id)};
    return {HBM_CLIENT_HOSTMEM, 8'(local_id)};
  endfunction

  task automatic issue_read(int reader, int local_id, line_addr_t addr);
    int unsigned count_before;
    bit done;
    count_before = reads_accepted[reader];
    rd_valid[reader] = 1'b1;
    rd_req[reader].id = hbm_local_id_t'(local_id);
    rd_req[reader].addr = addr;
    done = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !done; waited++) begin
      @(negedge clk);
      done = (reads_accepted[reader] != count_before);
    end
    check(done, "read not accepted");
    rd_valid[reader] = 1'b0;
  endtask

  task automatic issue_write(int writer, hbm_wr_req_t req);
    int unsigned count_before;
    bit done;
    count_before = writes_accepted[writer];
    wr_valid[writer] = 1'b1;
    wr_req[writer] = req;
    done = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !done; waited++) begin
      @(negedge clk);
      done = (writes_accepted[writer] != count_before);
    end
    check(done, "write not accepted");
    wr_valid[writer] = 1'b0;
  endtask

  // The event a flipped word should log: the first granule in error names the syndrome, and
  // the strobe word only when no granule is in error
  task automatic match_event(ref err_event_t events[$], input syndromes_t syndromes,
                             input line_addr_t addr, input string what);
    int first;
    bit bad;
    first = -1;
    bad = 0;
    for (int word = int'(GRANULES); word >= 0; word--) begin
      if (syndromes[word] != '0) first = word;
      if (uncorrectable(syndromes[word])) bad = 1;
    end
    if (first < 0) begin
      check(events.size() == 0, {what, ": an event without a flip"});
      events.delete();
      return;
    end
    check(events.size() == 1, $sformatf("%s: %0d events, expected one", what, events.size()));
    if (events.size() == 0) return;
    check(events[0].src == err_src_e'(SOURCE_DMI) &&
          events[0].cls == (bad ? ERR_UNCORRECTABLE : ERR_CORRECTABLE), $sformatf(
          "%s: event class %0d source %0d", what, events[0].cls, events[0].src));
    check(events[0].addr == addr, $sformatf(
          "%s: event address %h, expected %h", what, events[0].addr, addr));
    check(events[0].syndrome == syndromes[first], $sformatf(
          "%s: syndrome %h, expected %h of word %0d", what, events[0].syndrome, syndromes[first],
          first));
    events.delete();
  endtask

  int unsigned kind_runs[2][FLIP_KINDS][2];  // return or W, kind, stored poison
  int unsigned local_next = 0;

  // RETURN RAM ROUND
  // A reader holds its ready low while lines fill its output queue, so the last line waits
  // in the RAM. Every row is flipped, since only that line's row is read again before a write.
  task automatic return_round(int round, flip_e kind);
    int reader;
    int ids[HELD_LINES];
    line_addr_t addrs[HELD_LINES];
    flip_t flips[$];
    syndromes_t syndromes;
    int ram;
    int rows;
    bit stored;
    bit all_taken;
    logic stored_poison;

    reader = (round % 3 == 2) ? int'(READER_HM) : $urandom_range(BANKS - 1);
    rsp_ready[reader] = 1'b0;
    taken.delete();
    for (int line = 0; line < int'(HELD_LINES); line++) begin
      answer_t answer;
      int poison_kind;
      ids[line] = int'((local_next++) % 32);
      addrs[line] = {2'b01, 8'(round), 32'($urandom)};
      answer.line = random_line();
      poison_kind = (line == int'(HELD_LINES) - 1) ? (round / FLIP_KINDS) % 4 : $urandom_range(3);
      answer.user = (poison_kind == 1) ? GRANULES'(1 << $urandom_range(GRANULES - 1)) : '0;
      answer.resp = (poison_kind == 2) ? 2'b10 : 2'b00;
      answers[full_id(reader, ids[line])] = answer;
      issue_read(reader, ids[line], addrs[line]);
    end
    stored = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !stored; waited++) begin
      @(negedge clk);
      stored = (dut.u_return.stored_q[reader] == 1) && (32'(dut.u_return.out_count[reader]) == OUT_DEPTH);
    end
    check(stored, "the last line never waited in the return RAM");
    repeat ($urandom_range(1, 4)) @(negedge clk);

    choose_flips(kind, 0, flips);
    syndromes = syndromes_of(flips);
    ram = hdc_ram_find("u_return_ram");
    rows = hdc_ram_depth(ram);
    foreach (flips[index]) begin
      int ram_bit;
      if (flips[index].position < int'(GRANULE_BITS)) begin
        ram_bit = flips[index].word * GRANULE_BITS + flips[index].position;
      end else if (flips[index].position < int'(CODE_BITS)) begin
        ram_bit = LINE_BITS + flips[index].word * GRANULE_CHECK_BITS + flips[index].position -
            GRANULE_BITS;
      end else begin
        ram_bit = RAM_POISON_BIT;
      end
      for (int row = 0; row < rows; row++) begin
        check(hdc_ram_flip_request("u_return_ram", row, ram_bit) == 0, "RAM flip refused");
      end
    end
    repeat (2) @(negedge clk);
    check(taken.size() == 0, "a line left while its reader held ready low");

    rsp_ready[reader] = 1'b1;
    all_taken = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !all_taken; waited++) begin
      @(negedge clk);
      all_taken = (taken.size() == HELD_LINES);
    end
    check(all_taken, $sformatf("%0d of %0d lines taken", taken.size(), HELD_LINES));
    repeat (6) @(negedge clk);

    foreach (taken[index]) begin
      answer_t answer;
      logic poison;
      logic logged;
      bit last;
      int line;
      line = -1;
      for (int candidate = 0; candidate < int'(HELD_LINES); candidate++) begin
        if (int'(taken[index].rsp.id) == ids[candidate]) line = candidate;
      end
      check(taken[index].reader == reader && line == index, $sformatf(
            "line %0d went to reader %0d with id %0d", index, taken[index].reader,
            taken[index].rsp.id));
      if (line < 0) continue;
      last = (line == int'(HELD_LINES) - 1);
      answer = answers[full_id(reader, ids[line])];
      stored_poison = (answer.user != '0) || answer.resp[1];
      poison = stored_poison;
      logged = 0;
      for (int granule = 0; granule < int'(GRANULES); granule++) begin
        if (last && uncorrectable(syndromes[granule])) begin
          poison = 1;
          logged = 1;
        end
      end
      // The interface's own event stands for the line, so the reader must not log it again
      check(taken[index].logged == logged, $sformatf(
            "line %0d after %s: logged flag %0b, expected %0b", line, last ? kind.name() :
            "no flip", taken[index].logged, logged));
      check(taken[index].rsp.poison == poison, $sformatf(
            "line %0d after %s: poison %0b, expected %0b", line, last ? kind.name() : "no flip",
            taken[index].rsp.poison, poison));
      for (int granule = 0; granule < int'(GRANULES); granule++) begin
        if (last && uncorrectable(syndromes[granule])) continue;
        check(taken[index].rsp.data[granule*GRANULE_BITS+:GRANULE_BITS] ==
              answer.line[granule*GRANULE_BITS+:GRANULE_BITS], $sformatf(
              "line %0d after %s: granule %0d differs", line, last ? kind.name() : "no flip",
              granule));
      end
      if (last) kind_runs[0][kind][stored_poison]++;
    end
    match_event(read_events, syndromes, addrs[HELD_LINES-1], {"return RAM after ", kind.name()});
    foreach (ids[line]) answers.delete(full_id(reader, ids[line]));
  endtask

  // W QUEUE ROUND
  // HBM holds WREADY low while four writes fill the W queue. Each entry is checked against the
  // reference encoding and then flipped.
  typedef struct packed {
    line_addr_t                    addr;
    logic [GRANULE_CHECK_BITS-1:0] meta_check;
    logic                          poison;
    line_mask_t                    strb;
    line_check_t                   check;
    line_data_t                    data;
  } w_entry_t;

  w_entry_t flip_value;

  // Places in W order: the output register and its spare, then the queue from its head
  function automatic w_entry_t entry_at(int place);
    int head;
    head = int'(dut.u_w_queue.read_ptr_q);
    case (place)
      0: return dut.w_out_q;
      1: return dut.w_spare_q;
      2: return dut.u_w_queue.storage_q[head];
      default: return dut.u_w_queue.storage_q[1-head];
    endcase
  endfunction

  task automatic force_entry(int place, w_entry_t entry);
    int head;
    head = int'(dut.u_w_queue.read_ptr_q);
    flip_value = entry;
    if (place == 0) begin
      force dut.w_out_q = flip_value;
      release dut.w_out_q;
    end else if (place == 1) begin
      force dut.w_spare_q = flip_value;
      release dut.w_spare_q;
    end else if ((place == 2) == (head == 0)) begin
      force dut.u_w_queue.storage_q[0] = flip_value;
      release dut.u_w_queue.storage_q[0];
    end else begin
      force dut.u_w_queue.storage_q[1] = flip_value;
      release dut.u_w_queue.storage_q[1];
    end
  endtask

  function automatic w_entry_t flip_entry(w_entry_t entry, flip_t flip);
    w_entry_t result;
    result = entry;
    if (flip.word == int'(GRANULES)) begin
      if (flip.position < int'(GRANULE_BITS)) begin
        result.strb[flip.position] = !entry.strb[flip.position];
      end else if (flip.position < int'(CODE_BITS)) begin
        result.meta_check[flip.position-GRANULE_BITS] = !entry.meta_check[flip.position-GRANULE_BITS];
      end else begin
        result.poison = !entry.poison;
      end
    end else if (flip.position < int'(GRANULE_BITS)) begin
      result.data[flip.word*GRANULE_BITS+flip.position] =
          !entry.data[flip.word*GRANULE_BITS+flip.position];
    end else begin
      result.check[flip.word*GRANULE_CHECK_BITS+flip.position-GRANULE_BITS] =
          !entry.check[flip.word*GRANULE_CHECK_BITS+flip.position-GRANULE_BITS];
    end
    return result;
  endfunction

  task automatic w_round(int round);
    hbm_wr_req_t reqs[W_DEPTH];
    flip_e kinds[W_DEPTH];
    syndromes_t syndromes[W_DEPTH];
    bit full;
    bit all_out;

    wready = 1'b0;
    beats.delete();
    write_events.delete();
    for (int line = 0; line < int'(W_DEPTH); line++) begin
      hbm_wr_req_t req;
      req.id = hbm_local_id_t'(line + 4 * (round % 2));
      req.addr = {2'b11, 8'(round), 32'($urandom)};
      req.poison = ((round + line) % 3 == 0);
      req.mask = (line % 2 == 0) ? '1 : {$urandom, $urandom};
      req.data = random_line();
      reqs[line] = req;
      issue_write($urandom_range(WRITERS - 1), req);
    end
    full = 0;
    for (int waited = 0; waited < int'(WAIT_LIMIT) && !full; waited++) begin
      @(negedge clk);
      full = (32'(dut.w_count) == 2) && dut.w_out_valid_q && dut.w_spare_valid_q;
    end
    check(full, "the W queue never filled");
    repeat ($urandom_range(1, 4)) @(negedge clk);

    // The checks that a waiting beat holds still are off for the edges that see the flips, two
    // for the W channel because its poison is registered from the decode. Verilator applies
    // $asserton to every assertion whatever its list says, so all three are turned back on at
    // once. The queue's entries are flipped one edge after the output places to keep the queue's
    // own check off for one edge only.
    $assertkill(0, dut.w_stable_a);
    $assertkill(0, dut.w_poison_stale_a);
    for (int line = 0; line < int'(W_DEPTH); line++) begin
      w_entry_t entry;
      w_entry_t expected;
      flip_t flips[$];
      if (line == 2) begin
        @(negedge clk);
        $assertkill(0, dut.u_w_queue.out_stable_a);
      end
      entry = entry_at(line);
      expected.addr = reqs[line].addr;
      expected.poison = reqs[line].poison;
      expected.strb = reqs[line].mask;
      expected.data = reqs[line].data;
      expected.check = line_code(reqs[line].data, 1'b0);
      expected.meta_check = code_of({reqs[line].poison, reqs[line].mask}, META_BITS);
      check(entry == expected, $sformatf("W queue place %0d does not hold its write encoded",
                                         line));
      kinds[line] = flip_e'((round * W_DEPTH + line) % FLIP_KINDS);
      choose_flips(kinds[line], 1, flips);
      syndromes[line] = syndromes_of(flips);
      foreach (flips[index]) entry = flip_entry(entry, flips[index]);
      force_entry(line, entry);
      kind_runs[1][kinds[line]][reqs[line].poison]++;
    end
    @(negedge clk);
    $asserton(0, dut.u_w_queue.out_stable_a);
    $asserton(0, dut.w_stable_a);
    $asserton(0, dut.w_poison_stale_a);

    // HBM takes the beats, with gaps, and each beat's event is checked as it leaves
    all_out = 0;
    for (int line = 0; line < int'(W_DEPTH); line++) begin
      bit out;
      bit meta_bad;
      bit bad;
      out = 0;
      for (int waited = 0; waited < int'(WAIT_LIMIT) && !out; waited++) begin
        wready = ($urandom_range(99) < 50);
        @(negedge clk);
        out = (beats.size() == line + 1);
      end
      wready = 1'b0;
      check(out, $sformatf("W beat %0d never left", line));
      if (!out) return;
      repeat (3) @(negedge clk);
      meta_bad = uncorrectable(syndromes[line][GRANULES]);
      bad = meta_bad;
      for (int granule = 0; granule < int'(GRANULES); granule++) begin
        if (uncorrectable(syndromes[line][granule])) bad = 1;
      end
      check(beats[line].user == {GRANULES{reqs[line].poison || bad}}, $sformatf(
            "W beat %0d after %s: WUSER %h", line, kinds[line].name(), beats[line].user));
      check(beats[line].strb == (meta_bad ? '1 : reqs[line].mask), $sformatf(
            "W beat %0d after %s: WSTRB differs", line, kinds[line].name()));
      for (int granule = 0; granule < int'(GRANULES); granule++) begin
        if (uncorrectable(syndromes[line][granule])) continue;
        check(beats[line].data[granule*GRANULE_BITS+:GRANULE_BITS] ==
              reqs[line].data[granule*GRANULE_BITS+:GRANULE_BITS], $sformatf(
              "W beat %0d after %s: granule %0d differs", line, kinds[line].name(), granule));
      end
      match_event(write_events, syndromes[line], reqs[line].addr, {"W queue after ",
                                                                   kinds[line].name()});
    end
    wready = 1'b1;
    repeat (20) @(negedge clk);
    wready = 1'b0;
  endtask

  initial begin : sequence_main
    build_columns();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    for (int round = 0; round < int'(ROUNDS); round++) begin
      return_round(round, flip_e'(round % (FLIP_KINDS - 1)));
      w_round(round);
      if (failures > 20) break;
    end

    for (int kind = 0; kind < int'(FLIP_KINDS); kind++) begin
      flip_e value;
      value = flip_e'(kind);
      $display("tb_dmi_ecc: %s on %0d/%0d return lines and %0d/%0d W beats (clean/poisoned)",
               value.name(), kind_runs[0][kind][0], kind_runs[0][kind][1],
               kind_runs[1][kind][0], kind_runs[1][kind][1]);
      if (value != FLIP_META) begin
        check(kind_runs[0][kind][0] > 0 && kind_runs[0][kind][1] > 0, {
              value.name(), " not run on clean and poisoned return lines"});
      end
      check(kind_runs[1][kind][0] > 0 && kind_runs[1][kind][1] > 0, {
            value.name(), " not run on clean and poisoned W beats"});
    end
    check(read_events.size() == 0 && write_events.size() == 0, "events left over");
    $display("tb_dmi_ecc %s: %0d checks, %0d failures",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_dmi_ecc: FAIL");
    else $display("tb_dmi_ecc: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (ROUNDS * 8 * WAIT_LIMIT) @(posedge clk);
    $error("tb_dmi_ecc: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
