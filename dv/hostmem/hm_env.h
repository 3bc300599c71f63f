#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <tuple>
#include <vector>

#include "Vhdc_hostmem_tb.h"
#include "hdc_check.h"
#include "hdc_types.h"
#include "verilated.h"

namespace hm_tb {

using hdc::Checker;
using hdc::Line;
using hdc::LineMask;
using hdc::MemLine;
using hdc::Rng;

constexpr unsigned kMaxBanks = 8;
constexpr unsigned kLocks = 32;  // bank tracker indices

// Readiness and request rates are chances per cycle, latencies inclusive cycle ranges.
struct Knobs {
  double rd_req_rate = 1.0;
  double wr_req_rate = 1.0;
  double rd_cpl_ready = 1.0;
  double wr_cpl_ready = 1.0;
  double bias_ready = 1.0;
  unsigned bias_min = 1, bias_max = 6;
  double ss_ready = 1.0;
  unsigned ss_min = 2, ss_max = 12;
  unsigned ss_data_lag = 3;
  double hbm_rd_ready = 1.0;
  double hbm_wr_ready = 1.0;
  unsigned hbm_min = 4, hbm_max = 30;
  double hbm_rsp_hold = 0.0;  // chance a due read response is held back a cycle
  uint64_t watchdog = 20000;  // cycles without progress while work is outstanding
};

// One host access, with what the reference expects of it at its handshake
struct Access {
  uint64_t seq = 0;
  bool write = false;
  uint64_t line = 0;
  Line data;
  LineMask mask = hdc::kFullMask;
  bool poison = false;
  unsigned tag = 0;
  bool pair = false;  // presented in the same cycle as the write queued with it

  bool accepted = false;
  uint64_t accepted_at = 0;
  bool presented = false;
  bool done = false;
  bool flip_seen = false;
  bool contain_seen = false;
  bool force_poison = false;  // a line buffer error the test injected

