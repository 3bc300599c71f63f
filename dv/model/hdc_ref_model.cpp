#include "hdc_ref_model.h"

#include <algorithm>

namespace hdc {

BuildInfo BuildInfo::large() {
  BuildInfo b;
  b.ports = 4;
  b.bus_bytes = 64;
  b.banks = 8;
  b.bank_bits = 3;
  b.set_bits = 7;
  b.ways = 16;
  b.link = LinkLimits{32, 8, 32, 8, 16, 16};
  b.hm_trackers = 64;
  return b;
}

BuildInfo BuildInfo::small() {
  BuildInfo b;
  b.ports = 2;
  b.bus_bytes = 32;
  b.banks = 2;
  b.bank_bits = 1;
  b.set_bits = 7;
  b.ways = 8;
  b.link = LinkLimits{16, 8, 16, 2, 4, 4};
  b.hm_trackers = 16;
  return b;
}

RefModel::RefModel(Checker& chk, const BuildInfo& build, HostLink& host, HbmModel& hbm)
    : chk_(chk), build_(build), host_(host), hbm_(hbm) {}

// WINDOW AND BIAS

bool RefModel::in_window(uint64_t line) const {
  uint64_t addr = line << kLineShift;
  return devmem_size && addr >= devmem_base && addr - devmem_base < devmem_size;
}

bool RefModel::device_bias(uint64_t line) const {
  uint64_t page = ((line << kLineShift) - devmem_base) >> kPageShift;
  uint64_t word_addr = bias_table_base + 8 * (page / 64);
  MemLine table = hbm_.read(word_addr & ~uint64_t(63));
  uint64_t word = table.data.w[(word_addr >> 3) & 7];
  return (word >> (page % 64)) & 1;
}

unsigned RefModel::home(uint64_t line) const {
  if (!in_window(line)) return kHostMemory;
  return device_bias(line) ? kDeviceBias : kHostBiasDevice;
}

void RefModel::set_bias(uint64_t page, bool device) {
  uint64_t word_addr = bias_table_base + 8 * (page / 64);
  MemLine table = hbm_.read(word_addr & ~uint64_t(63));
  uint64_t& word = table.data.w[(word_addr >> 3) & 7];
  if (device)
    word |= uint64_t(1) << (page % 64);
  else
    word &= ~(uint64_t(1) << (page % 64));
  hbm_.put(word_addr & ~uint64_t(63), table);
}

// HOST REQUESTS OF PORT READS

unsigned RefModel::read_miss_request(uint64_t line, bool allocate) const {
  switch (home(line)) {
    case kHostMemory:
      return allocate ? kRdShared : kRdCurr;
    case kHostBiasDevice:
      return kRdOwnNoData;
    default:
      return kNoRequest;
  }
}

// A RdCurr installs nothing, so no read joins it. A no-allocate read of host
// memory waits behind an allocating request as well, and hits once the line
// is installed.
bool RefModel::read_joins(uint64_t line, unsigned open_request, bool allocate) const {
  if (open_request == kRdCurr) return false;
  return allocate || home(line) != kHostMemory;
}

// LINE VERSIONS

MemLine RefModel::initial(uint64_t line) const {
  if (in_window(line)) return hbm_.read(hbm_addr(line));
  return host_.read(line);
}

RefModel::LineState& RefModel::state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState& s = lines_[line];
  s.orders.emplace_back();
  s.orders.back().versions.push_back({initial(line), 0});
  touched_.insert(line);
  return s;
}

MemLine RefModel::current(uint64_t line) { return state(line).orders.front().versions.back().value; }

size_t RefModel::orders(uint64_t line) { return state(line).orders.size(); }

void RefModel::reapply(Order& o, size_t from) {
  for (size_t i = std::max<size_t>(from, 1); i < o.versions.size(); i++) {
    Version& v = o.versions[i];
    MemLine m = o.versions[i - 1].value;
    if (v.from == kFromFixed) {
      m.poison = true;
    } else {
      merge(m.data, v.data, v.mask);
      if (v.poison)
        m.poison = true;
      else if (v.mask == kFullMask)
        m.poison = false;
    }
    v.value = m;
  }
}

