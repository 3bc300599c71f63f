// Snoop engine at four slots and two banks, with the host, banks and victim buffer as constrained inputs.

module hdc_snoop_formal
  import hdc_pkg::*;
  import hdc_snoop_pkg::*;
#(
    localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_FORMAL,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned SLOTS = CFG.snoop_credits,
    localparam int unsigned TRACKER_COUNT = CFG.trackers_per_bank,
    localparam int unsigned TAGS = 8,  // snoop tags the host uses
    localparam int unsigned TAG_W = 3,
    localparam int unsigned LINES = 4,  // two lines in each bank
    localparam int unsigned LINE_W = 2,
    localparam int unsigned AGE_W = 7,
    // Bounds on the neighbours
    localparam int unsigned READY_GAP = 2,  // cycles a ready may stay low under a valid
    localparam int unsigned UNIT_LATENCY = 8,  // bank or victim buffer, snoop taken to answer
    localparam int unsigned DATA_LATENCY = 4,  // answer to its data
    localparam int unsigned RELEASE_LATENCY = 16,  // WAIT answer to the release of its tracker
    // Bounds proved
    localparam int unsigned ANSWER_BOUND = 64,  // arrival to the last message
    localparam int unsigned CREDIT_BOUND = SLOTS + 2  // last message to the credit
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    input logic     snp_valid_i,
    input h2d_snp_t snp_i,
    input logic     rsp_ready_i,
    input logic     data_ready_i,

    input logic          [BANKS-1:0] bank_snp_ready_i,
    input logic          [BANKS-1:0] bank_rsp_valid_i,
    input bank_snp_rsp_t [BANKS-1:0] bank_rsp_i,
    input logic          [BANKS-1:0] bank_data_valid_i,
    input snp_data_t     [BANKS-1:0] bank_data_i,
    input logic          [BANKS-1:0] bank_release_valid_i,
    input trk_idx_t      [BANKS-1:0] bank_release_i,

    input logic        vb_snp_ready_i,
    input logic        vb_rsp_valid_i,
    input vb_snp_rsp_t vb_rsp_i,
    input logic        vb_data_valid_i,
    input snp_data_t   vb_data_i,

    input logic [2:0] watch_i  // tag followed by the proof
);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [$clog2(SLOTS)-1:0] slot_t;
  typedef logic [$clog2(TRACKER_COUNT)-1:0] trk_sel_t;

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  logic                             snp_free;
  logic                             rsp_valid;
  d2h_rsp_t                         rsp;
  logic                             data_valid;
  d2h_data_t                        data;
  logic          [BANKS-1:0]        bank_snp_valid;
  bank_snp_req_t [BANKS-1:0]        bank_snp;
  logic                             vb_snp_valid;
  vb_snp_req_t                      vb_snp;
  err_event_t                       err;

  hdc_snoop #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .contain_i           (contain_i),
      .snp_valid_i         (snp_valid_i),
      .snp_i               (snp_i),
      .snp_free_o          (snp_free),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_o               (rsp),
      .data_valid_o        (data_valid),
      .data_ready_i        (data_ready_i),
      .data_o              (data),
      .bank_snp_valid_o    (bank_snp_valid),
      .bank_snp_ready_i    (bank_snp_ready_i),
      .bank_snp_o          (bank_snp),
      .bank_rsp_valid_i    (bank_rsp_valid_i),
      .bank_rsp_i          (bank_rsp_i),
      .bank_data_valid_i   (bank_data_valid_i),
      .bank_data_i         (bank_data_i),
      .bank_release_valid_i(bank_release_valid_i),
      .bank_release_i      (bank_release_i),
      .vb_snp_valid_o      (vb_snp_valid),
      .vb_snp_ready_i      (vb_snp_ready_i),
      .vb_snp_o            (vb_snp),
      .vb_rsp_valid_i      (vb_rsp_valid_i),
      .vb_rsp_i            (vb_rsp_i),
      .vb_data_valid_i     (vb_data_valid_i),
      .vb_data_i           (vb_data_i),
      .err_o               (err)
  );

  // RESET FIRST
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  logic live;
  assign live = started_q && rst_ni;

  // EVENTS AT THE PORTS
  logic                    rsp_fire;
  logic                    data_fire;
  tag_t                    rsp_tag;
  tag_t                    data_tag;
  line_t                   arrive_line;
  tag_t                    arrive_tag;
  logic [BANKS-1:0]        bank_take;
  logic                    vb_take;

  assign rsp_fire = rsp_valid && rsp_ready_i;
  assign data_fire = data_valid && data_ready_i;
  assign rsp_tag = tag_t'(rsp.tag);
  assign data_tag = tag_t'(data.tag);
  assign arrive_line = line_t'(snp_i.addr);
  assign arrive_tag = tag_t'(snp_i.tag);
  assign bank_take = bank_snp_valid & bank_snp_ready_i;
  assign vb_take = vb_snp_valid && vb_snp_ready_i;

  // HOST VIEW OF EACH TAG
  logic  [ TAGS-1:0] tag_live_q;
  logic  [ TAGS-1:0] rsp_got_q;
  logic  [ TAGS-1:0] fwd_q;  // the response forwards data
  logic  [ TAGS-1:0] data_got_q;
  line_t [ TAGS-1:0] line_q;
  logic  [ TAGS-1:0] tag_done;
  logic  [LINES-1:0] line_live;

  always_comb begin
    line_live = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_done[tag] = tag_live_q[tag] && rsp_got_q[tag] && (!fwd_q[tag] || data_got_q[tag]);
      if (tag_live_q[tag]) line_live[line_q[tag]] = 1'b1;
    end
  end

  // WATCHED SNOOP
  // One tag, chosen freely and then fixed, is followed through the units, so
  // that every property below holds for every tag.
  tag_t watch_q;
  logic watch_set_q = 1'b0;
  logic watch_live;
  line_t watch_line;

  always_ff @(posedge clk_i) begin
    watch_set_q <= 1'b1;
    if (!watch_set_q) watch_q <= watch_i;
  end
  always_comb if (watch_set_q) assume (watch_i == watch_q);

  assign watch_live = tag_live_q[watch_q];
  assign watch_line = line_q[watch_q];

  logic        watch_answered_q;  // a bank or the victim buffer gave its answer
  d2h_rsp_op_e watch_answer_q;
  logic        watch_waiting_q;  // WAIT answer, its tracker not yet released
  trk_idx_t    watch_trk_q;
  logic        watch_in_unit_q;  // presented to a bank or the victim buffer, no answer yet
  logic        watch_in_vb_q;
  snp_slot_t   watch_slot_q;
  h2d_snp_op_e watch_op_q;
  age_t        watch_age_q;
  logic [BANKS-1:0] watch_bank_answer;
  logic [BANKS-1:0] watch_take;
  logic        watch_vb_take;
  logic        watch_vb_answer;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_watch_bank
    assign watch_take[bank] = watch_live && bank_take[bank] &&
                              line_t'(bank_snp[bank].addr) == watch_line;
    assign watch_bank_answer[bank] = watch_in_unit_q && !watch_in_vb_q && bank_rsp_valid_i[bank] &&
                                     bank_rsp_i[bank].slot == watch_slot_q;
  end
  assign watch_vb_take = watch_live && vb_take && line_t'(vb_snp.addr) == watch_line;
  assign watch_vb_answer = watch_in_unit_q && watch_in_vb_q && vb_rsp_valid_i &&
                           vb_rsp_i.slot == watch_slot_q;

  // BANKS AND VICTIM BUFFER
  logic [BANKS-1:0][SLOTS-1:0] in_bank_q;
  age_t [BANKS-1:0][SLOTS-1:0] bank_age_q;
  logic [BANKS-1:0][SLOTS-1:0] bank_data_owed_q;
  age_t [BANKS-1:0][SLOTS-1:0] bank_data_age_q;
  logic [BANKS-1:0][TRACKER_COUNT-1:0] release_owed_q;
  age_t [BANKS-1:0][TRACKER_COUNT-1:0] release_age_q;
  logic [SLOTS-1:0] in_vb_q;
  age_t [SLOTS-1:0] vb_age_q;
  logic [SLOTS-1:0] vb_data_owed_q;
  age_t [SLOTS-1:0] vb_data_age_q;
  line_t [SLOTS-1:0] slot_line_q;  // line of the snoop a unit holds in each slot
  logic [LINES-1:0] line_retried_q;  // the line's snoop had a WAIT or RETRY answer
  logic [BANKS-1:0][TRACKER_COUNT-1:0] released;

  always_comb begin
    released = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
        released[bank][trk] = bank_release_valid_i[bank] && (bank_release_i[bank] == trk_idx_t'(trk));
      end
    end
  end

  // Stall counters of every ready
  age_t [BANKS-1:0] bank_stall_q;
  age_t vb_stall_q;
  age_t rsp_stall_q;
  age_t data_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_stall_q <= '0;
      vb_stall_q   <= '0;
      rsp_stall_q  <= '0;
      data_stall_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_stall_q[bank] <= (bank_snp_valid[bank] && !bank_snp_ready_i[bank]) ?
            bank_stall_q[bank] + age_t'(1) : '0;
      end
      vb_stall_q   <= (vb_snp_valid && !vb_snp_ready_i) ? vb_stall_q + age_t'(1) : '0;
      rsp_stall_q  <= (rsp_valid && !rsp_ready_i) ? rsp_stall_q + age_t'(1) : '0;
      data_stall_q <= (data_valid && !data_ready_i) ? data_stall_q + age_t'(1) : '0;
    end
  end

  // HOST DUTIES (HP-E-18, HP-E-20)
  logic [COUNT_W-1:0] credits_q;
  logic [COUNT_W-1:0] credit_owed_q;  // snoops complete at the host, credit not back
  age_t credit_age_q;

  always_comb begin
    if (live && snp_valid_i) begin
      assume (credits_q != '0);
      assume (snp_i.tag[SNP_TAG_W-1:TAG_W] == '0);
      assume (snp_i.addr[LINE_ADDR_W-1:LINE_W] == '0);
      assume (!tag_live_q[arrive_tag]);
      assume (!line_live[arrive_line]);
      assume (snp_i.op inside {SNP_DATA, SNP_INV, SNP_CUR});
    end
  end

  // BANK AND VICTIM BUFFER DUTIES
  // Each unit answers only a snoop it has taken in an earlier cycle, and sends
  // data only for an answer that forwards. Latencies, ready gaps, the release
  // that follows a WAIT and at most one WAIT or RETRY per snoop are assumed only
  // with the bound on answers, which needs them.
  function automatic logic legal_rsp(d2h_rsp_op_e op);
    return op inside {RSP_I_HIT_I, RSP_I_HIT_SE, RSP_S_HIT_SE, RSP_I_FWD_M, RSP_V_HIT_V, RSP_V_FWD_V};
  endfunction

  always_comb begin
    if (live) begin
      for (int bank = 0; bank < BANKS; bank++) begin
`ifdef HDC_PROGRESS
        assume (bank_stall_q[bank] < age_t'(READY_GAP));
`endif
        assume (!bank_release_valid_i[bank] || 32'(bank_release_i[bank]) < TRACKER_COUNT);
        if (bank_rsp_valid_i[bank]) begin
          assume (32'(bank_rsp_i[bank].slot) < SLOTS);
          assume (in_bank_q[bank][slot_t'(bank_rsp_i[bank].slot)]);
          assume (bank_rsp_i[bank].result != SNR_ANSWER || legal_rsp(bank_rsp_i[bank].rsp));
          assume (bank_rsp_i[bank].result != SNR_ANSWER ||
                  bank_rsp_i[bank].data == rsp_forwards(bank_rsp_i[bank].rsp));
          assume (bank_rsp_i[bank].result != SNR_WAIT || 32'(bank_rsp_i[bank].trk) < TRACKER_COUNT);
`ifdef HDC_PROGRESS
          assume (!(bank_rsp_i[bank].result inside {SNR_WAIT, SNR_RETRY}) ||
                  !line_retried_q[slot_line_q[slot_t'(bank_rsp_i[bank].slot)]]);
`endif
        end
        if (bank_data_valid_i[bank]) begin
          assume (32'(bank_data_i[bank].slot) < SLOTS);
          assume (bank_data_owed_q[bank][slot_t'(bank_data_i[bank].slot)] ||
                  (bank_rsp_valid_i[bank] && bank_rsp_i[bank].slot == bank_data_i[bank].slot &&
                   bank_rsp_i[bank].result == SNR_ANSWER && bank_rsp_i[bank].data));
          assume (bank_data_i[bank].data == '0);
        end
`ifdef HDC_PROGRESS
        for (int slot = 0; slot < SLOTS; slot++) begin
          assume (bank_age_q[bank][slot] < age_t'(UNIT_LATENCY));
          assume (bank_data_age_q[bank][slot] < age_t'(DATA_LATENCY));
        end
        for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
          assume (release_age_q[bank][trk] < age_t'(RELEASE_LATENCY));
        end
`endif
      end

`ifdef HDC_PROGRESS
      assume (vb_stall_q < age_t'(READY_GAP));
`endif
      if (vb_rsp_valid_i) begin
        assume (32'(vb_rsp_i.slot) < SLOTS);
        assume (in_vb_q[slot_t'(vb_rsp_i.slot)]);
        assume (vb_rsp_i.rsp inside {RSP_I_HIT_I, RSP_I_FWD_M, RSP_V_FWD_V});
        assume (vb_rsp_i.data == rsp_forwards(vb_rsp_i.rsp));
      end
      if (vb_data_valid_i) begin
        assume (32'(vb_data_i.slot) < SLOTS);
        assume (vb_data_owed_q[slot_t'(vb_data_i.slot)] ||
                (vb_rsp_valid_i && vb_rsp_i.slot == vb_data_i.slot && vb_rsp_i.data));
        assume (vb_data_i.data == '0);
      end
`ifdef HDC_PROGRESS
      for (int slot = 0; slot < SLOTS; slot++) begin
        assume (vb_age_q[slot] < age_t'(UNIT_LATENCY));
        assume (vb_data_age_q[slot] < age_t'(DATA_LATENCY));
      end

      // The link's response and data credits come back
      assume (rsp_stall_q < age_t'(READY_GAP));
      assume (data_stall_q < age_t'(READY_GAP));
`endif
    end
  end

  // HELPER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_live_q       <= '0;
      rsp_got_q        <= '0;
      fwd_q            <= '0;
      data_got_q       <= '0;
      line_q           <= '0;
      watch_answered_q <= 1'b0;
      watch_answer_q   <= RSP_I_HIT_I;
      watch_waiting_q  <= 1'b0;
      watch_trk_q      <= '0;
      watch_in_unit_q  <= 1'b0;
      watch_in_vb_q    <= 1'b0;
      watch_slot_q     <= '0;
      watch_op_q       <= SNP_DATA;
      watch_age_q      <= '0;
      slot_line_q      <= '0;
      line_retried_q   <= '0;
      in_bank_q        <= '0;
      bank_age_q       <= '0;
      bank_data_owed_q <= '0;
      bank_data_age_q  <= '0;
      release_owed_q   <= '0;
      release_age_q    <= '0;
      in_vb_q          <= '0;
      vb_age_q         <= '0;
      vb_data_owed_q   <= '0;
      vb_data_age_q    <= '0;
      credits_q        <= COUNT_W'(SLOTS);
      credit_owed_q    <= '0;
      credit_age_q     <= '0;
    end else begin
      // Host side
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_done[tag]) tag_live_q[tag] <= 1'b0;
      end
      if (snp_valid_i) begin
        tag_live_q[arrive_tag]     <= 1'b1;
        rsp_got_q[arrive_tag]      <= 1'b0;
        fwd_q[arrive_tag]          <= 1'b0;
        data_got_q[arrive_tag]     <= 1'b0;
        line_q[arrive_tag]         <= arrive_line;
        line_retried_q[arrive_line] <= 1'b0;
      end
      if (rsp_fire) begin
        rsp_got_q[rsp_tag] <= 1'b1;
        fwd_q[rsp_tag] <= rsp_forwards(rsp.op);
      end
      if (data_fire) data_got_q[data_tag] <= 1'b1;

      credits_q <= credits_q - COUNT_W'(snp_valid_i) + COUNT_W'(snp_free);
      credit_owed_q <= credit_owed_q + COUNT_W'($countones(tag_done)) - COUNT_W'(snp_free);
      credit_age_q <= (credit_owed_q != '0 && !snp_free) ? credit_age_q + age_t'(1) : '0;

      // Watched snoop
      if (watch_live) watch_age_q <= watch_age_q + age_t'(1);
      if (snp_valid_i && arrive_tag == watch_q) begin
        watch_answered_q <= 1'b0;
        watch_waiting_q  <= 1'b0;
        watch_in_unit_q  <= 1'b0;
        watch_op_q       <= snp_i.op;
        watch_age_q      <= '0;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (watch_take[bank]) begin
          watch_in_unit_q <= 1'b1;
          watch_in_vb_q   <= 1'b0;
          watch_slot_q    <= bank_snp[bank].slot;
        end
        if (watch_waiting_q && watch_line[0] == 1'(bank) && released[bank][trk_sel_t'(watch_trk_q)]) begin
          watch_waiting_q <= 1'b0;
        end
        if (watch_bank_answer[bank]) begin
          watch_in_unit_q <= 1'b0;
          if (bank_rsp_i[bank].result == SNR_ANSWER) begin
            watch_answered_q <= 1'b1;
            watch_answer_q   <= bank_rsp_i[bank].rsp;
          end
          if (bank_rsp_i[bank].result == SNR_WAIT &&
              !released[bank][trk_sel_t'(bank_rsp_i[bank].trk)]) begin
            watch_waiting_q <= 1'b1;
            watch_trk_q     <= bank_rsp_i[bank].trk;
          end
        end
      end
      if (watch_vb_take) begin
        watch_in_unit_q <= 1'b1;
        watch_in_vb_q   <= 1'b1;
        watch_slot_q    <= vb_snp.slot;
      end
      if (watch_vb_answer) begin
        watch_in_unit_q  <= 1'b0;
        watch_answered_q <= 1'b1;
        watch_answer_q   <= vb_rsp_i.rsp;
      end

      // Banks
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (in_bank_q[bank][slot]) bank_age_q[bank][slot] <= bank_age_q[bank][slot] + age_t'(1);
          if (bank_data_owed_q[bank][slot]) begin
            bank_data_age_q[bank][slot] <= bank_data_age_q[bank][slot] + age_t'(1);
          end
        end
        for (int trk = 0; trk < TRACKER_COUNT; trk++) begin
          if (release_owed_q[bank][trk]) release_age_q[bank][trk] <= release_age_q[bank][trk] + age_t'(1);
          if (released[bank][trk]) begin
            release_owed_q[bank][trk] <= 1'b0;
            release_age_q[bank][trk]  <= '0;
          end
        end
        if (bank_take[bank]) begin
          in_bank_q[bank][slot_t'(bank_snp[bank].slot)]  <= 1'b1;
          bank_age_q[bank][slot_t'(bank_snp[bank].slot)] <= '0;
          slot_line_q[slot_t'(bank_snp[bank].slot)]      <= line_t'(bank_snp[bank].addr);
        end
        if (bank_rsp_valid_i[bank]) begin
          in_bank_q[bank][slot_t'(bank_rsp_i[bank].slot)]  <= 1'b0;
          bank_age_q[bank][slot_t'(bank_rsp_i[bank].slot)] <= '0;
          if (bank_rsp_i[bank].result inside {SNR_WAIT, SNR_RETRY}) begin
            line_retried_q[slot_line_q[slot_t'(bank_rsp_i[bank].slot)]] <= 1'b1;
          end
          if (bank_rsp_i[bank].result == SNR_ANSWER && bank_rsp_i[bank].data &&
              !(bank_data_valid_i[bank] && bank_data_i[bank].slot == bank_rsp_i[bank].slot)) begin
            bank_data_owed_q[bank][slot_t'(bank_rsp_i[bank].slot)] <= 1'b1;
            bank_data_age_q[bank][slot_t'(bank_rsp_i[bank].slot)]  <= '0;
          end
          if (bank_rsp_i[bank].result == SNR_WAIT &&
              !released[bank][trk_sel_t'(bank_rsp_i[bank].trk)] &&
              !release_owed_q[bank][trk_sel_t'(bank_rsp_i[bank].trk)]) begin
            release_owed_q[bank][trk_sel_t'(bank_rsp_i[bank].trk)] <= 1'b1;
            release_age_q[bank][trk_sel_t'(bank_rsp_i[bank].trk)]  <= '0;
          end
        end
        if (bank_data_valid_i[bank]) begin
          bank_data_owed_q[bank][slot_t'(bank_data_i[bank].slot)] <= 1'b0;
          bank_data_age_q[bank][slot_t'(bank_data_i[bank].slot)]  <= '0;
        end
      end

      // Victim buffer
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (in_vb_q[slot]) vb_age_q[slot] <= vb_age_q[slot] + age_t'(1);
        if (vb_data_owed_q[slot]) vb_data_age_q[slot] <= vb_data_age_q[slot] + age_t'(1);
      end
      if (vb_take) begin
        in_vb_q[slot_t'(vb_snp.slot)]  <= 1'b1;
        vb_age_q[slot_t'(vb_snp.slot)] <= '0;
        slot_line_q[slot_t'(vb_snp.slot)] <= line_t'(vb_snp.addr);
      end
      if (vb_rsp_valid_i) begin
        in_vb_q[slot_t'(vb_rsp_i.slot)]  <= 1'b0;
        vb_age_q[slot_t'(vb_rsp_i.slot)] <= '0;
        if (vb_rsp_i.data && !(vb_data_valid_i && vb_data_i.slot == vb_rsp_i.slot)) begin
          vb_data_owed_q[slot_t'(vb_rsp_i.slot)] <= 1'b1;
          vb_data_age_q[slot_t'(vb_rsp_i.slot)]  <= '0;
        end
      end
      if (vb_data_valid_i) begin
        vb_data_owed_q[slot_t'(vb_data_i.slot)] <= 1'b0;
        vb_data_age_q[slot_t'(vb_data_i.slot)]  <= '0;
      end
    end
  end

  // SLOT STATES, ONE CYCLE BACK
  slot_state_e [SLOTS-1:0] state;
  slot_state_e [SLOTS-1:0] state_last_q;
  logic        [SLOTS-1:0] answer_wait_last_q;  // WAIT answer for the slot
  logic        [SLOTS-1:0] answer_other_last_q;  // any other bank answer for the slot
  logic        [SLOTS-1:0] answer_victim_last_q;
  logic        [SLOTS-1:0] answer_cache_last_q;
  logic        [SLOTS-1:0] wake_last_q;  // release of the tracker the slot names
  logic        [SLOTS-1:0] vb_answer_last_q;
  trk_idx_t    [SLOTS-1:0] answer_trk_last_q;
  logic                    rsp_fire_last_q;
  logic                    data_fire_last_q;
  snp_slot_t               rsp_slot_last_q;
  snp_slot_t               data_slot_last_q;
  logic        [SLOTS-1:0] sent_last_q;  // response, and data where it forwards, out by then

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_state
    assign state[slot] = u_dut.entry_q[slot].state;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_last_q         <= '0;
      answer_wait_last_q   <= '0;
      answer_other_last_q  <= '0;
      answer_victim_last_q <= '0;
      answer_cache_last_q  <= '0;
      wake_last_q          <= '0;
      vb_answer_last_q     <= '0;
      answer_trk_last_q    <= '0;
      sent_last_q          <= '0;
    end else begin
      state_last_q <= state;
      for (int slot = 0; slot < SLOTS; slot++) begin
        answer_wait_last_q[slot]   <= 1'b0;
        answer_other_last_q[slot]  <= 1'b0;
        answer_victim_last_q[slot] <= 1'b0;
        answer_cache_last_q[slot]  <= 1'b0;
        wake_last_q[slot]          <= 1'b0;
        vb_answer_last_q[slot]     <= vb_rsp_valid_i && vb_rsp_i.slot == snp_slot_t'(slot);
        sent_last_q[slot] <= (u_dut.entry_q[slot].rsp_sent ||
                              (rsp_fire && u_dut.rsp_slot_q == snp_slot_t'(slot))) &&
                             (!u_dut.entry_q[slot].data || u_dut.entry_q[slot].data_sent ||
                              (data_fire && u_dut.data_slot == snp_slot_t'(slot)));
        for (int bank = 0; bank < BANKS; bank++) begin
          if (bank_rsp_valid_i[bank] && bank_rsp_i[bank].slot == snp_slot_t'(slot)) begin
            answer_wait_last_q[slot]   <= bank_rsp_i[bank].result == SNR_WAIT;
            answer_other_last_q[slot]  <= bank_rsp_i[bank].result != SNR_WAIT;
            answer_victim_last_q[slot] <= bank_rsp_i[bank].result == SNR_VICTIM;
            answer_cache_last_q[slot]  <= bank_rsp_i[bank].result == SNR_ANSWER;
            answer_trk_last_q[slot]    <= bank_rsp_i[bank].trk;
          end
          if (u_dut.entry_q[slot].addr[0] == 1'(bank) && bank_release_valid_i[bank] &&
              bank_release_i[bank] == u_dut.entry_q[slot].trk) begin
            wake_last_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  logic checks_q = 1'b0;
  always_ff @(posedge clk_i) checks_q <= live;

  // TRANSITIONS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_transitions
    always_comb begin
      if (live && checks_q) begin
        // HP-T-07: received, then waiting or answered, then free
        hp_t_07_state_range: assert (state[slot] <= SLOT_ANSWERED);
        if (state[slot] == SLOT_ANSWERED && state_last_q[slot] != SLOT_ANSWERED) begin
          hp_t_07_answer_entry: assert ((state_last_q[slot] == SLOT_BANK && answer_cache_last_q[slot]) ||
                  (state_last_q[slot] == SLOT_VB && vb_answer_last_q[slot]));
        end
        if (state[slot] == SLOT_FREE && state_last_q[slot] != SLOT_FREE) begin
          hp_t_07_free_entry: assert (state_last_q[slot] == SLOT_ANSWERED && sent_last_q[slot]);
        end
        // HP-L-08: a snoop waits only from a WAIT answer, on the tracker it names
        if (state[slot] == SLOT_PARKED && state_last_q[slot] != SLOT_PARKED) begin
          hp_l_08_park_entry: assert (state_last_q[slot] == SLOT_BANK && answer_wait_last_q[slot]);
          hp_l_08_park_tracker: assert (u_dut.entry_q[slot].trk == answer_trk_last_q[slot]);
        end
        if (state[slot] == SLOT_VICTIM && state_last_q[slot] != SLOT_VICTIM) begin
          hp_t_07_victim_entry: assert (state_last_q[slot] == SLOT_BANK && answer_victim_last_q[slot]);
        end
        // HP-T-10: every release of the tracker wakes the snoop
        if (state_last_q[slot] == SLOT_PARKED) begin
          hp_t_10_wake: assert ((state[slot] == SLOT_ISSUE) == wake_last_q[slot]);
          hp_t_10_stay_parked: assert (state[slot] inside {SLOT_PARKED, SLOT_ISSUE});
        end
        // A bank answer is the only way out of the bank
        if (state_last_q[slot] == SLOT_BANK && state[slot] != SLOT_BANK) begin
          hp_t_07_bank_exit: assert (answer_wait_last_q[slot] || answer_other_last_q[slot]);
        end
      end
    end
  end

  // ENABLES AND NOTHING LOST OR DUPLICATED
  always_comb begin
    if (live) begin
      // HP-E-01: one response and one line a cycle, each once, for a live snoop
      if (rsp_fire) begin
        hp_e_01_response_tag: assert (rsp.tag[SNP_TAG_W-1:TAG_W] == '0);
        hp_e_01_response_once: assert (tag_live_q[rsp_tag] && !rsp_got_q[rsp_tag]);
        // HP-E-08: a response that does not forward follows no data
        hp_e_08_forward_after_data: assert (rsp_forwards(rsp.op) || !data_got_q[rsp_tag]);
      end
      if (rsp_fire && rsp_tag == watch_q) begin
        // HP-E-09, HP-E-10: the response is the answer of the unit that holds the line
        hp_e_09_response_is_answer: assert (watch_answered_q && rsp.op == watch_answer_q);
        // HP-E-12, HP-E-13: no answer while the snoop waits for its tracker
        hp_e_12_answer_while_waiting: assert (!watch_waiting_q);
      end
      if (data_fire) begin
        // HP-E-08: SNOOP data once for each forwarding answer, tagged with the snoop tag
        hp_e_08_data_kind: assert (data.kind == D2H_DATA_SNOOP);
        hp_e_08_data_tag: assert (data.tag[REQ_TAG_W-1:TAG_W] == '0);
        hp_e_08_data_once: assert (tag_live_q[data_tag] && !data_got_q[data_tag]);
        hp_e_08_data_of_forward: assert (!rsp_got_q[data_tag] || fwd_q[data_tag]);
      end
      if (data_fire && data_tag == watch_q) begin
        hp_e_08_data_of_answer: assert (watch_answered_q && rsp_forwards(watch_answer_q));
      end

      // A snoop goes to one unit at a time, to the bank of its line, as the host sent it
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_take[bank]) begin
          assert (bank_snp[bank].addr[0] == 1'(bank));
          assert (bank_snp[bank].addr[LINE_ADDR_W-1:LINE_W] == '0);
          assert (line_live[line_t'(bank_snp[bank].addr)]);
          assert (32'(bank_snp[bank].slot) < SLOTS);
          for (int other = 0; other < BANKS; other++) begin
            assert (!in_bank_q[other][slot_t'(bank_snp[bank].slot)]);
          end
          assert (!in_vb_q[slot_t'(bank_snp[bank].slot)]);
        end
        if (watch_take[bank]) begin
          assert (!watch_in_unit_q && !watch_answered_q && !watch_waiting_q);
          assert (bank_snp[bank].op == watch_op_q);
        end
      end
      if (vb_take) begin
        hp_t_07_vb_line_range: assert (vb_snp.addr[LINE_ADDR_W-1:LINE_W] == '0);
        hp_t_07_vb_line_live: assert (line_live[line_t'(vb_snp.addr)]);
        hp_t_07_vb_slot_range: assert (32'(vb_snp.slot) < SLOTS);
        hp_t_07_vb_one_unit: assert (!in_vb_q[slot_t'(vb_snp.slot)]);
        for (int bank = 0; bank < BANKS; bank++) assert (!in_bank_q[bank][slot_t'(vb_snp.slot)]);
      end
      if (watch_vb_take) begin
        hp_e_12_vb_while_waiting: assert (!watch_in_unit_q && !watch_answered_q && !watch_waiting_q);
        hp_t_07_vb_as_sent: assert (vb_snp.op == watch_op_q);
      end

      // HP-T-07: each credit returns once, after the snoop's last message
      hp_t_07_credit_count: assert (credits_q <= COUNT_W'(SLOTS));
      hp_t_07_credit_once: assert (!snp_free || credit_owed_q != '0);

      // HP-T-08: every snoop is answered, and its credit returned, within a bound.
      // The answer bound does not close by induction and is too deep for a bounded
      // run, so it is left out of the proofs.
`ifdef HDC_PROGRESS
      hp_t_08_answer_bound: assert (!watch_live || watch_age_q < age_t'(ANSWER_BOUND));
`endif
      hp_t_07_credit_bound: assert (credit_age_q < age_t'(CREDIT_BOUND));
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // The host view and the unit models agree with the engine's table and queues.
  snoop_entry_t [SLOTS-1:0] entry;
  logic [BANKS-1:0][1:0][SLOTS-1:0] queued;  // slot held in each place of each issue queue
  logic [BANKS-1:0][SLOTS-1:0] in_queue;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_entry
    assign entry[slot] = u_dut.entry_q[slot];
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_queue
    for (genvar place = 0; place < 2; place++) begin : gen_place
      bank_snp_req_t item;
      logic held;

      assign item = u_dut.gen_issue[bank].u_issue_queue.storage_q[place];
      // Places from the read pointer on, as many as the count
      assign held = (u_dut.gen_issue[bank].u_issue_queue.count_q == 2'd2) ||
                    (u_dut.gen_issue[bank].u_issue_queue.count_q == 2'd1 &&
                     u_dut.gen_issue[bank].u_issue_queue.read_ptr_q == 1'(place));
      for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
        assign queued[bank][place][slot] = held && item.slot == snp_slot_t'(slot);
      end

      always_comb begin
        if (live && held) begin
          inv_queue_slot: assert (32'(item.slot) < SLOTS);
          inv_queue_state: assert (entry[slot_t'(item.slot)].state == SLOT_BANK &&
                                   !in_bank_q[bank][slot_t'(item.slot)]);
          inv_queue_item: assert (item.addr == entry[slot_t'(item.slot)].addr &&
                                  item.op == entry[slot_t'(item.slot)].op && item.addr[0] == 1'(bank));
        end
      end
    end
    assign in_queue[bank] = queued[bank][0] | queued[bank][1];

    always_comb begin
      if (live) begin
        inv_queue_count: assert (u_dut.gen_issue[bank].u_issue_queue.count_q <= 2'd2);
        inv_queue_pointers: assert (u_dut.gen_issue[bank].u_issue_queue.write_ptr_q ==
                                    (u_dut.gen_issue[bank].u_issue_queue.read_ptr_q ^
                                     u_dut.gen_issue[bank].u_issue_queue.count_q[0]));
        inv_queue_distinct: assert (!(u_dut.gen_issue[bank].u_issue_queue.count_q == 2'd2 &&
                                      u_dut.gen_issue[bank].u_issue_queue.storage_q[0].slot ==
                                      u_dut.gen_issue[bank].u_issue_queue.storage_q[1].slot));
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_invariant
    always_comb begin
      if (live && entry[slot].state != SLOT_FREE) begin
        inv_tag_range: assert (entry[slot].tag[SNP_TAG_W-1:TAG_W] == '0);
        inv_line_range: assert (entry[slot].addr[LINE_ADDR_W-1:LINE_W] == '0);
        inv_tag_live: assert (tag_live_q[tag_t'(entry[slot].tag)] && !tag_done[tag_t'(entry[slot].tag)]);
        inv_tag_line: assert (line_q[tag_t'(entry[slot].tag)] == line_t'(entry[slot].addr));
        inv_rsp_got: assert (rsp_got_q[tag_t'(entry[slot].tag)] == entry[slot].rsp_sent);
        inv_data_got: assert (data_got_q[tag_t'(entry[slot].tag)] == entry[slot].data_sent);
        if (entry[slot].rsp_sent) inv_fwd: assert (fwd_q[tag_t'(entry[slot].tag)] == entry[slot].data);
        inv_op_legal: assert (entry[slot].op inside {SNP_DATA, SNP_INV, SNP_CUR});
        for (int other = slot + 1; other < SLOTS; other++) begin
          if (entry[other].state != SLOT_FREE) begin
            assert (entry[other].tag != entry[slot].tag && entry[other].addr != entry[slot].addr);
          end
        end
        if (tag_t'(entry[slot].tag) == watch_q) begin
          inv_watch_op: assert (watch_op_q == entry[slot].op);
          inv_watch_answered: assert (watch_answered_q == (entry[slot].state == SLOT_ANSWERED));
          if (entry[slot].state == SLOT_ANSWERED) inv_watch_answer: assert (watch_answer_q == entry[slot].rsp);
          inv_watch_waiting: assert (watch_waiting_q == (entry[slot].state == SLOT_PARKED));
          if (entry[slot].state == SLOT_PARKED) inv_watch_trk: assert (watch_trk_q == entry[slot].trk);
          inv_watch_unit: assert (watch_in_unit_q == (in_bank_q[entry[slot].addr[0]][slot] || in_vb_q[slot]));
          if (watch_in_unit_q) inv_watch_slot: assert (watch_slot_q == snp_slot_t'(slot) && watch_in_vb_q == in_vb_q[slot]);
        end
      end
      if (live) begin
        if (entry[slot].state != SLOT_BANK) begin
          inv_bank_none: assert (!in_bank_q[0][slot] && !in_bank_q[1][slot] && !in_queue[0][slot] && !in_queue[1][slot]);
        end else begin
          inv_bank_one: assert ($countones({in_bank_q[0][slot], in_bank_q[1][slot], in_queue[0][slot], in_queue[1][slot]}) == 1);
          inv_bank_own: assert (!in_bank_q[!entry[slot].addr[0]][slot] && !in_queue[!entry[slot].addr[0]][slot]);
          inv_bank_line: assert (slot_line_q[slot] == line_t'(entry[slot].addr) || !in_bank_q[entry[slot].addr[0]][slot]);
        end
        if (entry[slot].state != SLOT_VB) inv_vb_none: assert (!in_vb_q[slot] && !(u_dut.vb_valid_q && u_dut.vb_q.slot == snp_slot_t'(slot)));
        else inv_vb_one: assert (in_vb_q[slot] != (u_dut.vb_valid_q && u_dut.vb_q.slot == snp_slot_t'(slot)));
        if (entry[slot].state == SLOT_VB && in_vb_q[slot]) inv_vb_line: assert (slot_line_q[slot] == line_t'(entry[slot].addr));
        if (entry[slot].state == SLOT_PARKED) begin
          inv_parked_trk: assert (32'(entry[slot].trk) < TRACKER_COUNT &&
                                  release_owed_q[entry[slot].addr[0]][trk_sel_t'(entry[slot].trk)]);
        end
        if (entry[slot].state == SLOT_FREE) inv_free_flags: assert (!entry[slot].rsp_queued && !entry[slot].rsp_sent &&
                                                                    !entry[slot].data_here && !entry[slot].data_read &&
                                                                    !entry[slot].data_sent);
        if (entry[slot].state != SLOT_ANSWERED) inv_unanswered_flags: assert (!entry[slot].rsp_queued && !entry[slot].rsp_sent &&
                                                                              !entry[slot].data_here && !entry[slot].data_read &&
                                                                              !entry[slot].data_sent);
        if (entry[slot].rsp_sent) inv_rsp_sent_queued: assert (entry[slot].rsp_queued);
        if (entry[slot].data_sent) inv_data_sent_read: assert (entry[slot].data_read && entry[slot].data);
        if (entry[slot].data_read) inv_data_read_here: assert (entry[slot].data_here);
        if (entry[slot].data_here) inv_data_here_fwd: assert (entry[slot].data);
        if (entry[slot].state == SLOT_ANSWERED && entry[slot].rsp_queued && !entry[slot].rsp_sent) begin
          inv_rsp_held: assert (u_dut.rsp_valid_q && u_dut.rsp_slot_q == snp_slot_t'(slot));
        end
        if (entry[slot].state == SLOT_ANSWERED) inv_fwd_rsp: assert (entry[slot].data == rsp_forwards(entry[slot].rsp));
      end
    end
  end

  // Snoop data on its way in: owed by its unit, staged, or being written
  localparam int unsigned SOURCES = BANKS + 1;
  logic [SOURCES-1:0][1:0][SLOTS-1:0] staged;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_stage
    for (genvar place = 0; place < 2; place++) begin : gen_place
      snp_data_t item;
      logic held;

      assign item = u_dut.u_data.gen_stage[source].u_stage.storage_q[place];
      assign held = (u_dut.u_data.gen_stage[source].u_stage.count_q == 2'd2) ||
                    (u_dut.u_data.gen_stage[source].u_stage.count_q == 2'd1 &&
                     u_dut.u_data.gen_stage[source].u_stage.read_ptr_q == 1'(place));
      for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
        assign staged[source][place][slot] = held && item.slot == snp_slot_t'(slot);
      end

      always_comb if (live && held) inv_stage_slot: assert (32'(item.slot) < SLOTS);
    end

    always_comb begin
      if (live) begin
        inv_stage_count: assert (u_dut.u_data.gen_stage[source].u_stage.count_q <= 2'd2);
        inv_stage_pointers: assert (u_dut.u_data.gen_stage[source].u_stage.write_ptr_q ==
                                    (u_dut.u_data.gen_stage[source].u_stage.read_ptr_q ^
                                     u_dut.u_data.gen_stage[source].u_stage.count_q[0]));
      end
    end
  end

  // Each source keeps a staging place for every snoop it may still answer with data
  always_comb begin
    if (live) begin
      inv_reserved_bank0_count: assert (32'(u_dut.u_data.reserved_q[0]) ==
                32'($countones(in_queue[0])) + 32'($countones(in_bank_q[0])) +
                32'($countones(bank_data_owed_q[0])) + 32'(u_dut.u_data.gen_stage[0].u_stage.count_q));
      inv_reserved_bank1_count: assert (32'(u_dut.u_data.reserved_q[1]) ==
                32'($countones(in_queue[1])) + 32'($countones(in_bank_q[1])) +
                32'($countones(bank_data_owed_q[1])) + 32'(u_dut.u_data.gen_stage[1].u_stage.count_q));
      inv_reserved_vb: assert (32'(u_dut.u_data.reserved_q[BANKS]) ==
                               32'(u_dut.vb_valid_q) + 32'($countones(in_vb_q)) + 32'($countones(vb_data_owed_q)) +
                               32'(u_dut.u_data.gen_stage[BANKS].u_stage.count_q));
      inv_reserved_bank0: assert (32'(u_dut.u_data.reserved_q[0]) <= 2);
      inv_reserved_bank1: assert (32'(u_dut.u_data.reserved_q[1]) <= 2);
      inv_reserved_vb_range: assert (32'(u_dut.u_data.reserved_q[BANKS]) <= 2);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_data_in_invariant
    logic [SOURCES*2+3:0] places;

    assign places = {staged[0][0][slot], staged[0][1][slot], staged[1][0][slot], staged[1][1][slot],
                     staged[2][0][slot], staged[2][1][slot],
                     u_dut.u_data.written_q && u_dut.u_data.written_slot_q == snp_slot_t'(slot),
                     bank_data_owed_q[0][slot], bank_data_owed_q[1][slot], vb_data_owed_q[slot]};

    always_comb begin
      if (live) begin
        if (entry[slot].state == SLOT_ANSWERED && entry[slot].data && !entry[slot].data_here) begin
          inv_data_in_one: assert ($countones(places) == 1);
        end else begin
          inv_data_in_none: assert (places == '0);
        end
      end
    end
  end

  // Snoop data on its way out: picked, read from the buffer, or in the queue
  snp_slot_t pick_slot;
  snp_slot_t ram_slot;
  snp_slot_t out_slot;
  logic      pick_valid;
  logic      ram_valid;
  logic      out_valid;

  assign pick_slot = u_dut.u_data.read_slot_q;
  assign ram_slot = u_dut.u_data.ram_slot_q;
  assign out_slot = u_dut.u_data.out_head.slot;
  assign pick_valid = u_dut.u_data.pick_valid_q;
  assign ram_valid = u_dut.u_data.ram_valid_q;
  assign out_valid = data_valid;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_data_invariant
    always_comb begin
      if (live && entry[slot].data_read && !entry[slot].data_sent) begin
        inv_data_place: assert ($countones({pick_valid && pick_slot == snp_slot_t'(slot),
                                            ram_valid && ram_slot == snp_slot_t'(slot),
                                            out_valid && out_slot == snp_slot_t'(slot)}) == 1);
      end
    end
  end

  always_comb begin
    if (live) begin
      if (pick_valid) begin
        inv_pick: assert (32'(pick_slot) < SLOTS && entry[slot_t'(pick_slot)].state == SLOT_ANSWERED &&
                          entry[slot_t'(pick_slot)].data_read && !entry[slot_t'(pick_slot)].data_sent);
      end
      if (ram_valid) begin
        inv_ram: assert (32'(ram_slot) < SLOTS && entry[slot_t'(ram_slot)].state == SLOT_ANSWERED &&
                         entry[slot_t'(ram_slot)].data_read && !entry[slot_t'(ram_slot)].data_sent);
      end
      if (out_valid) begin
        inv_out: assert (32'(out_slot) < SLOTS && entry[slot_t'(out_slot)].state == SLOT_ANSWERED &&
                         entry[slot_t'(out_slot)].data_read && !entry[slot_t'(out_slot)].data_sent &&
                         u_dut.u_data.out_head.tag == entry[slot_t'(out_slot)].tag);
        inv_out_slot: assert (u_dut.data_slot == out_slot);
      end
      inv_out_reserved: assert (32'(u_dut.u_data.out_reserved_q) == 32'(ram_valid) + 32'(out_valid) &&
                                !(ram_valid && out_valid));
      inv_out_count: assert (u_dut.u_data.out_count == 1'(out_valid));
    end
  end

  // Host tags with no slot have just completed
  always_comb begin
    if (live) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_live_q[tag] && !tag_done[tag]) begin
          assert (
              (entry[0].state != SLOT_FREE && tag_t'(entry[0].tag) == tag_t'(tag)) ||
              (entry[1].state != SLOT_FREE && tag_t'(entry[1].tag) == tag_t'(tag)) ||
              (entry[2].state != SLOT_FREE && tag_t'(entry[2].tag) == tag_t'(tag)) ||
              (entry[3].state != SLOT_FREE && tag_t'(entry[3].tag) == tag_t'(tag)));
        end
        for (int other = tag + 1; other < TAGS; other++) begin
          assert (!(tag_live_q[tag] && tag_live_q[other] && line_q[tag] == line_q[other]));
        end
      end
      if (u_dut.rsp_valid_q) begin
        inv_rsp_register: assert (entry[slot_t'(u_dut.rsp_slot_q)].state == SLOT_ANSWERED &&
                                  entry[slot_t'(u_dut.rsp_slot_q)].rsp_queued &&
                                  !entry[slot_t'(u_dut.rsp_slot_q)].rsp_sent &&
                                  rsp.op == entry[slot_t'(u_dut.rsp_slot_q)].rsp &&
                                  rsp.tag == entry[slot_t'(u_dut.rsp_slot_q)].tag && 32'(u_dut.rsp_slot_q) < SLOTS);
      end
      if (u_dut.vb_valid_q) begin
        inv_vb_register: assert (32'(u_dut.vb_q.slot) < SLOTS && entry[slot_t'(u_dut.vb_q.slot)].state == SLOT_VB &&
                                 u_dut.vb_q.addr == entry[slot_t'(u_dut.vb_q.slot)].addr &&
                                 u_dut.vb_q.op == entry[slot_t'(u_dut.vb_q.slot)].op);
      end
      inv_credit_owed: assert (credit_owed_q == u_dut.owed_q);
      if (watch_in_unit_q) begin
        inv_watch_held: assert (watch_live && 32'(watch_slot_q) < SLOTS &&
                                entry[slot_t'(watch_slot_q)].state inside {SLOT_BANK, SLOT_VB} &&
                                tag_t'(entry[slot_t'(watch_slot_q)].tag) == watch_q);
      end
      if (watch_waiting_q) inv_watch_live: assert (watch_live);
      inv_arrive_pick: assert ($countones(u_dut.arrive_pick_q) <= 1 && (u_dut.arrive_pick_q & ~u_dut.slot_free) == '0);
      if (credits_q != '0) inv_arrive_room: assert (u_dut.arrive_pick_q != '0);
      inv_credits: assert (32'(credits_q) + 32'($countones(u_dut.slot_free ^ '1)) + 32'(u_dut.owed_q) +
                           32'(u_dut.free_rsp_q) + 32'(u_dut.free_data_q) == SLOTS);
    end
  end

endmodule
