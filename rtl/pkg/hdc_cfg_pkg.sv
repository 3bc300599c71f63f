// Build parameter sets of the device cache, selected by one top-level parameter.

package hdc_cfg_pkg;

  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } hdc_build_e;

  typedef struct packed {
    int unsigned sets;                 // whole cache
    int unsigned ways;
    int unsigned banks;
    int unsigned bank_bits;            // line address bits that select the bank
    int unsigned sets_per_bank;
    int unsigned set_bits;             // set index bits within a bank
    int unsigned tag_bits;             // 48-bit physical address above set and bank
    int unsigned host_trackers;
    int unsigned trackers_per_bank;
    int unsigned self_snoop_trackers;  // per bank, kept for host self-snoops
    int unsigned hm_trackers;
    int unsigned dirty_victims;
    int unsigned clean_notices;
    int unsigned snoop_credits;
    int unsigned rx_pool_entries;
    int unsigned h2d_rsp_credits;
    int unsigned wait_entries;         // per bank
    int unsigned wait_self_snoop;      // per bank, kept for host self-snoops
    int unsigned wait_maint;           // per bank, kept for maintenance and flip passes
    int unsigned line_buffers;         // per bank
    int unsigned ports;
    int unsigned port_data_bits;
    int unsigned port_ids;
    int unsigned rob_entries;          // per port, line reads outstanding
    int unsigned wlb_entries;          // per port, line writes outstanding
    int unsigned bias_entries;
    int unsigned bias_reads;           // bias table reads outstanding
    int unsigned flip_queue;
  } hdc_cfg_t;

  localparam hdc_cfg_t CFG_LARGE = '{
      sets: 1024,
      ways: 16,
      banks: 8,
      bank_bits: 3,
      sets_per_bank: 128,
      set_bits: 7,
      tag_bits: 32,
      host_trackers: 256,
      trackers_per_bank: 32,
      self_snoop_trackers: 2,
      hm_trackers: 64,
      dirty_victims: 16,
      clean_notices: 16,
      snoop_credits: 32,
      rx_pool_entries: 32,
      h2d_rsp_credits: 8,
      wait_entries: 16,
      wait_self_snoop: 2,
      wait_maint: 1,
      line_buffers: 8,
      ports: 4,
      port_data_bits: 512,
      port_ids: 16,
      rob_entries: 64,
      wlb_entries: 32,
      bias_entries: 1024,
      bias_reads: 4,
      flip_queue: 8
  };

  localparam hdc_cfg_t CFG_SMALL = '{
      sets: 256,
      ways: 8,
      banks: 2,
      bank_bits: 1,
      sets_per_bank: 128,
      set_bits: 7,
      tag_bits: 34,
      host_trackers: 64,
      trackers_per_bank: 32,
      self_snoop_trackers: 2,
      hm_trackers: 16,
      dirty_victims: 4,
      clean_notices: 4,
      snoop_credits: 16,
      rx_pool_entries: 16,
      h2d_rsp_credits: 8,
      wait_entries: 16,
      wait_self_snoop: 2,
      wait_maint: 1,
      line_buffers: 8,
      ports: 2,
      port_data_bits: 256,
      port_ids: 16,
      rob_entries: 64,
      wlb_entries: 32,
      bias_entries: 256,
      bias_reads: 4,
      flip_queue: 8
  };

  // Proofs of the trackers and the snoop engine only, never a shipped build
  localparam hdc_cfg_t CFG_FORMAL = '{
      sets: 4,
      ways: 2,
      banks: 2,
      bank_bits: 1,
      sets_per_bank: 2,
      set_bits: 1,
      tag_bits: 40,
      host_trackers: 8,
      trackers_per_bank: 4,
      self_snoop_trackers: 1,
      hm_trackers: 4,
      dirty_victims: 2,
      clean_notices: 2,
      snoop_credits: 4,
      rx_pool_entries: 4,
      h2d_rsp_credits: 2,
      wait_entries: 4,
      wait_self_snoop: 1,
      wait_maint: 1,
      line_buffers: 4,
      ports: 1,
      port_data_bits: 256,
      port_ids: 4,
      rob_entries: 8,
      wlb_entries: 4,
      bias_entries: 16,
      bias_reads: 1,
      flip_queue: 1
  };

  function automatic hdc_cfg_t cfg_of(hdc_build_e build);
    return (build == BUILD_SMALL) ? CFG_SMALL : CFG_LARGE;
  endfunction

  // LINE ADDRESS FIELDS
  // A line address is the physical address without its 6 offset bits.
  function automatic int unsigned bank_of(hdc_cfg_t cfg, logic [41:0] line_addr);
    return int'(line_addr & ((42'd1 << cfg.bank_bits) - 42'd1));
  endfunction

  function automatic int unsigned set_of(hdc_cfg_t cfg, logic [41:0] line_addr);
    return int'((line_addr >> cfg.bank_bits) & ((42'd1 << cfg.set_bits) - 42'd1));
  endfunction

  function automatic logic [41:0] tag_of(hdc_cfg_t cfg, logic [41:0] line_addr);
    return line_addr >> (cfg.bank_bits + cfg.set_bits);
  endfunction

endpackage
