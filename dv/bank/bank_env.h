#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vhdc_bank_tb.h"
#include "bank_model.h"
#include "hdc_check.h"
#include "hdc_types.h"
#include "verilated.h"

namespace bank_tb {

// Readiness is a probability per cycle; latencies are inclusive cycle ranges.
struct Knobs {
  double rsp_ready = 1.0;
  double pull_ready = 1.0;
  double d2h_ready = 1.0;
  double pool_rd_ready = 1.0;
  double hbm_rd_ready = 1.0;
  double bias_ready = 1.0;
  unsigned go_min = 4, go_max = 40;
  unsigned data_min = 4, data_max = 40;
  unsigned pool_min = 1, pool_max = 3;
  unsigned wdata_min = 1, wdata_max = 4;
  unsigned hbm_min = 8, hbm_max = 40;
  double hbm_rsp_hold = 0.0;  // chance a due HBM response is held back a cycle
  bool hbm_in_order = false;  // HBM data in issue order, as the bank's return rows give it
  unsigned bias_min = 1, bias_max = 8;
  unsigned grant_min = 1, grant_max = 1;
  unsigned retire_min = 4, retire_max = 40;
  double go_e_for_shared = 0.3;
  double go_m_for_own = 0.5;
  double fill_poison = 0.0;
  double hbm_poison = 0.0;
  unsigned contain_delay = 1;    // cycles from fatal_o to contain_i
  unsigned contain_settle = 2;   // responses first shown this long after contain_i must be poisoned
  uint64_t watchdog = 20000;     // cycles without progress while work is outstanding
};

struct TrackerView {
  // host request
  bool host_open = false;
  unsigned host_op = 0;
  uint64_t host_addr = 0;
  bool go_sent = false;
  unsigned go = 0;
  bool data_needed = false;
  bool data_noted = false;
  bool data_read = false;
  int pool_entry = -1;
  // bias lookup
  bool bias_busy = false;
  bool bias_known = false;
  uint64_t bias_page = 0;
  bool bias_device = false;
  // HBM fill
  bool hbm_busy = false;
  uint64_t hbm_addr = 0;
  bool own_granted = false;
  uint64_t own_addr = 0;
  // snoop conflicts
  uint64_t go_cycle = 0;
  bool installing = false;      // GO-S, GO-E or GO-M held, line to be installed
  bool awaiting_data = false;   // installing, and its data not yet given to the bank
  bool maint_own = false;       // RdOwnNoData of a maintenance pass, installs nothing
};

// Snoop engine table entry
struct Snoop {
  enum State { kIssue, kBank, kParked, kData, kDone } state = kIssue;
  uint64_t id = 0;
  unsigned slot = 0;
  unsigned op = 0;
  uint64_t addr = 0;
  uint64_t not_before = 0;
  uint64_t accept_cycle = 0;  // port handshake of the latest issue
  uint64_t take_cycle = 0;    // entry into stage 1 of that issue, 0 while it waits in the bank's buffer
  uint64_t answer_cycle = 0;  // answered from the cache
  uint64_t done_cycle = 0;
  int must_wait = -1;     // tracker with GO before the accept and no data yet
  unsigned park_trk = 0;
  unsigned issues = 0, waits = 0, retries = 0;
  std::vector<unsigned> results;
  bool victim = false;    // answered by the victim buffer
  unsigned rsp = 0;
  bool forwards = false;
  bool strict = false;    // the line had nothing in flight when answered
  LineValue expect;
  bool poison_seen = false;
  Line data_seen;
};

// Host memory engine self-snoop
struct SelfSnoop {
  enum State { kQueued, kBank, kData, kLocked, kDone } state = kQueued;
  uint64_t id = 0;
  unsigned trk = 0;
  bool write = false;
  uint64_t addr = 0;
  Line data;
  LineMask mask = hdc::kFullMask;
  bool poison = false;
  uint64_t not_before = 0;
  // The port handshake, and the entry into stage 1, where the bank orders the
  // self-snoop among port requests of its line
  uint64_t accept_cycle = 0, take_cycle = 0, rsp_cycle = 0, done_cycle = 0;
  bool strict = false;
  bool vb_at_accept = false;
  unsigned state_before = 0;
  LineValue before, after;
  bool m_data = false;
  unsigned lock = 0;
  uint64_t unlock_at = 0;
  LineValue result;       // line returned to the host or written to HBM
};

// Maintenance engine pass
struct MaintPass {
  enum State { kQueued, kBank, kDone } state = kQueued;
  uint64_t id = 0;
  unsigned op = 0;
  bool by_way = false;
  bool flip = false;
  unsigned set = 0, way = 0;
  uint64_t addr = 0;
  uint64_t not_before = 0;
  uint64_t accept_cycle = 0, take_cycle = 0, done_cycle = 0;  // handshake, entry into stage 1, done
  size_t vb_mark = 0, d2h_mark = 0;
  unsigned hbm_before = 0;
  bool strict = false;
  unsigned state_before = 0;
  bool checked = true;    // false when the outcome could not be predicted
};

struct PoolEntry {
  bool busy = false;
  unsigned trk = 0;
  LineValue value;
};

struct VbEntry {
  enum State { kFree, kGranted, kBusy } state = kFree;
  unsigned kind = 0;
  uint64_t addr = 0;
  bool has_data = false;
  LineValue value;
  uint64_t retire_at = 0;
  bool forwarded = false;  // a snoop took the line
  uint64_t alloc_cycle = 0;
};

struct Timed {
  uint64_t at = 0;
  unsigned a = 0, b = 0;
  bool flag = false;
  uint64_t addr = 0;
  LineValue value;
  LineMask mask = 0;
};

struct ErrorLog {
  unsigned tag_correctable = 0, tag_other = 0;
  unsigned data_correctable = 0, data_other = 0;
  std::vector<uint64_t> tag_addrs, data_addrs;
  std::vector<unsigned> tag_srcs, data_srcs, tag_classes, data_classes;
  uint64_t fatal_cycle = 0;
  bool fatal = false;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed);
  ~Env();

