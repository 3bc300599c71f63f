#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vtb_ingress.h"
#include "bank_model.h"
#include "hdc_axi.h"
#include "hdc_check.h"
#include "hdc_ram_hook.h"
#include "hdc_types.h"
#include "ingress_model.h"
#include "verilated.h"

using namespace hdc;

namespace {

#ifdef HDC_BUILD_SMALL
constexpr unsigned kPorts = 2, kBanks = 2, kDataBits = 256;
constexpr const char* kBuildName = "small";
#else
constexpr unsigned kPorts = 4, kBanks = 8, kDataBits = 512;
constexpr const char* kBuildName = "large";
#endif
constexpr unsigned kBusBytes = kDataBits / 8;
constexpr unsigned kDataWords = kDataBits / 64;
constexpr unsigned kUserBits = kDataBits / 64;
constexpr unsigned kIds = 16;
constexpr unsigned kLineAddrBits = 42;
constexpr uint64_t kRegionBytes = 8192;  // per port, two pages
constexpr uint64_t kWatchdogCycles = 4000;

constexpr unsigned kRdSlots = 64, kWrSlots = 32;
constexpr unsigned kPageAddrBits = 36;

enum ErrSrc { kSrcRob = 2, kSrcWlb = 3 };
enum ErrCls { kCorrectable = 0, kUncorrectable = 1, kPoisonIn = 3 };

uint64_t page_of_line(uint64_t line) { return line >> 6; }

struct ErrEvent {
  unsigned port, cls, src;
  uint64_t line;
};

uint64_t region_base(unsigned port) { return (uint64_t(0x5a3) << 32) | (uint64_t(port + 1) << 20); }

// TESTBENCH
class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed), model(chk, kPorts, kBusBytes) {
    top = std::make_unique<Vtb_ingress>();
    for (unsigned p = 0; p < kPorts; p++) masters.push_back(make_master(p));
    for (unsigned b = 0; b < kBanks; b++) {
      banks.push_back(std::make_unique<BankModel>(chk, rng, b, memory));
      BankModel& bank = *banks.back();
      bank.on_req = [this](const BankReq& req) {
        if (!req.write) model.bank_read(req.port, req.line, req.alloc);
        if (req.write) partial_of[{req.port, req.wslot}] = req.partial;
        arrival[{req.port, req.line, req.write}] = chk.cycle;
        last_req = req;
      };
      bank.on_wdata = [this](const BankReq& req, LineMask mask, const Line& data, bool poison) {
        model.bank_write(req.port, req.line, req.partial, mask, data, poison);
      };
      bank.on_write_done = [this](const BankReq& req) { model.bank_write_done(req.port, req.line); };
    }
  }

  ~Bench() { top->final(); }

  // A new master after a reset, because AxiMaster::reset() keeps the ID of a
  // line that was part way through its beats
  std::unique_ptr<AxiMaster> make_master(unsigned p) {
    auto master = std::make_unique<AxiMaster>(chk, rng, p, kBusBytes, kIds);
    master->on_addr = [this, p](const AxiTxnPtr& txn) {
      model.on_addr(txn);
      expect_poison(*txn, p);
    };
    master->on_done = [this](const AxiTxnPtr& txn) { model.on_done(txn, contain); };
    return master;
  }

  // CLOCK
  void cycle() {
    top->clk_i = 0;
    top->eval();
    sample();
    if (!top->enable_i || !top->rst_ni) {
      for (unsigned p = 0; p < kPorts; p++) {
        if (slave[p].awready || slave[p].wready || slave[p].arready)
          chk.error("port %u: a ready is high while the port is disabled", p);
      }
    }
    if (enable_rise_pending && top->enable_i && top->rst_ni) {
      enable_rise_cycle = chk.cycle;
      enable_rise_pending = false;
      for (unsigned p = 0; p < kPorts; p++)
        first_cycle_accepts += (masters[p]->out.arvalid && slave[p].arready) + (masters[p]->out.awvalid && slave[p].awready);
    }
    if (getenv("INGRESS_TRACE")) {
      for (unsigned b = 0; b < kBanks; b++)
        if (bank_in[b].req_valid || banks[b]->out.rsp_valid || bank_in[b].wdata_valid || banks[b]->out.pull_valid)
          printf("TRACE %llu bank %u req %d/%d w%d line %llx rsp %d/%d w%d slot %u pull %d/%d wdata %d\n",
                 (unsigned long long)chk.cycle, b, bank_in[b].req_valid, banks[b]->out.req_ready, bank_in[b].req.write,
                 (unsigned long long)bank_in[b].req.line, banks[b]->out.rsp_valid, bank_in[b].rsp_ready,
                 banks[b]->out.rsp.write, banks[b]->out.rsp.slot, banks[b]->out.pull_valid, bank_in[b].pull_ready,
                 bank_in[b].wdata_valid);
      for (unsigned p = 0; p < kPorts; p++)
        if (slave[p].rvalid || slave[p].bvalid)
          printf("TRACE %llu port %u r %d id %u last %d b %d id %u\n", (unsigned long long)chk.cycle, p, slave[p].rvalid,
                 slave[p].rid, slave[p].r.last, slave[p].bvalid, slave[p].bid);
    }
    if (top->rst_ni && top->enable_i) check_issued();
    top->clk_i = 1;
    top->eval();
    if (top->rst_ni) {
      // A frozen R channel has RREADY low at the pins, so no beat is taken
      for (unsigned p = 0; p < kPorts; p++) {
        AxiSlaveOut seen = slave[p];
        if (!rready_pin[p]) seen.rvalid = false;
        masters[p]->edge(seen);
      }
      for (unsigned b = 0; b < kBanks; b++) banks[b]->edge(bank_in[b]);
      collect_errors();
    }
    drive();
    chk.cycle++;
    watchdog();
  }

  void sample() {
    for (unsigned p = 0; p < kPorts; p++) {
      AxiSlaveOut& s = slave[p];
      s.awready = sig_get(top->awready_o, p, 1);
      s.wready = sig_get(top->wready_o, p, 1);
      s.bvalid = sig_get(top->bvalid_o, p, 1);
      s.bid = unsigned(sig_get(top->bid_o, p * 4, 4));
      s.bresp = unsigned(sig_get(top->bresp_o, p * 2, 2));
      s.arready = sig_get(top->arready_o, p, 1);
      s.rvalid = sig_get(top->rvalid_o, p, 1);
      s.rid = unsigned(sig_get(top->rid_o, p * 4, 4));
      s.r = Beat();
      sig_get_words(top->rdata_o, p * kDataBits, kDataWords, s.r.data.data());
      s.r.resp = uint8_t(sig_get(top->rresp_o, p * 2, 2));
      s.r.last = sig_get(top->rlast_o, p, 1);
      s.r.user = uint8_t(sig_get(top->ruser_o, p * kUserBits, kUserBits));
    }
    for (unsigned b = 0; b < kBanks; b++) {
      BankModel::In& in = bank_in[b];
      in.req_valid = sig_get(top->bank_req_valid_o, b, 1);
      in.req.port = unsigned(sig_get(top->bank_req_port_o, b * 2, 2));
      in.req.id = unsigned(sig_get(top->bank_req_id_o, b * 4, 4));
      in.req.rob = unsigned(sig_get(top->bank_req_rob_o, b * 6, 6));
      in.req.wslot = unsigned(sig_get(top->bank_req_wslot_o, b * 5, 5));
      in.req.write = sig_get(top->bank_req_write_o, b, 1);
      in.req.alloc = sig_get(top->bank_req_alloc_o, b, 1);
      in.req.partial = sig_get(top->bank_req_partial_o, b, 1);
      in.req.line = sig_get(top->bank_req_addr_o, b * kLineAddrBits, kLineAddrBits);
      in.rsp_ready = sig_get(top->bank_rsp_ready_o, b, 1);
      in.pull_ready = sig_get(top->bank_pull_ready_o, b, 1);
      in.wdata_valid = sig_get(top->bank_wdata_valid_o, b, 1);
      in.wdata_bank = unsigned(sig_get(top->bank_wdata_bank_o, b * 3, 3));
      in.wdata_lb = unsigned(sig_get(top->bank_wdata_lb_o, b * 3, 3));
      in.wdata_poison = sig_get(top->bank_wdata_poison_o, b, 1);
      in.wdata_mask = sig_get(top->bank_wdata_mask_o, b * 64, 64);
      sig_get_words(top->bank_wdata_data_o, b * 512, 8, in.wdata.w.data());
      // Responses are arbitrated round robin per port, so a bank waits for fewer turns than there are banks
      rsp_wait[b] = (banks[b]->out.rsp_valid && !in.rsp_ready) ? rsp_wait[b] + 1 : 0;
      if (rsp_wait[b] >= kBanks) chk.error("bank %u: response waited %u cycles for the crossbar", b, rsp_wait[b]);
      if (in.req_valid && (in.req.line & (kBanks - 1)) != b)
        chk.error("bank %u: got line 0x%llx of bank %llu", b, (unsigned long long)in.req.line,
                  (unsigned long long)(in.req.line & (kBanks - 1)));
    }
    for (unsigned p = 0; p < kPorts; p++) {
      if (sig_get(top->port_req_valid_o, p, 1) && first_req_cycle == 0) first_req_cycle = chk.cycle;
      if (sig_get(top->port_rsp_valid_o, p, 1) && first_port_rsp_cycle == 0) first_port_rsp_cycle = chk.cycle;
    }
    for (unsigned b = 0; b < kBanks; b++) {
      if (bank_in[b].req_valid && first_bank_req_cycle == 0) first_bank_req_cycle = chk.cycle;
      if (banks[b]->out.rsp_valid && first_bank_rsp_cycle == 0) first_bank_rsp_cycle = chk.cycle;
    }
  }

  void drive() {
    for (unsigned p = 0; p < kPorts; p++) {
      const AxiMasterOut& m = masters[p]->out;
      sig_set(top->awvalid_i, p, 1, m.awvalid);
      sig_set(top->awid_i, p * 4, 4, m.awid);
      sig_set(top->awaddr_i, p * 48, 48, m.awaddr);
      sig_set(top->awlen_i, p * 8, 8, m.awlen);
      sig_set(top->awsize_i, p * 3, 3, m.awsize);
      sig_set(top->awburst_i, p * 2, 2, m.awburst);
      sig_set(top->awcache_i, p * 4, 4, m.awcache);
      sig_set(top->awlock_i, p, 1, lock_bits >> p & 1);
      sig_set(top->wvalid_i, p, 1, m.wvalid);
      sig_set_words(top->wdata_i, p * kDataBits, kDataWords, m.w.data.data());
      sig_set(top->wstrb_i, p * kBusBytes, kBusBytes, m.w.strb);
      sig_set(top->wlast_i, p, 1, m.w.last);
      sig_set(top->wuser_i, p * kUserBits, kUserBits, m.w.user);
      sig_set(top->bready_i, p, 1, m.bready);
      sig_set(top->arvalid_i, p, 1, m.arvalid);
      sig_set(top->arid_i, p * 4, 4, m.arid);
      sig_set(top->araddr_i, p * 48, 48, m.araddr);
      sig_set(top->arlen_i, p * 8, 8, m.arlen);
      sig_set(top->arsize_i, p * 3, 3, m.arsize);
      sig_set(top->arburst_i, p * 2, 2, m.arburst);
      sig_set(top->arcache_i, p * 4, 4, m.arcache);
      sig_set(top->arlock_i, p, 1, lock_bits >> p & 1);
      rready_pin[p] = m.rready && !r_frozen;
      sig_set(top->rready_i, p, 1, rready_pin[p]);
    }
    for (unsigned b = 0; b < kBanks; b++) {
      const BankModel::Out& o = banks[b]->out;
      sig_set(top->bank_req_ready_i, b, 1, o.req_ready);
      sig_set(top->bank_rsp_valid_i, b, 1, o.rsp_valid);
      sig_set(top->bank_rsp_port_i, b * 2, 2, o.rsp.port);
      sig_set(top->bank_rsp_write_i, b, 1, o.rsp.write);
      sig_set(top->bank_rsp_slot_i, b * 6, 6, o.rsp.slot);
      sig_set(top->bank_rsp_poison_i, b, 1, o.rsp.poison);
      sig_set_words(top->bank_rsp_data_i, b * 512, 8, o.rsp.data.w.data());
      sig_set(top->bank_pull_valid_i, b, 1, o.pull_valid);
      sig_set(top->bank_pull_port_i, b * 2, 2, o.pull.port);
      sig_set(top->bank_pull_wslot_i, b * 5, 5, o.pull.wslot);
      sig_set(top->bank_pull_lb_i, b * 3, 3, o.pull.lb);
    }
  }

  // POISONED WRITES
  // One event per line of a burst that has a WUSER bit on any of its beats. The two visits of
  // a WRAP burst to its first line are one line.
  void expect_poison(const AxiTxn& txn, unsigned port) {
    if (!txn.write) return;
    std::set<uint64_t> lines;
    for (const LineOp& op : split_burst(txn, kBusBytes))
      if (op.poison) lines.insert(op.line);
    for (uint64_t line : lines) poison_expected[{port, line}]++;
  }

  void check_poison_events() {
    for (auto& [key, count] : poison_expected)
      if (count)
        chk.error("port %u line 0x%llx: %u poisoned-write events missing", key.first, (unsigned long long)key.second,
                  count);
  }

  // ISSUED OPERATIONS AND HOLD
  // The busy bitmaps show the line operations on the page driven on hold_page_i, from the
  // third cycle of that page on. A line operation a bank holds (request taken, response not
  // yet handed back) on that page must show, and no other may. While the hold is up, a bank
  // may only receive a line of the held page that was in the snapshot the flip sequencer
  // takes kHoldSettle cycles after the hold rises.
  static constexpr unsigned kHoldSettle = 3;
  using SlotKey = std::tuple<bool, unsigned, unsigned>;

  bool busy_bit(bool write, unsigned port, unsigned slot) const {
    return write ? sig_get(top->wr_busy_o, port * kWrSlots + slot, 1) : sig_get(top->rd_busy_o, port * kRdSlots + slot, 1);
  }

  void take_snapshot() {
    hold_snapshot.clear();
    for (unsigned p = 0; p < kPorts; p++) {
      for (unsigned slot = 0; slot < kRdSlots; slot++)
        if (busy_bit(false, p, slot)) hold_snapshot.insert({false, p, slot});
      for (unsigned slot = 0; slot < kWrSlots; slot++)
        if (busy_bit(true, p, slot)) hold_snapshot.insert({true, p, slot});
    }
    for (const SlotKey& key : settle_arrivals) {
      auto& [write, port, slot] = key;
      if (issued.count(key) && !hold_snapshot.count(key))
        chk.error("port %u: %s slot %u of the held page reached a bank before the snapshot but is not in it", port,
                  write ? "write" : "read", slot);
    }
    settle_arrivals.clear();
    snapshot_taken = true;
  }

  void check_issued() {
    bool exact = chk.cycle > pin_page_cycle + 1;
    if (hold_on && !snapshot_taken && chk.cycle >= hold_rise + kHoldSettle) take_snapshot();
    for (unsigned b = 0; b < kBanks; b++) {
      const BankModel::In& in = bank_in[b];
      if (in.req_valid && banks[b]->out.req_ready) {
        unsigned slot = in.req.write ? in.req.wslot : in.req.rob;
        SlotKey key{in.req.write, in.req.port, slot};
        issued[key] = {in.req.line, chk.cycle};
        if (claimed.count(key) && page_of_line(in.req.line) != pin_page)
          chk.error("port %u: %s slot %u was busy for page 0x%llx but carries line 0x%llx", in.req.port,
                    in.req.write ? "write" : "read", slot, (unsigned long long)pin_page, (unsigned long long)in.req.line);
        if (hold_on && page_of_line(in.req.line) == hold_page) {
          held_page_reqs++;
          if (!snapshot_taken)
            settle_arrivals.insert(key);
          else if (!hold_snapshot.count(key))
            chk.error("port %u: %s of line 0x%llx reached bank %u while its page was held", in.req.port,
                      in.req.write ? "write" : "read", (unsigned long long)in.req.line, b);
        }
        if (!hold_on && page_of_line(in.req.line) == hold_page && chk.cycle - hold_released < 64) released_reqs++;
      }
      if (banks[b]->out.rsp_valid && in.rsp_ready) {
        const BankRsp& rsp = banks[b]->out.rsp;
        issued.erase({rsp.write, rsp.port, rsp.slot});
        hold_snapshot.erase({rsp.write, rsp.port, rsp.slot});
      }
    }
    // A snapshot slot whose data or completion is back in the ingress is done
    for (auto it = hold_snapshot.begin(); it != hold_snapshot.end();) {
      auto& [write, port, slot] = *it;
      it = busy_bit(write, port, slot) ? std::next(it) : hold_snapshot.erase(it);
    }
    for (auto it = claimed.begin(); it != claimed.end();) {
      auto& [write, port, slot] = *it;
      it = busy_bit(write, port, slot) ? std::next(it) : claimed.erase(it);
    }
    if (!exact) return;
    for (auto& [key, held] : issued) {
      auto& [write, port, slot] = key;
      bool on_page = page_of_line(held.first) == pin_page;
      bool busy = busy_bit(write, port, slot);
      if (on_page && !busy && held.second < chk.cycle)
        chk.error("port %u: %s slot %u of the hold page is held by a bank but not busy", port, write ? "write" : "read",
                  slot);
      if (!on_page && busy)
        chk.error("port %u: %s slot %u is busy but its line 0x%llx is not on the hold page", port,
                  write ? "write" : "read", slot, (unsigned long long)held.first);
      if (on_page) drain_seen++;
      if (!on_page) other_page_seen++;
    }
    for (unsigned p = 0; p < kPorts; p++) {
      for (unsigned slot = 0; slot < kRdSlots; slot++)
        if (busy_bit(false, p, slot) && !issued.count({false, p, slot})) claimed.insert({false, p, slot});
      for (unsigned slot = 0; slot < kWrSlots; slot++)
        if (busy_bit(true, p, slot) && !issued.count({true, p, slot})) claimed.insert({true, p, slot});
    }
  }

  void check_busy_clear() {
    for (unsigned p = 0; p < kPorts; p++) {
      for (unsigned slot = 0; slot < kRdSlots; slot++)
        if (busy_bit(false, p, slot)) chk.error("port %u: read slot %u busy while idle", p, slot);
      for (unsigned slot = 0; slot < kWrSlots; slot++)
        if (busy_bit(true, p, slot)) chk.error("port %u: write slot %u busy while idle", p, slot);
    }
  }

  void set_pin_page(uint64_t page) {
    if (page == pin_page) return;
    sig_set(top->hold_page_i, 0, kPageAddrBits, page);
    pin_page = page;
    pin_page_cycle = chk.cycle;
    claimed.clear();
  }

  void set_hold(bool on, uint64_t page) {
    top->hold_valid_i = on;
    set_pin_page(page);
    if (on) {
      hold_page = page;
      hold_rise = chk.cycle;
      hold_snapshot.clear();
      settle_arrivals.clear();
      snapshot_taken = false;
    } else {
      hold_released = chk.cycle;
    }
    hold_on = on;
  }

  void collect_errors() {
    for (unsigned p = 0; p < kPorts; p++) {
      if (!sig_get(top->err_valid_o, p, 1)) continue;
      ErrEvent event{p, unsigned(sig_get(top->err_cls_o, p * 2, 2)), unsigned(sig_get(top->err_src_o, p * 4, 4)),
                     sig_get(top->err_addr_o, p * kLineAddrBits, kLineAddrBits)};
      chk.check(sig_get(top->err_unit_o, p * 4, 4) == p, "port %u: error event names unit %llu", p,
                (unsigned long long)sig_get(top->err_unit_o, p * 4, 4));
      if (event.cls == kPoisonIn) {
        poison_events++;
        unsigned& count = poison_expected[{p, event.line}];
        if (event.src != kSrcWlb || count == 0)
          chk.error("port %u: unexpected poisoned-write event source %u line 0x%llx", p, event.src,
                    (unsigned long long)event.line);
        else
          count--;
        continue;
      }
      errors_seen.push_back(event);
      if (!errors_expected)
        chk.error("port %u: unexpected error event class %u source %u line 0x%llx", p, event.cls, event.src,
                  (unsigned long long)event.line);
    }
  }

  uint64_t progress() const {
    uint64_t total = 0;
    for (auto& m : masters) total += m->handshakes;
    for (auto& b : banks) total += b->events;
    return total;
  }

  bool idle() const {
    for (auto& m : masters)
      if (!m->idle()) return false;
    for (auto& b : banks)
      if (!b->idle()) return false;
    return true;
  }

  void watchdog() {
    uint64_t now = progress();
    if (now != last_progress || idle() || r_frozen || hold_watchdog) {
      last_progress = now;
      last_progress_cycle = chk.cycle;
    } else if (chk.cycle - last_progress_cycle > kWatchdogCycles) {
      chk.error("no progress for %llu cycles", (unsigned long long)kWatchdogCycles);
      last_progress_cycle = chk.cycle;
      stalled = true;
    }
  }

  // RESET AND ENABLE
  void reset(unsigned cycles, unsigned disabled_cycles) {
    top->rst_ni = 0;
    top->enable_i = 0;
    top->clk_i = 0;
    top->eval();
    for (unsigned i = 0; i < cycles; i++) cycle();
    top->rst_ni = 1;
    for (unsigned i = 0; i < disabled_cycles; i++) cycle();
    top->enable_i = 1;
    enable_rise_pending = true;
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t end = chk.cycle + limit;
    while (!idle() && chk.cycle < end && !chk.stop() && !stalled) cycle();
    for (unsigned i = 0; i < 20; i++) cycle();
    if (!idle()) chk.error("traffic did not drain in %llu cycles", (unsigned long long)limit);
    if (idle()) check_busy_clear();
    return idle();
  }

  void check_image() {
    for (auto& [line, version] : model.final_lines()) {
      auto found = memory.find(line);
      Line data = found == memory.end() ? IngressModel::initial_line(line) : found->second.first;
      bool poison = found == memory.end() ? false : found->second.second;
      if (data != version.data)
        chk.error("line 0x%llx: bank image %s, expected %s", (unsigned long long)line, hex(data).c_str(),
                  hex(version.data).c_str());
      if (poison != version.poison)
        chk.error("line 0x%llx: bank poison %d, expected %d", (unsigned long long)line, poison, version.poison);
    }
    if (model.quiet()) return;
    model.report_leftovers();
  }

  // STIMULUS
  AxiTxnPtr random_burst(unsigned port, bool write, uint64_t region_lines = kRegionBytes / kLineBytes) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = write;
    txn->id = unsigned(rng.chance(0.5) ? rng.below(3) : rng.below(kIds));
    unsigned max_size = __builtin_ctz(kBusBytes);
    txn->size = rng.chance(0.5) ? max_size : unsigned(rng.below(max_size + 1));
    uint64_t bytes = uint64_t(1) << txn->size;
    uint64_t offset = rng.below(region_lines * kLineBytes);
    uint64_t addr = region_base(port) + offset;
    unsigned kind = unsigned(rng.below(100));
    if (kind < 15) {
      txn->burst = kFixed;
      txn->len = unsigned(rng.below(16));
    } else if (kind < 35) {
      txn->burst = kWrap;
      static const unsigned lens[] = {1, 3, 7, 15};
      txn->len = lens[rng.below(4)];
      addr &= ~(bytes - 1);
    } else {
      txn->burst = kIncr;
      unsigned pick = unsigned(rng.below(100));
      txn->len = pick < 45 ? unsigned(rng.below(4)) : pick < 80 ? unsigned(rng.below(16)) : unsigned(rng.below(256));
      uint64_t aligned = addr & ~(bytes - 1);
      uint64_t room = ((aligned | 0xfff) + 1 - aligned) / bytes;
      if (txn->len + 1 > room) txn->len = unsigned(room - 1);
    }
    txn->addr = addr;
    txn->cache = unsigned(rng.below(16));
    if (write) {
      for (unsigned n = 0; n < txn->beat_count(); n++) {
        Beat beat;
        for (auto& word : beat.data) word = rng.next();
        unsigned lo, hi;
        beat_lanes(*txn, n, kBusBytes, lo, hi);
        uint64_t lanes = 0;
        for (unsigned lane = lo; lane <= hi; lane++) lanes |= uint64_t(1) << lane;
        unsigned pick = unsigned(rng.below(100));
        beat.strb = pick < 75 ? lanes : pick < 95 ? lanes & rng.next() : 0;
        if (rng.chance(poison_chance)) beat.user = uint8_t(1u << rng.below(kUserBits));
        txn->beats.push_back(beat);
      }
    }
    return txn;
  }

  void random_knobs() {
    for (auto& m : masters) {
      m->knobs.addr_idle = rng.chance(0.5) ? 0.0 : 0.3;
      m->knobs.w_idle = rng.chance(0.5) ? 0.0 : 0.3;
      m->knobs.r_stall = rng.chance(0.3) ? 0.0 : 0.4;
      m->knobs.b_stall = rng.chance(0.3) ? 0.0 : 0.5;
    }
    for (auto& b : banks) {
      b->knobs.req_stall = rng.chance(0.5) ? 0.0 : 0.3;
      b->knobs.min_delay = 3;
      b->knobs.max_delay = 40;
      b->knobs.long_delay = 0.05;
      b->knobs.long_cycles = 150;
      b->knobs.pull_hold = rng.chance(0.5) ? 0.0 : 0.3;
    }
  }

  std::unique_ptr<Vtb_ingress> top;
  Checker chk;
  Rng rng;
  IngressModel model;
  std::map<uint64_t, std::pair<Line, bool>> memory;
  std::vector<std::unique_ptr<AxiMaster>> masters;
  std::vector<std::unique_ptr<BankModel>> banks;
  AxiSlaveOut slave[kPorts];
  bool rready_pin[kPorts] = {};
  unsigned rsp_wait[kBanks] = {};
  BankModel::In bank_in[kBanks];
  std::map<std::pair<unsigned, unsigned>, bool> partial_of;
  std::map<std::tuple<unsigned, uint64_t, bool>, uint64_t> arrival;  // last cycle a bank took the port's line
  BankReq last_req;
  std::vector<ErrEvent> errors_seen;
  std::map<std::pair<unsigned, uint64_t>, unsigned> poison_expected;
  uint64_t poison_events = 0;
  std::map<SlotKey, std::pair<uint64_t, uint64_t>> issued;  // line and cycle a bank took it
  std::set<SlotKey> hold_snapshot;
  std::set<SlotKey> settle_arrivals;  // lines of the held page that reached a bank before the snapshot
  std::set<SlotKey> claimed;  // busy slots whose line has not reached a bank yet
  bool hold_on = false;
  bool snapshot_taken = false;
  uint64_t hold_page = ~uint64_t(0);
  uint64_t hold_rise = 0;
  uint64_t pin_page = 0, pin_page_cycle = 0;  // driven on hold_page_i
  uint64_t drain_seen = 0, other_page_seen = 0;  // bank-held slot cycles on and off the hold page
  uint64_t hold_released = 0;
  uint64_t held_page_reqs = 0, released_reqs = 0;
  bool errors_expected = false;
  bool contain = false;
  bool r_frozen = false;
  bool hold_watchdog = false;
  bool stalled = false;
  unsigned lock_bits = 0;
  double poison_chance = 0.02;
  uint64_t last_progress = 0, last_progress_cycle = 0;
  uint64_t first_req_cycle = 0, first_bank_req_cycle = 0, first_bank_rsp_cycle = 0, first_port_rsp_cycle = 0;
  bool enable_rise_pending = false;
  uint64_t enable_rise_cycle = 0;
  unsigned first_cycle_accepts = 0;
};

