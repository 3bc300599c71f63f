// Bank under test with its struct ports split into plain fields for the C++ testbench.

`include "hdc_assert.svh"

module hdc_bank_tb
  import hdc_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD PARAMETERS SEEN BY THE HARNESS
    output logic [7:0] cfg_ways_o,
    output logic [7:0] cfg_bank_bits_o,
    output logic [7:0] cfg_set_bits_o,
    output logic [7:0] cfg_trackers_o,
    output logic [7:0] cfg_dirty_victims_o,
    output logic [7:0] cfg_clean_notices_o,
    output logic [7:0] cfg_ports_o,
    output logic [7:0] cfg_rx_pool_o,
    output logic [7:0] cfg_wait_entries_o,
    output logic [7:0] cfg_bank_o,

    // CONFIGURATION
    input  logic [PAGE_ADDR_W-1:0] devmem_base_i,
    input  logic [PAGE_ADDR_W:0]   devmem_limit_i,   // up to the top of the address space
    input  logic [LINE_ADDR_W-1:0] bias_table_base_i,
    input  logic [31:0]            scrub_interval_i,
    input  logic                   contain_i,
    output logic                   init_done_o,

    // PORT REQUESTS
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  logic [PORT_W-1:0]      req_port_i,
    input  logic [AXI_ID_W-1:0]    req_id_i,
    input  logic [ROB_SLOT_W-1:0]  req_rob_i,
    input  logic [WLB_SLOT_W-1:0]  req_wslot_i,
    input  logic                   req_write_i,
    input  logic                   req_alloc_i,
    input  logic                   req_partial_i,
    input  logic [LINE_ADDR_W-1:0] req_addr_i,

    // PORT RESPONSES
    output logic                   rsp_valid_o,
    input  logic                   rsp_ready_i,
    output logic [PORT_W-1:0]      rsp_port_o,
    output logic                   rsp_write_o,
    output logic [ROB_SLOT_W-1:0]  rsp_slot_o,
    output logic                   rsp_poison_o,
    output logic [LINE_BITS-1:0]   rsp_data_o,

    // WRITE DATA PULL
    output logic                   pull_valid_o,
    input  logic                   pull_ready_i,
    output logic [PORT_W-1:0]      pull_port_o,
    output logic [WLB_SLOT_W-1:0]  pull_wslot_o,
    output logic [BANK_W-1:0]      pull_bank_o,
    output logic [LB_IDX_W-1:0]    pull_lb_o,
    input  logic                   wdata_valid_i,
    input  logic [BANK_W-1:0]      wdata_bank_i,
    input  logic [LB_IDX_W-1:0]    wdata_lb_i,
    input  logic                   wdata_poison_i,
    input  logic [LINE_BYTES-1:0]  wdata_mask_i,
    input  logic [LINE_BITS-1:0]   wdata_data_i,

    // HOST REQUESTS
    output logic                   d2h_req_valid_o,
    input  logic                   d2h_req_ready_i,
    output logic [2:0]             d2h_req_op_o,
    output logic [REQ_TAG_W-1:0]   d2h_req_tag_o,
    output logic [LINE_ADDR_W-1:0] d2h_req_addr_o,

    // HOST RESPONSES AND DATA
    input  logic                   h2d_rsp_valid_i,
    input  logic [2:0]             h2d_rsp_op_i,
    input  logic [REQ_TAG_W-1:0]   h2d_rsp_tag_i,
    input  logic                   rx_note_valid_i,
    input  logic [TRK_IDX_W-1:0]   rx_note_trk_i,
    input  logic [POOL_IDX_W-1:0]  rx_note_entry_i,
    input  logic                   rx_note_poison_i,
    output logic                   pool_rd_valid_o,
    input  logic                   pool_rd_ready_i,
    output logic [POOL_IDX_W-1:0]  pool_rd_entry_o,
    output logic [LB_IDX_W-1:0]    pool_rd_lb_o,
    input  logic                   pool_data_valid_i,
    input  logic [LB_IDX_W-1:0]    pool_data_lb_i,
    input  logic                   pool_data_poison_i,
    input  logic [LINE_BITS-1:0]   pool_data_data_i,

    // DEVICE MEMORY
    output logic                      hbm_rd_valid_o,
    input  logic                      hbm_rd_ready_i,
    output logic [HBM_LOCAL_ID_W-1:0] hbm_rd_id_o,
    output logic [LINE_ADDR_W-1:0]    hbm_rd_addr_o,
    input  logic                      hbm_rsp_valid_i,
    output logic                      hbm_rsp_ready_o,
    input  logic [HBM_LOCAL_ID_W-1:0] hbm_rsp_id_i,
    input  logic                      hbm_rsp_poison_i,
    input  logic [LINE_BITS-1:0]      hbm_rsp_data_i,

    // BIAS
    output logic                   bias_req_valid_o,
    input  logic                   bias_req_ready_i,
    output logic [TRK_ID_W-1:0]    bias_req_tag_o,
    output logic [PAGE_ADDR_W-1:0] bias_req_page_o,
    input  logic                   bias_rsp_valid_i,
    input  logic [TRK_ID_W-1:0]    bias_rsp_tag_i,
    input  logic                   bias_rsp_device_i,

    // VICTIM BUFFER
    input  logic                        vb_dirty_grant_valid_i,
    input  logic [VB_IDX_W-1:0]         vb_dirty_grant_idx_i,
    input  logic                        vb_notice_grant_valid_i,
    input  logic [VB_IDX_W-1:0]         vb_notice_grant_idx_i,
    output logic                        vb_alloc_valid_o,
    output logic [VB_IDX_W-1:0]         vb_alloc_idx_o,
    output logic [1:0]                  vb_alloc_kind_o,
    output logic [LINE_ADDR_W-1:0]      vb_alloc_addr_o,
    output logic                        vb_data_valid_o,
    output logic [VB_IDX_W-1:0]         vb_data_idx_o,
    output logic                        vb_data_poison_o,
    output logic [LINE_BITS-1:0]        vb_data_data_o,
    input  logic [31:0]                 vb_view_valid_i,
    input  logic [31:0][LINE_ADDR_W-1:0] vb_view_addr_i,
    input  logic                        vb_retire_valid_i,
    input  logic [LINE_ADDR_W-1:0]      vb_retire_addr_i,

    // SNOOPS
    input  logic                   snp_valid_i,
    output logic                   snp_ready_o,
    input  logic [SNP_SLOT_W-1:0]  snp_slot_i,
    input  logic [1:0]             snp_op_i,
    input  logic [LINE_ADDR_W-1:0] snp_addr_i,
    output logic                   snp_rsp_valid_o,
    output logic [SNP_SLOT_W-1:0]  snp_rsp_slot_o,
    output logic [1:0]             snp_rsp_result_o,
    output logic [2:0]             snp_rsp_op_o,
    output logic                   snp_rsp_data_o,
    output logic [VB_IDX_W-1:0]    snp_rsp_vb_o,
    output logic [TRK_IDX_W-1:0]   snp_rsp_trk_o,
    output logic                   snp_data_valid_o,
    output logic [SNP_SLOT_W-1:0]  snp_data_slot_o,
    output logic                   snp_data_poison_o,
    output logic [LINE_BITS-1:0]   snp_data_data_o,
    output logic                   release_valid_o,
    output logic [TRK_IDX_W-1:0]   release_trk_o,

    // SELF-SNOOPS
    input  logic                   ss_valid_i,
    output logic                   ss_ready_o,
    input  logic [HM_TRK_W-1:0]    ss_trk_i,
    input  logic                   ss_write_i,
    input  logic [LINE_ADDR_W-1:0] ss_addr_i,
    output logic                   ss_rsp_valid_o,
    output logic [HM_TRK_W-1:0]    ss_rsp_trk_o,
    output logic                   ss_rsp_m_data_o,
    output logic                   ss_rsp_locked_o,
    output logic [TRK_IDX_W-1:0]   ss_rsp_lock_o,
    output logic                   ss_data_valid_o,
    output logic [HM_TRK_W-1:0]    ss_data_trk_o,
    output logic                   ss_data_poison_o,
    output logic [LINE_BITS-1:0]   ss_data_data_o,
    input  logic                   ss_unlock_valid_i,
    input  logic [TRK_IDX_W-1:0]   ss_unlock_trk_i,

    // MAINTENANCE
    input  logic                   maint_valid_i,
    output logic                   maint_ready_o,
    input  logic [1:0]             maint_op_i,
    input  logic                   maint_flip_i,
    input  logic                   maint_by_way_i,
    input  logic [SET_IDX_W-1:0]   maint_set_i,
    input  logic [WAY_IDX_W-1:0]   maint_way_i,
    input  logic [LINE_ADDR_W-1:0] maint_addr_i,
    output logic                   maint_done_o,

    // ERRORS
    output logic                   err_tag_valid_o,
    output logic [1:0]             err_tag_cls_o,
    output logic [3:0]             err_tag_src_o,
    output logic [LINE_ADDR_W-1:0] err_tag_addr_o,
    output logic                   err_data_valid_o,
    output logic [1:0]             err_data_cls_o,
    output logic [3:0]             err_data_src_o,
    output logic [LINE_ADDR_W-1:0] err_data_addr_o,
    output logic                   fatal_o,

    // LINE BUFFER PROBES
    output logic       probe_lb_take_low_o,
    output logic       probe_lb_take_high_o,
    output logic       probe_lb_release_o,
    output logic [3:0] probe_lb_free_count_o,

    // WAIT BUFFER PROBES
    output logic probe_wait_free_o,
    output logic probe_wait_free_link_o,
    output logic probe_wait_free_lookup_o,
    output logic probe_wait_free_reuse_o,
    output logic probe_wait_free_insert_o,

    // TRACKER KEY PROBES
    output logic probe_key_stale_lookup_o,
    output logic probe_key_taken_again_o,

    // SELF-SNOOP PASS PROBES
    output logic                   probe_lb_park_o,
    output logic [LINE_ADDR_W-1:0] probe_lb_park_addr_o,
    output logic                   probe_ss_pass_lb_o,
    output logic [4:0]             probe_ss_line_parked_o,

    // PASSES ENTERING STAGE 1, AND WHY THE ARBITER KEPT ONE WAITING
    output logic       probe_snp_take_o,
    output logic       probe_ss_take_o,
    output logic       probe_maint_take_o,
    output logic       probe_arb_block_o,
    output logic [5:0] probe_arb_held_o,   // by class: snoop, tracker, wait, self-snoop, port, maintenance
    output logic [5:0] probe_arb_aged_o,
    output logic [5:0] probe_arb_grant_o,
    output logic       probe_arb_snoop_waits_o  // a snoop sent back waits for its set to drain
);

  localparam hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::cfg_of(hdc_cfg_pkg::hdc_build_e'(BUILD));
  localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices;

  `HDC_ASSERT_INIT(vb_view_fits_a, VB_ENTRIES <= 32)

  assign cfg_ways_o          = 8'(CFG.ways);
  assign cfg_bank_bits_o     = 8'(CFG.bank_bits);
  assign cfg_set_bits_o      = 8'(CFG.set_bits);
  assign cfg_trackers_o      = 8'(CFG.trackers_per_bank);
  assign cfg_dirty_victims_o = 8'(CFG.dirty_victims);
  assign cfg_clean_notices_o = 8'(CFG.clean_notices);
  assign cfg_ports_o         = 8'(CFG.ports);
  assign cfg_rx_pool_o       = 8'(CFG.rx_pool_entries);
  assign cfg_wait_entries_o  = 8'(CFG.wait_entries);
  assign cfg_bank_o          = 8'(BANK);

  // STRUCT PACKING
  csr_cfg_t                  csr;
  line_req_t                 req;
  port_rsp_t                 rsp;
  wr_pull_t                  pull;
  wr_data_t                  wdata;
  d2h_req_t                  d2h_req;
  h2d_rsp_t                  h2d_rsp;
  rx_note_t                  rx_note;
  pool_rd_t                  pool_rd;
  pool_data_t                pool_data;
  hbm_rd_req_t               hbm_rd;
  hbm_rd_rsp_t               hbm_rsp;
  bias_req_t                 bias_req;
  bias_rsp_t                 bias_rsp;
  vb_grant_t                 vb_dirty_grant;
  vb_grant_t                 vb_notice_grant;
  vb_alloc_t                 vb_alloc;
  vb_data_t                  vb_data;
  vb_view_t [VB_ENTRIES-1:0] vb_view;
  bank_snp_req_t             snp;
  bank_snp_rsp_t             snp_rsp;
  snp_data_t                 snp_data;
  trk_idx_t                  release_trk;
  bank_ss_req_t              ss;
  bank_ss_rsp_t              ss_rsp;
  ss_data_t                  ss_data;
  bank_maint_req_t           maint;
  err_event_t                err_tag;
  err_event_t                err_data;

  assign csr = '{
          devmem_base: devmem_base_i,
          devmem_limit: devmem_limit_i,
          bias_table_base: bias_table_base_i,
          scrub_interval: scrub_interval_i,
          scrub_en: 1'b0
      };

  assign req = '{
          port: req_port_i,
          id: req_id_i,
          rob: req_rob_i,
          wslot: req_wslot_i,
          op: req_write_i ? LOP_WRITE : LOP_READ,
          alloc: req_alloc_i,
          partial: req_partial_i,
          addr: req_addr_i
      };

  assign rsp_port_o   = rsp.port;
  assign rsp_write_o  = (rsp.kind == PRSP_WRITE);
  assign rsp_slot_o   = rsp.slot;
  assign rsp_poison_o = rsp.poison;
  assign rsp_data_o   = rsp.data;

  assign pull_port_o  = pull.port;
  assign pull_wslot_o = pull.wslot;
  assign pull_bank_o  = pull.bank;
  assign pull_lb_o    = pull.lb;

  assign wdata = '{
          bank: wdata_bank_i,
          lb: wdata_lb_i,
          poison: wdata_poison_i,
          mask: wdata_mask_i,
          data: wdata_data_i
      };

  assign d2h_req_op_o   = d2h_req.op;
  assign d2h_req_tag_o  = d2h_req.tag;
  assign d2h_req_addr_o = d2h_req.addr;

  assign h2d_rsp = '{op: h2d_rsp_op_e'(h2d_rsp_op_i), tag: h2d_rsp_tag_i};
  assign rx_note = '{trk: rx_note_trk_i, entry: rx_note_entry_i, poison: rx_note_poison_i};

  assign pool_rd_entry_o = pool_rd.entry;
  assign pool_rd_lb_o    = pool_rd.lb;
  assign pool_data = '{lb: pool_data_lb_i, poison: pool_data_poison_i, data: pool_data_data_i};

  assign hbm_rd_id_o   = hbm_rd.id;
  assign hbm_rd_addr_o = hbm_rd.addr;
  assign hbm_rsp = '{id: hbm_rsp_id_i, poison: hbm_rsp_poison_i, data: hbm_rsp_data_i};

  assign bias_req_tag_o  = bias_req.tag;
  assign bias_req_page_o = bias_req.page;
  assign bias_rsp = '{tag: bias_rsp_tag_i, bias: bias_rsp_device_i ? BIAS_DEVICE : BIAS_HOST};

  assign vb_dirty_grant  = '{valid: vb_dirty_grant_valid_i, idx: vb_dirty_grant_idx_i};
  assign vb_notice_grant = '{valid: vb_notice_grant_valid_i, idx: vb_notice_grant_idx_i};
  assign vb_alloc_idx_o  = vb_alloc.idx;
  assign vb_alloc_kind_o = vb_alloc.kind;
  assign vb_alloc_addr_o = vb_alloc.addr;
  assign vb_data_idx_o    = vb_data.idx;
  assign vb_data_poison_o = vb_data.poison;
  assign vb_data_data_o   = vb_data.data;

  for (genvar entry = 0; entry < VB_ENTRIES; entry++) begin : g_view
    assign vb_view[entry] = '{valid: vb_view_valid_i[entry], addr: vb_view_addr_i[entry]};
  end

  assign snp = '{slot: snp_slot_i, op: h2d_snp_op_e'(snp_op_i), addr: snp_addr_i};
  assign snp_rsp_slot_o    = snp_rsp.slot;
  assign snp_rsp_result_o  = snp_rsp.result;
  assign snp_rsp_op_o      = snp_rsp.rsp;
  assign snp_rsp_data_o    = snp_rsp.data;
  assign snp_rsp_vb_o      = snp_rsp.vb;
  assign snp_rsp_trk_o     = snp_rsp.trk;
  assign snp_data_slot_o   = snp_data.slot;
  assign snp_data_poison_o = snp_data.poison;
  assign snp_data_data_o   = snp_data.data;
  assign release_trk_o     = release_trk;

  assign ss = '{trk: ss_trk_i, write: ss_write_i, addr: ss_addr_i};
  assign ss_rsp_trk_o     = ss_rsp.trk;
  assign ss_rsp_m_data_o  = ss_rsp.m_data;
  assign ss_rsp_locked_o  = ss_rsp.locked;
  assign ss_rsp_lock_o    = ss_rsp.lock;
  assign ss_data_trk_o    = ss_data.trk;
  assign ss_data_poison_o = ss_data.poison;
  assign ss_data_data_o   = ss_data.data;

  assign maint = '{
          op: maint_op_e'(maint_op_i),
          flip: maint_flip_i,
          by_way: maint_by_way_i,
          set: maint_set_i,
          way: maint_way_i,
          addr: maint_addr_i
      };

  assign err_tag_valid_o  = err_tag.valid;
  assign err_tag_cls_o    = err_tag.cls;
  assign err_tag_src_o    = err_tag.src;
  assign err_tag_addr_o   = err_tag.addr;
  assign err_data_valid_o = err_data.valid;
  assign err_data_cls_o   = err_data.cls;
  assign err_data_src_o   = err_data.src;
  assign err_data_addr_o  = err_data.addr;

  // BANK
  hdc_bank #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_bank (
      .clk_i,
      .rst_ni,
      .csr_i            (csr),
      .contain_i,
      .init_done_o,
      .req_valid_i,
      .req_ready_o,
      .req_i            (req),
      .rsp_valid_o,
      .rsp_ready_i,
      .rsp_o            (rsp),
      .pull_valid_o,
      .pull_ready_i,
      .pull_o           (pull),
      .wdata_valid_i,
      .wdata_i          (wdata),
      .d2h_req_valid_o,
      .d2h_req_ready_i,
      .d2h_req_o        (d2h_req),
      .h2d_rsp_valid_i,
      .h2d_rsp_i        (h2d_rsp),
      .rx_note_valid_i,
      .rx_note_i        (rx_note),
      .pool_rd_valid_o,
      .pool_rd_ready_i,
      .pool_rd_o        (pool_rd),
      .pool_data_valid_i,
      .pool_data_i      (pool_data),
      .hbm_rd_valid_o,
      .hbm_rd_ready_i,
      .hbm_rd_o         (hbm_rd),
      .hbm_rsp_valid_i,
      .hbm_rsp_ready_o,
      .hbm_rsp_i        (hbm_rsp),
      .hbm_rsp_logged_i (1'b0),
      .bias_req_valid_o,
      .bias_req_ready_i,
      .bias_req_o       (bias_req),
      .bias_rsp_valid_i,
      .bias_rsp_i       (bias_rsp),
      .vb_dirty_grant_i (vb_dirty_grant),
      .vb_notice_grant_i(vb_notice_grant),
      .vb_alloc_valid_o,
      .vb_alloc_o       (vb_alloc),
      .vb_data_valid_o,
      .vb_data_o        (vb_data),
      .vb_view_i        (vb_view),
      .vb_retire_valid_i,
      .vb_retire_addr_i,
      .snp_valid_i,
      .snp_ready_o,
      .snp_i            (snp),
      .snp_rsp_valid_o,
      .snp_rsp_o        (snp_rsp),
      .snp_data_valid_o,
      .snp_data_o       (snp_data),
      .release_valid_o,
      .release_o        (release_trk),
      .ss_valid_i,
      .ss_ready_o,
      .ss_i             (ss),
      .ss_rsp_valid_o,
      .ss_rsp_o         (ss_rsp),
      .ss_data_valid_o,
      .ss_data_o        (ss_data),
      .ss_unlock_valid_i,
      .ss_unlock_i      (ss_unlock_trk_i),
      .maint_valid_i,
      .maint_ready_o,
      .maint_i          (maint),
      .maint_done_o,
      .err_tag_o        (err_tag),
      .err_data_o       (err_data),
      .fatal_o
  );

  // PORT PROTOCOL CHECKS
  `HDC_ASSERT_NEVER(ready_before_init_a, req_ready_o && !init_done_o)
  `HDC_ASSERT(init_done_held_a, init_done_o |=> init_done_o)
  assign probe_lb_take_low_o = u_bank.u_back.lb_take_low;
  assign probe_lb_take_high_o = u_bank.u_back.lb_take_high_i;
  assign probe_lb_release_o = u_bank.u_back.lb_release || u_bank.u_back.lb_release_fix;
  assign probe_lb_free_count_o = u_bank.u_back.lb_free_count;

  // The cycle after a stage-5 free of a wait-buffer entry
  hdc_bank_pkg::wait_mask_t probe_wait_line;
  hdc_bank_pkg::wait_mask_t probe_wait_taken;

  always_comb begin
    for (int entry = 0; entry < hdc_bank_pkg::WAIT_ENTRIES; entry++) begin
      probe_wait_line[entry] = u_bank.u_front.u_wait_buf.park_q[entry].op.req.addr ==
          u_bank.u_front.u_wait_buf.lookup_line_i;
    end
    probe_wait_taken = '0;
    if (u_bank.u_front.u_wait_buf.park_i && !u_bank.u_front.u_wait_buf.park_i_rec.op.wait_held) begin
      probe_wait_taken[u_bank.u_front.u_wait_buf.park_idx_o] = 1'b1;
    end
    if (u_bank.u_front.u_wait_buf.data_new) begin
      probe_wait_taken[u_bank.u_front.u_wait_buf.data_idx] = 1'b1;
    end
  end

  assign probe_wait_free_o = |u_bank.u_front.u_wait_buf.stage5_free_q;
  assign probe_wait_free_link_o = |u_bank.u_front.u_wait_buf.link_drop_q;
  assign probe_wait_free_lookup_o = u_bank.u_front.u_tag_pipe.st3_q.valid &&
      |(u_bank.u_front.u_wait_buf.stage5_free_q & probe_wait_line);
  assign probe_wait_free_reuse_o = |(u_bank.u_front.u_wait_buf.stage5_free_q & probe_wait_taken);
  assign probe_wait_free_insert_o = u_bank.u_front.u_wait_buf.park_new &&
      u_bank.u_front.u_wait_buf.park_pred_live && u_bank.u_front.u_wait_buf.free_i &&
      u_bank.u_front.u_wait_buf.stage5_hit[u_bank.u_front.u_wait_buf.park_pred];

  // A port request at stage 5 whose lookup named a tracker that has since let
  // the line go, and a parked entry keyed to a tracker that let go after its
  // insert and has been taken again for another line while the entry still
  // waits
  hdc_bank_pkg::wait_mask_t probe_key_let_go_q;
  hdc_bank_pkg::wait_mask_t probe_key_waiting;
  hdc_bank_pkg::wait_mask_t probe_key_idle;
  hdc_bank_pkg::wait_mask_t probe_key_other;

  always_comb begin
    for (int entry = 0; entry < hdc_bank_pkg::WAIT_ENTRIES; entry++) begin
      probe_key_waiting[entry] = u_bank.u_front.u_wait_buf.valid[entry] &&
          !u_bank.u_front.u_wait_buf.flight[entry] &&
          u_bank.u_front.u_wait_buf.park_q[entry].reason inside
              {hdc_bank_pkg::WAIT_TRACKER, hdc_bank_pkg::WAIT_WAY};
      probe_key_idle[entry] =
          !u_bank.trk_busy[u_bank.u_front.u_wait_buf.park_q[entry].wake_trk];
      probe_key_other[entry] =
          u_bank.u_trackers.view[u_bank.u_front.u_wait_buf.park_q[entry].wake_trk].req.addr !=
          u_bank.u_front.u_wait_buf.park_q[entry].op.req.addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_key_let_go_q <= '0;
    end else begin
      for (int entry = 0; entry < hdc_bank_pkg::WAIT_ENTRIES; entry++) begin
        if (u_bank.u_front.u_wait_buf.insert_valid_q &&
            u_bank.u_front.u_wait_buf.insert_idx_q == hdc_bank_pkg::wait_idx_t'(entry)) begin
          probe_key_let_go_q[entry] <= 1'b0;
        end else if (probe_key_waiting[entry] && probe_key_idle[entry]) begin
          probe_key_let_go_q[entry] <= 1'b1;
        end else if (!probe_key_waiting[entry]) begin
          probe_key_let_go_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign probe_key_stale_lookup_o = u_bank.st5.valid && !u_bank.st5.replay &&
      u_bank.st5.op.kind inside {hdc_bank_pkg::BOP_READ, hdc_bank_pkg::BOP_WRITE} &&
      u_bank.st5.trk_hit && !u_bank.st5.pred_valid && !u_bank.st5.vb_hit &&
      !(u_bank.trk_busy[u_bank.st5.trk_idx] &&
        u_bank.u_trackers.view[u_bank.st5.trk_idx].req.addr == u_bank.st5.op.req.addr);
  assign probe_key_taken_again_o =
      |(probe_key_let_go_q & probe_key_waiting & ~probe_key_idle & probe_key_other);
  // A port operation parked at stage 5 for a line buffer, and a self-snoop
  // answered at stage 5 while the oldest parked entry of its line waits for one
  hdc_bank_pkg::wait_mask_t probe_ss_line;
  hdc_bank_pkg::wait_mask_t probe_ss_line_lb;

  always_comb begin
    for (int entry = 0; entry < hdc_bank_pkg::WAIT_ENTRIES; entry++) begin
      probe_ss_line[entry] = u_bank.u_front.u_wait_buf.valid[entry] &&
          u_bank.u_front.u_wait_buf.park_q[entry].op.req.addr == u_bank.u_back.u_stage5.op.req.addr;
      probe_ss_line_lb[entry] = probe_ss_line[entry] && !u_bank.u_front.u_wait_buf.flight[entry] &&
          !u_bank.u_front.u_wait_buf.pred_valid[entry] &&
          u_bank.u_front.u_wait_buf.park_q[entry].reason == hdc_bank_pkg::WAIT_LINE_BUFFER;
    end
  end

  assign probe_lb_park_o = u_bank.u_back.u_stage5.park_o &&
      u_bank.u_back.u_stage5.park_rec_o.reason == hdc_bank_pkg::WAIT_LINE_BUFFER;
  assign probe_lb_park_addr_o = u_bank.u_back.u_stage5.park_rec_o.op.req.addr;
  assign probe_ss_pass_lb_o = u_bank.u_back.u_stage5.ss_rsp_valid_o && |probe_ss_line_lb;
  assign probe_ss_line_parked_o = u_bank.u_back.u_stage5.ss_rsp_valid_o ? 5'($countones(probe_ss_line)) : '0;

  // A pass accepted at its port enters stage 1 in that cycle or later, from its buffer
  assign probe_snp_take_o = u_bank.snp_take;
  assign probe_ss_take_o = u_bank.ss_take;
  assign probe_maint_take_o = u_bank.maint_take;
  assign probe_arb_block_o = u_bank.u_front.u_arb.block_i;
  assign probe_arb_held_o = u_bank.u_front.u_arb.held;
  assign probe_arb_aged_o = u_bank.u_front.u_arb.aged;
  assign probe_arb_grant_o = u_bank.u_front.u_arb.grant;
  assign probe_arb_snoop_waits_o = u_bank.u_front.u_arb.snp_waits;

  `HDC_ASSERT(fatal_held_a, fatal_o |=> fatal_o)
  `HDC_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp)
  `HDC_ASSERT_STABLE(pull_stable_a, pull_valid_o, pull_ready_i, pull)
  `HDC_ASSERT_STABLE(d2h_req_stable_a, d2h_req_valid_o, d2h_req_ready_i, d2h_req)
  `HDC_ASSERT_STABLE(pool_rd_stable_a, pool_rd_valid_o, pool_rd_ready_i, pool_rd)
  `HDC_ASSERT_STABLE(hbm_rd_stable_a, hbm_rd_valid_o, hbm_rd_ready_i, hbm_rd)
  `HDC_ASSERT_STABLE(bias_req_stable_a, bias_req_valid_o, bias_req_ready_i, bias_req)
  `HDC_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `HDC_ASSERT_KNOWN(req_ready_known_a, req_ready_o)
  `HDC_ASSERT_KNOWN(d2h_valid_known_a, d2h_req_valid_o)
  `HDC_ASSERT_KNOWN(vb_alloc_valid_known_a, vb_alloc_valid_o)
  `HDC_ASSERT_KNOWN(snp_ready_known_a, snp_ready_o)
  `HDC_ASSERT_KNOWN(snp_rsp_valid_known_a, snp_rsp_valid_o)
  `HDC_ASSERT_KNOWN(snp_data_valid_known_a, snp_data_valid_o)
  `HDC_ASSERT_KNOWN(release_valid_known_a, release_valid_o)
  `HDC_ASSERT_KNOWN(ss_ready_known_a, ss_ready_o)
  `HDC_ASSERT_KNOWN(ss_rsp_valid_known_a, ss_rsp_valid_o)
  `HDC_ASSERT_KNOWN(ss_data_valid_known_a, ss_data_valid_o)
  `HDC_ASSERT_KNOWN(maint_ready_known_a, maint_ready_o)
  `HDC_ASSERT_KNOWN(maint_done_known_a, maint_done_o)

endmodule
