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
  auto& entries = queue->second;
  for (auto it = entries.begin(); it != entries.end(); ++it) {
    if (*it == op.seq) {
      entries.erase(it);
      break;
    }
  }
  if (entries.empty()) pending_.erase(queue);
  pending_ops_.erase(op.seq);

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
  for (uint64_t seq : found->second)
    if (wait_of(*pending_ops_.at(seq)) != PortWait::kFreeTracker) return false;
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
  state_.clear();
  lost_.clear();
  contained_ = false;
}

void BankModel::write_back(uint64_t line, const Line& data, bool poison) {
  LineValue& value = memory(line);
  value.data = data;
  value.poison = poison;
}

}  // namespace bank_tb