// TESTS
int finish(Bench& bench, const char* name) {
  Checker& chk = bench.chk;
  bench.check_poison_events();
  printf("%s %s: %llu cycles, %llu reads and %llu writes checked, %llu read beats, %llu poisoned read lines\n", name,
         kBuildName, (unsigned long long)chk.cycle, (unsigned long long)bench.model.reads_checked,
         (unsigned long long)bench.model.writes_checked, (unsigned long long)bench.model.beats_checked,
         (unsigned long long)bench.model.poisoned_reads);
  if (chk.errors) {
    printf("FAIL %s %s: %u errors\n", name, kBuildName, chk.errors);
    return 1;
  }
  printf("PASS %s %s\n", name, kBuildName);
  return 0;
}

void random_traffic(Bench& bench, unsigned bursts, double write_share) {
  for (unsigned p = 0; p < kPorts; p++)
    for (unsigned i = 0; i < bursts; i++) bench.masters[p]->push(bench.random_burst(p, bench.rng.chance(write_share)));
}

int test_random(Bench& bench, unsigned bursts) {
  bench.reset(4, 3);
  // Phases with fresh back-pressure settings; the last one is a narrow hot spot
  for (unsigned phase = 0; phase < 4 && !bench.chk.stop(); phase++) {
    bench.random_knobs();
    bench.lock_bits = unsigned(bench.rng.below(1u << kPorts));
    for (unsigned p = 0; p < kPorts; p++)
      for (unsigned i = 0; i < bursts; i++)
        bench.masters[p]->push(bench.random_burst(p, bench.rng.chance(0.5), phase == 3 ? 4 : kRegionBytes / kLineBytes));
    bench.run_until_idle(400000);
  }
  bench.check_image();

  // Containment: every R beat leaves poisoned
  bench.contain = true;
  bench.top->contain_i = 1;
  for (unsigned p = 0; p < kPorts; p++)
    for (unsigned i = 0; i < 20; i++) bench.masters[p]->push(bench.random_burst(p, false));
  bench.run_until_idle(100000);
  return finish(bench, "ingress_random");
}

