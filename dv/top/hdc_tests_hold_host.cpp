#include <algorithm>
#include <string>

#include "hdc_tb.h"

namespace hdc {

// A HOST THAT HOLDS ITS ANSWERS WHILE ITS HOST MEMORY ACCESSES ARE OPEN
// The host sends no H2D response or data while any of its host memory port
// accesses is open, as a link controller with ordered queues may. A cached
// device-bias line X of bank 0 takes a full host write, and port read misses
// of host memory lines fill every port tracker of bank 0 with requests that
// wait for the host. A full port write of X and three port reads of X follow,
// and three host reads of X after them. Every host access must complete while
// the host holds its answers, and every port request once it answers
// (BI-E-10). The reference model checks every read.

namespace {

constexpr unsigned kMisses = 40;
constexpr unsigned kDevicePage = 48;
constexpr uint64_t kMissBase = 0x10000;  // host memory lines of the misses, from the host base
// Cycles without a handshake that count as a hang. The longest quiet stretch of the traffic is a host
// answer (under 100 cycles) or an HBM access (under 100 cycles).
constexpr uint64_t kWatchdog = 2000;
// HBM write latencies of the two forms, and of the sweep
constexpr unsigned kFirstLatency = 12, kLastLatency = 28, kSweepLatency = 24;

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

// Lines of bank 0, one set apart
uint64_t device_line(const Env& env, unsigned n) {
  return (kDevmemBase >> kLineShift) + kDevicePage * 64 + uint64_t(n) * env.build.banks;
}
uint64_t miss_line(const Env& env, unsigned round, unsigned n) {
  return (kHostBase >> kLineShift) + kMissBase + uint64_t(round) * 0x1000 + uint64_t(n) * env.build.banks;
}

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0.0, true);
}

// Everything one run of the traffic put in flight, with the cycle it was pushed at
struct Traffic {
  uint64_t start = 0;
  std::vector<std::pair<AxiTxnPtr, std::string>> port;
  std::vector<std::pair<HmAccessPtr, std::string>> host;

  bool done() const {
    for (auto& [t, what] : port)
      if (!t->done) return false;
    for (auto& [a, what] : host)
      if (!a->done) return false;
    return true;
  }
  std::vector<std::string> open() const {
    std::vector<std::string> names;
    for (auto& [a, what] : host)
      if (!a->done) names.push_back(what + (a->accepted ? " (accepted)" : " (not accepted)"));
    for (auto& [t, what] : port)
      if (!t->done) names.push_back(what + (t->addressed ? " (addressed)" : " (not addressed)"));
    return names;
  }
};

std::string at(const char* what, uint64_t line, uint64_t offset) {
  char text[160];
  snprintf(text, sizeof text, "%s of line 0x%llx pushed at cycle %llu", what, (unsigned long long)line, (unsigned long long)offset);
  return text;
}

void setup(Env& env) {
  env.hold_writes_behind_host_writes = false;
  env.host.knobs.latency = 40;
  env.host.knobs.jitter = 0;
  env.host.knobs.data_first = 0.0;
  env.watchdog = kWatchdog;
  env.watchdog_stops = false;
  env.hbm.knobs.read_latency = 30;
  env.hbm.knobs.jitter = 0;
}

// Steps until the traffic is done or the watchdog fires
bool run_traffic(Env& env, const Traffic& traffic) {
  env.watchdog_fired = false;
  while (!traffic.done() && !env.watchdog_fired && !env.chk.stop()) env.step();
  return traffic.done();
}

// A hang is let go by answering the host's requests again, so that the run can go on from a quiet point
bool recover(Env& env, const Traffic& traffic) {
  env.host.knobs.hold_for_host_accesses = false;
  env.watchdog_fired = false;
  while (!traffic.done() && !env.watchdog_fired && !env.chk.stop()) env.step();
  env.chk.check(traffic.done(), "the traffic did not complete once the host answered again, the run cannot go on");
  if (traffic.done())
    env.chk.info("traffic complete at cycle %llu of the run once the host answered again",
                 (unsigned long long)(env.cycle() - traffic.start));
  return traffic.done() && env.quiesce();
}

