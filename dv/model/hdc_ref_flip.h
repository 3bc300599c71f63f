#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "hdc_check.h"
#include "hdc_hbm.h"
#include "hdc_hm_driver.h"
#include "hdc_host_link.h"
#include "hdc_ref_model.h"
#include "hdc_types.h"

namespace hdc {

// REGISTERS OF THE MAINTENANCE, FLIP AND ERROR LOG UNITS
namespace unit_reg {
constexpr uint32_t kMaintCmd = 0x100;
constexpr uint32_t kMaintStatus = 0x104;
constexpr uint32_t kMaintBaseLo = 0x108;
constexpr uint32_t kMaintBaseHi = 0x10C;
constexpr uint32_t kMaintSizeLo = 0x110;
constexpr uint32_t kMaintSizeHi = 0x114;
constexpr uint32_t kDoneIrqEnable = 0x120;
constexpr uint32_t kFlipAddrLo = 0x140;
constexpr uint32_t kFlipAddrHi = 0x144;
constexpr uint32_t kFlipCmd = 0x148;
constexpr uint32_t kFlipStatus = 0x14C;
constexpr uint32_t kErrStatus = 0x180;
constexpr uint32_t kErrIrqEnable = 0x184;
constexpr uint32_t kErrCountCorr = 0x188;
constexpr uint32_t kErrCountUncorr = 0x18C;
constexpr uint32_t kErrCountFatal = 0x190;
constexpr uint32_t kErrCountPoison = 0x194;
constexpr uint32_t kErrFirstInfo = 0x1A0;
constexpr uint32_t kErrFirstAddrLo = 0x1A4;
constexpr uint32_t kErrFirstAddrHi = 0x1A8;
constexpr uint32_t kErrLastInfo = 0x1B0;
constexpr uint32_t kErrLastAddrLo = 0x1B4;
constexpr uint32_t kErrLastAddrHi = 0x1B8;

constexpr uint32_t kMaintInval = 1u << 0;
constexpr uint32_t kMaintWhole = 1u << 1;
constexpr uint32_t kMaintBusy = 1u << 0;
constexpr uint32_t kMaintDone = 1u << 1;
constexpr uint32_t kDoneIrqMaint = 1u << 0;
constexpr uint32_t kDoneIrqFlip = 1u << 1;
constexpr uint32_t kFlipToDevice = 1u << 0;
constexpr uint32_t kFlipLevelMask = 0xFu;
constexpr uint32_t kFlipFull = 1u << 4;
constexpr uint32_t kFlipBusy = 1u << 5;
constexpr uint32_t kFlipDone = 1u << 8;
constexpr unsigned kFlipCountShift = 16;

constexpr uint32_t kErrCorr = 1u << 0;
constexpr uint32_t kErrUncorr = 1u << 1;
constexpr uint32_t kErrFatal = 1u << 2;
constexpr uint32_t kErrPoison = 1u << 3;
constexpr uint32_t kInfoValid = 1u << 31;
constexpr uint32_t kInfoOverflow = 1u << 30;
}  // namespace unit_reg

// Error log classes and sources
enum ErrClass : unsigned { kClassCorr = 0, kClassUncorr = 1, kClassFatal = 2, kClassPoison = 3 };
enum ErrSource : unsigned {
  kSrcTag = 0,
  kSrcData = 1,
  kSrcRob = 2,
  kSrcWlb = 3,
  kSrcVictim = 4,
  kSrcRxPool = 5,
  kSrcBias = 6,
  kSrcHbm = 7,
  kSrcHost = 8,
  kSrcBiasHbm = 10,
  kSrcSnoop = 11,
  kSrcHostMem = 12,
  kSrcDmi = 13
};

// BIAS FLIPS
// Follows every flip from its push to the FLIP_STATUS count that reports it
// done, and checks what the ports show of it: the table write, the RdOwnNoData
// of every line, the keep flag of host reads of the page, and that the host
// keeps no copy of a line whose page went to device bias.
class FlipModel {
 public:
  FlipModel(Checker& chk, RefModel& model, HostLink& host, HbmModel& hbm, HmDriver& hm);