int test_reset(Bench& bench, unsigned bursts) {
  bench.reset(3, 5);
  for (unsigned round = 0; round < 3 && !bench.chk.stop(); round++) {
    bench.random_knobs();
    random_traffic(bench, bursts, 0.5);
    unsigned run = 300 + unsigned(bench.rng.below(1500));
    for (unsigned i = 0; i < run && !bench.chk.stop(); i++) bench.cycle();

    // Reset in mid-traffic; everything in flight is dropped and the bank image taken as it stands
    for (unsigned p = 0; p < kPorts; p++) bench.masters[p] = bench.make_master(p);
    for (auto& b : bench.banks) b->reset();
    bench.top->rst_ni = 0;
    bench.top->enable_i = 0;
    bench.top->eval();
    bench.model.restart(bench.memory);
    bench.poison_expected.clear();
    bench.issued.clear();
    for (unsigned i = 0; i < 3; i++) bench.cycle();
    bench.top->rst_ni = 1;

    // Requests wait on the pins through tag initialization and go in the first enabled cycle
    for (unsigned p = 0; p < kPorts; p++) {
      bench.masters[p]->knobs = AxiMasterKnobs();
      bench.masters[p]->push(bench.random_burst(p, false));
      bench.masters[p]->push(bench.random_burst(p, true));
    }
    for (unsigned i = 0; i < 20; i++) bench.cycle();
    bench.first_cycle_accepts = 0;
    bench.top->enable_i = 1;
    bench.enable_rise_pending = true;
    bench.cycle();
    bench.chk.check(bench.first_cycle_accepts == 2 * kPorts,
                    "%u of %u address handshakes in the first cycle after enable", bench.first_cycle_accepts,
                    2 * kPorts);
    bench.random_knobs();
    random_traffic(bench, bursts / 2, 0.5);
    bench.run_until_idle(200000);
  }
  bench.check_image();
  return finish(bench, "ingress_reset");
}