  // CLOCK AND RESET
  void step();
  void steps(unsigned count) {
    for (unsigned i = 0; i < count; i++) step();
  }
  void reset_pulse(unsigned cycles = 4);
  bool wait_init(uint64_t limit = 2000);
  uint64_t now() const { return cycle_; }

  // STIMULUS
  Op& read(uint64_t addr, unsigned port, bool alloc = true, uint64_t not_before = 0);
  Op& write(uint64_t addr, unsigned port, const Line& data, LineMask mask, bool poison = false,
            uint64_t not_before = 0);
  Op& write_random(uint64_t addr, unsigned port, bool full, uint64_t not_before = 0);
  size_t queued() const { return queue_.size(); }
  size_t outstanding() const { return outstanding_; }
  bool drain(uint64_t limit);  // until every op is done and the testbench is quiet
  bool wait_vb_empty(uint64_t limit);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  // PASSES FROM THE ENGINES
  Snoop& snoop(uint64_t addr, unsigned op, uint64_t not_before = 0);
  SelfSnoop& self_snoop(uint64_t addr, bool write, const Line& data, LineMask mask, bool poison = false,
                        uint64_t not_before = 0);
  MaintPass& maint(unsigned op, uint64_t addr, bool flip = false, uint64_t not_before = 0);
  MaintPass& maint_way(unsigned op, unsigned set, unsigned way, uint64_t not_before = 0);
  bool passes_idle() const;
  // Nothing in flight on the line anywhere in the testbench, but the pass of that id
  bool line_quiet(uint64_t line, uint64_t pass = 0) const;
  bool victim_held(uint64_t line) const { return line_in_vb(line); }
  void rebase(uint64_t line);            // pending operations replayed over the memory image
  void force_contain();                  // contain_i raised as the block would after a fatal error
  size_t snoops_open() const;
  std::map<uint64_t, Snoop>& snoops() { return snoops_; }
  std::map<uint64_t, SelfSnoop>& self_snoops() { return ss_; }
  std::map<uint64_t, MaintPass>& maint_passes() { return maint_; }
  std::vector<std::pair<uint64_t, unsigned>> release_log;  // cycle, tracker
  unsigned ss_unlock_min = 1, ss_unlock_max = 40;

  // FINAL CHECKS
  // Evicts every touched set with fresh host lines and compares memory with the model.
  bool flush_and_compare(uint64_t limit);
  bool read_back_all(uint64_t limit);

  // ADDRESSES
  uint64_t host_line(unsigned set, uint64_t index) const;
  uint64_t dev_line(unsigned set, uint64_t index, bool device_bias) const;
  unsigned set_of(uint64_t line) const { return geo_.set_of(line); }

  // ERROR INJECTION
  void list_rams();
  int flip(const char* suffix, int row, int bit);

  // STATE SEEN BY TESTS
  hdc::Checker chk;
  hdc::Rng rng;
  Knobs knobs;
  Geometry geo_;
  std::unique_ptr<BankModel> model;
  ErrorLog errs;
  std::map<uint64_t, unsigned> fills;  // fill requests per line (d2h or HBM)
  std::map<uint64_t, unsigned> d2h_count;
  std::map<uint64_t, unsigned> hbm_count;
  unsigned vb_dirty_allocs = 0, vb_notice_allocs = 0;
  std::vector<std::pair<unsigned, uint64_t>> vb_log;  // kind, line
  std::vector<std::pair<unsigned, uint64_t>> d2h_log;  // op, line
  uint64_t init_cycle = 0;
  uint64_t last_accept_cycle = 0;
  std::function<void()> on_cycle;  // test hook, called after each sample
  bool pool_fill_hold = false;     // tests may hold fill data back
  bool go_hold = false;
  Vhdc_bank_tb* top() { return top_; }
  std::map<uint64_t, Op>& ops() { return ops_; }
  const std::vector<TrackerView>& trackers() const { return trk_; }
  void set_hbm_poison_once(uint64_t line) { poison_next_fill_.insert(line); }

