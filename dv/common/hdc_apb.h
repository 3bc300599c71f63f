#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "hdc_check.h"

namespace hdc {

struct ApbIn {  // block outputs
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct ApbOut {
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  unsigned pstrb = 0;
};

// APB4 requester, one access at a time in queue order
class ApbDriver {
 public:
  explicit ApbDriver(Checker& chk) : chk_(chk) {}

  void write(uint32_t addr, uint32_t data) { queue_.push_back({true, addr, data, nullptr}); }
  void read(uint32_t addr, std::function<void(uint32_t, bool)> done) { queue_.push_back({false, addr, 0, std::move(done)}); }
  // The caller checks PSLVERR of this access itself
  void access(bool write, uint32_t addr, uint32_t data, std::function<void(uint32_t, bool)> done) {
    queue_.push_back({write, addr, data, std::move(done), true});
  }
  void edge(const ApbIn& in);
  void reset();
  bool idle() const { return queue_.empty() && !out.psel; }

  ApbOut out;
  unsigned timeout = 2000;  // cycles of PREADY low before the access fails
  uint64_t handshakes = 0;

 private:
  struct Access {
    bool write;
    uint32_t addr, data;
    std::function<void(uint32_t, bool)> done;
    bool error_expected = false;
  };
  Checker& chk_;
  std::deque<Access> queue_;
  unsigned waited_ = 0;
};

}  // namespace hdc
