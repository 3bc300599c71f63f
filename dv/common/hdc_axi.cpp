#include "hdc_axi.h"

namespace hdc {

// BURST ADDRESSING

uint64_t beat_addr(const AxiTxn& t, unsigned n) {
  uint64_t bytes = uint64_t(1) << t.size;
  uint64_t aligned = t.addr & ~(bytes - 1);
  switch (t.burst) {
    case kFixed:
      return t.addr;
    case kWrap: {
      uint64_t total = bytes * (t.len + 1);
      uint64_t lower = (t.addr / total) * total;
      uint64_t a = t.addr + n * bytes;
      if (a >= lower + total) a -= total;
      return a;
    }
    default:
      return n == 0 ? t.addr : aligned + n * bytes;
  }
}

void beat_lanes(const AxiTxn& t, unsigned n, unsigned bus_bytes, unsigned& lo, unsigned& hi) {
  uint64_t bytes = uint64_t(1) << t.size;
  uint64_t a = beat_addr(t, n);
  uint64_t aligned = a & ~(bytes - 1);
  lo = unsigned(a % bus_bytes);
  hi = unsigned(aligned % bus_bytes + bytes - 1);
}

bool burst_legal(const AxiTxn& t, unsigned bus_bytes, std::string* why) {
  auto fail = [&](const char* text) {
    if (why) *why = text;
    return false;
  };
  uint64_t bytes = uint64_t(1) << t.size;
  if (bytes > bus_bytes) return fail("size wider than the bus");
  if (t.len > 255) return fail("len above 255");
  if (t.burst == kWrap) {
    if (t.len != 1 && t.len != 3 && t.len != 7 && t.len != 15) return fail("wrap length");
    if (t.addr % bytes) return fail("unaligned wrap");
  }
  if (t.burst == kFixed && t.len > 15) return fail("fixed length");
  if (t.burst == kIncr) {
    uint64_t aligned = t.addr & ~(bytes - 1);
    uint64_t end = aligned + bytes * (t.len + 1) - 1;
    if ((t.addr >> 12) != (end >> 12)) return fail("crosses 4 KiB");
  }
  if (t.burst > kWrap) return fail("reserved burst type");
  return true;
}

// MASTER

AxiMaster::AxiMaster(Checker& chk, Rng& rng, unsigned port, unsigned bus_bytes, unsigned ids)
    : chk_(chk), rng_(rng), port_(port), bus_bytes_(bus_bytes), reads_(ids), writes_(ids), r_beat_(ids, 0) {}

void AxiMaster::push(const AxiTxnPtr& txn) {
  txn->port = port_;
  txn->serial = ++serial_;
  txn->t_queued = chk_.cycle;
  txn->done = false;
  txn->addressed = false;
  txn->wbeats_sent = 0;
  std::string why;
  if (!burst_legal(*txn, bus_bytes_, &why)) chk_.error("port %u: test built an illegal burst (%s)", port_, why.c_str());
  if (txn->write) {
    if (txn->beats.size() != txn->beat_count()) chk_.error("port %u: write burst has %zu beats for len %u", port_, txn->beats.size(), txn->len);
    aw_queue_.push_back(txn);
    w_queue_.push_back(txn);
  } else {
    txn->beats.clear();
    ar_queue_.push_back(txn);
  }
}

bool AxiMaster::idle() const {
  return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && reads_out_ == 0 && writes_out_ == 0;
}

std::vector<AxiTxnPtr> AxiMaster::outstanding() const {
  std::vector<AxiTxnPtr> list;
  for (auto& q : reads_) list.insert(list.end(), q.begin(), q.end());
  for (auto& q : writes_) list.insert(list.end(), q.begin(), q.end());
  return list;
}

void AxiMaster::reset() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  for (auto& q : reads_) q.clear();
  for (auto& q : writes_) q.clear();
  for (auto& b : r_beat_) b = 0;
  reads_out_ = writes_out_ = 0;
  r_was_valid_ = false;
  r_presented_ = 0;
  r_locked_id_ = -1;
  out = AxiMasterOut();
}

