#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>

#include "bank_env.h"
#include "hdc_ram_hook.h"

using namespace bank_tb;
using hdc::Line;
using hdc::LineMask;

namespace {

constexpr unsigned kIdleHitCycles = 8;  // request presented to an idle bank until rsp_valid_o

unsigned count_kind(const Env& env, uint64_t line, unsigned kind) {
  unsigned count = 0;
  for (const auto& entry : env.vb_log)
    if (entry.second == line && entry.first == kind) count++;
  return count;
}

unsigned count_vb(const Env& env, uint64_t line) {
  unsigned count = 0;
  for (const auto& entry : env.vb_log)
    if (entry.second == line) count++;
  return count;
}

unsigned count_d2h(const Env& env, uint64_t line, unsigned op) {
  unsigned count = 0;
  for (const auto& entry : env.d2h_log)
    if (entry.second == line && entry.first == op) count++;
  return count;
}

unsigned lookup(const std::map<uint64_t, unsigned>& counts, uint64_t line) {
  auto found = counts.find(line);
  return found == counts.end() ? 0 : found->second;
}

// One operation at a time, so that every miss sees a quiet bank.
void serial(Env& env, const std::function<Op&()>& issue) {
  issue();
  env.drain(kDrain);
}

void expect_fill(Env& env, uint64_t line, unsigned d2h_op, unsigned hbm, const char* what) {
  unsigned d2h_total = lookup(env.d2h_count, line);
  unsigned hbm_total = lookup(env.hbm_count, line);
  bool want_d2h = d2h_op != ~0u;
  bool ok = want_d2h ? (d2h_total == 1 && count_d2h(env, line, d2h_op) == 1) : d2h_total == 0;
  env.chk.check(ok, "%s: line %llx saw %u host requests, expected %s", what, (unsigned long long)line, d2h_total,
                want_d2h ? d2h_name(d2h_op) : "none");
  env.chk.check(hbm_total == hbm, "%s: line %llx saw %u HBM reads, expected %u", what, (unsigned long long)line,
                hbm_total, hbm);
}

// READ MISS, THEN HIT
bool test_miss_hit(Env& env) {
  start(env);
  struct Case {
    const char* name;
    uint64_t line;
    unsigned d2h;
    unsigned hbm;
  };
  Case cases[] = {
      {"host memory", env.host_line(3, 0), kRdShared, 0},
      {"device bias", env.dev_line(4, 0, true), ~0u, 1},
      {"host-bias device", env.dev_line(5, 0, false), kRdOwnNoData, 1},
  };
  for (const Case& item : cases) {
    serial(env, [&]() -> Op& { return env.read(item.line, 0); });
    expect_fill(env, item.line, item.d2h, item.hbm, item.name);

    for (unsigned port = 0; port < env.geo_.ports; port++) {
      env.steps(20);
      Op& hit = env.read(item.line, port);
      env.drain(kDrain);
      expect_fill(env, item.line, item.d2h, item.hbm, item.name);
      unsigned latency = unsigned(hit.first_valid_cycle - hit.accept_cycle);
      env.chk.check(latency == kIdleHitCycles, "%s: idle read hit from port %u took %u cycles, expected %u",
                    item.name, port, latency, kIdleHitCycles);
    }
  }
  return finish(env);
}

// WRITES: MISS AND HIT, FULL AND PARTIAL
bool test_write(Env& env) {
  start(env);
  env.knobs.go_e_for_shared = 0.0;
  unsigned set = 9;
  struct Case {
    const char* name;
    bool device;
    bool device_bias;
    bool full;
    unsigned d2h;
    unsigned hbm;
  };
  Case cases[] = {
      {"host memory, full", false, false, true, kRdOwn, 0},
      {"host memory, partial", false, false, false, kRdOwn, 0},
      {"device bias, full", true, true, true, ~0u, 0},
      {"device bias, partial", true, true, false, ~0u, 1},
      {"host-bias device, full", true, false, true, kRdOwnNoData, 0},
      {"host-bias device, partial", true, false, false, kRdOwnNoData, 1},
  };
  uint64_t index = 0;
  for (const Case& item : cases) {
    uint64_t line = item.device ? env.dev_line(set, index, item.device_bias) : env.host_line(set, index);
    index++;
    serial(env, [&]() -> Op& { return env.write_random(line, 0, item.full); });
    expect_fill(env, line, item.d2h, item.hbm, item.name);
    // Hits in M, full and partial, from every port, then a read
    for (unsigned port = 0; port < env.geo_.ports; port++) {
      serial(env, [&]() -> Op& { return env.write_random(line, port, false); });
      serial(env, [&]() -> Op& { return env.write_random(line, port, true); });
      serial(env, [&]() -> Op& { return env.read(line, port); });
    }
    expect_fill(env, line, item.d2h, item.hbm, item.name);
  }

  // Write to S sends RdOwn; write to E upgrades silently
  uint64_t shared = env.host_line(set, 100);
  serial(env, [&]() -> Op& { return env.read(shared, 1); });
  serial(env, [&]() -> Op& { return env.write_random(shared, 0, false); });
  env.chk.check(count_d2h(env, shared, kRdShared) == 1 && count_d2h(env, shared, kRdOwn) == 1,
                "write to an S line: expected RdShared then RdOwn for line %llx", (unsigned long long)shared);
  env.knobs.go_e_for_shared = 1.0;
  uint64_t exclusive = env.host_line(set, 101);
  serial(env, [&]() -> Op& { return env.read(exclusive, 1); });
  serial(env, [&]() -> Op& { return env.write_random(exclusive, 0, false); });
  env.chk.check(lookup(env.d2h_count, exclusive) == 1, "write to an E line sent a second host request");
  uint64_t device_e = env.dev_line(set, 102, true);
  serial(env, [&]() -> Op& { return env.read(device_e, 1); });
  serial(env, [&]() -> Op& { return env.write_random(device_e, 0, false); });
  env.chk.check(lookup(env.hbm_count, device_e) == 1, "write to a device-bias E line read HBM again");
  serial(env, [&]() -> Op& { return env.read(device_e, 1); });
  return finish(env);
}

// EVICTIONS: a set filled past its ways, one group of lines at a time
bool test_evict(Env& env) {
  start(env);
  unsigned set = 17;
  unsigned ways = env.geo_.ways;
  uint64_t next = 0;
  std::vector<uint64_t> group;

  auto push_out = [&](bool exclusive) {
    env.knobs.go_e_for_shared = exclusive ? 1.0 : 0.0;
    for (unsigned i = 0; i < 2 * ways; i++) {
      uint64_t line = env.host_line(set, 500 + next++);
      serial(env, [&]() -> Op& { return env.read(line, i); });
    }
    env.wait_vb_empty(kDrain);
  };
  auto expect_group = [&](unsigned kind, const char* what) {
    for (uint64_t line : group) {
      unsigned total = count_vb(env, line);
      if (kind == ~0u)
        env.chk.check(total == 0, "%s: line %llx left with %u victim entries, expected none", what,
                      (unsigned long long)line, total);
      else
        env.chk.check(total == 1 && count_kind(env, line, kind) == 1,
                      "%s: line %llx left with %u victim entries, expected one of kind %u", what,
                      (unsigned long long)line, total, kind);
    }
    group.clear();
  };

  // Host memory M, E and S
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.host_line(set, i));
    serial(env, [&]() -> Op& { return env.write_random(group.back(), i, i & 1); });
  }
  push_out(false);
  expect_group(kVbDirtyHost, "host M");

  env.knobs.go_e_for_shared = 1.0;
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.host_line(set, 100 + i));
    serial(env, [&]() -> Op& { return env.read(group.back(), i); });
  }
  push_out(false);
  expect_group(kVbCleanNotice, "host E");

  env.knobs.go_e_for_shared = 0.0;
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.host_line(set, 200 + i));
    serial(env, [&]() -> Op& { return env.read(group.back(), i); });
  }
  push_out(true);
  expect_group(~0u, "host S");

  // Device bias: M goes to HBM, E is silent
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.dev_line(set, 300 + i, true));
    serial(env, [&]() -> Op& { return env.write_random(group.back(), i, i & 1); });
  }
  push_out(false);
  expect_group(kVbDirtyDevice, "device-bias M");
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.dev_line(set, 400 + i, true));
    serial(env, [&]() -> Op& { return env.read(group.back(), i); });
  }
  push_out(false);
  expect_group(~0u, "device-bias E");

  // Host bias: E sends a notice, M goes to the host
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.dev_line(set, 500 + i, false));
    serial(env, [&]() -> Op& { return env.read(group.back(), i); });
  }
  push_out(false);
  expect_group(kVbCleanNotice, "host-bias E");
  for (unsigned i = 0; i < ways; i++) {
    group.push_back(env.dev_line(set, 600 + i, false));
    serial(env, [&]() -> Op& { return env.write_random(group.back(), i, i & 1); });
  }
  push_out(false);
  expect_group(kVbDirtyHost, "host-bias M");

  // Read every victim back from memory
  return finish(env);
}