// Idle read hit against a bank that answers in the planned seven cycles, then streaming rate
int test_latency(Bench& bench) {
  bench.reset(3, 3);
  for (auto& b : bench.banks) {
    b->knobs.min_delay = b->knobs.max_delay = 7;
    b->knobs.req_stall = 0;
  }
  for (unsigned i = 0; i < 10; i++) bench.cycle();
  // One full-line read, alone on an idle port
  auto txn = std::make_shared<AxiTxn>();
  txn->addr = region_base(0) + 0x40 * 5;
  txn->size = __builtin_ctz(kBusBytes);
  txn->len = 0;
  txn->burst = kIncr;
  bench.masters[0]->push(txn);
  bench.run_until_idle(1000);
  uint64_t start = txn->t_addr;
  printf("idle read hit, %s build (cycle of the AR handshake is 0):\n", kBuildName);
  printf("  line operation valid at the crossbar input  %llu\n", (unsigned long long)(bench.first_req_cycle - start));
  printf("  line operation valid at the bank            %llu\n", (unsigned long long)(bench.first_bank_req_cycle - start));
  printf("  bank response valid (bank model, 7 cycles)  %llu\n", (unsigned long long)(bench.first_bank_rsp_cycle - start));
  printf("  response valid at the port                  %llu\n", (unsigned long long)(bench.first_port_rsp_cycle - start));
  printf("  first R beat valid                          %llu\n", (unsigned long long)(txn->t_first - start));
  uint64_t latency = txn->t_first - start;
  uint64_t ingress = (bench.first_req_cycle - start) + (txn->t_first - bench.first_port_rsp_cycle);
  uint64_t crossbar = (bench.first_bank_req_cycle - bench.first_req_cycle) +
                      (bench.first_port_rsp_cycle - bench.first_bank_rsp_cycle);
  printf("  ingress cycles %llu, crossbar cycles %llu, bank cycles %llu\n", (unsigned long long)ingress,
         (unsigned long long)crossbar, (unsigned long long)(bench.first_bank_rsp_cycle - bench.first_bank_req_cycle));
  bench.chk.check(latency <= 12, "idle read hit took %llu cycles, the limit is 12", (unsigned long long)latency);
  bench.chk.check(ingress == 2 && crossbar == 2, "ingress and crossbar add %llu and %llu cycles, planned 2 and 2",
                  (unsigned long long)ingress, (unsigned long long)crossbar);

  // Streaming full-width bursts on every port, no back-pressure: beats per cycle per port
  for (bool write : {false, true}) {
    std::vector<AxiTxnPtr> stream;
    for (unsigned p = 0; p < kPorts; p++) {
      for (unsigned i = 0; i < 16; i++) {
        auto burst = std::make_shared<AxiTxn>();
        burst->write = write;
        burst->addr = region_base(p) + (i % 2) * 4096;
        burst->size = __builtin_ctz(kBusBytes);
        burst->len = 4096 / kBusBytes - 1;
        for (unsigned n = 0; write && n <= burst->len; n++) {
          Beat beat;
          for (auto& word : beat.data) word = bench.rng.next();
          beat.strb = kBusBytes == 64 ? ~uint64_t(0) : (uint64_t(1) << kBusBytes) - 1;
          burst->beats.push_back(beat);
        }
        stream.push_back(burst);
        bench.masters[p]->push(burst);
      }
    }
    bench.run_until_idle(100000);
    uint64_t first = ~uint64_t(0), last = 0, beats = 0;
    for (auto& burst : stream) {
      first = std::min(first, burst->t_addr);
      last = std::max(last, burst->t_done);
      beats += burst->beat_count();
    }
    double rate = double(beats) / kPorts / double(last - first + 1);
    printf("streaming %s: %llu beats per port in %llu cycles, %.2f beats per cycle per port\n", write ? "writes" : "reads",
           (unsigned long long)(beats / kPorts), (unsigned long long)(last - first + 1), rate);
    bench.chk.check(rate >= 0.9, "streaming %s reached %.2f beats per cycle per port", write ? "writes" : "reads", rate);
  }

  // Lines of one ID that wait in the reorder buffer behind a stalled R leave
  // at one line per cycle once R is free
  bench.r_frozen = true;
  std::vector<AxiTxnPtr> parked;
  for (unsigned i = 0; i < 32; i++) {
    auto burst = std::make_shared<AxiTxn>();
    burst->addr = region_base(0) + 8192 + i * 64;
    burst->size = __builtin_ctz(kBusBytes);
    burst->len = 64 / kBusBytes - 1;
    burst->id = 3;
    parked.push_back(burst);
    bench.masters[0]->push(burst);
  }
  for (unsigned i = 0; i < 300; i++) bench.cycle();
  bench.r_frozen = false;
  bench.run_until_idle(10000);
  uint64_t first = ~uint64_t(0), last = 0, beats = 0;
  for (auto& burst : parked) {
    first = std::min(first, burst->t_first);
    last = std::max(last, burst->t_done);
    beats += burst->beat_count();
  }
  double drain = double(beats) / double(last - first + 1);
  printf("buffered reads of one ID: %llu beats in %llu cycles, %.2f beats per cycle\n", (unsigned long long)beats,
         (unsigned long long)(last - first + 1), drain);
  bench.chk.check(drain >= 0.9, "buffered reads of one ID left at %.2f beats per cycle", drain);
  return finish(bench, "ingress_latency");
}

