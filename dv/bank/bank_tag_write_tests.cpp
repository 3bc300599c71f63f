#include <cstdio>
#include <map>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

// A write kills the younger operations of its set, and the one held in stage
// 1 reaches stage 5 six cycles after the decision, so a second write of the
// set comes no sooner than that
constexpr uint64_t kClose = 8;

// Tag RAM events seen at the tag pipeline, counted by the tests below
struct TagCounts {
  unsigned writes = 0;
  unsigned read_beside_write = 0;  // stage 1 reads the set in the cycle stage 5 decides its write
  unsigned held_for_write = 0;     // stage 1 holds while the row is written
  unsigned read_after_write = 0;   // stage 1 reads the set in the first cycle it can
  unsigned writes_in_a_row = 0;    // decisions in consecutive cycles
  unsigned same_set_close = 0;     // two writes of one set within eight cycles
};

struct TagWatch {
  TagCounts counts;
  bool last_write = false;
  std::vector<std::pair<uint64_t, unsigned>> recent;  // cycle, set of each write

  void sample(Env& env) {
    Vhdc_bank_tb* top = env.top();
    bool write = top->probe_tag_write_o;
    unsigned write_set = top->probe_tag_write_set_o;
    bool read = top->probe_tag_read_o;
    unsigned read_set = top->probe_tag_read_set_o;
    uint64_t now = env.now();

    if (write) {
      counts.writes++;
      if (read && read_set == write_set) counts.read_beside_write++;
      if (last_write) counts.writes_in_a_row++;
      for (const auto& old : recent)
        if (old.second == write_set && now - old.first <= kClose) counts.same_set_close++;
      recent.push_back({now, write_set});
      if (recent.size() > kClose) recent.erase(recent.begin());
    }
    if (last_write && top->probe_tag_held_o) counts.held_for_write++;
    if (!write && !last_write && read && !recent.empty() && now - recent.back().first == 2 &&
        read_set == recent.back().second) {
      counts.read_after_write++;
    }
    last_write = write;
  }

  void report(Env& env, const char* name) const {
    env.chk.info("%s: %u tag writes, %u beside a read of the set, %u holds of stage 1, %u reads of the set right after, "
                 "%u writes in consecutive cycles, %u writes of one set within %u cycles",
                 name, counts.writes, counts.read_beside_write, counts.held_for_write, counts.read_after_write,
                 counts.writes_in_a_row, counts.same_set_close, unsigned(kClose));
  }
};

void fixed_fills(Env& env) {
  env.knobs.hbm_min = env.knobs.hbm_max = 30;
  env.knobs.go_min = env.knobs.go_max = 12;
  env.knobs.data_min = env.knobs.data_max = 12;
  env.knobs.bias_min = env.knobs.bias_max = 2;
  env.knobs.wdata_min = env.knobs.wdata_max = 2;
}

// A line is filled more than once only when it was evicted in between, or
// when a read found a stale row after its install
bool filled_once(Env& env, const std::vector<uint64_t>& lines) {
  bool ok = true;
  for (uint64_t line : lines) {
    unsigned count = env.fills.count(line) ? env.fills[line] : 0;
    ok = env.chk.check(count == 1, "line %llx was filled %u times, expected once", (unsigned long long)line, count) && ok;
  }
  return ok;
}

}  // namespace

// A READ OF THE SET JUST WRITTEN
// The tag row is written in the cycle after stage 5 decides it. A read of
// the set that stage 1 makes in the decision cycle sees the old row and must
// be replayed, and the next read of the set must see the new row. Reads of
// one set stream from every port while misses install new lines into it.
// No line is evicted, so a second fill of a line means a read used a stale
// row.
bool test_tag_write_read_next(Env& env) {
  start(env);
  fixed_fills(env);
  env.knobs.watchdog = 8000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  TagWatch watch;
  env.on_cycle = [&] { watch.sample(env); };

  std::vector<uint64_t> lines;
  for (unsigned round = 0; round < 3; round++) {
    unsigned set = unsigned((7 * round + 2) % sets);
    std::vector<uint64_t> resident;
    for (unsigned i = 0; i < ways; i++) {
      uint64_t line = env.host_line(set, 100 + 32 * round + i);
      lines.push_back(line);
      env.read(line, i % ports);
      // Reads of the lines already sent, so stage 1 keeps reading the set
      for (unsigned again = 0; again < 6; again++) {
        if (!resident.empty()) env.read(resident[env.rng.below(resident.size())], unsigned(env.rng.below(ports)));
        else env.read(line, unsigned(env.rng.below(ports)));
      }
      resident.push_back(line);
    }
    if (!env.drain(kDrain)) break;
  }
  env.on_cycle = nullptr;

  watch.report(env, "read of the set just written");
  env.chk.check(watch.counts.read_beside_write > 0, "no read of a set came in the cycle its write was decided");
  env.chk.check(watch.counts.held_for_write > 0, "stage 1 never held for a tag write");
  env.chk.check(watch.counts.read_after_write > 0, "no read of a set came in the first cycle after its write");
  filled_once(env, lines);
  return finish(env);
}