// NO-ALLOCATE READS
bool test_noalloc(Env& env) {
  start(env);
  unsigned set = 33;
  uint64_t host = env.host_line(set, 0);
  serial(env, [&]() -> Op& { return env.read(host, 0, false); });
  serial(env, [&]() -> Op& { return env.read(host, 1, false); });
  env.chk.check(count_d2h(env, host, kRdCurr) == 2 && lookup(env.d2h_count, host) == 2,
                "two no-allocate reads of a host line: expected two RdCurr");
  serial(env, [&]() -> Op& { return env.read(host, 0, true); });
  serial(env, [&]() -> Op& { return env.read(host, 1, false); });
  env.chk.check(count_d2h(env, host, kRdShared) == 1 && lookup(env.d2h_count, host) == 3,
                "allocating read then no-allocate hit: expected one RdShared and no further request");

  // A write between two no-allocate reads
  uint64_t written = env.host_line(set, 1);
  env.read(written, 0, false);
  env.write_random(written, 1, false);
  env.read(written, 0, false);
  env.drain(kDrain);

  uint64_t device = env.dev_line(set, 2, true);
  serial(env, [&]() -> Op& { return env.read(device, 0, false); });
  serial(env, [&]() -> Op& { return env.read(device, 1, false); });
  expect_fill(env, device, ~0u, 1, "no-allocate device-bias read");
  uint64_t host_bias = env.dev_line(set, 3, false);
  serial(env, [&]() -> Op& { return env.read(host_bias, 0, false); });
  serial(env, [&]() -> Op& { return env.read(host_bias, 1, false); });
  expect_fill(env, host_bias, kRdOwnNoData, 1, "no-allocate host-bias read");

  // Back-to-back no-allocate and allocating reads of one missing line
  for (unsigned order = 0; order < 2; order++) {
    uint64_t line = env.host_line(set, 10 + order);
    env.read(line, 0, order == 0);
    env.read(line, 1, order != 0);
    env.read(line, 0, false);
    env.drain(kDrain);
  }
  return finish(env);
}

