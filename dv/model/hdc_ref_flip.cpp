#include "hdc_ref_flip.h"

#include <algorithm>

namespace hdc {

// LINES DROPPED BY MAINTENANCE

void RefModel::invalidated(uint64_t line) {
  LineState& s = state(line);
  s.orders.assign(1, Order());
  s.orders.front().versions.push_back({initial(line), 0});
}

bool RefModel::image_matches(uint64_t line) {
  LineState& s = state(line);
  if (s.unchecked) return true;
  MemLine got = in_window(line) ? hbm_.read(hbm_addr(line)) : host_.read(line);
  for (const Order& o : s.orders) {
    const MemLine& want = o.versions.back().value;
    if (got.poison == want.poison && (want.poison || got.data == want.data)) return true;
  }
  return false;
}

void maint_invalidated(RefModel& model, HostLink& host, uint64_t line) {
  model.invalidated(line);
  host.forget(line);
}

bool maint_check_flushed(Checker& chk, RefModel& model, HostLink& host, uint64_t line) {
  bool ok = chk.check(model.image_matches(line), "line 0x%llx is not in memory with its current data after a flush",
                      (unsigned long long)line);
  return chk.check(!host.device_owns(line), "line 0x%llx is still owned by the device after a flush", (unsigned long long)line) &&
         ok;
}

// FLIPS

FlipModel::FlipModel(Checker& chk, RefModel& model, HostLink& host, HbmModel& hbm, HmDriver& hm)
    : chk_(chk), model_(model), host_(host), hbm_(hbm), hm_(hm) {}

void FlipModel::attach() {
  auto accept = hm_.on_accept;
  hm_.on_accept = [this, accept](HmAccess& a) {
    if (accept) accept(a);
    hm_accepted(a);
  };
  auto done = hm_.on_done;
  hm_.on_done = [this, done](HmAccess& a) {
    if (done) done(a);
    hm_completed(a);
  };
  model_.keep_rule = [this](const HmAccess& a) -> int {
    auto it = reads_.find(a.tag);
    if (it == reads_.end() || it->second.access != &a) return int(a.expect_keep);
    if (it->second.free) return -1;
    return it->second.fixed >= 0 ? it->second.fixed : int(a.expect_keep);
  };
  auto write = hbm_.on_write;
  hbm_.on_write = [this, write](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (((id >> 8) & 3) == 2) {
      if (!table_write(id, addr, data, strb, poison))
        chk_.error("HBM bias table write to 0x%llx that no pushed flip explains", (unsigned long long)addr);
      return;
    }
    if (write) write(id, addr, data, strb, poison);
  };
  auto seen = host_.on_request;
  host_.on_request = [this, seen](unsigned op, unsigned tag, uint64_t line) {
    request(op, line);
    if (seen) seen(op, tag, line);
  };
  auto granted = host_.on_granted;
  host_.on_granted = [this, granted](uint64_t line) {
    if (granted) granted(line);
    auto it = last_own_.find(line);
    if (it != last_own_.end()) {
      stale_.insert(line);
      last_own_.erase(it);
    } else {
      stale_.erase(line);
    }
  };
  auto flipping = host_.in_flip;
  host_.in_flip = [this, flipping](uint64_t line) {
    if (flipping && flipping(line)) return true;
    if (stale_.count(line)) return true;
    return model_.in_window(line) && open_of(page_of_line(line)) > 0;
  };
}

uint64_t FlipModel::page_of_line(uint64_t line) const { return ((line << kLineShift) - model_.devmem_base) >> kPageShift; }

bool FlipModel::bias_after(uint64_t page) const {
  auto it = pending_bias_.find(page);
  if (it != pending_bias_.end()) return it->second;
  return model_.device_bias(((model_.devmem_base >> kLineShift) + page * 64));
}

FlipModel::Flip* FlipModel::running(uint64_t page) {
  for (Flip& f : flips_)
    if (f.in_window && f.page == page) return &f;
  return nullptr;
}

unsigned FlipModel::open_of(uint64_t page) const {
  unsigned n = 0;
  for (const Flip& f : flips_) n += f.in_window && f.page == page;
  return n;
}

void FlipModel::pushed(uint64_t addr, bool to_device) {
  Flip f;
  f.serial = ++serial_;
  f.in_window = model_.in_window(addr >> kLineShift);
  f.page = f.in_window ? page_of_line(addr >> kLineShift) : 0;
  f.to_device = to_device;
  f.old_device = f.in_window ? bias_after(f.page) : false;
  f.pushed = chk_.cycle;
  if (f.in_window) {
    pending_bias_[f.page] = to_device;

    // A read of a host-bias page still in flight may be looked up after Hold
    if (!f.old_device)
      for (auto& [tag, r] : reads_)
        if (page_of_line(r.access->line) == f.page) r.free = true;
  }
  flips_.push_back(f);
}

void FlipModel::finished(unsigned count) {
  unsigned advanced = (count - done_) & 0xffff;
  if (!chk_.check(advanced <= flips_.size(), "FLIP_STATUS.COUNT reads %u, but only %zu flips were pushed after the %u done",
                  count, flips_.size(), done_))
    advanced = unsigned(flips_.size());
  for (unsigned n = 0; n < advanced; n++) {
    retire(flips_.front());
    flips_.pop_front();
    done_ = (done_ + 1) & 0xffff;
  }
}

void FlipModel::retire(Flip& f) {
  if (!f.in_window) {
    chk_.check(!f.table_written, "a flip outside the device memory window wrote the bias table");
    return;
  }
  uint64_t first = (model_.devmem_base >> kLineShift) + f.page * 64;
  chk_.check(f.table_written, "the flip of page %llu was reported done before its bias table write", (unsigned long long)f.page);
  if (f.to_device && !f.old_device) {
    unsigned missing = 0;
    for (unsigned n = 0; n < 64; n++) missing += f.owned.count(first + n) == 0;
    chk_.check(missing == 0, "the flip of page %llu to device bias sent no RdOwnNoData for %u of its 64 lines",
               (unsigned long long)f.page, missing);
  }
  if (f.to_device)
    host_.check_invariants([this](uint64_t line) { return model_.in_window(line) && model_.device_bias(line); });
  if (keep_stale_records) return;
  for (unsigned n = 0; n < 64; n++) {
    if (!stale_.count(first + n)) continue;
    host_.forget(first + n);
    stale_.erase(first + n);
  }
}

void FlipModel::drop_stale() {
  for (uint64_t line : stale_) host_.forget(line);
  stale_.clear();
}

void FlipModel::reset() {
  flips_.clear();
  pending_bias_.clear();
  reads_.clear();
  last_own_.clear();
  stale_.clear();
  done_ = 0;
}

void FlipModel::table_aw_presented() {
  for (Flip& f : flips_)
    if (f.in_window && !f.table_aw) {
      f.table_aw = true;
      return;
    }
}

bool FlipModel::table_write(unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
  table_writes++;
  Flip* f = nullptr;
  for (Flip& g : flips_)
    if (g.in_window && !g.table_written) {
      f = &g;
      break;
    }
  if (!f) return false;
  f->table_aw = true;
  f->table_written = true;
  uint64_t word_addr = model_.bias_table_base + 8 * (f->page / 64);
  uint64_t line_addr = word_addr & ~uint64_t(63);
  unsigned word = unsigned((word_addr >> 3) & 7);
  chk_.check(addr == line_addr, "bias table write of page %llu to 0x%llx, expected 0x%llx", (unsigned long long)f->page,
             (unsigned long long)addr, (unsigned long long)line_addr);
  chk_.check(strb == uint64_t(0xff) << (8 * word), "bias table write of page %llu with strobes 0x%016llx, expected word %u only",
             (unsigned long long)f->page, (unsigned long long)strb, word);
  uint64_t want = hbm_.read(line_addr).data.w[word];
  uint64_t bit = uint64_t(1) << (f->page % 64);
  want = f->to_device ? want | bit : want & ~bit;
  chk_.check(data.w[word] == want, "bias table write of page %llu: word 0x%016llx, expected 0x%016llx", (unsigned long long)f->page,
             (unsigned long long)data.w[word], (unsigned long long)want);
  chk_.check(poison == model_.containment, "bias table write of page %llu: poison %d under containment %d",
             (unsigned long long)f->page, poison, model_.containment);
  if (f->to_device && !f->old_device) {
    uint64_t first = (model_.devmem_base >> kLineShift) + f->page * 64;
    unsigned missing = 0;
    for (unsigned n = 0; n < 64; n++) missing += f->owned.count(first + n) == 0;
    chk_.check(missing == 0, "the bias table write of page %llu came before the RdOwnNoData of %u of its lines",
               (unsigned long long)f->page, missing);
  }
  return true;
}

void FlipModel::request(unsigned op, uint64_t line) {
  if (op != kRdOwnNoData) return;
  if (!model_.in_window(line)) return;

  // Flips run one at a time in push order, so the one in Own is the oldest without its table write
  Flip* f = nullptr;
  for (Flip& g : flips_)
    if (g.in_window && !g.table_written) {
      f = &g;
      break;
    }
  if (!f || f->page != page_of_line(line) || !f->to_device || f->old_device) return;
  own_requests++;
  f->owned[line]++;
  if (!f->first_own) f->first_own = chk_.cycle;
  last_own_[line] = chk_.cycle;
}

void FlipModel::hm_accepted(HmAccess& a) {
  if (a.write || !model_.in_window(a.line)) return;
  Read r{&a, false, -1};
  uint64_t page = page_of_line(a.line);
  unsigned n = open_of(page);
  if (n > 1) {
    r.free = true;
  } else if (n == 1) {
    const Flip& f = *running(page);
    if (!f.old_device && f.to_device && f.first_own)
      r.fixed = 0;  // past Hold
    else if (!f.old_device)
      r.free = true;
    else if (f.to_device || !f.table_aw)
      r.fixed = 0;
    else
      r.free = true;
  }
  reads_[a.tag] = r;
}

void FlipModel::hm_completed(HmAccess& a) {
  if (a.write) return;
  auto it = reads_.find(a.tag);
  if (it == reads_.end() || it->second.access != &a) return;
  reads_.erase(it);
  if (!a.keep) return;
  uint64_t presented = a.t_cpl_presented ? a.t_cpl_presented : chk_.cycle;
  uint64_t page = page_of_line(a.line);
  for (const Flip& f : flips_) {
    if (!f.in_window || f.page != page || !f.to_device || !f.first_own) continue;
    chk_.check(presented < f.first_own,
               "host memory read of line 0x%llx completed with keep = 1 at cycle %llu, after the first RdOwnNoData of its "
               "page's flip to device bias at %llu",
               (unsigned long long)a.line, (unsigned long long)presented, (unsigned long long)f.first_own);
  }
}

// ERROR LOG

void ErrModel::expect(const ErrEvent& e) {
  counts_[e.cls & 3]++;
  status_ |= 1u << (e.cls & 3);
  events_.push_back(e);
}

bool ErrModel::record_matches(uint32_t info, uint64_t addr, const ErrEvent& e) const {
  if (!(info & unit_reg::kInfoValid)) return false;
  if (((info >> 24) & 3) != e.cls) return false;
  if (((info >> 16) & 15) != e.source) return false;
  if (e.unit >= 0 && ((info >> 8) & 15) != unsigned(e.unit)) return false;
  if (e.has_line && addr != (e.line << kLineShift)) return false;
  return true;
}

static std::string describe(uint32_t info, uint64_t addr) {
  char text[160];
  snprintf(text, sizeof text, "valid %u overflow %u class %u source %u unit %u syndrome 0x%02x address 0x%llx", info >> 31,
           (info >> 30) & 1, (info >> 24) & 3, (info >> 16) & 15, (info >> 8) & 15, info & 0xff, (unsigned long long)addr);
  return text;
}

bool ErrModel::check(const ErrRegs& r, const char* when, bool exact_last) {
  static const char* names[] = {"CORR", "UNCORR", "FATAL", "POISON"};
  unsigned before = chk_.errors;
  for (unsigned c = 0; c < 4; c++) {
    uint64_t want = std::min<uint64_t>(counts_[c], 0xffff);
    chk_.check(r.counts[c] == want, "%s: ERR_COUNT_%s reads %u, expected %llu", when, names[c], r.counts[c],
               (unsigned long long)want);
  }
  chk_.check((r.status & 0xf) == status_, "%s: ERR_STATUS reads 0x%x, expected 0x%x", when, r.status, status_);
  if (events_.empty()) {
    chk_.check(!(r.first_info & unit_reg::kInfoValid) && !(r.last_info & unit_reg::kInfoValid),
               "%s: a record is valid with no event since it was cleared (first %s, last %s)", when,
               describe(r.first_info, r.first_addr).c_str(), describe(r.last_info, r.last_addr).c_str());
    return chk_.errors == before;
  }
  bool first_ok = false, last_ok = false;
  for (const ErrEvent& e : events_) first_ok |= record_matches(r.first_info, r.first_addr, e);
  if (exact_last)
    last_ok = record_matches(r.last_info, r.last_addr, events_.back());
  else
    for (const ErrEvent& e : events_) last_ok |= record_matches(r.last_info, r.last_addr, e);
  const ErrEvent& e = events_.back();
  chk_.check(first_ok, "%s: first record %s matches no event of the %zu expected (last class %u source %u line 0x%llx)", when,
             describe(r.first_info, r.first_addr).c_str(), events_.size(), e.cls, e.source, (unsigned long long)e.line);
  chk_.check(last_ok, "%s: last record %s, expected class %u source %u line 0x%llx%s", when,
             describe(r.last_info, r.last_addr).c_str(), e.cls, e.source, (unsigned long long)e.line,
             exact_last ? "" : " or another event");
  bool overflow = (r.first_info & unit_reg::kInfoOverflow) != 0;
  chk_.check(overflow == (events_.size() > 1), "%s: first record OVERFLOW %d after %zu events", when, overflow, events_.size());
  return chk_.errors == before;
}

}  // namespace hdc