  void attach();  // wraps the callbacks of the host, HBM and host memory port models
  void pushed(uint64_t addr, bool to_device);  // FLIP_CMD accepted
  void finished(unsigned count);  // FLIP_STATUS.COUNT as read
  void table_aw_presented();  // a bias table write address is on the HBM AW channel
  bool keep_stale_records = false;  // the host keeps the flip's E records after done (HP-E-25)
  void drop_stale();  // the host drops every E record that a flip left
  void reset();  // every flip in flight is lost, HBM holds the bias as it stands

  size_t open() const { return flips_.size(); }
  unsigned done_count() const { return done_; }
  bool bias_after(uint64_t page) const;  // bias once every pushed flip of the page has run
  uint64_t table_writes = 0, own_requests = 0;

 private:
  struct Flip {
    uint64_t serial;
    bool in_window;
    uint64_t page;  // index in device memory
    bool to_device;
    bool old_device;  // bias before this flip
    uint64_t pushed;
    bool table_aw = false, table_written = false;
    uint64_t first_own = 0;  // cycle of the first RdOwnNoData of the page
    std::map<uint64_t, unsigned> owned;  // RdOwnNoData per line
  };
  struct Read {
    HmAccess* access;
    bool free;  // either keep value is allowed
    int fixed;  // keep the flip rules require, -1 where the bias decides
  };

  Flip* running(uint64_t page);  // oldest open flip of the page
  unsigned open_of(uint64_t page) const;
  void retire(Flip& f);
  void hm_accepted(HmAccess& a);
  void hm_completed(HmAccess& a);
  bool table_write(unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison);
  void request(unsigned op, uint64_t line);
  uint64_t page_of_line(uint64_t line) const;

  Checker& chk_;
  RefModel& model_;
  HostLink& host_;
  HbmModel& hbm_;
  HmDriver& hm_;
  std::deque<Flip> flips_;  // pushed and not reported done, oldest first
  std::map<uint64_t, bool> pending_bias_;  // page to bias after every pushed flip
  std::map<unsigned, Read> reads_;  // host memory reads in flight, by tag
  std::set<uint64_t> stale_;  // E records left by a flip's GO-E
  std::map<uint64_t, uint64_t> last_own_;  // cycle of the latest flip RdOwnNoData per line
  unsigned done_ = 0;
  uint64_t serial_ = 0;
};

// MAINTENANCE
// A flushed line is in memory with its current data and is not owned by the
// device. An invalidated line takes memory as its value again.
void maint_invalidated(RefModel& model, HostLink& host, uint64_t line);
bool maint_check_flushed(Checker& chk, RefModel& model, HostLink& host, uint64_t line);

// ERROR LOG
struct ErrEvent {
  unsigned cls;
  unsigned source;
  int unit;  // -1 where the test does not know it
  uint64_t line;
  bool has_line;
};

struct ErrRegs {
  uint32_t status = 0, counts[4] = {0, 0, 0, 0};
  uint32_t first_info = 0, last_info = 0;
  uint64_t first_addr = 0, last_addr = 0;
};

// Expected counters and records of the error log, from the events a test caused
class ErrModel {
 public:
  explicit ErrModel(Checker& chk) : chk_(chk) {}
  void expect(const ErrEvent& e);
  void cleared_counts() { counts_ = {0, 0, 0, 0}; }
  void cleared_records() { events_.clear(); }
  void cleared_status(uint32_t bits) { status_ &= ~bits; }
  // Counters, status bits and both records against the events since the last clear
  bool check(const ErrRegs& r, const char* when, bool exact_last);
  uint64_t count(unsigned cls) const { return counts_[cls & 3]; }

 private:
  bool record_matches(uint32_t info, uint64_t addr, const ErrEvent& e) const;
  Checker& chk_;
  std::array<uint64_t, 4> counts_{};
  uint32_t status_ = 0;
  std::vector<ErrEvent> events_;
};

}  // namespace hdc
