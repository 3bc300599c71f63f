#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>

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

struct HmAccess {
  bool write = false;
  uint64_t line = 0;
  bool poison = false;
  LineMask mask = kFullMask;
  Line data;
  unsigned tag = 0;
  uint64_t t_accepted = 0;
  // completion of a read
  bool keep = false;
  bool cpl_poison = false;
  Line cpl_data;
  unsigned check_tag = 0;
};

// Host side of the host memory port: the host's reads and writes of device memory
class HmDriver {
 public:
  explicit HmDriver(Checker& chk, Rng& rng) : chk_(chk), rng_(rng) {}

  void read(uint64_t line) { rd_queue_.push_back({false, line}); }
  void write(uint64_t line, const Line& data, LineMask mask, bool poison);
  void edge(const HmIn& in);
  void reset();
  bool idle() const;

  HmOut out;
  double cpl_stall = 0.0;  // chance of a completion ready held low
  double req_idle = 0.0;
  std::function<void(HmAccess&)> on_accept;  // request handshake
  std::function<void(HmAccess&)> on_done;  // completion handshake
  uint64_t handshakes = 0;

 private:
  Checker& chk_;
  Rng& rng_;
  std::deque<HmAccess> rd_queue_, wr_queue_;
  std::array<HmAccess, 256> rd_live_{}, wr_live_{};
  std::array<bool, 256> rd_used_{}, wr_used_{};
  unsigned rd_next_ = 0, wr_next_ = 0;
};

}  // namespace hdc
