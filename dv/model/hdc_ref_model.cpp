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

// LINE VERSIONS

MemLine RefModel::initial(uint64_t line) const {
  if (in_window(line)) return hbm_.read(hbm_addr(line));
  return host_.read(line);
}

RefModel::LineState& RefModel::state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState& s = lines_[line];
  s.versions.push_back({initial(line), 0});
  touched_.insert(line);
  return s;
}

MemLine RefModel::current(uint64_t line) { return state(line).versions.back().value; }

void RefModel::apply(uint64_t line, const Line& data, LineMask mask, bool poison, bool clear_by_mask, uint64_t serial) {
  LineState& s = state(line);
  MemLine v = s.versions.back().value;
  merge(v.data, data, mask);
  if (poison)
    v.poison = true;
  else if (clear_by_mask && mask == kFullMask)
    v.poison = false;
  s.versions.push_back({v, serial, data, mask, poison});
}

bool RefModel::matches(const MemLine& v, const Line& data, bool poison) const {
  if (containment && poison) return true;
  return v.poison == poison && (poison || v.data == data);
}

void RefModel::check_line(uint64_t line, const Line& data, bool poison, const char* what) {
  LineState& s = state(line);
  if (s.unchecked) return;
  for (size_t i = s.floor; i < s.versions.size(); i++)
    if (matches(s.versions[i].value, data, poison)) return;
  const MemLine& want = s.versions.back().value;
  chk_.error("%s of line 0x%llx: poison %d data %s, expected poison %d data %s (or one of %zu older versions)", what,
             (unsigned long long)line, poison, hex(data).c_str(), want.poison, hex(want.data).c_str(),
             s.versions.size() - 1 - s.floor);
}

void RefModel::poison_line(uint64_t line) {
  LineState& s = state(line);
  MemLine v = s.versions.back().value;
  v.poison = true;
  s.versions.push_back({v, ++write_serial_, Line(), 0, true});
  s.floor = s.versions.size() - 1;
}

void RefModel::lose_lines() {
  for (auto& [line, s] : lines_) s.unchecked = true;
}

void RefModel::forget(uint64_t line) { state(line).unchecked = true; }

