#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "hdc_check.h"
#include "hdc_types.h"

namespace hdc {

struct BankReq {
  unsigned port = 0, id = 0, rob = 0, wslot = 0;
  bool write = false, alloc = false, partial = false;
  uint64_t line = 0;
};

struct BankRsp {
  unsigned port = 0;
  bool write = false;
  unsigned slot = 0;
  bool poison = false;
  Line data;
};

struct BankPull {
  unsigned port = 0, wslot = 0, lb = 0;
};

struct BankKnobs {
  double req_stall = 0.0;  // chance of input ready low in a cycle
  unsigned min_delay = 7;  // cycles from the request handshake to response valid
  unsigned max_delay = 7;
  double long_delay = 0.0;  // chance of a miss-like delay
  unsigned long_cycles = 200;
  double pull_hold = 0.0;  // chance of holding back a pull in a cycle
  bool pulls_frozen = false;
};

// One bank as the ingress sees it: operations finish out of order with random
// delays, except that operations on one line finish in arrival order.
class BankModel {
 public:
  BankModel(Checker& chk, Rng& rng, unsigned bank, std::map<uint64_t, std::pair<Line, bool>>& memory);

  // Pins sampled before the edge
  struct In {
    bool req_valid = false;
    BankReq req;
    bool rsp_ready = false;
    bool pull_ready = false;
    bool wdata_valid = false;
    unsigned wdata_bank = 0, wdata_lb = 0;
    bool wdata_poison = false;
    LineMask wdata_mask = 0;
    Line wdata;
  };
  struct Out {
    bool req_ready = false;
    bool rsp_valid = false;
    BankRsp rsp;
    bool pull_valid = false;
    BankPull pull;
  };

  void edge(const In& in);
  void reset();
  bool idle() const { return ops_.empty() && !out.rsp_valid && !out.pull_valid; }

  Out out;
  BankKnobs knobs;
  std::function<void(const BankReq&)> on_req;
  std::function<void(const BankReq&, LineMask, const Line&, bool)> on_wdata;
  std::function<void(const BankReq&)> on_write_done;
  std::function<void(const BankReq&)> on_rsp;  // response handed to the crossbar
  uint64_t events = 0;
  uint64_t last_req_cycle = 0;

 private:
  enum class Step { kWait, kPull, kData, kRespond, kSent };
  struct Op {
    BankReq req;
    uint64_t ready_cycle = 0;
    Step step = Step::kWait;
    unsigned lb = 0;
  };

  Line& line_data(uint64_t line);
  bool oldest_of_line(size_t index) const;

  Checker& chk_;
  Rng& rng_;
  unsigned bank_;
  std::map<uint64_t, std::pair<Line, bool>>& memory_;
  std::deque<Op> ops_;
  std::vector<bool> lb_busy_;
  int rsp_op_ = -1;  // op whose response is on the pins
  int pull_op_ = -1;
};

}  // namespace hdc
