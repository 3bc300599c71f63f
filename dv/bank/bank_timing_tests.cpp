#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

constexpr unsigned kLineBuffers = 8;  // per bank

struct OfferCounts {
  unsigned high = 0;          // tracker takes
  unsigned high_low = 0;      // beside a stage-5 take
  unsigned high_release = 0;  // beside a release
  unsigned high_tight = 0;    // with two free, the least that allows it
  unsigned low_release = 0;   // stage-5 take beside a release, three or fewer free
};

}  // namespace

// TRACKER TAKES BESIDE STAGE-5 TAKES AND RELEASES
// The buffer offered to the trackers is chosen a cycle ahead. A tracker take
// in the same cycle as a stage-5 take or a release, with few buffers free,
// must still name a free buffer that no other operation holds. The bank's
// own checks compare the offer with the buffers every cycle, and the model
// checks every line that went through a buffer.
bool test_line_buffer_offer(Env& env) {
  start(env);
  env.knobs.watchdog = 8000;
  env.knobs.go_min = 2;
  env.knobs.go_max = 12;
  env.knobs.data_min = 2;
  env.knobs.data_max = 12;
  env.knobs.wdata_min = 1;
  env.knobs.wdata_max = 2;
  env.knobs.hbm_min = 8;
  env.knobs.hbm_max = 24;
  unsigned sets = env.geo_.sets();
  unsigned ports = env.geo_.ports;

  OfferCounts counts;
  env.on_cycle = [&] {
    Vhdc_bank_tb* top = env.top();
    bool high = top->probe_lb_take_high_o;
    bool low = top->probe_lb_take_low_o;
    bool release = top->probe_lb_release_o;
    unsigned free = top->probe_lb_free_count_o;
    if (high) counts.high++;
    if (high && low) counts.high_low++;
    if (high && release) counts.high_release++;
    if (high && free == 2) counts.high_tight++;
    if (low && release && free <= 3) counts.low_release++;
  };

  // Lines to hit, installed first
  std::vector<uint64_t> hits;
  for (unsigned i = 0; i < 24; i++) {
    hits.push_back(env.host_line((3 * i) % sets, 900 + i));
    env.read(hits.back(), i % ports);
  }
  env.drain(kDrain);

  // Partial write hits take buffers at stage 5 while host and device misses
  // take theirs from the trackers
  uint64_t index = 0;
  for (unsigned round = 0; round < 12; round++) {
    for (unsigned i = 0; i < 60; i++, index++) {
      unsigned what = unsigned(env.rng.below(10));
      unsigned port = unsigned(env.rng.below(ports));
      unsigned set = unsigned(env.rng.below(sets));
      if (what < 4) {
        env.write_random(hits[env.rng.below(hits.size())], port, false);
      } else if (what < 6) {
        env.read(env.host_line(set, 2000 + index), port);
      } else if (what < 8) {
        env.write_random(env.host_line(set, 4000 + index), port, env.rng.below(2) == 0);
      } else {
        env.read(env.dev_line(set, 6000 + index, true), port);
      }
    }
    if (!env.drain(kDrain)) break;
  }
  env.on_cycle = nullptr;

  env.chk.info("tracker takes %u: %u beside a stage-5 take, %u beside a release, %u with two free; "
               "%u stage-5 takes beside a release",
               counts.high, counts.high_low, counts.high_release, counts.high_tight, counts.low_release);
  env.chk.check(counts.high_low > 0, "no tracker take came in the cycle of a stage-5 take");
  env.chk.check(counts.high_release > 0, "no tracker take came in the cycle of a release");
  env.chk.check(counts.high_tight > 0, "no tracker take came with only two buffers free");
  env.chk.check(counts.low_release > 0, "no stage-5 take came beside a release with three or fewer free");
  env.chk.check(env.top()->probe_lb_free_count_o == kLineBuffers, "%u line buffers free after the drain, expected %u",
                unsigned(env.top()->probe_lb_free_count_o), kLineBuffers);
  return finish(env);
}
