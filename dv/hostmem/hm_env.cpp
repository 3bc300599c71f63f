#include "hm_env.h"

#include <algorithm>
#include <cstdio>

#include "hdc_ram_hook.h"

namespace hm_tb {

using hdc::sig_get;
using hdc::sig_get_words;
using hdc::sig_set;
using hdc::sig_set_words;

namespace {

template <typename W>
Line get_line(const W& sig, unsigned lsb = 0) {
  Line line;
  sig_get_words(sig, lsb, hdc::kLineWords, line.w.data());
  return line;
}

template <typename W>
void set_line(W& sig, const Line& line, unsigned lsb = 0) {
  sig_set_words(sig, lsb, hdc::kLineWords, line.w.data());
}

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

constexpr unsigned kClassPoisonIn = 3;
constexpr unsigned kClassUncorrectable = 1;
constexpr unsigned kSourceHost = 8;
constexpr unsigned kSourceHostmem = 12;
constexpr unsigned kTrkW = 6;
constexpr unsigned kLockW = 5;
constexpr unsigned kLineAddrW = 42;

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed) : rng(seed) {
  hdc_ram_set_seed(seed);
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_ = new Vhdc_hostmem_tb(ctx_);
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  trackers_ = top_->cfg_trackers_o;
  banks_ = top_->cfg_banks_o;
  bank_bits_ = top_->cfg_bank_bits_o;
  ss_trackers_ = top_->cfg_ss_trackers_o;
  lb_ram = unsigned(hdc_ram_find("u_hostmem.u_buf.u_ram"));
  chk.info("host memory engine: %u trackers, %u banks, seed %llu", trackers_, banks_, (unsigned long long)seed);
}

Env::~Env() {
  top_->final();
  delete top_;
  delete ctx_;
}

// CLOCK AND RESET
void Env::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  if (!in_reset_) sample();
  if (on_cycle) on_cycle();
  top_->clk_i = 1;
  top_->eval();
  cycle_++;
  chk.cycle = cycle_;
  if (ctx_->gotError() || ctx_->gotFinish()) {
    chk.error("simulation stopped by an assertion or $finish");
    throw std::runtime_error("simulation stopped");
  }
  check_progress();
  if (chk.stop()) throw std::runtime_error("too many errors");
}

void Env::reset(unsigned cycles) {
  in_reset_ = true;
  top_->rst_ni = 0;
  top_->eval();
  clear_agents();
  for (unsigned i = 0; i < cycles; i++) step();
  top_->rst_ni = 1;
  in_reset_ = false;
  last_progress_ = cycle_;
}

// Everything in flight is lost. HBM keeps what was written, and is the new image.
void Env::clear_agents() {
  for (auto& entry : accesses)
    if (!entry.second.done) entry.second.done = true;
  rd_q_.clear();
  wr_q_.clear();
  rd_presenting_ = wr_presenting_ = false;
  rd_tags_.clear();
  wr_tags_.clear();
  rd_cpl_seen_ = false;
  wr_cpl_seen_ = false;
  accepted_reads_ = presented_reads_ = accepted_writes_ = presented_writes_ = 0;
  reads_out_ = writes_out_ = 0;
  truth_.clear();
  cached_.clear();
  expected_events_.clear();
  seen_events_.clear();
  hbm_rd_q_.clear();
  hbm_rd_presenting_ = -1;
  hbm_b_q_.clear();
  hbm_rd_open_.clear();
  hbm_wr_open_.clear();
  bias_q_.clear();
  bias_open_.clear();
  for (auto& bank : bank_) bank = Bank();
  enable_ = false;
  contain_ = false;
  flip_active_ = false;
}

// STIMULUS
Access& Env::read(uint64_t line) {
  Access& acc = accesses[next_seq_];
  acc.seq = next_seq_++;
  acc.write = false;
  acc.line = line;
  rd_q_.push_back(acc.seq);
  return acc;
}

