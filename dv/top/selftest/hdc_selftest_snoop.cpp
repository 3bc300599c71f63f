#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "hdc_check.h"
#include "hdc_host_link.h"
#include "hdc_ref_model.h"

using namespace hdc;

// DEVICE STAND-IN WITH SNOOPS
// The stand-in keeps a few host memory lines, asks for them, evicts them and
// answers snoops from its own view of each line. It returns H2D response
// credits slowly, so GOs queue at the host while snoops still have credits.
// It checks that no snoop is presented while one of its read requests of the
// line still waits for its first response, because the host snoops such a
// line only after its home has sent that response. A snoop may meet an
// eviction that waits for its answer, and is then served from the victim.
namespace {

struct DeviceLine {
  unsigned state = 0;  // 0 I, 1 S, 2 E, 3 M
  bool busy = false;
  unsigned op = 0, tag = 0;
  bool answered = false;  // GO, GO-I or WritePull presented
  bool data = false;
  uint64_t granted = 0;  // cycle the latest response was seen
  uint64_t free_at = 0;  // a new request goes out in a later cycle
  std::vector<std::pair<unsigned, unsigned>> parked;  // snoop op and tag, waiting for the install
};

struct SnoopRun {
  unsigned errors = 0;
  std::string last;
  unsigned order_errors = 0;
  uint64_t requests = 0, snoops = 0, held = 0, close_calls = 0;
};

class DeviceStandIn {
 public:
  DeviceStandIn(Checker& chk, Rng& rng, HostLink& host) : chk_(chk), rng_(rng), host_(host) {}

  std::vector<uint64_t> lines;
  double request_rate = 0.2;
  double rsp_credit_rate = 0.04;  // chance per cycle of returning one held-back response credit
  bool answer_sfwdm = false;
  unsigned order_errors = 0;
  uint64_t snoops = 0, close_calls = 0;

  void cycle(LinkIn& in) {
    const LinkOut& o = host_.out;
    in = LinkIn();
    uint64_t now = chk_.cycle;

    // CREDITS
    if (o.req_credit) credits_[0]++;
    if (o.rsp_credit) credits_[1]++;
    if (o.data_credit) credits_[2]++;
    if (now > 4 && now <= 4 + 32) in.snp_credit = true;
    if (now > 4 && now <= 4 + 8) in.rsp_credit = true;
    if (now > 4 && now <= 4 + 32) in.data_credit = true;

    // H2D RESPONSES AND DATA
    if (o.rsp_valid) {
      owed_rsp_credits_++;
      take_response(o.rsp_op, o.rsp_tag);
    }
    if (o.data_valid) {
      in.data_credit = true;
      DeviceLine* d = by_tag(o.data_tag);
      if (d) {
        d->data = true;
        complete(*d);
      }
    }
    if (owed_rsp_credits_ && now > 4 + 8 && rng_.chance(rsp_credit_rate)) {
      in.rsp_credit = true;
      owed_rsp_credits_--;
    }

    // H2D SNOOPS
    if (o.snp_valid) {
      in.snp_credit = true;
      snoops++;
      DeviceLine& d = line_[o.snp_addr];
      if (d.busy && !d.answered && d.op <= kRdOwnNoData) {
        order_errors++;
        chk_.error("stand-in: snoop of line 0x%llx presented before the response to its %s", (unsigned long long)o.snp_addr,
                   d2h_req_name(d.op));
      }
      if (d.granted && d.granted + 2 >= now) close_calls++;
      if (d.busy && d.answered && !d.data && d.op <= kRdOwnNoData && d.op != kRdCurr)
        d.parked.push_back({o.snp_op, o.snp_tag});
      else
        answers_.push_back({o.snp_op, o.snp_tag, o.snp_addr, now});
    }

    // D2H: one snoop answer, one data message and one request per cycle
    if (!answers_.empty() && answers_.front().seen < now && credits_[1]) {
      Answer a = answers_.front();
      bool data = a.rsp == kRspIFwdM || a.rsp == kRspVFwdV || a.rsp == kRspSFwdM;
      if (!a.rsp_known) {
        a.rsp = answer(a.op, line_[a.line]);
        data = a.rsp == kRspIFwdM || a.rsp == kRspVFwdV || a.rsp == kRspSFwdM;
      }
      if (!data || credits_[2]) {
        answers_.pop_front();
        credits_[1]--;
        in.rsp_valid = true;
        in.rsp_op = a.rsp;
        in.rsp_tag = a.tag;
        if (data) {
          credits_[2]--;
          in.data_valid = true;
          in.data_kind = kSnoopData;
          in.data_tag = a.tag;
          in.data = host_.read(a.line).data;
        }
      }
    }
    if (!in.data_valid && !pulls_.empty() && pulls_.front().second < now && credits_[2]) {
      uint64_t line = pulls_.front().first;
      DeviceLine& d = line_[line];
      credits_[2]--;
      in.data_valid = true;
      in.data_kind = kEvictData;
      in.data_tag = d.tag;
      in.data = host_.read(line).data;
      pulls_.pop_front();
      d.busy = false;
      d.free_at = now;
    }
    if (credits_[0] && !lines.empty() && rng_.chance(request_rate)) request(in);
  }