// Bit flips in the reorder buffer and the write line buffer rows while they hold lines
int test_ecc(Bench& bench) {
  bench.reset(3, 3);
  bench.errors_expected = true;
  const unsigned lines = 8;
  uint64_t base = region_base(0);

  // Known contents; lines 6 and 7 are written poisoned
  auto written_poisoned = [](unsigned line) { return line == 6 || line == 7; };
  for (unsigned i = 0; i < lines; i++) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = true;
    txn->addr = base + i * 64;
    txn->size = __builtin_ctz(kBusBytes);
    txn->len = 64 / kBusBytes - 1;
    for (unsigned n = 0; n <= txn->len; n++) {
      Beat beat;
      for (auto& word : beat.data) word = bench.rng.next();
      beat.strb = kBusBytes == 64 ? ~uint64_t(0) : (uint64_t(1) << kBusBytes) - 1;
      if (written_poisoned(i) && n == 0) beat.user = 1;
      txn->beats.push_back(beat);
    }
    bench.masters[0]->push(txn);
  }
  bench.run_until_idle(20000);

  // Reads held in the reorder buffer behind a stalled R channel
  std::map<uint64_t, unsigned> rob_slot;
  bench.banks[0]->on_req = nullptr;
  for (auto& b : bench.banks) {
    b->on_req = [&](const BankReq& req) {
      bench.model.bank_read(req.port, req.line, req.alloc);
      rob_slot[req.line] = req.rob;
    };
  }
  bench.r_frozen = true;
  std::vector<AxiTxnPtr> reads;
  // Lines 0, 4 and 5 must come back poisoned; that is checked below, not by the model
  bench.masters[0]->on_done = [&](const AxiTxnPtr& txn) {
    bool error_poisoned = txn->addr == base || txn->addr == base + 4 * 64 || txn->addr == base + 5 * 64;
    if (txn->write || !error_poisoned) bench.model.on_done(txn, false);
  };
  // Five lines fill the R register and the four-line output queue, so the
  // lines read after them wait in the buffer rows
  for (unsigned i = 0; i < 5; i++) {
    auto txn = std::make_shared<AxiTxn>();
    txn->addr = base + (lines + i) * 64;
    txn->size = __builtin_ctz(kBusBytes);
    txn->len = 64 / kBusBytes - 1;
    txn->id = 15;
    bench.masters[0]->push(txn);
  }
  for (unsigned i = 0; i < 100; i++) bench.cycle();
  for (unsigned i = 0; i < lines; i++) {
    auto txn = std::make_shared<AxiTxn>();
    txn->addr = base + i * 64;
    txn->size = __builtin_ctz(kBusBytes);
    txn->len = 64 / kBusBytes - 1;
    txn->id = i;
    reads.push_back(txn);
    bench.masters[0]->push(txn);
  }
  for (unsigned i = 0; i < 200; i++) bench.cycle();
  const char* rob_path = "gen_port[0].u_ingress.u_rob.u_buffer";
  // The row is data, 64 check bits, then poison (bit 576), which is the 65th
  // data bit of granule 0's code. Lines 1 to 3 get one flipped data bit, check
  // bit and poison bit, line 6 (poisoned) a flipped poison bit. Lines 4 and 5
  // get two bits in one granule, and lines 0 and 7 (poisoned) the poison bit
  // and a bit of granule 0's code.
  const unsigned poison_bit = 576;
  struct Flip {
    unsigned line;
    std::vector<unsigned> bits;
    bool bad;
  };
  std::vector<Flip> flips = {{0, {poison_bit, 512 + 2}, true}, {1, {37}, false},          {2, {512 + 9}, false},
                             {3, {poison_bit}, false},          {4, {3, 60}, true},        {5, {300, 301}, true},
                             {6, {poison_bit}, false},          {7, {poison_bit, 20}, true}};
  unsigned requested = 0;
  for (auto& flip : flips) {
    uint64_t line = line_of(base) + flip.line;
    if (!rob_slot.count(line)) {
      bench.chk.error("reorder test: line %u never reached a bank", flip.line);
      continue;
    }
    for (unsigned bit : flip.bits) {
      int code = hdc_ram_flip_request(rob_path, int(rob_slot[line]), int(bit));
      bench.chk.check(code == 0, "flip request in the reorder buffer returned %d", code);
      requested++;
    }
  }
  bench.cycle();
  bench.r_frozen = false;
  bench.run_until_idle(20000);
  for (auto& flip : flips) {
    const AxiTxnPtr& txn = reads[flip.line];
    bool slverr = false;
    for (auto& beat : txn->beats) slverr |= beat.resp == kSlvErr;
    bool poisoned = flip.bad || written_poisoned(flip.line);
    bench.chk.check(slverr == poisoned, "reorder line %u: SLVERR %d after flips, expected %d", flip.line, slverr,
                    poisoned);
  }

  // Writes held in the write line buffer while pulls are frozen. The model is
  // left out here; the landed masks and data are checked against what was sent.
  bench.masters[0]->on_addr = nullptr;
  bench.masters[0]->on_done = nullptr;
  std::map<uint64_t, unsigned> wslot;
  for (auto& b : bench.banks) {
    b->knobs.pulls_frozen = true;
    b->on_req = [&](const BankReq& req) { wslot[req.line] = req.wslot; };
  }
  std::vector<Line> sent(lines);
  std::map<uint64_t, std::pair<LineMask, bool>> landed;
  std::map<uint64_t, Line> landed_data;
  for (auto& b : bench.banks) {
    b->on_wdata = [&](const BankReq& req, LineMask mask, const Line& data, bool poison) {
      landed[req.line] = {mask, poison};
      landed_data[req.line] = data;
    };
    b->on_write_done = nullptr;
  }
  for (unsigned i = 0; i < lines; i++) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = true;
    txn->addr = base + i * 64;
    txn->size = 2;
    txn->len = 3;  // 16 bytes, so the mask is partial
    for (unsigned n = 0; n <= txn->len; n++) {
      Beat beat;
      for (auto& word : beat.data) word = bench.rng.next();
      unsigned lo, hi;
      beat_lanes(*txn, n, kBusBytes, lo, hi);
      for (unsigned lane = lo; lane <= hi; lane++) {
        beat.strb |= uint64_t(1) << lane;
        sent[i].set_byte(n * 4 + lane % 4, beat.byte(lane));
      }
      txn->beats.push_back(beat);
    }
    bench.masters[0]->push(txn);
  }
  bench.hold_watchdog = true;
  for (unsigned i = 0; i < 200; i++) bench.cycle();
  const char* wlb_path = "gen_port[0].u_ingress.u_wlb.u_buffer";
  // Data bit, mask bit, poison bit, mask check bit; then two mask bits and two data bits
  std::vector<Flip> wflips = {{0, {100}, false}, {1, {576 + 40}, false}, {2, {640}, false}, {3, {641 + 2}, false},
                              {4, {576 + 20, 576 + 30}, true}, {5, {64, 65}, true}};
  for (auto& flip : wflips) {
    uint64_t line = line_of(base) + flip.line;
    if (!wslot.count(line)) {
      bench.chk.error("write buffer test: line %u never reached a bank", flip.line);
      continue;
    }
    for (unsigned bit : flip.bits) {
      int code = hdc_ram_flip_request(wlb_path, int(wslot[line]), int(bit));
      bench.chk.check(code == 0, "flip request in the write line buffer returned %d", code);
      requested++;
    }
  }
  bench.cycle();
  for (auto& b : bench.banks) b->knobs.pulls_frozen = false;
  bench.hold_watchdog = false;
  bench.run_until_idle(20000);
  for (auto& flip : wflips) {
    uint64_t line = line_of(base) + flip.line;
    auto found = landed.find(line);
    if (found == landed.end()) {
      bench.chk.error("write buffer line %u never landed", flip.line);
      continue;
    }
    LineMask expected = LineMask(0xffff);
    if (flip.bad && flip.bits[0] < 512) {
      bench.chk.check(found->second.second && found->second.first == expected,
                      "write buffer line %u: mask %016llx poison %d after an uncorrectable data flip, expected poison",
                      flip.line, (unsigned long long)found->second.first, found->second.second);
    } else if (flip.bad) {
      bench.chk.check(found->second.second && found->second.first == kFullMask,
                      "write buffer line %u: mask %016llx poison %d after an uncorrectable flip, expected a poisoned full line",
                      flip.line, (unsigned long long)found->second.first, found->second.second);
    } else {
      bench.chk.check(!found->second.second && found->second.first == expected,
                      "write buffer line %u: mask %016llx poison %d after a correctable flip", flip.line,
                      (unsigned long long)found->second.first, found->second.second);
      for (unsigned i = 0; i < 16; i++)
        if (landed_data[line].byte(i) != sent[flip.line].byte(i)) {
          bench.chk.error("write buffer line %u: byte %u landed as %02x, sent %02x", flip.line, i,
                          landed_data[line].byte(i), sent[flip.line].byte(i));
          break;
        }
    }
  }

  // Error events: one per flipped line, with its class, source and address
  std::map<std::pair<unsigned, uint64_t>, unsigned> seen;
  for (auto& event : bench.errors_seen) seen[{event.src, event.line}] = event.cls;
  auto expect_event = [&](unsigned src, const Flip& flip) {
    uint64_t line = line_of(base) + flip.line;
    auto found = seen.find({src, line});
    if (found == seen.end()) {
      bench.chk.error("no error event from source %u for line %u", src, flip.line);
      return;
    }
    unsigned cls = flip.bad ? kUncorrectable : kCorrectable;
    bench.chk.check(found->second == cls, "source %u line %u: error class %u, expected %u", src, flip.line,
                    found->second, cls);
  };
  for (auto& flip : flips) expect_event(kSrcRob, flip);
  for (auto& flip : wflips) expect_event(kSrcWlb, flip);
  bench.chk.check(bench.errors_seen.size() == flips.size() + wflips.size(), "%zu error events, expected %zu",
                  bench.errors_seen.size(), flips.size() + wflips.size());
  printf("ecc: %u bits flipped, %llu landed, %zu error events\n", requested,
         (unsigned long long)hdc_ram_flips_applied(), bench.errors_seen.size());
  return finish(bench, "ingress_ecc");
}