Access& Env::write(uint64_t line, const Line& data, LineMask mask, bool poison) {
  Access& acc = accesses[next_seq_];
  acc.seq = next_seq_++;
  acc.write = true;
  acc.line = line;
  acc.data = data;
  acc.mask = mask;
  acc.poison = poison;
  wr_q_.push_back(acc.seq);
  return acc;
}

Access& Env::write_random(uint64_t line, bool full, bool poison) {
  LineMask mask = hdc::kFullMask;
  if (!full) {
    do {
      switch (rng.below(3)) {
        case 0: mask = rng.next(); break;
        case 1: mask = uint64_t(0xff) << (8 * rng.below(8)); break;
        default: mask = (uint64_t(1) << rng.range(1, 63)) - 1; break;
      }
    } while (mask == hdc::kFullMask || mask == 0);
  }
  return write(line, rng.line(), mask, poison);
}

void Env::pair(uint64_t line, const Line& data, LineMask mask) {
  read(line).pair = true;
  write(line, data, mask, false).pair = true;
}

bool Env::idle() const {
  for (const auto& entry : accesses)
    if (!entry.second.done) return false;
  return true;
}

bool Env::drain(uint64_t limit) {
  uint64_t start = cycle_;
  while (!idle()) {
    if (cycle_ - start > limit) {
      chk.error("accesses still open after %llu cycles", (unsigned long long)limit);
      return false;
    }
    step();
  }
  // Trailing unlocks, error events and HBM answers
  steps(40);
  return true;
}

// WORLD
bool Env::inside(uint64_t line) const {
  uint64_t page = line >> 6;
  return page >= devmem_base_page_ && page < devmem_limit_page_;
}

bool Env::bias_of(uint64_t page) const {
  auto it = bias_.find(page);
  return it != bias_.end() && it->second;
}

MemLine Env::hbm_default(uint64_t line) const {
  MemLine value;
  for (unsigned word = 0; word < hdc::kLineWords; word++) value.data.w[word] = mix(line * 8 + word);
  return value;
}

MemLine& Env::hbm_line(uint64_t line) {
  auto it = hbm_.find(line);
  if (it == hbm_.end()) it = hbm_.emplace(line, hbm_default(line)).first;
  return it->second;
}

MemLine Env::truth(uint64_t line) {
  auto it = truth_.find(line);
  if (it == truth_.end()) it = truth_.emplace(line, hbm_line(line)).first;
  return it->second;
}

void Env::cache_modified(uint64_t line, const Line& data, bool poison) {
  bank_[bank_of(line)].cache[line] = {data, poison};
  cached_[line] = true;
  truth_[line] = {data, poison};
}

const Access* Env::access_by_tag(bool write, unsigned tag) const {
  const auto& tags = write ? wr_tags_ : rd_tags_;
  auto it = tags.find(tag);
  if (it == tags.end()) return nullptr;
  return &accesses.at(it->second);
}

// REFERENCE
// Accesses of one line are performed in handshake order, so each one's result is known
// at its handshake.
void Env::accept(Access& acc) {
  acc.accepted = true;
  acc.accepted_at = cycle_;
  acc.outside = !inside(acc.line);
  acc.device = !acc.outside && bias_of(acc.line >> 6);
  last_progress_ = cycle_;
  if (acc.write) {
    accepted_writes_++;
    if (acc.poison) expected_events_.insert({kClassPoisonIn, kSourceHost, acc.line});
    if (acc.outside) return;
    MemLine old = truth(acc.line);
    MemLine now = old;
    hdc::merge(now.data, acc.data, acc.mask);
    now.poison = acc.poison || (old.poison && acc.mask != hdc::kFullMask);
    truth_[acc.line] = now;
    if (acc.device) cached_[acc.line] = false;
    acc.expect_error = bad_write_.count(acc.line) != 0;
    if (acc.expect_error) expected_events_.insert({kClassUncorrectable, kSourceHostmem, acc.line});
    return;
  }
  accepted_reads_++;
  if (acc.outside) {
    acc.expect_data = Line();
    acc.expect_poison = true;
    acc.expect_keep = false;
    return;
  }
  MemLine value = truth(acc.line);
  bool from_cache = acc.device && cached_[acc.line];
  acc.expect_data = value.data;
  acc.expect_poison = value.poison ||
                      (!from_cache && (bad_read_.count(acc.line) != 0 || logged_read_.count(acc.line) != 0));
  acc.expect_keep = !acc.device;
}