void AxiMaster::edge(const AxiSlaveOut& in) {
  // HANDSHAKES OF THIS EDGE
  if (out.awvalid && in.awready) {
    AxiTxnPtr t = aw_queue_.front();
    aw_queue_.pop_front();
    t->t_addr = chk_.cycle;
    t->addressed = true;
    writes_[t->id].push_back(t);
    writes_out_++;
    handshakes++;
    out.awvalid = false;
    if (on_addr) on_addr(t);
  }
  if (out.arvalid && in.arready) {
    AxiTxnPtr t = ar_queue_.front();
    ar_queue_.pop_front();
    t->t_addr = chk_.cycle;
    t->addressed = true;
    reads_[t->id].push_back(t);
    reads_out_++;
    handshakes++;
    out.arvalid = false;
    if (on_addr) on_addr(t);
  }
  if (out.wvalid && in.wready) {
    AxiTxnPtr t = w_queue_.front();
    t->wbeats_sent++;
    handshakes++;
    if (t->wbeats_sent == t->beat_count()) w_queue_.pop_front();
    out.wvalid = false;
  }
  // A beat counts as presented in the first cycle of its valid
  if (in.rvalid && !r_was_valid_) r_presented_ = chk_.cycle;
  r_was_valid_ = in.rvalid && !out.rready;
  if (in.rvalid && out.rready) {
    handshakes++;
    unsigned id = in.rid;
    if (r_locked_id_ >= 0 && int(id) != r_locked_id_)
      chk_.error("port %u: R beat of ID %u inside a line of ID %d, interleaving is allowed at line boundaries only", port_, id,
                 r_locked_id_);
    if (id >= reads_.size() || reads_[id].empty()) {
      chk_.error("port %u: R beat with ID %u and no read outstanding on it", port_, id);
    } else {
      AxiTxnPtr t = reads_[id].front();
      if (t->beats.empty()) t->t_first = chk_.cycle;
      t->beats.push_back(in.r);
      t->beats.back().t_presented = r_presented_;
      unsigned n = unsigned(t->beats.size());
      bool more_in_line = n < t->beat_count() && (beat_addr(*t, n) >> kLineShift) == (beat_addr(*t, n - 1) >> kLineShift);
      r_locked_id_ = more_in_line ? int(id) : -1;
      bool last_expected = t->beats.size() == t->beat_count();
      if (in.r.last != last_expected)
        chk_.error("port %u ID %u: RLAST %d on beat %zu of a %u-beat read at 0x%llx", port_, id, in.r.last, t->beats.size(),
                   t->beat_count(), (unsigned long long)t->addr);
      if (in.r.last || last_expected) {
        reads_[id].pop_front();
        reads_out_--;
        t->t_done = chk_.cycle;
        t->done = true;
        if (on_done) on_done(t);
      }
    }
  }
  if (in.bvalid && out.bready) {
    handshakes++;
    unsigned id = in.bid;
    if (id >= writes_.size() || writes_[id].empty()) {
      chk_.error("port %u: B with ID %u and no write outstanding on it", port_, id);
    } else {
      AxiTxnPtr t = writes_[id].front();
      if (t->wbeats_sent < t->beat_count())
        chk_.error("port %u ID %u: B before the last W beat of the write at 0x%llx", port_, id, (unsigned long long)t->addr);
      writes_[id].pop_front();
      writes_out_--;
      t->bresp = uint8_t(in.bresp);
      t->t_done = chk_.cycle;
      t->done = true;
      if (on_done) on_done(t);
    }
  }

  drive();
}

void AxiMaster::drive() {
  // READ ADDRESS
  // A valid address stays put until it is taken.
  if (!out.arvalid && !ar_queue_.empty() && reads_out_ < knobs.max_reads && !rng_.chance(knobs.addr_idle) &&
      (!may_issue || may_issue(*ar_queue_.front()))) {
    const AxiTxn& t = *ar_queue_.front();
    out.arvalid = true;
    out.arid = t.id;
    out.araddr = t.addr;
    out.arlen = t.len;
    out.arsize = t.size;
    out.arburst = t.burst;
    out.arcache = t.cache;
    out.arlock = 0;
    out.arprot = 0;
    out.arqos = 0;
  }

  // WRITE ADDRESS
  if (!out.awvalid && !aw_queue_.empty() && writes_out_ < knobs.max_writes && !rng_.chance(knobs.addr_idle) &&
      (!may_issue || may_issue(*aw_queue_.front()))) {
    const AxiTxn& t = *aw_queue_.front();
    out.awvalid = true;
    out.awid = t.id;
    out.awaddr = t.addr;
    out.awlen = t.len;
    out.awsize = t.size;
    out.awburst = t.burst;
    out.awcache = t.cache;
    out.awlock = 0;
    out.awprot = 0;
    out.awqos = 0;
  }

  // WRITE DATA
  // Beats of a burst may lead its address only once that address is driven.
  bool held = out.wvalid;
  out.wvalid = false;
  if (!w_queue_.empty()) {
    const AxiTxnPtr& t = w_queue_.front();
    bool cleared = t->addressed || (knobs.w_before_aw && out.awvalid && aw_queue_.front() == t);
    if (cleared && (held || !rng_.chance(knobs.w_idle))) {
      out.wvalid = true;
      out.w = t->beats[t->wbeats_sent];
      out.w.last = t->wbeats_sent + 1 == t->beat_count();
    }
  }

  // RESPONSE READY
  out.rready = !rng_.chance(knobs.r_stall);
  out.bready = !rng_.chance(knobs.b_stall);
}

}  // namespace hdc
