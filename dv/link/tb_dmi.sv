// Device memory interface testbench: random clients against an AXI4 slave model.

module tb_dmi;
  import hdc_pkg::*;

  parameter hdc_cfg_pkg::hdc_build_e BUILD = hdc_cfg_pkg::BUILD_LARGE;
  parameter int unsigned CYCLES = 20000;

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(BUILD);
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned READERS = BANKS + 2;  // banks, bias, host memory engine
  localparam int unsigned READER_BIAS = BANKS;
  localparam int unsigned READER_HM = BANKS + 1;
  localparam int unsigned WRITERS = 3;  // victim, bias, host memory engine
  localparam int unsigned BLOCKED_CYCLES = 4000;
  localparam int unsigned DEPTH_CYCLES = 2000;
  localparam int unsigned BANK_ROWS = 32;  // one per tracker
  localparam int unsigned OTHER_ROWS = 8;  // bias reader and host memory engine
  localparam int unsigned WATCHDOG = CYCLES + BLOCKED_CYCLES + DEPTH_CYCLES + 6000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         contain = 1'b0;

  // Clients, read side, indexed as READERS
  logic        [   READERS-1:0] rd_valid = '0;
  logic        [   READERS-1:0] rd_ready;
  hbm_rd_req_t [   READERS-1:0] rd_req = '0;
  logic        [   READERS-1:0] rsp_valid;
  logic        [   READERS-1:0] rsp_ready = '0;
  hbm_rd_rsp_t [   READERS-1:0] rsp;

  // Clients, write side
  logic        [   WRITERS-1:0] wr_valid = '0;
  logic        [   WRITERS-1:0] wr_ready;
  hbm_wr_req_t [   WRITERS-1:0] wr_req = '0;
  logic        [   WRITERS-1:0] wr_rsp_valid;
  logic        [   WRITERS-1:0] wr_rsp_ready;
  hbm_wr_rsp_t [   WRITERS-1:0] wr_rsp;

  // AXI
  logic                         awvalid;
  logic                         awready = 1'b0;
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
  logic        [           1:0] bresp = '0;
  logic                         arvalid;
  logic                         arready = 1'b0;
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
  logic                         rlast = 1'b0;
  logic        [  GRANULES-1:0] ruser = '0;
  err_event_t                   err_read;
  err_event_t                   err_write;

  hdc_dmi #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .contain_i          (contain),
      .bank_rd_valid_i    (rd_valid[BANKS-1:0]),
      .bank_rd_ready_o    (rd_ready[BANKS-1:0]),
      .bank_rd_i          (rd_req[BANKS-1:0]),
      .bank_rsp_valid_o   (rsp_valid[BANKS-1:0]),
      .bank_rsp_ready_i   (rsp_ready[BANKS-1:0]),
      .bank_rsp_o         (rsp[BANKS-1:0]),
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
      .hm_wr_valid_i      (wr_valid[2]),
      .hm_wr_ready_o      (wr_ready[2]),
      .hm_wr_i            (wr_req[2]),
      .hm_wr_rsp_valid_o  (wr_rsp_valid[2]),
      .hm_wr_rsp_o        (wr_rsp[2]),
      .hbm_awvalid_o      (awvalid),
      .hbm_awready_i      (awready),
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
      .hbm_bresp_i        (bresp),
      .hbm_arvalid_o      (arvalid),
      .hbm_arready_i      (arready),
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
      .hbm_rlast_i        (rlast),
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

  // Device memory contents of the read region, a function of the address
  function automatic line_data_t memory_line(line_addr_t addr);
    line_data_t line;
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      line[word*32+:32] = addr[31:0] ^ {addr[41:32], 22'(word)} ^ (32'h9e3779b9 * (word + 1));
    end
    return line;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LINE_BITS / 32; word++) line[word*32+:32] = $urandom;
    return line;
  endfunction

  function automatic hbm_client_e reader_client(int reader);
    if (reader < int'(BANKS)) return HBM_CLIENT_BANK;
    return (reader == int'(READER_BIAS)) ? HBM_CLIENT_BIAS : HBM_CLIENT_HOSTMEM;
  endfunction

  function automatic hbm_client_e writer_client(int writer);
    case (writer)
      0: return HBM_CLIENT_VICTIM;
      1: return HBM_CLIENT_BIAS;
      default: return HBM_CLIENT_HOSTMEM;
    endcase
  endfunction

  function automatic int local_ids(hbm_client_e client);
    case (client)
      HBM_CLIENT_BANK: return 32;
      HBM_CLIENT_VICTIM: return 16;
      HBM_CLIENT_BIAS: return 4;
      default: return 64;
    endcase
  endfunction

  // CLIENT BOOKKEEPING
  // Open requests by the AXI ID they must use
  typedef struct {
    int client_index;
    line_addr_t addr;
    bit poison;
    bit error;
    bit answered;  // R sent by the slave
  } read_open_t;
  read_open_t reads_by_id[int];
  typedef struct {
    int writer;
    hbm_wr_req_t req;
    bit contained;
  } write_open_t;
  write_open_t writes_by_id[int];
  bit read_local_busy[READERS][int];
  bit write_local_busy[WRITERS][int];
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  int unsigned poisoned_reads = 0;
  int unsigned write_errors = 0;
  int unsigned stalls_seen = 0;

  // SLAVE STATE
  typedef struct {
    int id;
    line_addr_t addr;
    longint unsigned at;
  } slave_read_t;
  slave_read_t slave_reads[$];
  int slave_aw[$];  // AW IDs accepted, in order, waiting for W
  typedef struct {
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] strb;
    logic [GRANULES-1:0]   user;
  } w_beat_t;
  w_beat_t slave_w[$];
  typedef struct {
    int id;
    longint unsigned at;
  } slave_write_t;
  slave_write_t slave_writes[$];  // W and AW both seen, B owed
  bit r_busy = 0;
  bit b_busy = 0;
  bit r_current_poison;

  int request_rate = 30;
  int ready_rate = 70;
  int max_latency = 40;
  bit traffic = 0;

  // DIRECTED BLOCKING
  // One reader holds its response ready low while another streams reads
  bit directed = 0;
  int blocked_reader = 0;
  int streaming_reader = 1;
  longint unsigned responses[READERS];
  longint unsigned last_response_at[READERS];
  longint unsigned longest_gap = 0;
  longint unsigned blocked_valid_cycles = 0;

  // DIRECTED DEPTH
  // One bank and the host memory engine issue reads without taking any line
  bit depth = 0;
  int depth_reader = BANKS - 1;
  int unsigned open_reads[READERS];
  int unsigned open_reads_max[READERS];

  function automatic bit issues(int reader);
    if (depth) return reader == depth_reader || reader == int'(READER_HM);
    if (directed) return reader == blocked_reader || reader == streaming_reader;
    return traffic && $urandom_range(99) < request_rate;
  endfunction

  function automatic bit next_ready(int reader);
    if (depth && (reader == depth_reader || reader == int'(READER_HM))) return 1'b0;
    if (directed && reader == blocked_reader) return 1'b0;
    if (directed && reader == streaming_reader) return 1'b1;
    return $urandom_range(99) < ready_rate;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // CLIENT RESPONSES
      for (int reader = 0; reader < int'(READERS); reader++) begin
        bit takes;
        takes = (reader == int'(READER_BIAS)) ? 1'b1 : rsp_ready[reader];
        if (rsp_valid[reader] && takes) begin
          int full_id;
          hbm_client_e client;
          client = reader_client(reader);
          full_id = (reader < int'(BANKS)) ?
              {client, 3'(reader), 5'(rsp[reader].id)} : {client, 8'(rsp[reader].id)};
          check(
              reads_by_id.exists(full_id) && reads_by_id[full_id].answered, $sformatf(
              "read response to client %0d with id %h that was not answered", reader, rsp[reader].id
              ));
          if (reads_by_id.exists(full_id)) begin
            read_open_t open;
            open = reads_by_id[full_id];
            check(open.client_index == reader, "read response routed to the wrong client");
            if (reader < int'(BANKS)) check(rsp[reader].id[7:5] == 3'b000, "bank id not stripped");
            check(rsp[reader].data == memory_line(open.addr), "read data differs");
            check(rsp[reader].poison == (open.poison || open.error), $sformatf(
                  "read poison %0b, expected %0b", rsp[reader].poison, open.poison || open.error));
            read_local_busy[reader].delete(int'(rsp[reader].id));
            reads_by_id.delete(full_id);
            open_reads[reader]--;
            reads_done++;
            if (directed && reader == streaming_reader &&
                cycle - last_response_at[reader] > longest_gap) begin
              longest_gap = cycle - last_response_at[reader];
            end
            responses[reader]++;
            last_response_at[reader] = cycle;
          end
        end
        if (rsp_valid[reader] && !takes) stalls_seen++;
        if (directed && reader == blocked_reader && rsp_valid[reader]) blocked_valid_cycles++;
        if (reader != int'(READER_BIAS)) rsp_ready[reader] <= next_ready(reader);
      end
      for (int writer = 0; writer < int'(WRITERS); writer++) begin
        if (wr_rsp_valid[writer]) begin
          int full_id;
          full_id = {writer_client(writer), 8'(wr_rsp[writer].id)};
          check(writes_by_id.exists(full_id) && writes_by_id[full_id].writer == writer,
                "write response to the wrong client");
          write_local_busy[writer].delete(int'(wr_rsp[writer].id));
          writes_by_id.delete(full_id);
          writes_done++;
        end
      end

      // CLIENT REQUEST HANDSHAKES AND NEW REQUESTS
      for (int reader = 0; reader < int'(READERS); reader++) begin
        if (rd_valid[reader] && rd_ready[reader]) begin
          read_open_t open;
          int full_id;
          hbm_client_e client;
          client = reader_client(reader);
          full_id = (reader < int'(BANKS)) ? {client, 3'(reader), 5'(rd_req[reader].id)} :
              {client, 8'(rd_req[reader].id)};
          open.client_index = reader;
          open.addr = rd_req[reader].addr;
          open.poison = 0;
          open.error = 0;
          open.answered = 0;
          check(!reads_by_id.exists(full_id), "testbench reused a read id");
          reads_by_id[full_id] = open;
          open_reads[reader]++;
          if (open_reads[reader] > open_reads_max[reader]) open_reads_max[reader] = open_reads[reader];
          rd_valid[reader] <= 1'b0;
        end else if (!rd_valid[reader] && issues(reader)) begin
          int local_id;
          local_id = $urandom_range(local_ids(reader_client(reader)) - 1);
          if (!read_local_busy[reader].exists(local_id)) begin
            read_local_busy[reader][local_id] = 1;
            rd_req[reader].id <= hbm_local_id_t'(local_id);
            rd_req[reader].addr <= {2'b01, 8'(reader), 32'($urandom)};
            rd_valid[reader] <= 1'b1;
          end
        end
      end
      for (int writer = 0; writer < int'(WRITERS); writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) begin
          write_open_t open;
          int full_id;
          full_id = {writer_client(writer), 8'(wr_req[writer].id)};
          open.writer = writer;
          open.req = wr_req[writer];
          open.contained = contain;
          check(!writes_by_id.exists(full_id), "testbench reused a write id");
          writes_by_id[full_id] = open;
          wr_valid[writer] <= 1'b0;
        end else if (!wr_valid[writer] && traffic && $urandom_range(99) < request_rate) begin
          int local_id;
          local_id = $urandom_range(local_ids(writer_client(writer)) - 1);
          if (!write_local_busy[writer].exists(local_id)) begin
            hbm_wr_req_t req;
            write_local_busy[writer][local_id] = 1;
            req.id = hbm_local_id_t'(local_id);
            req.addr = {2'b11, 8'(writer), 32'($urandom)};
            req.poison = ($urandom_range(7) == 0);
            req.data = random_line();
            case (writer)
              0: req.mask = '1;
              1: req.mask = 64'hff << (8 * $urandom_range(7));
              default: req.mask = {$urandom, $urandom};
            endcase
            wr_req[writer]   <= req;
            wr_valid[writer] <= 1'b1;
          end
        end
      end

      // SLAVE: READ ADDRESS
      if (arvalid && arready) begin
        int id;
        id = int'(arid);
        check(arlen == 8'd0 && arsize == 3'd6 && arburst == 2'b01 && araddr[5:0] == 6'd0,
              "AR is not one 64-byte INCR beat");
        check(reads_by_id.exists(id) && !reads_by_id[id].answered, $sformatf(
              "AR id %h of no open request", id));
        if (reads_by_id.exists(id)) begin
          slave_read_t item;
          check(araddr[AXI_ADDR_W-1:6] == reads_by_id[id].addr, "AR address differs");
          item.id   = id;
          item.addr = araddr[AXI_ADDR_W-1:6];
          item.at   = cycle + $urandom_range(1, max_latency);
          slave_reads.push_back(item);
        end
      end
      arready <= ($urandom_range(99) < ready_rate);

      // SLAVE: READ DATA, in any order once due
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_busy = 0;
      end
      if (rvalid && !rready) stalls_seen++;
      if (!r_busy && slave_reads.size() > 0) begin
        int pick;
        pick = $urandom_range(slave_reads.size() - 1);
        if (slave_reads[pick].at <= cycle) begin
          slave_read_t item;
          int kind;
          item = slave_reads[pick];
          slave_reads.delete(pick);
          kind = $urandom_range(19);
          rvalid <= 1'b1;
          rid <= HBM_ID_W'(item.id);
          rdata <= memory_line(item.addr);
          rlast <= 1'b1;
          ruser <= (kind == 0) ? GRANULES'(1 << $urandom_range(7)) : '0;
          rresp <= (kind == 1) ? 2'b10 : ((kind == 2) ? 2'b11 : 2'b00);
          reads_by_id[item.id].poison = (kind == 0);
          reads_by_id[item.id].error = (kind == 1 || kind == 2);
          reads_by_id[item.id].answered = 1;
          if (kind <= 2) poisoned_reads++;
          r_busy = 1;
        end
      end

      // SLAVE: WRITE ADDRESS AND DATA
      if (awvalid && awready) begin
        check(awlen == 8'd0 && awsize == 3'd6 && awburst == 2'b01 && awaddr[5:0] == 6'd0,
              "AW is not one 64-byte INCR beat");
        check(writes_by_id.exists(int'(awid)), $sformatf("AW id %h of no open request", awid));
        if (writes_by_id.exists(int'(awid))) begin
          check(awaddr[AXI_ADDR_W-1:6] == writes_by_id[int'(awid)].req.addr, "AW address differs");
        end
        slave_aw.push_back(int'(awid));
      end
      awready <= ($urandom_range(99) < ready_rate);
      if (wvalid && wready) begin
        w_beat_t beat;
        check(wlast, "W without WLAST");
        beat.data = wdata;
        beat.strb = wstrb;
        beat.user = wuser;
        slave_w.push_back(beat);
      end
      wready <= ($urandom_range(99) < ready_rate);
      check(slave_w.size() <= slave_aw.size() + 4, "W far ahead of AW");
      while (slave_aw.size() > 0 && slave_w.size() > 0) begin
        int id;
        w_beat_t beat;
        slave_write_t item;
        id   = slave_aw.pop_front();
        beat = slave_w.pop_front();
        if (writes_by_id.exists(id)) begin
          write_open_t open;
          open = writes_by_id[id];
          check(beat.data == open.req.data && beat.strb == open.req.mask, $sformatf(
                "W beat does not belong to AW %h", id));
          check(beat.user == {GRANULES{open.req.poison || open.contained}},
                "WUSER is not the line poison on every bit");
        end
        item.id = id;
        item.at = cycle + $urandom_range(1, max_latency);
        slave_writes.push_back(item);
      end

      // SLAVE: WRITE RESPONSE, in any order once due
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_busy = 0;
      end
      if (!b_busy && slave_writes.size() > 0) begin
        int pick;
        pick = $urandom_range(slave_writes.size() - 1);
        if (slave_writes[pick].at <= cycle) begin
          slave_write_t item;
          item = slave_writes[pick];
          slave_writes.delete(pick);
          bvalid <= 1'b1;
          bid <= HBM_ID_W'(item.id);
          bresp <= ($urandom_range(9) == 0) ? 2'b10 : 2'b00;
          b_busy = 1;
        end
      end
    end
  end

  // No bit is flipped here, so neither the return RAM nor the W queue reports
  always @(posedge clk) begin
    if (rst_n) check(!err_read.valid && !err_write.valid, "an ECC event with no bit flipped");
  end

  // Write errors reach the client in the response
  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp[1]) write_errors++;
  end

  int unsigned write_errors_reported = 0;
  always @(posedge clk) begin
    for (int writer = 0; writer < int'(WRITERS); writer++) begin
      if (rst_n && wr_rsp_valid[writer] && wr_rsp[writer].error) write_errors_reported++;
    end
  end

  initial begin : sequence_main
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1;
    for (int phase = 0; phase < 8; phase++) begin
      request_rate = (phase % 2 == 0) ? 60 : 15;
      ready_rate   = (phase % 3 == 1) ? 15 : 85;
      max_latency  = (phase % 4 == 2) ? 200 : 40;
      contain <= (phase == 5);
      repeat (CYCLES / 8) @(posedge clk);
    end
    traffic = 0;
    ready_rate = 100;
    contain <= 1'b0;
    repeat (600) @(posedge clk);

    // The streaming bank keeps its responses while the blocked bank's wait
    max_latency = 40;
    directed = 1;
    last_response_at[streaming_reader] = cycle;
    responses[streaming_reader] = 0;
    responses[blocked_reader] = 0;
    repeat (BLOCKED_CYCLES) @(posedge clk);
    if (cycle - last_response_at[streaming_reader] > longest_gap) begin
      longest_gap = cycle - last_response_at[streaming_reader];
    end
    check(responses[blocked_reader] == 0, "the blocked bank took a response with ready low");
    check(blocked_valid_cycles > BLOCKED_CYCLES / 2, $sformatf(
          "the blocked bank had a response waiting for only %0d cycles", blocked_valid_cycles));
    check(responses[streaming_reader] > BLOCKED_CYCLES / 20, $sformatf(
          "the streaming bank got %0d responses in %0d cycles beside a blocked bank",
          responses[streaming_reader],
          BLOCKED_CYCLES
          ));
    check(longest_gap < 4 * max_latency, $sformatf(
          "the streaming bank waited %0d cycles for a response", longest_gap));
    directed = 0;
    repeat (600) @(posedge clk);

    // A bank keeps a read in flight for every tracker, the engine for its rows only
    for (int reader = 0; reader < int'(READERS); reader++) open_reads_max[reader] = open_reads[reader];
    depth = 1;
    repeat (DEPTH_CYCLES) @(posedge clk);
    check(open_reads_max[depth_reader] == BANK_ROWS, $sformatf(
          "bank %0d had %0d reads in flight, expected %0d", depth_reader,
          open_reads_max[depth_reader], BANK_ROWS));
    check(open_reads_max[READER_HM] == OTHER_ROWS, $sformatf(
          "the host memory engine had %0d reads in flight, expected %0d",
          open_reads_max[READER_HM], OTHER_ROWS));
    depth = 0;
    repeat (600) @(posedge clk);
    check(reads_by_id.num() == 0, $sformatf("%0d reads never answered", reads_by_id.num()));
    check(writes_by_id.num() == 0, $sformatf("%0d writes never answered", writes_by_id.num()));
    check(write_errors == write_errors_reported && write_errors > 0, $sformatf(
          "%0d write errors, %0d reported", write_errors, write_errors_reported));
    check(reads_done > 1000 && writes_done > 1000 && poisoned_reads > 50 && stalls_seen > 100,
          "too little traffic to mean anything");

    $display("tb_dmi %s: %0d reads (%0d poisoned), %0d writes (%0d errors), %0d stalls",
             (BUILD == hdc_cfg_pkg::BUILD_SMALL) ? "small" : "large", reads_done, poisoned_reads,
             writes_done, write_errors, stalls_seen);
    $display("tb_dmi: bank %0d took %0d responses beside blocked bank %0d, longest gap %0d",
             streaming_reader, responses[streaming_reader], blocked_reader, longest_gap);
    $display("tb_dmi: bank %0d had %0d reads in flight, the host memory engine %0d",
             depth_reader, open_reads_max[depth_reader], open_reads_max[READER_HM]);
    $display("tb_dmi: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $error("tb_dmi: FAIL");
    else $display("tb_dmi: PASS");
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_dmi: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
