#include <algorithm>

#include "hdc_tb.h"

namespace hdc {

// HELPERS

static unsigned max_size() { return kLarge ? 6 : 5; }
static unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }  // len of one full line

static uint64_t host_line(unsigned n) { return (kHostBase >> kLineShift) + n; }
static uint64_t device_line(unsigned page, unsigned n) { return (kDevmemBase >> kLineShift) + page * 64 + n; }

static bool settle(Env& env) { return env.quiesce(); }

static uint64_t requests(Env& env, unsigned op) { return env.host.request_count[op]; }

static bool expect_count(Env& env, unsigned op, uint64_t before, uint64_t want, const char* why) {
  uint64_t got = requests(env, op) - before;
  return env.chk.check(got == want, "%s: %llu %s requests, expected %llu", why, (unsigned long long)got, d2h_req_name(op),
                       (unsigned long long)want);
}

// One full line read on port 0
static AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port = 0, unsigned cache = 0xf) {
  return env.read(port, 0, line << kLineShift, line_beats(), max_size(), kIncr, cache);
}

static AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port = 0, bool full = true, double poison = 0.0) {
  return env.write(port, 1, line << kLineShift, line_beats(), max_size(), kIncr, poison, full);
}

// Lines that share a set with the given line
static uint64_t same_set(Env& env, uint64_t line, unsigned k) { return line + uint64_t(k) * env.build.sets(); }

// DIRECTED: HOST MEMORY

HDC_TEST(read_miss_hit) {
  if (!env.start()) return false;
  uint64_t line = host_line(3);
  uint64_t shared = requests(env, kRdShared);
  read_line(env, line);
  if (!settle(env)) return false;
  expect_count(env, kRdShared, shared, 1, "read miss of host memory");
  read_line(env, line, kPorts - 1);
  if (!settle(env)) return false;
  expect_count(env, kRdShared, shared, 1, "read hit after the miss");
  return env.drain();
}

HDC_TEST(idle_read_hit_latency) {
  if (!env.start()) return false;
  uint64_t line = host_line(40);
  read_line(env, line);
  if (!settle(env)) return false;
  env.read_latency.clear();
  for (unsigned i = 0; i < 8; i++) {
    env.read(i % kPorts, i, (line << kLineShift) + 8 * i, 0, 3);
    if (!settle(env)) return false;
  }
  uint64_t worst = *std::max_element(env.read_latency.begin(), env.read_latency.end());
  env.print_figure("idle read hit, AR to first R beat", double(worst), "cycles", "<= 12");
  env.chk.check(worst <= 12, "idle read hit took %llu cycles from AR to the first R beat, limit 12", (unsigned long long)worst);
  return true;
}

HDC_TEST(write_miss_hit) {
  if (!env.start()) return false;
  uint64_t own = requests(env, kRdOwn);
  write_line(env, host_line(7), 0, true);
  write_line(env, host_line(8), 0, false);
  if (!settle(env)) return false;
  expect_count(env, kRdOwn, own, 2, "full and partial write misses");
  write_line(env, host_line(7), kPorts - 1, false);
  env.write(0, 2, (host_line(8) << kLineShift) + 5, 0, 0);
  if (!settle(env)) return false;
  expect_count(env, kRdOwn, own, 2, "write hits on M lines");
  read_line(env, host_line(7));
  read_line(env, host_line(8), kPorts - 1);
  if (!settle(env)) return false;
  return env.drain();
}

HDC_TEST(evictions) {
  if (!env.start()) return false;
  env.host.knobs.go_e_for_shared = 1.0;
  uint64_t base = host_line(64);
  for (unsigned k = 0; k < env.build.ways; k++) write_line(env, same_set(env, base, k), k % kPorts, k & 1);
  for (unsigned k = 0; k < env.build.ways; k++) read_line(env, same_set(env, base + 1, k), k % kPorts);
  if (!settle(env)) return false;
  uint64_t dirty = requests(env, kDirtyEvict), clean = requests(env, kCleanEvict);
  for (unsigned k = env.build.ways; k < 3 * env.build.ways; k++) {
    read_line(env, same_set(env, base, k), k % kPorts);
    read_line(env, same_set(env, base + 1, k), k % kPorts);
  }
  if (!settle(env)) return false;
  env.chk.check(requests(env, kDirtyEvict) - dirty >= env.build.ways, "conflict reads evicted %llu dirty lines, expected %u",
                (unsigned long long)(requests(env, kDirtyEvict) - dirty), env.build.ways);
  env.chk.check(requests(env, kCleanEvict) - clean >= env.build.ways, "conflict reads sent %llu CleanEvicts for E lines, expected %u",
                (unsigned long long)(requests(env, kCleanEvict) - clean), env.build.ways);
  return env.drain();
}

