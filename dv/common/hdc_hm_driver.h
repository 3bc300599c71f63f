#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "hdc_check.h"
#include "hdc_types.h"

namespace hdc {

struct HmIn {  // block outputs
  bool rd_req_ready = false, wr_req_ready = false;
  bool rd_cpl_valid = false;
  unsigned rd_cpl_tag = 0;
  bool rd_cpl_keep = false, rd_cpl_poison = false;
  Line rd_cpl_data;
  bool wr_cpl_valid = false;
  unsigned wr_cpl_tag = 0;
  bool wr_cpl_error = false;
};

struct HmOut {
  bool rd_req_valid = false;
  unsigned rd_req_tag = 0;
  uint64_t rd_req_addr = 0;
  bool wr_req_valid = false;
  unsigned wr_req_tag = 0;
  uint64_t wr_req_addr = 0;
  bool wr_req_poison = false;
  LineMask wr_req_mask = 0;
  Line wr_req_data;
  bool rd_cpl_ready = false, wr_cpl_ready = false;
};

// Who asked for a host memory access
enum HmOrigin : unsigned { kHmTest = 0, kHmWriteBack = 1 };

struct HmAccess {
  bool write = false;
  uint64_t line = 0;
  bool poison = false;
  LineMask mask = kFullMask;
  Line data;
  unsigned origin = kHmTest;
  uint64_t serial = 0;  // order of the request on its channel
  unsigned tag = 0;
  uint64_t t_queued = 0;
  uint64_t t_presented = 0;
  uint64_t t_accepted = 0;
  uint64_t t_cpl_presented = 0;  // first cycle the completion was valid
  uint64_t t_done = 0;
  bool accepted = false, done = false;

  // Completion as seen
  bool keep = false;
  bool cpl_poison = false;
  Line cpl_data;
  bool error = false;

  // Reference model bookkeeping
  std::vector<MemLine> candidates;  // values a read may return, fixed at its request handshake
  uint64_t serial_mark = 0;  // latest line write at the request handshake
  bool expect_keep = false;
  bool expect_error = false;
  bool injected = false;  // the HBM read of the line is set to fail or poison
  uint64_t acks_at_accept = 0;
};
using HmAccessPtr = std::shared_ptr<HmAccess>;

// Host side of the host memory port: the host's reads and writes of device memory
class HmDriver {
 public:
  explicit HmDriver(Checker& chk, Rng& rng) : chk_(chk), rng_(rng) {}

  HmAccessPtr read(uint64_t line, unsigned origin = kHmTest);
  HmAccessPtr write(uint64_t line, const Line& data, LineMask mask, bool poison, unsigned origin = kHmTest);
  void edge(const HmIn& in);
  void reset();
  bool idle() const;
  bool write_pending(uint64_t line, unsigned origin) const;  // queued or open
  size_t reads_outstanding() const { return rd_queue_.size() + rd_live_count_; }
  size_t writes_outstanding() const { return wr_queue_.size() + wr_live_count_; }

  HmOut out;
  double cpl_stall = 0.0;  // chance of a completion ready held low
  double req_idle = 0.0;
  bool hold_requests = false;  // present nothing new, for lining up requests
  bool hold_completions = false;  // both completion readies low
  std::function<void(HmAccess&)> on_queue;  // pushed by the test or the host
  std::function<void(HmAccess&)> on_accept;  // request handshake
  std::function<void(HmAccess&)> on_done;  // completion handshake
  uint64_t handshakes = 0;
  uint64_t reads_done = 0, writes_done = 0;

 private:
  Checker& chk_;
  Rng& rng_;
  std::deque<HmAccessPtr> rd_queue_, wr_queue_;
  std::array<HmAccessPtr, 256> rd_live_{}, wr_live_{};
  size_t rd_live_count_ = 0, wr_live_count_ = 0;
  unsigned rd_next_ = 0, wr_next_ = 0;
  uint64_t serial_ = 0;
  bool rd_cpl_was_valid_ = false, wr_cpl_was_valid_ = false;
  unsigned rd_cpl_tag_seen_ = 0, wr_cpl_tag_seen_ = 0;
};

}  // namespace hdc
