#include <algorithm>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

struct FreeCounts {
  unsigned frees = 0;     // stage-5 frees of a wait-buffer entry
  unsigned links = 0;     // links dropped by such a free
  unsigned lookups = 0;   // stage-3 lookups of the freed line in the cycle after
  unsigned reuses = 0;    // the freed entry taken again in the cycle after
  unsigned inserts = 0;   // inserts linked to an entry that frees at stage 5 in the insert cycle
};

unsigned busy_trackers(const Env& env) {
  unsigned busy = 0;
  for (const TrackerView& trk : env.trackers()) busy += trk.host_open ? 1 : 0;
  return busy;
}

bool all_done(const std::vector<Op*>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const Op* op) { return op->done; });
}

}  // namespace

// A STAGE-5 FREE AND THE CYCLE AFTER IT
// The wait buffer registers a stage-5 free as the freed entry and the links
// that name it, and every reader masks its flags with them in the next cycle.
// Every port tracker waits for GO, so misses of a few lines park for a free
// tracker and fill the buffer while requests of those lines keep arriving.
// Once the GOs come, the oldest entry of each line frees at stage 5, the entry
// behind it drops its link, a request of the line is looked up in the next
// cycle, new parks take freed entries at once, and new requests park behind
// entries that are freeing. The probes count each case, and the model checks
// line order and every read's data.
bool test_park_free_next(Env& env) {
  start(env);
  env.knobs.watchdog = 10000;
  env.knobs.go_min = 2;
  env.knobs.go_max = 10;
  env.knobs.data_min = 2;
  env.knobs.data_max = 10;
  env.knobs.hbm_min = 8;
  env.knobs.hbm_max = 30;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  const unsigned held = env.geo_.trackers - env.geo_.kept_trackers;
  uint64_t index = 0;

  FreeCounts counts;
  env.on_cycle = [&] {
    Vhdc_bank_tb* top = env.top();
    counts.frees += top->probe_wait_free_o ? 1 : 0;
    counts.links += top->probe_wait_free_link_o ? 1 : 0;
    counts.lookups += top->probe_wait_free_lookup_o ? 1 : 0;
    counts.reuses += top->probe_wait_free_reuse_o ? 1 : 0;
    counts.inserts += top->probe_wait_free_insert_o ? 1 : 0;
  };

  for (unsigned round = 0; round < 8; round++) {
    // Every port tracker held by a host-memory miss whose GO the host holds back
    env.go_hold = true;
    for (unsigned i = 0; i < held; i++, index++) env.read(env.host_line(unsigned(index % sets), 4000 + index), i % ports);
    if (!env.run_until([&] { return env.queued() == 0; }, 5000, "the tracker-holding misses to be taken")) return false;
    env.steps(100);
    env.chk.check(busy_trackers(env) == held, "round %u: %u trackers wait for GO, expected %u", round, busy_trackers(env),
                  held);

    // Requests of three lines, more than the buffer holds, park behind each other
    std::vector<uint64_t> lines;
    for (unsigned i = 0; i < 3; i++, index++) lines.push_back(env.dev_line(unsigned((11 * index + round) % sets), 7000 + index, true));
    std::vector<Op*> ops;
    uint64_t at = env.now() + 2;
    for (unsigned i = 0; i < env.geo_.wait_entries + 6; i++) {
      uint64_t line = lines[i % lines.size()];
      unsigned port = unsigned(env.rng.below(ports));
      if (env.rng.below(3) == 0)
        ops.push_back(&env.write_random(line, port, env.rng.below(2) == 0, at));
      else
        ops.push_back(&env.read(line, port, true, at));
      at += env.rng.below(2);
    }
    env.steps(150);
    for (const Op* op : ops)
      env.chk.check(!op->done, "round %u: a request of line %llx finished while every port tracker waits for GO", round,
                    (unsigned long long)op->addr);

    // The GOs come, and requests of the lines keep arriving a cycle or two apart
    env.go_hold = false;
    at = env.now() + 1 + round % 4;
    for (unsigned i = 0; i < 60; i++) {
      uint64_t line = lines[env.rng.below(lines.size())];
      unsigned port = unsigned(env.rng.below(ports));
      if (env.rng.below(4) == 0)
        ops.push_back(&env.write_random(line, port, env.rng.below(2) == 0, at));
      else
        ops.push_back(&env.read(line, port, true, at));
      at += 1 + env.rng.below(2);
    }
    if (!env.drain(kDrain)) return false;
    env.chk.check(all_done(ops), "round %u: not every request of the parked lines completed", round);
  }

  // An insert meets the stage-5 free of its predecessor only when a new
  // request takes stage 1 in the cycle before the released predecessor does:
  // the new request then parks behind it at stage 5, and its insert falls in
  // the next cycle, when the released request frees its entry. The arbiter
  // ranks tracker passes over releases and releases over port requests, so
  // while install passes stream in, a new request and a waiting release
  // seldom take stage 1 one cycle apart.
  // Here every port tracker but one waits for a GO due long after, and a read
  // parks for the last one. When that tracker frees, the parked read is taken
  // in the cycle its release is first offered, and a read and a write of its
  // line arrive at 24 offsets around that cycle, for four GO and data
  // latencies of the tracker and from every port in turn.
  const unsigned slow = 400;
  std::string reached;
  for (unsigned quick = 20; quick < 24; quick++) {
    for (unsigned offset = 16; offset < 40; offset++) {
      unsigned inserts = counts.inserts;
      env.knobs.go_min = env.knobs.go_max = slow;
      env.knobs.data_min = env.knobs.data_max = slow;
      for (unsigned i = 0; i + 1 < held; i++, index++)
        env.read(env.host_line(unsigned(index % sets), 4000 + index), i % ports);
      if (!env.run_until([&] { return env.queued() == 0 && busy_trackers(env) == held - 1; }, 5000,
                         "the slow misses to be sent"))
        return false;
      env.knobs.go_min = env.knobs.go_max = quick;
      env.knobs.data_min = env.knobs.data_max = quick;
      env.read(env.host_line(unsigned(index % sets), 4000 + index), 0);
      index++;
      if (!env.run_until([&] { return busy_trackers(env) == held; }, 5000, "the quick miss to be sent")) return false;
      uint64_t sent = env.now();
      uint64_t line = env.dev_line(unsigned((13 * index + 5) % sets), 7000 + index, true);
      index++;
      std::vector<Op*> ops;
      ops.push_back(&env.read(line, 0));
      uint64_t at = sent + offset;
      unsigned port = offset % ports;
      ops.push_back(&env.read(line, port, true, at));
      ops.push_back(&env.write_random(line, (port + 1) % ports, offset % 2 == 0, at + 1));
      if (!env.drain(kDrain)) return false;
      env.chk.check(all_done(ops), "latency %u, offset %u: a request of the parked line did not complete", quick,
                    offset);
      if (counts.inserts != inserts) reached += " " + std::to_string(quick) + "/" + std::to_string(offset);
    }
  }
  env.chk.info("latencies and offsets with an insert beside the stage-5 free of its predecessor:%s",
               reached.empty() ? " none" : reached.c_str());
  env.on_cycle = nullptr;

  env.chk.info("stage-5 frees %u: %u with links dropped, %u looked up in the next cycle, %u entries taken again in the "
               "next cycle, %u inserts linked to a freeing entry",
               counts.frees, counts.links, counts.lookups, counts.reuses, counts.inserts);
  env.chk.check(counts.links > 0, "no stage-5 free dropped the link of an entry behind it");
  env.chk.check(counts.lookups > 0, "no request of a freed line was looked up in the cycle after the free");
  env.chk.check(counts.reuses > 0, "no freed entry was taken again in the cycle after the free");
  env.chk.check(counts.inserts > 0, "no insert was linked to an entry freeing at stage 5 in the insert cycle");
  return finish(env);
}
