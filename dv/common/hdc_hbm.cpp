#include "hdc_hbm.h"

#include <algorithm>

namespace hdc {

HbmModel::HbmModel(Checker& chk, Rng& rng) : chk_(chk), rng_(rng) {}

Line HbmModel::pattern(uint64_t hbm_addr) {
  Line l;
  uint64_t line = hbm_addr >> kLineShift;
  for (unsigned i = 0; i < kLineWords; i++) l.w[i] = (line * 0x9e3779b97f4a7c15ull) ^ (uint64_t(i) << 56) ^ 0x4842'4d00'0000'0000ull;
  return l;
}

HbmLine HbmModel::read(uint64_t hbm_addr) const {
  auto it = image_.find(hbm_addr >> kLineShift);
  if (it != image_.end()) return it->second;
  HbmLine l;
  l.data = pattern(hbm_addr);
  return l;
}

void HbmModel::write(uint64_t hbm_addr, const Line& data, uint64_t strb, bool poison_set, bool full_clear) {
  HbmLine l = read(hbm_addr);
  merge(l.data, data, strb);
  if (poison_set)
    l.poison = true;
  else if (full_clear && strb == kFullMask)
    l.poison = false;
  image_[hbm_addr >> kLineShift] = l;
}

void HbmModel::reset() {
  aw_.clear();
  w_.clear();
  read_wait_.clear();
  write_wait_.clear();
  read_ids_.clear();
  write_ids_.clear();
  r_index_ = b_index_ = -1;
  out = HbmOut();
}

void HbmModel::edge(const HbmIn& in) {
  uint64_t now = chk_.cycle;

  // RESPONSES TAKEN
  if (out.rvalid && in.rready) {
    Pending p = read_wait_[r_index_];
    read_wait_.erase(read_wait_.begin() + r_index_);
    read_ids_.erase(p.id);
    handshakes++;
    out.rvalid = false;
  }
  if (out.bvalid && in.bready) {
    Pending p = write_wait_[b_index_];
    write_wait_.erase(write_wait_.begin() + b_index_);
    write_ids_.erase(p.id);
    handshakes++;
    if (on_write_done) on_write_done(p.id, p.addr, out.bresp);
    out.bvalid = false;
  }

  // REQUESTS TAKEN
  auto check_shape = [&](const char* ch, unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    chk_.check(len == 0 && size == 6 && burst == 1, "HBM %s ID 0x%x: len %u size %u burst %u, expected one 64-byte INCR beat", ch,
               id, len, size, burst);
    chk_.check((addr & 63) == 0, "HBM %s ID 0x%x: address 0x%llx not line aligned", ch, id, (unsigned long long)addr);
  };
  if (in.arvalid && out.arready) {
    check_shape("AR", in.arid, in.araddr, in.arlen, in.arsize, in.arburst);
    chk_.check(!read_ids_.count(in.arid), "HBM AR ID 0x%x reused while outstanding", in.arid);
    read_ids_.insert(in.arid);
    read_wait_.push_back({now + knobs.read_latency + rng_.below(knobs.jitter + 1), in.arid, in.araddr & ~uint64_t(63)});
    reads++;
    handshakes++;
    if (on_read) on_read(in.arid, in.araddr & ~uint64_t(63));
  }
  if (in.awvalid && out.awready) {
    check_shape("AW", in.awid, in.awaddr, in.awlen, in.awsize, in.awburst);
    chk_.check(!write_ids_.count(in.awid), "HBM AW ID 0x%x reused while outstanding", in.awid);
    write_ids_.insert(in.awid);
    aw_.push_back({0, in.awid, in.awaddr & ~uint64_t(63)});
    handshakes++;
  }
  if (in.wvalid && out.wready) {
    chk_.check(in.wlast, "HBM W beat without WLAST");
    chk_.check(in.wuser == 0 || in.wuser == 0xff, "HBM W: WUSER 0x%02x is not the line poison on every bit", in.wuser);
    w_.push_back({in.wdata, in.wstrb, in.wuser});
    handshakes++;
  }
  pair_writes();

  drive();
}

void HbmModel::pair_writes() {
  while (!aw_.empty() && !w_.empty()) {
    Pending a = aw_.front();
    WriteBeat w = w_.front();
    aw_.pop_front();
    w_.pop_front();
    bool poison = w.user != 0;
    uint64_t line = a.addr >> kLineShift;
    auto err = error_writes.find(line);
    if (on_write) on_write(a.id, a.addr, w.data, w.strb, poison);
    if (err == error_writes.end() || err->second == 0) write(a.addr, w.data, w.strb, poison, true);
    writes++;
    a.due = chk_.cycle + knobs.write_latency + rng_.below(knobs.jitter + 1);
    write_wait_.push_back(a);
  }
}

void HbmModel::drive() {
  uint64_t now = chk_.cycle;

  // READ DATA
  // The earliest due response of any ID goes next, so IDs overtake each other.
  if (!out.rvalid && !rng_.chance(knobs.response_idle)) {
    int best = -1;
    for (size_t i = 0; i < read_wait_.size(); i++)
      if (read_wait_[i].due <= now && (best < 0 || read_wait_[i].due < read_wait_[best].due)) best = int(i);
    if (best >= 0) {
      r_index_ = best;
      const Pending& p = read_wait_[best];
      HbmLine l = read(p.addr);
      uint64_t line = p.addr >> kLineShift;
      out.rvalid = true;
      out.rid = p.id;
      out.rdata = l.data;
      out.rlast = true;
      out.ruser = (l.poison || poison_reads.count(line)) ? 0xff : 0;
      auto err = error_reads.find(line);
      out.rresp = err != error_reads.end() ? err->second : 0;
    }
  }

  // WRITE RESPONSE
  if (!out.bvalid && !rng_.chance(knobs.response_idle)) {
    int best = -1;
    for (size_t i = 0; i < write_wait_.size(); i++)
      if (write_wait_[i].due <= now && (best < 0 || write_wait_[i].due < write_wait_[best].due)) best = int(i);
    if (best >= 0) {
      b_index_ = best;
      out.bvalid = true;
      out.bid = write_wait_[best].id;
      auto err = error_writes.find(write_wait_[best].addr >> kLineShift);
      out.bresp = err != error_writes.end() ? err->second : 0;
    }
  }

  // REQUEST READY
  out.arready = !rng_.chance(knobs.ready_stall);
  out.awready = !rng_.chance(knobs.ready_stall);
  out.wready = !rng_.chance(knobs.ready_stall);
}

}  // namespace hdc
