#include "hdc_host_link.h"

#include <algorithm>

namespace hdc {

const char* d2h_req_name(unsigned op) {
  static const char* names[] = {"RdShared", "RdOwn", "RdCurr", "RdOwnNoData", "CleanEvict", "DirtyEvict", "Reserved6", "Reserved7"};
  return names[op & 7];
}

const char* d2h_rsp_name(unsigned op) {
  static const char* names[] = {"RspIHitI", "RspIHitSE", "RspSHitSE", "RspIFwdM", "RspSFwdM", "RspVHitV", "RspVFwdV", "Reserved7"};
  return names[op & 7];
}

const char* h2d_rsp_name(unsigned op) {
  static const char* names[] = {"GO-I", "GO-S", "GO-E", "GO-M", "WritePull", "WritePullDrop", "Reserved6", "Reserved7"};
  return names[op & 7];
}

// Channel numbers of the sent list
enum { kChanSnoop = 0, kChanResponse = 1, kChanData = 2 };

HostLink::HostLink(Checker& chk, Rng& rng, const LinkLimits& limits) : chk_(chk), rng_(rng), limits_(limits) {
  h2d_limit_ = {limits.snoop, limits.response, limits.data};
  reset();
}

void HostLink::reset() {
  link_up_ = false;
  for (auto& r : requests_) r = Request();
  for (auto& s : snoops_) s = Snoop();
  for (auto& [line, r] : records_) {
    r.busy = false;
    r.snooped = false;
    r.forwarded = false;
    r.state = 0;
    r.owned_for_write = false;
    r.host_memory_accesses = 0;
    r.dirty = false;
  }
  rsp_queue_.clear();
  data_queue_.clear();
  snp_queue_.clear();
  sent_.clear();
  in_link_.clear();
  flagged_waits_.clear();
  h2d_credit_pulses = {0, 0, 0};
  d2h_credits_ = {0, 0, 0};
  d2h_owed_ = {knobs.req_credits, knobs.rsp_credits, knobs.data_credits};
  d2h_extra_ = {0, 0, 0};
  h2d_credits_ = {0, 0, 0};
  out = LinkOut();
}

Line HostLink::pattern(uint64_t line) {
  Line l;
  for (unsigned i = 0; i < kLineWords; i++) l.w[i] = (line * 0xc2b2ae3d27d4eb4full) ^ (uint64_t(i) << 60) ^ 0x484f'5354'0000'0000ull;
  return l;
}

MemLine HostLink::read(uint64_t line) const {
  auto it = memory_.find(line);
  if (it != memory_.end()) return it->second;
  MemLine l;
  l.data = pattern(line);
  return l;
}

void HostLink::write(uint64_t line, const Line& data, bool poison) { memory_[line] = {data, poison}; }

const HostLine* HostLink::record(uint64_t line) const {
  auto it = records_.find(line);
  return it == records_.end() ? nullptr : &it->second;
}

bool HostLink::device_owns(uint64_t line) const {
  const HostLine* r = record(line);
  return r && r->state >= 2;
}

std::vector<uint64_t> HostLink::owned_lines() const {
  std::vector<uint64_t> lines;
  for (auto& [line, r] : records_)
    if (r.state >= 2) lines.push_back(line);
  std::sort(lines.begin(), lines.end());
  return lines;
}

bool HostLink::quiet() const {
  for (auto& r : requests_)
    if (r.live) return false;
  for (auto& s : snoops_)
    if (s.live) return false;
  return rsp_queue_.empty() && data_queue_.empty() && snp_queue_.empty() && sent_.empty();
}

bool HostLink::may_access(uint64_t line) const {
  if (home && home(line) == kDeviceBias) return true;
  const HostLine* r = record(line);
  return !r || (r->state == 0 && !r->busy && !r->snooped && !r->dirty);
}

void HostLink::host_access_queued(uint64_t line) { rec(line).host_memory_accesses++; }

void HostLink::host_access_done(uint64_t line, bool read, bool keep) {
  HostLine& r = rec(line);
  if (!chk_.check(r.host_memory_accesses > 0, "host memory access of line 0x%llx completed, none was open", (unsigned long long)line))
    return;
  r.host_memory_accesses--;
  if (!read || !keep) return;
  r.copy = true;
  chk_.check(r.state < 2, "host keeps line 0x%llx from a read completion while the device owns it in %s", (unsigned long long)line,
             r.state == 3 ? "M" : "E");
}

size_t HostLink::dirty_lines() const {
  size_t n = 0;
  for (auto& [line, r] : records_) n += r.dirty;
  return n;
}

void HostLink::send_write_back(uint64_t line) {
  HostLine& r = rec(line);
  if (!r.dirty) return;
  r.dirty = false;
  if (write_back) write_back(line, r.held.data, r.held.poison);
}

void HostLink::flush_write_backs() {
  std::vector<uint64_t> lines;
  for (auto& [line, r] : records_)
    if (r.dirty) lines.push_back(line);
  for (uint64_t line : lines) send_write_back(line);
}

void HostLink::forget(uint64_t line) {
  HostLine& r = rec(line);
  r.state = 0;
  r.owned_for_write = false;
}

unsigned HostLink::check_invariants(const std::function<bool(uint64_t)>& device_bias) {
  unsigned wrong = 0;
  for (auto& [line, r] : records_) {
    bool held = r.copy || r.dirty;
    if (held && device_bias && device_bias(line)) {
      wrong++;
      chk_.error("host holds a %s copy of device-bias line 0x%llx", r.dirty ? "dirty" : "clean", (unsigned long long)line);
    }
    if (held && r.state >= 2) {
      wrong++;
      chk_.error("line 0x%llx has two writers: the device owns it in %s and the host holds a %s copy", (unsigned long long)line,
                 r.state == 3 ? "M" : "E", r.dirty ? "dirty" : "clean");
    }
  }
  return wrong;
}

size_t HostLink::data_waiting() const {
  size_t n = 0;
  for (const Message& m : data_queue_) n += m.due <= chk_.cycle;
  return n;
}

bool HostLink::response_open(uint64_t line, unsigned op) const {
  for (const Request& q : requests_)
    if (q.live && q.line == line && q.op == op) return true;
  return false;
}

bool HostLink::line_go_sent(uint64_t line) const {
  for (const Request& q : requests_)
    if (q.live && q.line == line && q.op <= kRdOwnNoData && q.go_sent) return true;
  return false;
}

bool HostLink::line_data_sent(uint64_t line) const {
  for (const Request& q : requests_)
    if (q.live && q.line == line && q.op <= kRdOwnNoData && q.data_sent) return true;
  return false;
}

bool HostLink::evict_data_owed(uint64_t line) const {
  for (const Request& q : requests_)
    if (q.live && q.line == line && q.op == kDirtyEvict && q.pulled) return true;
  return false;
}

void HostLink::grant(uint64_t line, unsigned op) {
  HostLine& r = rec(line);
  chk_.check(!r.dirty && r.host_memory_accesses == 0,
             "host model granted line 0x%llx with %s outstanding, against HP-E-21 and HP-E-22", (unsigned long long)line,
             r.dirty ? "a dirty copy" : "a host memory access");
  r.state = op;
  r.copy = false;
  if (on_granted) on_granted(line);
}

void HostLink::describe() const {
  chk_.debug("host link: device holds D2H credits %u %u %u, host holds H2D credits %u %u %u, %zu responses and %zu data queued",
             d2h_credits_[0], d2h_credits_[1], d2h_credits_[2], h2d_credits_[0], h2d_credits_[1], h2d_credits_[2],
             rsp_queue_.size(), data_queue_.size());
  for (unsigned tag = 0; tag < requests_.size(); tag++) {
    const Request& q = requests_[tag];
    if (!q.live) continue;
    chk_.debug("host link: tag 0x%03x %s of line 0x%llx from cycle %llu, GO %d data %d pulled %d", tag, d2h_req_name(q.op),
               (unsigned long long)q.line, (unsigned long long)q.issued, q.go_sent, q.data_sent, q.pulled);
  }
}

bool HostLink::snoop(unsigned op, uint64_t line) {
  HostLine& r = rec(line);
  if (r.snooped) return false;
  for (unsigned i = 0; i < 256; i++) {
    unsigned tag = (next_snoop_tag_ + i) & 255;
    if (snoops_[tag].live) continue;
    next_snoop_tag_ = tag + 1;
    snoops_[tag] = Snoop();
    snoops_[tag].live = true;
    snoops_[tag].op = op;
    snoops_[tag].line = line;
    snoops_[tag].created = chk_.cycle;
    r.snooped = true;
    snp_queue_.push_back({chk_.cycle, op, tag, line});
    return true;
  }
  return false;
}

// D2H REQUESTS

void HostLink::take_request(unsigned op, unsigned tag, uint64_t line) {
  requests++;
  request_count[op & 7]++;
  chk_.debug("D2H %s tag 0x%03x line 0x%llx", d2h_req_name(op), tag, (unsigned long long)line);
  if (op > kDirtyEvict) {
    chk_.error("D2H request with reserved opcode %u, tag 0x%03x", op, tag);
    return;
  }
  bool evict = op == kCleanEvict || op == kDirtyEvict;
  unsigned index = tag & 31;
  if (!evict) {
    unsigned bank = (tag >> 5) & 7;
    chk_.check((tag >> 8) == 0 && bank < limits_.banks, "%s with tag 0x%03x, not a tracker tag", d2h_req_name(op), tag);
    chk_.check(bank == (line & (limits_.banks - 1)), "%s of line 0x%llx from a tracker of bank %u, not the line's bank",
               d2h_req_name(op), (unsigned long long)line, bank);
  } else if (op == kDirtyEvict) {
    chk_.check((tag >> 5) == 0x8 && index < limits_.dirty_victims, "DirtyEvict with tag 0x%03x, not a dirty victim tag", tag);
  } else {
    chk_.check((tag >> 5) == 0x8 && index >= 16 && index < 16 + limits_.clean_notices,
               "CleanEvict with tag 0x%03x, not a clean-evict notice tag", tag);
  }
  Request& q = requests_[tag & 511];
  if (q.live) {
    chk_.error("%s reuses tag 0x%03x while its %s of line 0x%llx is outstanding", d2h_req_name(op), tag, d2h_req_name(q.op),
               (unsigned long long)q.line);
    return;
  }

  unsigned where = home ? home(line) : kHostMemory;
  static const char* home_names[] = {"host memory", "a host-bias device line", "a device-bias line"};
  bool home_ok = false;
  switch (op) {
    case kRdShared:
    case kRdOwn:
    case kRdCurr:
      home_ok = where == kHostMemory;
      break;
    case kRdOwnNoData:
      home_ok = where == kHostBiasDevice;
      break;
    default:
      home_ok = where != kDeviceBias;
  }
  chk_.check(home_ok, "%s of line 0x%llx, which is %s", d2h_req_name(op), (unsigned long long)line, home_names[where]);

  HostLine& r = rec(line);
  chk_.check(!r.busy, "%s of line 0x%llx while another request or eviction of the line is outstanding", d2h_req_name(op),
             (unsigned long long)line);
  // An uncorrectable tag error invalidates its way without telling the host, so under containment a read of
  // a line that the host's record still gives to the device asks again for a line the device has lost.
  if (containment && r.state >= 2 && op <= kRdOwnNoData) {
    chk_.info("%s of line 0x%llx, which the host recorded in %s, taken as lost to the fatal tag error", d2h_req_name(op),
              (unsigned long long)line, r.state == 3 ? "M" : "E");
    r.state = 0;
  }
  switch (op) {
    case kRdShared:
    case kRdCurr:
    case kRdOwn:
      chk_.check(r.state <= 1, "%s of line 0x%llx that the device holds in %s", d2h_req_name(op), (unsigned long long)line,
                 r.state == 3 ? "M" : "E");
      break;
    case kRdOwnNoData:
      // An S line may be upgraded (HP-E-05). An E record that a flip left may be stale, and the host answers GO-E
      // all the same (HP-E-25, HP-E-27).
      chk_.check(r.state <= 1 || (r.state == 2 && in_flip && in_flip(line)), "RdOwnNoData of line 0x%llx that the device holds in %s",
                 (unsigned long long)line, r.state == 3 ? "M" : "E");
      break;
    case kCleanEvict: {
      chk_.check(r.state == 2, "CleanEvict of line 0x%llx that the host granted in state %u, not E", (unsigned long long)line,
                 r.state);
      MemLine m = read(line);
      if (check_data && where == kHostMemory) check_data(line, m.data, m.poison, "memory under a CleanEvict");
      break;
    }
    case kDirtyEvict:
      chk_.check(r.state >= 2, "DirtyEvict of line 0x%llx that the device does not own", (unsigned long long)line);
      break;
  }

  q = Request();
  q.live = true;
  q.op = op;
  q.line = line;
  q.issued = chk_.cycle;
  r.busy = true;
  r.forwarded = false;
  if (op == kRdOwnNoData) send_write_back(line);
  if (on_request) on_request(op, tag, line);

  uint64_t now = chk_.cycle;
  if (evict) {
    rsp_queue_.push_back({now + knobs.evict_latency + rng_.below(knobs.jitter + 1), op == kCleanEvict ? kGoI : kWritePull,
                          tag, line});
    return;
  }
  uint64_t start = now + knobs.latency + rng_.below(knobs.jitter + 1);
  uint64_t gap = rng_.below(knobs.gap + 1);
  bool data_first = rng_.chance(knobs.data_first);
  unsigned go = kGoE;
  if (op == kRdShared) go = rng_.chance(knobs.go_e_for_shared) ? kGoE : kGoS;
  if (op == kRdOwn) go = rng_.chance(knobs.go_m_for_own) ? kGoM : kGoE;
  if (op == kRdCurr) go = kGoI;
  rsp_queue_.push_back({data_first ? start + gap : start, go, tag, line});
  if (op != kRdOwnNoData) data_queue_.push_back({data_first ? start : start + gap, 0, tag, line});
  else q.data_sent = true;
}

// D2H SNOOP RESPONSES AND DATA

void HostLink::take_response(unsigned op, unsigned tag) {
  Snoop& s = snoops_[tag & 255];
  if (!s.live || s.responded) {
    chk_.error("%s with snoop tag 0x%02x that has no snoop waiting for it", d2h_rsp_name(op), tag);
    return;
  }
  if (op > kRspVFwdV) chk_.error("snoop response with reserved opcode %u", op);
  static const char* snp_names[] = {"SnpData", "SnpInv", "SnpCur", "Reserved"};
  if (op == kRspSFwdM)
    chk_.error("%s of line 0x%llx answered RspSFwdM, which this device never sends", snp_names[s.op & 3],
               (unsigned long long)s.line);
  chk_.debug("D2H %s snoop tag 0x%02x line 0x%llx", d2h_rsp_name(op), tag, (unsigned long long)s.line);
  s.responded = true;
  s.rsp = op;
  s.fwd = op == kRspIFwdM || op == kRspSFwdM || op == kRspVFwdV;

  // Allowed answers for what the host granted
  unsigned where = home ? home(s.line) : kHostMemory;
  uint32_t allowed = 1u << kRspIHitI;
  if (where != kDeviceBias) {
    if (s.state_before == 1) {
      allowed |= 1u << (s.op == kSnpData ? kRspSHitSE : s.op == kSnpInv ? kRspIHitSE : kRspVHitV);
    } else if (s.state_before >= 2) {
      if (s.op == kSnpData) allowed |= (1u << kRspSHitSE) | (1u << kRspIFwdM);
      if (s.op == kSnpInv) allowed |= (1u << kRspIHitSE) | (1u << kRspIFwdM);
      if (s.op == kSnpCur) allowed |= (1u << kRspVHitV) | (1u << kRspVFwdV);
    }
  }
  chk_.check(op == kRspSFwdM || ((allowed >> op) & 1), "%s of line 0x%llx answered %s, host granted state %u", snp_names[s.op & 3],
             (unsigned long long)s.line, d2h_rsp_name(op), s.state_before);

  // A line granted in M, or for a RdOwn, is modified in the device or in its dirty victim until a snoop
  // forwards it, so only a forwarding answer fits. Lost lines under containment and flip records are the exceptions.
  bool owner_of_dirty = where != kDeviceBias && (s.state_before == 3 || (s.state_before == 2 && s.owned_for_write));
  bool excused = containment || (in_flip && in_flip(s.line));
  if (owner_of_dirty && !excused && op != kRspSFwdM)
    chk_.check(op == kRspIFwdM || op == kRspVFwdV, "%s of line 0x%llx that the device owns dirty answered %s",
               snp_names[s.op & 3], (unsigned long long)s.line, d2h_rsp_name(op));
  if (s.op == kSnpCur)
    chk_.check(op == kRspIHitI || op == kRspVHitV || op == kRspVFwdV, "SnpCur of line 0x%llx answered %s, which changes its state",
               (unsigned long long)s.line, d2h_rsp_name(op));
  s.t_response = chk_.cycle;

  HostLine& r = rec(s.line);
  bool clean_claim = op == kRspSHitSE || op == kRspIHitSE || op == kRspVHitV;
  if (clean_claim && s.state_before >= 2 && check_data) {
    MemLine m = read(s.line);
    if (where == kHostMemory) check_data(s.line, m.data, m.poison, "memory under a clean snoop answer");
  }
  if (op == kRspIHitI || op == kRspIHitSE || op == kRspIFwdM) {
    r.state = 0;
    r.owned_for_write = false;
    if (op == kRspIFwdM) r.forwarded = true;
  } else if (op == kRspSHitSE || op == kRspSFwdM) {
    r.state = 1;
    r.owned_for_write = false;
  }
  if (!s.fwd && s.data_seen) chk_.error("snoop tag 0x%02x sent data and then %s, which forwards none", tag, d2h_rsp_name(op));
  if (s.fwd && s.data_seen) absorb_snoop_data(s);
  if (!s.fwd || s.data_seen) retire_snoop(tag);
}

// A device request of the line is done from the home's side once its GO or
// GO-I is due, and a DirtyEvict stays open until its data arrives.
bool HostLink::home_done(uint64_t line) const {
  uint64_t now = chk_.cycle;
  for (unsigned tag = 0; tag < requests_.size(); tag++) {
    const Request& q = requests_[tag];
    if (!q.live || q.line != line) continue;
    if (q.op == kDirtyEvict) {
      if (q.pulled) return false;
      continue;
    }
    if (q.go_sent) continue;
    bool due = false;
    for (const Message& m : rsp_queue_) due |= m.tag == tag && m.due <= now;
    if (!due) return false;
  }
  return true;
}

// Responses due no later than the snoop were sent by the host before it
bool HostLink::response_ahead(const Message& snoop) const {
  for (const Message& m : rsp_queue_)
    if (m.line == snoop.line && m.due <= snoop.due) return true;
  return false;
}

// A response that falls due after a snoop of its line was sent waits until the snoop is answered, because the host
// handles one transaction per line (HP-E-22).
bool HostLink::snoop_ahead(const Message& response) const {
  for (const Snoop& s : snoops_)
    if (s.live && s.line == response.line && s.created < response.due) return true;
  return false;
}

// Forwarded data goes to host memory, or for a host-bias line back to device memory over the host memory
// port. After RspVFwdV the device still owns the line, so the host only reads it and writes nothing back.
void HostLink::absorb_snoop_data(Snoop& s) {
  if (home && home(s.line) == kHostBiasDevice) {
    if (s.rsp == kRspVFwdV) return;
    HostLine& r = rec(s.line);
    r.dirty = true;
    r.held = {s.data, s.data_poison};
    if (!knobs.hold_write_backs) send_write_back(s.line);
  } else {
    write(s.line, s.data, s.data_poison);
  }
}

void HostLink::retire_snoop(unsigned tag) {
  Snoop& s = snoops_[tag & 255];
  rec(s.line).snooped = false;
  s.live = false;
  SnoopRecord log;
  log.tag = tag;
  log.op = s.op;
  log.line = s.line;
  log.state_before = s.state_before;
  log.conflict = s.conflict;
  log.t_sent = s.t_sent;
  log.t_response = s.t_response;
  log.t_data = s.t_data;
  log.rsp = s.rsp;
  log.has_data = s.fwd;
  log.data_poison = s.data_poison;
  log.data = s.data;
  snoop_log.push_back(log);
  if (on_snoop_done) on_snoop_done(snoop_log.back());
}

void HostLink::take_data(unsigned kind, unsigned tag, bool poison, const Line& data) {
  if (kind == kSnoopData) {
    Snoop& s = snoops_[tag & 255];
    if (tag > 255 || !s.live || s.data_seen || (s.responded && !s.fwd)) {
      chk_.error("SNOOP data with tag 0x%03x that no snoop expects", tag);
      return;
    }
    s.data_seen = true;
    s.t_data = chk_.cycle;
    s.data_poison = poison;
    s.data = data;
    if (check_data) check_data(s.line, data, poison, "snoop data");
    if (s.responded) {
      absorb_snoop_data(s);
      retire_snoop(tag);
    }
    return;
  }
  Request& q = requests_[tag & 511];
  if (!q.live || q.op != kDirtyEvict || !q.pulled) {
    chk_.error("EVICT data with tag 0x%03x that has no WritePull waiting for data", tag);
    return;
  }
  HostLine& r = rec(q.line);
  if (!q.drop_data) {
    if (check_data) check_data(q.line, data, poison, "EVICT data");
    if (home && home(q.line) == kHostBiasDevice) {
      r.dirty = true;
      r.held = {data, poison};
      if (!knobs.hold_write_backs) send_write_back(q.line);
    } else {
      write(q.line, data, poison);
    }
  }
  q.live = false;
  r.busy = false;
}

// EDGE

void HostLink::edge(const LinkIn& in) {
  // D2H MESSAGES
  auto spend = [&](unsigned channel, const char* name) {
    if (d2h_credits_[channel] == 0) {
      chk_.error("D2H %s sent without a credit", name);
      return;
    }
    d2h_credits_[channel]--;
    d2h_owed_[channel]++;
  };
  if (in.req_valid) {
    spend(0, "request");
    handshakes++;
    take_request(in.req_op, in.req_tag, in.req_addr);
  }
  if (in.rsp_valid) {
    spend(1, "snoop response");
    handshakes++;
    take_response(in.rsp_op, in.rsp_tag);
  }
  if (in.data_valid) {
    spend(2, "data");
    handshakes++;
    take_data(in.data_kind, in.data_tag, in.data_poison, in.data);
  }

  // H2D CREDITS FROM THE DEVICE
  bool pulses[3] = {in.snp_credit, in.rsp_credit, in.data_credit};
  static const char* h2d_names[] = {"snoop", "response", "data"};
  for (unsigned c = 0; c < 3; c++) {
    if (!pulses[c]) continue;
    link_up_ = true;
    h2d_credits_[c]++;
    h2d_credit_pulses[c]++;
    if (c != kChanResponse) chk_.debug("H2D %s credit returned, host holds %u", h2d_names[c], h2d_credits_[c]);
    chk_.check(h2d_credits_[c] <= h2d_limit_[c], "device returned H2D %s credits beyond its %u", h2d_names[c], h2d_limit_[c]);
  }

  // H2D MESSAGES SEEN BY THE DEVICE AT THIS EDGE
  // Responses leave the link first, because a snoop may meet a response of its line in one cycle (HP-E-14).
  for (auto& [channel, m] : sent_) {
    if (channel != kChanResponse) continue;
    in_link_.erase(m.tag);
    flagged_waits_.erase(m.tag);
  }
  for (auto& [channel, m] : sent_) {
    handshakes++;
    if (channel == kChanSnoop) {
      snoops_sent++;
      Snoop& s = snoops_[m.tag];
      s.t_sent = chk_.cycle;
      check_snoop_order(m.tag, m.line, s.created);
      for (const Request& q : requests_) s.conflict |= q.live && q.line == m.line && q.op <= kRdOwnNoData;
      if (response_open(m.line, kDirtyEvict)) snoops_to_victims++;
      continue;
    }
    Request& q = requests_[m.tag];
    HostLine& r = rec(q.line);
    if (channel == kChanResponse && on_response) on_response(m.op, m.tag, q.line);
    if (channel == kChanData) {
      if (on_data) on_data(m.tag, q.line);
      q.data_sent = true;
      data_sent++;
      data_cycles.push_back(chk_.cycle);
    } else if (m.op == kGoI && q.op == kCleanEvict) {
      q.live = false;
      r.state = 0;
      r.busy = false;
    } else if (m.op <= kGoM) {
      q.go_sent = true;
      if (m.op == kGoS) r.state = m.op;
      if (m.op >= kGoE) grant(q.line, m.op);
      r.owned_for_write = q.op == kRdOwn;
    } else if (m.op == kWritePull) {
      q.pulled = true;
      r.state = 0;
      r.owned_for_write = false;
    } else {
      q.live = false;
      r.state = 0;
      r.busy = false;
    }
    if (q.op <= kRdOwnNoData && q.go_sent && q.data_sent) {
      q.live = false;
      r.busy = false;
    }
  }
  sent_.clear();

  drive();
}

// HOST DUTY CHECKS

// A response enters the link when the home sends it, which a held GO does only once the hold is cleared
bool HostLink::held_by_home(const Message& response) const {
  return knobs.hold_go && response.op <= kGoM && requests_[response.tag].op <= kRdOwnNoData;
}

// A due response also waits for a snoop of its line that the host sent first, for a host memory access
// of the line, or for the write-back of the line's dirty data (HP-E-22)
bool HostLink::response_blocked(const Message& response) const {
  auto it = records_.find(response.line);
  if (it == records_.end()) return false;
  const HostLine& r = it->second;
  return (r.snooped && snoop_ahead(response)) || r.host_memory_accesses || r.dirty;
}

// HP-E-26 from the link's own record of responses, not from the queues that order the snoops
void HostLink::check_snoop_order(unsigned tag, uint64_t line, uint64_t queued) {
  const Pending* earliest = nullptr;
  unsigned earliest_tag = 0;
  for (auto& [response_tag, p] : in_link_) {
    if (p.line != line || p.queued > queued) continue;
    if (earliest && earliest->queued <= p.queued) continue;
    earliest = &p;
    earliest_tag = response_tag;
  }
  if (!earliest) return;
  LinkFlag flag;
  flag.cycle = chk_.cycle;
  flag.line = line;
  flag.response_tag = earliest_tag;
  flag.response_op = earliest->op;
  flag.queued = earliest->queued;
  flag.snoop_tag = tag;
  flag.snoop_op = snoops_[tag & 255].op;
  flag.snoop_queued = queued;
  overtaking_snoops.push_back(flag);
  chk_.error("snoop tag 0x%02x of line 0x%llx, queued at %llu, reached the device ahead of %s tag 0x%03x queued at %llu, "
             "against HP-E-26",
             tag, (unsigned long long)line, (unsigned long long)queued, h2d_rsp_name(earliest->op), earliest_tag,
             (unsigned long long)earliest->queued);
}

void HostLink::drive() {
  uint64_t now = chk_.cycle;

  // LINK ENTRY OF RESPONSES
  for (const Message& m : rsp_queue_)
    if (m.due <= now && !held_by_home(m) && !in_link_.count(m.tag)) in_link_[m.tag] = {m.line, m.op, now};

  // D2H CREDIT PULSES
  // The host gives no D2H credit before the device has returned its first H2D credit, as the
  // specification requires; a pulse sent while the block is still in reset would be lost.
  bool* credit[3] = {&out.req_credit, &out.rsp_credit, &out.data_credit};
  for (unsigned c = 0; c < 3; c++) {
    *credit[c] = false;
    if (link_up_ && d2h_extra_[c]) {
      *credit[c] = true;
      d2h_extra_[c]--;
      d2h_credits_[c]++;
    } else if (link_up_ && d2h_owed_[c] && !(c == kChanData && knobs.hold_data_credits) && !rng_.chance(knobs.credit_stall)) {
      *credit[c] = true;
      d2h_owed_[c]--;
      d2h_credits_[c]++;
    }
  }

  // H2D RESPONSE
  // The earliest due message goes first
  auto pick = [&](std::deque<Message>& queue, bool gated) -> int {
    int best = -1;
    for (size_t i = 0; i < queue.size(); i++) {
      if (queue[i].due > now || (best >= 0 && queue[i].due >= queue[best].due)) continue;
      if (gated) {
        if (queue[i].due + knobs.response_delay > now || held_by_home(queue[i])) continue;
        if (response_blocked(queue[i])) {
          response_wait_cycles++;
          continue;
        }
      }
      best = int(i);
    }
    return best;
  };
  out.rsp_valid = false;
  out.data_valid = false;

  // A host with ordered queues answers no device request or eviction while its own host memory accesses are
  // open, which the host's duties allow
  bool held_for_host = knobs.hold_for_host_accesses && host_accesses_open && host_accesses_open();
  if (held_for_host) {
    bool due = false;
    for (const Message& m : rsp_queue_) due |= m.due <= now && !held_by_home(m);
    for (const Message& m : data_queue_) due |= m.due <= now;
    host_hold_cycles += due;
  } else if (knobs.one_h2d_queue) {
    send_in_order();
  } else {
    int i = pick(rsp_queue_, true);
    if (i >= 0 && h2d_credits_[kChanResponse] && !rng_.chance(knobs.send_stall)) send_response(size_t(i));

    // H2D DATA
    i = pick(data_queue_, false);
    if (i >= 0 && h2d_credits_[kChanData] && !rng_.chance(knobs.send_stall)) send_data(size_t(i));
  }

  // H2D SNOOPS
  if (knobs.snoop_rate > 0 && !snoop_lines.empty() && h2d_credits_[kChanSnoop] > snp_queue_.size() &&
      rng_.chance(knobs.snoop_rate)) {
    uint64_t line = snoop_lines[rng_.below(snoop_lines.size())];
    HostLine& r = rec(line);
    bool may = !r.snooped && !r.host_memory_accesses && !r.dirty && !evict_data_owed(line);
    if (may && (!r.busy || home_done(line) || rng_.chance(knobs.snoop_before_go))) snoop(unsigned(rng_.below(3)), line);
  }

  // A snoop waits for every response to its line that the host sent before it
  // (HP-E-26). Snoops of other lines may pass a waiting one.
  out.snp_valid = false;
  if (snp_queue_.empty() || !h2d_credits_[kChanSnoop] || rng_.chance(knobs.send_stall)) return;
  for (auto it = snp_queue_.begin(); it != snp_queue_.end(); ++it) {
    Snoop& s = snoops_[it->tag];
    bool pull_now = false;
    for (auto& [channel, sent] : sent_) pull_now |= channel == kChanResponse && sent.line == it->line && sent.op == kWritePull;
    bool behind = response_ahead(*it) && !knobs.fault_snoop_passes;
    if (behind || evict_data_owed(it->line) || pull_now) {
      if (!s.held) snoops_held++;
      s.held = true;
      continue;
    }
    Message m = *it;
    snp_queue_.erase(it);
    h2d_credits_[kChanSnoop]--;

    // A response presented in this cycle is seen by the snoop (HP-E-14)
    s.state_before = rec(m.line).state;
    s.owned_for_write = rec(m.line).owned_for_write;
    for (auto& [channel, sent] : sent_) {
      if (channel != kChanResponse || sent.line != m.line) continue;
      if (sent.op >= kGoS && sent.op <= kGoM) {
        s.state_before = sent.op;
        s.owned_for_write = requests_[sent.tag].op == kRdOwn;
      }
      if (sent.op == kWritePull || sent.op == kWritePullDrop || (sent.op == kGoI && requests_[sent.tag].op == kCleanEvict))
        s.state_before = 0;
    }
    chk_.debug("H2D snoop op %u tag 0x%02x line 0x%llx, host record %u", m.op, m.tag, (unsigned long long)m.line, s.state_before);
    out.snp_valid = true;
    out.snp_op = m.op;
    out.snp_tag = m.tag;
    out.snp_addr = m.line;
    sent_.push_back({kChanSnoop, m});
    return;
  }
}

// A WritePull turns into WritePullDrop once the line's data has been forwarded by a snoop
void HostLink::send_response(size_t index) {
  Message m = rsp_queue_[index];
  rsp_queue_.erase(rsp_queue_.begin() + long(index));
  if (m.op == kWritePull && rec(m.line).forwarded) {
    m.op = kWritePullDrop;
    requests_[m.tag].drop_data = true;
  }
  h2d_credits_[kChanResponse]--;
  out.rsp_valid = true;
  out.rsp_op = m.op;
  out.rsp_tag = m.tag;
  sent_.push_back({kChanResponse, m});
  chk_.debug("H2D %s tag 0x%03x", h2d_rsp_name(m.op), m.tag);
}

void HostLink::send_data(size_t index) {
  Message m = data_queue_[index];
  data_queue_.erase(data_queue_.begin() + long(index));
  h2d_credits_[kChanData]--;
  MemLine l = read(m.line);
  out.data_valid = true;
  out.data_tag = m.tag;
  out.data = l.data;
  out.data_poison = l.poison || poison_fills.count(m.line);
  sent_.push_back({kChanData, m});
  chk_.debug("H2D data tag 0x%03x line 0x%llx", m.tag, (unsigned long long)m.line);
}

// ONE H2D QUEUE
// Responses and data leave in the order they entered the link, at most one of each a cycle, and the head
// waits for its own credit. A data message without a data credit then holds up every response behind
// it, which HP-E-24 forbids, so such a response is flagged once.
void HostLink::send_in_order() {
  uint64_t now = chk_.cycle;
  if (rng_.chance(knobs.send_stall)) return;
  struct Entry {
    uint64_t entered;
    bool data;
    size_t index;
  };
  std::vector<Entry> order;
  for (size_t i = 0; i < rsp_queue_.size(); i++) {
    auto it = in_link_.find(rsp_queue_[i].tag);
    if (it != in_link_.end() && it->second.queued + knobs.response_delay <= now) order.push_back({it->second.queued, false, i});
  }
  for (size_t i = 0; i < data_queue_.size(); i++)
    if (data_queue_[i].due <= now) order.push_back({data_queue_[i].due, true, i});
  std::stable_sort(order.begin(), order.end(), [](const Entry& a, const Entry& b) {
    return a.entered != b.entered ? a.entered < b.entered : !a.data && b.data;
  });

  bool used[2] = {false, false};
  for (size_t k = 0; k < order.size(); k++) {
    const Entry& e = order[k];
    if (!e.data) {
      if (used[0] || !h2d_credits_[kChanResponse] || response_blocked(rsp_queue_[e.index])) return;
      send_response(e.index);
      used[0] = true;
      continue;
    }
    if (used[1]) return;
    if (h2d_credits_[kChanData]) {
      send_data(e.index);
      used[1] = true;
      continue;
    }

    // The head is data with no credit. The first response behind it that could go now is held for it.
    if (used[0] || !h2d_credits_[kChanResponse]) return;
    for (size_t j = k + 1; j < order.size(); j++) {
      if (order[j].data) continue;
      const Message& m = rsp_queue_[order[j].index];
      if (response_blocked(m)) continue;
      if (flagged_waits_.insert(m.tag).second) {
        LinkFlag flag;
        flag.cycle = now;
        flag.line = m.line;
        flag.response_tag = m.tag;
        flag.response_op = m.op;
        flag.queued = order[j].entered;
        responses_behind_data.push_back(flag);
        chk_.error("%s tag 0x%03x of line 0x%llx waits behind H2D data for a data credit while the host holds %u response "
                   "credits, against HP-E-24",
                   h2d_rsp_name(m.op), m.tag, (unsigned long long)m.line, h2d_credits_[kChanResponse]);
      }
      return;
    }
    return;
  }
}

}  // namespace hdc
