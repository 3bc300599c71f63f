#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;
using hdc::Line;

namespace {

constexpr unsigned kHbmLatency = 200;
constexpr unsigned kWdataLatency = 60;  // pull to write data, so a write holds its line that long

unsigned busy_trackers(const Env& env) {
  unsigned busy = 0;
  for (const TrackerView& trk : env.trackers()) busy += trk.host_open ? 1 : 0;
  return busy;
}

// Every port tracker of the bank held by a host-memory read miss whose GO the host holds back
bool hold_trackers(Env& env, uint64_t& index) {
  env.go_hold = true;
  unsigned count = env.geo_.trackers - env.geo_.kept_trackers;
  for (unsigned i = 0; i < count; i++, index++) env.read(env.host_line(unsigned(index % env.geo_.sets()), 4000 + index), i);
  if (!env.run_until([&] { return env.queued() == 0; }, 5000, "the tracker-holding misses to be taken")) return false;
  env.steps(100);
  return env.chk.check(busy_trackers(env) == count, "%u trackers wait for GO, expected every port tracker (%u)", busy_trackers(env),
                       count);
}

void release_trackers(Env& env) { env.go_hold = false; }

bool all_done(const std::vector<Op*>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const Op* op) { return op->done; });
}

// A PARKED OPERATION AND A YOUNGER ONE OF ITS LINE A FEW CYCLES BEHIND
// The first operation of a pair parks behind a write that holds its line,
// behind a fill in flight, or for a free tracker. The second follows it 0 to 6
// cycles later, to the same line or to another line of the same set. The
// model checks that operations of one line complete in arrival order and that
// a read returns every write accepted before it.

enum Reason { kBehindWrite, kBehindFill, kFreeTracker };
enum Follower { kRead, kFullWrite, kPartialWrite, kSameSetRead };
constexpr unsigned kGaps = 7;

const char* reason_name(unsigned reason) {
  switch (reason) {
    case kBehindWrite: return "behind a write";
    case kBehindFill: return "behind a fill";
    default: return "for a free tracker";
  }
}

Op& follow(Env& env, unsigned follower, uint64_t line, uint64_t other, unsigned port, uint64_t at) {
  switch (follower) {
    case kRead: return env.read(line, port, true, at);
    case kFullWrite: return env.write_random(line, port, true, at);
    case kPartialWrite: return env.write_random(line, port, false, at);
    default: return env.read(other, port, true, at);
  }
}

}  // namespace

bool test_park_next_cycle(Env& env) {
  start(env);
  fixed_timing(env, kHbmLatency, kWdataLatency);
  env.knobs.watchdog = 8000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  uint64_t index = 0;
  unsigned pairs = 0;

  // Parks behind an operation on the line, one pair at a time
  for (unsigned reason : {kBehindWrite, kBehindFill}) {
    for (unsigned follower = 0; follower < 4; follower++) {
      for (unsigned gap = 0; gap < kGaps; gap++, index++) {
        unsigned set = unsigned((5 * index + 1) % sets);
        uint64_t line = env.dev_line(set, 2 * index, true);
        uint64_t other = env.dev_line(set, 2 * index + 1, true);
        uint64_t t0 = env.now() + 4;
        Op& holder = reason == kBehindWrite ? env.write_random(line, 0, true, t0) : env.read(line, 0, true, t0);
        // The parker is a write behind a fill, since a read would merge into the fill's tracker
        Op& parker = reason == kBehindWrite ? env.read(line, 1, true, t0 + 8) : env.write_random(line, 1, false, t0 + 8);
        Op& younger = follow(env, follower, line, other, (2 + gap) % ports, t0 + 8 + gap);
        if (!env.drain(kDrain)) return false;
        env.chk.check(parker.done_cycle > holder.done_cycle && younger.done, "%s, follower %u gap %u: pair not completed in order",
                      reason_name(reason), follower, gap);
        env.chk.check(parker.accept_cycle < holder.done_cycle, "%s, follower %u gap %u: the parker arrived after the holder finished",
                      reason_name(reason), follower, gap);
        pairs++;
      }
    }
  }

  // Parks for a free tracker, six pairs at a time within the wait buffer
  std::vector<std::pair<unsigned, unsigned>> cases;
  for (unsigned follower = 0; follower < 4; follower++)
    for (unsigned gap = 0; gap < kGaps; gap++) cases.push_back({follower, gap});
  for (size_t first = 0; first < cases.size(); first += 6) {
    if (!hold_trackers(env, index)) return false;
    std::vector<Op*> parkers;
    for (size_t n = first; n < std::min(cases.size(), first + 6); n++, index++) {
      auto [follower, gap] = cases[n];
      unsigned set = unsigned((7 * index + 3) % sets);
      uint64_t line = env.dev_line(set, 2 * index, true);
      uint64_t other = env.dev_line(set, 2 * index + 1, true);
      uint64_t t0 = env.now() + 4;
      parkers.push_back(&env.read(line, 0, true, t0));
      follow(env, follower, line, other, (1 + gap) % ports, t0 + gap);
      env.steps(unsigned(gap) + 12);
      pairs++;
    }
    env.steps(200);
    for (const Op* op : parkers)
      env.chk.check(op->accepted && !op->done, "a miss of line %llx finished while every port tracker waits for GO",
                    (unsigned long long)op->addr);
    release_trackers(env);
    if (!env.drain(kDrain)) return false;
  }
  env.chk.info("%u pairs of a parked operation and a younger one", pairs);
  return finish(env);
}

