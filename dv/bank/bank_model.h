#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <utility>
#include <vector>

#include "hdc_check.h"
#include "hdc_types.h"

namespace bank_tb {

using hdc::Line;
using hdc::LineMask;

// Opcodes as the contract package numbers them
enum D2hOp : unsigned { kRdShared = 0, kRdOwn = 1, kRdCurr = 2, kRdOwnNoData = 3, kCleanEvict = 4, kDirtyEvict = 5 };
enum GoOp : unsigned { kGoI = 0, kGoS = 1, kGoE = 2, kGoM = 3 };
enum VbKind : unsigned { kVbDirtyHost = 0, kVbDirtyDevice = 1, kVbCleanNotice = 2 };
enum ErrClass : unsigned { kErrCorrectable = 0, kErrUncorrectable = 1, kErrFatal = 2, kErrPoisonIn = 3 };
enum SnpOp : unsigned { kSnpData = 0, kSnpInv = 1, kSnpCur = 2 };
enum SnpRsp : unsigned {
  kRspIHitI = 0,
  kRspIHitSE = 1,
  kRspSHitSE = 2,
  kRspIFwdM = 3,
  kRspSFwdM = 4,
  kRspVHitV = 5,
  kRspVFwdV = 6
};
enum SnpResult : unsigned { kSnrAnswer = 0, kSnrVictim = 1, kSnrWait = 2, kSnrRetry = 3 };
enum MaintOp : unsigned { kMopFlush = 0, kMopInval = 1, kMopScrub = 2, kMopOwn = 3 };
enum Mesi : unsigned { kStateI = 0, kStateS = 1, kStateE = 2, kStateM = 3 };

const char* d2h_name(unsigned op);
const char* snp_name(unsigned op);
const char* rsp_name(unsigned rsp);
const char* state_name(unsigned state);

// One row of the snoop table: the response, whether it forwards data, and the next state
struct SnoopOutcome {
  unsigned rsp = kRspIHitI;
  bool data = false;
  unsigned next = kStateI;
};
SnoopOutcome snoop_table(unsigned state, unsigned op);

struct Geometry {
  unsigned bank = 0;
  unsigned ways = 16;
  unsigned bank_bits = 3;
  unsigned set_bits = 7;
  unsigned trackers = 32;
  unsigned dirty_victims = 16;
  unsigned clean_notices = 16;
  unsigned ports = 4;
  unsigned rx_pool = 32;
  unsigned wait_entries = 16;
  unsigned kept_trackers = 2;  // kept for host self-snoops
  uint64_t devmem_base_page = 0x100000;  // 4 GiB
  uint64_t devmem_limit_page = 0x140000;  // plus 1 GiB

  unsigned sets() const { return 1u << set_bits; }
  unsigned set_of(uint64_t line) const { return unsigned((line >> bank_bits) & (sets() - 1)); }
  unsigned bank_of(uint64_t line) const { return unsigned(line & ((1u << bank_bits) - 1)); }
  uint64_t line_of(unsigned set, uint64_t tag) const {
    return (tag << (bank_bits + set_bits)) | (uint64_t(set) << bank_bits) | bank;
  }
  uint64_t devmem_base_line() const { return devmem_base_page << 6; }
  bool is_devmem(uint64_t line) const {
    uint64_t page = line >> 6;
    return page >= devmem_base_page && page < devmem_limit_page;
  }
};

// What a pending port request waits for at a given moment
enum class PortWait : unsigned {
  kFreeTracker,    // parked until a tracker of the bank frees
  kLineOperation,  // behind another operation on its line (lock, fill, victim, pass)
  kNothing         // free to go on
};

struct LineValue {
  Line data;
  bool poison = false;
};

// One line operation as the port side sees it
struct Op {
  uint64_t seq = 0;
  bool write = false;
  bool alloc = true;
  bool partial = false;
  unsigned port = 0;
  unsigned id = 0;
  unsigned slot = 0;
  uint64_t addr = 0;
  Line wdata;
  LineMask mask = hdc::kFullMask;
  bool wpoison = false;
  uint64_t not_before = 0;  // earliest cycle it may be presented

  // Filled in by the testbench and the model
  LineValue prior;   // the line ahead of it in line order
  LineValue expect;
  // Values a read may return while a self-snoop write may have been ordered
  // on either side of it, each with its order point (see order_self_snoop_write)
  std::vector<std::pair<uint64_t, LineValue>> choices;
  bool accepted = false;
  bool done = false;
  uint64_t accept_cycle = 0;
  uint64_t first_valid_cycle = 0;
  uint64_t done_cycle = 0;
  unsigned pulls = 0;
  bool poison_seen = false;
  Line data_seen;
};

// Reference model of the bank's lines: the value every line must have after
// the operations accepted so far, the backing memory behind the bank, the
// page bias, and the per-line order of accepted operations.
class BankModel {
 public:
  BankModel(hdc::Checker& chk, const Geometry& geo, uint64_t seed) : chk_(chk), geo_(geo), seed_(seed) {}

  const Geometry& geo() const { return geo_; }

  // ADDRESS MAP
  bool is_devmem(uint64_t line) const { return geo_.is_devmem(line); }
  bool device_bias(uint64_t line) const;
  bool host_owned(uint64_t line) const { return !is_devmem(line) || !device_bias(line); }
  void set_bias(uint64_t page, bool device) { bias_[page] = device; }

  // IMAGES
  LineValue& memory(uint64_t line);
  LineValue& arch(uint64_t line);
  bool touched(uint64_t line) const { return arch_.count(line) != 0; }
  const std::unordered_map<uint64_t, LineValue>& arch_lines() const { return arch_; }