void RefModel::resync(const std::set<uint64_t>& uncertain) {
  for (auto& [line, s] : lines_) {
    MemLine image = initial(line);
    s.versions.assign(1, {image, 0});
    s.floor = 0;
    if (uncertain.count(line)) s.unchecked = true;
  }
  open_writes_.clear();
  open_hm_writes_.clear();
  hm_write_serials_.clear();
  hm_writes_per_line_.clear();
  hm_acks_.clear();
  hm_acks_used_.clear();
  open_reads_.clear();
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

    // A read of a line with a host write in flight may see the line before or after that write
    for (uint64_t line : lines_of_read(t)) {
      open_reads_[line].insert(&t);
      if (!hm_write_open(line)) continue;
      LineState& s = state(line);
      for (size_t i = s.floor; i < s.versions.size(); i++) t.alternatives[line].push_back(s.versions[i].value);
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
    apply(op.line, op.data, op.mask, poisoned.count(op.line) != 0, true, serial);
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
    for (auto& op : it->second) {
      LineState& s = state(op.line);
      for (size_t i = s.floor; i < s.versions.size(); i++)
        if (s.versions[i].serial == op.serial) s.floor = std::max(s.floor, i);
      if (s.floor > 0) {
        s.versions.erase(s.versions.begin(), s.versions.begin() + long(s.floor));
        s.floor = 0;
      }
    }
    open_writes_.erase(it);
    return;
  }

  reads_checked++;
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
// A write becomes a version of its line at its request handshake. A read may return
// any version from the oldest one it can still see at its handshake to the newest at
// its completion, except versions made by host writes accepted after it.

// The host writes a host-bias line only while the device does not own it, and the device performs
// an accelerator write of the line only after the host's GO-E, which waits for the host write's
// completion. An accelerator write accepted earlier is therefore performed after the host write.
void RefModel::insert_ahead_of_open_writes(uint64_t line, const HmAccess& a, uint64_t serial) {
  std::set<uint64_t> open;
  for (auto& [txn, ops] : open_writes_)
    for (const WriteOp& op : ops)
      if (op.line == line) open.insert(op.serial);
  LineState& s = state(line);
  size_t first = s.versions.size();
  for (size_t i = s.floor; i < s.versions.size(); i++)
    if (open.count(s.versions[i].serial)) {
      first = i;
      break;
    }
  std::vector<Version> later(s.versions.begin() + long(first), s.versions.end());
  s.versions.resize(first);
  apply(line, a.data, a.mask, a.poison, true, serial);
  for (const Version& v : later) apply(line, v.data, v.mask, v.poison, true, v.serial);
}

bool RefModel::hm_write_open(uint64_t line) const {
  auto it = hm_writes_per_line_.find(line);
  return it != hm_writes_per_line_.end() && it->second > 0;
}

bool RefModel::value_matches(const MemLine& want, const Line& data, bool poison) const {
  return want.poison == poison && (poison || want.data == data);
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
    uint64_t serial = ++write_serial_;
    if (home(a.line) == kHostBiasDevice || (host_write_first && host_write_first(a)))
      insert_ahead_of_open_writes(a.line, a, serial);
    else
      apply(a.line, a.data, a.mask, a.poison, true, serial);
    open_hm_writes_[a.tag].push_back({a.line, serial});
    hm_write_serials_.insert(serial);
    hm_writes_per_line_[a.line]++;
    a.expect_error = hbm_.error_writes.count(hbm_addr(a.line) >> kLineShift) && hbm_.error_writes.at(hbm_addr(a.line) >> kLineShift);
    a.acks_at_accept = hm_acks_[a.line];

    // Accelerator reads in flight may be ordered after this write
    MemLine now = current(a.line);
    for (AxiTxn* t : open_reads_[a.line]) t->alternatives[a.line].push_back(now);
    return;
  }
  a.candidates.clear();
  if (in_window(a.line)) {
    // Every host write accepted before the read, or in its cycle, is seen by it
    LineState& s = state(a.line);
    size_t oldest = s.floor;
    for (size_t i = s.floor; i < s.versions.size(); i++)
      if (hm_write_serials_.count(s.versions[i].serial)) oldest = i;
    for (size_t i = oldest; i < s.versions.size(); i++) a.candidates.push_back(s.versions[i].value);
    a.serial_mark = write_serial_;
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
      LineState& s = state(op.line);
      for (size_t i = s.floor; i < s.versions.size(); i++)
        if (s.versions[i].serial == op.serial) s.floor = std::max(s.floor, i);

      // The completion follows the HBM write response (HP-E-16)
      uint64_t& used = hm_acks_used_[op.line];
      if (chk_.check(hm_acks_[op.line] > used, "host memory write of line 0x%llx completed before HBM acknowledged a write of it",
                     (unsigned long long)op.line))
        used++;
      if (--hm_writes_per_line_[op.line] == 0) hm_writes_per_line_.erase(op.line);

      // A failed HBM write leaves the line as HBM holds it, which the model cannot tell
      if (a.error) s.unchecked = true;
    }
    open_hm_writes_.erase(it);
    return;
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

  std::vector<MemLine> allowed = a.candidates;
  LineState& s = state(a.line);
  for (const Version& v : s.versions)
    if (v.serial > a.serial_mark && !hm_write_serials_.count(v.serial)) allowed.push_back(v.value);
  for (const MemLine& v : allowed)
    if (value_matches(v, a.cpl_data, a.cpl_poison)) return;
  const MemLine& want = allowed.back();
  chk_.error("%s of line 0x%llx: poison %d data %s, expected poison %d data %s (or one of %zu other versions)", what,
             (unsigned long long)a.line, a.cpl_poison, hex(a.cpl_data).c_str(), want.poison, hex(want.data).c_str(),
             allowed.size() - 1);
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
    const MemLine& want = s.versions.back().value;
    MemLine got = in_window(line) ? hbm_.read(hbm_addr(line)) : host_.read(line);
    images_checked++;
    if (got.poison == want.poison && (want.poison || got.data == want.data)) continue;
    if (++wrong <= 8)
      chk_.error("final %s image of line 0x%llx: poison %d data %s, expected poison %d data %s",
                 in_window(line) ? "device memory" : "host memory", (unsigned long long)line, got.poison,
                 hex(got.data).c_str(), want.poison, hex(want.data).c_str());
  }
  if (wrong > 8) chk_.error("%u lines in all differ in the final images", wrong);
  return wrong;
}

}  // namespace hdc
