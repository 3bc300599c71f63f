#pragma once

#include <array>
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

// OPCODES
enum D2hReq : unsigned { kRdShared = 0, kRdOwn = 1, kRdCurr = 2, kRdOwnNoData = 3, kCleanEvict = 4, kDirtyEvict = 5 };
enum H2dRsp : unsigned { kGoI = 0, kGoS = 1, kGoE = 2, kGoM = 3, kWritePull = 4, kWritePullDrop = 5 };
enum H2dSnp : unsigned { kSnpData = 0, kSnpInv = 1, kSnpCur = 2 };
enum D2hRsp : unsigned {
  kRspIHitI = 0,
  kRspIHitSE = 1,
  kRspSHitSE = 2,
  kRspIFwdM = 3,
  kRspSFwdM = 4,
  kRspVHitV = 5,
  kRspVFwdV = 6
};
enum DataKind : unsigned { kEvictData = 0, kSnoopData = 1 };
enum Home : unsigned { kHostMemory = 0, kHostBiasDevice = 1, kDeviceBias = 2 };

const char* d2h_req_name(unsigned op);
const char* d2h_rsp_name(unsigned op);
const char* h2d_rsp_name(unsigned op);

struct LinkIn {  // block outputs
  bool req_valid = false;
  unsigned req_op = 0, req_tag = 0;
  uint64_t req_addr = 0;
  bool rsp_valid = false;
  unsigned rsp_op = 0, rsp_tag = 0;
  bool data_valid = false;
  unsigned data_kind = 0, data_tag = 0;
  bool data_poison = false;
  Line data;
  bool snp_credit = false, rsp_credit = false, data_credit = false;
};

struct LinkOut {  // host model outputs
  bool req_credit = false, rsp_credit = false, data_credit = false;
  bool snp_valid = false;
  unsigned snp_op = 0, snp_tag = 0;
  uint64_t snp_addr = 0;
  bool rsp_valid = false;
  unsigned rsp_op = 0, rsp_tag = 0;
  bool data_valid = false;
  unsigned data_tag = 0;
  bool data_poison = false;
  Line data;
};

struct LinkKnobs {
  unsigned latency = 213;  // request to the earlier of GO and data, 400 ns
  unsigned jitter = 8;
  double data_first = 0.5;  // chance that data leads GO
  unsigned gap = 4;  // largest distance between GO and data
  double go_e_for_shared = 0.0;  // chance of GO-E for RdShared
  double go_m_for_own = 0.5;  // chance of GO-M for RdOwn
  unsigned req_credits = 64, rsp_credits = 32, data_credits = 32;  // D2H credits the host hands out
  double credit_stall = 0.0;  // chance of holding back a credit pulse
  double send_stall = 0.0;  // chance of holding back an H2D message
  double snoop_rate = 0.0;  // chance per cycle of a snoop, once the device gives snoop credits
  double snoop_before_go = 0.0;  // chance that a random snoop may go to a line whose GO is not due yet
  unsigned evict_latency = 40;  // eviction to WritePull or WritePullDrop
  bool hold_write_backs = false;  // keep dirty host-bias data until the device asks for the line again
  bool hold_data_credits = false;  // give back no D2H data credit the device spends
  unsigned response_delay = 0;  // cycles a response spends in the link after the home sends it
  bool hold_go = false;  // the home sends no GO of a device read until this is cleared
  bool one_h2d_queue = false;  // responses and data leave from one queue in order, against HP-E-24
  bool fault_snoop_passes = false;  // testbench fault: a snoop passes earlier responses of its line, against HP-E-26
  bool hold_for_host_accesses = false;  // no H2D response or data while a host memory access of the host is open
};

// One breach of a host duty that the link model flagged
struct LinkFlag {
  uint64_t cycle = 0;  // cycle the device saw the snoop, or the response waited
  uint64_t line = 0;
  unsigned response_tag = 0, response_op = 0;
  uint64_t queued = 0;  // cycle the response entered the link
  unsigned snoop_tag = 0, snoop_op = 0;
  uint64_t snoop_queued = 0;
};

struct LinkLimits {  // the device's H2D credits, from the build
  unsigned snoop = 32, response = 8, data = 32;
  unsigned banks = 8, dirty_victims = 16, clean_notices = 16;
};