// A WAIT-BUFFER RELEASE AND AN INSERT IN ONE CYCLE
// Line A is held by a full write whose data comes late, with a read and a
// partial write parked behind it. Line B, in another set, is held longer by a
// partial write miss that reads HBM first. A calibration run finds when A's
// read completes, and each later run sends a read of A, a write of B and a
// read of another line of A's set at one offset from it, so that over the
// sweep an insert for B, and one for A, fall in the cycle of A's releases.

namespace {

struct ReleaseRun {
  Op* read = nullptr;
  uint64_t start = 0;
};

ReleaseRun release_scenario(Env& env, uint64_t& index, bool calibrate, int64_t offset) {
  const unsigned sets = env.geo_.sets();
  unsigned set = unsigned((3 * index + 2) % sets);
  uint64_t line_a = env.dev_line(set, 3 * index, true);
  uint64_t line_b = env.dev_line((set + sets / 2) % sets, 3 * index + 1, true);
  uint64_t neighbour = env.dev_line(set, 3 * index + 2, true);
  index++;
  ReleaseRun run;
  run.start = env.now() + 4;
  env.write_random(line_a, 0, true, run.start);
  env.write_random(line_b, 1, false, run.start + 1);
  run.read = &env.read(line_a, 2, true, run.start + 6);
  env.write_random(line_a, 3, false, run.start + 7);
  if (!calibrate) {
    uint64_t at = uint64_t(int64_t(run.start) + offset);
    at = std::max(at, run.start + 8);
    env.read(line_a, 0, true, at);
    env.write_random(line_b, 1, true, at);
    env.read(neighbour, 2, true, at + 1);
    env.write_random(line_a, 3, false, at + 1);
  }
  return run;
}

}  // namespace

bool test_park_release_insert(Env& env) {
  start(env);
  fixed_timing(env, kHbmLatency, kWdataLatency);
  env.knobs.watchdog = 8000;
  uint64_t index = 0;

  ReleaseRun calibration = release_scenario(env, index, true, 0);
  if (!env.drain(kDrain)) return false;
  int64_t done = int64_t(calibration.read->done_cycle - calibration.start);
  env.chk.info("the parked read of the calibration run completed %lld cycles after the holding write was sent", (long long)done);
  if (!env.chk.check(done > int64_t(kWdataLatency), "the read behind the holding write completed after %lld cycles, before its data",
                     (long long)done))
    return false;

  unsigned runs = 0;
  for (int64_t offset = done - 36; offset <= done + 4; offset++, runs++) {
    ReleaseRun run = release_scenario(env, index, false, offset);
    if (!env.drain(kDrain)) return false;
    env.chk.check(run.read->done, "offset %lld: the parked read did not complete", (long long)offset);
  }
  env.chk.info("%u runs with inserts from %lld to %lld cycles after the holding write", runs, (long long)(done - 36),
               (long long)(done + 4));

  // The same across a tracker release: the misses wait for a free tracker and
  // the GOs are let go a few cycles before and after the inserts.
  unsigned sets = env.geo_.sets();
  for (int delay = -6; delay <= 6; delay++) {
    if (!hold_trackers(env, index)) return false;
    std::vector<Op*> parked;
    unsigned set = unsigned((11 * index + 5) % sets);
    uint64_t line = env.dev_line(set, 4 * index, true);
    parked.push_back(&env.read(line, 0));
    parked.push_back(&env.write_random(line, 1, false));
    parked.push_back(&env.read(env.dev_line((set + 1) % sets, 4 * index + 1, true), 2));
    index++;
    env.steps(40);
    uint64_t at = env.now() + 20;
    uint64_t release_at = uint64_t(int64_t(at) + delay);
    env.read(line, 3, true, at);
    env.write_random(env.dev_line((set + 1) % sets, 4 * index + 2, true), 0, false, at);
    env.read(line, 1, true, at + 1);
    if (!env.run_until([&] { return env.now() >= release_at; }, 100, "the release cycle")) return false;
    for (const Op* op : parked)
      env.chk.check(!op->done, "delay %d: a miss of line %llx finished while every port tracker waits for GO", delay,
                    (unsigned long long)op->addr);
    release_trackers(env);
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(parked), "delay %d: a parked miss did not complete", delay);
  }
  return finish(env);
}