// FINDING 1: two writes to one M line from two ports, back to back
bool test_two_writes(Env& env) {
  start(env);
  env.knobs.go_e_for_shared = 0.5;
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 4; kind++) {
    for (unsigned gap = 0; gap < 5; gap++) {
      unsigned set = 40 + gap;
      uint64_t line = kind == 2 ? env.dev_line(set, index, true)
                      : kind == 3 ? env.dev_line(set, index, false)
                                  : env.host_line(set, index);
      index++;
      // kind 0 and 2, 3: line in M first; kind 1: line in S or E
      if (kind == 1)
        serial(env, [&]() -> Op& { return env.read(line, 0); });
      else
        serial(env, [&]() -> Op& { return env.write_random(line, 0, true); });
      env.steps(10);
      uint64_t at = env.now() + 2;
      Line first = env.rng.line(), second = env.rng.line();
      LineMask overlap_a = 0x00ff00ff00ff00ffull, overlap_b = 0x0ff00ff00ff00ff0ull;
      env.write(line, 0, first, overlap_a, false, at);
      env.write(line, 1, second, overlap_b, false, at + gap);
      env.read(line, 2 % env.geo_.ports, true, at + gap);
      env.write(line, 1 % env.geo_.ports, env.rng.line(), 0xf0, false, at + gap);
      env.read(line, 0, true, at + gap);
      env.drain(kDrain);
    }
  }
  // Several ports hammering one line with partial writes and reads
  uint64_t hot = env.host_line(47, 99);
  for (unsigned i = 0; i < 64; i++) {
    if (env.rng.chance(0.7))
      env.write_random(hot, i, env.rng.chance(0.2));
    else
      env.read(hot, i);
  }
  env.drain(kDrain);
  return finish(env);
}

// FINDING 3: every request in one set or one bank, every tracker busy
bool test_stride(Env& env) {
  start(env);
  env.knobs.go_min = 150;
  env.knobs.go_max = 260;
  env.knobs.data_min = 150;
  env.knobs.data_max = 260;
  env.knobs.hbm_min = 150;
  env.knobs.hbm_max = 260;
  env.knobs.watchdog = 5000;
  unsigned ways = env.geo_.ways;
  unsigned trackers = env.geo_.trackers;

  // One set: far more lines than ways and trackers
  unsigned set = 61;
  for (unsigned i = 0; i < 3 * trackers; i++) {
    uint64_t line = (i % 5 == 4) ? env.dev_line(set, i, i & 1) : env.host_line(set, i % (2 * ways + 3));
    if (env.rng.chance(0.3))
      env.write_random(line, i, env.rng.chance(0.5));
    else
      env.read(line, i, env.rng.chance(0.9));
  }
  env.drain(kDrain);

  // Consecutive sets, as a 512-byte stride does at the top, with trackers saturated
  for (unsigned i = 0; i < 4 * trackers; i++) {
    unsigned stride_set = (i * 1) % env.geo_.sets();
    uint64_t line = env.host_line(stride_set, 1000 + i / env.geo_.sets());
    if (i % 7 == 3)
      env.write_random(line, i, false);
    else
      env.read(line, i);
  }
  env.drain(kDrain);

  // All trackers busy and a tail of requests to lines that are waiting
  for (unsigned i = 0; i < trackers + 8; i++) env.read(env.host_line(i % env.geo_.sets(), 2000), i);
  for (unsigned i = 0; i < 40; i++) env.read(env.host_line(i % 8, 2000), i + 1);
  env.drain(kDrain);
  return finish(env);
}