// BACK-TO-BACK INSTALLS IN ONE SET
// Two sets are filled, then misses of every way of both are sent in turn
// with fixed fill times. Their victims leave the two sets in alternate
// cycles, and their installs reach stage 5 close behind each other. An
// install that read the row before the write ahead of it must replay and
// install again into the written row, without losing the line ahead or
// taking its way. Two of the three rounds write whole lines, so a lost
// install loses dirty data, which the model finds when the sets are read
// back and flushed.
bool test_tag_write_back_to_back(Env& env) {
  start(env);
  fixed_fills(env);
  env.knobs.go_e_for_shared = 0.0;
  env.knobs.watchdog = 8000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  TagWatch watch;

  for (unsigned round = 0; round < 3; round++) {
    unsigned first = unsigned((5 * round + 9) % sets), second = unsigned((5 * round + 10) % sets);
    for (unsigned i = 0; i < ways; i++) {
      env.read(env.host_line(first, 300 + 64 * round + i), i % ports);
      env.read(env.host_line(second, 300 + 64 * round + i), i % ports);
    }
    if (!env.drain(kDrain)) break;

    env.on_cycle = [&] { watch.sample(env); };
    std::vector<uint64_t> fresh;
    for (unsigned i = 0; i < ways; i++) {
      for (unsigned set : {first, second}) {
        uint64_t line = env.host_line(set, 300 + 64 * round + 32 + i);
        fresh.push_back(line);
        if (round != 1) env.write_random(line, unsigned(fresh.size()) % ports, true);
        else env.read(line, unsigned(fresh.size()) % ports);
      }
    }
    if (!env.drain(kDrain)) break;
    env.on_cycle = nullptr;
    for (size_t i = 0; i < fresh.size(); i++) env.read(fresh[i], unsigned(i % ports));
    if (!env.drain(kDrain)) break;
  }
  env.on_cycle = nullptr;

  watch.report(env, "back-to-back installs");
  env.chk.check(watch.counts.writes_in_a_row > 0, "no two tag writes were decided in consecutive cycles");
  env.chk.check(watch.counts.same_set_close > 0, "no two writes of one set came within %u cycles", unsigned(kClose));
  return finish(env);
}

// A FULL SET
// Every way of one set holds a line, and misses to the set evict one way
// each while reads and writes of the lines still resident stream through
// stage 1. The victim's row write and the install come with reads of the
// set beside them. The model checks every response and the flushed memory.
bool test_tag_write_full_set(Env& env) {
  start(env);
  fixed_fills(env);
  env.knobs.watchdog = 8000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports, ways = env.geo_.ways;
  TagWatch watch;

  unsigned set = 11 % sets;
  std::vector<uint64_t> resident;
  for (unsigned i = 0; i < ways; i++) {
    resident.push_back(env.host_line(set, 500 + i));
    env.write_random(resident.back(), i % ports, true);
  }
  if (!env.drain(kDrain)) return finish(env);

  env.on_cycle = [&] { watch.sample(env); };
  uint64_t index = 0;
  for (unsigned round = 0; round < 6; round++) {
    for (unsigned i = 0; i < 2 * ways; i++, index++) {
      unsigned port = unsigned(env.rng.below(ports));
      unsigned what = unsigned(env.rng.below(8));
      if (what < 2) {
        env.read(env.host_line(set, 600 + index), port);
      } else if (what < 3) {
        env.write_random(env.host_line(set, 600 + index), port, env.rng.below(2) == 0);
      } else if (what < 6) {
        env.read(resident[env.rng.below(resident.size())], port);
      } else {
        env.write_random(resident[env.rng.below(resident.size())], port, env.rng.below(2) == 0);
      }
    }
    if (!env.drain(kDrain)) break;
  }
  env.on_cycle = nullptr;

  watch.report(env, "full set");
  env.chk.check(watch.counts.read_beside_write > 0, "no read of the full set came in the cycle of a write decision");
  env.chk.check(watch.counts.same_set_close > 0, "no two writes of the full set came within %u cycles", unsigned(kClose));
  return finish(env);
}