  // Faults planted in the testbench's own agents, for its self-test
  unsigned sabotage_fill = 0;
  unsigned sabotage_wdata = 0;
  unsigned sabotage_writeback = 0;
  unsigned sabotage_snoop = 0;

 private:
  void drive();
  void sample();
  void clear_agents();
  void check_progress();
  bool slot_free(unsigned port, bool write, unsigned slot) const;
  bool pick_slot(Op& op);
  void on_d2h(unsigned op, unsigned tag, uint64_t addr);
  void on_hbm_rd(unsigned id, uint64_t hbm_addr);
  void on_bias_req(unsigned tag, uint64_t page);
  void on_pool_rd(unsigned entry, unsigned lb);
  void on_pull(unsigned port, unsigned wslot, unsigned bank, unsigned lb);
  void on_rsp();
  void on_vb_alloc(unsigned idx, unsigned kind, uint64_t addr);
  void on_vb_data(unsigned idx, bool poison, const Line& data);
  bool line_in_vb(uint64_t line) const;
  bool line_has_chain(uint64_t line, int except_trk) const;
  LineValue fill_value(uint64_t line, size_t from = 0);
  void drive_passes();
  void sample_handovers();
  void sample_passes();
  void ss_take(SelfSnoop& ss);
  void maint_take(MaintPass& pass);
  bool wait_allowed(const Snoop& snp, unsigned trk) const;
  void snoop_answer(Snoop& snp);
  void snoop_data(Snoop& snp, bool poison, const Line& data);
  void victim_answer(Snoop& snp, unsigned idx);
  void ss_answer(SelfSnoop& ss);
  void ss_finish(SelfSnoop& ss);
  void maint_finish(MaintPass& pass);
  bool line_locked(uint64_t line) const;
  bool snooped(uint64_t line) const;  // a snoop of the line is sent and not answered
  bool pass_since(uint64_t line, uint64_t cycle) const;  // a snoop, self-snoop or pass changed the line

  VerilatedContext* ctx_;
  Vhdc_bank_tb* top_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  uint64_t last_progress_ = 0;
  bool contain_ = false;
  uint64_t contain_cycle_ = 0;

  std::map<uint64_t, Op> ops_;
  uint64_t next_seq_ = 1;
  std::deque<uint64_t> queue_;
  bool presenting_ = false;
  size_t outstanding_ = 0;
  std::map<std::pair<unsigned, unsigned>, uint64_t> read_slots_, write_slots_;  // (port, slot) -> op

  std::vector<TrackerView> trk_;
  std::vector<PoolEntry> pool_;
  std::deque<Timed> go_q_, data_q_, pool_q_, wdata_q_, bias_q_;
  std::vector<Timed> hbm_q_;
  int hbm_presented_ = -1;
  Timed hbm_current_;
  std::set<uint64_t> poison_next_fill_;

  std::vector<VbEntry> vb_;
  std::vector<std::pair<uint64_t, uint64_t>> vb_retired_;  // per entry: last line, cycle it retired
  int dirty_grant_ = -1, notice_grant_ = -1;
  uint64_t next_dirty_grant_ = 0, next_notice_grant_ = 0;

  // Engines
  std::map<uint64_t, Snoop> snoops_;
  std::map<uint64_t, SelfSnoop> ss_;
  std::map<uint64_t, MaintPass> maint_;
  uint64_t next_pass_id_ = 1;
  uint64_t snp_presented_ = 0, ss_presented_ = 0, maint_presented_ = 0;
  uint64_t ss_unlock_driven_ = 0;
  std::map<unsigned, uint64_t> release_due_;  // tracker -> unlock cycle, until its release

  // What drive() put on the pulse inputs this cycle
  bool go_driven_ = false, note_driven_ = false, pool_driven_ = false, wdata_driven_ = false;
  bool bias_driven_ = false;
  int retire_driven_ = -1;
  Timed go_now_, note_now_;
};

// Cycles a test gives its drain, read-back and flush
constexpr uint64_t kDrain = 200000;

// Reset and wait for the bank's initialization
void start(Env& env);

// Fixed latencies, so that a sweep of arrival times moves one event across
// another, with the HBM and write data latencies of the test
void fixed_timing(Env& env, unsigned hbm, unsigned wdata);

// Drain, read every line back and compare the flushed memory with the model
bool finish(Env& env);

// Path of the bank's data RAM as the RAM hooks register it
std::string data_ram(Env& env);

// The data RAM row of a cached line, found by flipping a bit in each way's
// row of its set until a read of the line reports a correctable error, then
// flipping it back. Returns -1, with an error, when no row answers.
int data_row(Env& env, const std::string& ram, uint64_t line);

}  // namespace bank_tb
