#include <algorithm>
#include <string>

#include "hdc_tb.h"

namespace hdc {

// A WOKEN SNOOP IN A BUSY SET
// Port traffic keeps one set of bank 0 busy with writes and fills of host
// memory and device-bias lines. Now and then a port reads a host memory line
// of the same set, and the host sends SnpData of it as soon as the device has
// seen the GO, so that the snoop waits for the install. The host gives D2H
// credits every cycle. The snoop must be answered within 64 cycles of the
// install (HP-T-08's bound).
//
// The install is not seen at the ports, so the bound itself is checked by the
// snoop engine's hp_t_08_wake_bound_a, which counts from the install and stops
// the run when a woken snoop is answered later than 64 cycles after it. The
// test reports the count from the later of the GO and the H2D data of the
// line's request, as the device sees them. The install cannot come before
// either, so that count also holds the time the line waited for its install,
// and it is a figure, not the rule.

namespace {

constexpr unsigned kSnoops = 40;
constexpr uint64_t kBound = 64;
constexpr uint64_t kLimit = 60000;
constexpr unsigned kDevicePage = 52;
constexpr unsigned kOutstanding = 6;  // traffic bursts pushed and not done on each port

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

// Line k of one set of bank 0, in host memory or in device memory
uint64_t host_line(const Env& env, unsigned set, unsigned k) {
  return (kHostBase >> kLineShift) + 0x20000 + uint64_t(k) * env.build.sets() + uint64_t(set) * env.build.banks;
}
uint64_t device_line(const Env& env, unsigned set, unsigned k) {
  uint64_t base = (kDevmemBase >> kLineShift) + uint64_t(kDevicePage) * 64;
  return base - env.build.set_of(base) + uint64_t(k) * env.build.sets() + uint64_t(set) * env.build.banks;
}

struct Watched {
  uint64_t line = 0;
  AxiTxnPtr read;
  bool snooped = false;
  uint64_t t_go = 0, t_data = 0;  // seen by the device
  size_t log_from = 0;
};

}  // namespace

HDC_TEST(snoop_wake_busy_set) {
  const unsigned set = 5;
  env.host.knobs.latency = 2;
  env.host.knobs.jitter = 58;
  env.host.knobs.data_first = 0.0;
  env.host.knobs.gap = 40;
  env.host.knobs.go_e_for_shared = 0.0;
  env.host.knobs.req_credits = env.host.knobs.rsp_credits = env.host.knobs.data_credits = 64;
  env.hbm.knobs.read_latency = 5;
  env.hbm.knobs.write_latency = 5;
  env.hbm.knobs.jitter = 55;
  if (!env.start()) return false;

  // Traffic lines of the snoops' set, more than it has ways
  std::vector<uint64_t> traffic;
  for (unsigned k = 0; k < env.build.ways; k++) {
    traffic.push_back(host_line(env, set, k));
    traffic.push_back(device_line(env, set, k));
  }
  if (!env.chk.check(env.build.set_of(traffic[0]) == env.build.set_of(traffic[1]), "traffic lines of two sets")) return false;

  Watched w;
  env.host.on_response = [&](unsigned rsp, unsigned, uint64_t line) {
    if (line != w.line || rsp > kGoM || w.t_go) return;
    w.t_go = env.cycle();
    w.snooped = env.host.snoop(kSnpData, line);
  };
  env.host.on_data = [&](unsigned, uint64_t line) {
    if (line == w.line && !w.t_data) w.t_data = env.cycle();
  };

  struct Result {
    uint64_t line, from, last, count;
  };
  std::vector<Result> results;
  std::vector<std::vector<AxiTxnPtr>> open(kPorts);  // traffic pushed and not done, by port
  unsigned skipped = 0, not_sent = 0, next = 0;
  uint64_t start = env.cycle(), quiet_until = env.cycle() + 300;
  while (results.size() < kSnoops && !env.chk.stop()) {
    if (env.cycle() - start > kLimit) {
      env.chk.error("only %zu snoops measured in %llu cycles", results.size(), (unsigned long long)kLimit);
      break;
    }
    for (unsigned p = 0; p < kPorts; p++) {
      std::vector<AxiTxnPtr>& mine = open[p];
      mine.erase(std::remove_if(mine.begin(), mine.end(), [](const AxiTxnPtr& t) { return t->done; }), mine.end());
      if (mine.size() < kOutstanding) mine.push_back(env.random_burst(p, env.rng.chance(0.5), traffic, 0.0));
    }

    // One watched read at a time, after the traffic has filled the set
    if (!w.read && env.cycle() >= quiet_until) {
      w = Watched();
      w.line = host_line(env, set, 64 + next++);
      w.log_from = env.host.snoop_log.size();
      w.read = env.read(next % kPorts, 0, w.line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
    }
    env.step();
    if (!w.read) continue;

    const SnoopRecord* r = nullptr;
    for (size_t i = w.log_from; i < env.host.snoop_log.size(); i++)
      if (env.host.snoop_log[i].line == w.line) r = &env.host.snoop_log[i];
    bool answered = !w.snooped || r;
    if (!answered || !w.read->done) continue;

    if (!w.snooped) {
      not_sent++;
    } else if (r->t_sent >= w.t_data) {
      // The data was there before the snoop, so it did not wait for the install
      skipped++;
    } else {
      uint64_t from = std::max(w.t_go, w.t_data);
      uint64_t last = std::max(r->t_response, r->has_data ? r->t_data : 0);
      results.push_back({w.line, from, last, last - from});
      env.chk.info("SnpData of line 0x%llx, sent at %llu, answered %s at %llu, %llu cycles after the line's data at %llu",
                   (unsigned long long)w.line, (unsigned long long)r->t_sent, d2h_rsp_name(r->rsp), (unsigned long long)last,
                   (unsigned long long)(last - from), (unsigned long long)from);
      env.chk.debug("SnpData of line 0x%llx sent at %llu, GO at %llu, data at %llu, answered %s at %llu", (unsigned long long)w.line,
                    (unsigned long long)r->t_sent, (unsigned long long)w.t_go, (unsigned long long)w.t_data, d2h_rsp_name(r->rsp),
                    (unsigned long long)last);
    }
    w.read = nullptr;
    quiet_until = env.cycle() + env.rng.below(60);
  }
  env.host.on_response = nullptr;
  env.host.on_data = nullptr;

  unsigned over = 0;
  const Result* worst = nullptr;
  for (const Result& r : results) {
    over += r.count > kBound;
    if (!worst || r.count > worst->count) worst = &r;
  }
  env.chk.info("%zu woken snoops measured, %u answered before the data arrived, %u not sent", results.size(), skipped, not_sent);
  env.chk.check(results.size() >= kSnoops, "%zu woken snoops measured, %u needed", results.size(), kSnoops);
  if (worst) {
    env.print_figure("woken snoop, busy set, worst from the data", double(worst->count), "cycles", "reported");
    env.chk.info("%u of %zu woken snoops answered more than %llu cycles after their line's data, worst SnpData of line 0x%llx: data at "
                 "%llu, last message at %llu",
                 over, results.size(), (unsigned long long)kBound, (unsigned long long)worst->line, (unsigned long long)worst->from,
                 (unsigned long long)worst->last);
  }
  return !env.chk.stop() && env.drain();
}

}  // namespace hdc
