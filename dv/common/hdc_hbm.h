#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "hdc_check.h"
#include "hdc_types.h"

namespace hdc {

using HbmLine = MemLine;

struct HbmIn {  // block outputs, master side
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0;
  bool wvalid = false;
  Line wdata;
  uint64_t wstrb = 0;
  bool wlast = false;
  unsigned wuser = 0;
  bool bready = false;
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0;
  bool rready = false;
};

struct HbmOut {  // model outputs, slave side
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
  bool arready = false;
  bool rvalid = false;
  unsigned rid = 0;
  Line rdata;
  unsigned rresp = 0;
  bool rlast = false;
  unsigned ruser = 0;
};

struct HbmKnobs {
  unsigned read_latency = 60;  // cycles from AR to the earliest R
  unsigned write_latency = 40;
  unsigned jitter = 20;  // added at random, which reorders IDs
  double ready_stall = 0.0;  // AWREADY, WREADY, ARREADY low
  double response_idle = 0.0;  // a ready response held back
};

// HBM controller: AXI4 slave of one-beat 512-bit transactions over the device
// memory image. Responses of different IDs leave in any order, and each ID in
// its own order.
class HbmModel {
 public:
  HbmModel(Checker& chk, Rng& rng);

  void edge(const HbmIn& in);
  void reset();  // drops transactions in flight, keeps the image

  // IMAGE
  // Lines never written read as a pattern of their address.
  HbmLine read(uint64_t hbm_addr) const;
  void write(uint64_t hbm_addr, const Line& data, uint64_t strb, bool poison_set, bool full_clear);
  void put(uint64_t hbm_addr, const HbmLine& line) { image_[hbm_addr >> kLineShift] = line; }
  bool written(uint64_t hbm_addr) const { return image_.count(hbm_addr >> kLineShift) != 0; }
  static Line pattern(uint64_t hbm_addr);

  // ERROR INJECTION, by HBM line address
  std::set<uint64_t> poison_reads;  // RUSER set
  std::map<uint64_t, unsigned> error_reads;  // RRESP
  std::map<uint64_t, unsigned> error_writes;  // BRESP

  HbmOut out;
  HbmKnobs knobs;
  std::function<void(unsigned id, uint64_t addr)> on_read;  // AR accepted
  std::function<void(unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison)> on_write;  // AW and W paired
  std::function<void(unsigned id, uint64_t addr, unsigned bresp)> on_write_done;  // B handshake
  uint64_t reads = 0, writes = 0, handshakes = 0;
  size_t in_flight() const { return read_wait_.size() + write_wait_.size() + aw_.size() + w_.size(); }
  size_t reads_in_flight() const { return read_wait_.size(); }  // AR taken, R not yet taken

 private:
  struct Pending {
    uint64_t due;
    unsigned id;
    uint64_t addr;
  };
  struct WriteBeat {
    Line data;
    uint64_t strb;
    unsigned user;
  };
  void pair_writes();
  void drive();

  Checker& chk_;
  Rng& rng_;
  std::unordered_map<uint64_t, HbmLine> image_;
  std::deque<Pending> aw_;
  std::deque<WriteBeat> w_;
  std::vector<Pending> read_wait_, write_wait_;
  std::set<unsigned> read_ids_, write_ids_;
  int r_index_ = -1, b_index_ = -1;  // response on the bus
};

}  // namespace hdc
