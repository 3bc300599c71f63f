#include <algorithm>
#include <cstdio>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

unsigned busy_trackers(const Env& env) {
  unsigned busy = 0;
  for (const TrackerView& trk : env.trackers()) busy += trk.host_open ? 1 : 0;
  return busy;
}

bool all_done(const std::vector<Op*>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const Op* op) { return op->done; });
}

}  // namespace

// A SELF-SNOOP BEHIND A REQUEST THAT WAITS FOR A WAY OF ITS SET
// Every way of one set is reserved by a host-memory read miss whose GO the
// host holds, while most port trackers stay free. A device read of a
// device-bias line in that set parks for a way (a tracker of another line of
// the set), and a host self-snoop of the line follows. The host may hold its
// GOs until its own access completes, so the self-snoop must answer while
// they are held (BI-E-10, last sentence).
bool test_hold_set_full(Env& env) {
  start(env);
  fixed_timing(env, 200, 60);
  env.knobs.watchdog = 20000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  uint64_t index = 0;
  unsigned answered = 0, runs = 0;

  for (unsigned write = 0; write < 2; write++) {
    unsigned set = unsigned((9 * write + 5) % sets);
    env.go_hold = true;
    for (unsigned i = 0; i < ways; i++, index++) env.read(env.host_line(set, 7000 + index), i % ports);
    if (!env.run_until([&] { return env.queued() == 0; }, 5000, "the way-holding misses to be taken")) return false;
    env.steps(100);
    env.chk.info("round %u: %u trackers wait for GO, all %u ways of set %u reserved", write, busy_trackers(env), ways, set);

    uint64_t line = env.dev_line(set, 200 + write, true);
    index++;
    std::vector<Op*> ops;
    ops.push_back(&env.read(line, 0));
    env.steps(40);
    SelfSnoop& snoop = env.self_snoop(line, write == 1, env.rng.line(), hdc::kFullMask);
    uint64_t sent = env.now();
    bool answered_now = env.run_until([&] { return snoop.rsp_cycle != 0; }, 4000,
                                      "the self-snoop while the ways of its set are held");
    env.chk.check(answered_now, "round %u (%s): the self-snoop sent at cycle %llu did not answer in 4000 cycles while the GOs of the set were held",
                  write, write ? "write" : "read", (unsigned long long)sent);
    answered += answered_now ? 1 : 0;
    runs++;

    env.go_hold = false;
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops) && snoop.state == SelfSnoop::kDone, "round %u: the parked read or the self-snoop did not complete",
                  write);
    env.chk.info("round %u: self-snoop answered at %llu, %llu cycles after it was sent", write,
                 (unsigned long long)snoop.rsp_cycle, (unsigned long long)(snoop.rsp_cycle - sent));
  }
  env.chk.info("%u of %u self-snoops answered while the GOs were held", answered, runs);
  return finish(env);
}