// A write goes after the writes of its own kind, and after every write that
// has completed. Where its order against the open writes of the other kind is
// free, it may go before any of them, and each place gives an order of its
// own. A write placed ahead goes before every open accelerator write.
void RefModel::place(uint64_t line, const Version& v, bool free, bool ahead) {
  LineState& s = state(line);
  bool host = v.from == kFromHost;
  std::vector<Order> next;
  for (Order& o : s.orders) {
    size_t lo = o.floor + 1, end = o.versions.size();
    for (size_t i = o.floor + 1; i < end; i++) {
      int from = o.versions[i].from;
      bool same = host ? from == kFromHost : from >= 0;
      if (same || from == kFromFixed || from == kFromInitial) lo = i + 1;
    }
    size_t first = ahead ? lo : free ? lo : end;
    size_t last = ahead ? lo : end;
    for (size_t p = first; p <= last; p++) {
      Order n;
      n.floor = o.floor;
      n.versions.reserve(end + 1);
      n.versions.assign(o.versions.begin(), o.versions.begin() + long(p));
      n.versions.push_back(v);
      n.versions.insert(n.versions.end(), o.versions.begin() + long(p), o.versions.end());
      reapply(n, p);
      next.push_back(std::move(n));
    }
  }
  if (next.size() > s.orders.size()) orders_split += next.size() - s.orders.size();
  s.orders = std::move(next);
  merge_orders(line, s);
}

// Orders that agree from their oldest visible version on are one order from
// then on. They stay apart while a host read of the line is open, because such
// a read can still return an older version.
void RefModel::merge_orders(uint64_t line, LineState& s) {
  if (s.orders.size() > 1 && !hm_reads_per_line_.count(line)) {
    std::vector<Order> kept;
    for (Order& o : s.orders) {
      bool same = false;
      for (const Order& k : kept) {
        if (k.versions.size() - k.floor != o.versions.size() - o.floor) continue;
        same = true;
        for (size_t i = 0; same && i < o.versions.size() - o.floor; i++) {
          const Version& x = k.versions[k.floor + i];
          const Version& y = o.versions[o.floor + i];
          same = x.serial == y.serial && x.value.poison == y.value.poison && x.value.data == y.value.data;
        }
        if (same) break;
      }
      if (!same) kept.push_back(std::move(o));
    }
    s.orders = std::move(kept);
  }
  max_orders = std::max<uint64_t>(max_orders, s.orders.size());
  if (s.orders.size() > kMaxOrders) {
    chk_.error("line 0x%llx: %zu orders of its open writes are possible, more than the model follows (%zu)",
               (unsigned long long)line, s.orders.size(), kMaxOrders);
    s.orders.resize(kMaxOrders);
  }
}

// A write that has completed is performed in every order, and so is every
// write ahead of it
void RefModel::retire(uint64_t line, uint64_t serial) {
  if (!serial) return;
  LineState& s = state(line);
  bool trim = !hm_reads_per_line_.count(line);
  for (Order& o : s.orders) {
    for (size_t i = o.floor; i < o.versions.size(); i++)
      if (o.versions[i].serial == serial) o.floor = std::max(o.floor, i);
    if (trim && o.floor > 0) {
      o.versions.erase(o.versions.begin(), o.versions.begin() + long(o.floor));
      o.floor = 0;
    }
  }
  merge_orders(line, s);
}

bool RefModel::matches(const MemLine& v, const Line& data, bool poison) const {
  if (containment && poison) return true;
  return v.poison == poison && (poison || v.data == data);
}

// Data that left the cache is a visible version of the line in at least one
// order, and the orders where it is not are dropped
void RefModel::check_line(uint64_t line, const Line& data, bool poison, const char* what) {
  LineState& s = state(line);
  if (s.unchecked) return;
  std::vector<Order> fit;
  for (const Order& o : s.orders)
    for (size_t i = o.floor; i < o.versions.size(); i++)
      if (matches(o.versions[i].value, data, poison)) {
        fit.push_back(o);
        break;
      }
  if (!fit.empty()) {
    orders_dropped += s.orders.size() - fit.size();
    if (fit.size() < s.orders.size()) s.orders = std::move(fit);
    return;
  }
  const Order& o = s.orders.front();
  const MemLine& want = o.versions.back().value;
  chk_.error("%s of line 0x%llx: poison %d data %s, expected poison %d data %s (or one of %zu older versions, in %zu orders)", what,
             (unsigned long long)line, poison, hex(data).c_str(), want.poison, hex(want.data).c_str(),
             o.versions.size() - 1 - o.floor, s.orders.size());
}

