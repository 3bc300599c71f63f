// Host link interface testbench: credits, D2H arbitration, routing and the receive pool.

module tb_link;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 20000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned POOL = CFG.rx_pool_entries;
  localparam int unsigned RSP_CREDITS = CFG.h2d_rsp_credits;
  localparam int unsigned SNOOP_CREDITS = CFG.snoop_credits;
  localparam int unsigned ERR_LATENCY = 8;  // event to report, with the error queue
  localparam int unsigned POOL_LATENCY = 2;  // pool read handshake to data
  localparam int unsigned SOURCES = BANKS + 1;  // bank request sources, then the victim buffer
  localparam int unsigned WATCHDOG = CYCLES + 5000;

  import "DPI-C" function int hdc_ram_flip_request(
    input string path_suffix,
    input int row,
    input int bit_index
  );

  // DUT PORTS
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         enable = 1'b0;
  logic                         contain = 1'b0;

  logic                         d2h_req_valid;
  logic       [            2:0] d2h_req_op;
  logic       [  REQ_TAG_W-1:0] d2h_req_tag;
  logic       [LINE_ADDR_W-1:0] d2h_req_addr;
  logic                         d2h_req_credit = 1'b0;
  logic                         d2h_rsp_valid;
  logic       [            2:0] d2h_rsp_op;
  logic       [  SNP_TAG_W-1:0] d2h_rsp_tag;
  logic                         d2h_rsp_credit = 1'b0;
  logic                         d2h_data_valid;
  logic                         d2h_data_kind;
  logic       [  REQ_TAG_W-1:0] d2h_data_tag;
  logic                         d2h_data_poison;
  logic       [  LINE_BITS-1:0] d2h_data_data;
  logic                         d2h_data_credit = 1'b0;
  logic                         h2d_snp_valid = 1'b0;
  logic       [            1:0] h2d_snp_op = '0;
  logic       [  SNP_TAG_W-1:0] h2d_snp_tag = '0;
  logic       [LINE_ADDR_W-1:0] h2d_snp_addr = '0;
  logic                         h2d_snp_credit;
  logic                         h2d_rsp_valid = 1'b0;
  logic       [            2:0] h2d_rsp_op = '0;
  logic       [  REQ_TAG_W-1:0] h2d_rsp_tag = '0;
  logic                         h2d_rsp_credit;
  logic                         h2d_data_valid = 1'b0;
  logic       [  REQ_TAG_W-1:0] h2d_data_tag = '0;
  logic                         h2d_data_poison = 1'b0;
  logic       [  LINE_BITS-1:0] h2d_data_data = '0;
  logic                         h2d_data_credit;

  logic       [      BANKS-1:0] bank_req_valid = '0;
  logic       [      BANKS-1:0] bank_req_ready;
  d2h_req_t   [      BANKS-1:0] bank_req = '0;
  logic       [      BANKS-1:0] bank_rsp_valid;
  h2d_rsp_t   [      BANKS-1:0] bank_rsp;
  logic       [      BANKS-1:0] note_valid;
  rx_note_t   [      BANKS-1:0] note;
  logic       [      BANKS-1:0] pool_rd_valid = '0;
  logic       [      BANKS-1:0] pool_rd_ready;
  pool_rd_t   [      BANKS-1:0] pool_rd = '0;
  logic       [      BANKS-1:0] pool_data_valid;
  pool_data_t [      BANKS-1:0] pool_data;

  logic                         vb_req_valid = 1'b0;
  logic                         vb_req_ready;
  d2h_req_t                     vb_req = '0;
  logic                         vb_rsp_valid;
  h2d_rsp_t                     vb_rsp;
  logic                         vb_data_valid = 1'b0;
  logic                         vb_data_ready;
  d2h_data_t                    vb_data = '0;
  d2h_data_t                    vb_offer = '0;  // line behind vb_data_valid
  bit                           vb_data_due = 0;  // vb_data holds the line taken last cycle
  logic                         snp_valid;
  h2d_snp_t                     snp;
  logic                         snp_free = 1'b0;
  logic                         snp_rsp_valid = 1'b0;
  logic                         snp_rsp_ready;
  d2h_rsp_t                     snp_rsp = '0;
  logic                         snp_data_valid = 1'b0;
  logic                         snp_data_ready;
  d2h_data_t                    snp_data = '0;
  err_event_t                   err;

  hdc_link #(
      .CFG(CFG)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .enable_i              (enable),
      .contain_i             (contain),
      .host_d2h_req_valid_o  (d2h_req_valid),
      .host_d2h_req_op_o     (d2h_req_op),
      .host_d2h_req_tag_o    (d2h_req_tag),
      .host_d2h_req_addr_o   (d2h_req_addr),
      .host_d2h_req_credit_i (d2h_req_credit),
      .host_d2h_rsp_valid_o  (d2h_rsp_valid),
      .host_d2h_rsp_op_o     (d2h_rsp_op),
      .host_d2h_rsp_tag_o    (d2h_rsp_tag),
      .host_d2h_rsp_credit_i (d2h_rsp_credit),
      .host_d2h_data_valid_o (d2h_data_valid),
      .host_d2h_data_kind_o  (d2h_data_kind),
      .host_d2h_data_tag_o   (d2h_data_tag),
      .host_d2h_data_poison_o(d2h_data_poison),
      .host_d2h_data_data_o  (d2h_data_data),
      .host_d2h_data_credit_i(d2h_data_credit),
      .host_h2d_snp_valid_i  (h2d_snp_valid),
      .host_h2d_snp_op_i     (h2d_snp_op),
      .host_h2d_snp_tag_i    (h2d_snp_tag),
      .host_h2d_snp_addr_i   (h2d_snp_addr),
      .host_h2d_snp_credit_o (h2d_snp_credit),
      .host_h2d_rsp_valid_i  (h2d_rsp_valid),
      .host_h2d_rsp_op_i     (h2d_rsp_op),
      .host_h2d_rsp_tag_i    (h2d_rsp_tag),
      .host_h2d_rsp_credit_o (h2d_rsp_credit),
      .host_h2d_data_valid_i (h2d_data_valid),
      .host_h2d_data_tag_i   (h2d_data_tag),
      .host_h2d_data_poison_i(h2d_data_poison),
      .host_h2d_data_data_i  (h2d_data_data),
      .host_h2d_data_credit_o(h2d_data_credit),
      .bank_req_valid_i      (bank_req_valid),
      .bank_req_ready_o      (bank_req_ready),
      .bank_req_i            (bank_req),
      .bank_rsp_valid_o      (bank_rsp_valid),
      .bank_rsp_o            (bank_rsp),
      .bank_rx_note_valid_o  (note_valid),
      .bank_rx_note_o        (note),
      .bank_pool_rd_valid_i  (pool_rd_valid),
      .bank_pool_rd_ready_o  (pool_rd_ready),
      .bank_pool_rd_i        (pool_rd),
      .bank_pool_data_valid_o(pool_data_valid),
      .bank_pool_data_o      (pool_data),
      .vb_req_valid_i        (vb_req_valid),
      .vb_req_ready_o        (vb_req_ready),
      .vb_req_i              (vb_req),
      .vb_rsp_valid_o        (vb_rsp_valid),
      .vb_rsp_o              (vb_rsp),
      .vb_data_valid_i       (vb_data_valid),
      .vb_data_ready_o       (vb_data_ready),
      .vb_data_i             (vb_data),
      .snp_valid_o           (snp_valid),
      .snp_o                 (snp),
      .snp_free_i            (snp_free),
      .snp_rsp_valid_i       (snp_rsp_valid),
      .snp_rsp_ready_o       (snp_rsp_ready),
      .snp_rsp_i             (snp_rsp),
      .snp_data_valid_i      (snp_data_valid),
      .snp_data_ready_o      (snp_data_ready),
      .snp_data_i            (snp_data),
      .err_o                 (err)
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

  // Host side credit counts, from the pulses seen
  int host_snp_credits = 0;
  int host_rsp_credits = 0;
  int host_data_credits = 0;
  int d2h_req_credits = 0;  // given to the device and not yet used
  int d2h_data_credits = 0;
  int d2h_rsp_credits = 0;
  int initial_data_pulses = 0;
  int initial_rsp_pulses = 0;
  int initial_snp_pulses = 0;
  int data_pulse_gaps = 0;
  int rsp_pulse_gaps = 0;
  int snp_pulse_gaps = 0;
  bit data_initial_done = 0;
  bit rsp_initial_done = 0;
  bit snp_initial_done = 0;

  // Snoops: host to engine, the engine model's answers, responses and data back to the host
  typedef struct {
    h2d_snp_t snp;
    longint unsigned due;
  } snoop_due_t;
  snoop_due_t snoop_due[$];
  typedef struct {
    h2d_snp_t snp;
    longint unsigned ready_at;
    bit forward;
    bit rsp_done;
    bit data_done;
  } engine_snoop_t;
  engine_snoop_t engine[$];
  int snoop_outstanding = 0;  // sent by the host, credit not yet returned
  int frees_owed = 0;
  bit [255:0] snoop_tag_busy = '0;
  d2h_rsp_t expected_rsp[$];
  int unsigned snoops_sent = 0;
  int unsigned snoop_rsp_seen = 0;
  int unsigned snoop_data_seen = 0;
  int snoop_rate = 20;
  int poison_rate = 12;  // percent of H2D lines sent poisoned

  // Error events expected, matched in any order within their deadline
  typedef struct {
    err_class_e cls;
    logic [3:0] unit;
    int kind;  // pool error kind (1 correctable, 2 uncorrectable), 0 for poison in
    longint unsigned deadline;
  } err_due_t;
  err_due_t err_due[$];
  int unsigned poison_in_expected = 0;
  int unsigned poison_in_seen = 0;
  int unsigned err_pairs = 0;  // cycles with both error sources at once
  int unsigned err_room_stalls = 0;

  // D2H request streams, one per source, and what the host must see
  int unsigned source_sent[SOURCES];
  d2h_req_t expected_req[$];
  int unsigned req_seen = 0;
  d2h_data_t expected_data[$];
  int unsigned data_seen = 0;
  int unsigned data_offered = 0;

  // H2D responses, each due at its owner one cycle later
  typedef struct {
    h2d_rsp_t rsp;
    longint unsigned due;
  } rsp_due_t;
  rsp_due_t rsp_due[$];
  int unsigned rsp_sent = 0;
  int unsigned rsp_routed = 0;

  // H2D data and receive pool
  typedef struct {
    req_tag_t tag;
    logic poison;
    line_data_t data;
  } host_line_t;
  host_line_t landing[$];  // in arrival order, until its note
  host_line_t pool_line[int];  // by entry, from the note to the read
  int pool_entries_held = 0;
  bit [REQ_TAG_W-1:0] tag_busy[bit [REQ_TAG_W-1:0]];
  int unsigned lines_sent = 0;
  int unsigned lines_read = 0;

  typedef struct {
    int entry;
    int bank;
    lb_idx_t lb;
    longint unsigned due;
    host_line_t line;
    logic expect_poison;
    int expect_error;  // 0 none, 1 correctable, 2 uncorrectable
    int bad_granule;  // left out of the compare, or -1
    int flip;  // flip kind, or -1
  } pool_read_t;
  pool_read_t pool_reads[$];
  int notes_by_bank[BANKS][$];  // entries each bank may read
  int unsigned errors_expected[3];
  int unsigned errors_seen[3];

  // Flips requested per pool entry before its read
  typedef enum int {
    FLIP_BIT,  // one data or check bit
    FLIP_TWO_BITS,  // two bits of one granule
    FLIP_POISON,  // the poison bit
    FLIP_POISON_FIRST,  // the poison bit and a bit of granule 0
    FLIP_POISON_OTHER  // the poison bit and a bit of another granule
  } flip_e;
  localparam int unsigned FLIP_KINDS = 5;
  localparam int unsigned POISON_BIT = LINE_BITS + LINE_CHECK_BITS;

  flip_e flip_kind[int];
  int flip_granule[int];
  int unsigned flips_read[FLIP_KINDS][2];  // by kind and stored poison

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

  function automatic bit flip_uncorrectable(flip_e kind);
    return (kind == FLIP_TWO_BITS) || (kind == FLIP_POISON_FIRST);
  endfunction

  // PHASES
  bit host_active = 0;  // host sends H2D messages
  bit sources_active = 0;
  int d2h_credit_rate = 50;  // percent chance of a credit pulse a cycle
  int read_rate = 30;  // percent chance a bank starts a pool read

  // MAIN LOOP

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // CREDITS TO THE HOST
      if (h2d_snp_credit) begin
        host_snp_credits++;
        if (!snp_initial_done) initial_snp_pulses++;
      end else if (enable && !snp_initial_done && initial_snp_pulses > 0) begin
        snp_pulse_gaps++;
      end
      if (initial_snp_pulses == int'(SNOOP_CREDITS)) snp_initial_done = 1;
      if (h2d_rsp_credit) begin
        host_rsp_credits++;
        if (!rsp_initial_done) initial_rsp_pulses++;
      end else if (enable && !rsp_initial_done && initial_rsp_pulses > 0) begin
        rsp_pulse_gaps++;
      end
      if (h2d_data_credit) begin
        host_data_credits++;
        if (!data_initial_done) initial_data_pulses++;
      end else if (enable && !data_initial_done && initial_data_pulses > 0) begin
        data_pulse_gaps++;
      end
      if (initial_rsp_pulses == int'(RSP_CREDITS)) rsp_initial_done = 1;
      if (initial_data_pulses == int'(POOL)) data_initial_done = 1;
      check(enable || !(h2d_snp_credit || h2d_rsp_credit || h2d_data_credit),
            "credit pulse before enable");
      check(host_snp_credits + snoop_outstanding <= int'(SNOOP_CREDITS), $sformatf(
            "snoop credits %0d with %0d snoops outstanding exceed the engine's slots",
            host_snp_credits,
            snoop_outstanding
            ));
      check(host_data_credits + pool_entries_held <= int'(POOL), $sformatf(
            "data credits %0d with %0d entries held exceed the pool",
            host_data_credits,
            pool_entries_held
            ));

      // D2H MESSAGES SEEN BY THE HOST
      if (d2h_req_valid) begin
        d2h_req_credits--;
        check(d2h_req_credits >= 0, "request sent without a credit");
        check(expected_req.size() > 0, "request nobody offered");
        if (expected_req.size() > 0) begin
          int found;
          found = -1;
          foreach (expected_req[index]) begin
            if (found < 0 && expected_req[index].addr == d2h_req_addr &&
                expected_req[index].tag == d2h_req_tag &&
                expected_req[index].op == d2h_req_op_e'(d2h_req_op)) begin
              found = index;
            end
          end
          check(found >= 0, $sformatf(
                "request tag %h addr %h not expected", d2h_req_tag, d2h_req_addr));
          if (found >= 0) begin
            // Requests of one source leave in the order offered
            foreach (expected_req[index]) begin
              if (index < found) begin
                check(expected_req[index].addr[LINE_ADDR_W-1-:8] != d2h_req_addr[LINE_ADDR_W-1-:8],
                      "requests of one source out of order");
              end
            end
            expected_req.delete(found);
          end
        end
        req_seen++;
      end
      if (d2h_rsp_valid) begin
        d2h_rsp_credits--;
        check(d2h_rsp_credits >= 0, "snoop response sent without a credit");
        check(expected_rsp.size() > 0, "snoop response nobody offered");
        if (expected_rsp.size() > 0) begin
          d2h_rsp_t want;
          want = expected_rsp.pop_front();
          check(d2h_rsp_op == 3'(want.op) && d2h_rsp_tag == want.tag, $sformatf(
                "snoop response %0d tag %h, expected %0d tag %h",
                d2h_rsp_op,
                d2h_rsp_tag,
                want.op,
                want.tag
                ));
        end
        snoop_rsp_seen++;
      end
      if (d2h_data_valid && d2h_data_kind == D2H_DATA_SNOOP) snoop_data_seen++;
      if (d2h_data_valid) begin
        d2h_data_credits--;
        check(d2h_data_credits >= 0, "data sent without a credit");
        check(expected_data.size() > 0, "data nobody offered");
        if (expected_data.size() > 0) begin
          d2h_data_t want;
          want = expected_data.pop_front();
          check(
              d2h_data_kind == want.kind && d2h_data_tag == want.tag && d2h_data_data == want.data,
              "D2H data differs from the offer");
          check(d2h_data_poison == want.poison, $sformatf(
                "D2H data poison %0b, expected %0b", d2h_data_poison, want.poison));
        end
        data_seen++;
      end

      // D2H HANDSHAKES AT THE SOURCES
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_req_valid[bank] && bank_req_ready[bank]) begin
          expected_req.push_back(bank_req[bank]);
          bank_req_valid[bank] <= 1'b0;
        end
      end
      if (vb_req_valid && vb_req_ready) begin
        expected_req.push_back(vb_req);
        vb_req_valid <= 1'b0;
      end
      // The victim buffer hands its line over in the cycle after the handshake, and drives a
      // random line in the other cycles.
      if (vb_data_due) begin
        d2h_data_t sent;
        sent = vb_data;
        sent.poison = vb_data.poison || contain;
        expected_data.push_back(sent);
      end
      vb_data_due = vb_data_valid && vb_data_ready;
      vb_data.data   <= random_line();
      vb_data.poison <= 1'($urandom);
      if (vb_data_valid && vb_data_ready) begin
        vb_data <= vb_offer;
        vb_data_valid <= 1'b0;
      end
      check(!(vb_data_valid && vb_data_ready && snp_data_valid && snp_data_ready),
            "both data sources taken in one cycle");

      // SNOOP ENGINE MODEL
      // Snoops reach the engine one cycle after the host sends them, like an H2D response
      // reaches its owner (HP-E-14).
      if (snp_valid) begin
        check(snoop_due.size() > 0 && snoop_due[0].due == cycle,
              "snoop at the engine at the wrong time");
        if (snoop_due.size() > 0) begin
          engine_snoop_t item;
          check(snp == snoop_due[0].snp, "snoop payload differs at the engine");
          item.snp = snoop_due[0].snp;
          item.ready_at = cycle + $urandom_range(1, 30);
          item.forward = ($urandom_range(2) == 0);
          item.rsp_done = 0;
          item.data_done = !item.forward;
          engine.push_back(item);
          void'(snoop_due.pop_front());
        end
      end
      check(snoop_due.size() == 0 || snoop_due[0].due >= cycle, "snoop never reached the engine");
      if (snp_rsp_valid && snp_rsp_ready) begin
        expected_rsp.push_back(snp_rsp);
        snp_rsp_valid <= 1'b0;
        foreach (engine[index]) begin
          if (engine[index].snp.tag == snp_rsp.tag && !engine[index].rsp_done) begin
            engine[index].rsp_done = 1;
          end
        end
      end
      if (snp_data_valid && snp_data_ready) begin
        d2h_data_t sent;
        sent = snp_data;
        sent.poison = snp_data.poison || contain;
        expected_data.push_back(sent);
        snp_data_valid <= 1'b0;
        foreach (engine[index]) begin
          if (req_tag_t'(engine[index].snp.tag) == snp_data.tag && !engine[index].data_done) begin
            engine[index].data_done = 1;
          end
        end
      end
      snp_free <= 1'b0;
      if (frees_owed > 0) begin
        snp_free <= 1'b1;
        frees_owed--;
        snoop_outstanding--;
      end
      for (int index = int'(engine.size()) - 1; index >= 0; index--) begin
        if (engine[index].rsp_done && engine[index].data_done) begin
          snoop_tag_busy[engine[index].snp.tag] = 1'b0;
          engine.delete(index);
          frees_owed++;
        end
      end
      // Response and data of one snoop are offered in either order
      if ((!snp_rsp_valid || snp_rsp_ready) && $urandom_range(99) < 50) begin
        foreach (engine[index]) begin
          if (!engine[index].rsp_done && engine[index].ready_at <= cycle &&
              !(snp_rsp_valid && snp_rsp.tag == engine[index].snp.tag)) begin
            d2h_rsp_t offer;
            offer.op  = engine[index].forward ? RSP_I_FWD_M : d2h_rsp_op_e'($urandom_range(2));
            offer.tag = engine[index].snp.tag;
            snp_rsp <= offer;
            snp_rsp_valid <= 1'b1;
            break;
          end
        end
      end
      if ((!snp_data_valid || snp_data_ready) && $urandom_range(99) < 50) begin
        foreach (engine[index]) begin
          if (!engine[index].data_done && engine[index].ready_at <= cycle &&
              !(snp_data_valid && snp_data.tag == req_tag_t'(engine[index].snp.tag))) begin
            d2h_data_t offer;
            offer.kind = D2H_DATA_SNOOP;
            offer.tag = req_tag_t'(engine[index].snp.tag);
            offer.poison = ($urandom_range(9) == 0);
            offer.data = random_line();
            snp_data <= offer;
            snp_data_valid <= 1'b1;
            break;
          end
        end
      end

      // NEW D2H OFFERS
      if (sources_active) begin
        for (int source = 0; source < int'(SOURCES); source++) begin
          bit busy;
          bit handshake;
          busy = (source < int'(BANKS)) ? bank_req_valid[source] : vb_req_valid;
          handshake = (source < int'(BANKS)) ? (bank_req_valid[source] && bank_req_ready[source])
              : (vb_req_valid && vb_req_ready);
          if ((!busy || handshake) && ($urandom_range(99) < 40)) begin
            d2h_req_t offer;
            offer.op = (source < int'(BANKS)) ? d2h_req_op_e'($urandom_range(3)) :
                d2h_req_op_e'($urandom_range(5, 4));
            offer.tag = (source < int'(BANKS)) ? {1'b0, 3'(source), 5'($urandom)} :
                {1'b1, 3'b000, 5'($urandom)};
            offer.addr = {8'(source), 2'b00, 32'(source_sent[source]++)};
            if (source < int'(BANKS)) begin
              bank_req[source] <= offer;
              bank_req_valid[source] <= 1'b1;
            end else begin
              vb_req <= offer;
              vb_req_valid <= 1'b1;
            end
          end
        end
        if ((!vb_data_valid || vb_data_ready) && ($urandom_range(99) < 30)) begin
          d2h_data_t offer;
          offer.kind = D2H_DATA_EVICT;
          offer.tag = {1'b1, 3'b000, 5'($urandom)};
          offer.poison = ($urandom_range(9) == 0);
          offer.data = random_line();
          vb_offer = offer;
          vb_data_valid <= 1'b1;
          data_offered++;
        end
      end

      // D2H CREDITS FROM THE HOST
      // The host keeps the device's unused credits under the limit of the specification.
      d2h_req_credit  <= 1'b0;
      d2h_data_credit <= 1'b0;
      d2h_rsp_credit  <= 1'b0;
      if ($urandom_range(99) < d2h_credit_rate && d2h_req_credits < 200) begin
        d2h_req_credit <= 1'b1;
        d2h_req_credits++;
      end
      if ($urandom_range(99) < d2h_credit_rate && d2h_data_credits < 200) begin
        d2h_data_credit <= 1'b1;
        d2h_data_credits++;
      end
      if ($urandom_range(99) < d2h_credit_rate && d2h_rsp_credits < 200) begin
        d2h_rsp_credit <= 1'b1;
        d2h_rsp_credits++;
      end

      // H2D RESPONSES ARRIVE AT THEIR OWNERS
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_rsp_valid[bank]) begin
          check(rsp_due.size() > 0 && rsp_due[0].due == cycle, "bank response at the wrong time");
          if (rsp_due.size() > 0) begin
            check(
                rsp_due[0].rsp.tag[8] == 1'b0 && rsp_due[0].rsp.tag[7:5] == 3'(bank) &&
                  bank_rsp[bank] == rsp_due[0].rsp,
                "response routed to the wrong bank");
            void'(rsp_due.pop_front());
            rsp_routed++;
          end
        end
      end
      if (vb_rsp_valid) begin
        check(rsp_due.size() > 0 && rsp_due[0].due == cycle, "victim response at the wrong time");
        if (rsp_due.size() > 0) begin
          check(rsp_due[0].rsp.tag[8] == 1'b1 && vb_rsp == rsp_due[0].rsp,
                "response routed to the wrong owner");
          void'(rsp_due.pop_front());
          rsp_routed++;
        end
      end
      check(rsp_due.size() == 0 || rsp_due[0].due >= cycle, "response never arrived");
      check(host_rsp_credits + int'(rsp_due.size()) <= int'(RSP_CREDITS) || !rsp_initial_done,
            $sformatf(
            "response credits %0d with %0d in flight exceed the slots",
            host_rsp_credits,
            rsp_due.size()
            ));

      // NOTES
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (note_valid[bank]) begin
          check(landing.size() > 0, "note without host data");
          if (landing.size() > 0) begin
            host_line_t line;
            line = landing.pop_front();
            check(
                line.tag[7:5] == 3'(bank) && note[bank].trk == line.tag[4:0] &&
                  note[bank].poison == line.poison,
                "note differs from the host data");
            check(!pool_line.exists(int'(note[bank].entry)), "pool entry allocated twice");
            check(int'(note[bank].entry) < int'(POOL), "pool entry out of range");
            pool_line[int'(note[bank].entry)] = line;
            notes_by_bank[bank].push_back(int'(note[bank].entry));
          end
        end
      end

      // POOL READS AND DATA
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (pool_data_valid[bank]) begin
          check(pool_reads.size() > 0 && pool_reads[0].due == cycle && pool_reads[0].bank == bank,
                "pool data at the wrong time or bank");
          if (pool_reads.size() > 0) begin
            pool_read_t read;
            read = pool_reads.pop_front();
            check(pool_data[bank].lb == read.lb, "pool data line buffer differs");
            begin
              line_data_t seen_data;
              seen_data = pool_data[bank].data;
              if (read.bad_granule >= 0) begin
                seen_data[read.bad_granule*64+:64] = read.line.data[read.bad_granule*64+:64];
              end
              check(seen_data == read.line.data, $sformatf(
                    "pool data differs for entry %0d", read.entry));
            end
            check(pool_data[bank].poison == read.expect_poison, $sformatf(
                  "pool poison %0b, expected %0b", pool_data[bank].poison, read.expect_poison));
            if (read.expect_error != 0) begin
              err_due_t item;
              item.cls = (read.expect_error == 2) ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
              item.unit = 4'(bank);
              item.kind = read.expect_error;
              item.deadline = cycle + ERR_LATENCY;
              err_due.push_back(item);
            end
            if (read.flip >= 0) flips_read[read.flip][read.line.poison]++;
            lines_read++;
          end
        end
      end
      // ERROR EVENTS
      if (err.valid) begin
        int found;
        found = -1;
        foreach (err_due[index]) begin
          if (found < 0 && err_due[index].cls == err.cls && err_due[index].unit == err.unit) begin
            found = index;
          end
        end
        check(err.src == ESRC_RX_POOL, "error event of a foreign source");
        check(found >= 0, $sformatf(
              "error event class %0d unit %0d nobody caused", err.cls, err.unit));
        if (found >= 0) begin
          if (err_due[found].kind != 0) errors_seen[err_due[found].kind]++;
          else poison_in_seen++;
          err_due.delete(found);
        end
      end
      check(err_due.size() == 0 || err_due[0].deadline >= cycle, "error event never reported");
      if (dut.err_event[0].valid && dut.err_event[1].valid) err_pairs++;
      if (!dut.err_room) err_room_stalls++;
      check(pool_reads.size() == 0 || pool_reads[0].due >= cycle, "pool data never came");

      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (pool_rd_valid[bank] && pool_rd_ready[bank]) begin
          pool_read_t read;
          int entry;
          entry = int'(pool_rd[bank].entry);
          read.entry = entry;
          read.bank = bank;
          read.lb = pool_rd[bank].lb;
          read.due = cycle + POOL_LATENCY;
          read.line = pool_line[entry];
          read.expect_poison = pool_line[entry].poison;
          read.expect_error = 0;
          read.bad_granule = -1;
          read.flip = -1;
          if (flip_kind.exists(entry)) begin
            // One flip anywhere is corrected with the poison bit kept. Two in one granule poison
            // the line, and that granule is compared only through the poison bit.
            read.flip = int'(flip_kind[entry]);
            if (flip_uncorrectable(flip_kind[entry])) begin
              read.expect_error  = 2;
              read.expect_poison = 1'b1;
              read.bad_granule   = flip_granule[entry];
            end else begin
              read.expect_error = 1;
            end
            flip_kind.delete(entry);
          end
          pool_reads.push_back(read);
          pool_line.delete(entry);
          pool_entries_held--;
          tag_busy.delete(read.line.tag);
          pool_rd_valid[bank] <= 1'b0;
        end
      end

      for (int bank = 0; bank < int'(BANKS); bank++) begin
        bit busy;
        busy = pool_rd_valid[bank] && !pool_rd_ready[bank];
        if (!busy && notes_by_bank[bank].size() > 0 && $urandom_range(99) < read_rate) begin
          int pick;
          pool_rd_t request;
          pick = $urandom_range(notes_by_bank[bank].size() - 1);
          request.entry = pool_idx_t'(notes_by_bank[bank][pick]);
          request.lb = lb_idx_t'($urandom);
          notes_by_bank[bank].delete(pick);
          pool_rd[bank] <= request;
          pool_rd_valid[bank] <= 1'b1;
        end
      end

      // H2D MESSAGES FROM THE HOST
      h2d_rsp_valid  <= 1'b0;
      h2d_data_valid <= 1'b0;
      h2d_snp_valid  <= 1'b0;
      if (host_active && host_snp_credits > 0 && $urandom_range(99) < snoop_rate) begin
        snoop_due_t item;
        int tag;
        tag = $urandom_range(255);
        if (!snoop_tag_busy[tag]) begin
          snoop_tag_busy[tag] = 1'b1;
          host_snp_credits--;
          snoop_outstanding++;
          item.snp.op = h2d_snp_op_e'($urandom_range(2));
          item.snp.tag = snp_tag_t'(tag);
          item.snp.addr = {$urandom, 10'($urandom)};
          item.due = cycle + 2;
          snoop_due.push_back(item);
          h2d_snp_valid <= 1'b1;
          h2d_snp_op <= 2'(item.snp.op);
          h2d_snp_tag <= item.snp.tag;
          h2d_snp_addr <= item.snp.addr;
          snoops_sent++;
        end
      end
      if (host_active && host_rsp_credits > 0 && $urandom_range(99) < 50) begin
        rsp_due_t item;
        host_rsp_credits--;
        item.rsp.op = h2d_rsp_op_e'($urandom_range(5));
        if ($urandom_range(3) == 0) begin
          item.rsp.tag = {1'b1, 3'b000, 5'($urandom)};
        end else begin
          item.rsp.tag = {1'b0, 3'($urandom_range(BANKS - 1)), 5'($urandom)};
        end
        item.due = cycle + 2;
        rsp_due.push_back(item);
        h2d_rsp_valid <= 1'b1;
        h2d_rsp_op <= 3'(item.rsp.op);
        h2d_rsp_tag <= item.rsp.tag;
        rsp_sent++;
      end
      if (host_active && host_data_credits > 0 && $urandom_range(99) < 60) begin
        host_line_t line;
        int tries;
        tries = 0;
        do begin
          line.tag = {1'b0, 3'($urandom_range(BANKS - 1)), 5'($urandom)};
          tries++;
        end while (tag_busy.exists(
            line.tag
        ) && tries < 50);
        if (!tag_busy.exists(line.tag)) begin
          host_data_credits--;
          tag_busy[line.tag] = 1'b1;
          line.poison = ($urandom_range(99) < poison_rate);
          line.data = random_line();
          landing.push_back(line);
          if (line.poison) begin
            err_due_t item;
            item.cls = ERR_POISON_IN;
            item.unit = 4'(line.tag[7:5]);
            item.kind = 0;
            item.deadline = cycle + ERR_LATENCY;
            err_due.push_back(item);
            poison_in_expected++;
          end
          pool_entries_held++;
          h2d_data_valid <= 1'b1;
          h2d_data_tag <= line.tag;
          h2d_data_poison <= line.poison;
          h2d_data_data <= line.data;
          lines_sent++;
        end
      end
    end
  end

  // Flips land in entries whose note has been seen and whose read has not started. Half of
  // the poison-bit flips go to poisoned lines, so both stored values are covered.
  task automatic inject_flips(input int count);
    int done;
    done = 0;
    for (int attempt = 0; attempt < 400 && done < count; attempt++) begin
      int candidates[$];
      int entry;
      flip_e kind;
      int want_poison;
      int granule;
      int other;
      int bit_a;
      int bit_b;
      @(negedge clk);
      kind = flip_e'($urandom_range(FLIP_KINDS - 1));
      want_poison = (kind >= FLIP_POISON) ? int'($urandom_range(1)) : -1;
      foreach (pool_line[key]) begin
        if (!flip_kind.exists(key) && (want_poison < 0 || pool_line[key].poison == want_poison))
          candidates.push_back(key);
      end
      // Only entries the banks have not started reading
      foreach (pool_rd_valid[bank]) begin
        if (pool_rd_valid[bank]) begin
          foreach (candidates[index]) begin
            if (candidates[index] == int'(pool_rd[bank].entry)) candidates.delete(index);
          end
        end
      end
      if (candidates.size() == 0) continue;
      entry   = candidates[$urandom_range(candidates.size()-1)];

      granule = (kind == FLIP_POISON_FIRST) ? 0 : $urandom_range(GRANULES - 1);
      other   = $urandom_range(1, GRANULES - 1);
      bit_a   = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
      do begin
        bit_b = granule_bit(granule, $urandom_range(GRANULE_BITS + GRANULE_CHECK_BITS - 1));
      end while (bit_b == bit_a);
      case (kind)
        FLIP_BIT: begin
          check(hdc_ram_flip_request("u_pool_ram", entry, bit_a) == 0, "flip refused");
        end
        FLIP_TWO_BITS: begin
          check(hdc_ram_flip_request("u_pool_ram", entry, bit_a) == 0, "flip refused");
          check(hdc_ram_flip_request("u_pool_ram", entry, bit_b) == 0, "flip refused");
        end
        FLIP_POISON: begin
          check(hdc_ram_flip_request("u_pool_ram", entry, POISON_BIT) == 0, "flip refused");
        end
        FLIP_POISON_FIRST: begin
          check(hdc_ram_flip_request("u_pool_ram", entry, POISON_BIT) == 0, "flip refused");
          check(hdc_ram_flip_request("u_pool_ram", entry, bit_a) == 0, "flip refused");
        end
        default: begin
          check(hdc_ram_flip_request("u_pool_ram", entry, POISON_BIT) == 0, "flip refused");
          check(hdc_ram_flip_request(
                "u_pool_ram", entry, granule_bit(other, $urandom_range(GRANULE_BITS - 1))) == 0,
                "flip refused");
        end
      endcase
      flip_kind[entry] = kind;
      flip_granule[entry] = granule;
      errors_expected[flip_uncorrectable(kind)?2 : 1]++;
      done++;
    end
  endtask

  // SEQUENCE
  initial begin : sequence_main
    int enable_delay;
    enable_delay = $urandom_range(5, 40);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // No credit may be given before enable
    repeat (enable_delay) @(posedge clk);
    enable <= 1'b1;
    repeat (POOL + 10) @(posedge clk);
    check(data_initial_done && host_data_credits == int'(POOL), $sformatf(
          "%0d initial data credits, expected %0d", host_data_credits, POOL));
    check(rsp_initial_done && host_rsp_credits == int'(RSP_CREDITS), $sformatf(
          "%0d initial response credits, expected %0d", host_rsp_credits, RSP_CREDITS));
    check(snp_initial_done && host_snp_credits == int'(SNOOP_CREDITS), $sformatf(
          "%0d initial snoop credits, expected %0d", host_snp_credits, SNOOP_CREDITS));
    check(data_pulse_gaps == 0 && rsp_pulse_gaps == 0 && snp_pulse_gaps == 0,
          "initial credits not one per cycle");

    // Random traffic in phases: credit stalls, slow bank reads, containment
    host_active = 1;
    sources_active = 1;
    for (int phase = 0; phase < 8; phase++) begin
      d2h_credit_rate = (phase % 3 == 1) ? 0 : ((phase % 3 == 2) ? 10 : 60);
      read_rate = (phase % 4 == 3) ? 2 : 40;
      poison_rate = (phase == 4 || phase == 6) ? 100 : 12;
      snoop_rate = (phase % 2 == 0) ? 60 : 10;
      contain <= (phase == 5);
      repeat (CYCLES / 16) @(posedge clk);
      inject_flips(12);
      repeat (CYCLES / 16) @(posedge clk);
    end

    // Drain and count what the host holds
    host_active = 0;
    sources_active = 0;
    d2h_credit_rate = 60;
    read_rate = 100;
    repeat (400) @(posedge clk);
    contain <= 1'b0;
    check(expected_req.size() == 0, $sformatf("%0d requests never sent", expected_req.size()));
    check(expected_data.size() == 0, "offered data never sent");
    check(rsp_due.size() == 0, "responses not routed");
    check(pool_line.num() == 0 && landing.size() == 0, "pool lines never read");
    check(host_rsp_credits == int'(RSP_CREDITS), $sformatf(
          "host holds %0d response credits at the end", host_rsp_credits));
    check(host_data_credits == int'(POOL), $sformatf(
          "host holds %0d data credits at the end", host_data_credits));
    check(host_snp_credits == int'(SNOOP_CREDITS) && engine.size() == 0 && snoop_due.size() == 0,
          $sformatf("host holds %0d snoop credits at the end", host_snp_credits));
    check(expected_rsp.size() == 0, "offered snoop responses never sent");
    check(err_due.size() == 0, "error events never reported");
    check(poison_in_seen == poison_in_expected && poison_in_expected > 100, $sformatf(
          "%0d poisoned lines reported of %0d", poison_in_seen, poison_in_expected));
    check(err_pairs > 0 && err_room_stalls > 0, "the two error sources never met");
    check(snoops_sent > 1000 && snoop_rsp_seen == snoops_sent && snoop_data_seen > 100,
          "too few snoops to mean anything");
    check(errors_seen[1] == errors_expected[1] && errors_seen[2] == errors_expected[2], $sformatf(
          "errors seen %0d/%0d, expected %0d/%0d",
          errors_seen[1],
          errors_seen[2],
          errors_expected[1],
          errors_expected[2]
          ));
    check(lines_read > 200 && req_seen > 1000 && data_seen > 400 && rsp_routed > 200,
          "too little traffic to mean anything");
    check(errors_expected[1] > 0 && errors_expected[2] > 0, "no flips landed");
    for (int kind = 0; kind < int'(FLIP_KINDS); kind++) begin
      string name;
      name = flip_name(kind);
      check(flips_read[kind][0] + flips_read[kind][1] > 0, {"no line read back after ", name});
      if (kind >= int'(FLIP_POISON)) begin
        check(flips_read[kind][0] > 0 && flips_read[kind][1] > 0, {
              name, " not read back on both clean and poisoned lines"});
      end
    end

    $display("tb_link %s: %0d lines, %0d requests, %0d data, %0d responses, %0d/%0d errors",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", lines_read, req_seen,
             data_seen, rsp_routed, errors_seen[1], errors_seen[2]);
    $display(
        "tb_link: %0d snoops, %0d snoop data, %0d poisoned lines in, %0d cycles with both error sources",
        snoops_sent, snoop_data_seen, poison_in_seen, err_pairs);
    for (int kind = 0; kind < int'(FLIP_KINDS); kind++) begin
      string name;
      name = flip_name(kind);
      $display("tb_link: %s read back on %0d clean and %0d poisoned lines", name,
               flips_read[kind][0], flips_read[kind][1]);
    end
    $display("tb_link: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_link: FAIL");
    else $display("tb_link: PASS");
    $finish;
  end

  // WATCHDOG
  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_link: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