HDC_TEST(no_allocate_read) {
  if (!env.start()) return false;
  uint64_t line = host_line(90);
  uint64_t curr = requests(env, kRdCurr), shared = requests(env, kRdShared);
  read_line(env, line, 0, 0x3);
  if (!settle(env)) return false;
  read_line(env, line, 0, 0x0);
  if (!settle(env)) return false;
  expect_count(env, kRdCurr, curr, 2, "two no-allocate read misses");
  read_line(env, line, 0, 0xf);
  if (!settle(env)) return false;
  read_line(env, line, 0, 0x3);
  if (!settle(env)) return false;
  expect_count(env, kRdShared, shared, 1, "allocating read after no-allocate reads");
  expect_count(env, kRdCurr, curr, 2, "no-allocate read that hits");
  return env.drain();
}

// DIRECTED: DEVICE MEMORY

static bool device_memory_case(Env& env, bool device_bias) {
  for (unsigned page = 0; page < 4; page++) env.model.set_bias(page, device_bias);
  if (!env.start()) return false;
  uint64_t own = requests(env, kRdOwnNoData);
  uint64_t fills = env.hbm.reads;
  read_line(env, device_line(0, 1));
  read_line(env, device_line(1, 2), 0, 0x0);
  write_line(env, device_line(2, 3), kPorts - 1, true);
  write_line(env, device_line(3, 4), kPorts - 1, false);
  if (!settle(env)) return false;
  expect_count(env, kRdOwnNoData, own, device_bias ? 0 : 4, device_bias ? "device-bias misses" : "host-bias misses");
  env.chk.check(env.hbm.reads - fills >= 3, "device memory misses made %llu HBM reads, expected at least 3",
                (unsigned long long)(env.hbm.reads - fills));
  read_line(env, device_line(2, 3));
  read_line(env, device_line(3, 4));
  if (!settle(env)) return false;

  // Two E lines and two M lines leave in the drain
  // Host-bias M lines come back through the host, which writes them over the host memory port
  uint64_t dirty = requests(env, kDirtyEvict), clean = requests(env, kCleanEvict);
  uint64_t victim_writes = env.hbm_writes_by_client[1], host_writes = env.hbm_writes_by_client[3];
  bool drained = env.drain();
  expect_count(env, kDirtyEvict, dirty, device_bias ? 0 : 2, "dirty evictions");
  expect_count(env, kCleanEvict, clean, device_bias ? 0 : 2, "clean evictions");
  env.chk.check(env.hbm_writes_by_client[1] - victim_writes == (device_bias ? 2 : 0), "the drain made %llu victim HBM writes, expected %u",
                (unsigned long long)(env.hbm_writes_by_client[1] - victim_writes), device_bias ? 2u : 0u);
  env.chk.check(env.hbm_writes_by_client[3] - host_writes == (device_bias ? 0 : 2),
                "the drain made %llu host memory port writes to HBM, expected %u",
                (unsigned long long)(env.hbm_writes_by_client[3] - host_writes), device_bias ? 0u : 2u);
  return drained;
}

HDC_TEST(device_miss_device_bias) { return device_memory_case(env, true); }
HDC_TEST(device_miss_host_bias) { return device_memory_case(env, false); }

// The host keeps exactly one D2H credit of each channel with the device. A
// fresh one follows each message, which the credit rules allow.
HDC_TEST(one_d2h_credit) {
  env.host.knobs.req_credits = 1;
  env.host.knobs.rsp_credits = 1;
  env.host.knobs.data_credits = 1;
  if (!env.start()) return false;
  uint64_t line = host_line(700);
  uint64_t shared = requests(env, kRdShared);
  read_line(env, line);
  if (!settle(env)) return false;
  expect_count(env, kRdShared, shared, 1, "read miss with one request credit");

  // Dirty lines of one set, so the drain sends their EVICT data one credit at a time
  for (unsigned k = 0; k < 4; k++) write_line(env, same_set(env, line + 1, k), k % kPorts);
  if (!settle(env)) return false;
  return env.drain();
}