void RefModel::poison_line(uint64_t line) {
  LineState& s = state(line);
  uint64_t serial = ++write_serial_;
  for (Order& o : s.orders) {
    MemLine v = o.versions.back().value;
    v.poison = true;
    o.versions.push_back({v, serial, Line(), 0, true, kFromFixed});
    o.floor = o.versions.size() - 1;
  }
  merge_orders(line, s);
}

void RefModel::lose_lines() {
  for (auto& [line, s] : lines_) s.unchecked = true;
}

void RefModel::forget(uint64_t line) { state(line).unchecked = true; }

void RefModel::resync(const std::set<uint64_t>& uncertain) {
  for (auto& [line, s] : lines_) {
    s.orders.assign(1, Order());
    s.orders.front().versions.push_back({initial(line), 0});
    if (uncertain.count(line)) s.unchecked = true;
  }
  open_writes_.clear();
  open_hm_writes_.clear();
  hm_write_serials_.clear();
  hm_writes_per_line_.clear();
  hm_acks_.clear();
  hm_acks_used_.clear();
  open_reads_.clear();
  read_marks_.clear();
  host_reads_.clear();
  hm_reads_per_line_.clear();
}

// An accelerator read is ordered after every accelerator write accepted before
// it, and in a free order against the host writes after those. An accelerator
// write accepted after the read does not bound it: a host write can pass both
// while they are parked and leave the read ahead of that write (BI-E-08).
std::vector<MemLine> RefModel::read_window(const Order& o, uint64_t mark) const {
  size_t lo = o.floor;
  for (size_t i = o.floor; i < o.versions.size(); i++)
    if (o.versions[i].from != kFromHost && o.versions[i].serial <= mark) lo = i;
  std::vector<MemLine> values;
  for (size_t i = lo; i < o.versions.size(); i++) values.push_back(o.versions[i].value);
  return values;
}

// At its address handshake a read keeps its exact expectation where only one value is possible
void RefModel::add_read_values(AxiTxn& t, uint64_t line, bool at_address) {
  std::vector<MemLine> values;
  uint64_t mark = read_marks_.count(&t) ? read_marks_.at(&t) : write_serial_;
  for (const Order& o : state(line).orders)
    for (const MemLine& v : read_window(o, mark))
      if (std::none_of(values.begin(), values.end(), [&](const MemLine& x) { return x.poison == v.poison && x.data == v.data; }))
        values.push_back(v);
  if (at_address && values.size() < 2 && t.alternatives.find(line) == t.alternatives.end()) return;
  std::vector<MemLine>& alt = t.alternatives[line];
  for (const MemLine& v : values)
    if (std::none_of(alt.begin(), alt.end(), [&](const MemLine& x) { return x.poison == v.poison && x.data == v.data; }))
      alt.push_back(v);
}

// ACCELERATOR PORTS

void RefModel::axi_addr(AxiTxn& t) {
  unsigned bus = build_.bus_bytes;
  if (!t.write) {
    t.expect.assign(t.beat_count(), Beat());
    t.expect_poison.assign(t.beat_count(), 0);
    for (unsigned n = 0; n < t.beat_count(); n++) {
      unsigned lo, hi;
      beat_lanes(t, n, bus, lo, hi);
      uint64_t base = beat_addr(t, n) & ~uint64_t(bus - 1);
      uint64_t line = (base + lo) >> kLineShift;
      MemLine v = current(line);
      for (unsigned l = lo; l <= hi; l++) {
        uint64_t a = base + l;
        t.expect[n].set_byte(l, v.data.byte(unsigned(a & 63)));
        t.expect[n].strb |= uint64_t(1) << l;
      }
      t.expect_poison[n] = v.poison;
    }

    read_marks_[&t] = write_serial_;
    for (uint64_t line : lines_of_read(t)) {
      open_reads_[line].insert(&t);
      add_read_values(t, line, true);
    }
    return;
  }

  // Consecutive beats in one line form one line operation
  struct Op {
    uint64_t line;
    Line data;
    LineMask mask = 0;
  };
  std::vector<Op> ops;
  std::set<uint64_t> poisoned;
  for (unsigned n = 0; n < t.beat_count(); n++) {
    unsigned lo, hi;
    beat_lanes(t, n, bus, lo, hi);
    uint64_t base = beat_addr(t, n) & ~uint64_t(bus - 1);
    uint64_t line = (base + lo) >> kLineShift;
    const Beat& b = t.beats[n];
    if (b.user) poisoned.insert(line);
    if (ops.empty() || ops.back().line != line) ops.push_back({line, Line(), 0});
    Op& op = ops.back();
    for (unsigned l = 0; l < bus; l++) {
      if (!((b.strb >> l) & 1)) continue;
      unsigned offset = unsigned((base + l) & 63);
      op.data.set_byte(offset, b.byte(l));
      op.mask |= uint64_t(1) << offset;
    }
  }
  auto& open = open_writes_[&t];
  for (auto& op : ops) {
    uint64_t serial = ++write_serial_;
    Version v{MemLine(), serial, op.data, op.mask, poisoned.count(op.line) != 0, int(t.port)};
    place(op.line, v, in_window(op.line) && device_bias(op.line), false);
    open.push_back({op.line, serial});
  }
}

