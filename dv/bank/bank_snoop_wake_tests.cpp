#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

// The 64 cycles from an install to the snoop's last message at the port, less
// the release pulse's lag of up to 4 cycles, 2 cycles of the engine's issue
// and 3 of its response register and the link
constexpr uint64_t kWakeAnswerLimit = 64 - 4 - 2 - 3;
constexpr unsigned kRounds = 12;
constexpr unsigned kBusyCycles = 40;   // port traffic on the set before the install
constexpr unsigned kQueueDepth = 3;    // port operations kept waiting for the bank

int tracker_of(const Env& env, uint64_t line) {
  for (unsigned i = 0; i < env.trackers().size(); i++) {
    const TrackerView& trk = env.trackers()[i];
    if (trk.host_open && trk.host_addr == line) return int(i);
  }
  return -1;
}

bool saw_wait(const Snoop& snp) {
  for (unsigned result : snp.results)
    if (result == kSnrWait) return true;
  return false;
}

bool final_answer(unsigned result) { return result == kSnrAnswer || result == kSnrVictim; }

}  // namespace

// WOKEN SNOOP IN A BUSY SET
// A snoop parks on the tracker of its line, which holds its GO and waits for
// data, while the ports keep the line's set busy with hits, write locks and
// reads that allocate no way. When the data arrives the install wakes the
// snoop. A replay of its set may send it back once, after which its set is
// drained for it, and it must be answered within the bank's share of the 64
// cycles from the install. Half the
// ways hold lines for the hits, so the snoop's line mostly stays in the
// cache, and a victim-buffer answer counts too.
bool test_snoop_wake_busy_set(Env& env) {
  start(env);
  env.knobs.go_min = 2;
  env.knobs.go_max = 10;
  env.knobs.data_min = 2;
  env.knobs.data_max = 10;
  env.knobs.hbm_min = 8;
  env.knobs.hbm_max = 20;
  unsigned sets = env.geo_.sets();
  unsigned ports = env.geo_.ports;
  unsigned set = 25 % sets;
  unsigned resident_lines = env.geo_.ways / 2;

  std::vector<uint64_t> resident;
  for (unsigned i = 0; i < resident_lines; i++) {
    resident.push_back(env.host_line(set, 100 + i));
    env.read(resident.back(), i % ports);
  }
  env.drain(kDrain);

  // Port traffic on the set, kept queued every cycle while busy is set
  bool busy = false;
  uint64_t miss_index = 3000;
  Snoop* snp = nullptr;
  uint64_t wake_cycle = 0;
  uint64_t answer_cycle = 0;
  auto keep_busy = [&] {
    if (snp && !wake_cycle && snp->state == Snoop::kIssue && snp->issues > 0 && saw_wait(*snp))
      wake_cycle = env.now();
    if (snp && wake_cycle && !answer_cycle && !snp->results.empty() && final_answer(snp->results.back()))
      answer_cycle = env.now();
    if (!busy) return;
    while (env.queued() < kQueueDepth) {
      unsigned what = unsigned(env.rng.below(10));
      unsigned port = unsigned(env.rng.below(ports));
      uint64_t hit = resident[env.rng.below(resident.size())];
      if (what < 4) {
        env.write_random(hit, port, env.rng.below(2) == 0);
      } else if (what < 7) {
        env.read(hit, port);
      } else {
        env.read(env.host_line(set, miss_index++), port, false);
      }
    }
  };

  unsigned woken = 0;
  unsigned sent_back = 0;
  uint64_t longest = 0;
  for (unsigned round = 0; round < kRounds; round++) {
    uint64_t line = env.host_line(set, 700 + round);
    unsigned op = round % 3;
    bool write = (round / 3) % 2 == 1;

    // Request with its GO given and its data held back
    env.knobs.go_e_for_shared = 1.0;
    env.pool_fill_hold = true;
    env.go_hold = true;
    if (write)
      env.write_random(line, 0, false);
    else
      env.read(line, 0);
    if (!env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the host request")) break;
    int trk = tracker_of(env, line);
    env.go_hold = false;
    if (!env.run_until([&] { return env.trackers()[trk].go_sent; }, 2000, "the GO")) break;
    env.steps(2);

    // The snoop parks on the tracker, then the ports keep the set busy
    snp = &env.snoop(line, op);
    wake_cycle = 0;
    answer_cycle = 0;
    env.on_cycle = keep_busy;
    if (!env.run_until([&] { return snp->state == Snoop::kParked; }, 500, "the snoop to park")) break;
    busy = true;
    env.steps(kBusyCycles);
    env.pool_fill_hold = false;
    env.run_until([&] { return answer_cycle != 0; }, 4000, "the woken snoop's answer");
    busy = false;
    env.knobs.go_e_for_shared = 0.0;

    if (!env.chk.check(wake_cycle != 0 && answer_cycle != 0, "round %u: %s of line %llx was not woken and answered",
                       round, snp_name(op), (unsigned long long)line))
      break;
    woken++;
    uint64_t wait = answer_cycle - wake_cycle;
    if (wait > longest) longest = wait;
    sent_back += snp->retries;
    env.chk.check(snp->retries <= 1, "round %u: woken %s of line %llx was sent back %u times in a busy set", round,
                  snp_name(op), (unsigned long long)line, snp->retries);
    env.chk.check(wait <= kWakeAnswerLimit, "round %u: woken %s of line %llx answered %llu cycles after its release, "
                  "limit %llu", round, snp_name(op), (unsigned long long)line, (unsigned long long)wait,
                  (unsigned long long)kWakeAnswerLimit);
    env.drain(kDrain);
    env.on_cycle = nullptr;
  }
  env.on_cycle = nullptr;
  env.pool_fill_hold = false;
  env.go_hold = false;

  env.chk.info("%u woken snoops in a busy set, %u sent back, longest release to answer %llu cycles", woken,
               sent_back, (unsigned long long)longest);
  env.chk.check(woken == kRounds, "%u of %u snoops were woken in a busy set", woken, kRounds);
  return finish(env);
}