// DRIVE
void Env::drive() {
  top_->enable_i = enable_;
  top_->contain_i = contain_;
  top_->flip_active_i = flip_active_;
  top_->flip_page_i = flip_page_;
  top_->devmem_base_i = devmem_base_page_;
  top_->devmem_limit_i = devmem_limit_page_;

  // host requests
  auto free_tag = [&](const std::map<unsigned, uint64_t>& tags) {
    unsigned start = unsigned(rng.below(256));
    for (unsigned i = 0; i < 256; i++)
      if (!tags.count((start + i) % 256)) return int((start + i) % 256);
    return -1;
  };
  if (!in_reset_) {
    bool rd_front_pair = !rd_q_.empty() && accesses[rd_q_.front()].pair;
    bool wr_front_pair = !wr_q_.empty() && accesses[wr_q_.front()].pair;
    bool pair_ready = rd_front_pair && wr_front_pair && !rd_presenting_ && !wr_presenting_;
    if (!rd_presenting_ && !rd_q_.empty() && (rd_front_pair ? pair_ready : rng.chance(knobs.rd_req_rate))) {
      int tag = free_tag(rd_tags_);
      if (tag >= 0) {
        rd_cur_ = rd_q_.front();
        rd_q_.pop_front();
        accesses[rd_cur_].tag = unsigned(tag);
        rd_tags_[unsigned(tag)] = rd_cur_;
        rd_presenting_ = true;
      }
    }
    if (!wr_presenting_ && !wr_q_.empty() && (wr_front_pair ? pair_ready : rng.chance(knobs.wr_req_rate))) {
      int tag = free_tag(wr_tags_);
      if (tag >= 0) {
        wr_cur_ = wr_q_.front();
        wr_q_.pop_front();
        accesses[wr_cur_].tag = unsigned(tag);
        wr_tags_[unsigned(tag)] = wr_cur_;
        wr_presenting_ = true;
      }
    }
  }
  top_->rd_req_valid_i = rd_presenting_;
  if (rd_presenting_) {
    const Access& acc = accesses[rd_cur_];
    top_->rd_req_tag_i = acc.tag;
    top_->rd_req_addr_i = acc.line;
  }
  top_->wr_req_valid_i = wr_presenting_;
  if (wr_presenting_) {
    const Access& acc = accesses[wr_cur_];
    top_->wr_req_tag_i = acc.tag;
    top_->wr_req_addr_i = acc.line;
    top_->wr_req_poison_i = acc.poison;
    top_->wr_req_mask_i = acc.mask;
    set_line(top_->wr_req_data_i, acc.data);
  }
  rd_cpl_ready_ = rng.chance(knobs.rd_cpl_ready);
  wr_cpl_ready_ = rng.chance(knobs.wr_cpl_ready);
  top_->rd_cpl_ready_i = rd_cpl_ready_;
  top_->wr_cpl_ready_i = wr_cpl_ready_;

  // bias unit
  bias_ready_ = rng.chance(knobs.bias_ready);
  top_->bias_req_ready_i = bias_ready_;
  top_->bias_rsp_valid_i = 0;
  for (auto& rsp : bias_q_) {
    if (rsp.due <= cycle_) {
      top_->bias_rsp_valid_i = 1;
      top_->bias_rsp_tag_i = rsp.tag;
      top_->bias_rsp_device_i = rsp.device;
      break;
    }
  }

  // banks
  top_->ss_ready_i = 0;
  top_->ss_rsp_valid_i = 0;
  top_->ss_data_valid_i = 0;
  for (unsigned b = 0; b < banks_; b++) {
    Bank& bank = bank_[b];
    ss_ready_[b] = rng.chance(knobs.ss_ready);
    sig_set(top_->ss_ready_i, b, 1, ss_ready_[b]);
    if (!bank.rsp_q.empty()) {
      const BankRsp& rsp = bank.rsp_q.front();
      sig_set(top_->ss_rsp_valid_i, b, 1, 1);
      sig_set(top_->ss_rsp_trk_i, b * kTrkW, kTrkW, rsp.trk);
      sig_set(top_->ss_rsp_m_data_i, b, 1, rsp.m_data);
      sig_set(top_->ss_rsp_locked_i, b, 1, rsp.locked);
      sig_set(top_->ss_rsp_lock_i, b * kLockW, kLockW, rsp.lock);
    }
    if (!bank.data_q.empty() && bank.data_q.front().due <= cycle_) {
      const BankData& data = bank.data_q.front();
      sig_set(top_->ss_data_valid_i, b, 1, 1);
      sig_set(top_->ss_data_trk_i, b * kTrkW, kTrkW, data.trk);
      sig_set(top_->ss_data_poison_i, b, 1, data.value.poison);
      set_line(top_->ss_data_data_i, data.value.data, b * 512);
    }
  }

  // HBM
  hbm_rd_ready_ = rng.chance(knobs.hbm_rd_ready);
  hbm_wr_ready_ = rng.chance(knobs.hbm_wr_ready);
  top_->hbm_rd_ready_i = hbm_rd_ready_;
  top_->hbm_wr_ready_i = hbm_wr_ready_;
  if (hbm_rd_presenting_ < 0 && !rng.chance(knobs.hbm_rsp_hold)) {
    std::vector<int> due;
    for (size_t i = 0; i < hbm_rd_q_.size(); i++)
      if (hbm_rd_q_[i].due <= cycle_) due.push_back(int(i));
    if (!due.empty()) hbm_rd_presenting_ = due[rng.below(due.size())];
  }
  top_->hbm_rd_rsp_valid_i = hbm_rd_presenting_ >= 0;
  if (hbm_rd_presenting_ >= 0) {
    const HbmRead& rsp = hbm_rd_q_[size_t(hbm_rd_presenting_)];
    top_->hbm_rd_rsp_id_i = rsp.id;
    top_->hbm_rd_rsp_poison_i = rsp.value.poison;
    top_->hbm_rd_rsp_logged_i = rsp.logged;
    set_line(top_->hbm_rd_rsp_data_i, rsp.value.data);
  }
  top_->hbm_wr_rsp_valid_i = 0;
  for (auto& rsp : hbm_b_q_) {
    if (rsp.due <= cycle_) {
      top_->hbm_wr_rsp_valid_i = 1;
      top_->hbm_wr_rsp_id_i = rsp.id;
      top_->hbm_wr_rsp_error_i = rsp.error;
      break;
    }
  }
}

