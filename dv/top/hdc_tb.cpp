#include "hdc_tb.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>

#include "hdc_ram_hook.h"

namespace hdc {

std::vector<TestEntry>& test_table() {
  static std::vector<TestEntry> table;
  return table;
}

Env::Env(const Options& options)
    : opt(options),
      build(kLarge ? BuildInfo::large() : BuildInfo::small()),
      rng(options.seed * 0x2545f4914f6cdd1dull + 7),
      context(new VerilatedContext),
      host(chk, rng, build.link),
      hbm(chk, rng),
      apb(chk),
      hm(chk, rng),
      model(chk, build, host, hbm) {
  chk.verbose = options.verbose;
  hdc_ram_set_seed(options.seed);
  // Flops start from values drawn from the test's seed
  context->randReset(2);
  context->randSeed(int(options.seed & 0x7fffffff));
  if (options.argc) context->commandArgs(options.argc, options.argv);
  top.reset(new Vhdc_top(context.get()));
  port_in_.resize(kPorts);
  for (unsigned p = 0; p < kPorts; p++) {
    ports.emplace_back(new AxiMaster(chk, rng, p, kPortBits / 8, 16));
    AxiMaster& m = *ports.back();
    m.on_addr = [this](const AxiTxnPtr& t) {
      unsigned poisoned_beats = 0;
      for (unsigned n = 0; n < t->beats.size() && n < 32; n++)
        if (t->write && t->beats[n].user) poisoned_beats |= 1u << n;
      chk.debug("port %u %s ID %u addr 0x%llx len %u size %u burst %u cache 0x%x poisoned beats 0x%x", t->port,
                t->write ? "AW" : "AR", t->id, (unsigned long long)t->addr, t->len, t->size, t->burst, t->cache, poisoned_beats);
      model.axi_addr(*t);
    };
    m.on_done = [this, p](const AxiTxnPtr& t) {
      chk.debug("port %u %s ID %u addr 0x%llx done", p, t->write ? "B" : "R", t->id, (unsigned long long)t->addr);
      if (!t->write && !t->beats.empty()) read_latency.push_back(t->t_first - t->t_addr);
      model.axi_done(*t);
      for (uint64_t line : reserved_[t.get()]) {
        line_users_[line].erase(t.get());
        if (line_users_[line].empty()) line_users_.erase(line);
      }
      reserved_.erase(t.get());
      if (t->write)
        for (uint64_t line : lines_of(*t))
          if (--axi_write_lines_[line] == 0) axi_write_lines_.erase(line);
      if (!t->write && read_done_hook_) read_done_hook_(*t);
    };
    m.may_issue = [this, p](const AxiTxn& t) { return may_issue(p, t); };
  }

  model.devmem_base = kDevmemBase;
  model.devmem_size = kDevmemSize;
  model.bias_table_base = kBiasTableBase;
  host.home = [this](uint64_t line) { return model.home(line); };
  host.check_data = [this](uint64_t line, const Line& data, bool poison, const char* what) {
    model.check_line(line, data, poison, what);
  };
  // A host-bias line that the host takes back from the device goes to device memory over the host memory port
  host.write_back = [this](uint64_t line, const Line& data, bool poison) {
    hm.write(line, data, kFullMask, poison, kHmWriteBack);
  };
  host.host_accesses_open = [this] { return !hm.idle(); };
  hbm.on_read = [this](unsigned id, uint64_t addr) { model.hbm_read(id, addr); };
  hbm.on_write = [this](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    hbm_writes_by_client[(id >> 8) & 3]++;
    model.hbm_write(id, addr, data, strb, poison);
  };
  hbm.on_write_done = [this](unsigned id, uint64_t addr, unsigned bresp) { model.hbm_write_done(id, addr, bresp); };
  hm.on_queue = [this](HmAccess& a) {
    chk.debug("host memory %s of line 0x%llx queued by the %s", a.write ? "write" : "read", (unsigned long long)a.line,
              a.origin == kHmWriteBack ? "host's write-back" : "test");
    host.host_access_queued(a.line);
  };
  hm.on_accept = [this](HmAccess& a) {
    chk.debug("host memory %s tag 0x%02x line 0x%llx accepted", a.write ? "write" : "read", a.tag, (unsigned long long)a.line);
    model.hm_accept(a);
  };
  hm.on_done = [this](HmAccess& a) {
    chk.debug("host memory %s tag 0x%02x line 0x%llx done, keep %d poison %d error %d", a.write ? "write" : "read", a.tag,
              (unsigned long long)a.line, a.keep, a.cpl_poison, a.error);
    if (!a.write) hm_latency.push_back(a.t_cpl_presented - a.t_accepted);
    model.hm_done(a);
    host.host_access_done(a.line, !a.write, !a.write && a.keep);
  };

  // Every page starts in device bias unless a test says otherwise
  for (uint64_t page = 0; page < (kDevmemSize >> kPageShift); page++) model.set_bias(page, true);

  // Reset falls after the first evaluation, so the asynchronous reset sees an edge
  top->clk_i = 0;
  top->rst_ni = 1;
  drive();
  top->eval();
  top->rst_ni = 0;
  top->eval();
}

Env::~Env() { top->final(); }

// PINS

void Env::sample() {
  for (unsigned p = 0; p < kPorts; p++) {
    AxiSlaveOut& s = port_in_[p];
    s.awready = sig_get(top->acc_awready_o, p, 1);
    s.wready = sig_get(top->acc_wready_o, p, 1);
    s.bvalid = sig_get(top->acc_bvalid_o, p, 1);
    s.bid = unsigned(sig_get(top->acc_bid_o, 4 * p, 4));
    s.bresp = unsigned(sig_get(top->acc_bresp_o, 2 * p, 2));
    s.arready = sig_get(top->acc_arready_o, p, 1);
    s.rvalid = sig_get(top->acc_rvalid_o, p, 1);
    s.rid = unsigned(sig_get(top->acc_rid_o, 4 * p, 4));
    s.r = Beat();
    sig_get_words(top->acc_rdata_o, p * kPortBits, kPortBits / 64, s.r.data.data());
    s.r.resp = uint8_t(sig_get(top->acc_rresp_o, 2 * p, 2));
    s.r.last = sig_get(top->acc_rlast_o, p, 1);
    s.r.user = uint8_t(sig_get(top->acc_ruser_o, p * (kPortBits / 64), kPortBits / 64));
  }

  LinkIn& l = link_in_;
  l.req_valid = top->host_d2h_req_valid_o;
  l.req_op = top->host_d2h_req_op_o;
  l.req_tag = top->host_d2h_req_tag_o;
  l.req_addr = top->host_d2h_req_addr_o;
  l.rsp_valid = top->host_d2h_rsp_valid_o;
  l.rsp_op = top->host_d2h_rsp_op_o;
  l.rsp_tag = top->host_d2h_rsp_tag_o;
  l.data_valid = top->host_d2h_data_valid_o;
  l.data_kind = top->host_d2h_data_kind_o;
  l.data_tag = top->host_d2h_data_tag_o;
  l.data_poison = top->host_d2h_data_poison_o;
  sig_get_words(top->host_d2h_data_data_o, 0, 8, l.data.w.data());
  l.snp_credit = top->host_h2d_snp_credit_o;
  l.rsp_credit = top->host_h2d_rsp_credit_o;
  l.data_credit = top->host_h2d_data_credit_o;

  HbmIn& h = hbm_in_;
  h.awvalid = top->hbm_awvalid_o;
  h.awid = top->hbm_awid_o;
  h.awaddr = top->hbm_awaddr_o;
  h.awlen = top->hbm_awlen_o;
  h.awsize = top->hbm_awsize_o;
  h.awburst = top->hbm_awburst_o;
  h.wvalid = top->hbm_wvalid_o;
  sig_get_words(top->hbm_wdata_o, 0, 8, h.wdata.w.data());
  h.wstrb = top->hbm_wstrb_o;
  h.wlast = top->hbm_wlast_o;
  h.wuser = top->hbm_wuser_o;
  h.bready = top->hbm_bready_o;
  h.arvalid = top->hbm_arvalid_o;
  h.arid = top->hbm_arid_o;
  h.araddr = top->hbm_araddr_o;
  h.arlen = top->hbm_arlen_o;
  h.arsize = top->hbm_arsize_o;
  h.arburst = top->hbm_arburst_o;
  h.rready = top->hbm_rready_o;

  apb_in_.prdata = top->apb_prdata_o;
  apb_in_.pready = top->apb_pready_o;
  apb_in_.pslverr = top->apb_pslverr_o;

  hm_in_.rd_req_ready = top->hm_rd_req_ready_o;
  hm_in_.wr_req_ready = top->hm_wr_req_ready_o;
  hm_in_.rd_cpl_valid = top->hm_rd_cpl_valid_o;
  hm_in_.rd_cpl_tag = top->hm_rd_cpl_tag_o;
  hm_in_.rd_cpl_keep = top->hm_rd_cpl_keep_o;
  hm_in_.rd_cpl_poison = top->hm_rd_cpl_poison_o;
  sig_get_words(top->hm_rd_cpl_data_o, 0, 8, hm_in_.rd_cpl_data.w.data());
  hm_in_.wr_cpl_valid = top->hm_wr_cpl_valid_o;
  hm_in_.wr_cpl_tag = top->hm_wr_cpl_tag_o;
  hm_in_.wr_cpl_error = top->hm_wr_cpl_error_o;
}

void Env::drive() {
  for (unsigned p = 0; p < kPorts; p++) {
    const AxiMasterOut& o = ports[p]->out;
    unsigned user_bits = kPortBits / 64;
    sig_set(top->acc_awvalid_i, p, 1, o.awvalid);
    sig_set(top->acc_awid_i, 4 * p, 4, o.awid);
    sig_set(top->acc_awaddr_i, 48 * p, 48, o.awaddr);
    sig_set(top->acc_awlen_i, 8 * p, 8, o.awlen);
    sig_set(top->acc_awsize_i, 3 * p, 3, o.awsize);
    sig_set(top->acc_awburst_i, 2 * p, 2, o.awburst);
    sig_set(top->acc_awlock_i, p, 1, o.awlock);
    sig_set(top->acc_awcache_i, 4 * p, 4, o.awcache);
    sig_set(top->acc_awprot_i, 3 * p, 3, o.awprot);
    sig_set(top->acc_awqos_i, 4 * p, 4, o.awqos);
    sig_set(top->acc_wvalid_i, p, 1, o.wvalid);
    sig_set_words(top->acc_wdata_i, p * kPortBits, kPortBits / 64, o.w.data.data());
    sig_set(top->acc_wstrb_i, p * (kPortBits / 8), kPortBits / 8, o.w.strb);
    sig_set(top->acc_wlast_i, p, 1, o.w.last);
    sig_set(top->acc_wuser_i, p * user_bits, user_bits, o.w.user);
    sig_set(top->acc_bready_i, p, 1, o.bready);
    sig_set(top->acc_arvalid_i, p, 1, o.arvalid);
    sig_set(top->acc_arid_i, 4 * p, 4, o.arid);
    sig_set(top->acc_araddr_i, 48 * p, 48, o.araddr);
    sig_set(top->acc_arlen_i, 8 * p, 8, o.arlen);
    sig_set(top->acc_arsize_i, 3 * p, 3, o.arsize);
    sig_set(top->acc_arburst_i, 2 * p, 2, o.arburst);
    sig_set(top->acc_arlock_i, p, 1, o.arlock);
    sig_set(top->acc_arcache_i, 4 * p, 4, o.arcache);
    sig_set(top->acc_arprot_i, 3 * p, 3, o.arprot);
    sig_set(top->acc_arqos_i, 4 * p, 4, o.arqos);
    sig_set(top->acc_rready_i, p, 1, o.rready);
  }

  const LinkOut& l = host.out;
  top->host_d2h_req_credit_i = l.req_credit;
  top->host_d2h_rsp_credit_i = l.rsp_credit;
  top->host_d2h_data_credit_i = l.data_credit;
  top->host_h2d_snp_valid_i = l.snp_valid;
  top->host_h2d_snp_op_i = l.snp_op;
  top->host_h2d_snp_tag_i = l.snp_tag;
  top->host_h2d_snp_addr_i = l.snp_addr;
  top->host_h2d_rsp_valid_i = l.rsp_valid;
  top->host_h2d_rsp_op_i = l.rsp_op;
  top->host_h2d_rsp_tag_i = l.rsp_tag;
  top->host_h2d_data_valid_i = l.data_valid;
  top->host_h2d_data_tag_i = l.data_tag;
  top->host_h2d_data_poison_i = l.data_poison;
  sig_set_words(top->host_h2d_data_data_i, 0, 8, l.data.w.data());

  const HbmOut& h = hbm.out;
  top->hbm_awready_i = h.awready;
  top->hbm_wready_i = h.wready;
  top->hbm_bvalid_i = h.bvalid;
  top->hbm_bid_i = h.bid;
  top->hbm_bresp_i = h.bresp;
  top->hbm_arready_i = h.arready && !hbm_hold_reads;
  top->hbm_rvalid_i = h.rvalid;
  top->hbm_rid_i = h.rid;
  sig_set_words(top->hbm_rdata_i, 0, 8, h.rdata.w.data());
  top->hbm_rresp_i = h.rresp;
  top->hbm_rlast_i = h.rlast;
  top->hbm_ruser_i = h.ruser;

  top->apb_psel_i = apb.out.psel;
  top->apb_penable_i = apb.out.penable;
  top->apb_pwrite_i = apb.out.pwrite;
  top->apb_paddr_i = apb.out.paddr;
  top->apb_pwdata_i = apb.out.pwdata;
  top->apb_pstrb_i = apb.out.pstrb;
  top->apb_pprot_i = 0;

  top->hm_rd_req_valid_i = hm.out.rd_req_valid;
  top->hm_rd_req_tag_i = hm.out.rd_req_tag;
  top->hm_rd_req_addr_i = hm.out.rd_req_addr;
  top->hm_wr_req_valid_i = hm.out.wr_req_valid;
  top->hm_wr_req_tag_i = hm.out.wr_req_tag;
  top->hm_wr_req_addr_i = hm.out.wr_req_addr;
  top->hm_wr_req_poison_i = hm.out.wr_req_poison;
  top->hm_wr_req_mask_i = hm.out.wr_req_mask;
  sig_set_words(top->hm_wr_req_data_i, 0, 8, hm.out.wr_req_data.w.data());
  top->hm_rd_cpl_ready_i = hm.out.rd_cpl_ready;
  top->hm_wr_cpl_ready_i = hm.out.wr_cpl_ready;
}

// CLOCK

uint64_t Env::progress() const {
  uint64_t n = host.handshakes + hbm.handshakes + apb.handshakes + hm.handshakes;
  for (auto& p : ports) n += p->handshakes;
  return n;
}

void Env::step() {
  if (hbm_hold_reads) top->hbm_arready_i = 0;
  top->clk_i = 0;
  top->eval();
  context->timeInc(1);
  sample();

  // Outputs that must be low in reset
  // The simulator models an asynchronous reset by its falling edge, so a flop whose reset net starts
  // low from a random initial state is only cleared by the first clock edge. The check starts there.
  if (in_reset_ && reset_edges_ > 0) {
    struct Named {
      const char* name;
      bool high;
    };
    const Named outputs[] = {
        {"acc_awready_o", top->acc_awready_o != 0},     {"acc_wready_o", top->acc_wready_o != 0},
        {"acc_arready_o", top->acc_arready_o != 0},     {"acc_rvalid_o", top->acc_rvalid_o != 0},
        {"acc_bvalid_o", top->acc_bvalid_o != 0},       {"host_d2h_req_valid_o", top->host_d2h_req_valid_o != 0},
        {"host_d2h_rsp_valid_o", top->host_d2h_rsp_valid_o != 0}, {"host_d2h_data_valid_o", top->host_d2h_data_valid_o != 0},
        {"host_h2d_snp_credit_o", top->host_h2d_snp_credit_o != 0}, {"host_h2d_rsp_credit_o", top->host_h2d_rsp_credit_o != 0},
        {"host_h2d_data_credit_o", top->host_h2d_data_credit_o != 0}, {"hm_rd_req_ready_o", top->hm_rd_req_ready_o != 0},
        {"hm_wr_req_ready_o", top->hm_wr_req_ready_o != 0}, {"hm_rd_cpl_valid_o", top->hm_rd_cpl_valid_o != 0},
        {"hm_wr_cpl_valid_o", top->hm_wr_cpl_valid_o != 0}, {"hbm_awvalid_o", top->hbm_awvalid_o != 0},
        {"hbm_wvalid_o", top->hbm_wvalid_o != 0},       {"hbm_arvalid_o", top->hbm_arvalid_o != 0},
        {"apb_pready_o", top->apb_pready_o != 0},       {"containment_o", top->containment_o != 0},
        {"irq_fatal_o", top->irq_fatal_o != 0},         {"irq_correctable_o", top->irq_correctable_o != 0},
        {"irq_uncorrectable_o", top->irq_uncorrectable_o != 0}};
    for (const Named& o : outputs) chk.check(!o.high, "%s is high in reset", o.name);
  }

  bool settled = !in_reset_ || reset_edges_ > 0;
  if (settled && top->containment_o && !containment_seen) {
    containment_seen = true;
    containment_cycle = chk.cycle;
    model.containment = true;
    model.containment_since = chk.cycle;
    host.containment = true;
  }
  chk.check(top->irq_fatal_o == top->containment_o, "irq_fatal_o %d and containment_o %d differ", top->irq_fatal_o,
            top->containment_o);

  if (!in_reset_) {
    for (unsigned p = 0; p < kPorts; p++) ports[p]->edge(port_in_[p]);
    if (link_tap) link_tap(link_in_);
    host.edge(link_in_);
    // The HBM model takes no read address that the design did not see taken
    HbmIn hbm_seen = hbm_in_;
    if (!top->hbm_arready_i) hbm_seen.arvalid = false;
    hbm.edge(hbm_seen);
    hm.edge(hm_in_);
  }
  apb.edge(apb_in_);

  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  chk.cycle++;
  if (in_reset_) reset_edges_++;
  drive();

  // WATCHDOG
  uint64_t now = progress();
  bool busy = !apb.idle() || !hm.idle() || !host.quiet() || hbm.in_flight();
  for (auto& p : ports) busy |= !p->idle();
  if (now != last_progress_ || !busy) {
    last_progress_ = now;
    last_progress_cycle_ = chk.cycle;
  } else if (chk.cycle - last_progress_cycle_ > watchdog) {
    chk.error("watchdog: no handshake on any port for %llu cycles with work outstanding", (unsigned long long)watchdog);
    for (auto& p : ports) {
      if (p->idle()) continue;
      chk.info("port %u: %zu reads and %zu writes outstanding", p->port(), p->reads_in_flight(), p->writes_in_flight());
      for (const AxiTxnPtr& t : p->outstanding())
        chk.debug("port %u %s ID %u addr 0x%llx len %u size %u burst %u: address at %llu, %zu R beats, %u W beats", p->port(),
                  t->write ? "write" : "read", t->id, (unsigned long long)t->addr, t->len, t->size, t->burst,
                  (unsigned long long)t->t_addr, t->write ? 0 : t->beats.size(), t->wbeats_sent);
    }
    host.describe();
    chk.debug("HBM: %zu transactions in flight", hbm.in_flight());
    last_progress_cycle_ = chk.cycle;
    watchdog_fired = true;
    if (watchdog_stops) chk.errors = std::max(chk.errors, chk.max_errors);
  }
}

void Env::cycles(uint64_t n) {
  for (uint64_t i = 0; i < n && !chk.stop(); i++) step();
}

bool Env::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = chk.cycle + limit;
  while (!done()) {
    if (chk.stop()) return false;
    if (chk.cycle >= end || chk.cycle >= opt.max_cycles) {
      chk.error("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
      return false;
    }
    step();
  }
  return true;
}

// RESET AND START

void Env::reset_assert() {
  top->rst_ni = 0;
  in_reset_ = true;
  reset_edges_ = 0;
  for (auto& p : ports) p->reset();
  host.reset();
  hbm.reset();
  hm.reset();
  apb.reset();
  line_users_.clear();
  reserved_.clear();
  axi_write_lines_.clear();
  drive();
}

void Env::reset_release() {
  top->rst_ni = 1;
  in_reset_ = false;
}

uint32_t Env::apb_read(uint32_t addr, bool* error) {
  uint32_t value = 0;
  bool done = false, slverr = false;
  apb.read(addr, [&](uint32_t data, bool err) {
    value = data;
    slverr = err;
    done = true;
  });
  wait_for([&] { return done || apb.idle(); }, 5000, "an APB read");
  if (error) *error = slverr;
  return value;
}

void Env::apb_write(uint32_t addr, uint32_t data) {
  apb.write(addr, data);
  wait_for([&] { return apb.idle(); }, 5000, "an APB write");
}

bool Env::start(bool program) {
  reset_assert();
  cycles(8);
  reset_release();
  uint64_t released = chk.cycle;
  uint32_t status = 0;
  bool ok = wait_for(
      [&] {
        status = apb_read(reg::kStatus);
        return (status & reg::kStatusInitDone) != 0 || chk.stop();
      },
      400, "STATUS.INIT_DONE");
  if (!ok) return false;
  chk.check(chk.cycle - released <= 200 + 8, "STATUS.INIT_DONE seen %llu cycles after reset release, limit 200",
            (unsigned long long)(chk.cycle - released));
  chk.check(apb_read(reg::kId) == HDC_ID_VALUE, "ID register does not read 0x%08x", HDC_ID_VALUE);
  uint32_t build_word = apb_read(reg::kBuild);
  chk.check(build_word == reg::kBuildValue, "BUILD reads 0x%08x, expected 0x%08x", build_word, reg::kBuildValue);
  if (program) {
    apb_write(reg::kDevmemBaseLo, uint32_t(kDevmemBase));
    apb_write(reg::kDevmemBaseHi, uint32_t(kDevmemBase >> 32));
    apb_write(reg::kDevmemSizeLo, uint32_t(kDevmemSize));
    apb_write(reg::kDevmemSizeHi, uint32_t(kDevmemSize >> 32));
    apb_write(reg::kBiasTableBaseLo, uint32_t(kBiasTableBase));
    apb_write(reg::kBiasTableBaseHi, uint32_t(kBiasTableBase >> 32));
    chk.check(apb_read(reg::kDevmemSizeLo) == uint32_t(kDevmemSize), "DEVMEM_SIZE_LO does not read back");
  }
  return !chk.stop();
}

bool Env::quiesce(uint64_t limit) {
  return wait_for(
      [&] {
        for (auto& p : ports)
          if (!p->idle()) return false;
        return hm.idle() && host.quiet() && hbm.in_flight() == 0;
      },
      limit, "every port to go idle");
}

// TRAFFIC

std::vector<uint64_t> Env::lines_of(const AxiTxn& t) const {
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < t.beat_count(); n++) {
    uint64_t line = beat_addr(t, n) >> kLineShift;
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  return lines;
}

// An accelerator write and a host write of one line are performed in a free order, so a
// write waits while a host write of any of its lines is queued or open.
bool Env::may_issue(unsigned port, const AxiTxn& t) {
  std::vector<uint64_t> lines = lines_of(t);
  if (hold_writes_behind_host_writes && t.write && !hm.idle())
    for (uint64_t line : lines)
      if (hm.write_pending(line, kHmTest)) return false;
  if (!serialize_conflicts) {
    if (t.write)
      for (uint64_t line : lines) axi_write_lines_[line]++;
    return true;
  }
  for (uint64_t line : lines) {
    auto it = line_users_.find(line);
    if (it == line_users_.end()) continue;
    for (auto& [other, use] : it->second)
      if (use.first != port && (use.second || t.write)) return false;
  }
  for (uint64_t line : lines) line_users_[line][&t] = {port, t.write};
  reserved_[&t] = lines;
  if (t.write)
    for (uint64_t line : lines) axi_write_lines_[line]++;
  return true;
}

bool Env::host_write_allowed(uint64_t line) const { return !axi_write_lines_.count(line) && host.may_access(line); }

unsigned Env::device_writes_in_flight(uint64_t line) const {
  auto it = axi_write_lines_.find(line);
  return it == axi_write_lines_.end() ? 0 : it->second;
}

// The write-back of a host-bias line that the host took back leaves the host's
// record clean while it waits for its handshake, and a read accepted before it
// returns the line as device memory still holds it.
bool Env::host_read_allowed(uint64_t line) const {
  if (model.home(line) != kHostBiasDevice) return true;
  const HostLine* r = host.record(line);
  if (hm.write_pending(line, kHmWriteBack)) return false;
  return !r || (r->state <= 1 && !r->busy && !r->snooped && !r->dirty);
}

AxiTxnPtr Env::read(unsigned port, unsigned id, uint64_t addr, unsigned len, unsigned size, AxiBurst burst, unsigned cache) {
  auto t = std::make_shared<AxiTxn>();
  t->write = false;
  t->id = id;
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->cache = cache;
  ports[port]->push(t);
  return t;
}

AxiTxnPtr Env::write(unsigned port, unsigned id, uint64_t addr, unsigned len, unsigned size, AxiBurst burst, double poison,
                     bool full_strobes) {
  auto t = std::make_shared<AxiTxn>();
  t->write = true;
  t->id = id;
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  unsigned bus = kPortBits / 8;
  for (unsigned n = 0; n <= len; n++) {
    Beat b;
    for (auto& w : b.data) w = rng.next();
    unsigned lo, hi;
    beat_lanes(*t, n, bus, lo, hi);
    for (unsigned l = lo; l <= hi; l++)
      if (full_strobes || rng.chance(0.7)) b.strb |= uint64_t(1) << l;
    if (poison > 0 && rng.chance(poison)) b.user = uint8_t(1u << (lo / 8));
    t->beats.push_back(b);
  }
  ports[port]->push(t);
  return t;
}

AxiTxnPtr Env::random_burst(unsigned port, bool is_write, const std::vector<uint64_t>& lines, double poison) {
  unsigned max_size = kLarge ? 6 : 5;
  AxiBurst burst = AxiBurst(rng.below(10) < 6 ? kIncr : rng.below(2) ? kWrap : kFixed);
  unsigned size = rng.below(4) ? max_size : unsigned(rng.below(max_size + 1));
  unsigned bytes = 1u << size;
  unsigned len;
  uint64_t line = lines[rng.below(lines.size())];
  uint64_t addr = (line << kLineShift) + rng.below(64);
  if (burst == kWrap) {
    static const unsigned lens[] = {1, 3, 7, 15};
    len = lens[rng.below(4)];
    addr &= ~uint64_t(bytes - 1);
  } else if (burst == kFixed) {
    len = unsigned(rng.below(4));
  } else {
    len = unsigned(rng.chance(0.2) ? rng.below(16) : rng.below(4));
    if (rng.chance(0.5)) addr &= ~uint64_t(bytes - 1);
    uint64_t end = (addr & ~uint64_t(bytes - 1)) + uint64_t(bytes) * (len + 1) - 1;
    while ((end >> 12) != (addr >> 12) && len > 0) {
      len--;
      end -= bytes;
    }
  }
  unsigned id = unsigned(rng.below(16));
  if (is_write) return write(port, id, addr, len, size, burst, poison, rng.chance(0.6));
  unsigned cache = rng.chance(0.15) ? unsigned(rng.below(4)) : 0xf;
  return read(port, id, addr, len, size, burst, cache);
}

// DRAIN
// A test ends by emptying the cache and comparing the image of every touched
// line in host memory and HBM with the reference model.

bool Env::drain() { return opt.eviction_drain ? drain_by_eviction() : drain_by_flush(); }

bool Env::drain_by_flush() {
  if (!quiesce()) return false;
  const std::set<uint64_t> lines = model.touched();

  // A command that the test left running finishes first, and its DONE is cleared
  const uint64_t limit = 400000;
  auto maint_idle = [&] {
    if (chk.cycle % 16) return false;
    return (apb_read(reg::kMaintStatus) & reg::kMaintBusy) == 0;
  };
  if (!wait_for(maint_idle, limit, "a running maintenance command")) return false;
  apb_write(reg::kMaintStatus, reg::kMaintDone);
  chk.check((apb_read(reg::kMaintStatus) & reg::kMaintDone) == 0, "MAINT_STATUS.DONE does not clear");

  // RANGES OF TOUCHED LINES
  // Touched lines closer than kRangeGap are joined into one range, because a
  // command costs about as much as that many lines passed. Where the ranges
  // pass more lines than the whole cache has ways, one whole-cache flush is
  // cheaper. Only touched lines can be cached, so either empties the cache.
  constexpr uint64_t kRangeGap = 64;
  struct Range {
    uint64_t first, end;
  };
  std::vector<Range> ranges;
  for (uint64_t line : lines) {
    if (!ranges.empty() && line - ranges.back().end < kRangeGap)
      ranges.back().end = line + 1;
    else
      ranges.push_back({line, line + 1});
  }
  uint64_t passes = 0;
  for (const Range& r : ranges) passes += r.end - r.first + kRangeGap;
  const bool whole = passes >= uint64_t(build.sets()) * build.ways;

  auto run = [&](uint32_t cmd, const char* what) {
    apb_write(reg::kMaintCmd, cmd);
    if (!wait_for(maint_idle, limit, what)) return false;
    uint32_t status = apb_read(reg::kMaintStatus);
    chk.check(status & reg::kMaintDone, "MAINT_STATUS 0x%08x after %s: BUSY fell without DONE", status, what);
    apb_write(reg::kMaintStatus, reg::kMaintDone);
    return !chk.stop();
  };
  uint64_t started = chk.cycle;
  if (whole) {
    chk.info("drain: whole-cache flush, %zu touched lines", lines.size());
    if (!run(reg::kMaintWhole, "a whole-cache flush")) return false;
  } else {
    chk.info("drain: %zu range flushes over %llu lines, %zu touched lines", ranges.size(),
             (unsigned long long)(passes - kRangeGap * ranges.size()), lines.size());
    for (const Range& r : ranges) {
      uint64_t base = r.first << kLineShift, size = (r.end - r.first) << kLineShift;
      apb_write(reg::kMaintBaseLo, uint32_t(base));
      apb_write(reg::kMaintBaseHi, uint32_t(base >> 32));
      apb_write(reg::kMaintSizeLo, uint32_t(size));
      apb_write(reg::kMaintSizeHi, uint32_t(size >> 32));
      if (!run(0, "a range flush")) return false;
    }
  }
  chk.info("drain: flush took %llu cycles", (unsigned long long)(chk.cycle - started));
  if (!quiesce()) return false;
  return compare_images(lines, true);
}

bool Env::drain_by_eviction() {
  if (!quiesce()) return false;

  // Every set that holds a touched line gets twice its ways of fresh host
  // memory lines, so every victim leaves through the host or HBM. Each set has
  // one miss at a time, because the replacement order of overlapping misses to
  // one set is not specified and can leave a line in place. The drain's own
  // lines stay cached, so only lines touched before it are checked for ownership.
  const std::set<uint64_t> lines = model.touched();
  std::set<uint64_t> sets;
  for (uint64_t line : lines) sets.insert(build.set_of(line));
  chk.info("drain: %zu touched lines in %zu sets", lines.size(), sets.size());

  // EVICTION READS
  // A set's next read is queued from the completion of its previous one, once
  // the model has checked it, so the sets run side by side with no barrier
  // between rounds. A set keeps its port, and each port cycles through its IDs.
  struct Chain {
    uint64_t set;
    unsigned port;
    unsigned reads;
    AxiTxnPtr open;
  };
  std::vector<Chain> chains;
  for (uint64_t set : sets) chains.push_back({set, unsigned(chains.size() % kPorts), 0, nullptr});
  const uint64_t stride = build.sets();
  const unsigned per_set = 2 * build.ways;
  const uint64_t limit = 100000 + 64 * sets.size();  // from the queueing of a read to its completion
  std::array<unsigned, kPorts> next_id{};
  std::map<const AxiTxn*, size_t> chain_of;
  size_t finished = 0;
  auto issue = [&](size_t n) {
    Chain& c = chains[n];
    uint64_t line = (kDrainBase >> kLineShift) + c.set + c.reads * stride;
    unsigned id = next_id[c.port];
    next_id[c.port] = (id + 1) % 16;
    c.open = read(c.port, id, line << kLineShift, 0, kLarge ? 6 : 5, kIncr, 0xf);
    c.reads++;
    chain_of[c.open.get()] = n;
  };

  // The next read is queued inside the port's edge, so the port drives it in that cycle
  read_done_hook_ = [&](const AxiTxn& t) {
    auto it = chain_of.find(&t);
    if (it == chain_of.end()) return;
    size_t n = it->second;
    chain_of.erase(it);
    chains[n].open = nullptr;
    if (chains[n].reads < per_set)
      issue(n);
    else
      finished++;
  };
  struct DrainGuard {
    std::function<void(const AxiTxn&)>& hook;
    double& go_e;
    double saved;
    ~DrainGuard() {
      hook = nullptr;
      go_e = saved;
    }
  } guard{read_done_hook_, host.knobs.go_e_for_shared, host.knobs.go_e_for_shared};

  // The host grants the drain's reads GO-S, whatever the test chose. An E line
  // needs a clean-evict notice when a later read of its set evicts it, and the
  // notices, each held for the host's answer, would then pace the drain.
  host.knobs.go_e_for_shared = 0;

  for (size_t n = 0; n < chains.size(); n++) issue(n);
  while (finished < chains.size()) {
    if (chk.stop()) return false;
    for (const Chain& c : chains) {
      if (!c.open || chk.cycle - c.open->t_queued < limit) continue;
      chk.error("timed out after %llu cycles waiting for eviction read %u of set %llu", (unsigned long long)limit, c.reads,
                (unsigned long long)c.set);
      return false;
    }
    if (chk.cycle >= opt.max_cycles) {
      chk.error("timed out at %llu cycles waiting for the drain's eviction reads", (unsigned long long)opt.max_cycles);
      return false;
    }
    step();
  }
  read_done_hook_ = nullptr;
  if (!quiesce(limit)) return false;

  return compare_images(lines, false);
}

bool Env::compare_images(const std::set<uint64_t>& lines, bool cache_empty) {
  // WRITE-BACKS AND IMAGES
  cycles(200);
  if (!quiesce()) return false;
  double snoop_rate = host.knobs.snoop_rate;
  host.knobs.snoop_rate = 0;
  host.flush_write_backs();
  if (!quiesce()) return false;
  host.knobs.snoop_rate = snoop_rate;
  host.check_invariants([this](uint64_t line) { return model.home(line) == kDeviceBias; });

  // After the flush drain the device holds no line the host granted it.
  // The eviction drain leaves its own reads cached, so it checks touched lines only.
  unsigned owned = 0;
  std::vector<uint64_t> held = cache_empty ? host.owned_lines() : std::vector<uint64_t>(lines.begin(), lines.end());
  for (uint64_t line : held)
    if (host.device_owns(line) && ++owned <= 4) chk.error("line 0x%llx is still owned by the device after the drain", (unsigned long long)line);
  if (owned > 4) chk.error("%u lines in all are still owned by the device after the drain", owned);
  unsigned wrong = model.check_images();
  chk.info("drain: %llu line images compared", (unsigned long long)model.images_checked);
  return wrong == 0 && owned == 0;
}

void Env::print_figure(const char* name, double value, const char* unit, const char* target) {
  printf("FIGURE %-48s %10.3f %-8s target %s\n", name, value, unit, target);
}

bool Env::finish() {
  bool pass = chk.errors == 0;
  printf("%s %s seed %llu, %llu cycles, %u errors, %llu reads and %llu writes checked\n", pass ? "PASS" : "FAIL", opt.test.c_str(),
         (unsigned long long)opt.seed, (unsigned long long)chk.cycle, chk.errors, (unsigned long long)model.reads_checked,
         (unsigned long long)model.writes_done);
  return pass;
}

}  // namespace hdc

// MAIN

int main(int argc, char** argv) {
  // Line buffering keeps the log of a run that the test timeout kills
  setvbuf(stdout, nullptr, _IOLBF, 0);
  hdc::Options options;
  std::vector<const char*> rest;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--seed") && i + 1 < argc)
      options.seed = strtoull(argv[++i], nullptr, 0);
    else if (!strcmp(argv[i], "--verbose"))
      options.verbose = true;
    else if (!strcmp(argv[i], "--eviction-drain"))
      options.eviction_drain = true;
    else if (!strcmp(argv[i], "--list")) {
      for (auto& t : hdc::test_table()) printf("%s\n", t.name);
      return 0;
    } else if (argv[i][0] != '-' && argv[i][0] != '+')
      options.test = argv[i];
  }
  const hdc::TestEntry* entry = nullptr;
  for (auto& t : hdc::test_table())
    if (options.test == t.name) entry = &t;
  if (!entry) {
    fprintf(stderr, "no test named '%s' (use --list)\n", options.test.c_str());
    return 2;
  }
  options.argc = argc;
  options.argv = argv;
  hdc::Env env(options);
  bool pass = entry->fn(env) && env.chk.errors == 0;
  if (!env.finish()) pass = false;
  return pass ? 0 : 1;
}