void RefModel::axi_done(AxiTxn& t) {
  if (t.write) {
    writes_done++;
    chk_.check(t.bresp == kOkay, "port %u ID %u: BRESP %u for the write at 0x%llx, expected OKAY", t.port, t.id, t.bresp,
               (unsigned long long)t.addr);
    auto it = open_writes_.find(&t);
    if (it == open_writes_.end()) return;
    for (auto& op : it->second) retire(op.line, op.serial);
    open_writes_.erase(it);
    return;
  }

  reads_checked++;
  read_marks_.erase(&t);
  for (uint64_t line : lines_of_read(t)) {
    auto it = open_reads_.find(line);
    if (it == open_reads_.end()) continue;
    it->second.erase(&t);
    if (it->second.empty()) open_reads_.erase(it);
  }
  unsigned bus = build_.bus_bytes;
  unsigned user_all = (1u << (bus / 8)) - 1;
  for (unsigned n = 0; n < t.beat_count() && n < t.beats.size(); n++) {
    const Beat& got = t.beats[n];
    const Beat& want = t.expect[n];
    unsigned lo, hi;
    beat_lanes(t, n, bus, lo, hi);
    uint64_t line = ((beat_addr(t, n) & ~uint64_t(bus - 1)) + lo) >> kLineShift;
    bool poison = t.expect_poison[n] || (containment && got.t_presented >= containment_since);
    bool unchecked = state(line).unchecked;
    beats_checked++;
    if (allow_any_poison && got.resp == kSlvErr) continue;
    auto alt = t.alternatives.find(line);
    if (alt != t.alternatives.end()) {
      uint64_t base = beat_addr(t, n) & ~uint64_t(bus - 1);
      bool fits = false;
      for (const MemLine& v : alt->second) {
        if (v.poison || (containment && got.t_presented >= containment_since)) {
          fits |= got.resp == kSlvErr && got.user == user_all;
          continue;
        }
        bool same = got.resp == kOkay && got.user == 0;
        for (unsigned l = lo; l <= hi && same; l++) same = got.byte(l) == v.data.byte(unsigned((base + l) & 63));
        fits |= same;
      }
      if (fits) continue;
    }
    if (poison) {
      poisoned_beats++;
      chk_.check(got.resp == kSlvErr && got.user == user_all,
                 "port %u ID %u read 0x%llx beat %u (line 0x%llx): RRESP %u RUSER 0x%x, expected SLVERR with every RUSER bit for a "
                 "poisoned line",
                 t.port, t.id, (unsigned long long)t.addr, n, (unsigned long long)line, got.resp, got.user);
      continue;
    }
    if (!chk_.check(got.resp == kOkay && got.user == 0,
                    "port %u ID %u read 0x%llx beat %u (line 0x%llx): RRESP %u RUSER 0x%x, expected OKAY and no poison", t.port,
                    t.id, (unsigned long long)t.addr, n, (unsigned long long)line, got.resp, got.user))
      continue;
    if (unchecked) continue;
    for (unsigned l = lo; l <= hi; l++) {
      if (got.byte(l) != want.byte(l)) {
        chk_.error("port %u ID %u read 0x%llx len %u size %u burst %u beat %u lane %u (line 0x%llx): got 0x%02x, expected 0x%02x",
                   t.port, t.id, (unsigned long long)t.addr, t.len, t.size, t.burst, n, l, (unsigned long long)line,
                   got.byte(l), want.byte(l));
        break;
      }
    }
  }
}

