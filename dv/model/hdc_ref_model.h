#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "hdc_axi.h"
#include "hdc_check.h"
#include "hdc_hbm.h"
#include "hdc_hm_driver.h"
#include "hdc_host_link.h"
#include "hdc_types.h"

namespace hdc {

struct BuildInfo {
  unsigned ports = 4;
  unsigned bus_bytes = 64;
  unsigned banks = 8;
  unsigned bank_bits = 3;
  unsigned set_bits = 7;
  unsigned ways = 16;
  LinkLimits link;
  unsigned hm_trackers = 64;

  static BuildInfo large();
  static BuildInfo small();
  unsigned sets() const { return banks << set_bits; }
  uint64_t set_of(uint64_t line) const { return line & (sets() - 1); }  // bank and set together
};

// Transaction-level reference model of the whole block. It keeps the data and
// poison of every line that the test touched as a list of versions, one for
// each write performed on it, and predicts every read from them. Where the
// specification leaves the order of a host write and a device write of a
// device-bias line free, the line keeps one list for every order still
// possible, and an observation drops the lists that cannot give it.
class RefModel {
 public:
  RefModel(Checker& chk, const BuildInfo& build, HostLink& host, HbmModel& hbm);

  // DEVICE MEMORY WINDOW AND BIAS
  uint64_t devmem_base = 0, devmem_size = 0, bias_table_base = 0;  // bytes
  bool in_window(uint64_t line) const;
  bool device_bias(uint64_t line) const;
  unsigned home(uint64_t line) const;
  uint64_t hbm_addr(uint64_t line) const { return (line << kLineShift) - devmem_base; }
  void set_bias(uint64_t page_index, bool device);  // writes the table in the HBM image

  // HOST REQUESTS OF PORT READS
  // The request that a port read miss of the line sends, from the access table.
  // A device-bias line sends none and is filled from HBM.
  static constexpr unsigned kNoRequest = 8;
  unsigned read_miss_request(uint64_t line, bool allocate) const;
  // Whether a port read that finds a request of its line open joins that
  // request's tracker. A read that does not join waits until the tracker
  // completes and then looks the line up again.
  bool read_joins(uint64_t line, unsigned open_request, bool allocate) const;

  // PORT EVENTS
  void axi_addr(AxiTxn& t);  // AR or AW handshake
  void axi_done(AxiTxn& t);  // last R beat or B
  void hm_accept(HmAccess& a);
  void hm_done(HmAccess& a);
  std::function<int(const HmAccess& a)> keep_rule;  // expected keep of a read, -1 where it is free; unset uses the bias
  // A host write of a device-bias line that the test knows passed the accelerator writes of the line still open
  std::function<bool(const HmAccess& a)> host_write_first;
  // A host read of a device-bias line that the test knows passed the accelerator writes of the line still open
  std::function<bool(const HmAccess& a)> host_read_first;
  uint64_t hm_reads_checked = 0, hm_writes_checked = 0, hm_poisoned_reads = 0, hm_errors_seen = 0;
  bool hm_write_open(uint64_t line) const;

  // DATA LEAVING THE CACHE
  void check_line(uint64_t line, const Line& data, bool poison, const char* what);
  void hbm_read(unsigned id, uint64_t addr);
  void hbm_write(unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison);
  void hbm_write_done(unsigned id, uint64_t addr, unsigned bresp);

  // ERRORS
  void poison_line(uint64_t line);  // a dirty line that took an uncorrectable error
  void lose_lines();  // fatal tag error: data of every line is no longer checked
  bool containment = false;
  uint64_t containment_since = 0;

  // FINAL IMAGES
  // Every touched line must be in its memory with the data of its last version.
  unsigned check_images();
  void forget(uint64_t line);  // a line whose write was lost in a reset
  void resync(const std::set<uint64_t>& uncertain);  // after a reset, memory is the truth again
  const std::set<uint64_t>& touched() const { return touched_; }
  MemLine current(uint64_t line);  // in the first order still possible
  size_t orders(uint64_t line);  // orders of the line's writes still possible
  uint64_t orders_split = 0, orders_dropped = 0, max_orders = 0;

  // BIAS FLIPS AND MAINTENANCE (hdc_ref_flip.cpp)
  void invalidated(uint64_t line);  // dropped without write-back, so memory holds the line again
  bool image_matches(uint64_t line);  // memory holds the current version
  // END OF BIAS FLIPS AND MAINTENANCE

  // STATISTICS
  uint64_t reads_checked = 0, writes_done = 0, beats_checked = 0, poisoned_beats = 0;
  uint64_t images_checked = 0;
  bool allow_any_poison = false;  // reads after a reset or fatal error

 private:
  // Source of a version: an accelerator port, or one of these
  static constexpr int kFromInitial = -3, kFromFixed = -2, kFromHost = -1;
  static constexpr size_t kMaxOrders = 512;
  struct Version {
    MemLine value;
    uint64_t serial;  // write that made it, zero for the initial value
    Line data{};  // the write itself, kept so that it can be ordered again
    LineMask mask = 0;
    bool poison = false;
    int from = kFromInitial;
  };
  // One order of the line's writes
  struct Order {
    std::vector<Version> versions;  // oldest first, the last is current
    size_t floor = 0;  // oldest version that can still be seen
  };
  struct LineState {
    std::vector<Order> orders;  // never empty
    bool unchecked = false;  // lost by a fatal error or a reset
  };
  struct WriteOp {
    uint64_t line;
    uint64_t serial;
  };
  struct HostRead {
    std::set<uint64_t> seen;  // writes the read must see
    std::set<uint64_t> passed;  // accelerator writes the read is ordered ahead of
  };

  LineState& state(uint64_t line);
  MemLine initial(uint64_t line) const;
  void place(uint64_t line, const Version& v, bool free, bool ahead_of_device);
  static void reapply(Order& o, size_t from);
  void merge_orders(uint64_t line, LineState& s);
  void add_read_values(AxiTxn& t, uint64_t line, bool at_address);
  void retire(uint64_t line, uint64_t serial);
  bool matches(const MemLine& v, const Line& data, bool poison) const;
  std::vector<MemLine> read_window(const Order& o, uint64_t mark) const;
  std::vector<MemLine> host_read_window(const Order& o, const HmAccess& a, const HostRead& r) const;

  Checker& chk_;
  BuildInfo build_;
  HostLink& host_;
  HbmModel& hbm_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::set<uint64_t> touched_;
  std::map<const AxiTxn*, std::vector<WriteOp>> open_writes_;
  std::map<unsigned, std::vector<WriteOp>> open_hm_writes_;
  std::set<uint64_t> hm_write_serials_;
  std::map<uint64_t, unsigned> hm_writes_per_line_;  // accepted and not completed
  std::map<uint64_t, uint64_t> hm_acks_, hm_acks_used_;  // HBM write responses of the host memory engine, per line
  std::map<uint64_t, std::set<AxiTxn*>> open_reads_;  // accelerator reads not yet done, per line
  std::map<const AxiTxn*, uint64_t> read_marks_;  // latest write serial at each open read's address handshake
  bool value_matches(const MemLine& want, const Line& data, bool poison) const;
  std::map<const HmAccess*, HostRead> host_reads_;
  std::map<uint64_t, unsigned> hm_reads_per_line_;  // accepted and not completed
  std::vector<uint64_t> lines_of_read(const AxiTxn& t) const;
  uint64_t write_serial_ = 0;
};

}  // namespace hdc