// FINDING 4: a request one cycle after its line's install pass, by sweeping the delay
bool test_install_race(Env& env) {
  start(env);
  env.knobs.watchdog = 3000;
  env.knobs.go_min = 6;
  env.knobs.go_max = 6;
  env.knobs.data_min = 2;
  env.knobs.data_max = 2;
  env.knobs.pool_min = 1;
  env.knobs.pool_max = 1;
  env.knobs.hbm_min = 10;
  env.knobs.hbm_max = 10;
  env.knobs.bias_min = 2;
  env.knobs.bias_max = 2;
  uint64_t index = 0;
  for (unsigned variant = 0; variant < 4; variant++) {
    for (unsigned delay = 0; delay < 40; delay++) {
      unsigned set = (variant * 40 + delay) % env.geo_.sets();
      uint64_t line = variant == 2 ? env.dev_line(set, index, true) : env.host_line(set, index);
      index++;
      bool first_write = variant == 1 || variant == 3;
      if (first_write)
        env.write_random(line, 0, false);
      else
        env.read(line, 0);
      env.run_until([&] { return env.outstanding() == 1 && env.queued() == 0; }, 100, "the miss to be accepted");
      uint64_t start_cycle = env.now();
      // The second request arrives a fixed number of cycles after the first one
      env.read(line, 1, true, start_cycle + 8 + delay);
      if (variant >= 2) env.write_random(line, 0, false, start_cycle + 8 + delay);
      env.drain(5000);
    }
  }
  return finish(env);
}

// FINDING 11: several reads of one missing line are merged
bool test_merge(Env& env) {
  start(env);
  env.knobs.go_min = 80;
  env.knobs.go_max = 100;
  env.knobs.data_min = 80;
  env.knobs.data_max = 100;
  env.knobs.hbm_min = 80;
  env.knobs.hbm_max = 100;
  for (unsigned readers = 2; readers <= 8; readers++) {
    for (unsigned kind = 0; kind < 3; kind++) {
      unsigned set = 70 + readers;
      uint64_t line = kind == 0   ? env.host_line(set, kind)
                      : kind == 1 ? env.dev_line(set, kind, true)
                                  : env.dev_line(set, kind, false);
      for (unsigned i = 0; i < readers; i++) env.read(line, i);
      env.drain(kDrain);
      unsigned fills = lookup(env.fills, line);
      unsigned expected = kind == 2 ? 2 : 1;  // RdOwnNoData and its HBM read
      env.chk.check(fills == expected, "%u reads of one missing line (kind %u) made %u fill requests, expected %u",
                    readers, kind, fills, expected);
    }
  }
  return finish(env);
}

// POISON IN AND OUT
bool test_poison(Env& env) {
  start(env);
  unsigned set = 90;
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 3; kind++) {
    uint64_t line = kind == 0 ? env.host_line(set, index) : env.dev_line(set, index, kind == 1);
    index++;
    env.set_hbm_poison_once(line);
    serial(env, [&]() -> Op& { return env.read(line, 0); });
    serial(env, [&]() -> Op& { return env.read(line, 1); });
    serial(env, [&]() -> Op& { return env.write_random(line, 0, false); });
    serial(env, [&]() -> Op& { return env.read(line, 1); });
    serial(env, [&]() -> Op& { return env.write_random(line, 0, true); });
    serial(env, [&]() -> Op& { return env.read(line, 1); });
    env.chk.check(!env.model->arch(line).poison, "model: full-line write did not clear poison");
  }
  // Poisoned write data, partial then full
  for (unsigned kind = 0; kind < 3; kind++) {
    uint64_t line = kind == 0 ? env.host_line(set, index) : env.dev_line(set, index, kind == 1);
    index++;
    serial(env, [&]() -> Op& { return env.write(line, 0, env.rng.line(), 0xff00, true); });
    serial(env, [&]() -> Op& { return env.read(line, 1); });
    serial(env, [&]() -> Op& { return env.write(line, 0, env.rng.line(), 0xff, false); });
    serial(env, [&]() -> Op& { return env.read(line, 1); });
    serial(env, [&]() -> Op& { return env.write(line, 1, env.rng.line(), hdc::kFullMask, true); });
    serial(env, [&]() -> Op& { return env.read(line, 0); });
  }
  // A poisoned dirty line evicted and fetched again
  uint64_t victim = env.host_line(set + 1, 0);
  serial(env, [&]() -> Op& { return env.write(victim, 0, env.rng.line(), 0xf0f0, true); });
  for (unsigned i = 0; i < 2 * env.geo_.ways; i++)
    serial(env, [&]() -> Op& { return env.read(env.host_line(set + 1, 10 + i), i); });
  env.wait_vb_empty(kDrain);
  env.chk.check(env.model->memory(victim).poison, "poisoned dirty victim did not reach memory poisoned");
  serial(env, [&]() -> Op& { return env.read(victim, 0); });
  return finish(env);
}