std::vector<uint64_t> RefModel::lines_of_read(const AxiTxn& t) const {
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < t.beat_count(); n++) {
    uint64_t line = beat_addr(t, n) >> kLineShift;
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  return lines;
}

// HOST MEMORY PORT
// A write becomes a version of its line at its request handshake. A read
// returns a version from after every host write accepted before it and every
// write that had completed at its handshake, and from before every host write
// accepted after it. Against the open accelerator writes of a device-bias line
// both are in a free order (Ordering and races), so each order of the line
// gives the read a window of versions.

bool RefModel::hm_write_open(uint64_t line) const {
  auto it = hm_writes_per_line_.find(line);
  return it != hm_writes_per_line_.end() && it->second > 0;
}

bool RefModel::value_matches(const MemLine& want, const Line& data, bool poison) const {
  return want.poison == poison && (poison || want.data == data);
}

std::vector<MemLine> RefModel::host_read_window(const Order& o, const HmAccess& a, const HostRead& r) const {
  size_t lo = 0, hi = o.versions.size();
  for (size_t i = 0; i < o.versions.size(); i++) {
    const Version& v = o.versions[i];
    if (r.seen.count(v.serial)) lo = i;
    bool later_host = v.from == kFromHost && v.serial > a.serial_mark;
    if ((later_host || r.passed.count(v.serial)) && i < hi) hi = i;
  }
  std::vector<MemLine> values;
  for (size_t i = lo; i < hi; i++) values.push_back(o.versions[i].value);
  return values;
}

void RefModel::hm_accept(HmAccess& a) {
  if (a.write) {
    if (!in_window(a.line)) return;

    // A write-back carries a version the line already has, and accelerator writes accepted before it may still
    // wait for the line's ownership, so it makes no new version.
    if (a.origin == kHmWriteBack) {
      check_line(a.line, a.data, a.poison, "host write-back");
      open_hm_writes_[a.tag].push_back({a.line, 0});
      hm_writes_per_line_[a.line]++;
      a.expect_error = hbm_.error_writes.count(hbm_addr(a.line) >> kLineShift) && hbm_.error_writes.at(hbm_addr(a.line) >> kLineShift);
      return;
    }

    // The host writes a host-bias line only while the device does not own it, and the device performs an
    // accelerator write of the line only after the host's GO-E, which waits for the host write's completion.
    // An accelerator write accepted earlier is therefore performed after the host write.
    uint64_t serial = ++write_serial_;
    bool ahead = home(a.line) == kHostBiasDevice || (host_write_first && host_write_first(a));
    place(a.line, Version{MemLine(), serial, a.data, a.mask, a.poison, kFromHost}, !ahead, ahead);
    open_hm_writes_[a.tag].push_back({a.line, serial});
    hm_write_serials_.insert(serial);
    hm_writes_per_line_[a.line]++;
    a.expect_error = hbm_.error_writes.count(hbm_addr(a.line) >> kLineShift) && hbm_.error_writes.at(hbm_addr(a.line) >> kLineShift);
    a.acks_at_accept = hm_acks_[a.line];

    // Accelerator reads in flight may be ordered after this write
    for (AxiTxn* t : open_reads_[a.line]) add_read_values(*t, a.line, false);
    return;
  }
  a.candidates.clear();
  if (in_window(a.line)) {
    LineState& s = state(a.line);
    a.serial_mark = write_serial_;
    HostRead& r = host_reads_[&a];
    r = HostRead();
    bool passes = host_read_first && host_read_first(a);
    for (const Order& o : s.orders)
      for (size_t i = 0; i < o.versions.size(); i++) {
        const Version& v = o.versions[i];
        if (i <= o.floor || v.from == kFromHost) r.seen.insert(v.serial);
        if (passes && i > o.floor && v.from >= 0) r.passed.insert(v.serial);
      }
    for (const Order& o : s.orders)
      for (const MemLine& v : host_read_window(o, a, r)) a.candidates.push_back(v);
    hm_reads_per_line_[a.line]++;
    a.expect_keep = !device_bias(a.line);
    uint64_t hbm_line = hbm_addr(a.line) >> kLineShift;
    a.injected = hbm_.poison_reads.count(hbm_line) || (hbm_.error_reads.count(hbm_line) && hbm_.error_reads.at(hbm_line));
  } else {
    MemLine outside;
    outside.poison = true;
    a.candidates.push_back(outside);
    a.expect_keep = false;
  }
}