 private:
  struct Answer {
    unsigned op, tag;
    uint64_t line;
    uint64_t seen;  // answered from the next cycle on
    unsigned rsp = 0;
    bool rsp_known = false;
  };

  DeviceLine* by_tag(unsigned tag) {
    for (auto& [line, d] : line_)
      if (d.busy && d.tag == tag) return &d;
    return nullptr;
  }

  void request(LinkIn& in) {
    uint64_t line = lines[rng_.below(lines.size())];
    DeviceLine& d = line_[line];
    const HostLine* r = host_.record(line);
    if (d.busy || d.free_at >= chk_.cycle || (r && r->snooped)) return;
    unsigned op;
    unsigned tag;
    if (d.state >= 2 && rng_.chance(0.5)) {
      op = d.state == 3 ? kDirtyEvict : kCleanEvict;
      tag = 0x100 | (op == kDirtyEvict ? next_victim_++ % 16 : 16 + next_notice_++ % 16);
    } else if (d.state >= 2) {
      return;
    } else {
      op = rng_.chance(0.5) ? kRdOwn : kRdShared;
      tag = unsigned(((line & 7) << 5) | (next_tracker_++ % 32));
    }
    if (by_tag(tag)) return;
    d.busy = true;
    d.op = op;
    d.tag = tag;
    d.answered = false;
    d.data = op == kCleanEvict || op == kDirtyEvict;
    credits_[0]--;
    in.req_valid = true;
    in.req_op = op;
    in.req_tag = tag;
    in.req_addr = line;
  }

  void take_response(unsigned op, unsigned tag) {
    DeviceLine* d = by_tag(tag);
    if (!d) return;
    d->answered = true;
    d->granted = chk_.cycle;
    uint64_t line = 0;
    for (auto& [l, e] : line_)
      if (&e == d) line = l;
    if (d->op == kCleanEvict || op == kWritePullDrop) {
      d->state = 0;
      d->busy = false;
      d->free_at = chk_.cycle;
      return;
    }
    if (op == kWritePull) {
      d->state = 0;
      pulls_.push_back({line, chk_.cycle});
      return;
    }
    d->state = op == kGoI ? d->state : op;
    complete(*d);
  }

  // Install once GO and data are both in, then answer the parked snoops
  void complete(DeviceLine& d) {
    if (!d.answered || !d.data || d.op == kCleanEvict || d.op == kDirtyEvict) return;
    d.busy = false;
    d.free_at = chk_.cycle;
    uint64_t line = 0;
    for (auto& [l, e] : line_)
      if (&e == &d) line = l;
    for (auto& [op, tag] : d.parked) answers_.push_back({op, tag, line, chk_.cycle});
    d.parked.clear();
  }

  unsigned answer(unsigned op, DeviceLine& d) {
    if (d.state == 0 || (d.busy && d.op == kCleanEvict)) return kRspIHitI;
    if (d.state == 3) {
      if (op == kSnpCur) return kRspVFwdV;
      d.state = 0;
      return answer_sfwdm && op == kSnpData ? kRspSFwdM : kRspIFwdM;
    }
    if (op == kSnpCur) return kRspVHitV;
    if (op == kSnpInv) {
      d.state = 0;
      return kRspIHitSE;
    }
    d.state = 1;
    return kRspSHitSE;
  }

  Checker& chk_;
  Rng& rng_;
  HostLink& host_;
  std::map<uint64_t, DeviceLine> line_;
  std::deque<Answer> answers_;
  std::deque<std::pair<uint64_t, uint64_t>> pulls_;  // line and the cycle its WritePull was seen
  unsigned credits_[3] = {0, 0, 0};
  unsigned owed_rsp_credits_ = 0;
  unsigned next_tracker_ = 0, next_victim_ = 0, next_notice_ = 0;
};

SnoopRun snoop_run(uint64_t seed, bool answer_sfwdm, uint64_t cycles) {
  Checker chk;
  chk.quiet = true;
  chk.max_errors = 1000;
  Rng rng(seed);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  host.knobs.latency = 20;
  host.knobs.jitter = 10;
  host.knobs.gap = 8;
  host.knobs.go_m_for_own = 1.0;
  host.knobs.go_e_for_shared = 0.5;
  host.knobs.evict_latency = 10;
  host.knobs.snoop_rate = 0.3;
  DeviceStandIn device(chk, rng, host);
  device.answer_sfwdm = answer_sfwdm;
  for (unsigned i = 0; i < 6; i++) device.lines.push_back(0x200000 + 8 * i + i);
  host.snoop_lines = device.lines;
  host.reset();

  LinkIn in;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    chk.cycle = cycle;
    device.cycle(in);
    host.edge(in);
  }
  return {chk.errors, chk.last, device.order_errors, host.requests, host.snoops_sent, host.snoops_held, device.close_calls};
}