// RANDOM TRAFFIC
struct Mix {
  double read_alloc = 0.45, read_noalloc = 0.05, write_partial = 0.30;  // rest full writes
  double write_poison = 0.02;
};

void randomize_knobs(Env& env) {
  Knobs& k = env.knobs;
  double ready[] = {1.0, 0.8, 0.5, 0.2};
  k.rsp_ready = ready[env.rng.below(4)];
  k.pull_ready = ready[env.rng.below(4)];
  k.d2h_ready = ready[env.rng.below(4)];
  k.pool_rd_ready = ready[env.rng.below(4)];
  k.hbm_rd_ready = ready[env.rng.below(4)];
  k.bias_ready = ready[env.rng.below(4)];
  k.go_min = unsigned(env.rng.range(1, 20));
  k.go_max = k.go_min + unsigned(env.rng.range(0, 200));
  k.data_min = unsigned(env.rng.range(1, 20));
  k.data_max = k.data_min + unsigned(env.rng.range(0, 200));
  k.pool_max = unsigned(env.rng.range(1, 4));
  k.wdata_max = unsigned(env.rng.range(1, 8));
  k.hbm_min = unsigned(env.rng.range(2, 30));
  k.hbm_max = k.hbm_min + unsigned(env.rng.range(0, 150));
  k.hbm_rsp_hold = env.rng.chance(0.5) ? 0.3 : 0.0;
  k.bias_max = unsigned(env.rng.range(1, 20));
  k.grant_max = unsigned(env.rng.range(1, 60));
  k.retire_max = unsigned(env.rng.range(4, 300));
  k.go_e_for_shared = double(env.rng.below(5)) / 4;
  k.go_m_for_own = double(env.rng.below(3)) / 2;
  k.fill_poison = 0.01;
  k.hbm_poison = 0.01;
  env.chk.info("knobs: ready rsp %.1f pull %.1f d2h %.1f pool %.1f hbm %.1f bias %.1f, go %u-%u, data %u-%u, "
               "hbm %u-%u, grant <=%u, retire <=%u, GO-E %.2f",
               k.rsp_ready, k.pull_ready, k.d2h_ready, k.pool_rd_ready, k.hbm_rd_ready, k.bias_ready, k.go_min,
               k.go_max, k.data_min, k.data_max, k.hbm_min, k.hbm_max, k.grant_max, k.retire_max,
               k.go_e_for_shared);
}

std::vector<uint64_t> random_lines(Env& env) {
  std::vector<uint64_t> lines;
  unsigned ways = env.geo_.ways;
  // Hot sets with more lines than ways, and lines spread over the bank
  for (unsigned hot = 0; hot < 4; hot++) {
    unsigned set = unsigned(env.rng.below(env.geo_.sets()));
    for (unsigned i = 0; i < ways + ways / 2; i++) {
      unsigned what = unsigned(env.rng.below(4));
      lines.push_back(what == 0 ? env.dev_line(set, 3000 + hot * 64 + i, true)
                      : what == 1 ? env.dev_line(set, 3000 + hot * 64 + i, false)
                                  : env.host_line(set, 3000 + hot * 64 + i));
    }
  }
  for (unsigned i = 0; i < 200; i++) {
    unsigned set = unsigned(env.rng.below(env.geo_.sets()));
    unsigned what = unsigned(env.rng.below(4));
    lines.push_back(what == 0 ? env.dev_line(set, 4000 + i, true)
                    : what == 1 ? env.dev_line(set, 4000 + i, false)
                                : env.host_line(set, 4000 + i));
  }
  return lines;
}