// POISON

HDC_TEST(poison_host_fill) {
  if (!env.start()) return false;
  uint64_t line = host_line(300);
  env.host.poison_fills.insert(line);
  MemLine m = env.host.read(line);
  env.host.write(line, m.data, true);
  read_line(env, line);
  if (!settle(env)) return false;
  read_line(env, line, kPorts - 1);
  if (!settle(env)) return false;
  env.chk.check(env.model.poisoned_beats > 0, "no poisoned beat was checked");
  return env.drain();
}

HDC_TEST(poison_hbm_read) {
  if (!env.start()) return false;
  uint64_t a = device_line(5, 0), b = device_line(5, 1);

  // Line a is poisoned in HBM itself, line b gets SLVERR on every read
  MemLine pa = env.hbm.read(env.model.hbm_addr(a));
  pa.poison = true;
  env.hbm.put(env.model.hbm_addr(a), pa);
  env.hbm.error_reads[env.model.hbm_addr(b) >> kLineShift] = kSlvErr;
  env.model.poison_line(b);
  read_line(env, a);
  read_line(env, b);
  if (!settle(env)) return false;
  read_line(env, a, kPorts - 1);
  read_line(env, b, kPorts - 1);
  if (!settle(env)) return false;
  env.chk.check(env.model.poisoned_beats >= 4 * (line_beats() + 1), "poisoned HBM reads gave %llu checked poisoned beats",
                (unsigned long long)env.model.poisoned_beats);
  env.model.forget(b);
  return env.drain();
}

HDC_TEST(poison_write_rules) {
  if (!env.start()) return false;
  uint64_t host = host_line(500), device = device_line(6, 0);
  for (uint64_t line : {host, device}) {
    write_line(env, line, 0, false, 1.0);  // WUSER poison
    if (!settle(env)) return false;
    read_line(env, line);
    env.write(0, 3, (line << kLineShift) + 8, 0, 3);  // partial write keeps the poison
    if (!settle(env)) return false;
    read_line(env, line, kPorts - 1);
    if (!settle(env)) return false;
    write_line(env, line, 0, true, 0.0);  // full-line write clears it
    if (!settle(env)) return false;
    read_line(env, line, kPorts - 1);
    if (!settle(env)) return false;
  }
  return env.drain();
}

// RESET

HDC_TEST(first_access_after_init) {
  env.reset_assert();
  env.cycles(5);
  uint64_t line = host_line(900);
  for (unsigned p = 0; p < kPorts; p++) read_line(env, line + p, p);
  write_line(env, line + 8, 0, true);
  env.reset_release();
  uint64_t released = env.cycle();
  uint64_t first_ready = 0;
  uint64_t last_not_done = released;
  bool done = false;
  while (!done && env.cycle() < released + 400 && !env.chk.stop()) {
    env.apb.read(reg::kStatus, [&](uint32_t value, bool) {
      if (value & reg::kStatusInitDone)
        done = true;
      else
        last_not_done = env.cycle();
    });
    while (!env.apb.idle() && !env.chk.stop()) {
      env.step();
      if (!first_ready && (env.top->acc_arready_o || env.top->acc_awready_o)) first_ready = env.cycle();
    }
  }
  env.chk.check(done, "STATUS.INIT_DONE never set");
  env.chk.check(!first_ready || first_ready > last_not_done, "a port was ready at cycle %llu, before STATUS.INIT_DONE (clear at %llu)",
                (unsigned long long)first_ready, (unsigned long long)last_not_done);
  env.chk.check(env.cycle() - released <= 210, "STATUS.INIT_DONE took %llu cycles", (unsigned long long)(env.cycle() - released));
  if (!settle(env)) return false;
  return true;
}

HDC_TEST(reset_mid_traffic) {
  if (!env.start()) return false;
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < 48; i++) lines.push_back(i < 32 ? host_line(2000 + i * 7) : device_line(8 + i % 4, i));
  for (unsigned round = 0; round < 2; round++) {
    for (unsigned i = 0; i < 200; i++) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
    env.cycles(300 + env.rng.below(600));
    env.reset_assert();
    env.cycles(4 + env.rng.below(8));
    env.model.resync({});
    if (!env.start()) return false;
  }
  for (unsigned i = 0; i < 200; i++) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
  if (!settle(env)) return false;
  return env.drain();
}

}  // namespace hdc
