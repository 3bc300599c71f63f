#include "bank_model.h"

namespace bank_tb {

const char* d2h_name(unsigned op) {
  switch (op) {
    case kRdShared: return "RdShared";
    case kRdOwn: return "RdOwn";
    case kRdCurr: return "RdCurr";
    case kRdOwnNoData: return "RdOwnNoData";
    case kCleanEvict: return "CleanEvict";
    case kDirtyEvict: return "DirtyEvict";
    default: return "reserved";
  }
}

uint64_t mix64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

bool BankModel::device_bias(uint64_t line) const {
  if (!is_devmem(line)) return false;
  uint64_t page = line >> 6;
  auto found = bias_.find(page);
  if (found != bias_.end()) return found->second;
  return (mix64(seed_ ^ (page * 0x51ed27)) & 1) != 0;
}

LineValue& BankModel::memory(uint64_t line) {
  auto found = memory_.find(line);
  if (found != memory_.end()) return found->second;
  LineValue value;
  for (unsigned word = 0; word < hdc::kLineWords; word++) value.data.w[word] = mix64(seed_ ^ mix64(line * 8 + word));
  return memory_.emplace(line, value).first->second;
}

LineValue& BankModel::arch(uint64_t line) {
  auto found = arch_.find(line);
  if (found != arch_.end()) return found->second;
  LineValue value = memory(line);
  return arch_.emplace(line, value).first->second;
}

void BankModel::accept(Op& op, uint64_t cycle) {
  LineValue& line = arch(op.addr);
  op.accepted = true;
  op.accept_cycle = cycle;
  op.prior = line;
  op.choices.clear();
  if (op.write) {
    hdc::merge(line.data, op.wdata, op.mask);
    // A full-line write sets the poison bit from its own data, a partial one can only add it.
    line.poison = op.partial ? (line.poison || op.wpoison) : op.wpoison;
    written_.insert(op.addr);
    if (!op.partial) lost_.erase(op.addr);
  }
  op.expect = line;
  pending_[op.addr].push_back(op.seq);
  pending_ops_[op.seq] = &op;
}

bool BankModel::complete(Op& op, const Line& data, bool poison, uint64_t cycle, bool must_poison) {
  bool ok = true;
  auto queue = pending_.find(op.addr);
  if (queue == pending_.end() || queue->second.empty()) {
    chk_.error("response for op %llu line %llx that has no operation pending", (unsigned long long)op.seq,
               (unsigned long long)op.addr);
    return false;
  }
  if (queue->second.front() != op.seq) {
    const Op* older = pending_ops_[queue->second.front()];
    chk_.error("line %llx: op %llu (%s port %u slot %u) completed before older op %llu (%s port %u slot %u)",
               (unsigned long long)op.addr, (unsigned long long)op.seq, op.write ? "write" : "read", op.port, op.slot,
               (unsigned long long)older->seq, older->write ? "write" : "read", older->port, older->slot);
    ok = false;
  }
  // A read that a self-snoop write may have passed shows its side first
  bool settled = true;
  if (!op.write && !op.choices.empty() && !must_poison && !contained_) settled = settle_choices(op, data, poison);

  auto& entries = queue->second;
  for (auto it = entries.begin(); it != entries.end(); ++it) {
    if (*it == op.seq) {
      entries.erase(it);
      break;
    }
  }
  if (entries.empty()) {
    pending_.erase(queue);
    self_snoop_points_.erase(op.addr);
  }

  // The latest self-snoop write's point moves to the head of the line when the
  // write it follows completes. A write behind it that completes leaves every
  // request still pending behind it too, and their priors already hold its
  // value, so the point is dropped.
  auto point = self_snoop_points_.find(op.addr);
  if (op.write && point != self_snoop_points_.end()) {
    if (point->second.after_write == op.seq)
      point->second.after_write = 0;
    else if (point->second.after_write == 0)
      self_snoop_points_.erase(point);
  }
  pending_ops_.erase(op.seq);
  op.choices.clear();

  op.done = true;
  op.done_cycle = cycle;
  op.poison_seen = poison;
  op.data_seen = data;
  if (op.write) return ok;

  if (must_poison) {
    if (!poison) {
      chk_.error("read line %llx port %u slot %u: no poison under containment", (unsigned long long)op.addr,
                 op.port, op.slot);
      ok = false;
    }
    return ok;
  }
  // After a fatal tag error the line may have been dropped; only its marking is checked.
  if (contained_) return ok;
  if (!settled) return false;
  if (poison != op.expect.poison) {
    chk_.error("read line %llx port %u slot %u: poison %d, expected %d", (unsigned long long)op.addr, op.port,
               op.slot, poison, op.expect.poison);
    ok = false;
  }
  if (!op.expect.poison && !lost(op.addr) && data != op.expect.data) {
    chk_.error("read line %llx port %u slot %u: data mismatch\n  seen     %s\n  expected %s",
               (unsigned long long)op.addr, op.port, op.slot, hdc::hex(data).c_str(),
               hdc::hex(op.expect.data).c_str());
    ok = false;
  }
  return ok;
}

unsigned BankModel::state(uint64_t line) const {
  auto found = state_.find(line);
  return found == state_.end() ? unsigned(kStateI) : found->second;
}

void BankModel::set_state(uint64_t line, unsigned state) {
  if (state == kStateI)
    state_.erase(line);
  else
    state_[line] = state;
}

void BankModel::drop(uint64_t line) {
  set_state(line, kStateI);
  if (!pending_any(line)) arch(line) = memory(line);
}

SnoopOutcome snoop_table(unsigned state, unsigned op) {
  SnoopOutcome out;
  switch (state) {
    case kStateS:
    case kStateE:
      if (op == kSnpData) out = {kRspSHitSE, false, kStateS};
      if (op == kSnpInv) out = {kRspIHitSE, false, kStateI};
      if (op == kSnpCur) out = {kRspVHitV, false, state};
      break;
    case kStateM:
      if (op == kSnpCur)
        out = {kRspVFwdV, true, kStateM};
      else
        out = {kRspIFwdM, true, kStateI};
      break;
    default: break;
  }
  return out;
}

const char* snp_name(unsigned op) {
  static const char* names[] = {"SnpData", "SnpInv", "SnpCur", "snoop 3"};
  return names[op & 3];
}

const char* rsp_name(unsigned rsp) {
  static const char* names[] = {"RspIHitI", "RspIHitSE", "RspSHitSE", "RspIFwdM",
                                "RspSFwdM", "RspVHitV",  "RspVFwdV",  "response 7"};
  return names[rsp & 7];
}

const char* state_name(unsigned state) {
  static const char* names[] = {"I", "S", "E", "M"};
  return names[state & 3];
}

bool BankModel::pending_any(uint64_t line) const { return pending_.count(line) != 0; }

const std::deque<uint64_t>* BankModel::pending(uint64_t line) const {
  auto found = pending_.find(line);
  return found == pending_.end() ? nullptr : &found->second;
}

bool BankModel::self_snoop_may_pass(uint64_t line, const std::function<PortWait(const Op&)>& wait_of) const {
  auto found = pending_.find(line);
  if (found == pending_.end()) return true;
  for (uint64_t seq : found->second) {
    PortWait wait = wait_of(*pending_ops_.at(seq));
    if (wait == PortWait::kFreeTracker) return true;
    if (wait == PortWait::kLineOperation) return false;
  }
  return true;
}

bool BankModel::pending_kind(uint64_t line, bool write, bool alloc_read) const {
  auto found = pending_.find(line);
  if (found == pending_.end()) return false;
  for (uint64_t seq : found->second) {
    const Op* op = pending_ops_.at(seq);
    if (op->write != write) continue;
    if (write || op->alloc == alloc_read) return true;
  }
  return false;
}

bool BankModel::read_joins(bool alloc_read, unsigned host_op) {
  if (host_op == kRdShared) return true;
  return host_op == kRdCurr && !alloc_read;
}

void BankModel::poison_memory(uint64_t line, size_t from) {
  memory(line).poison = true;
  replay(line, memory(line), from);
}

size_t BankModel::pending_position(uint64_t line, bool write, bool alloc_read) const {
  auto found = pending_.find(line);
  if (found == pending_.end()) return 0;
  for (size_t position = 0; position < found->second.size(); position++) {
    const Op* op = pending_ops_.at(found->second[position]);
    if (op->write != write) continue;
    if (write || op->alloc == alloc_read) return position;
  }
  return 0;
}

bool BankModel::pending_only_full_writes(uint64_t line) const {
  auto found = pending_.find(line);
  if (found == pending_.end()) return false;
  for (uint64_t seq : found->second) {
    const Op* op = pending_ops_.at(seq);
    if (!op->write || op->partial) return false;
  }
  return true;
}

void BankModel::reset_all() {
  for (auto& entry : arch_) {
    if (entry.second.data != memory(entry.first).data || entry.second.poison != memory(entry.first).poison)
      entry.second = memory(entry.first);
  }
  pending_.clear();
  pending_ops_.clear();
  self_snoop_points_.clear();
  state_.clear();
  lost_.clear();
  contained_ = false;
}

void BankModel::write_back(uint64_t line, const Line& data, bool poison) {
  LineValue& value = memory(line);
  value.data = data;
  value.poison = poison;
}

// SELF-SNOOP ORDER
bool BankModel::matches(uint64_t line, const LineValue& expect, const Line& data, bool poison) const {
  return poison == expect.poison && (expect.poison || lost(line) || data == expect.data);
}

BankModel::Runs BankModel::runs_before(uint64_t line, uint64_t accept_cycle) const {
  Runs runs;
  auto found = pending_.find(line);
  if (found == pending_.end()) return runs;
  for (uint64_t seq : found->second) runs.ops.push_back(pending_ops_.at(seq));
  while (runs.early < runs.ops.size() && runs.ops[runs.early]->accept_cycle < accept_cycle) runs.early++;
  for (size_t i = 0; i < runs.early; i++)
    if (runs.ops[i]->write) runs.writes.push_back(i);

  // Self-snoops of a line are ordered as accepted, so a new one follows the previous one's run.
  auto point = self_snoop_points_.find(line);
  if (point != self_snoop_points_.end())
    for (size_t run = 1; run < runs.count(); run++)
      if (runs.ops[runs.writes[run - 1]]->seq == point->second.after_write) runs.first = run;
  return runs;
}

LineValue BankModel::run_value(uint64_t line, const Runs& runs, size_t run) const {
  auto point = self_snoop_points_.find(line);
  if (point != self_snoop_points_.end() && run == runs.first) return point->second.value;
  if (run > 0) return runs.ops[runs.writes[run - 1]]->expect;
  const Op& head = *runs.ops[0];
  return head.choices.empty() ? head.prior : head.choices.front().second;
}

// The latest run whose value is seen, or runs.count() if none is
size_t BankModel::fitting_run(uint64_t line, const Runs& runs, const LineValue& seen) const {
  for (size_t run = runs.count(); run-- > runs.first;)
    if (matches(line, run_value(line, runs, run), seen.data, seen.poison)) return run;
  return runs.count();
}

bool BankModel::self_snoop_read_fits(uint64_t line, uint64_t accept_cycle, const LineValue& seen) const {
  Runs runs = runs_before(line, accept_cycle);
  if (runs.early == 0 || contained_ || seen.poison) return true;
  return fitting_run(line, runs, seen) < runs.count();
}

bool BankModel::order_self_snoop_write(uint64_t line, uint64_t accept_cycle, const LineValue& base,
                                       const LineValue& written, const std::function<bool(const Op&)>& unperformed) {
  Runs runs = runs_before(line, accept_cycle);
  if (runs.ops.empty()) {
    self_snoop_points_.erase(line);
    return true;
  }

  // The run the self-snoop follows, from the line it merged over
  bool ok = true;
  size_t run = 0;
  if (runs.early > 0) {
    run = fitting_run(line, runs, base);
    if (run == runs.count()) {
      if (!contained_ && !lost(line) && !base.poison) {
        chk_.error("self-snoop write of line %llx merged over a line that no order of the %zu requests ahead of it "
                   "gives\n  seen     %s\n  latest   %s",
                   (unsigned long long)line, runs.early, hdc::hex(base.data).c_str(),
                   hdc::hex(run_value(line, runs, runs.count() - 1).data).c_str());
        ok = false;
      }
      run = runs.first;
    }
  }

  // Reads of that run may lie on either side, up to the first one that cannot have been performed
  uint64_t point = 2 * ++order_points_;
  size_t replay_from = runs.end(run);
  for (size_t i = runs.begin(run); i < runs.end(run); i++) {
    Op& op = *runs.ops[i];
    if (unperformed(op)) {
      replay_from = i;
      break;
    }
    if (op.choices.empty()) op.choices.push_back({point - 1, op.expect});
    op.choices.push_back({point, written});
  }

  // Everything behind it sees its write
  LineValue value = written;
  for (size_t i = replay_from; i < runs.ops.size(); i++) {
    Op& op = *runs.ops[i];
    op.prior = value;
    if (op.write) {
      hdc::merge(value.data, op.wdata, op.mask);
      value.poison = op.partial ? (value.poison || op.wpoison) : op.wpoison;
    }
    op.expect = value;
    op.choices.clear();
  }
  arch(line) = value;
  self_snoop_points_[line] = {run == 0 ? 0 : runs.ops[runs.writes[run - 1]]->seq, written};
  return ok;
}

bool BankModel::settle_choices(Op& op, const Line& data, bool poison) {
  std::vector<size_t> fits;
  for (size_t i = 0; i < op.choices.size(); i++)
    if (matches(op.addr, op.choices[i].second, data, poison)) fits.push_back(i);
  if (fits.empty()) {
    chk_.error("read line %llx port %u slot %u: data fits neither side of the self-snoop writes that may have passed "
               "it\n  seen     %s%s",
               (unsigned long long)op.addr, op.port, op.slot, hdc::hex(data).c_str(), poison ? " poisoned" : "");
    for (const auto& choice : op.choices)
      chk_.info("  allowed  %s%s", hdc::hex(choice.second.data).c_str(), choice.second.poison ? " poisoned" : "");
    return false;
  }
  uint64_t low = op.choices[fits.front()].first, high = op.choices[fits.back()].first;
  op.expect = op.choices[fits.front()].second;

  // Reads ahead of it in the line lie no later, and reads behind it no earlier
  bool ok = true;
  bool ahead = true;
  for (uint64_t seq : pending_.at(op.addr)) {
    if (seq == op.seq) {
      ahead = false;
      continue;
    }
    Op& other = *pending_ops_.at(seq);
    if (other.choices.empty()) continue;
    std::vector<std::pair<uint64_t, LineValue>> kept;
    for (const auto& choice : other.choices)
      if (ahead ? choice.first <= high : choice.first >= low) kept.push_back(choice);
    if (kept.empty()) {
      chk_.error("line %llx: read port %u slot %u returned a value that leaves the %s read port %u slot %u no order",
                 (unsigned long long)op.addr, op.port, op.slot, ahead ? "older" : "younger", other.port, other.slot);
      ok = false;
      kept.push_back(other.choices.back());
    }
    other.choices = kept;
    other.expect = kept.front().second;
    if (kept.size() == 1) other.choices.clear();
  }
  return ok;
}

void BankModel::replay(uint64_t line, const LineValue& start, size_t from) {
  LineValue value = start;
  if (const auto* queue = pending(line)) {
    for (size_t position = from; position < queue->size(); position++) {
      Op& op = *pending_ops_.at((*queue)[position]);
      op.prior = value;
      if (op.write) {
        hdc::merge(value.data, op.wdata, op.mask);
        value.poison = op.partial ? (value.poison || op.wpoison) : op.wpoison;
      }
      op.expect = value;
      op.choices.clear();
    }
  }
  self_snoop_points_.erase(line);
  arch(line) = value;
}

}  // namespace bank_tb
