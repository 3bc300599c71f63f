#include <cstdio>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

constexpr unsigned kGranuleBits = 72;

}  // namespace

// YOUNGER OPERATIONS OF A LINE WITH AN UNCORRECTABLE GRANULE
// A read finds two flipped bits in one granule of a dirty or clean line, and a
// read, a write and a snoop of the line follow it 1 to 6 cycles apart, while
// the error flags of the read are a cycle late. The model marks a dirty line
// poisoned and checks every answer.
bool test_review2_error_younger(Env& env) {
  start(env);
  std::string ram = data_ram(env);
  if (ram.empty()) return finish(env);
  const unsigned ports = env.geo_.ports;
  env.knobs.go_e_for_shared = 1.0;
  env.knobs.go_m_for_own = 1.0;
  unsigned round = 0;
  for (bool dirty : {true, false}) {
    for (unsigned gap = 1; gap <= 6; gap++, round++) {
      uint64_t line = env.host_line(20 + round % 32, 900 + round);
      if (dirty) env.write(line, 0, env.rng.line(), hdc::kFullMask);
      else env.read(line, 0);
      if (!env.drain(kDrain)) return finish(env);
      int row = data_row(env, ram, line);
      if (row < 0) return finish(env);
      unsigned granule = unsigned(env.rng.below(8));
      env.flip(ram.c_str(), row, int(granule * kGranuleBits + 3));
      env.flip(ram.c_str(), row, int(granule * kGranuleBits + 29));
      env.steps(2);
      if (dirty) env.model->mark_poisoned(line);

      uint64_t at = env.now() + 2;
      env.read(line, 0, true, at);
      env.read(line, 1 % ports, true, at + 1);
      env.write_random(line, 2 % ports, gap % 2 == 0, at + gap);
      env.snoop(line, gap % 2 ? kSnpData : kSnpCur, at + gap + 1);
      env.read(line, 3 % ports, true, at + gap + 2);
      if (!env.drain(kDrain)) break;
    }
  }
  return finish(env);
}

// A FULL WAIT BUFFER WITH FREES AND REUSE
// Writes and reads of three device-bias lines of one set stream from every port with slow
// fills, so the wait buffer fills, while self-snoops of the lines come at
// every offset. Entries freed at stage 5 are taken again within a cycle or
// two. The model checks the order of every line and the flushed memory.
bool test_review2_wait_reuse(Env& env) {
  start(env);
  env.knobs.hbm_min = 40;
  env.knobs.hbm_max = 80;
  env.knobs.go_min = 20;
  env.knobs.go_max = 60;
  env.knobs.watchdog = 20000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  unsigned set = 17 % sets;
  for (unsigned round = 0; round < 6; round++) {
    std::vector<uint64_t> lines;
    for (unsigned i = 0; i < 3; i++) lines.push_back(env.dev_line(set, 1000 + 8 * round + i, true));
    uint64_t at = env.now() + 2;
    for (unsigned i = 0; i < 40; i++) {
      uint64_t line = lines[env.rng.below(lines.size())];
      unsigned port = unsigned(env.rng.below(ports));
      if (env.rng.below(2)) env.read(line, port, true, at + i / 2);
      else env.write_random(line, port, env.rng.below(2) == 0, at + i / 2);
      if (i % 5 == round % 5)
        env.self_snoop(lines[i % 3], env.rng.below(2) == 0, env.rng.line(), hdc::kFullMask, false, at + i / 2 + round);
    }
    if (!env.drain(kDrain)) break;
  }
  return finish(env);
}

// THE LAST FREE LINE BUFFER
// Partial write misses to many sets hold line buffers while their fills are
// slow, and snoops and reads of their lines take the rest, so trackers and
// stage 5 take the last buffers in one cycle and release them beside takes.
bool test_review2_line_buffer_last(Env& env) {
  start(env);
  env.knobs.hbm_min = 60;
  env.knobs.hbm_max = 120;
  env.knobs.go_min = 30;
  env.knobs.go_max = 90;
  env.knobs.data_min = 20;
  env.knobs.data_max = 60;
  env.knobs.watchdog = 20000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  unsigned both = 0, take_release = 0, low = 0;
  env.on_cycle = [&] {
    Vhdc_bank_tb* top = env.top();
    bool take_low = top->probe_lb_take_low_o, take_high = top->probe_lb_take_high_o;
    if (take_low && take_high) both++;
    if ((take_low || take_high) && top->probe_lb_release_o) take_release++;
    if ((take_low || take_high) && top->probe_lb_free_count_o <= 2) low++;
  };
  for (unsigned round = 0; round < 4; round++) {
    std::vector<uint64_t> lines;
    uint64_t at = env.now() + 2;
    for (unsigned i = 0; i < 24; i++) {
      uint64_t line = (i % 3 == 0) ? env.dev_line((3 * i + round) % sets, 1200 + 32 * round + i, i % 2 == 0)
                                   : env.host_line((3 * i + round) % sets, 1200 + 32 * round + i);
      lines.push_back(line);
      env.write_random(line, i % ports, false, at + i / 3);
    }
    for (unsigned i = 0; i < 24; i++) {
      uint64_t line = lines[env.rng.below(lines.size())];
      if (i % 4 == 0) env.snoop(line, kSnpData, at + 4 + i);
      else env.read(line, i % ports, true, at + 4 + i);
    }
    if (!env.drain(kDrain)) break;
  }
  env.on_cycle = nullptr;
  env.chk.info("line buffers: %u cycles with two takes, %u with a take and a release, %u takes with two or fewer free",
               both, take_release, low);
  env.chk.check(take_release > 0, "no take came beside a release");
  env.chk.check(low > 0, "no take came with two or fewer buffers free");
  return finish(env);
}
