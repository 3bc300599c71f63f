#include <algorithm>
#include <cstdio>

#include "bank_env.h"

namespace bank_tb {

using hdc::sig_get_words;

namespace {

template <typename W>
Line get_line(const W& sig) {
  Line line;
  sig_get_words(sig, 0, hdc::kLineWords, line.w.data());
  return line;
}

constexpr unsigned kSnoopSlots = 32;
constexpr unsigned kHostTrackers = 64;
constexpr unsigned kInBank = 2;           // passes of one engine in flight in the bank
constexpr unsigned kRetryLimit = 2000;    // re-issues of one snoop before it counts as stuck
constexpr uint64_t kReleaseLimit = 200;   // cycles from an unlock to its release pulse
constexpr unsigned kLineAddrBits = 42;    // port field widths of the bench
constexpr unsigned kSetIndexBits = 7;
constexpr unsigned kWayIndexBits = 4;

}  // namespace

// REQUESTS
Snoop& Env::snoop(uint64_t addr, unsigned op, uint64_t not_before) {
  Snoop& snp = snoops_[next_pass_id_];
  snp.id = next_pass_id_++;
  snp.op = op;
  snp.addr = addr;
  snp.not_before = not_before;
  snp.state = Snoop::kIssue;
  // A slot is bound when the snoop is first presented.
  snp.slot = ~0u;
  return snp;
}

SelfSnoop& Env::self_snoop(uint64_t addr, bool write, const Line& data, LineMask mask, bool poison,
                           uint64_t not_before) {
  SelfSnoop& ss = ss_[next_pass_id_];
  ss.id = next_pass_id_++;
  ss.write = write;
  ss.addr = addr;
  ss.data = data;
  ss.mask = mask;
  ss.poison = poison;
  ss.not_before = not_before;
  ss.trk = ~0u;
  return ss;
}

MaintPass& Env::maint(unsigned op, uint64_t addr, bool flip, uint64_t not_before) {
  MaintPass& pass = maint_[next_pass_id_];
  pass.id = next_pass_id_++;
  pass.op = op;
  pass.addr = addr;
  pass.flip = flip;
  pass.set = geo_.set_of(addr);
  pass.not_before = not_before;
  return pass;
}

MaintPass& Env::maint_way(unsigned op, unsigned set, unsigned way, uint64_t not_before) {
  MaintPass& pass = maint_[next_pass_id_];
  pass.id = next_pass_id_++;
  pass.op = op;
  pass.by_way = true;
  pass.set = set;
  pass.way = way;
  pass.not_before = not_before;
  return pass;
}

size_t Env::snoops_open() const {
  size_t count = 0;
  for (const auto& entry : snoops_)
    if (entry.second.state != Snoop::kDone) count++;
  return count;
}

bool Env::passes_idle() const {
  if (snoops_open()) return false;
  for (const auto& entry : ss_)
    if (entry.second.state != SelfSnoop::kDone) return false;
  for (const auto& entry : maint_)
    if (entry.second.state != MaintPass::kDone) return false;
  return true;
}

bool Env::line_locked(uint64_t line) const {
  for (const auto& entry : ss_) {
    const SelfSnoop& ss = entry.second;
    // The lock is given with the answer: a write's from its answer, with or
    // without M data, a read's only when it reads HBM
    if (ss.addr == line && (ss.state == SelfSnoop::kLocked || (ss.write && ss.state == SelfSnoop::kData))) return true;
  }
  return false;
}

bool Env::snooped(uint64_t line) const {
  for (const auto& entry : snoops_) {
    const Snoop& snp = entry.second;
    if (snp.addr == line && snp.issues && snp.state != Snoop::kDone) return true;
  }
  return false;
}

bool Env::line_quiet(uint64_t line, uint64_t pass) const {
  if (model->pending_any(line) || line_has_chain(line, -1) || line_in_vb(line) || line_locked(line)) return false;
  if (model->contained()) return false;
  if (presenting_ && ops_.at(queue_.front()).addr == line) return false;
  for (const auto& entry : ss_)
    if (entry.first != pass && entry.second.addr == line && entry.second.state != SelfSnoop::kDone &&
        entry.second.state != SelfSnoop::kQueued)
      return false;
  for (const auto& entry : maint_) {
    const MaintPass& other = entry.second;
    if (entry.first != pass && other.state == MaintPass::kBank &&
        (other.by_way ? other.set == geo_.set_of(line) : other.addr == line))
      return false;
  }
  for (const auto& trk : trk_)
    if (trk.installing && trk.host_addr == line && model->pending_any(line)) return false;
  return true;
}

bool Env::pass_since(uint64_t line, uint64_t cycle) const {
  for (const auto& entry : snoops_)
    if (entry.second.addr == line && entry.second.answer_cycle && !entry.second.victim &&
        entry.second.op != kSnpCur && entry.second.answer_cycle >= cycle)
      return true;
  for (const auto& entry : ss_)
    if (entry.second.addr == line && entry.second.write && entry.second.rsp_cycle >= cycle) return true;
  for (const auto& entry : maint_)
    if (entry.second.addr == line && entry.second.state == MaintPass::kDone && entry.second.done_cycle >= cycle)
      return true;
  return false;
}

// DRIVE
void Env::drive_passes() {
  Vhdc_bank_tb& t = *top_;

  // Snoop: the oldest snoop in Issue, at most two in the bank
  if (!snp_presented_ && !in_reset_ && top_->init_done_o) {
    unsigned in_bank = 0;
    for (const auto& entry : snoops_)
      if (entry.second.state == Snoop::kBank || entry.second.state == Snoop::kData) in_bank++;
    std::vector<bool> used(kSnoopSlots, false);
    for (const auto& entry : snoops_)
      if (entry.second.state != Snoop::kDone && entry.second.slot < kSnoopSlots) used[entry.second.slot] = true;
    for (auto& entry : snoops_) {
      Snoop& snp = entry.second;
      if (in_bank >= kInBank) break;
      if (snp.state != Snoop::kIssue || cycle_ < snp.not_before) continue;
      if (snp.slot >= kSnoopSlots) {
        auto free = std::find(used.begin(), used.end(), false);
        if (free == used.end()) break;
        snp.slot = unsigned(free - used.begin());
        *free = true;
      }
      snp_presented_ = snp.id;
      break;
    }
  }
  // Fields of an idle port change every cycle, as an engine's request
  // register does, so the bank's arbiter can take a held pass only from its
  // buffer. They come from the cycle count, so the stimulus is unchanged.
  uint64_t junk = mix64(cycle_ ^ 0x5a5a);
  uint64_t junk_addr = mix64(junk) & ((uint64_t(1) << kLineAddrBits) - 1);

  t.snp_valid_i = snp_presented_ != 0;
  if (snp_presented_) {
    const Snoop& snp = snoops_.at(snp_presented_);
    t.snp_slot_i = snp.slot;
    t.snp_op_i = snp.op;
    t.snp_addr_i = snp.addr;
  } else {
    t.snp_slot_i = junk & (kSnoopSlots - 1);
    t.snp_op_i = (junk >> 8) % 3;
    t.snp_addr_i = junk_addr;
  }

  // Self-snoop: in request order, one access per line at a time
  if (!ss_presented_ && !in_reset_ && top_->init_done_o) {
    unsigned in_bank = 0;
    std::vector<bool> used(kHostTrackers, false);
    for (const auto& entry : ss_) {
      const SelfSnoop& ss = entry.second;
      if (ss.state == SelfSnoop::kBank || ss.state == SelfSnoop::kData) in_bank++;
      if (ss.state != SelfSnoop::kDone && ss.trk < kHostTrackers) used[ss.trk] = true;
    }
    std::set<uint64_t> busy_lines;
    for (auto& entry : ss_) {
      SelfSnoop& ss = entry.second;
      if (ss.state == SelfSnoop::kDone) continue;
      bool blocked = busy_lines.count(ss.addr) != 0;
      busy_lines.insert(ss.addr);
      if (ss.state != SelfSnoop::kQueued || blocked) continue;
      if (in_bank >= kInBank || cycle_ < ss.not_before) break;
      // A port request of the line in the same cycle would leave the order free.
      if (presenting_ && ops_.at(queue_.front()).addr == ss.addr) break;
      if (ss.trk >= kHostTrackers) {
        auto free = std::find(used.begin(), used.end(), false);
        if (free == used.end()) break;
        ss.trk = unsigned(free - used.begin());
      }
      ss_presented_ = ss.id;
      break;
    }
  }
  t.ss_valid_i = ss_presented_ != 0;
  if (ss_presented_) {
    const SelfSnoop& ss = ss_.at(ss_presented_);
    t.ss_trk_i = ss.trk;
    t.ss_write_i = ss.write;
    t.ss_addr_i = ss.addr;
  } else {
    t.ss_trk_i = (junk >> 16) & (kHostTrackers - 1);
    t.ss_write_i = (junk >> 24) & 1;
    t.ss_addr_i = junk_addr ^ 1;
  }

  // Unlock after the HBM write, one a cycle
  ss_unlock_driven_ = 0;
  if (!in_reset_) {
    for (auto& entry : ss_) {
      SelfSnoop& ss = entry.second;
      if (ss.state == SelfSnoop::kLocked && ss.unlock_at && ss.unlock_at <= cycle_) {
        ss_unlock_driven_ = ss.id;
        break;
      }
    }
  }
  t.ss_unlock_valid_i = ss_unlock_driven_ != 0;
  t.ss_unlock_trk_i = ss_unlock_driven_ ? ss_.at(ss_unlock_driven_).lock : 0;

  // Maintenance: one pass in flight
  if (!maint_presented_ && !in_reset_ && top_->init_done_o) {
    bool busy = false;
    for (const auto& entry : maint_)
      if (entry.second.state == MaintPass::kBank) busy = true;
    if (!busy) {
      for (auto& entry : maint_) {
        MaintPass& pass = entry.second;
        if (pass.state != MaintPass::kQueued) continue;
        if (cycle_ >= pass.not_before) maint_presented_ = pass.id;
        break;
      }
    }
  }
  t.maint_valid_i = maint_presented_ != 0;
  if (maint_presented_) {
    const MaintPass& pass = maint_.at(maint_presented_);
    t.maint_op_i = pass.op;
    t.maint_flip_i = pass.flip;
    t.maint_by_way_i = pass.by_way;
    t.maint_set_i = pass.set;
    t.maint_way_i = pass.way;
    t.maint_addr_i = pass.by_way ? 0 : pass.addr;
  } else {
    t.maint_op_i = (junk >> 32) & 3;
    t.maint_flip_i = (junk >> 34) & 1;
    t.maint_by_way_i = (junk >> 35) & 1;
    t.maint_set_i = (junk >> 36) & ((1u << kSetIndexBits) - 1);
    t.maint_way_i = (junk >> 44) & ((1u << kWayIndexBits) - 1);
    t.maint_addr_i = junk_addr ^ 2;
  }
}

// HANDOVERS AND TAKES
// A pass is accepted at its port handshake and waits in the bank's one-entry
// buffer until the arbiter takes it into stage 1, in the same cycle when the
// arbiter is free. The bank orders it there, so a self-snoop or maintenance
// pass is placed among the port requests of its line at its take.
void Env::sample_handovers() {
  Vhdc_bank_tb& t = *top_;

  // Snoop accepted
  if (snp_presented_ && t.snp_ready_o) {
    Snoop& snp = snoops_.at(snp_presented_);
    snp_presented_ = 0;
    snp.state = Snoop::kBank;
    snp.accept_cycle = cycle_;
    snp.take_cycle = 0;
    snp.issues++;
    last_progress_ = cycle_;
    // HP-E-14: a GO given in an earlier cycle is seen by this snoop.
    snp.must_wait = -1;
    if (!model->device_bias(snp.addr)) {
      for (unsigned i = 0; i < trk_.size(); i++) {
        const TrackerView& trk = trk_[i];
        if (trk.installing && trk.awaiting_data && trk.host_addr == snp.addr && trk.go_cycle < cycle_)
          snp.must_wait = int(i);
      }
    }
    chk.debug("snoop %llu %s line %llx accepted in slot %u", (unsigned long long)snp.id, snp_name(snp.op),
              (unsigned long long)snp.addr, snp.slot);
  }

  // Self-snoop accepted
  if (ss_presented_ && t.ss_ready_o) {
    SelfSnoop& ss = ss_.at(ss_presented_);
    ss_presented_ = 0;
    ss.state = SelfSnoop::kBank;
    ss.accept_cycle = cycle_;
    ss.take_cycle = 0;
    last_progress_ = cycle_;
    if (!model->is_devmem(ss.addr) || !model->device_bias(ss.addr))
      chk.error("testbench sent a self-snoop of line %llx, which is not device bias", (unsigned long long)ss.addr);
    chk.debug("self-snoop %s line %llx accepted, host tracker %u", ss.write ? "write" : "read",
              (unsigned long long)ss.addr, ss.trk);
  }

  // Maintenance accepted
  if (maint_presented_ && t.maint_ready_o) {
    MaintPass& pass = maint_.at(maint_presented_);
    maint_presented_ = 0;
    pass.state = MaintPass::kBank;
    pass.accept_cycle = cycle_;
    pass.take_cycle = 0;
    last_progress_ = cycle_;
  }

  // Takes, at most one accepted pass of each kind waiting for its own
  if (t.probe_snp_take_o || t.probe_ss_take_o || t.probe_maint_take_o) last_progress_ = cycle_;
  std::vector<Snoop*> snp_held;
  for (auto& entry : snoops_)
    if (entry.second.state == Snoop::kBank && !entry.second.take_cycle) snp_held.push_back(&entry.second);
  if (snp_held.size() > 1) chk.error("%zu snoops accepted and not taken into stage 1", snp_held.size());
  if (t.probe_snp_take_o) {
    if (snp_held.empty())
      chk.error("a snoop entered stage 1 with none accepted");
    else
      snp_held.front()->take_cycle = cycle_;
  }

  std::vector<SelfSnoop*> ss_held;
  for (auto& entry : ss_)
    if (entry.second.state == SelfSnoop::kBank && !entry.second.take_cycle) ss_held.push_back(&entry.second);
  if (ss_held.size() > 1) chk.error("%zu self-snoops accepted and not taken into stage 1", ss_held.size());
  if (t.probe_ss_take_o) {
    if (ss_held.empty())
      chk.error("a self-snoop entered stage 1 with none accepted");
    else
      ss_take(*ss_held.front());
  }

  std::vector<MaintPass*> maint_held;
  for (auto& entry : maint_)
    if (entry.second.state == MaintPass::kBank && !entry.second.take_cycle) maint_held.push_back(&entry.second);
  if (maint_held.size() > 1) chk.error("%zu maintenance passes accepted and not taken into stage 1", maint_held.size());
  if (t.probe_maint_take_o) {
    if (maint_held.empty())
      chk.error("a maintenance pass entered stage 1 with none accepted");
    else
      maint_take(*maint_held.front());
  }
}

void Env::ss_take(SelfSnoop& ss) {
  ss.take_cycle = cycle_;
  ss.strict = line_quiet(ss.addr, ss.id);
  ss.vb_at_accept = line_in_vb(ss.addr);
  ss.before = model->arch(ss.addr);
  ss.state_before = model->state(ss.addr);
  if (ss.write) {
    // Ordered ahead of every port request accepted from this cycle on
    LineValue after = ss.before;
    hdc::merge(after.data, ss.data, ss.mask);
    after.poison = ss.poison || (ss.before.poison && ss.mask != hdc::kFullMask);
    ss.after = after;
    model->arch(ss.addr) = after;
  }
  chk.debug("self-snoop %s line %llx taken after %llu cycles in the buffer", ss.write ? "write" : "read",
            (unsigned long long)ss.addr, (unsigned long long)(cycle_ - ss.accept_cycle));
}

void Env::maint_take(MaintPass& pass) {
  pass.take_cycle = cycle_;
  pass.vb_mark = vb_log.size();
  pass.d2h_mark = d2h_log.size();
  pass.hbm_before = hbm_count.count(pass.addr) ? hbm_count[pass.addr] : 0;
  // A pass by way is predictable only while no port request can evict in the set.
  pass.strict = pass.by_way ? (outstanding_ == 0 && queue_.empty() && !presenting_) : line_quiet(pass.addr, pass.id);
  pass.state_before = pass.by_way ? 0 : model->state(pass.addr);
}

// SAMPLE
void Env::sample_passes() {
  Vhdc_bank_tb& t = *top_;

  // Releases come before the answers of the same cycle.
  bool released = t.release_valid_o;
  unsigned released_trk = t.release_trk_o;
  if (released) {
    release_log.push_back({cycle_, released_trk});
    release_due_.erase(released_trk);
    for (auto& entry : snoops_) {
      Snoop& snp = entry.second;
      if (snp.state == Snoop::kParked && snp.park_trk == released_trk) snp.state = Snoop::kIssue;
    }
  }

  // Snoop answer
  if (t.snp_rsp_valid_o) {
    last_progress_ = cycle_;
    Snoop* found = nullptr;
    for (auto& entry : snoops_)
      if (entry.second.state == Snoop::kBank && entry.second.take_cycle && entry.second.slot == t.snp_rsp_slot_o)
        found = &entry.second;
    if (!found) {
      chk.error("snoop answer for slot %u, which has no snoop in the bank", unsigned(t.snp_rsp_slot_o));
    } else {
      Snoop& snp = *found;
      unsigned result = t.snp_rsp_result_o;
      snp.results.push_back(result);
      chk.debug("snoop %llu line %llx answer %u", (unsigned long long)snp.id, (unsigned long long)snp.addr, result);
      switch (result) {
        case kSnrAnswer: snoop_answer(snp); break;
        case kSnrVictim: victim_answer(snp, t.snp_rsp_vb_o); break;
        case kSnrWait: {
          unsigned trk = t.snp_rsp_trk_o;
          snp.waits++;
          if (!wait_allowed(snp, trk))
            chk.error("snoop %s line %llx answered WAIT on tracker %u, which holds no GO or lock of the line",
                      snp_name(snp.op), (unsigned long long)snp.addr, trk);
          if (trk >= geo_.trackers) chk.error("snoop WAIT names tracker %u of %u", trk, geo_.trackers);
          snp.park_trk = trk;
          snp.state = (released && released_trk == trk) ? Snoop::kIssue : Snoop::kParked;
          break;
        }
        default:
          snp.retries++;
          snp.state = Snoop::kIssue;
          break;
      }
      if (snp.issues > kRetryLimit) {
        chk.error("snoop %s line %llx issued %u times without an answer", snp_name(snp.op),
                  (unsigned long long)snp.addr, snp.issues);
        snp.state = Snoop::kDone;
      }
    }
  }

  // Snoop data
  if (t.snp_data_valid_o) {
    last_progress_ = cycle_;
    Snoop* found = nullptr;
    for (auto& entry : snoops_)
      if (entry.second.state == Snoop::kData && entry.second.slot == t.snp_data_slot_o) found = &entry.second;
    if (!found)
      chk.error("snoop data for slot %u, which waits for none", unsigned(t.snp_data_slot_o));
    else
      snoop_data(*found, t.snp_data_poison_o, get_line(t.snp_data_data_o));
  }

  // Self-snoop answer
  if (t.ss_rsp_valid_o) {
    last_progress_ = cycle_;
    SelfSnoop* found = nullptr;
    for (auto& entry : ss_)
      if (entry.second.state == SelfSnoop::kBank && entry.second.take_cycle && entry.second.trk == t.ss_rsp_trk_o)
        found = &entry.second;
    if (!found)
      chk.error("self-snoop answer for host tracker %u, which has none in the bank", unsigned(t.ss_rsp_trk_o));
    else
      ss_answer(*found);
  }
  if (t.ss_data_valid_o) {
    last_progress_ = cycle_;
    SelfSnoop* found = nullptr;
    for (auto& entry : ss_)
      if (entry.second.state == SelfSnoop::kData && entry.second.trk == t.ss_data_trk_o) found = &entry.second;
    if (!found) {
      chk.error("self-snoop data for host tracker %u, which waits for none", unsigned(t.ss_data_trk_o));
    } else {
      SelfSnoop& ss = *found;
      ss.result.data = get_line(t.ss_data_data_o);
      ss.result.poison = t.ss_data_poison_o;
      if (ss.strict) {
        if (ss.result.poison != ss.before.poison)
          chk.error("self-snoop data of line %llx poison %d, expected %d", (unsigned long long)ss.addr,
                    ss.result.poison, ss.before.poison);
        else if (!ss.before.poison && ss.result.data != ss.before.data)
          chk.error("self-snoop data of line %llx mismatch\n  seen     %s\n  expected %s",
                    (unsigned long long)ss.addr, hdc::hex(ss.result.data).c_str(),
                    hdc::hex(ss.before.data).c_str());
      }
      ss_finish(ss);
    }
  }
  if (ss_unlock_driven_) {
    SelfSnoop& ss = ss_.at(ss_unlock_driven_);
    ss.state = SelfSnoop::kDone;
    ss.done_cycle = cycle_;
    release_due_[ss.lock] = cycle_;
    last_progress_ = cycle_;
  }
  for (const auto& due : release_due_)
    if (cycle_ == due.second + kReleaseLimit)
      chk.error("no release of tracker %u within %llu cycles of its unlock", due.first,
                (unsigned long long)kReleaseLimit);

  // Maintenance
  if (t.maint_done_o) {
    last_progress_ = cycle_;
    MaintPass* found = nullptr;
    for (auto& entry : maint_)
      if (entry.second.state == MaintPass::kBank && entry.second.take_cycle) found = &entry.second;
    if (!found)
      chk.error("maint_done_o with no maintenance pass in the bank");
    else
      maint_finish(*found);
  }
}

// SNOOP CHECKS
bool Env::wait_allowed(const Snoop& snp, unsigned trk) const {
  if (model->device_bias(snp.addr)) return false;
  // A write lock can sit on any tracker, so only a GO alone names its tracker.
  bool lock = model->pending_kind(snp.addr, true, false) || line_locked(snp.addr);
  if (snp.must_wait >= 0) return lock || trk == unsigned(snp.must_wait);
  if (lock) return true;
  for (unsigned i = 0; i < trk_.size(); i++) {
    const TrackerView& view = trk_[i];
    if (view.installing && view.host_addr == snp.addr && model->pending_any(snp.addr) && i == trk) return true;
  }
  return false;
}

void Env::snoop_answer(Snoop& snp) {
  Vhdc_bank_tb& t = *top_;
  unsigned rsp = t.snp_rsp_op_o;
  bool data = t.snp_rsp_data_o;
  snp.rsp = rsp;
  snp.answer_cycle = cycle_;
  snp.forwards = data;
  snp.strict = line_quiet(snp.addr);
  snp.expect = model->arch(snp.addr);
  bool forwarding_rsp = rsp == kRspIFwdM || rsp == kRspVFwdV;
  if (data != forwarding_rsp)
    chk.error("snoop %s line %llx answered %s with data %d", snp_name(snp.op), (unsigned long long)snp.addr,
              rsp_name(rsp), data);

  if (model->is_devmem(snp.addr) && model->device_bias(snp.addr)) {
    if (rsp != kRspIHitI || data)
      chk.error("snoop %s of device-bias line %llx answered %s, expected RspIHitI", snp_name(snp.op),
                (unsigned long long)snp.addr, rsp_name(rsp));
  } else {
    if (snp.must_wait >= 0)
      chk.error("snoop %s line %llx answered %s although tracker %d had GO in cycle %llu and no data (HP-E-14)",
                snp_name(snp.op), (unsigned long long)snp.addr, rsp_name(rsp), snp.must_wait,
                (unsigned long long)trk_[snp.must_wait].go_cycle);
    bool victim_before = false;
    for (const auto& entry : vb_)
      if (entry.state == VbEntry::kBusy && entry.addr == snp.addr && entry.alloc_cycle < snp.accept_cycle)
        victim_before = true;
    if (victim_before)
      chk.error("snoop %s line %llx answered %s from the cache while the line is a victim entry", snp_name(snp.op),
                (unsigned long long)snp.addr, rsp_name(rsp));
    unsigned state = model->state(snp.addr);
    std::vector<unsigned> allowed;
    if (snp.strict) {
      allowed.push_back(state);
      if (state == kStateS) allowed.push_back(kStateI);  // dropped silently
    } else {
      allowed = {kStateI, kStateS, kStateE, kStateM};
    }
    bool matched = false;
    unsigned next = kStateI;
    for (unsigned candidate : allowed) {
      SnoopOutcome out = snoop_table(candidate, snp.op);
      if (out.rsp == rsp && out.data == data) {
        matched = true;
        next = out.next;
        break;
      }
    }
    if (!matched)
      chk.error("snoop %s line %llx answered %s, expected %s for a line in %s", snp_name(snp.op),
                (unsigned long long)snp.addr, rsp_name(rsp), rsp_name(snoop_table(state, snp.op).rsp),
                state_name(state));
    else if (snp.op != kSnpCur)  // HP-T-09, even where the answer fits an S and an E line
      model->set_state(snp.addr, next);
    chk.debug("snoop %llu line %llx answered %s, strict %d, model state %s, now %s", (unsigned long long)snp.id,
              (unsigned long long)snp.addr, rsp_name(rsp), snp.strict, state_name(state),
              state_name(model->state(snp.addr)));
  }
  snp.state = data ? Snoop::kData : Snoop::kDone;
  if (!data) snp.done_cycle = cycle_;
}

void Env::snoop_data(Snoop& snp, bool poison, const Line& seen) {
  Line data = seen;
  if (sabotage_snoop) {
    data.w[3] ^= 1ull << 17;
    sabotage_snoop--;
  }
  snp.poison_seen = poison;
  snp.data_seen = data;
  snp.state = Snoop::kDone;
  snp.done_cycle = cycle_;
  if (snp.strict && !contain_) {
    if (poison != snp.expect.poison)
      chk.error("snoop %s line %llx data poison %d, expected %d", snp_name(snp.op), (unsigned long long)snp.addr,
                poison, snp.expect.poison);
    else if (!poison && data != snp.expect.data)
      chk.error("snoop %s line %llx data mismatch\n  seen     %s\n  expected %s", snp_name(snp.op),
                (unsigned long long)snp.addr, hdc::hex(data).c_str(), hdc::hex(snp.expect.data).c_str());
  }
  // The host now holds the line as forwarded.
  if (snp.rsp == kRspIFwdM) {
    model->write_back(snp.addr, data, poison);
    if (poison && !model->pending_any(snp.addr)) model->mark_poisoned(snp.addr);
  } else if (poison && !model->pending_any(snp.addr)) {
    model->mark_poisoned(snp.addr);
  }
}

void Env::victim_answer(Snoop& snp, unsigned position) {
  // The answer names the entry by its place in the victim view, dirty entries first and
  // notices after them; the bench keeps entries by their tag numbering (notices from 16).
  unsigned idx = position < geo_.dirty_victims ? position : 16 + (position - geo_.dirty_victims);
  snp.victim = true;
  snp.state = Snoop::kDone;
  snp.done_cycle = cycle_;
  // The entry may retire between the bank's lookup and its answer. The victim
  // buffer then finds another line or none, and answers RspIHitI.
  if (idx < vb_.size() && !(vb_[idx].state == VbEntry::kBusy && vb_[idx].addr == snp.addr) &&
      vb_retired_[idx].first == snp.addr && vb_retired_[idx].second >= snp.accept_cycle) {
    snp.rsp = kRspIHitI;
    return;
  }
  if (idx >= vb_.size() || vb_[idx].state != VbEntry::kBusy || vb_[idx].addr != snp.addr) {
    chk.error("snoop %s line %llx answered VICTIM entry %u, which does not hold the line", snp_name(snp.op),
              (unsigned long long)snp.addr, idx);
    return;
  }
  // The victim buffer's own answer: a dirty host victim not yet forwarded gives its line.
  VbEntry& entry = vb_[idx];
  if (entry.kind == kVbDirtyHost && !entry.forwarded) {
    snp.rsp = snp.op == kSnpCur ? kRspVFwdV : kRspIFwdM;
    if (snp.op != kSnpCur) entry.forwarded = true;
  } else {
    snp.rsp = kRspIHitI;
  }
}

// SELF-SNOOP CHECKS
void Env::ss_answer(SelfSnoop& ss) {
  Vhdc_bank_tb& t = *top_;
  ss.rsp_cycle = cycle_;
  ss.m_data = t.ss_rsp_m_data_o;
  bool locked = t.ss_rsp_locked_o;
  ss.lock = t.ss_rsp_lock_o;
  // A write always locks the line, and a read locks it while it reads HBM
  if (locked != (ss.write || !ss.m_data))
    chk.error("self-snoop %s line %llx answered locked %d with m_data %d", ss.write ? "write" : "read",
              (unsigned long long)ss.addr, locked, ss.m_data);
  if (locked && ss.lock >= geo_.trackers) chk.error("self-snoop lock names tracker %u of %u", ss.lock, geo_.trackers);
  if (ss.vb_at_accept && line_in_vb(ss.addr))
    chk.error("self-snoop line %llx answered while its victim entry has not retired", (unsigned long long)ss.addr);
  if (ss.strict) {
    unsigned state = model->state(ss.addr);
    if (ss.m_data != (state == kStateM))
      chk.error("self-snoop %s line %llx answered m_data %d for a line in %s", ss.write ? "write" : "read",
                (unsigned long long)ss.addr, ss.m_data, state_name(state));
  }
  if (ss.m_data) {
    ss.state = SelfSnoop::kData;
    return;
  }
  ss.result = model->memory(ss.addr);
  ss_finish(ss);
}

void Env::ss_finish(SelfSnoop& ss) {
  if (!ss.write) {
    if (!ss.strict && !model->self_snoop_read_fits(ss.addr, ss.take_cycle, ss.result))
      chk.error("self-snoop read of line %llx (m_data %d) returned a line that no order of the requests ahead of it "
                "gives\n  seen     %s",
                (unsigned long long)ss.addr, ss.m_data, hdc::hex(ss.result.data).c_str());
    if (ss.m_data) {
      ss.state = SelfSnoop::kDone;
      ss.done_cycle = cycle_;
    } else {
      // The HBM read is taken at the answer, and the unlock follows its data
      ss.state = SelfSnoop::kLocked;
      ss.unlock_at = cycle_ + rng.range(ss_unlock_min, ss_unlock_max);
    }
    return;
  }
  // Write: merge over the line from the bank or from HBM, write HBM, then unlock.
  LineValue written = ss.result;
  hdc::merge(written.data, ss.data, ss.mask);
  written.poison = ss.poison || (ss.result.poison && ss.mask != hdc::kFullMask);
  if (ss.strict && (written.poison != ss.after.poison || (!written.poison && written.data != ss.after.data)))
    chk.error("self-snoop write of line %llx: the merged line differs from the model (m_data %d)",
              (unsigned long long)ss.addr, ss.m_data);
  model->write_back(ss.addr, written.data, written.poison);
  model->set_state(ss.addr, kStateI);

  // Earlier port requests of the line that waited for a tracker may have been
  // passed (BI-E-08). A read of a line that was never filled nor held in M has
  // not been performed, so the self-snoop is ordered ahead of it.
  bool never_filled = !fills.count(ss.addr) || fills.at(ss.addr) == 0;
  bool never_cached = never_filled && ss.state_before != kStateM && !ss.m_data && !ss.vb_at_accept;
  model->order_self_snoop_write(ss.addr, ss.take_cycle, ss.result, written,
                                [&](const Op& op) { return never_cached && !op.write && !op.done; });
  ss.state = SelfSnoop::kLocked;
  ss.unlock_at = cycle_ + rng.range(ss_unlock_min, ss_unlock_max);
}

// MAINTENANCE CHECKS
void Env::maint_finish(MaintPass& pass) {
  pass.state = MaintPass::kDone;
  pass.done_cycle = cycle_;
  std::vector<std::pair<unsigned, uint64_t>> allocs(vb_log.begin() + long(pass.vb_mark), vb_log.end());
  if (pass.op == kMopOwn) {
    unsigned owns = 0, others = 0;
    for (size_t i = pass.d2h_mark; i < d2h_log.size(); i++) {
      if (d2h_log[i].second == pass.addr && d2h_log[i].first == kRdOwnNoData)
        owns++;
      else if (d2h_log[i].second == pass.addr)
        others++;
    }
    chk.check(owns == 1 && others == 0, "own pass of line %llx sent %u RdOwnNoData and %u other requests",
              (unsigned long long)pass.addr, owns, others);
    bool go = false;
    for (const auto& trk : trk_)
      if (trk.maint_own && trk.host_addr == pass.addr && trk.go_sent && trk.go == kGoE) go = true;
    chk.check(go, "own pass of line %llx done before its GO-E", (unsigned long long)pass.addr);
    unsigned hbm_after = hbm_count.count(pass.addr) ? hbm_count[pass.addr] : 0;
    chk.check(hbm_after == pass.hbm_before, "own pass of line %llx read HBM", (unsigned long long)pass.addr);
    model->set_state(pass.addr, kStateI);
    return;
  }
  if (pass.op == kMopScrub) return;

  if (pass.by_way) {
    if (!pass.strict || last_accept_cycle >= pass.take_cycle) return;
    for (const auto& alloc : allocs) {
      if (geo_.set_of(alloc.second) != pass.set)
        chk.error("%s pass of set %u way %u evicted line %llx of set %u", pass.op == kMopFlush ? "flush" : "inval",
                  pass.set, pass.way, (unsigned long long)alloc.second, geo_.set_of(alloc.second));
      if (pass.op == kMopInval)
        chk.error("inval pass of set %u way %u made a victim entry for line %llx", pass.set, pass.way,
                  (unsigned long long)alloc.second);
      model->set_state(alloc.second, kStateI);
    }
    if (allocs.size() > 1)
      chk.error("%s pass of set %u way %u made %zu victim entries", pass.op == kMopFlush ? "flush" : "inval", pass.set,
                pass.way, allocs.size());
    return;
  }

  unsigned made = 0, kind = 0;
  for (const auto& alloc : allocs) {
    if (alloc.second == pass.addr) {
      made++;
      kind = alloc.first;
    }
  }
  if (pass.strict) {
    unsigned state = pass.state_before;
    bool device = !model->host_owned(pass.addr);
    int want = -1;  // no victim entry
    if (pass.op == kMopFlush && state == kStateM) want = device ? kVbDirtyDevice : kVbDirtyHost;
    if (pass.op == kMopFlush && state == kStateE && !device) want = kVbCleanNotice;
    bool ok = want < 0 ? made == 0 : (made == 1 && kind == unsigned(want));
    chk.check(ok, "%s pass of line %llx in %s (%s) made %u victim entries of kind %u, expected %s",
              pass.op == kMopFlush ? "flush" : "inval", (unsigned long long)pass.addr, state_name(state),
              device ? "device bias" : "host owned", made, kind,
              want < 0 ? "none" : want == kVbDirtyHost ? "a dirty host victim"
                                  : want == kVbDirtyDevice ? "a dirty device victim" : "a clean notice");
  }
  if (pass.op == kMopInval && made)
    chk.error("inval pass of line %llx made a victim entry", (unsigned long long)pass.addr);
  if (pass.op == kMopInval)
    model->drop(pass.addr);
  else
    model->set_state(pass.addr, kStateI);
}

}  // namespace bank_tb