// A FULL WAIT BUFFER
// Every port tracker waits for GO, and more misses than the wait buffer
// holds arrive, some of them to one line, followed by hits of lines cached
// beforehand and by a host self-snoop, for which the bank keeps trackers and
// entries of its own. Everything must complete in line order once the GOs
// come, and the self-snoop must complete while they are held.

bool test_park_full(Env& env) {
  start(env);
  fixed_timing(env, kHbmLatency, kWdataLatency);
  env.knobs.watchdog = 10000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  uint64_t index = 0;

  std::vector<uint64_t> hit_lines;
  for (unsigned i = 0; i < 8; i++) {
    hit_lines.push_back(env.dev_line(unsigned((13 * i + 7) % sets), 900 + i, true));
    env.read(hit_lines.back(), i % ports);
  }
  if (!env.drain(kDrain)) return false;

  for (unsigned round = 0; round < 2; round++) {
    if (!hold_trackers(env, index)) return false;
    uint64_t held_from = env.now();

    // More misses than entries, with a read, a write and a read of one line among
    // them, and a hit after every second miss
    std::vector<Op*> misses, hits;
    const unsigned count = env.geo_.wait_entries + 8;
    uint64_t shared = env.dev_line(unsigned((17 * index + 1) % sets), 2000 + index, true);
    for (unsigned i = 0; i < count; i++, index++) {
      uint64_t line = i == 3 || i == 7 || i == 11 ? shared : env.dev_line(unsigned((17 * index + 1) % sets), 2000 + index, true);
      if (i == 7)
        misses.push_back(&env.write_random(line, i % ports, round == 0));
      else
        misses.push_back(&env.read(line, i % ports));
      if (i % 2 == 1) hits.push_back(&env.read(hit_lines[hits.size() % hit_lines.size()], (i + 1) % ports));
    }

    // A self-snoop of a line that nothing else touches
    uint64_t quiet_line = env.dev_line(unsigned((19 * index + 4) % sets), 3000 + index, true);
    index++;
    SelfSnoop& ss = env.self_snoop(quiet_line, round == 1, env.rng.line(), hdc::kFullMask);
    bool ss_done = env.run_until([&] { return ss.state == SelfSnoop::kDone; }, 3000, "the self-snoop while the wait buffer is full");
    env.steps(500);

    unsigned accepted = 0, hits_done = 0, misses_done = 0;
    for (const Op* op : misses) {
      accepted += op->accepted ? 1 : 0;
      misses_done += op->done ? 1 : 0;
    }
    for (const Op* op : hits) {
      accepted += op->accepted ? 1 : 0;
      hits_done += op->done ? 1 : 0;
    }
    env.chk.check(ss_done, "round %u: the self-snoop did not complete while the port trackers were held", round);
    env.chk.check(misses_done == 0, "round %u: %u misses finished while every port tracker waits for GO", round, misses_done);
    env.chk.info("round %u: %u of %u misses and hits taken, %u of %u hits done in %llu cycles with every port tracker held",
                 round, accepted, unsigned(misses.size() + hits.size()), hits_done, unsigned(hits.size()),
                 (unsigned long long)(env.now() - held_from));
    printf("FIGURE bank park-full round %u, hits done while the trackers are held %u of %u\n", round, hits_done,
           unsigned(hits.size()));

    release_trackers(env);
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(misses) && all_done(hits), "round %u: not every miss and hit completed", round);
  }
  return finish(env);
}