  bool outside = false;
  bool device = false;
  Line expect_data;
  bool expect_poison = false;
  bool expect_keep = false;
  bool expect_error = false;
};

struct BankSnoop {
  unsigned trk = 0;
  bool write = false;
  uint64_t line = 0;
  uint64_t due = 0;
};

struct BankRsp {
  unsigned trk = 0;
  bool m_data = false;
  bool locked = false;
  unsigned lock = 0;
};

struct BankData {
  unsigned trk = 0;
  MemLine value;
  uint64_t due = 0;
};

struct Bank {
  std::map<uint64_t, MemLine> cache;  // lines held in M
  std::deque<BankSnoop> waiting;      // accepted, not yet performed
  std::deque<BankRsp> rsp_q;
  std::deque<BankData> data_q;
  std::map<unsigned, uint64_t> locks;  // lock index to line
  std::map<unsigned, bool> read_locks;  // lock index of a read, to whether its HBM data has arrived
  std::set<uint64_t> open_lines;       // self-snoops accepted and not answered
};

struct HbmRead {
  unsigned id = 0;
  uint64_t line = 0;
  MemLine value;
  uint64_t due = 0;
  bool logged = false;  // poisoned by a return RAM error that the interface logged
};

struct HbmWriteRsp {
  unsigned id = 0;
  bool error = false;
  uint64_t due = 0;
};

struct BiasRsp {
  unsigned tag = 0;
  bool device = false;
  uint64_t due = 0;
};

using Event = std::tuple<unsigned, unsigned, uint64_t>;  // class, source, line

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed);
  ~Env();

  // GEOMETRY
  unsigned trackers() const { return trackers_; }
  unsigned banks() const { return banks_; }
  unsigned ss_trackers() const { return ss_trackers_; }  // self-snoops a bank may hold
  unsigned read_limit() const { return trackers_ - trackers_ / 4; }
  uint64_t window_base_line() const { return devmem_base_page_ << 6; }
  uint64_t window_lines() const { return (devmem_limit_page_ - devmem_base_page_) << 6; }
  uint64_t device_line(uint64_t index) const { return window_base_line() + index; }

  // CLOCK, RESET AND ENABLE
  void step();
  void steps(unsigned count) {
    for (unsigned i = 0; i < count; i++) step();
  }
  void reset(unsigned cycles = 4);
  void enable(bool on) { enable_ = on; }
  uint64_t now() const { return cycle_; }

  // STIMULUS
  Access& read(uint64_t line);
  Access& write(uint64_t line, const Line& data, LineMask mask, bool poison);
  Access& write_random(uint64_t line, bool full, bool poison = false);
  void pair(uint64_t line, const Line& data, LineMask mask);  // read and write presented together
  bool idle() const;
  bool drain(uint64_t limit = 200000);

  // WORLD
  void set_bias(uint64_t page, bool device) { bias_[page] = device; }
  // Moves the device memory window; allowed only with no access in flight and no line cached
  void set_window(uint64_t base_page, uint64_t pages) {
    devmem_base_page_ = base_page;
    devmem_limit_page_ = base_page + pages;
  }
  bool bias_of(uint64_t page) const;
  void cache_modified(uint64_t line, const Line& data, bool poison);
  void hbm_bad_read(uint64_t line) { bad_read_.insert(line); }
  void hbm_logged_read(uint64_t line) { logged_read_.insert(line); }
  void hbm_bad_write(uint64_t line) { bad_write_.insert(line); }
  void set_flip(bool active, uint64_t page) {
    flip_active_ = active;
    flip_page_ = page;
  }
  void set_contain(bool on) { contain_ = on; }
  void expect_event(unsigned cls, unsigned src, uint64_t line) { expected_events_.insert({cls, src, line}); }
  size_t events_seen(unsigned cls, unsigned src) const;
  void expect_line_poison(uint64_t line) { truth_[line].poison = true; }
  MemLine truth(uint64_t line);
  unsigned bank_of(uint64_t line) const { return unsigned(line & ((1u << bank_bits_) - 1)); }

  // END OF TEST
  void final_check();

  Knobs knobs;
  Checker chk;
  Rng rng;
  std::function<void()> on_cycle;  // called once a cycle after outputs are sampled
  std::function<void(unsigned, unsigned)> on_hbm_read;  // local ID and HBM line, at AR
  std::function<void(unsigned)> on_bias;  // tag at the lookup handshake

  // COUNTERS FOR TESTS
  uint64_t same_cycle_pairs = 0;
  uint64_t next_cycle_same_line = 0;  // a line taken in the cycle after a handshake of the same line
  uint64_t write_cpl_while_read_held = 0;
  uint64_t merges_seen = 0;
  uint64_t reads_done = 0, writes_done = 0;
  unsigned max_reads_out = 0;
  unsigned max_ss_open = 0;  // self-snoops accepted by one bank and not yet answered
  unsigned lb_ram = 0;
  Vhdc_hostmem_tb* dut() { return top_; }
  const std::deque<uint64_t>& rd_queue() const { return rd_q_; }
  const Access* access_by_tag(bool write, unsigned tag) const;
  std::map<uint64_t, Access> accesses;

 private:
  void drive();
  void sample();
  void clear_agents();
  MemLine hbm_default(uint64_t line) const;
  MemLine& hbm_line(uint64_t line);
  void accept(Access& acc);
  void check_progress();
  bool inside(uint64_t line) const;

  VerilatedContext* ctx_ = nullptr;
  Vhdc_hostmem_tb* top_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t next_seq_ = 1;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  bool enable_ = false;
  bool contain_ = false;
  bool flip_active_ = false;
  uint64_t flip_page_ = 0;

  unsigned trackers_ = 0, banks_ = 0, bank_bits_ = 0, ss_trackers_ = 0;
  uint64_t devmem_base_page_ = 0x40000;  // 1 GiB
  uint64_t devmem_limit_page_ = 0x40000 + 256;

  // host side
  std::deque<uint64_t> rd_q_, wr_q_;
  bool rd_presenting_ = false, wr_presenting_ = false;
  std::vector<uint64_t> taken_last_;  // lines taken in the last cycle
  uint64_t rd_cur_ = 0, wr_cur_ = 0;
  std::map<unsigned, uint64_t> rd_tags_, wr_tags_;  // tag to access in flight
  bool rd_cpl_seen_ = false;
  bool wr_cpl_seen_ = false;
  unsigned rd_cpl_tag_last_ = 0;
  uint64_t accepted_reads_ = 0, presented_reads_ = 0, accepted_writes_ = 0, presented_writes_ = 0;
  unsigned reads_out_ = 0, writes_out_ = 0;
  bool rd_ready_q_ = false, wr_ready_q_ = false;

  // reference
  std::map<uint64_t, MemLine> truth_;
  std::map<uint64_t, bool> cached_;  // reference view: line held in M by its bank
  std::map<uint64_t, bool> bias_;
  std::set<uint64_t> bad_read_, bad_write_;
  std::set<uint64_t> logged_read_;
  std::multiset<Event> expected_events_, seen_events_;

  // models
  std::map<uint64_t, MemLine> hbm_;
  std::vector<HbmRead> hbm_rd_q_;
  int hbm_rd_presenting_ = -1;
  std::vector<HbmWriteRsp> hbm_b_q_;
  std::set<unsigned> hbm_rd_open_, hbm_wr_open_;
  std::vector<BiasRsp> bias_q_;
  std::set<unsigned> bias_open_;
  Bank bank_[kMaxBanks];

  // readiness chosen for this cycle
  bool rd_cpl_ready_ = false, wr_cpl_ready_ = false, bias_ready_ = false, hbm_rd_ready_ = false,
       hbm_wr_ready_ = false;
  bool ss_ready_[kMaxBanks] = {};
};

}  // namespace hm_tb