// Flip hold on one page at a time under random traffic. Each port works in two pages of its
// own, and the held page is one of them.
int test_hold(Bench& bench, unsigned bursts) {
  bench.reset(3, 3);
  unsigned rounds = 12;
  for (unsigned round = 0; round < rounds && !bench.chk.stop(); round++) {
    bench.random_knobs();
    random_traffic(bench, bursts / 4, 0.5);
    unsigned lead = 20 + unsigned(bench.rng.below(300));
    for (unsigned i = 0; i < lead && !bench.chk.stop(); i++) bench.cycle();

    unsigned port = unsigned(bench.rng.below(kPorts));
    uint64_t page = (region_base(port) >> 12) + bench.rng.below(2);
    bench.hold_watchdog = true;
    bench.set_hold(true, page);
    unsigned span = 400 + unsigned(bench.rng.below(1200));
    for (unsigned i = 0; i < span && !bench.chk.stop(); i++) bench.cycle();

    // Every line of the page issued before the hold has been performed by now
    for (auto& [write, p, slot] : bench.hold_snapshot)
      bench.chk.error("port %u: %s slot %u issued before the hold still not performed after %u cycles", p,
                      write ? "write" : "read", slot, span);
    bench.set_hold(false, page);
    bench.hold_watchdog = false;
    bench.run_until_idle(400000);
  }
  bench.check_image();
  printf("hold: %llu lines of held pages reached a bank while held (issued before the hold), %llu in the 64 "
         "cycles after release\n",
         (unsigned long long)bench.held_page_reqs, (unsigned long long)bench.released_reqs);
  bench.chk.check(bench.released_reqs > 0, "no held line was released in %u rounds", rounds);
  printf("hold: %llu bank-held slot cycles on the hold page, %llu on other pages\n",
         (unsigned long long)bench.drain_seen, (unsigned long long)bench.other_page_seen);
  bench.chk.check(bench.drain_seen > 0 && bench.other_page_seen > 0,
                  "the busy bitmaps were never compared with lines both on and off the hold page");
  return finish(bench, "ingress_hold");
}

// Every beat of every write poisoned: one event per line, none lost while the write line buffer
// waits for room in the event queue
int test_poison(Bench& bench, unsigned bursts) {
  bench.reset(3, 3);
  bench.poison_chance = 1.0;
  for (auto& m : bench.masters) m->knobs.w_idle = 0.0;
  for (unsigned p = 0; p < kPorts; p++)
    for (unsigned i = 0; i < bursts / 2; i++) bench.masters[p]->push(bench.random_burst(p, true));
  bench.run_until_idle(400000);
  bench.poison_chance = 0.1;
  bench.random_knobs();
  random_traffic(bench, bursts / 2, 0.7);
  bench.run_until_idle(400000);
  bench.check_image();
  printf("poison: %llu poisoned-write events\n", (unsigned long long)bench.poison_events);
  bench.chk.check(bench.poison_events > 0, "no poisoned-write event seen");
  return finish(bench, "ingress_poison");
}

}  // namespace

// CONGESTED BANK
// One bank holds its ready low. Reads of one port to the other banks, with
// IDs of their own, must complete behind reads queued for the held bank.
constexpr unsigned kHeldBank = 1;
constexpr uint64_t kHeldCycles = 300;

AxiTxnPtr line_read(unsigned port, unsigned id, uint64_t line_index) {
  auto txn = std::make_shared<AxiTxn>();
  txn->addr = region_base(port) + line_index * kLineBytes;
  txn->size = __builtin_ctz(kBusBytes);
  txn->len = kLineBytes / kBusBytes - 1;
  txn->id = id;
  return txn;
}

AxiTxnPtr line_write(Bench& bench, unsigned port, unsigned id, uint64_t line_index) {
  auto txn = line_read(port, id, line_index);
  txn->write = true;
  for (unsigned n = 0; n <= txn->len; n++) {
    Beat beat;
    for (auto& word : beat.data) word = bench.rng.next();
    beat.strb = kBusBytes == 64 ? ~uint64_t(0) : (uint64_t(1) << kBusBytes) - 1;
    txn->beats.push_back(beat);
  }
  return txn;
}

// Line index of the region whose line falls in the given bank
uint64_t line_in_bank(unsigned bank, unsigned nth) { return uint64_t(nth) * kBanks + bank; }

// The banks other than the held one, in turn
unsigned free_bank(unsigned nth) { return (kHeldBank + 1 + nth % (kBanks - 1)) % kBanks; }

void quiet_banks(Bench& bench) {
  for (auto& b : bench.banks) {
    b->knobs.min_delay = b->knobs.max_delay = 7;
    b->knobs.req_stall = 0;
  }
}

void run_cycles(Bench& bench, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !bench.chk.stop(); i++) bench.cycle();
}