// A SELF-SNOOP THAT LEAVES AHEAD OF PARKED REQUESTS
// Every port tracker waits for GO, so a read of a line parks for a free
// tracker, and a self-snoop read of the line passes it. The self-snoop
// leaves a cycle after its stage-5 pass and hands its predecessor on to the
// entries behind it. Requests of the line arrive 1 to 16 cycles after the
// self-snoop, so that their lookups, parks and inserts fall before, in and
// after the leave. The self-snoop must answer while the trackers are held,
// and the model checks the line order once they are let go.

static bool park_leave_runs(Env& env, unsigned first_offset, unsigned last_offset) {
  start(env);
  fixed_timing(env, kHbmLatency, kWdataLatency);
  env.knobs.watchdog = 10000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  uint64_t index = 0;
  unsigned answered = 0;

  for (unsigned offset = first_offset; offset <= last_offset; offset++) {
    if (!hold_trackers(env, index)) return false;
    unsigned set = unsigned((7 * index + 3) % sets);
    uint64_t line = env.dev_line(set, 5000 + index, true);
    index++;

    std::vector<Op*> ops;
    ops.push_back(&env.read(line, 0));
    env.steps(40);

    uint64_t at = env.now() + 4;
    SelfSnoop& snoop = env.self_snoop(line, false, env.rng.line(), hdc::kFullMask, false, at);
    ops.push_back(&env.read(line, 1 % ports, true, at + offset));
    ops.push_back(&env.read(line, 2 % ports, true, at + offset + 1));
    ops.push_back(&env.write_random(line, 3 % ports, offset % 2 == 0, at + offset + 2));

    bool answered_now = env.run_until([&] { return snoop.rsp_cycle != 0; }, 4000,
                                      "the self-snoop while the port trackers are held");
    env.chk.check(answered_now, "offset %u: the self-snoop did not answer while the port trackers were held", offset);
    for (const Op* op : ops)
      env.chk.check(!op->done, "offset %u: a request of line %llx finished while every port tracker waits for GO", offset,
                    (unsigned long long)op->addr);
    answered += answered_now ? 1 : 0;

    release_trackers(env);
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops) && snoop.state == SelfSnoop::kDone,
                  "offset %u: a parked request or the self-snoop did not complete", offset);
  }
  env.chk.info("%u of %u runs with the self-snoop answered ahead of the parked reads", answered,
               last_offset - first_offset + 1);
  return finish(env);
}

bool test_park_leave(Env& env) { return park_leave_runs(env, 1, 16); }

// The same with the first read of the line arriving in the self-snoop's own cycle
bool test_park_leave_same_cycle(Env& env) { return park_leave_runs(env, 0, 0); }

// TWO SELF-SNOOPS OF ONE LINE AHEAD OF PARKED REQUESTS
// As above, with a second self-snoop read of the line queued in the first
// one's cycle and port requests of the line 0 to 16 cycles later. The host
// memory engine sends one access of a line at a time, so the second enters
// the bank only after the first has completed, about 7 cycles later. At the
// smaller offsets the port requests have parked behind the read that waits
// for a free tracker by then, and the second self-snoop must pass them all.
// Both self-snoops must answer while the trackers are held.

