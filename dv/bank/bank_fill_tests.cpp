#include <algorithm>
#include <set>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

constexpr unsigned kLineBuffers = 8;    // per bank
constexpr unsigned kKeptTrackers = 2;   // per bank, for host self-snoops
constexpr unsigned kWriteFillBuffers = kLineBuffers - 2;  // most held by write misses waiting for HBM

// HBM reads in flight, all of them or those of the given lines
unsigned hbm_open(const Env& env, const std::set<uint64_t>* lines = nullptr) {
  unsigned open = 0;
  for (const TrackerView& trk : env.trackers())
    if (trk.hbm_busy && (!lines || lines->count(trk.hbm_addr))) open++;
  return open;
}

}  // namespace

// DEVICE-BIAS READ MISSES IN FLIGHT
// A device-bias read miss holds no line buffer while HBM answers, so a bank
// has as many of them in flight as it has trackers for port traffic, and
// host misses find free buffers in the meantime.
bool test_fill_depth(Env& env) {
  start(env);
  env.knobs.watchdog = 8000;
  env.knobs.bias_min = 1;
  env.knobs.bias_max = 4;
  unsigned misses = env.geo_.trackers - kKeptTrackers;
  unsigned sets = env.geo_.sets();
  unsigned ports = env.geo_.ports;
  unsigned open_max = 0;
  env.on_cycle = [&] { open_max = std::max(open_max, hbm_open(env)); };

  // Every miss issued well inside the HBM latency
  for (unsigned round = 0; round < 2; round++) {
    env.knobs.hbm_min = round == 0 ? 400 : 150;
    env.knobs.hbm_max = round == 0 ? 400 : 600;
    open_max = 0;
    for (unsigned i = 0; i < misses; i++) env.read(env.dev_line((7 * i + round) % sets, 100 * round + i, true), i % ports);
    env.drain(kDrain);
    env.chk.check(open_max == misses, "round %u: %u device-bias read misses had at most %u HBM reads in flight",
                  round, misses, open_max);
    env.chk.check(open_max > kLineBuffers, "round %u: device fills in flight (%u) are still capped by the %u line buffers",
                  round, open_max, kLineBuffers);
  }

  // Host-memory misses need line buffers, and get them while the device reads wait
  env.knobs.hbm_min = 3000;
  env.knobs.hbm_max = 3000;
  env.knobs.go_min = 20;
  env.knobs.go_max = 60;
  env.knobs.data_min = 20;
  env.knobs.data_max = 60;
  env.knobs.watchdog = 10000;
  uint64_t issued = env.now();
  unsigned device = misses - 12;
  for (unsigned i = 0; i < device; i++) env.read(env.dev_line((5 * i + 3) % sets, 300 + i, true), i % ports);
  std::vector<Op*> host;
  for (unsigned i = 0; i < 12; i++) host.push_back(&env.read(env.host_line((11 * i + 1) % sets, 300 + i), i % ports));
  env.run_until([&] { return hbm_open(env) == device; }, 2000, "every device read to reach HBM");
  env.run_until([&] { return std::all_of(host.begin(), host.end(), [](const Op* op) { return op->done; }); }, 2000,
                "the host-memory misses beside the device reads");
  env.chk.check(env.now() < issued + env.knobs.hbm_min, "host-memory misses waited for the device reads' HBM data");
  env.chk.check(hbm_open(env) == device, "%u device reads in flight when the host misses were done, expected %u",
                hbm_open(env), device);
  env.drain(kDrain);
  env.on_cycle = nullptr;
  env.chk.info("most device-memory reads in flight: %u", open_max);
  return finish(env);
}

// A READ FILL AHEAD OF THE FILLS OF WRITE MISSES
// HBM answers in issue order here, as the device memory interface returns a
// bank's lines. A read's data waits for a line buffer at the head, with the
// fills of partial write misses that hold buffers queued behind it. The write
// misses must leave a buffer for it, or the bank would hang.
bool test_fill_reserve(Env& env) {
  start(env);
  env.knobs.hbm_in_order = true;
  env.knobs.watchdog = 4000;
  unsigned sets = env.geo_.sets();
  unsigned ports = env.geo_.ports;
  std::set<uint64_t> write_lines;
  unsigned write_open_max = 0;
  env.on_cycle = [&] { write_open_max = std::max(write_open_max, hbm_open(env, &write_lines)); };

  uint64_t index = 0;
  for (unsigned round = 0; round < 6; round++) {
    env.knobs.hbm_min = 200 + 40 * round;
    env.knobs.hbm_max = env.knobs.hbm_min;
    unsigned writes = kLineBuffers + 4 + round;
    unsigned reads_first = 1 + round % 3;
    uint64_t at = env.now() + 2;
    // Reads go out first, then the write misses take buffers and read HBM behind them
    for (unsigned i = 0; i < reads_first; i++, index++)
      env.read(env.dev_line(unsigned(index % sets), index, true), i % ports, true, at + i);
    for (unsigned i = 0; i < writes; i++, index++) {
      uint64_t line = env.dev_line(unsigned((3 * index + 1) % sets), index, true);
      write_lines.insert(line);
      env.write_random(line, i % ports, false, at + 4 + i);
    }
    // A few more reads behind the writes
    for (unsigned i = 0; i < 3; i++, index++)
      env.read(env.dev_line(unsigned((5 * index + 2) % sets), index, true), i % ports, true, at + 30);
    if (!env.drain(kDrain)) break;
  }

  // The same with random latency and a mix of reads, partial writes and host misses
  env.knobs.hbm_min = 100;
  env.knobs.hbm_max = 500;
  env.knobs.hbm_rsp_hold = 0.3;
  for (unsigned i = 0; i < 400; i++, index++) {
    unsigned what = unsigned(env.rng.below(10));
    unsigned set = unsigned(env.rng.below(sets));
    unsigned port = unsigned(env.rng.below(ports));
    if (what < 5) {
      uint64_t line = env.dev_line(set, index, true);
      write_lines.insert(line);
      env.write_random(line, port, false);
    } else if (what < 9) {
      env.read(env.dev_line(set, index, true), port);
    } else {
      env.read(env.host_line(set, 600 + index), port);
    }
    if (i % 50 == 49) env.steps(unsigned(env.rng.range(0, 300)));
  }
  env.drain(kDrain);
  env.on_cycle = nullptr;

  env.chk.check(write_open_max == kWriteFillBuffers,
                "write misses had %u HBM fills in flight at most, expected exactly %u (every line buffer but two)",
                write_open_max, kWriteFillBuffers);
  return finish(env);
}
