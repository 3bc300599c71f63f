#include "ingress_model.h"

namespace hdc {

// BURST SPLIT
std::vector<LineOp> split_burst(const AxiTxn& txn, unsigned bus_bytes) {
  std::vector<LineOp> ops;
  for (unsigned n = 0; n < txn.beat_count(); n++) {
    uint64_t addr = beat_addr(txn, n);
    uint64_t line = line_of(addr);
    if (ops.empty() || ops.back().line != line) {
      LineOp op;
      op.line = line;
      op.first_beat = n;
      ops.push_back(op);
    }
    LineOp& op = ops.back();
    op.beats++;
    if (!txn.write) continue;
    const Beat& beat = txn.beats[n];
    unsigned lo, hi;
    beat_lanes(txn, n, bus_bytes, lo, hi);
    unsigned chunk = unsigned(addr % kLineBytes) / bus_bytes * bus_bytes;
    for (unsigned lane = lo; lane <= hi; lane++) {
      if (!((beat.strb >> lane) & 1)) continue;
      op.mask |= LineMask(1) << (chunk + lane);
      op.data.set_byte(chunk + lane, beat.byte(lane));
    }
    if (beat.user) op.poison = true;
  }
  // A line is poisoned by any WUSER bit on a beat of the burst that falls in it, so a WRAP
  // burst that comes back to its first line poisons both of that line's operations
  if (txn.write) {
    for (LineOp& op : ops) {
      for (unsigned n = 0; n < txn.beat_count(); n++) {
        if (txn.beats[n].user && line_of(beat_addr(txn, n)) == op.line) op.poison = true;
      }
    }
  }
  return ops;
}

// REFERENCE IMAGE
Line IngressModel::initial_line(uint64_t line) {
  Line value;
  uint64_t state = line * 0x9e3779b97f4a7c15ull + 0x1234567;
  for (auto& word : value.w) {
    state ^= state >> 29;
    state *= 0xbf58476d1ce4e5b9ull;
    state ^= state >> 32;
    word = state;
  }
  return value;
}

IngressModel::IngressModel(Checker& chk, unsigned ports, unsigned bus_bytes)
    : chk_(chk), ports_(ports), bus_bytes_(bus_bytes), reads_(ports), writes_(ports), write_bursts_(ports) {}

std::vector<LineVersion>& IngressModel::versions(uint64_t line) {
  auto found = lines_.find(line);
  if (found != lines_.end()) return found->second;
  LineVersion first;
  first.data = initial_line(line);
  return lines_[line] = {first};
}

void IngressModel::restart(const std::map<uint64_t, std::pair<Line, bool>>& image) {
  lines_.clear();
  for (auto& [line, value] : image) {
    LineVersion now;
    now.data = value.first;
    now.poison = value.second;
    lines_[line] = {now};
  }
  for (auto& port : reads_) port.clear();
  for (auto& port : writes_) port.clear();
  for (auto& port : write_bursts_) port.clear();
  bursts_.clear();
  read_floor_.clear();
}

// ADDRESS HANDSHAKES
void IngressModel::on_addr(const AxiTxnPtr& txn) {
  std::vector<LineOp> ops = split_burst(*txn, bus_bytes_);
  uint64_t key = (uint64_t(txn->port) << 56) | txn->serial;
  if (txn->write) {
    bursts_[key].ops = unsigned(ops.size());
    for (const LineOp& op : ops) {
      auto& history = versions(op.line);
      LineVersion next = history.back();
      merge(next.data, op.data, op.mask);
      // A partial write keeps the poison of the line, a full one replaces it
      next.poison = op.poison || (op.mask != kFullMask && history.back().poison);
      history.push_back(next);
      writes_[txn->port][op.line].push_back({op.mask, op.data, op.poison, key});
    }
  } else {
    bool alloc = (txn->cache & 0xc) != 0;
    auto& floors = read_floor_[key];
    for (const LineOp& op : ops) {
      reads_[txn->port][{op.line, alloc}]++;
      // The read sees exactly the writes whose AW handshake is not later than
      // its AR handshake; on_addr runs for AW before AR in one cycle.
      floors.push_back(versions(op.line).size() - 1);
    }
  }
}

// COMPLETIONS
void IngressModel::on_done(const AxiTxnPtr& txn, bool contain) {
  uint64_t key = (uint64_t(txn->port) << 56) | txn->serial;
  if (txn->write) {
    writes_checked++;
    chk_.check(txn->bresp == kOkay, "port %u ID %u: BRESP %u for the write at 0x%llx", txn->port, txn->id, txn->bresp,
               (unsigned long long)txn->addr);
    auto found = bursts_.find(key);
    if (found == bursts_.end()) {
      chk_.error("port %u ID %u: B for a write the model has no record of", txn->port, txn->id);
      return;
    }
    chk_.check(found->second.done == found->second.ops,
               "port %u ID %u: B for the write at 0x%llx after %u of its %u line writes completed", txn->port, txn->id,
               (unsigned long long)txn->addr, found->second.done, found->second.ops);
    bursts_.erase(found);
    return;
  }

  reads_checked++;
  std::vector<LineOp> ops = split_burst(*txn, bus_bytes_);
  auto floors = read_floor_[key];
  read_floor_.erase(key);
  if (txn->beats.size() != txn->beat_count()) {
    chk_.error("port %u ID %u: read at 0x%llx got %zu beats for %u", txn->port, txn->id, (unsigned long long)txn->addr,
               txn->beats.size(), txn->beat_count());
    return;
  }
  unsigned user_all = (1u << (bus_bytes_ / 8)) - 1;
  for (size_t index = 0; index < ops.size(); index++) {
    const LineOp& op = ops[index];
    auto& history = versions(op.line);
    // The whole line operation comes from the one version the read must see
    bool matched = false;
    for (size_t v = floors[index]; v <= floors[index] && !matched; v++) {
      const LineVersion& version = history[v];
      bool poisoned = version.poison || contain;
      bool good = true;
      for (unsigned n = op.first_beat; n < op.first_beat + op.beats && good; n++) {
        const Beat& beat = txn->beats[n];
        if (poisoned) {
          good = beat.resp == kSlvErr && beat.user == user_all;
          continue;
        }
        if (beat.resp != kOkay || beat.user != 0) {
          good = false;
          continue;
        }
        unsigned lo, hi;
        beat_lanes(*txn, n, bus_bytes_, lo, hi);
        unsigned chunk = unsigned(beat_addr(*txn, n) % kLineBytes) / bus_bytes_ * bus_bytes_;
        for (unsigned lane = lo; lane <= hi; lane++)
          if (beat.byte(lane) != version.data.byte(chunk + lane)) good = false;
      }
      if (good) {
        matched = true;
        if (poisoned) poisoned_reads++;
      }
    }
    beats_checked += op.beats;
    if (!matched) {
      const Beat& beat = txn->beats[op.first_beat];
      chk_.error("port %u ID %u: read at 0x%llx, line 0x%llx (beats %u to %u) does not return version %zu of %zu "
                 "(first beat resp %u user 0x%x, version poison %d)",
                 txn->port, txn->id, (unsigned long long)txn->addr, (unsigned long long)op.line, op.first_beat,
                 op.first_beat + op.beats - 1, floors[index], history.size() - 1, beat.resp, beat.user,
                 history[floors[index]].poison);
    }
  }
}

// BANK SIDE
void IngressModel::bank_read(unsigned port, uint64_t line, bool alloc) {
  auto& table = reads_[port];
  auto found = table.find({line, alloc});
  if (found == table.end()) {
    chk_.error("port %u: bank got a read of line 0x%llx with alloc %d that no accepted burst asked for", port,
               (unsigned long long)line, alloc);
    return;
  }
  if (--found->second == 0) table.erase(found);
}

void IngressModel::bank_write(unsigned port, uint64_t line, bool partial, LineMask mask, const Line& data,
                              bool poison) {
  auto& queue = writes_[port][line];
  if (queue.empty()) {
    chk_.error("port %u: bank got a write of line 0x%llx that no accepted burst asked for", port,
               (unsigned long long)line);
    return;
  }
  WriteExpect expect = queue.front();
  queue.pop_front();
  if (queue.empty()) writes_[port].erase(line);
  chk_.check(mask == expect.mask, "port %u line 0x%llx: write mask %016llx, expected %016llx", port,
             (unsigned long long)line, (unsigned long long)mask, (unsigned long long)expect.mask);
  chk_.check(poison == expect.poison, "port %u line 0x%llx: write poison %d, expected %d", port,
             (unsigned long long)line, poison, expect.poison);
  chk_.check(partial == (expect.mask != kFullMask), "port %u line 0x%llx: partial flag %d with mask %016llx", port,
             (unsigned long long)line, partial, (unsigned long long)expect.mask);
  for (unsigned i = 0; i < kLineBytes; i++) {
    if (((expect.mask >> i) & 1) && data.byte(i) != expect.data.byte(i)) {
      chk_.error("port %u line 0x%llx: write byte %u is %02x, expected %02x", port, (unsigned long long)line, i,
                 data.byte(i), expect.data.byte(i));
      break;
    }
  }
  write_bursts_[port][line].push_back(expect.burst);
}

void IngressModel::bank_write_done(unsigned port, uint64_t line) {
  auto& queue = write_bursts_[port][line];
  if (queue.empty()) {
    chk_.error("port %u: write completion of line 0x%llx with no write data seen", port, (unsigned long long)line);
    return;
  }
  uint64_t burst = queue.front();
  queue.pop_front();
  if (queue.empty()) write_bursts_[port].erase(line);
  auto found = bursts_.find(burst);
  if (found != bursts_.end()) found->second.done++;
}

std::map<uint64_t, LineVersion> IngressModel::final_lines() const {
  std::map<uint64_t, LineVersion> result;
  for (auto& [line, history] : lines_) result[line] = history.back();
  return result;
}

bool IngressModel::quiet() const {
  for (auto& port : reads_)
    if (!port.empty()) return false;
  for (auto& port : writes_)
    if (!port.empty()) return false;
  return bursts_.empty();
}

void IngressModel::report_leftovers() {
  for (unsigned port = 0; port < ports_; port++) {
    for (auto& [key, count] : reads_[port])
      chk_.error("port %u: %u read line operations of line 0x%llx never reached a bank", port, count,
                 (unsigned long long)key.first);
    for (auto& [line, queue] : writes_[port])
      chk_.error("port %u: %zu write line operations of line 0x%llx never reached a bank", port, queue.size(),
                 (unsigned long long)line);
  }
  if (!bursts_.empty()) chk_.error("%zu write bursts never got their B", bursts_.size());
}

}  // namespace hdc