void RefModel::hm_done(HmAccess& a) {
  if (a.write) {
    hm_writes_checked++;
    chk_.check(a.error == a.expect_error, "host memory write of line 0x%llx: error bit %d, expected %d", (unsigned long long)a.line,
               a.error, a.expect_error);
    if (a.error) hm_errors_seen++;
    auto it = open_hm_writes_.find(a.tag);
    if (it == open_hm_writes_.end()) return;
    for (auto& op : it->second) {
      // The completion follows the HBM write response (HP-E-16)
      uint64_t& used = hm_acks_used_[op.line];
      if (chk_.check(hm_acks_[op.line] > used, "host memory write of line 0x%llx completed before HBM acknowledged a write of it",
                     (unsigned long long)op.line))
        used++;
      if (--hm_writes_per_line_[op.line] == 0) hm_writes_per_line_.erase(op.line);
      retire(op.line, op.serial);

      // A failed HBM write leaves the line as HBM holds it, which the model cannot tell
      if (a.error) state(op.line).unchecked = true;
    }
    open_hm_writes_.erase(it);
    return;
  }

  // The read's window, taken before its bookkeeping is dropped
  HostRead r;
  auto open = host_reads_.find(&a);
  if (open != host_reads_.end()) {
    r = open->second;
    host_reads_.erase(open);
    auto count = hm_reads_per_line_.find(a.line);
    if (count != hm_reads_per_line_.end() && --count->second == 0) hm_reads_per_line_.erase(count);
  }

  hm_reads_checked++;
  const char* what = "host memory read";
  int keep = keep_rule ? keep_rule(a) : int(a.expect_keep);
  if (keep >= 0)
    chk_.check(a.keep == (keep != 0), "%s of line 0x%llx: keep %d, expected %d", what, (unsigned long long)a.line, a.keep, keep);
  if (a.cpl_poison) hm_poisoned_reads++;
  if (!in_window(a.line)) {
    chk_.check(a.cpl_poison, "%s of line 0x%llx outside device memory: poison %d, expected 1", what, (unsigned long long)a.line,
               a.cpl_poison);
    return;
  }
  if (containment && a.t_cpl_presented >= containment_since) {
    chk_.check(a.cpl_poison, "%s of line 0x%llx first presented under containment: poison %d, expected 1", what,
               (unsigned long long)a.line, a.cpl_poison);
    return;
  }
  if (state(a.line).unchecked || (a.injected && a.cpl_poison)) return;

  // The orders whose window holds the value stay
  LineState& s = state(a.line);
  std::vector<Order> fit;
  std::vector<MemLine> allowed = a.candidates;
  for (const Order& o : s.orders) {
    std::vector<MemLine> values = host_read_window(o, a, r);
    for (const MemLine& v : values)
      if (std::none_of(allowed.begin(), allowed.end(), [&](const MemLine& x) { return value_matches(x, v.data, v.poison); }))
        allowed.push_back(v);
    if (std::any_of(values.begin(), values.end(), [&](const MemLine& v) { return value_matches(v, a.cpl_data, a.cpl_poison); }))
      fit.push_back(o);
  }
  if (!fit.empty()) {
    orders_dropped += s.orders.size() - fit.size();
    if (fit.size() < s.orders.size()) s.orders = std::move(fit);
    merge_orders(a.line, s);
    return;
  }

  // A line dropped by maintenance or a flip while the read was open has lost the versions it may return
  for (const MemLine& v : a.candidates)
    if (value_matches(v, a.cpl_data, a.cpl_poison)) return;
  const MemLine& want = allowed.empty() ? s.orders.front().versions.back().value : allowed.back();
  chk_.error("%s of line 0x%llx: poison %d data %s, expected poison %d data %s (or one of %zu other values, in %zu orders)", what,
             (unsigned long long)a.line, a.cpl_poison, hex(a.cpl_data).c_str(), want.poison, hex(want.data).c_str(),
             allowed.empty() ? 0 : allowed.size() - 1, s.orders.size());
}