// DIRECTED: A SNOOP QUEUED BEHIND A GO THAT WAITS FOR ITS CREDIT
// One RdOwn gets GO-M while the device holds back every response credit. The
// host then snoops the line, and the snoop must not pass the GO.
struct HeldRun {
  uint64_t go_cycle = 0, snoop_cycle = 0;
  unsigned errors = 0;
};

HeldRun held_behind_go(unsigned evict) {
  Checker chk;
  chk.quiet = true;
  Rng rng(11);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  host.knobs.latency = 10;
  host.knobs.jitter = 0;
  host.knobs.gap = 0;
  host.knobs.go_m_for_own = 1.0;
  host.knobs.evict_latency = 10;
  host.reset();
  uint64_t line = 0x200003;
  unsigned tag = (3 << 5) | 1;
  HeldRun run;
  LinkIn in;
  bool snooped = false;
  uint64_t pulled = 0;
  for (uint64_t cycle = 0; cycle < 200; cycle++) {
    chk.cycle = cycle;
    const LinkOut& o = host.out;
    in = LinkIn();
    if (cycle == 2 || cycle == 3) in.snp_credit = true;
    if (cycle >= 2 && cycle < 4) in.data_credit = true;
    if ((evict && cycle == 2) || cycle == 60) in.rsp_credit = true;
    if (cycle == 10) {
      in.req_valid = true;
      in.req_op = kRdOwn;
      in.req_tag = tag;
      in.req_addr = line;
    }
    if (evict && cycle == 40) {
      in.req_valid = true;
      in.req_op = kDirtyEvict;
      in.req_tag = 0x100;
      in.req_addr = line;
    }
    if (o.rsp_valid && o.rsp_op == (evict ? kWritePull : kGoM) && !run.go_cycle) run.go_cycle = cycle;
    if (pulled && cycle == pulled + 1) {
      in.data_valid = true;
      in.data_kind = kEvictData;
      in.data_tag = 0x100;
    }
    if (o.rsp_valid && o.rsp_op == kWritePull) pulled = cycle;
    // The snoop meets the GO-M, so the line is M and goes with its data, or it follows the WritePull and
    // finds nothing
    if (o.snp_valid && !run.snoop_cycle) {
      run.snoop_cycle = cycle;
      in.rsp_valid = true;
      in.rsp_op = evict ? kRspIHitI : kRspIFwdM;
      in.rsp_tag = o.snp_tag;
      if (!evict) {
        in.data_valid = true;
        in.data_kind = kSnoopData;
        in.data_tag = o.snp_tag;
      }
    }
    // The GO-M, or the WritePull, is due by now and has no response credit until cycle 60
    uint64_t snoop_at = evict ? 55 : 35;
    if (cycle == snoop_at && !snooped) snooped = host.snoop(kSnpInv, line);
    host.edge(in);
  }
  run.errors = chk.errors;
  return run;
}

}  // namespace

void host_link_snoop_checks(int& passes, int& failures) {
  auto expect = [&](bool ok, const char* what) {
    printf("%s  %s\n", ok ? "ok  " : "FAIL", what);
    (ok ? passes : failures)++;
  };
  char text[240];

  // Snoops with the model's own loopback
  SnoopRun clean = snoop_run(21, false, 40000);
  snprintf(text, sizeof text,
           "host link: snoops never pass an earlier response to their line (%llu requests, %llu snoops, %llu held, %llu within two "
           "cycles of a response, %u errors)",
           (unsigned long long)clean.requests, (unsigned long long)clean.snoops, (unsigned long long)clean.held,
           (unsigned long long)clean.close_calls, clean.errors);
  expect(clean.errors == 0 && clean.order_errors == 0 && clean.requests > 1000 && clean.snoops > 1000 && clean.held > 20 &&
             clean.close_calls > 20,
         text);
  if (clean.errors) printf("      last error: %s\n", clean.last.c_str());

  HeldRun go = held_behind_go(0);
  snprintf(text, sizeof text, "host link: a snoop waits for the GO-M that has no credit (GO at %llu, snoop at %llu)",
           (unsigned long long)go.go_cycle, (unsigned long long)go.snoop_cycle);
  expect(go.errors == 0 && go.go_cycle >= 60 && go.snoop_cycle >= go.go_cycle, text);
  HeldRun pull = held_behind_go(1);
  snprintf(text, sizeof text, "host link: a snoop waits for the WritePull that has no credit (WritePull at %llu, snoop at %llu)",
           (unsigned long long)pull.go_cycle, (unsigned long long)pull.snoop_cycle);
  expect(pull.errors == 0 && pull.go_cycle >= 60 && pull.snoop_cycle >= pull.go_cycle, text);

  // RspSFwdM from the device
  SnoopRun sfwdm = snoop_run(21, true, 40000);
  expect(sfwdm.errors > 0 && sfwdm.last.find("RspSFwdM, which this device never sends") != std::string::npos,
         "host link: RspSFwdM from the device is reported");
}