// FIRST FORM
// The port write comes write_delay cycles after the host write, and the host
// reads read_delay cycles after the port write. Returns false where the run
// cannot go on, and sets hung where the watchdog fired.
bool run_form(Env& env, unsigned round, unsigned write_delay, unsigned read_delay, bool& hung) {
  hung = false;
  uint64_t x = device_line(env, 0);
  read_line(env, x, kPorts - 1, 0);
  if (!env.quiesce()) return false;

  env.host.knobs.hold_for_host_accesses = true;
  Traffic traffic;
  traffic.start = env.cycle();
  auto offset = [&] { return env.cycle() - traffic.start; };
  traffic.host.push_back({env.hm.write(x, env.rng.line(), kFullMask, false), at("host write", x, 0)});
  for (unsigned n = 0; n < kMisses; n++) {
    uint64_t line = miss_line(env, round, n);
    traffic.port.push_back({read_line(env, line, n % kPorts, (n / kPorts) % 15), at("port read miss", line, 0)});
  }
  auto push_port = [&] {
    traffic.port.push_back({write_line(env, x, 0, 15), at("port write", x, offset())});
    for (unsigned n = 0; n < 3; n++) traffic.port.push_back({read_line(env, x, 0, 15), at("port read", x, offset())});
  };
  auto push_host = [&] {
    for (unsigned n = 0; n < 3; n++) traffic.host.push_back({env.hm.read(x), at("host read", x, offset())});
  };
  env.cycles(write_delay);
  push_port();
  env.cycles(read_delay);
  push_host();

  if (run_traffic(env, traffic)) {
    env.host.knobs.hold_for_host_accesses = false;
    return env.quiesce();
  }
  if (env.chk.stop()) return false;
  hung = true;
  env.chk.info("HBM write latency %u, run started at cycle %llu: hung, the host write %s", env.hbm.knobs.write_latency,
               (unsigned long long)traffic.start, traffic.host[0].first->done ? "completed" : "did not complete");
  for (const std::string& name : traffic.open())
    env.chk.info("write at %u, host reads at %u: %s never completed", write_delay, write_delay + read_delay, name.c_str());
  return recover(env, traffic);
}

// One form over a range of HBM write latencies, each run from reset with the
// cache flushed empty, so that every run starts from one state. The latency
// moves the end of the host write's lock against the port write.
bool one_form(Env& env, unsigned write_delay, unsigned read_delay) {
  setup(env);
  if (!env.start()) return false;
  std::string hangs;
  unsigned hung_runs = 0, runs = 0, latencies = 0;
  for (unsigned latency = kFirstLatency; latency <= kLastLatency; latency += 2) {
    latencies++;
    env.hbm.knobs.write_latency = latency;
    bool hung = false;
    bool ok = run_form(env, 0, write_delay, read_delay, hung);
    runs++;
    if (hung) {
      hung_runs++;
      hangs += " " + std::to_string(latency);
    }
    if (!ok || !env.drain_by_flush() || !env.start()) break;
  }
  env.chk.info("H2D answers held for open host memory accesses in %llu cycles", (unsigned long long)env.host.host_hold_cycles);
  env.chk.check(runs == latencies, "the runs ended after %u of %u HBM write latencies", runs, latencies);
  env.chk.check(hung_runs == 0,
                "host write at cycle 0, port write at %u, host reads at %u: %u of %u runs hung while the host held its answers, "
                "HBM write latencies%s",
                write_delay, write_delay + read_delay, hung_runs, runs, hangs.c_str());
  return !env.chk.stop() && env.drain();
}

}  // namespace

HDC_TEST(hold_host_write_at_12) { return one_form(env, 12, 0); }

HDC_TEST(hold_host_write_at_18) { return one_form(env, 18, 12); }

// SWEEP OF THE TWO DELAYS
// The port write 6 to 30 cycles after the host write in steps of 2, and the
// host reads 0, 6 or 12 cycles after the port write: 39 pairs at one HBM
// write latency, each from reset with the cache flushed empty.