// SAMPLE
void Env::sample() {
  // Busy bits and readiness, against handshakes of earlier cycles
  bool rd_cpl_valid = top_->rd_cpl_valid_o;
  unsigned rd_cpl_tag = top_->rd_cpl_tag_o;
  if (rd_cpl_valid && !rd_cpl_seen_) {
    auto it = rd_tags_.find(rd_cpl_tag);
    if (!chk.check(it != rd_tags_.end(), "read completion with unknown tag %u", rd_cpl_tag)) return;
    Access& acc = accesses[it->second];
    chk.check(acc.accepted && !acc.presented, "read completion of tag %u presented twice", rd_cpl_tag);
    acc.presented = true;
    acc.flip_seen = flip_active_ && ((acc.line >> 6) == flip_page_);
    acc.contain_seen = contain_;
    presented_reads_++;
  }
  bool wr_cpl_valid = top_->wr_cpl_valid_o;
  unsigned wr_cpl_tag = top_->wr_cpl_tag_o;
  if (wr_cpl_valid && !wr_cpl_seen_) {
    auto it = wr_tags_.find(wr_cpl_tag);
    if (!chk.check(it != wr_tags_.end(), "write completion with unknown tag %u", wr_cpl_tag)) return;
    Access& acc = accesses[it->second];
    chk.check(acc.accepted && !acc.presented, "write completion of tag %u presented twice", wr_cpl_tag);
    acc.presented = true;
    presented_writes_++;
  }

  uint64_t rd_busy = top_->rd_busy_o;
  uint64_t wr_busy = top_->wr_busy_o;
  uint64_t limit_mask = trackers_ >= 64 ? ~uint64_t(0) : (uint64_t(1) << trackers_) - 1;
  chk.check((rd_busy & ~limit_mask) == 0 && (wr_busy & ~limit_mask) == 0, "busy bit above the trackers");
  chk.check(unsigned(__builtin_popcountll(rd_busy)) == accepted_reads_ - presented_reads_,
            "rd_busy has %d bits, %llu reads accepted and not presented", __builtin_popcountll(rd_busy),
            (unsigned long long)(accepted_reads_ - presented_reads_));
  chk.check(unsigned(__builtin_popcountll(wr_busy)) == accepted_writes_ - presented_writes_,
            "wr_busy has %d bits, %llu writes accepted and not presented", __builtin_popcountll(wr_busy),
            (unsigned long long)(accepted_writes_ - presented_writes_));
  chk.check((rd_busy & wr_busy) == 0, "tracker busy as a read and a write");

  bool rd_ready = top_->rd_req_ready_o;
  bool wr_ready = top_->wr_req_ready_o;
  if (!enable_) chk.check(!rd_ready && !wr_ready, "request ready before enable");
  if (reads_out_ >= read_limit()) chk.check(!rd_ready, "read ready with %u reads in trackers", reads_out_);
  if (reads_out_ + writes_out_ >= trackers_)
    chk.check(!rd_ready && !wr_ready, "request ready with every tracker in use");
  max_reads_out = std::max(max_reads_out, reads_out_);

  // request handshakes, the write first
  bool rd_take = rd_presenting_ && rd_ready;
  bool wr_take = wr_presenting_ && wr_ready;
  if (rd_take && wr_take && accesses[rd_cur_].line == accesses[wr_cur_].line) same_cycle_pairs++;
  std::vector<uint64_t> taken_now;
  if (rd_take) taken_now.push_back(accesses[rd_cur_].line);
  if (wr_take) taken_now.push_back(accesses[wr_cur_].line);
  for (uint64_t line : taken_now)
    if (std::find(taken_last_.begin(), taken_last_.end(), line) != taken_last_.end()) next_cycle_same_line++;
  taken_last_ = taken_now;
  if (wr_take) {
    accept(accesses[wr_cur_]);
    wr_presenting_ = false;
    writes_out_++;
  }
  if (rd_take) {
    accept(accesses[rd_cur_]);
    rd_presenting_ = false;
    reads_out_++;
  }

  // completions
  if (rd_cpl_valid) {
    auto it = rd_tags_.find(rd_cpl_tag);
    Access& acc = accesses[it->second];
    bool poison = top_->rd_cpl_poison_o;
    bool keep = top_->rd_cpl_keep_o;
    Line data = get_line(top_->rd_cpl_data_o);
    if (rd_cpl_ready_) {
      bool expect_poison = acc.expect_poison || acc.contain_seen || acc.force_poison;
      bool expect_keep = acc.expect_keep && !acc.flip_seen;
      chk.check(poison == expect_poison, "read of line %llx: poison %d, expected %d (tag %u)",
                (unsigned long long)acc.line, poison, expect_poison, acc.tag);
      chk.check(keep == expect_keep, "read of line %llx: keep %d, expected %d", (unsigned long long)acc.line, keep,
                expect_keep);
      if (!expect_poison)
        chk.check(data == acc.expect_data, "read of line %llx: data %s, expected %s", (unsigned long long)acc.line,
                  hdc::hex(data).c_str(), hdc::hex(acc.expect_data).c_str());
      acc.done = true;
      rd_tags_.erase(it);
      reads_out_--;
      reads_done++;
      last_progress_ = cycle_;
    }
  }
  rd_cpl_seen_ = rd_cpl_valid && !rd_cpl_ready_;
  if (wr_cpl_valid) {
    auto it = wr_tags_.find(wr_cpl_tag);
    Access& acc = accesses[it->second];
    if (wr_cpl_ready_) {
      bool error = top_->wr_cpl_error_o;
      chk.check(error == acc.expect_error, "write of line %llx: error %d, expected %d", (unsigned long long)acc.line,
                error, acc.expect_error);
      if (rd_cpl_valid && !rd_cpl_ready_) write_cpl_while_read_held++;
      acc.done = true;
      wr_tags_.erase(it);
      writes_out_--;
      writes_done++;
      last_progress_ = cycle_;
    }
  }
  wr_cpl_seen_ = wr_cpl_valid && !wr_cpl_ready_;

  // bias lookups
  if (top_->bias_rsp_valid_i) {
    for (auto it = bias_q_.begin(); it != bias_q_.end(); ++it) {
      if (it->due <= cycle_) {
        bias_open_.erase(it->tag);
        bias_q_.erase(it);
        break;
      }
    }
  }
  if (top_->bias_req_valid_o && bias_ready_) {
    unsigned tag = top_->bias_req_tag_o;
    uint64_t page = top_->bias_req_page_o;
    chk.check(!bias_open_.count(tag), "bias lookup tag %u reused while open", tag);
    chk.check(page >= devmem_base_page_ && page < devmem_limit_page_, "bias lookup of page %llx outside the window",
              (unsigned long long)page);
    chk.check(tag < trackers_, "bias lookup tag %u is no tracker", tag);
    bias_open_.insert(tag);
    bias_q_.push_back({tag, bias_of(page), cycle_ + rng.range(knobs.bias_min, knobs.bias_max)});
    if (on_bias) on_bias(tag);
  }

  // banks
  uint64_t ss_valid = top_->ss_valid_o;
  uint64_t unlock_valid = top_->ss_unlock_valid_o;
  for (unsigned b = 0; b < kMaxBanks; b++) {
    if (b >= banks_) {
      chk.check(!((ss_valid >> b) & 1) && !((unlock_valid >> b) & 1), "self-snoop to bank %u of %u", b, banks_);
      continue;
    }
    Bank& bank = bank_[b];
    if (!bank.rsp_q.empty()) {
      BankRsp rsp = bank.rsp_q.front();
      bank.rsp_q.pop_front();
      (void)rsp;
    }
    if (!bank.data_q.empty() && bank.data_q.front().due <= cycle_) bank.data_q.pop_front();
    if (((ss_valid >> b) & 1) && ss_ready_[b]) {
      BankSnoop snoop;
      snoop.trk = unsigned(sig_get(top_->ss_trk_o, b * kTrkW, kTrkW));
      snoop.write = (top_->ss_write_o >> b) & 1;
      snoop.line = sig_get(top_->ss_addr_o, b * kLineAddrW, kLineAddrW);
      snoop.due = cycle_ + rng.range(knobs.ss_min, knobs.ss_max);
      chk.check(bank_of(snoop.line) == b, "self-snoop of line %llx sent to bank %u", (unsigned long long)snoop.line, b);
      chk.check(inside(snoop.line) && bias_of(snoop.line >> 6), "self-snoop of line %llx, not a device-bias line",
                (unsigned long long)snoop.line);
      chk.check(!bank.open_lines.count(snoop.line), "two self-snoops of line %llx open at once",
                (unsigned long long)snoop.line);
      chk.check(snoop.trk < trackers_, "self-snoop from tracker %u", snoop.trk);
      bank.open_lines.insert(snoop.line);
      bank.waiting.push_back(snoop);
      max_ss_open = std::max(max_ss_open, unsigned(bank.waiting.size()));
    }
    if ((unlock_valid >> b) & 1) {
      unsigned lock = unsigned(sig_get(top_->ss_unlock_o, b * kLockW, kLockW));
      chk.check(bank.locks.count(lock) != 0, "unlock of bank %u tracker %u, which holds no lock", b, lock);
      if (bank.read_locks.count(lock))
        chk.check(bank.read_locks.at(lock), "unlock of bank %u tracker %u before the read's HBM data of line %llx", b,
                  lock, (unsigned long long)bank.locks[lock]);
      bank.locks.erase(lock);
      bank.read_locks.erase(lock);
    }
    // Perform the self-snoops that are due and whose line is not locked
    for (auto it = bank.waiting.begin(); it != bank.waiting.end();) {
      bool locked = false;
      for (auto& held : bank.locks) locked = locked || held.second == it->line;
      if (it->due > cycle_ || locked) {
        ++it;
        continue;
      }
      BankRsp rsp;
      rsp.trk = it->trk;
      auto cached = bank.cache.find(it->line);
      rsp.m_data = cached != bank.cache.end();
      if (rsp.m_data) {
        uint64_t lag = rng.range(0, knobs.ss_data_lag);
        bank.data_q.push_back({it->trk, cached->second, cycle_ + 1 + bank.rsp_q.size() + lag});
      }
      // A write locks the line, and so does a read that reads HBM (BI-E-08)
      if (it->write || !rsp.m_data) {
        if (it->write && rsp.m_data) {
          merges_seen++;
          bank.cache.erase(cached);
        }
        unsigned lock = unsigned(rng.below(kLocks));
        while (bank.locks.count(lock)) lock = (lock + 1) % kLocks;
        bank.locks[lock] = it->line;
        if (!it->write) bank.read_locks[lock] = false;
        rsp.locked = true;
        rsp.lock = lock;
      }
      bank.open_lines.erase(it->line);
      bank.rsp_q.push_back(rsp);
      it = bank.waiting.erase(it);
    }
    // Data never passes its answer
    std::stable_sort(bank.data_q.begin(), bank.data_q.end(),
                     [](const BankData& a, const BankData& b) { return a.due < b.due; });
  }

  // HBM reads
  if (hbm_rd_presenting_ >= 0 && top_->hbm_rd_rsp_ready_o) {
    const HbmRead& rsp = hbm_rd_q_[size_t(hbm_rd_presenting_)];
    // A poisoned or failed HBM read of a host access is one poisoned-input event of its line,
    // unless the device memory interface logged the error that poisoned it
    if (rsp.value.poison && !rsp.logged) expected_events_.insert({kClassPoisonIn, kSourceHostmem, rsp.line});
    hbm_rd_open_.erase(rsp.id);
    for (auto& bank : bank_)
      for (auto& held : bank.read_locks)
        if (bank.locks.at(held.first) == rsp.line) held.second = true;
    hbm_rd_q_.erase(hbm_rd_q_.begin() + hbm_rd_presenting_);
    hbm_rd_presenting_ = -1;
  }
  if (top_->hbm_rd_valid_o && hbm_rd_ready_) {
    unsigned id = top_->hbm_rd_id_o;
    uint64_t line = top_->hbm_rd_addr_o + window_base_line();
    chk.check(!hbm_rd_open_.count(id), "HBM read ID %u reused while open", id);
    chk.check(id < trackers_, "HBM read ID %u is no tracker", id);
    chk.check(inside(line), "HBM read of line %llx outside the window", (unsigned long long)line);
    hbm_rd_open_.insert(id);
    MemLine value = hbm_line(line);
    bool logged = logged_read_.count(line) != 0;
    value.poison = value.poison || bad_read_.count(line) != 0 || logged;
    hbm_rd_q_.push_back({id, line, value, cycle_ + rng.range(knobs.hbm_min, knobs.hbm_max), logged});
    if (on_hbm_read) on_hbm_read(id, unsigned(line - window_base_line()));
  }

  // HBM writes, performed at the handshake and answered later
  if (top_->hbm_wr_rsp_valid_i) {
    for (auto it = hbm_b_q_.begin(); it != hbm_b_q_.end(); ++it) {
      if (it->due <= cycle_) {
        hbm_wr_open_.erase(it->id);
        hbm_b_q_.erase(it);
        break;
      }
    }
  }
  if (top_->hbm_wr_valid_o && hbm_wr_ready_) {
    unsigned id = top_->hbm_wr_id_o;
    uint64_t line = top_->hbm_wr_addr_o + window_base_line();
    chk.check(!hbm_wr_open_.count(id), "HBM write ID %u reused while open", id);
    chk.check(id < trackers_, "HBM write ID %u is no tracker", id);
    chk.check(inside(line), "HBM write of line %llx outside the window", (unsigned long long)line);
    hbm_wr_open_.insert(id);
    LineMask mask = top_->hbm_wr_mask_o;
    bool poison = top_->hbm_wr_poison_o;
    MemLine& stored = hbm_line(line);
    hdc::merge(stored.data, get_line(top_->hbm_wr_data_o), mask);
    stored.poison = poison || (stored.poison && mask != hdc::kFullMask);
    hbm_b_q_.push_back({id, bad_write_.count(line) != 0, cycle_ + rng.range(knobs.hbm_min, knobs.hbm_max)});
  }

  // error events
  if (top_->err_valid_o) {
    seen_events_.insert({unsigned(top_->err_cls_o), unsigned(top_->err_src_o), uint64_t(top_->err_addr_o)});
  }
}

