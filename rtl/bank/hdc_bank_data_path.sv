// Data stages of a bank: read outcome, fix-up queue, victim data and data errors.

`include "hdc_assert.svh"

module hdc_bank_data_path
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic contain_i,

    // Stage 5 and the data array
    input  data_op_t                                                data_op_i,
    input  line_data_t                                              array_data_i,
    input  granule_mask_t                                           array_corrected_i,
    input  granule_mask_t                                           array_uncorrectable_i,
    input  logic          [   GRANULES-1:0][GRANULE_CHECK_BITS-1:0] array_syndrome_i,
    output data_op_t                                                dt2_o,
    output logic          [DATA_STAGES-1:0]                         data_read_o,
    output line_addr_t    [DATA_STAGES-1:0]                         data_line_o,

    // Line buffers and trackers
    input  line_data_t lb_rsp_data_i,
    input  logic       lb_rsp_poison_i,
    output logic       old_fill_o,
    output logic       old_poison_o,
    output logic       old_done_o,
    output logic       cancel_o,
    output logic       lb_release_o,

    // Wait buffer
    output logic       park_data_o,
    output wait_park_t park_data_rec_o,
    output logic       unreserve_wait_data_o,
    output logic       free_wait_data_o,

    // Responses
    output logic       rsp_push_o,
    output logic       rsp_poison_o,
    output line_data_t rsp_data_o,

    // Fix-up queue
    output logic                    fix_valid_o,
    output bank_op_t                fix_op_o,
    input  logic                    fix_take_i,
    input  logic                    fix_back_i,
    input  logic                    fix_done_i,
    input  fix_idx_t                fix_idx_i,     // entry named by the stage-5 operation
    output logic       [FIXUPS-1:0] mark_valid_o,
    output line_addr_t [FIXUPS-1:0] mark_line_o,
    output logic                    mark_room_o,   // stage 5 may start a read that can owe a mark

    // Forwarded lines and the scrub outcome
    output logic      snp_data_valid_o,
    output snp_data_t snp_data_o,
    output logic      ss_data_valid_o,
    output ss_data_t  ss_data_o,
    output logic      scrub_done_o,

    // Victim data and errors
    output logic       vb_data_valid_o,
    output vb_data_t   vb_data_o,
    output err_event_t err_data_o
);

  // DATA STAGE REGISTERS
  data_op_t dt1_q;
  data_op_t dt2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dt1_q <= '0;
      dt2_q <= '0;
    end else begin
      dt1_q <= data_op_i;
      dt2_q <= dt1_q;
    end
  end

  assign dt2_o = dt2_q;

  // Lines read by the data stages, for the order check of stage 4
  assign data_read_o[0] = dt1_q.valid && (dt1_q.kind inside {DT_READ, DT_OLD, DT_SNOOP, DT_SS, DT_SCRUB});
  assign data_line_o[0] = dt1_q.op.req.addr;
  assign data_read_o[1] = dt2_q.valid && (dt2_q.kind inside {DT_READ, DT_OLD, DT_SNOOP, DT_SS, DT_SCRUB});
  assign data_line_o[1] = dt2_q.op.req.addr;

  // FIX-UP ROOM
  // A snoop, self-snoop or scrub that reads a dirty line cannot wait once its
  // data is out, so it takes room for the line's poison mark at stage 5 and
  // holds it through both data stages. Other pushes leave that room alone, and
  // a clean-line invalidation also leaves one entry free. The invalidation is
  // the only fix-up that can wait (for a clean-evict notice), so a mark then
  // waits only for marks and rewrites, which finish at their stage-5 pass.
  localparam int unsigned FIX_COUNT_W = $clog2(FIXUPS + 1);

  logic [DATA_STAGES-1:0] mark_res;  // data stage holds room for a mark
  logic [FIX_COUNT_W-1:0] fix_free_count;
  logic [FIX_COUNT_W-1:0] fix_claims;
  logic                   open_push;  // dt2 may push without room of its own
  logic                   open_room;
  logic                   open_room_clean;

  // verilator lint_off UNUSEDSIGNAL
  // Only the kind, state and pass fields are read
  function automatic logic owes_room(data_op_t op);
    return op.valid && !op.tag_poison &&
        ((op.kind == DT_SNOOP && op.op.pass.snp_op == SNP_CUR) ||
         (op.kind == DT_SS && !op.op.pass.ss_write) || (op.kind == DT_SCRUB && !op.clean));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign mark_res[0] = owes_room(dt1_q);
  assign mark_res[1] = owes_room(dt2_q);
  assign open_push = dt2_q.valid && !mark_res[1] &&
      (((dt2_q.kind inside {DT_READ, DT_OLD}) && !dt2_q.tag_poison) || dt2_q.kind == DT_SCRUB);
  assign fix_claims = FIX_COUNT_W'(mark_res[0]) + FIX_COUNT_W'(mark_res[1]) + FIX_COUNT_W'(open_push);
  assign mark_room_o = fix_free_count > fix_claims;
  assign open_room = fix_free_count > FIX_COUNT_W'(mark_res[0]);
  assign open_room_clean = fix_free_count > FIX_COUNT_W'(mark_res[0]) + FIX_COUNT_W'(1);

  // READ OUTCOME
  logic read_kind;
  logic bad_data;
  logic fixed_data;
  logic replay_data;
  logic fix_push;
  logic fix_push_poison;
  logic fix_push_rewrite;
  logic rewrite_room;
  logic mark_room;

  assign read_kind = dt2_q.valid && (dt2_q.kind != DT_NONE) && (dt2_q.kind != DT_PASS);
  assign bad_data = read_kind && (|array_uncorrectable_i);
  assign fixed_data = read_kind && (|array_corrected_i);

  // A clean line that cannot be read is dropped and fetched again; a dirty one
  // is marked poisoned and its data goes on.
  assign replay_data = bad_data && (dt2_q.kind inside {DT_READ, DT_OLD}) && dt2_q.clean &&
                       !dt2_q.tag_poison;

  always_comb begin
    rsp_push_o = 1'b0;
    rsp_poison_o = contain_i;
    rsp_data_o = array_data_i;
    park_data_o = 1'b0;
    park_data_rec_o = '{op: dt2_q.op, reason: WAIT_READY, wake_trk: '0, wake_vb: '0};
    park_data_rec_o.op.rsp_res = 1'b0;
    old_fill_o = 1'b0;
    old_poison_o = dt2_q.tag_poison || bad_data;
    old_done_o = 1'b0;
    cancel_o = 1'b0;
    lb_release_o = 1'b0;
    fix_push = 1'b0;
    fix_push_poison = 1'b0;
    fix_push_rewrite = 1'b0;
    if (dt2_q.valid) begin
      unique case (dt2_q.kind)
        DT_READ: begin
          if (replay_data) begin
            park_data_o = 1'b1;
            fix_push = 1'b1;
          end else if (bad_data && !dt2_q.tag_poison && !mark_room) begin
            // The poison mark must be queued before the read returns
            park_data_o = 1'b1;
          end else begin
            rsp_push_o = 1'b1;
            rsp_poison_o = contain_i || dt2_q.tag_poison || bad_data;
            fix_push = bad_data && !dt2_q.tag_poison;
            fix_push_poison = 1'b1;
          end
        end
        DT_OLD: begin
          if (replay_data) begin
            park_data_o = 1'b1;
            fix_push = 1'b1;
            cancel_o = 1'b1;
            lb_release_o = 1'b1;
          end else begin
            old_fill_o = 1'b1;
            old_done_o = 1'b1;
          end
        end
        DT_SNOOP: begin
          fix_push = bad_data && !dt2_q.tag_poison && dt2_q.op.pass.snp_op == SNP_CUR;
          fix_push_poison = 1'b1;
        end
        DT_SS: begin
          fix_push = bad_data && !dt2_q.tag_poison && !dt2_q.op.pass.ss_write;
          fix_push_poison = 1'b1;
        end
        // A corrected line goes back through its line buffer and a rewrite
        // fix-up, which holds writers of the line until it is done. A clean
        // line's rewrite is dropped without room, and the next patrol finds
        // the error again.
        DT_SCRUB: begin
          fix_push = bad_data && !dt2_q.tag_poison;
          fix_push_poison = !dt2_q.clean;
          if (fixed_data && !bad_data && rewrite_room) begin
            fix_push = 1'b1;
            fix_push_rewrite = 1'b1;
            old_fill_o = 1'b1;
          end else begin
            lb_release_o = 1'b1;
          end
        end
        DT_PASS: begin
          rsp_push_o   = 1'b1;
          rsp_data_o   = (dt2_q.rsp.kind == PRSP_READ) ? lb_rsp_data_i : '0;
          rsp_poison_o = contain_i || (dt2_q.rsp.kind == PRSP_READ && lb_rsp_poison_i);
          lb_release_o = 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign unreserve_wait_data_o = dt2_q.valid && (dt2_q.kind inside {DT_READ, DT_OLD}) &&
                                 dt2_q.op.wait_res && !park_data_o;
  assign free_wait_data_o = dt2_q.valid && (dt2_q.kind inside {DT_READ, DT_OLD}) &&
                            dt2_q.op.wait_held && !park_data_o;

  // FIX-UP QUEUE
  // A full queue drops an invalidation, because the replayed operation finds
  // the error again and asks once more. A poison mark is never dropped. A port
  // read replays when there is no room, and other readers bring their room.
  logic       [FIXUPS-1:0] fix_valid_q;
  logic       [FIXUPS-1:0] fix_issued_q;
  line_addr_t [FIXUPS-1:0] fix_line_q;
  logic       [FIXUPS-1:0] fix_poison_q;
  logic       [FIXUPS-1:0] fix_rewrite_q;
  lb_idx_t    [FIXUPS-1:0] fix_lb_q;
  way_t       [FIXUPS-1:0] fix_way_q;
  logic                    line_known;
  fix_idx_t                fix_head;
  fix_idx_t                fix_free;
  logic                    fix_room;
  logic                    fix_known;
  logic                    mark_known;
  logic                    clear_known;
  logic                    push_room;
  logic                    fix_queue;

  always_comb begin
    fix_valid_o = 1'b0;
    fix_head    = '0;
    fix_room    = 1'b0;
    fix_free    = '0;
    mark_known  = 1'b0;
    clear_known = 1'b0;
    line_known  = 1'b0;
    for (int entry = FIXUPS - 1; entry >= 0; entry--) begin
      if (fix_valid_q[entry] && !fix_issued_q[entry]) begin
        fix_valid_o = 1'b1;
        fix_head    = fix_idx_t'(entry);
      end
      if (!fix_valid_q[entry]) begin
        fix_room = 1'b1;
        fix_free = fix_idx_t'(entry);
      end
      if (fix_valid_q[entry] && fix_line_q[entry] == dt2_q.op.req.addr) begin
        line_known = 1'b1;
        if (fix_poison_q[entry]) begin
          mark_known = 1'b1;
        end else if (!fix_rewrite_q[entry]) begin
          clear_known = 1'b1;
        end
      end
    end
    fix_op_o = '0;
    fix_op_o.cls = OPC_TRACKER;
    fix_op_o.kind = BOP_FIXUP;
    fix_op_o.req.addr = fix_line_q[fix_head];
    fix_op_o.fix = fix_head;
    fix_op_o.fix_poison = fix_poison_q[fix_head];
    fix_op_o.fix_rewrite = fix_rewrite_q[fix_head];
    fix_op_o.fix_lb = fix_lb_q[fix_head];
    fix_op_o.pass.way = fix_way_q[fix_head];
  end

  assign fix_free_count = FIX_COUNT_W'(FIXUPS - $countones(fix_valid_q));
  assign fix_known = fix_push_rewrite ? line_known : (fix_push_poison ? mark_known : clear_known);
  assign rewrite_room = (mark_res[1] ? fix_room : open_room) && !line_known;
  assign mark_room = open_room || mark_known;
  assign push_room = mark_res[1] ? fix_room :
      ((fix_push_poison || fix_push_rewrite) ? open_room : open_room_clean);
  assign fix_queue = fix_push && push_room && !fix_known;

  // Pending poison marks hold back younger writers of their lines
  assign mark_valid_o = fix_valid_q & (fix_poison_q | fix_rewrite_q);
  assign mark_line_o = fix_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= '0;
      fix_issued_q <= '0;
      fix_line_q <= '0;
      fix_poison_q <= '0;
      fix_rewrite_q <= '0;
      fix_lb_q <= '0;
      fix_way_q <= '0;
    end else begin
      if (fix_take_i) begin
        fix_issued_q[fix_head] <= 1'b1;
      end
      if (fix_back_i) begin
        fix_issued_q[fix_idx_i] <= 1'b0;
      end
      if (fix_done_i) begin
        fix_valid_q[fix_idx_i] <= 1'b0;
      end
      if (fix_queue) begin
        fix_valid_q[fix_free] <= 1'b1;
        fix_issued_q[fix_free] <= 1'b0;
        fix_line_q[fix_free] <= dt2_q.op.req.addr;
        fix_poison_q[fix_free] <= fix_push_poison;
        fix_rewrite_q[fix_free] <= fix_push_rewrite;
        fix_lb_q[fix_free] <= dt2_q.lb;
        fix_way_q[fix_free] <= dt2_q.op.pass.way;
      end
    end
  end

  // FORWARDED DATA
  // The line registers have no reset. Their valids have, and the line is read
  // only behind its valid, while a reset on some 1,600 bits would load the
  // reset tree that must release the bank's registers within the period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_data_valid_o <= 1'b0;
      ss_data_valid_o <= 1'b0;
      scrub_done_o <= 1'b0;
    end else begin
      snp_data_valid_o <= dt2_q.valid && dt2_q.kind == DT_SNOOP;
      ss_data_valid_o <= dt2_q.valid && dt2_q.kind == DT_SS;
      scrub_done_o <= dt2_q.valid && dt2_q.kind == DT_SCRUB;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dt2_q.valid && dt2_q.kind == DT_SNOOP) begin
      snp_data_o.slot   <= dt2_q.op.pass.slot;
      snp_data_o.poison <= contain_i || dt2_q.tag_poison || bad_data;
      snp_data_o.data   <= array_data_i;
    end
    if (dt2_q.valid && dt2_q.kind == DT_SS) begin
      ss_data_o.trk <= dt2_q.op.pass.hm_trk;
      ss_data_o.poison <= contain_i || dt2_q.tag_poison || bad_data;
      ss_data_o.data <= array_data_i;
    end
  end

  // VICTIM DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_data_valid_o <= 1'b0;
    end else begin
      vb_data_valid_o <= dt2_q.valid && dt2_q.kind == DT_VICTIM;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dt2_q.valid && dt2_q.kind == DT_VICTIM) begin
      vb_data_o.idx <= dt2_q.vb;
      vb_data_o.poison <= contain_i || dt2_q.tag_poison || bad_data;
      vb_data_o.data <= array_data_i;
    end
  end

  // DATA ERRORS
  // A line already marked poisoned was written with bad granules on purpose
  // and is not reported again.
  err_event_t err_data;

  always_comb begin
    err_data = '0;
    if ((bad_data || fixed_data) && !dt2_q.tag_poison) begin
      err_data.valid = 1'b1;
      err_data.cls   = bad_data ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
      err_data.src   = ESRC_DATA;
      err_data.unit  = 4'(BANK);
      for (int granule = GRANULES - 1; granule >= 0; granule--) begin
        if (array_uncorrectable_i[granule] || array_corrected_i[granule]) begin
          err_data.syndrome = array_syndrome_i[granule];
        end
      end
      err_data.addr = (dt2_q.kind == DT_VICTIM) ? '0 : dt2_q.op.req.addr;
    end
  end

  assign err_data_o = err_data;  // registered by the event queue

  // CHECKS
  `HDC_COVER(mark_replays_read_c,
             dt2_q.valid && dt2_q.kind == DT_READ && park_data_o && !replay_data)
  `HDC_ASSERT_NEVER(fix_take_empty_a, fix_take_i && !fix_valid_o)
  `HDC_ASSERT_NEVER(mark_dropped_a, fix_push && fix_push_poison && !fix_known && !push_room)
  `HDC_ASSERT_NEVER(reserved_full_a, mark_res[1] && !fix_room)
  `HDC_ASSERT_NEVER(fix_room_short_a,
                    fix_free_count < FIX_COUNT_W'(mark_res[0]) + FIX_COUNT_W'(mark_res[1]))
  `HDC_COVER(mark_room_refused_c, !mark_room_o && fix_free_count != '0)
  `HDC_ASSERT_KNOWN(data_path_known_a, {vb_data_valid_o, err_data_o.valid, fix_valid_o})

endmodule