void random_ops(Env& env, const std::vector<uint64_t>& lines, unsigned count, const Mix& mix) {
  // The first lines of the first hot set take a share of the traffic, so that
  // operations on one line overlap.
  double hot_share = double(env.rng.below(4)) / 10;
  for (unsigned i = 0; i < count; i++) {
    uint64_t line = env.rng.chance(hot_share) ? lines[env.rng.below(6)] : lines[env.rng.below(lines.size())];
    unsigned port = unsigned(env.rng.below(env.geo_.ports));
    double pick = double(env.rng.below(1000)) / 1000;
    uint64_t not_before = env.rng.chance(0.05) ? env.now() + env.rng.below(200) : 0;
    if (pick < mix.read_alloc) {
      env.read(line, port, true, not_before);
    } else if (pick < mix.read_alloc + mix.read_noalloc) {
      env.read(line, port, false, not_before);
    } else {
      bool full = pick >= mix.read_alloc + mix.read_noalloc + mix.write_partial;
      Op& op = env.write_random(line, port, full, not_before);
      op.wpoison = env.rng.chance(mix.write_poison);
    }
  }
}

bool test_random(Env& env) {
  start(env);
  randomize_knobs(env);
  std::vector<uint64_t> lines = random_lines(env);
  Mix mix;
  unsigned rounds = 10;
  for (unsigned round = 0; round < rounds; round++) {
    random_ops(env, lines, 600, mix);
    env.drain(kDrain * 4);
    if (round == rounds / 2) randomize_knobs(env);
  }
  env.chk.info("%zu fill requests, %u dirty and %u notice victims", env.fills.size(), env.vb_dirty_allocs,
               env.vb_notice_allocs);
  return finish(env);
}

// RESET IN MID-TRAFFIC
bool test_reset(Env& env) {
  start(env);
  randomize_knobs(env);
  std::vector<uint64_t> lines = random_lines(env);
  Mix mix;
  for (unsigned round = 0; round < 3; round++) {
    random_ops(env, lines, 400, mix);
    env.steps(unsigned(env.rng.range(50, 1500)));
    env.chk.info("reset with %zu operations outstanding", env.outstanding());
    env.reset_pulse(unsigned(env.rng.range(1, 6)));
    // A request waits from the first cycle after reset, and is taken once init is done
    Op& first = env.read(lines[env.rng.below(lines.size())], 0);
    uint64_t release = env.now();
    env.wait_init(200);
    env.chk.check(env.now() - release <= 200, "init_done_o came %llu cycles after reset",
                  (unsigned long long)(env.now() - release));
    env.drain(kDrain);
    env.chk.info("first request after reset accepted %lld cycles after init_done_o",
                 (long long)first.accept_cycle - (long long)env.init_cycle);
    random_ops(env, lines, 200, mix);
    env.drain(kDrain);
  }
  return finish(env);
}

// TESTBENCH SELF-TEST: faults planted in the testbench's own agents must be caught
bool test_selftest(Env& env) {
  start(env);
  env.chk.max_errors = 1000;
  unsigned set = 12;
  uint64_t index = 0;
  struct Case {
    const char* name;
    std::function<void()> run;
  };
  Case cases[] = {
      {"corrupted host fill",
       [&] {
         env.sabotage_fill = 1;
         serial(env, [&]() -> Op& { return env.read(env.host_line(set, index++), 0); });
       }},
      {"corrupted HBM fill",
       [&] {
         env.sabotage_fill = 1;
         serial(env, [&]() -> Op& { return env.read(env.dev_line(set, index++, true), 0); });
       }},
      {"corrupted write data",
       [&] {
         uint64_t line = env.host_line(set, index++);
         env.sabotage_wdata = 1;
         serial(env, [&]() -> Op& { return env.write_random(line, 0, false); });
         serial(env, [&]() -> Op& { return env.read(line, 1); });
       }},
      {"lost write-back",
       [&] {
         uint64_t line = env.host_line(set + 1, index++);
         serial(env, [&]() -> Op& { return env.write_random(line, 0, true); });
         env.sabotage_writeback = 1;
         for (unsigned i = 0; i < 2 * env.geo_.ways; i++)
           serial(env, [&]() -> Op& { return env.read(env.host_line(set + 1, 100 + index++), i); });
         env.wait_vb_empty(kDrain);
         serial(env, [&]() -> Op& { return env.read(line, 1); });
       }},
      {"corrupted snoop data",
       [&] {
         uint64_t line = env.host_line(set + 2, index++);
         serial(env, [&]() -> Op& { return env.write_random(line, 0, true); });
         env.sabotage_snoop = 1;
         env.snoop(line, kSnpCur);
         env.drain(kDrain);
       }},
      {"response withheld",
       [&] {
         env.knobs.watchdog = 2000;
         env.knobs.rsp_ready = 0.0;
         try {
           serial(env, [&]() -> Op& { return env.read(env.host_line(set, index++), 0); });
         } catch (const std::exception&) {
         }
         env.reset_pulse(4);
         env.wait_init(200);
         env.knobs.rsp_ready = 1.0;
       }},
  };
  bool ok = true;
  for (Case& item : cases) {
    unsigned before = env.chk.errors;
    env.chk.quiet = true;
    item.run();
    env.chk.quiet = false;
    unsigned caught = env.chk.errors - before;
    env.chk.errors = before;
    env.chk.info("planted fault '%s': %u errors raised", item.name, caught);
    if (!caught) {
      env.chk.error("planted fault '%s' was not caught", item.name);
      ok = false;
    }
  }
  return ok;
}

}  // namespace