// Host record of one line that the device may hold
struct HostLine {
  unsigned state = 0;  // 0 I, 1 S, 2 E, 3 M as granted
  bool busy = false;  // request or eviction outstanding
  bool forwarded = false;  // RspIFwdM seen since the DirtyEvict
  bool snooped = false;  // a snoop is in flight
  bool owned_for_write = false;  // granted for a RdOwn, so the device holds it in M
  unsigned host_memory_accesses = 0;  // host memory port accesses in flight, a transaction of the host
  bool dirty = false;  // the host holds data newer than device memory, to be written back
  bool copy = false;  // the host keeps a clean copy from a read completion with keep = 1
  MemLine held;  // the dirty data
};

// One snoop as the host saw it answered
struct SnoopRecord {
  unsigned tag = 0, op = 0;
  uint64_t line = 0;
  unsigned state_before = 0;
  bool conflict = false;  // a request of the line, so a tracker, was open when it was sent
  uint64_t t_sent = 0, t_response = 0, t_data = 0;
  unsigned rsp = 0;
  bool has_data = false, data_poison = false;
  Line data;
};

// Host link controller and home agent. It owns the host memory image, grants
// lines to the device, answers evictions and checks every D2H message.
class HostLink {
 public:
  HostLink(Checker& chk, Rng& rng, const LinkLimits& limits);

  void edge(const LinkIn& in);
  void reset();  // drops every credit and message in flight, keeps memory and records of lines

  // HOST MEMORY IMAGE
  // Lines never written read as a pattern of their address.
  MemLine read(uint64_t line) const;
  void write(uint64_t line, const Line& data, bool poison);
  static Line pattern(uint64_t line);
  std::set<uint64_t> poison_fills;  // lines whose H2D data is sent poisoned

  // SNOOPS
  // The host snoops only lines on this list, and only while the device
  // returns snoop credits. A line with a device request outstanding is
  // snooped only after the home has sent its GO, as for another agent's
  // transaction that follows it, and never while a DirtyEvict is open.
  std::vector<uint64_t> snoop_lines;
  bool snoop(unsigned op, uint64_t line);  // queue one snoop now

  // Wiring into the environment
  std::function<unsigned(uint64_t line)> home;
  std::function<void(uint64_t line, const Line& data, bool poison, const char* what)> check_data;
  std::function<void(uint64_t line, const Line& data, bool poison)> write_back;  // host-bias device line, over the host memory port
  std::function<void(uint64_t line)> on_granted;  // GO-E or GO-M sent
  std::function<void(unsigned op, unsigned tag, uint64_t line)> on_request;  // D2H request taken
  std::function<void(unsigned op, unsigned tag, uint64_t line)> on_response;  // H2D response seen by the device
  std::function<void(const SnoopRecord&)> on_snoop_done;  // response and any data received
  std::function<bool(uint64_t line)> in_flip;  // the line's page is in a flip, so an E record may be stale (HP-E-25)
  std::function<void(unsigned tag, uint64_t line)> on_data;  // H2D data seen by the device
  std::function<bool()> host_accesses_open;  // a host memory port access of the host is queued or open

  // HOST MEMORY PORT ACCESSES OF THE HOST
  // Every access counts as a transaction of its line from its queueing to its completion (HP-E-22).
  void host_access_queued(uint64_t line);
  void host_access_done(uint64_t line, bool read, bool keep);
  bool may_access(uint64_t line) const;  // HP-E-23 and one transaction per line
  void flush_write_backs();  // every dirty line the host holds goes to device memory
  void give_credits(unsigned channel, unsigned count) { d2h_extra_[channel] += count; }  // 0 request, 1 response, 2 data, also when held
  size_t dirty_lines() const;
  bool containment = false;  // D2H data may carry poison that the line does not have
  void forget(uint64_t line);  // the device dropped the line without a message
  unsigned check_invariants(const std::function<bool(uint64_t)>& device_bias);  // one writer, no device-bias copy

  LinkOut out;
  LinkKnobs knobs;
  const HostLine* record(uint64_t line) const;
  bool device_owns(uint64_t line) const;
  std::vector<uint64_t> owned_lines() const;  // granted E or M and not given back
  bool quiet() const;  // nothing outstanding in either direction
  void describe() const;  // debug lines of credits and outstanding messages
  unsigned snoop_credits() const { return h2d_credits_[0]; }

