#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "hdc_check.h"
#include "hdc_types.h"

namespace hdc {

enum AxiBurst : uint8_t { kFixed = 0, kIncr = 1, kWrap = 2 };
enum AxiResp : uint8_t { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

// One beat of a port up to 512 bits wide
struct Beat {
  std::array<uint64_t, 8> data{};
  uint64_t strb = 0;
  uint8_t user = 0;  // poison, one bit per 64-bit granule
  uint8_t resp = 0;
  bool last = false;
  uint64_t t_presented = 0;  // cycle the beat first appeared on the bus

  uint8_t byte(unsigned i) const { return uint8_t(data[i / 8] >> (8 * (i % 8))); }
  void set_byte(unsigned i, uint8_t v) {
    data[i / 8] &= ~(uint64_t(0xff) << (8 * (i % 8)));
    data[i / 8] |= uint64_t(v) << (8 * (i % 8));
  }
};

struct AxiTxn {
  uint64_t serial = 0;
  bool write = false;
  unsigned port = 0;
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned len = 0;  // beats minus one
  unsigned size = 0;  // log2 bytes per beat
  AxiBurst burst = kIncr;
  unsigned cache = 0xf;  // ARCACHE or AWCACHE
  std::vector<Beat> beats;  // write data, or read data as returned
  std::vector<Beat> expect;  // read data the reference model predicts
  std::vector<uint8_t> expect_poison;
  std::map<uint64_t, std::vector<MemLine>> alternatives;  // other values a line may return, where a host write is in a free order

  uint8_t bresp = 0;
  uint64_t t_queued = 0;
  uint64_t t_addr = 0;  // address handshake
  uint64_t t_first = 0;  // first R beat
  uint64_t t_done = 0;
  bool addressed = false;
  bool done = false;
  unsigned wbeats_sent = 0;
  unsigned check_tag = 0;  // reference model bookkeeping

  unsigned beat_count() const { return len + 1; }
};
using AxiTxnPtr = std::shared_ptr<AxiTxn>;

// BURST ADDRESSING
// Address of beat n, and the byte lanes it uses on a bus of bus_bytes.
uint64_t beat_addr(const AxiTxn& t, unsigned n);
void beat_lanes(const AxiTxn& t, unsigned n, unsigned bus_bytes, unsigned& lo, unsigned& hi);
bool burst_legal(const AxiTxn& t, unsigned bus_bytes, std::string* why = nullptr);

// PINS OF ONE PORT
struct AxiMasterOut {
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0, awcache = 0, awlock = 0, awprot = 0, awqos = 0;
  bool wvalid = false;
  Beat w;
  bool bready = false;
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0, arcache = 0, arlock = 0, arprot = 0, arqos = 0;
  bool rready = false;
};

struct AxiSlaveOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
  bool arready = false;
  bool rvalid = false;
  unsigned rid = 0;
  Beat r;
};

struct AxiMasterKnobs {
  double addr_idle = 0.0;  // chance of holding back a ready address
  double w_idle = 0.0;
  double r_stall = 0.0;  // chance of RREADY low in a cycle
  double b_stall = 0.0;
  bool w_before_aw = true;  // W beats may lead their AW
  unsigned max_reads = 256;  // outstanding bursts
  unsigned max_writes = 256;
};

// AXI4 master of one accelerator port. Bursts are issued in the order they
// were pushed on each of the read and write channels.
class AxiMaster {
 public:
  AxiMaster(Checker& chk, Rng& rng, unsigned port, unsigned bus_bytes, unsigned ids);

  void push(const AxiTxnPtr& txn);
  void edge(const AxiSlaveOut& in);  // one rising clock edge
  void reset();  // drops everything in flight, drives idle

  AxiMasterOut out;
  AxiMasterKnobs knobs;
  std::function<void(const AxiTxnPtr&)> on_addr;  // AR or AW handshake
  std::function<void(const AxiTxnPtr&)> on_done;  // last R beat or B
  std::function<bool(const AxiTxn&)> may_issue;  // a hold on the head of a channel

  unsigned port() const { return port_; }
  unsigned bus_bytes() const { return bus_bytes_; }
  size_t reads_in_flight() const { return reads_out_; }
  size_t writes_in_flight() const { return writes_out_; }
  bool idle() const;
  std::vector<AxiTxnPtr> outstanding() const;  // address accepted, response not complete
  uint64_t handshakes = 0;  // progress for the watchdog

 private:
  void drive();

  Checker& chk_;
  Rng& rng_;
  unsigned port_;
  unsigned bus_bytes_;
  std::deque<AxiTxnPtr> ar_queue_, aw_queue_;
  std::deque<AxiTxnPtr> w_queue_;  // bursts whose W beats are owed
  std::vector<std::deque<AxiTxnPtr>> reads_, writes_;  // per ID, address accepted
  std::vector<unsigned> r_beat_;
  size_t reads_out_ = 0, writes_out_ = 0;
  uint64_t serial_ = 0;
  bool r_was_valid_ = false;
  uint64_t r_presented_ = 0;
  int r_locked_id_ = -1;  // ID whose line is part way through its beats
};

}  // namespace hdc