static bool park_leave_two_runs(Env& env, bool odd_writes) {
  start(env);
  fixed_timing(env, kHbmLatency, kWdataLatency);
  env.knobs.watchdog = 10000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  uint64_t index = 0;
  unsigned answered = 0;

  for (unsigned offset = 0; offset <= 16; offset++) {
    if (!hold_trackers(env, index)) return false;
    unsigned set = unsigned((7 * index + 3) % sets);
    uint64_t line = env.dev_line(set, 6000 + index, true);
    index++;

    std::vector<Op*> ops;
    ops.push_back(&env.read(line, 0));
    env.steps(40);

    uint64_t at = env.now() + 4;
    SelfSnoop& first = env.self_snoop(line, false, env.rng.line(), hdc::kFullMask, false, at);
    SelfSnoop& second = env.self_snoop(line, odd_writes && offset % 2 == 1, env.rng.line(), hdc::kFullMask, false, at);
    ops.push_back(&env.read(line, 1 % ports, true, at + offset));
    ops.push_back(&env.read(line, 2 % ports, true, at + offset + 1));
    ops.push_back(&env.write_random(line, 3 % ports, offset % 2 == 0, at + offset + 2));

    bool answered_now = env.run_until([&] { return first.rsp_cycle != 0 && second.rsp_cycle != 0; }, 4000,
                                      "both self-snoops while the port trackers are held");
    env.chk.check(answered_now, "offset %u: a self-snoop did not answer while the port trackers were held", offset);
    for (const Op* op : ops)
      env.chk.check(!op->done, "offset %u: a request of line %llx finished while every port tracker waits for GO", offset,
                    (unsigned long long)op->addr);
    answered += answered_now ? 1 : 0;

    release_trackers(env);
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops) && first.state == SelfSnoop::kDone && second.state == SelfSnoop::kDone,
                  "offset %u: a parked request or a self-snoop did not complete", offset);
  }
  env.chk.info("%u of 17 runs with both self-snoops answered ahead of the parked requests", answered);
  return finish(env);
}

bool test_park_leave_two(Env& env) { return park_leave_two_runs(env, false); }

// The same with the second self-snoop a full-line write at odd offsets
bool test_park_leave_two_write(Env& env) { return park_leave_two_runs(env, true); }

// A REPLAYING READER WITH YOUNGER REQUESTS OF ITS LINE CLOSE BEHIND
// Two reads of a clean line with an uncorrectable granule are followed 0 to
// 10 cycles later by a full-line write and a read of the line from other
// ports. The write meets the readers in the data stages and parks, so its
// park, insert, release and stage-5 free fall in and after the cycles in
// which the readers replay. The wait buffer asserts that no younger entry of
// the line frees at stage 5 in a replay cycle, and the readers must return the
// line as it was before the write.

namespace {

constexpr unsigned kGranuleBits = 72;

}  // namespace

bool test_park_replay_younger(Env& env) {
  start(env);
  env.knobs.go_e_for_shared = 1.0;
  env.knobs.watchdog = 8000;
  std::string ram = data_ram(env);
  if (ram.empty()) return false;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  unsigned runs = 0;

  for (bool device : {false, true}) {
    for (unsigned gap = 0; gap <= 10; gap++, runs++) {
      unsigned set = unsigned((9 * runs + 5) % sets);
      uint64_t line = device ? env.dev_line(set, 7000 + runs, true) : env.host_line(set, 7000 + runs);
      env.read(line, 0);
      if (!env.drain(kDrain)) return false;
      int row = data_row(env, ram, line);
      if (row < 0) return false;
      env.flip(ram.c_str(), row, int(2 * kGranuleBits + 3));
      env.flip(ram.c_str(), row, int(2 * kGranuleBits + 29));
      env.steps(2);

      LineValue before = env.model->arch(line);
      Line written = env.rng.line();
      size_t errors = env.errs.data_addrs.size();
      uint64_t at = env.now() + 4;
      Op& first = env.read(line, 0, true, at);
      Op& second = env.read(line, 1 % ports, true, at + 1);
      Op& write = env.write(line, 2 % ports, written, hdc::kFullMask, false, at + 1 + gap);
      Op& after = env.read(line, 3 % ports, true, at + 2 + gap);
      if (!env.drain(kDrain)) return false;

      const char* kind = device ? "device-bias" : "host";
      bool seen = false;
      for (size_t i = errors; i < env.errs.data_addrs.size(); i++) seen = seen || env.errs.data_addrs[i] == line;
      env.chk.check(seen, "%s line, gap %u: the readers found no data error", kind, gap);
      for (const Op* read : {&first, &second})
        env.chk.check(read->done && !read->poison_seen && read->data_seen == before.data &&
                          read->done_cycle < write.done_cycle,
                      "%s line, gap %u: a replayed read returned %s, done in cycle %llu, the write in %llu", kind, gap,
                      read->poison_seen ? "poison" : read->data_seen == written ? "the younger write's data" : "the line",
                      (unsigned long long)read->done_cycle, (unsigned long long)write.done_cycle);
      env.chk.check(after.done && after.data_seen == written, "%s line, gap %u: the read behind the write missed it",
                    kind, gap);
    }
  }
  env.chk.info("%u runs of replaying readers with a write and a read 0 to 10 cycles behind", runs);
  return finish(env);
}