  // MEASUREMENT
  std::vector<SnoopRecord> snoop_log;
  uint64_t response_wait_cycles = 0;  // a due response waited for a snoop or a host access of its line
  uint64_t snoops_to_victims = 0;
  bool response_open(uint64_t line, unsigned op) const;  // a request of the line waits for this answer
  bool line_go_sent(uint64_t line) const;
  bool line_data_sent(uint64_t line) const;
  uint64_t handshakes = 0;
  uint64_t data_sent = 0, requests = 0, snoops_sent = 0;
  uint64_t snoops_held = 0;  // snoops that waited for an earlier response to their line
  uint64_t host_hold_cycles = 0;  // cycles with H2D responses or data held for open host memory accesses
  std::vector<uint64_t> data_cycles;  // cycle of every H2D data message
  std::array<uint64_t, 8> request_count{};
  std::array<uint64_t, 3> h2d_credit_pulses{};  // snoop, response and data credits returned by the device
  unsigned h2d_data_credits() const { return h2d_credits_[2]; }
  size_t data_waiting() const;  // H2D data messages due and not yet sent

  // HOST DUTY CHECKS
  std::vector<LinkFlag> overtaking_snoops;  // snoop seen ahead of an earlier response of its line (HP-E-26)
  std::vector<LinkFlag> responses_behind_data;  // response held for an H2D data credit (HP-E-24)

 private:
  struct Message {
    uint64_t due;
    unsigned op;
    unsigned tag;
    uint64_t line;
  };
  struct Request {
    bool live = false;
    unsigned op = 0;
    uint64_t line = 0;
    uint64_t issued = 0;
    bool go_sent = false, data_sent = false, answered = false;
    bool pulled = false;  // WritePull sent, EVICT data owed
    bool drop_data = false;  // EVICT data to be discarded
  };
  struct Snoop {
    bool live = false;
    unsigned op = 0;
    uint64_t line = 0;
    bool responded = false;
    bool fwd = false;  // data owed
    bool data_seen = false;
    bool held = false;
    unsigned rsp = 0;
    unsigned state_before = 0;
    bool owned_for_write = false;
    bool conflict = false;
    uint64_t created = 0;
    uint64_t t_sent = 0, t_response = 0, t_data = 0;
    bool data_poison = false;
    Line data;
  };

  void take_request(unsigned op, unsigned tag, uint64_t line);
  void take_response(unsigned op, unsigned tag);
  void take_data(unsigned kind, unsigned tag, bool poison, const Line& data);
  void retire_snoop(unsigned tag);
  void absorb_snoop_data(Snoop& s);
  bool home_done(uint64_t line) const;
  bool response_ahead(const Message& snoop) const;
  bool snoop_ahead(const Message& response) const;
  bool evict_data_owed(uint64_t line) const;
  void grant(uint64_t line, unsigned op);
  void send_write_back(uint64_t line);
  void drive();
  void send_in_order();
  void send_response(size_t index);
  void send_data(size_t index);
  bool response_blocked(const Message& response) const;
  bool held_by_home(const Message& response) const;
  void check_snoop_order(unsigned tag, uint64_t line, uint64_t queued);
  HostLine& rec(uint64_t line) { return records_[line]; }

  Checker& chk_;
  Rng& rng_;
  LinkLimits limits_;
  std::unordered_map<uint64_t, MemLine> memory_;
  std::unordered_map<uint64_t, HostLine> records_;
  std::array<Request, 512> requests_{};
  std::array<Snoop, 256> snoops_{};
  std::deque<Message> rsp_queue_, data_queue_, snp_queue_;
  std::vector<std::pair<unsigned, Message>> sent_;  // driven now, seen by the device at the next edge
  std::array<unsigned, 3> d2h_credits_{};  // held by the device: request, response, data
  std::array<unsigned, 3> d2h_owed_{};  // pulses still to give
  std::array<unsigned, 3> d2h_extra_{};  // pulses a test asked for
  bool link_up_ = false;                // the device has returned its first H2D credit
  std::array<unsigned, 3> h2d_credits_{};  // held by the host: snoop, response, data
  std::array<unsigned, 3> h2d_limit_{};
  unsigned next_snoop_tag_ = 0;

  // Responses in the link, by request tag, kept apart from the queues that order them
  struct Pending {
    uint64_t line;
    unsigned op;
    uint64_t queued;
  };
  std::map<unsigned, Pending> in_link_;
  std::set<unsigned> flagged_waits_;
};

}  // namespace hdc