void randomize_bank_knobs(Env& env) { randomize_knobs(env); }
std::vector<uint64_t> random_bank_lines(Env& env) { return random_lines(env); }
void random_bank_ops(Env& env, const std::vector<uint64_t>& lines, unsigned count) {
  random_ops(env, lines, count, Mix());
}

// SNOOP, SELF-SNOOP AND MAINTENANCE TESTS
bool test_snoop_states(Env& env);
bool test_write_snoop_same_line(Env& env);
bool test_snoop_after_go(Env& env);
bool test_snoop_no_go(Env& env);
bool test_snoop_victim(Env& env);
bool test_snoop_contain(Env& env);
bool test_snoop_poison(Env& env);
bool test_snoop_ecc(Env& env);
bool test_snoop_dropped_lock(Env& env);
bool test_self_snoop(Env& env);
bool test_self_snoop_wait(Env& env);
bool test_self_snoop_busy(Env& env);
bool test_self_snoop_stream(Env& env);
bool test_self_snoop_parked(Env& env);
bool test_maint_line(Env& env);
bool test_maint_way(Env& env);
bool test_maint_own(Env& env);
bool test_scrub(Env& env);
bool test_random_mix(Env& env);

// DEVICE-MEMORY FILL TESTS
bool test_fill_depth(Env& env);
bool test_fill_reserve(Env& env);

// ERROR INJECTION TESTS
bool test_ecc_granule(Env& env);
bool test_tag_ecc(Env& env);
bool test_data_ecc(Env& env);
bool test_ecc_full_wait(Env& env);
bool test_ecc_order(Env& env);
bool test_fixup_full(Env& env);

// DESIGN REVIEW TESTS
bool test_replay_younger_write(Env& env);
bool test_snoop_parked_lock_drop(Env& env);
bool test_park_order(Env& env);
bool test_park_release(Env& env);
bool test_park_full_replays(Env& env);

// WAIT-BUFFER HAZARD TESTS
bool test_park_next_cycle(Env& env);
bool test_park_release_insert(Env& env);
bool test_park_full(Env& env);
bool test_park_leave(Env& env);
bool test_park_leave_same_cycle(Env& env);
bool test_park_leave_two(Env& env);
bool test_park_leave_two_write(Env& env);
bool test_park_replay_younger(Env& env);

// LINE BUFFER OFFER TESTS
bool test_line_buffer_offer(Env& env);

// REFERENCE MODEL TESTS
bool test_model_order(Env& env);
bool test_model_fill_poison(Env& env);
bool test_hold_set_full(Env& env);
bool test_hold_notice_full(Env& env);
bool test_hold_dirty_full(Env& env);

bool test_review2_error_younger(Env& env);
bool test_review2_wait_reuse(Env& env);
bool test_review2_line_buffer_last(Env& env);
// WAIT BUFFER FREE TESTS
bool test_park_free_next(Env& env);
// WAITS KEYED TO A TRACKER
bool test_wait_key_lookup(Env& env);
bool test_wait_key_offer(Env& env);
// SELF-SNOOP ORDER POINT IN THE MODEL
bool test_model_point(Env& env);
// LINE BUFFER WAIT TESTS
bool test_lb_wait_self_snoop(Env& env);
// ORDER OF READS OF ONE LINE
bool test_order_curr_alloc(Env& env);

// WOKEN SNOOP TESTS
bool test_snoop_wake_busy_set(Env& env);