int test_bank_block(Bench& bench) {
  bench.reset(3, 3);
  quiet_banks(bench);
  bench.hold_watchdog = true;
  bench.banks[kHeldBank]->knobs.req_stall = 1.0;
  run_cycles(bench, 10);

  // More reads for the held bank than its queue head holds, then reads of
  // other IDs to every other bank, from the same port and from port 1
  std::vector<AxiTxnPtr> held, others;
  for (unsigned i = 0; i < 6; i++) {
    held.push_back(line_read(0, 1 + i % 3, line_in_bank(kHeldBank, i)));
    bench.masters[0]->push(held.back());
  }
  for (unsigned i = 0; i < 24; i++) {
    unsigned bank = free_bank(i);
    unsigned port = (i % 4 == 3 && kPorts > 1) ? 1 : 0;
    others.push_back(line_read(port, 8 + i % 8, line_in_bank(bank, 8 + i)));
    bench.masters[port]->push(others.back());
  }
  run_cycles(bench, kHeldCycles);

  unsigned done = 0;
  for (auto& txn : others) done += txn->done;
  for (auto& txn : held) {
    bench.chk.check(txn->addressed && !txn->done, "read of line 0x%llx for the held bank: addressed %d, done %d",
                    (unsigned long long)(txn->addr >> 6), txn->addressed, txn->done);
  }
  printf("held bank %u: %u of %zu reads to other banks done, %zu reads for the held bank waiting\n", kHeldBank, done,
         others.size(), held.size());
  bench.chk.check(done == others.size(), "%u of %zu reads to other banks completed while bank %u held its ready low",
                  done, others.size(), kHeldBank);

  bench.banks[kHeldBank]->knobs.req_stall = 0;
  bench.hold_watchdog = false;
  bench.run_until_idle(5000);
  for (auto& txn : held) bench.chk.check(txn->done, "read of the held bank not done after release");
  bench.check_image();
  return finish(bench, "ingress_bank_block");
}

// Reads of one ID to three banks, the first to the held bank. The later two
// reach their banks first, and R still returns the three in AR order.
int test_id_order(Bench& bench) {
  bench.reset(3, 3);
  quiet_banks(bench);
  bench.hold_watchdog = true;
  bench.banks[kHeldBank]->knobs.req_stall = 1.0;
  run_cycles(bench, 10);

  constexpr unsigned kId = 7;
  std::vector<AxiTxnPtr> order;
  order.push_back(line_read(0, kId, line_in_bank(kHeldBank, 0)));
  for (unsigned i = 1; i < 4; i++) order.push_back(line_read(0, kId, line_in_bank(free_bank(i), i)));
  auto other_id = line_read(0, kId + 1, line_in_bank(free_bank(0), 9));
  for (auto& txn : order) bench.masters[0]->push(txn);
  bench.masters[0]->push(other_id);
  run_cycles(bench, kHeldCycles);

  auto reached = [&](const AxiTxnPtr& txn) { return bench.arrival.count({0, txn->addr >> 6, false}) != 0; };
  bench.chk.check(!reached(order[0]), "the read for the held bank reached it");
  for (unsigned i = 1; i < order.size(); i++) {
    bench.chk.check(reached(order[i]), "read %u of ID %u did not reach its free bank", i, kId);
    bench.chk.check(!order[i]->done && order[i]->t_first == 0, "read %u of ID %u returned data ahead of read 0", i, kId);
  }
  bench.chk.check(other_id->done, "the read of ID %u did not complete while ID %u waited", kId + 1, kId);

  bench.banks[kHeldBank]->knobs.req_stall = 0;
  bench.hold_watchdog = false;
  bench.run_until_idle(5000);
  for (unsigned i = 1; i < order.size(); i++) {
    bench.chk.check(order[i]->done && order[i - 1]->done && order[i]->t_first > order[i - 1]->t_done,
                    "R of ID %u: read %u began at %llu, read %u ended at %llu", kId, i,
                    (unsigned long long)order[i]->t_first, i - 1, (unsigned long long)order[i - 1]->t_done);
  }
  printf("ID %u: reads 0 to 3 reached their banks at cycles", kId);
  for (auto& txn : order) printf(" %llu", (unsigned long long)bench.arrival[{0, txn->addr >> 6, false}]);
  printf(", first R beats at");
  for (auto& txn : order) printf(" %llu", (unsigned long long)txn->t_first);
  printf("\n");
  bench.check_image();
  return finish(bench, "ingress_id_order");
}

// A write to a line of the held bank and a later read of that line from the
// same port. The read returns the write's data once the bank takes both, and
// reads issued before it complete meanwhile.
int test_raw_block(Bench& bench) {
  bench.reset(3, 3);
  quiet_banks(bench);
  bench.hold_watchdog = true;
  bench.banks[kHeldBank]->knobs.req_stall = 1.0;
  run_cycles(bench, 10);

  uint64_t line_index = line_in_bank(kHeldBank, 3);
  auto write = line_write(bench, 0, 2, line_index);
  std::vector<AxiTxnPtr> before;
  for (unsigned i = 0; i < 6; i++) {
    before.push_back(line_read(0, 9 + i % 4, line_in_bank(free_bank(i), 20 + i)));
    bench.masters[0]->push(before.back());
  }
  bench.masters[0]->push(write);
  run_cycles(bench, 20);
  bench.chk.check(write->addressed, "the write to the held bank was not accepted");
  auto read = line_read(0, 4, line_index);
  bench.masters[0]->push(read);
  run_cycles(bench, kHeldCycles);

  for (auto& txn : before) bench.chk.check(txn->done, "a read to a free bank ahead of the write did not complete");
  bench.chk.check(read->addressed && !read->done, "read after the write: addressed %d, done %d", read->addressed,
                  read->done);
  bench.chk.check(!write->done, "the write to the held bank completed");

  bench.banks[kHeldBank]->knobs.req_stall = 0;
  bench.hold_watchdog = false;
  bench.run_until_idle(5000);
  bench.chk.check(read->done && write->done, "read %d and write %d done after release", read->done, write->done);
  auto taken_write = bench.arrival.find({0, line_index + region_base(0) / kLineBytes, true});
  auto taken_read = bench.arrival.find({0, line_index + region_base(0) / kLineBytes, false});
  bench.chk.check(taken_write != bench.arrival.end() && taken_read != bench.arrival.end() &&
                      taken_write->second < taken_read->second,
                  "the bank did not take the write before the read");
  bool same = read->beats.size() == write->beats.size();
  for (size_t n = 0; same && n < read->beats.size(); n++)
    for (unsigned word = 0; word < kDataWords; word++) same = same && read->beats[n].data[word] == write->beats[n].data[word];
  bench.chk.check(same, "the read did not return the data of the write ahead of it");
  bench.check_image();
  return finish(bench, "ingress_raw_block");
}

// One-line read bursts back to back on one port take one AR and issue one
// line operation a cycle, with the burst register and the one behind it
int test_ar_rate(Bench& bench) {
  bench.reset(3, 3);
  quiet_banks(bench);
  run_cycles(bench, 10);
  constexpr unsigned kBursts = 48;
  std::vector<AxiTxnPtr> reads;
  for (unsigned i = 0; i < kBursts; i++) {
    reads.push_back(line_read(0, i % kIds, i));
    bench.masters[0]->push(reads.back());
  }
  uint64_t issued = 0, first = 0, last = 0;
  for (unsigned i = 0; i < 200 && !bench.chk.stop(); i++) {
    bench.cycle();
    if (sig_get(bench.top->port_req_valid_o, 0, 1)) {
      if (!issued) first = bench.chk.cycle;
      last = bench.chk.cycle;
      issued++;
    }
  }
  bench.run_until_idle(5000);
  uint64_t span = reads.back()->t_addr - reads.front()->t_addr + 1;
  printf("%u one-line bursts: AR handshakes over %llu cycles, %llu line operations issued over %llu cycles\n", kBursts,
         (unsigned long long)span, (unsigned long long)issued, (unsigned long long)(last - first + 1));
  bench.chk.check(span == kBursts, "%u AR handshakes took %llu cycles", kBursts, (unsigned long long)span);
  bench.chk.check(issued == kBursts && last - first + 1 == kBursts, "%llu line operations issued over %llu cycles",
                  (unsigned long long)issued, (unsigned long long)(last - first + 1));
  bench.check_image();
  return finish(bench, "ingress_ar_rate");
}