  // Lines whose data can no longer be trusted: checked for poison only
  void mark_poisoned(uint64_t line) { arch(line).poison = true; }
  void mark_lost(uint64_t line) { lost_.insert(line); }
  bool lost(uint64_t line) const { return lost_.count(line) != 0; }
  void set_contained(bool on) { contained_ = on; }
  bool contained() const { return contained_; }

  // OPERATIONS
  void accept(Op& op, uint64_t cycle);
  // Checks one response against the operation it names; returns false on a mismatch.
  bool complete(Op& op, const Line& data, bool poison, uint64_t cycle, bool must_poison);
  bool pending_any(uint64_t line) const;
  bool pending_kind(uint64_t line, bool write, bool alloc_read) const;
  bool pending_only_full_writes(uint64_t line) const;
  // Whether a read of a missing host memory line takes the data of the read
  // request outstanding for it. A RdShared installs the line and takes any
  // read. A RdCurr installs nothing and takes only a no-allocate read, so an
  // allocating read waits for it to complete and then misses.
  static bool read_joins(bool alloc_read, unsigned host_op);
  const std::deque<uint64_t>* pending(uint64_t line) const;
  size_t pending_lines() const { return pending_.size(); }

  // ORDER OF SELF-SNOOPS (BI-E-08, BI-E-10)
  // A self-snoop may be answered while port requests of its line are pending
  // once the oldest of them that has not gone on waits for a free tracker of
  // the bank, and it then passes every request behind that one as well. It is
  // never ordered ahead of a request that waits behind an operation holding a
  // tracker, lock or victim entry of the line.
  bool self_snoop_may_pass(uint64_t line, const std::function<PortWait(const Op&)>& wait_of) const;

  // Places a self-snoop write among the port requests of its line accepted
  // before it (BI-E-07, BI-E-08, BI-E-13). base is the line the self-snoop
  // merged over and written what it left in memory. The self-snoop follows
  // every request performed before it, so it sits after the writes whose
  // result base shows. Reads between those writes and the next one may lie on
  // either side of it, and each keeps both values until its own data, or a
  // neighbour's, shows the side. A read for which unperformed holds cannot have
  // been performed yet, so it and every request behind it are ordered after the
  // self-snoop and see written. Returns false if base fits no order.
  bool order_self_snoop_write(uint64_t line, uint64_t accept_cycle, const LineValue& base, const LineValue& written,
                              const std::function<bool(const Op&)>& unperformed);

  // Whether a self-snoop read that saw seen fits an order of the port requests
  // of its line accepted before it
  bool self_snoop_read_fits(uint64_t line, uint64_t accept_cycle, const LineValue& seen) const;

  // Replays the pending requests of a line over a new starting value, from
  // the one at position from in the line's order. Requests ahead of it keep
  // their values.
  void replay(uint64_t line, const LineValue& start, size_t from = 0);

  // A fill poisoned in memory at its request: the requests from position
  // from on are replayed over the poisoned line
  void poison_memory(uint64_t line, size_t from);

  // Position in the line's order of the first pending request of a kind, or
  // zero if none is pending. A host request that the bank sends for a line is
  // for that request, and every request ahead of it has been performed.
  size_t pending_position(uint64_t line, bool write, bool alloc_read) const;

  // Everything held in the bank is gone; dirty data is lost with it.
  void reset_all();

  // Dirty data leaving the bank updates memory at retirement.
  void write_back(uint64_t line, const Line& data, bool poison);

  // LINE STATES
  // The state the host port sees for a host-owned line, and the held state of a
  // device-bias line. An S line can have been dropped silently.
  unsigned state(uint64_t line) const;
  void set_state(uint64_t line, unsigned state);
  // Dirty data dropped by an invalidation: the line reads as memory again
  void drop(uint64_t line);

  // Counts of operations that changed a line (for eviction plausibility)
  bool ever_written(uint64_t line) const { return written_.count(line) != 0; }

 private:
  hdc::Checker& chk_;
  Geometry geo_;
  uint64_t seed_;
  std::unordered_map<uint64_t, LineValue> memory_;
  std::unordered_map<uint64_t, LineValue> arch_;
  std::unordered_map<uint64_t, bool> bias_;
  std::map<uint64_t, std::deque<uint64_t>> pending_;
  std::map<uint64_t, Op*> pending_ops_;
  std::set<uint64_t> written_;
  std::unordered_map<uint64_t, unsigned> state_;
  std::set<uint64_t> lost_;
  bool contained_ = false;

  // The latest self-snoop write of each line with requests pending: the write
  // it follows in line order (0 for the head of the line) and the value it left
  struct SelfSnoopPoint {
    uint64_t after_write = 0;
    LineValue value;
  };
  std::map<uint64_t, SelfSnoopPoint> self_snoop_points_;
  uint64_t order_points_ = 0;

  // The requests of a line accepted before a self-snoop, split into runs of
  // reads between writes, and the runs the self-snoop may follow
  struct Runs {
    std::vector<Op*> ops;
    size_t early = 0;
    std::vector<size_t> writes;
    size_t first = 0;
    size_t count() const { return writes.size() + 1; }
    size_t begin(size_t run) const { return run == 0 ? 0 : writes[run - 1] + 1; }
    size_t end(size_t run) const { return run < writes.size() ? writes[run] : early; }
  };
  Runs runs_before(uint64_t line, uint64_t accept_cycle) const;
  LineValue run_value(uint64_t line, const Runs& runs, size_t run) const;
  size_t fitting_run(uint64_t line, const Runs& runs, const LineValue& seen) const;
  bool matches(uint64_t line, const LineValue& expect, const Line& data, bool poison) const;
  bool settle_choices(Op& op, const Line& data, bool poison);
};

uint64_t mix64(uint64_t value);

}  // namespace bank_tb