// PASS INPUT BUFFER TESTS
bool test_pass_buf_snoop(Env& env);
bool test_pass_buf_self_snoop(Env& env);
bool test_pass_buf_maint(Env& env);
bool test_pass_buf_back_to_back(Env& env);
bool test_pass_buf_reset(Env& env);

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
    if (!strcmp(argv[i], "+verbose")) verbose = true;
  }
  std::map<std::string, std::function<bool(Env&)>> tests = {
      {"miss-hit", test_miss_hit},       {"write", test_write},         {"evict", test_evict},
      {"noalloc", test_noalloc},         {"two-writes", test_two_writes}, {"stride", test_stride},
      {"install-race", test_install_race}, {"merge", test_merge},       {"poison", test_poison},
      {"random", test_random},           {"reset", test_reset},         {"ecc-granule", test_ecc_granule},
      {"selftest", test_selftest}, {"tag-ecc", test_tag_ecc},         {"data-ecc", test_data_ecc},   {"ecc-full-wait", test_ecc_full_wait},
      {"ecc-order", test_ecc_order},
      {"snoop-states", test_snoop_states},
      {"write-snoop-same-line", test_write_snoop_same_line},
      {"snoop-after-go", test_snoop_after_go},
      {"snoop-no-go", test_snoop_no_go},
      {"snoop-victim", test_snoop_victim},
      {"snoop-contain", test_snoop_contain},
      {"snoop-poison", test_snoop_poison},
      {"snoop-ecc", test_snoop_ecc},
      {"snoop-dropped-lock", test_snoop_dropped_lock},
      {"self-snoop", test_self_snoop},
      {"self-snoop-wait", test_self_snoop_wait},
      {"self-snoop-busy", test_self_snoop_busy},
      {"self-snoop-stream", test_self_snoop_stream},
      {"self-snoop-parked", test_self_snoop_parked},
      {"maint-line", test_maint_line},
      {"maint-way", test_maint_way},
      {"maint-own", test_maint_own},
      {"scrub", test_scrub},
      {"random-mix", test_random_mix},
      {"fill-depth", test_fill_depth},
      {"fill-reserve", test_fill_reserve},
      {"fixup-full", test_fixup_full},
      {"replay-younger-write", test_replay_younger_write},
      {"snoop-parked-lock-drop", test_snoop_parked_lock_drop},
      {"park-next-cycle", test_park_next_cycle},
      {"park-release-insert", test_park_release_insert},
      {"park-order", test_park_order},
      {"park-leave", test_park_leave},
      {"park-leave-same-cycle", test_park_leave_same_cycle},
      {"park-leave-two", test_park_leave_two},
      {"park-leave-two-write", test_park_leave_two_write},
      {"park-replay-younger", test_park_replay_younger},
      {"park-release", test_park_release},
      {"park-full-replays", test_park_full_replays},
      {"park-full", test_park_full},
      {"line-buffer-offer", test_line_buffer_offer},
      {"model-order", test_model_order},
      {"model-fill-poison", test_model_fill_poison},
      {"hold-set-full", test_hold_set_full},
      {"hold-notice-full", test_hold_notice_full},
      {"hold-dirty-full", test_hold_dirty_full},
      {"review2-error-younger", test_review2_error_younger},
      {"review2-wait-reuse", test_review2_wait_reuse},
      {"review2-line-buffer-last", test_review2_line_buffer_last},
      {"park-free-next", test_park_free_next},
      {"wait-key-lookup", test_wait_key_lookup},
      {"wait-key-offer", test_wait_key_offer},
      {"model-point", test_model_point},
      {"lb-wait-self-snoop", test_lb_wait_self_snoop},
      {"order-curr-alloc", test_order_curr_alloc},
      {"snoop-wake-busy-set", test_snoop_wake_busy_set},
      {"pass-buf-snoop", test_pass_buf_snoop},
      {"pass-buf-self-snoop", test_pass_buf_self_snoop},
      {"pass-buf-maint", test_pass_buf_maint},
      {"pass-buf-back-to-back", test_pass_buf_back_to_back},
      {"pass-buf-reset", test_pass_buf_reset},
  };
  if (name.empty()) {
    printf("usage: simv +test=NAME [+seed=N] [+verbose]; tests:");
    for (const auto& entry : tests) printf(" %s", entry.first.c_str());
    printf("\n");
    return 2;
  }
  auto found = tests.find(name);
  if (found == tests.end()) {
    printf("FAIL: no bank test named %s\n", name.c_str());
    return 1;
  }
  Env env(argc, argv, seed);
  env.chk.verbose = verbose;
  bool ok = false;
  try {
    ok = found->second(env);
  } catch (const std::exception& failure) {
    env.chk.error("test stopped: %s", failure.what());
    ok = false;
  }
  bool passed = ok && env.chk.errors == 0;
  printf("bank test %s seed %llu: %s after %llu cycles, %u errors\n", name.c_str(), (unsigned long long)seed,
         passed ? "PASS" : "FAIL", (unsigned long long)env.now(), env.chk.errors);
  return passed ? 0 : 1;
}