// REORDER BUFFER
// One-line reads of port 0 with random bank delays, so lines return out of
// order and queue behind the heads of their IDs. A phase with R mostly
// stalled fills the buffer, and phases with R free stream it out with many
// IDs and then with two. R order per ID and the data are checked by the
// master and the model. The test also counts, inside the buffer, the cases
// that the ready flags of the IDs must get right a cycle ahead.
int test_rob_order(Bench& bench) {
  bench.reset(3, 3);
  for (auto& bank : bench.banks) {
    bank->knobs.min_delay = 3;
    bank->knobs.max_delay = 40;
    bank->knobs.long_delay = 0.02;
    bank->knobs.long_cycles = 150;
    bank->knobs.req_stall = 0;
  }

  // The next to last phase sends half of its reads on ID 0 and delays many
  // lines long, so ID 0 fills the buffer behind a late head while the other
  // IDs hold about one line each and leave a line a cycle. An ID then often
  // takes a line in the cycle its only line is picked, with the buffer full.
  // The last phase, sparse reads of two IDs with R often stalled, lands such
  // a pick right after a bypass.
  struct Phase {
    double r_stall, addr_idle;
    unsigned ids, reads, max_delay;
    double first_id, long_delay;
  };
  const Phase phases[] = {
      {0.9, 0.0, kIds, 300, 40, 0.0, 0.02}, {0.0, 0.0, kIds, 400, 40, 0.0, 0.02}, {0.0, 0.0, 2, 400, 40, 0.0, 0.02},
      {0.5, 0.0, 3, 300, 40, 0.0, 0.02},    {0.3, 0.5, 4, 800, 8, 0.0, 0.02},     {0.6, 0.3, 2, 800, 8, 0.0, 0.02},
      {0.0, 0.6, 8, 800, 12, 0.0, 0.02},    {0.3, 0.0, kIds, 4000, 8, 0.5, 0.1}, {0.5, 0.7, 2, 3000, 6, 0.0, 0.0}};

  uint64_t full = 0, refill = 0, second_fill = 0, two_pops = 0, late_bypass = 0, late_full = 0;
  size_t most_outstanding = 0;
  std::vector<AxiTxnPtr> reads;
  for (const Phase& phase : phases) {
    if (bench.chk.stop()) break;
    bench.masters[0]->knobs.r_stall = phase.r_stall;
    bench.masters[0]->knobs.addr_idle = phase.addr_idle;
    for (auto& bank : bench.banks) {
      bank->knobs.max_delay = phase.max_delay;
      bank->knobs.long_delay = phase.long_delay;
    }
    for (unsigned i = 0; i < phase.reads; i++) {
      uint64_t line = bench.rng.below(kRegionBytes / kLineBytes);
      unsigned id = bench.rng.chance(phase.first_id) ? 0 : unsigned(bench.rng.below(phase.ids));
      reads.push_back(line_read(0, id, line));
      bench.masters[0]->push(reads.back());
    }
    uint64_t end = bench.chk.cycle + 200000;
    while (!bench.idle() && bench.chk.cycle < end && !bench.chk.stop() && !bench.stalled) {
      bench.cycle();
      full += bench.top->rob_full_o;
      refill += bench.top->rob_refill_o;
      second_fill += bench.top->rob_second_fill_o;
      two_pops += bench.top->rob_two_pops_o;
      late_bypass += bench.top->rob_late_bypass_o;
      late_full += bench.top->rob_late_full_o;
      most_outstanding = std::max(most_outstanding, bench.masters[0]->reads_in_flight());
    }
    bench.run_until_idle(1000);
  }

  unsigned done = 0;
  for (auto& txn : reads) done += txn->done;
  printf("%zu reads, %u done, at most %zu outstanding; cycles with the buffer full %llu, refilled IDs %llu, "
         "fills of the next line of the picked ID %llu, picks beside a bypassed line %llu, refills beside a "
         "bypassed line %llu, refills with the buffer full %llu\n",
         reads.size(), done, most_outstanding, (unsigned long long)full, (unsigned long long)refill,
         (unsigned long long)second_fill, (unsigned long long)two_pops, (unsigned long long)late_bypass,
         (unsigned long long)late_full);
  bench.chk.check(done == reads.size(), "%u of %zu reads completed", done, reads.size());
  bench.chk.check(full > 0, "the reorder buffer never filled");
  bench.chk.check(refill > 0, "no ID took a line in the cycle its last line was picked");
  bench.chk.check(second_fill > 0, "no line was filled in the cycle the line ahead of it was picked");
  bench.chk.check(two_pops > 0, "no pick happened beside a bypassed line leaving its list");
  bench.chk.check(late_bypass > 0, "no ID took a line as its last line was picked beside a bypassed line");
  bench.chk.check(late_full > 0, "no ID took a line as its last line was picked with the buffer full");
  bench.check_image();
  return finish(bench, "ingress_rob_order");
}

// Single-line writes of two or three IDs with B often stalled, so bursts of
// one ID take B back to back and new bursts join a list in the cycle its last
// burst takes B. B order per ID is checked by the master, the data by the
// image, and the test counts both cases in the B channel's order list.
int test_b_order(Bench& bench) {
  bench.reset(3, 3);
  for (auto& bank : bench.banks) {
    bank->knobs.min_delay = 2;
    bank->knobs.max_delay = 12;
    bank->knobs.req_stall = 0;
  }

  struct Phase {
    double b_stall, addr_idle;
    unsigned ids;
  };
  const Phase phases[] = {{0.7, 0.0, 2}, {0.3, 0.0, 3}, {0.0, 0.0, 2}, {0.2, 0.6, 1}, {0.0, 0.8, 2}};
  uint64_t refill = 0, promote = 0;
  std::vector<AxiTxnPtr> writes;
  for (const Phase& phase : phases) {
    if (bench.chk.stop()) break;
    bench.masters[0]->knobs.b_stall = phase.b_stall;
    bench.masters[0]->knobs.addr_idle = phase.addr_idle;
    for (unsigned i = 0; i < 400; i++) {
      uint64_t line = bench.rng.below(kRegionBytes / kLineBytes);
      writes.push_back(line_write(bench, 0, unsigned(bench.rng.below(phase.ids)), line));
      bench.masters[0]->push(writes.back());
    }
    uint64_t end = bench.chk.cycle + 200000;
    while (!bench.idle() && bench.chk.cycle < end && !bench.chk.stop() && !bench.stalled) {
      bench.cycle();
      refill += bench.top->b_refill_o;
      promote += bench.top->b_promote_o;
    }
    bench.run_until_idle(1000);
  }

  unsigned done = 0;
  for (auto& txn : writes) done += txn->done;
  printf("%zu writes, %u done; bursts joining a list as its last burst took B %llu, B picks that promoted the "
         "next burst of their ID %llu\n",
         writes.size(), done, (unsigned long long)refill, (unsigned long long)promote);
  bench.chk.check(done == writes.size(), "%u of %zu writes completed", done, writes.size());
  bench.chk.check(refill > 0, "no burst joined its ID's list in the cycle the last burst took B");
  bench.chk.check(promote > 0, "no B pick promoted the next burst of its ID");
  bench.check_image();
  return finish(bench, "ingress_b_order");
}

// One port streams reads and writes to one bank whose ready is low half of
// the time, so the bank's list often holds one node as the next arrives
int test_one_bank(Bench& bench, unsigned bursts) {
  bench.reset(3, 3);
  quiet_banks(bench);
  bench.banks[kHeldBank]->knobs.req_stall = 0.5;
  bench.banks[kHeldBank]->knobs.min_delay = 3;
  bench.banks[kHeldBank]->knobs.max_delay = 30;
  std::vector<AxiTxnPtr> txns;
  for (unsigned i = 0; i < bursts; i++) {
    bool write = bench.rng.chance(0.3);
    uint64_t index = line_in_bank(kHeldBank, unsigned(bench.rng.below(6)));
    txns.push_back(write ? line_write(bench, 0, unsigned(bench.rng.below(kIds)), index)
                         : line_read(0, unsigned(bench.rng.below(kIds)), index));
    bench.masters[0]->push(txns.back());
  }
  bench.run_until_idle(200000);
  unsigned done = 0;
  for (auto& txn : txns) done += txn->done;
  printf("one bank: %u of %zu bursts done\n", done, txns.size());
  bench.chk.check(done == txns.size(), "%u of %zu bursts to one bank completed", done, txns.size());
  bench.check_image();
  return finish(bench, "ingress_one_bank");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "random";
  uint64_t seed = 1;
  unsigned bursts = 150;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+bursts=", 8)) bursts = unsigned(strtoul(argv[i] + 8, nullptr, 0));
  }
  hdc_ram_set_seed(seed);
  Bench bench(seed);
  bench.top->rst_ni = 1;
  bench.top->enable_i = 0;
  bench.top->contain_i = 0;
  bench.top->hold_valid_i = 0;
  bench.top->clk_i = 0;
  bench.top->eval();
  printf("test %s, %s build, seed %llu\n", test.c_str(), kBuildName, (unsigned long long)seed);
  if (test == "random") return test_random(bench, bursts);
  if (test == "reset") return test_reset(bench, bursts);
  if (test == "latency") return test_latency(bench);
  if (test == "ecc") return test_ecc(bench);
  if (test == "hold") return test_hold(bench, bursts);
  if (test == "poison") return test_poison(bench, bursts);
  if (test == "bank_block") return test_bank_block(bench);
  if (test == "id_order") return test_id_order(bench);
  if (test == "raw_block") return test_raw_block(bench);
  if (test == "ar_rate") return test_ar_rate(bench);
  if (test == "one_bank") return test_one_bank(bench, bursts);
  if (test == "rob_order") return test_rob_order(bench);
  if (test == "b_order") return test_b_order(bench);
  printf("FAIL unknown test %s\n", test.c_str());
  return 1;
}