// A SELF-SNOOP BEHIND A REQUEST THAT WAITS FOR A CLEAN-EVICT NOTICE ENTRY
// Every notice entry of the victim buffer holds a CleanEvict whose GO-I the
// host holds back (modelled by a long retire delay). A device read of a
// device-bias line misses in a set full of E host lines, so its victim needs
// a notice entry, and it parks for the grant. A host self-snoop of the line
// follows and must answer while the notices are held (BI-E-10).
bool test_hold_notice_full(Env& env) {
  start(env);
  fixed_timing(env, 200, 60);
  env.knobs.watchdog = 20000;
  env.knobs.go_e_for_shared = 1.0;
  env.knobs.retire_min = env.knobs.retire_max = 20;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  unsigned answered = 0, runs = 0;
  uint64_t index = 0;

  for (unsigned write = 0; write < 2; write++) {
    unsigned set = unsigned((11 * write + 3) % sets);
    env.knobs.retire_min = env.knobs.retire_max = 20;
    for (unsigned i = 0; i < ways; i++, index++) env.read(env.host_line(set, 8000 + index), i % ports);
    if (!env.drain(kDrain)) return false;

    // The next misses evict E host lines, and their notices stay
    env.knobs.retire_min = env.knobs.retire_max = 8000;
    for (unsigned i = 0; i < env.geo_.clean_notices; i++, index++) env.read(env.host_line(set, 8000 + index), i % ports);
    if (!env.run_until([&] { return env.queued() == 0; }, 5000, "the evicting misses to be taken")) return false;
    env.steps(200);

    uint64_t line = env.dev_line(set, 100 + write, true);
    index++;
    std::vector<Op*> ops;
    ops.push_back(&env.read(line, 0));
    env.steps(40);
    SelfSnoop& snoop = env.self_snoop(line, write == 1, env.rng.line(), hdc::kFullMask);
    uint64_t sent = env.now();
    bool answered_now = env.run_until([&] { return snoop.rsp_cycle != 0; }, 3000,
                                      "the self-snoop while the notice entries are held");
    env.chk.check(answered_now, "round %u (%s): the self-snoop sent at cycle %llu did not answer in 3000 cycles while the notices were held",
                  write, write ? "write" : "read", (unsigned long long)sent);
    answered += answered_now ? 1 : 0;
    runs++;

    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops) && snoop.state == SelfSnoop::kDone, "round %u: the parked read or the self-snoop did not complete",
                  write);
    env.chk.info("round %u: self-snoop answered at %llu, %llu cycles after it was sent", write,
                 (unsigned long long)snoop.rsp_cycle, (unsigned long long)(snoop.rsp_cycle - sent));
  }
  env.chk.info("%u of %u self-snoops answered while the notices were held", answered, runs);
  env.knobs.retire_min = env.knobs.retire_max = 20;
  return finish(env);
}

// A SELF-SNOOP BEHIND A REQUEST THAT WAITS FOR A DIRTY VICTIM ENTRY
// As above with the dirty side of the victim buffer: every dirty entry holds
// a DirtyEvict of a host line whose write-pull the host holds back (a long
// retire delay), the set is full of M host lines, and a device read of a
// device-bias line of the set parks for a dirty grant.
bool test_hold_dirty_full(Env& env) {
  start(env);
  fixed_timing(env, 200, 60);
  env.knobs.watchdog = 20000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  unsigned answered = 0, runs = 0;
  uint64_t index = 0;

  for (unsigned write = 0; write < 2; write++) {
    unsigned set = unsigned((13 * write + 6) % sets);
    env.knobs.retire_min = env.knobs.retire_max = 20;
    for (unsigned i = 0; i < ways; i++, index++) env.write_random(env.host_line(set, 9000 + index), i % ports, true);
    if (!env.drain(kDrain)) return false;

    env.knobs.retire_min = env.knobs.retire_max = 8000;
    for (unsigned i = 0; i < env.geo_.dirty_victims; i++, index++)
      env.write_random(env.host_line(set, 9000 + index), i % ports, true);
    if (!env.run_until([&] { return env.queued() == 0; }, 5000, "the evicting writes to be taken")) return false;
    env.steps(300);

    uint64_t line = env.dev_line(set, 300 + write, true);
    std::vector<Op*> ops;
    ops.push_back(&env.read(line, 0));
    env.steps(40);
    SelfSnoop& snoop = env.self_snoop(line, write == 1, env.rng.line(), hdc::kFullMask);
    uint64_t sent = env.now();
    bool answered_now = env.run_until([&] { return snoop.rsp_cycle != 0; }, 3000,
                                      "the self-snoop while the dirty victim entries are held");
    env.chk.check(answered_now, "round %u (%s): the self-snoop sent at cycle %llu did not answer in 3000 cycles while the dirty victims were held",
                  write, write ? "write" : "read", (unsigned long long)sent);
    answered += answered_now ? 1 : 0;
    runs++;

    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops) && snoop.state == SelfSnoop::kDone, "round %u: the parked read or the self-snoop did not complete",
                  write);
    env.chk.info("round %u: self-snoop answered at %llu, %llu cycles after it was sent", write,
                 (unsigned long long)snoop.rsp_cycle, (unsigned long long)(snoop.rsp_cycle - sent));
  }
  env.chk.info("%u of %u self-snoops answered while the dirty victims were held", answered, runs);
  env.knobs.retire_min = env.knobs.retire_max = 20;
  return finish(env);
}