HDC_TEST(hold_host_sweep) {
  setup(env);
  env.hbm.knobs.write_latency = kSweepLatency;
  if (!env.start()) return false;
  std::vector<std::pair<unsigned, unsigned>> pairs;
  for (unsigned write_delay = 6; write_delay <= 30; write_delay += 2)
    for (unsigned read_delay : {0u, 6u, 12u}) pairs.push_back({write_delay, read_delay});

  // Every pair may take one watchdog error
  env.chk.max_errors += unsigned(pairs.size());
  std::string hangs;
  unsigned hung_pairs = 0, run = 0;
  for (auto [write_delay, read_delay] : pairs) {
    bool hung = false;
    bool ok = run_form(env, 0, write_delay, read_delay, hung);
    run++;
    if (hung) {
      hung_pairs++;
      hangs += " (" + std::to_string(write_delay) + ", " + std::to_string(write_delay + read_delay) + ")";
    }
    if (!ok || !env.drain_by_flush() || !env.start()) break;
  }
  env.chk.info("%u of %zu pairs run, %u hung", run, pairs.size(), hung_pairs);
  env.chk.check(run == pairs.size(), "the sweep ended after %u of %zu pairs", run, pairs.size());
  env.chk.check(hung_pairs == 0, "%u of %u pairs (port write, host reads) hung while the host held its answers:%s", hung_pairs, run,
                hangs.c_str());
  return !env.chk.stop() && env.drain();
}


// RANDOM FORM
// Three device-bias lines of bank 0 take random port bursts and random host
// reads and writes, beside port read misses of host memory lines of bank 0
// that keep its trackers waiting for the host, which holds its answers while
// its host memory accesses are open. The host accesses come in bursts, so
// that the host also answers. Everything must complete.

HDC_TEST(hold_host_random) {
  env.host.knobs.latency = 40;
  env.host.knobs.jitter = 40;
  env.host.knobs.hold_for_host_accesses = true;
  env.hold_writes_behind_host_writes = false;
  env.watchdog = kWatchdog;
  if (!env.start()) return false;

  std::vector<uint64_t> devices;
  for (unsigned n = 0; n < 3; n++) devices.push_back(device_line(env, n));
  Traffic traffic;
  traffic.start = env.cycle();
  std::vector<std::vector<AxiTxnPtr>> open(kPorts);
  unsigned round = 0, next_miss = 0, host_reads = 0, host_writes = 0;
  const uint64_t end = env.cycle() + 6000;
  while (env.cycle() < end && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts; p++) {
      std::vector<AxiTxnPtr>& mine = open[p];
      mine.erase(std::remove_if(mine.begin(), mine.end(), [](const AxiTxnPtr& t) { return t->done; }), mine.end());
      if (mine.size() >= 8 || !env.rng.chance(0.3)) continue;
      uint64_t offset = env.cycle() - traffic.start;
      if (env.rng.chance(0.5)) {
        uint64_t line = miss_line(env, round, next_miss++ % 128);
        if (next_miss % 128 == 0) round++;
        mine.push_back(read_line(env, line, p, unsigned(env.rng.below(16))));
        traffic.port.push_back({mine.back(), at("port read miss", line, offset)});
      } else {
        bool write = env.rng.chance(0.5);
        mine.push_back(env.random_burst(p, write, devices, 0.0));
        traffic.port.push_back({mine.back(), at(write ? "port write" : "port read", mine.back()->addr >> kLineShift, offset)});
      }
    }
    // Host accesses in the first 60 cycles of every 300, so that the host also answers
    bool host_window = (env.cycle() - traffic.start) % 300 < 60;
    if (host_window && env.hm.reads_outstanding() + env.hm.writes_outstanding() < 4 && env.rng.chance(0.15)) {
      uint64_t line = devices[env.rng.below(devices.size())];
      uint64_t offset = env.cycle() - traffic.start;
      if (env.rng.chance(0.5) && env.host.may_access(line)) {
        traffic.host.push_back({env.hm.write(line, env.rng.line(), env.rng.chance(0.5) ? kFullMask : env.rng.next(), false),
                                at("host write", line, offset)});
        host_writes++;
      } else if (env.host_read_allowed(line)) {
        traffic.host.push_back({env.hm.read(line), at("host read", line, offset)});
        host_reads++;
      }
    }
    env.step();
  }
  bool done = env.wait_for([&] { return traffic.done(); }, 40000, "every port request and host access");
  if (!done)
    for (const std::string& name : traffic.open()) env.chk.info("%s never completed", name.c_str());
  env.chk.info("%zu port requests, %u host reads and %u host writes, H2D answers held in %llu cycles", traffic.port.size(), host_reads,
               host_writes, (unsigned long long)env.host.host_hold_cycles);
  env.chk.check(host_reads + host_writes >= 20, "only %u host accesses issued", host_reads + host_writes);
  env.host.knobs.hold_for_host_accesses = false;
  return done && !env.chk.stop() && env.drain();
}

}  // namespace hdc
