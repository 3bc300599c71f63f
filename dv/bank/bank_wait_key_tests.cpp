#include <algorithm>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

constexpr unsigned kLock = 150;         // cycles a host write holds its lock after its answer
constexpr uint64_t kAnswerLimit = 3000;  // cycles the host reads get while every GO is held

struct KeyCounts {
  unsigned stale = 0;  // port requests at stage 5 whose looked-up tracker has let the line go
  unsigned again = 0;  // cycles with a parked entry whose tracker let go and holds another line
};

struct Round {
  int lead = 0;        // cycles the port write of the line comes ahead of the unlock
  int snoop_at = -1;   // cycle of two snoops of other lines after the unlock, or none
};

bool all_done(const std::vector<Op*>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const Op* op) { return op->done; });
}

// One round of the hang. A device-bias line is cached, and a host write of it
// takes a lock on the lowest tracker. Host-memory misses then take every other
// port tracker, and their GOs are held, as a host with ordered queues may hold
// them while its own host memory accesses are open. A port write of the line
// comes before the unlock, and port misses of other lines follow it one a
// cycle until a few cycles after the unlock, so that one of them takes the
// freed tracker as soon as port traffic may. Three port reads and three host
// reads of the line come last. The host reads must answer while the GOs are
// held (BI-E-10), and the model checks every answer afterwards.
bool run_round(Env& env, unsigned round, const Round& setup, uint64_t& index, KeyCounts& counts, unsigned& answered) {
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  const unsigned port_trackers = env.geo_.trackers - env.geo_.kept_trackers;
  unsigned set = (7 * round + 3) % sets;
  uint64_t line = env.dev_line(set, 3000 + round, true);
  auto other_set = [&](unsigned i) { return (set + 1 + i % (sets - 1)) % sets; };
  env.read(line, 0);
  if (!env.drain(kDrain)) return false;

  // Host write: the lock takes the lowest free tracker
  env.ss_unlock_min = env.ss_unlock_max = kLock;
  env.go_hold = true;
  SelfSnoop& host_write = env.self_snoop(line, true, env.rng.line(), hdc::kFullMask);
  if (!env.run_until([&] { return host_write.unlock_at != 0; }, 2000, "the host write's answer")) return false;
  env.ss_unlock_min = 4;
  env.ss_unlock_max = 12;
  uint64_t unlock = host_write.unlock_at;

  // The other port trackers
  std::vector<Op*> misses;
  for (unsigned i = 0; i + 1 < port_trackers; i++, index++)
    misses.push_back(&env.read(env.host_line(other_set(i), 5000 + index), i % ports));
  if (!env.run_until([&] { return env.queued() == 0; }, kLock - 20, "the tracker-holding misses to be taken"))
    return false;

  // The port write of the line, the stream of misses, the port reads
  std::vector<Op*> ops;
  uint64_t at = uint64_t(int64_t(unlock) - setup.lead);
  ops.push_back(&env.write(line, 1, env.rng.line(), hdc::kFullMask, false, at));
  uint64_t from = std::max(at + 1, unlock - 3);
  for (uint64_t cycle = from; cycle <= unlock + 4; cycle++, index++)
    misses.push_back(&env.read(env.host_line(other_set(unsigned(index)), 5000 + index), unsigned(cycle % ports), true,
                               cycle));
  for (unsigned i = 0; i < 3; i++) ops.push_back(&env.read(line, 2 + i, true, unlock + 5));
  std::vector<SelfSnoop*> host_reads;
  for (unsigned i = 0; i < 3; i++) host_reads.push_back(&env.self_snoop(line, false, env.rng.line(), hdc::kFullMask));
  if (setup.snoop_at >= 0) {
    for (unsigned i = 0; i < 2; i++, index++)
      env.snoop(env.host_line(other_set(unsigned(index)), 5000 + index), kSnpData, unlock + uint64_t(setup.snoop_at));
  }

  Vhdc_bank_tb* top = env.top();
  env.on_cycle = [&counts, top] {
    counts.stale += top->probe_key_stale_lookup_o ? 1 : 0;
    counts.again += top->probe_key_taken_again_o ? 1 : 0;
  };
  if (!env.run_until([&] { return host_write.state == SelfSnoop::kDone; }, kLock + 2000, "the host write's unlock"))
    return false;
  uint64_t unlocked = env.now();
  bool done = env.run_until(
      [&] {
        return std::all_of(host_reads.begin(), host_reads.end(),
                           [](const SelfSnoop* ss) { return ss->state == SelfSnoop::kDone; });
      },
      kAnswerLimit, "the host reads while every GO is held");
  env.chk.check(done, "round %u (lead %d, snoops at %d): the host reads of line %llx did not complete in %llu cycles "
                "after the unlock at %llu while the GOs were held",
                round, setup.lead, setup.snoop_at, (unsigned long long)line, (unsigned long long)kAnswerLimit,
                (unsigned long long)unlocked);
  answered += done ? 1 : 0;
  env.chk.check(std::none_of(misses.begin(), misses.end(), [](const Op* op) { return op->done; }),
                "round %u: a host-memory miss finished while its GO was held", round);

  env.go_hold = false;
  bool drained = env.drain(kDrain);
  env.on_cycle = nullptr;
  env.chk.check(all_done(ops), "round %u: a port request of the line did not complete", round);
  return drained;
}

bool sweep(Env& env, const std::vector<Round>& rounds, const char* form, bool need_stale) {
  start(env);
  env.knobs.watchdog = 20000;
  env.knobs.go_min = 4;
  env.knobs.go_max = 20;
  uint64_t index = 0;
  KeyCounts counts;
  unsigned answered = 0, round = 0;
  for (const Round& setup : rounds) {
    if (!run_round(env, round, setup, index, counts, answered)) break;
    round++;
  }
  env.chk.info("%s: %u of %zu rounds answered the host reads while the GOs were held; %u stale lookups at stage 5, "
               "%u cycles with a let-go tracker taken for another line under a waiting entry",
               form, answered, rounds.size(), counts.stale, counts.again);
  if (need_stale)
    env.chk.check(counts.stale > 0, "%s: no port request reached stage 5 after its looked-up tracker let go", form);
  else
    env.chk.check(counts.again > 0, "%s: no waiting entry saw its tracker let go and taken for another line", form);
  return finish(env);
}

}  // namespace

// A LOCK RELEASED BETWEEN A PORT WRITE'S LOOKUP AND ITS PARK
// The port write of the line comes a few cycles before the host write's
// unlock, swept so that the unlock lands between its stage-3 lookup and its
// stage-5 park, and just after the park. A miss of another line right behind
// it takes the freed tracker and waits for GO.
bool test_wait_key_lookup(Env& env) {
  std::vector<Round> rounds;
  for (int lead = 10; lead >= -2; lead--) rounds.push_back({lead, -1});
  return sweep(env, rounds, "lookup", true);
}

// AN AWAKE ENTRY WHOSE TRACKER IS TAKEN AGAIN BEFORE ITS OFFER
// The port write parks on the live lock well before the unlock. When the lock
// goes, the write wakes, and two snoops of other lines, which go ahead of
// wait-buffer releases, are swept over the cycles of its first offers, while
// a miss of another line takes the freed tracker and waits for GO.
bool test_wait_key_offer(Env& env) {
  std::vector<Round> rounds;
  for (int snoop_at = 0; snoop_at <= 6; snoop_at++) rounds.push_back({40, snoop_at});
  return sweep(env, rounds, "offer", false);
}