void Env::check_progress() {
  if (in_reset_ || idle()) {
    last_progress_ = cycle_;
    return;
  }
  if (cycle_ - last_progress_ > knobs.watchdog) {
    chk.error("no progress for %llu cycles: %u reads and %u writes in the engine, %zu and %zu queued",
              (unsigned long long)knobs.watchdog, reads_out_, writes_out_, rd_q_.size(), wr_q_.size());
    throw std::runtime_error("hang");
  }
}

// END OF TEST
size_t Env::events_seen(unsigned cls, unsigned src) const {
  size_t count = 0;
  for (const Event& event : seen_events_)
    if (std::get<0>(event) == cls && std::get<1>(event) == src) count++;
  return count;
}

void Env::final_check() {
  drain();
  for (unsigned b = 0; b < banks_; b++) {
    chk.check(bank_[b].locks.empty(), "bank %u still holds %zu self-snoop locks", b, bank_[b].locks.size());
    chk.check(bank_[b].waiting.empty() && bank_[b].rsp_q.empty(), "bank %u has self-snoops open", b);
  }
  chk.check(hbm_rd_open_.empty() && hbm_wr_open_.empty(), "HBM transactions still open");
  chk.check(bias_open_.empty(), "bias lookups still open");

  // error log
  for (const Event& event : expected_events_) {
    auto it = seen_events_.find(event);
    if (it == seen_events_.end()) {
      chk.error("error event class %u source %u line %llx not seen", std::get<0>(event), std::get<1>(event),
                (unsigned long long)std::get<2>(event));
    } else {
      seen_events_.erase(it);
    }
  }
  for (const Event& event : seen_events_)
    chk.error("unexpected error event class %u source %u line %llx", std::get<0>(event), std::get<1>(event),
              (unsigned long long)std::get<2>(event));

  // memory images
  unsigned lines = 0;
  for (auto& entry : truth_) {
    uint64_t line = entry.first;
    const MemLine& want = entry.second;
    MemLine have;
    auto cached = cached_.find(line);
    if (cached != cached_.end() && cached->second) {
      auto& cache = bank_[bank_of(line)].cache;
      if (!chk.check(cache.count(line) != 0, "line %llx should still be held by its bank", (unsigned long long)line))
        continue;
      have = cache[line];
    } else {
      have = hbm_line(line);
    }
    chk.check(have.poison == want.poison, "line %llx: poison %d at the end, expected %d", (unsigned long long)line,
              have.poison, want.poison);
    if (!want.poison)
      chk.check(have.data == want.data, "line %llx: data %s at the end, expected %s", (unsigned long long)line,
                hdc::hex(have.data).c_str(), hdc::hex(want.data).c_str());
    lines++;
  }
  chk.info("%llu reads and %llu writes completed, %u lines compared, %llu merges, %llu same-cycle pairs, "
           "%llu lines taken again in the next cycle",
           (unsigned long long)reads_done, (unsigned long long)writes_done, lines, (unsigned long long)merges_seen,
           (unsigned long long)same_cycle_pairs, (unsigned long long)next_cycle_same_line);
}

}  // namespace hm_tb