// DEVICE MEMORY

void RefModel::hbm_read(unsigned id, uint64_t addr) {
  unsigned client = (id >> 8) & 3;
  uint64_t line = (devmem_base + addr) >> kLineShift;
  switch (client) {
    case 0:
      if (!chk_.check(addr < devmem_size, "HBM fill read of 0x%llx outside device memory", (unsigned long long)addr)) return;
      chk_.check(device_bias(line) || host_.device_owns(line),
                 "HBM fill of host-bias line 0x%llx without a GO-E from the host for it", (unsigned long long)line);
      break;
    case 1:
      chk_.error("HBM read from the victim client, ID 0x%03x", id);
      break;
    case 2: {
      uint64_t table_bytes = ((devmem_size >> kPageShift) + 63) / 64 * 8;
      chk_.check(addr >= (bias_table_base & ~uint64_t(63)) && addr < bias_table_base + table_bytes,
                 "HBM bias read of 0x%llx outside the bias table", (unsigned long long)addr);
      break;
    }
    default:
      chk_.check(addr < devmem_size, "HBM host memory engine read of 0x%llx outside device memory", (unsigned long long)addr);
  }
}

void RefModel::hbm_write(unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
  unsigned client = (id >> 8) & 3;
  uint64_t line = (devmem_base + addr) >> kLineShift;
  switch (client) {
    case 0:
      chk_.error("HBM write from the bank fill client, ID 0x%03x", id);
      break;
    case 1:
      if (!chk_.check(addr < devmem_size, "HBM victim write of 0x%llx outside device memory", (unsigned long long)addr)) return;
      chk_.check(device_bias(line), "HBM victim write of host-bias line 0x%llx", (unsigned long long)line);
      chk_.check(strb == kFullMask, "HBM victim write of line 0x%llx with strobes 0x%016llx", (unsigned long long)line,
                 (unsigned long long)strb);
      check_line(line, data, poison, "HBM victim write");
      break;
    case 2:
      chk_.error("HBM bias table write to 0x%llx with no flip commanded", (unsigned long long)addr);
      break;
    default: {
      if (!chk_.check(addr < devmem_size, "HBM host memory engine write of 0x%llx outside device memory", (unsigned long long)addr))
        return;
      chk_.check(hm_write_open(line), "HBM host memory engine write of line 0x%llx with no host write of it open",
                 (unsigned long long)line);

      // The line as HBM will hold it must be a version the host write made or came after
      uint64_t hbm_line = addr >> kLineShift;
      if (hbm_.error_writes.count(hbm_line) && hbm_.error_writes.at(hbm_line)) return;
      MemLine after = hbm_.read(addr);
      merge(after.data, data, strb);
      if (poison)
        after.poison = true;
      else if (strb == kFullMask)
        after.poison = false;
      check_line(line, after.data, after.poison, "HBM image after a host memory engine write");
    }
  }
}

void RefModel::hbm_write_done(unsigned id, uint64_t addr, unsigned) {
  if (((id >> 8) & 3) != 3) return;
  hm_acks_[(devmem_base + addr) >> kLineShift]++;
}

// FINAL IMAGES

unsigned RefModel::check_images() {
  unsigned wrong = 0;
  for (uint64_t line : touched_) {
    LineState& s = state(line);
    if (s.unchecked) continue;
    MemLine got = in_window(line) ? hbm_.read(hbm_addr(line)) : host_.read(line);
    images_checked++;
    bool fits = false;
    for (const Order& o : s.orders) {
      const MemLine& want = o.versions.back().value;
      fits |= got.poison == want.poison && (want.poison || got.data == want.data);
    }
    if (fits) continue;
    const MemLine& want = s.orders.front().versions.back().value;
    if (++wrong <= 8)
      chk_.error("final %s image of line 0x%llx: poison %d data %s, expected poison %d data %s (or the last version of %zu other orders)",
                 in_window(line) ? "device memory" : "host memory", (unsigned long long)line, got.poison, hex(got.data).c_str(),
                 want.poison, hex(want.data).c_str(), s.orders.size() - 1);
  }
  if (wrong > 8) chk_.error("%u lines in all differ in the final images", wrong);
  return wrong;
}

}  // namespace hdc
