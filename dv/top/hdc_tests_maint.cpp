#include <algorithm>
#include <set>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

static uint64_t requests(Env& env, unsigned op) { return env.host.request_count[op]; }

// LINES OF EVERY KIND
// Host memory lines, lines of a host-bias page and of a device-bias page, each
// dirty or clean, inside a range and just outside it. Background traffic runs
// on host memory lines of other sets, so it evicts none of them.

struct MaintLines {
  uint64_t host_base, device_base;  // first line of each range, 64 lines each
  std::vector<uint64_t> inside, outside;
  std::set<uint64_t> dirty;
};

static const uint64_t kHostPage = 400, kDevicePage = 401;

static MaintLines maint_lines(Env& env) {
  MaintLines m;
  m.host_base = host_line(env.build.sets() * 4 + 160);
  m.device_base = device_line(kHostPage, 0);
  for (unsigned n = 0; n < 32; n++) {
    m.inside.push_back(m.host_base + n);
    m.inside.push_back(m.device_base + n * 4);  // the host-bias page and the device-bias page after it
  }
  m.outside = {m.host_base - 1, m.host_base + 64, m.device_base - 1, m.device_base + 128};
  return m;
}

static bool fill_lines(Env& env, UnitBench& tb, MaintLines& m) {
  unsigned n = 0;
  for (uint64_t line : m.inside) {
    if (n % 3 == 1) {
      write_line(env, line, n % kPorts, n % 16, n % 2 == 0);
      m.dirty.insert(line);
    } else {
      read_line(env, line, n % kPorts, n % 16);
    }
    n++;
  }
  for (uint64_t line : m.outside) write_line(env, line, n++ % kPorts, 3);
  return tb.settle();
}

static std::vector<uint64_t> traffic_lines(Env& env) {
  std::vector<uint64_t> lines;
  for (unsigned k = 0; k < 24; k++) lines.push_back(host_line(200 + k));
  (void)env;
  return lines;
}

// Random bursts on the traffic lines until done() holds
static bool traffic_until(Env& env, UnitBench& tb, const std::function<bool()>& done, uint64_t limit) {
  std::vector<uint64_t> lines = traffic_lines(env);
  uint64_t end = env.cycle() + limit;
  while (!done() && !env.chk.stop()) {
    if (env.cycle() > end) return env.chk.check(false, "timed out with traffic running");
    for (unsigned p = 0; p < kPorts; p++)
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() < 8) env.random_burst(p, env.rng.chance(0.5), lines);
    tb.run(1 + env.rng.below(4));
  }
  return !env.chk.stop();
}

static void set_pages(Env& env) {
  env.model.set_bias(kHostPage, false);
  env.model.set_bias(kDevicePage, true);
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  env.host.knobs.go_e_for_shared = 0.5;
}

// Runs one command over the host range and one over the device range, with traffic
static bool two_commands(Env& env, UnitBench& tb, const MaintLines& m, uint32_t cmd, bool check_busy) {
  for (uint64_t base : {m.host_base, m.device_base}) {
    uint64_t size = base == m.host_base ? 32 * 64 : 128 * 64;
    if (!env.chk.check(tb.maint(cmd, base << kLineShift, size), "MAINT_CMD answered PSLVERR")) return false;
    if (check_busy) {
      uint32_t status = tb.read(kMaintStatus);
      if (status & kMaintBusy)
        env.chk.check(!tb.write(kMaintCmd, cmd), "MAINT_CMD while MAINT_STATUS.BUSY did not answer PSLVERR");
      else
        env.chk.info("the command finished before MAINT_STATUS was read");
    }
    bool idle = false;
    if (!traffic_until(
            env, tb,
            [&] {
              if (env.cycle() % 16) return false;
              idle = !(tb.read(kMaintStatus) & kMaintBusy);
              return idle;
            },
            100000))
      return false;
    uint32_t status = tb.read(kMaintStatus);
    env.chk.check(status & kMaintDone, "MAINT_STATUS 0x%08x: BUSY fell without DONE", status);
    tb.write(kMaintStatus, kMaintDone);
  }
  return tb.settle();
}

// FLUSH OF A RANGE

HDC_TEST(maint_flush_range) {
  UnitBench tb(env);
  set_pages(env);
  if (!env.start()) return false;
  env.chk.check(tb.read(kMaintStatus) == 0, "MAINT_STATUS is not 0 after reset");
  MaintLines m = maint_lines(env);
  if (!fill_lines(env, tb, m)) return false;

  // A written host-owned line is M whatever GO it got, a read one is E only on GO-E
  unsigned host_dirty = 0, host_clean_owned = 0, device_dirty = 0;
  for (uint64_t line : m.inside) {
    const HostLine* r = env.host.record(line);
    if (env.model.home(line) == kDeviceBias)
      device_dirty += m.dirty.count(line);
    else if (m.dirty.count(line))
      host_dirty++;
    else if (r && r->state == 2)
      host_clean_owned++;
  }
  uint64_t victim_writes = 0;
  auto seen = env.hbm.on_write;
  env.hbm.on_write = [&, seen](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (((id >> 8) & 3) == 1) victim_writes++;
    if (seen) seen(id, addr, data, strb, poison);
  };
  uint64_t dirty = requests(env, kDirtyEvict), clean = requests(env, kCleanEvict);
  tb.write(kDoneIrqEnable, kDoneIrqMaint);
  if (!two_commands(env, tb, m, 0, true)) return false;
  env.chk.check(requests(env, kDirtyEvict) - dirty == host_dirty, "flush sent %llu DirtyEvict for %u M host-owned lines",
                (unsigned long long)(requests(env, kDirtyEvict) - dirty), host_dirty);
  env.chk.check(requests(env, kCleanEvict) - clean == host_clean_owned, "flush sent %llu CleanEvict for %u E host-owned lines",
                (unsigned long long)(requests(env, kCleanEvict) - clean), host_clean_owned);
  env.chk.check(victim_writes == device_dirty, "flush made %llu HBM victim writes for %u M device-bias lines",
                (unsigned long long)victim_writes, device_dirty);
  for (uint64_t line : m.inside) maint_check_flushed(env.chk, env.model, env.host, line);
  for (uint64_t line : m.outside)
    if (env.model.home(line) != kDeviceBias)
      env.chk.check(env.host.device_owns(line), "line 0x%llx outside the range was flushed", (unsigned long long)line);
  env.chk.check(!tb.done_rise.empty(), "irq_done_o never rose with DONE_IRQ_ENABLE.MAINT set");
  env.chk.check(!tb.irq_done, "irq_done_o stays high after MAINT_STATUS.DONE was cleared");

  // A command of size 0 covers no line
  dirty = requests(env, kDirtyEvict);
  if (!tb.maint(0, m.outside[0] << kLineShift, 0) || !tb.wait_maint()) return false;
  env.chk.check(requests(env, kDirtyEvict) == dirty, "a flush of size 0 evicted a line");

  // The flushed lines miss and come back with their data
  for (unsigned n = 0; n < m.inside.size(); n += 3) read_line(env, m.inside[n], n % kPorts);
  if (!tb.settle()) return false;
  return env.drain();
}

// FLUSH OF THE WHOLE CACHE

HDC_TEST(maint_flush_whole) {
  UnitBench tb(env);
  set_pages(env);
  if (!env.start()) return false;
  MaintLines m = maint_lines(env);
  if (!fill_lines(env, tb, m)) return false;
  tb.write(kDoneIrqEnable, kDoneIrqMaint);

  // The range registers hold a range that the command must ignore
  if (!env.chk.check(tb.maint(kMaintWhole, kDrainBase, 64), "MAINT_CMD answered PSLVERR")) return false;
  env.chk.check(!tb.write(kMaintCmd, kMaintWhole), "MAINT_CMD while busy did not answer PSLVERR");
  bool done = false;
  if (!traffic_until(
          env, tb,
          [&] {
            if (env.cycle() % 16) return false;
            done = !(tb.read(kMaintStatus) & kMaintBusy);
            return done;
          },
          150000))
    return false;
  if (!tb.settle()) return false;
  env.chk.check(tb.irq_done, "irq_done_o low after a whole-cache flush with DONE_IRQ_ENABLE.MAINT set");
  for (uint64_t line : m.inside) maint_check_flushed(env.chk, env.model, env.host, line);
  for (uint64_t line : m.outside) maint_check_flushed(env.chk, env.model, env.host, line);
  tb.write(kMaintStatus, kMaintDone);
  tb.run(2);
  env.chk.check(!tb.irq_done, "irq_done_o stays high after MAINT_STATUS.DONE was cleared");
  return env.drain();
}

// INVALIDATE OF A RANGE

HDC_TEST(maint_invalidate_range) {
  UnitBench tb(env);
  set_pages(env);
  if (!env.start()) return false;
  MaintLines m = maint_lines(env);
  if (!fill_lines(env, tb, m)) return false;
  // Traffic runs on host memory lines of other sets, so it evicts nothing and writes no HBM line
  uint64_t writes = env.hbm.writes, evictions = requests(env, kDirtyEvict) + requests(env, kCleanEvict);
  if (!two_commands(env, tb, m, kMaintInval, true)) return false;
  env.chk.check(env.hbm.writes == writes, "invalidate made %llu HBM writes", (unsigned long long)(env.hbm.writes - writes));
  env.chk.check(requests(env, kDirtyEvict) + requests(env, kCleanEvict) == evictions, "invalidate sent %llu evictions",
                (unsigned long long)(requests(env, kDirtyEvict) + requests(env, kCleanEvict) - evictions));
  for (uint64_t line : m.inside) maint_invalidated(env.model, env.host, line);

  // Dirty data is gone: each line misses and reads memory as it was
  uint64_t shared = requests(env, kRdShared), own = requests(env, kRdOwnNoData), fills = env.hbm.reads;
  unsigned host_lines = 0, host_bias = 0;
  for (unsigned n = 0; n < m.inside.size(); n++) {
    uint64_t line = m.inside[n];
    read_line(env, line, n % kPorts, n % 16);
    unsigned home = env.model.home(line);
    host_lines += home == kHostMemory;
    host_bias += home == kHostBiasDevice;
  }
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdShared) - shared == host_lines, "reads after invalidate sent %llu RdShared for %u host lines",
                (unsigned long long)(requests(env, kRdShared) - shared), host_lines);
  env.chk.check(requests(env, kRdOwnNoData) - own == host_bias, "reads after invalidate sent %llu RdOwnNoData for %u host-bias lines",
                (unsigned long long)(requests(env, kRdOwnNoData) - own), host_bias);
  env.chk.check(env.hbm.reads > fills, "reads of invalidated device lines made no HBM read");
  env.chk.check(requests(env, kDirtyEvict) + requests(env, kCleanEvict) == evictions, "reads after invalidate evicted lines");

  // Lines outside the range kept their writes, which the drain checks
  return env.drain();
}

// INVALIDATE OF THE WHOLE CACHE

HDC_TEST(maint_invalidate_whole) {
  UnitBench tb(env);
  set_pages(env);
  if (!env.start()) return false;
  MaintLines m = maint_lines(env);
  if (!fill_lines(env, tb, m)) return false;
  uint64_t messages = env.host.requests, writes = env.hbm.writes;
  if (!env.chk.check(tb.maint(kMaintWhole | kMaintInval), "MAINT_CMD answered PSLVERR") || !tb.wait_maint()) return false;
  env.chk.check(env.host.requests == messages && env.hbm.writes == writes,
                "a whole-cache invalidate sent %llu host messages and %llu HBM writes",
                (unsigned long long)(env.host.requests - messages), (unsigned long long)(env.hbm.writes - writes));
  for (uint64_t line : env.model.touched()) maint_invalidated(env.model, env.host, line);
  uint64_t shared = requests(env, kRdShared);
  for (unsigned n = 0; n < m.outside.size(); n++) read_line(env, m.outside[n], n % kPorts);
  for (unsigned n = 0; n < m.inside.size(); n += 2) read_line(env, m.inside[n], n % kPorts);
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdShared) > shared, "reads after a whole-cache invalidate hit");
  return env.drain();
}

// PATROL SCRUBBER

static uint32_t corr_count(UnitBench& tb) { return tb.read(kErrCountCorr); }

// Starts the scrubber and samples the correctable count. Each pass reads one
// way, so a bank can find at most one event in every passes_per_event passes.
// Returns the cycles it took to see want.
static uint64_t patrol(Env& env, UnitBench& tb, unsigned interval, uint32_t want, uint64_t limit, unsigned passes_per_event) {
  tb.write(reg::kScrubInterval, interval);
  uint64_t start = env.cycle();
  tb.write(reg::kControl, 1);
  uint32_t seen = 0;
  while (seen < want && !env.chk.stop()) {
    uint64_t elapsed = env.cycle() - start;
    if (elapsed > limit) {
      env.chk.error("the scrubber found %u of %u planted errors in %llu cycles", seen, want, (unsigned long long)elapsed);
      return 0;
    }
    tb.run(50);
    seen = corr_count(tb);
    uint64_t passes = (env.cycle() - start) / interval + 1;
    env.chk.check(seen <= env.build.banks * (passes / passes_per_event + 1),
                  "%u corrected errors after %llu cycles, more than %llu passes per bank allow", seen,
                  (unsigned long long)(env.cycle() - start), (unsigned long long)passes);
  }
  return env.cycle() - start;
}

HDC_TEST(scrub_tag_patrol) {
  UnitBench tb(env);
  if (!env.start()) return false;
  if (!flip_rows(env, tag_rams(env), 1)) return false;
  const unsigned interval = 4;
  uint32_t planted = 128 * env.build.banks;
  // A bank takes one pass at a time, so intervals under 8 cycles give passes back to back
  uint64_t patrol_cycles = 128 * env.build.ways * std::max(interval, 8u);
  uint64_t took = patrol(env, tb, interval, planted, patrol_cycles + 2000, env.build.ways);
  if (!took) return false;
  env.print_figure("scrub patrol finding every tag row", double(took), "cycles", "one patrol");

  // Nothing more during a second patrol, and no access finds an error later
  tb.run(patrol_cycles + 500);
  env.chk.check(corr_count(tb) == planted, "the correctable count grew to %u after every planted error was fixed",
                corr_count(tb));
  tb.write(reg::kControl, 0);
  ErrRegs r = tb.read_errs();
  env.chk.check(((r.last_info >> 16) & 15) == kSrcTag && ((r.last_info >> 24) & 3) == kClassCorr,
                "last record 0x%08x is not a correctable tag event", r.last_info);
  env.chk.check((r.last_info & 0xff) != 0, "tag event recorded with syndrome 0");
  tb.clear_errs();
  for (unsigned n = 0; n < 64; n++) read_line(env, host_line(n * 7), n % kPorts);
  if (!tb.settle()) return false;
  tb.run(20);
  env.chk.check(corr_count(tb) == 0, "accesses after the patrol found %u correctable errors", corr_count(tb));
  return env.drain();
}

HDC_TEST(scrub_data_patrol) {
  UnitBench tb(env);
  if (!env.start()) return false;
  const unsigned lines = 40;
  for (unsigned n = 0; n < lines; n++) read_line(env, host_line(n * 13), n % kPorts);
  if (!tb.settle()) return false;
  if (!flip_rows(env, data_rams(env), 1)) return false;
  const unsigned interval = 3;
  uint64_t patrol_cycles = 128 * env.build.ways * std::max(interval, 8u);
  if (!patrol(env, tb, interval, lines, patrol_cycles + 2000, 1)) return false;
  tb.run(patrol_cycles + 500);
  env.chk.check(corr_count(tb) == lines, "the scrubber logged %u correctable events for %u lines", corr_count(tb), lines);
  ErrRegs r = tb.read_errs();
  env.chk.check(((r.last_info >> 16) & 15) == kSrcData, "last record 0x%08x is not a data event", r.last_info);
  tb.write(reg::kControl, 0);
  tb.clear_errs();
  for (unsigned n = 0; n < lines; n++) read_line(env, host_line(n * 13), n % kPorts);
  if (!tb.settle()) return false;
  tb.run(20);
  env.chk.check(corr_count(tb) == 0, "reads after the patrol found %u correctable errors", corr_count(tb));
  return env.drain();
}

// SCRUB_EN and a nonzero interval are both needed
HDC_TEST(scrub_gating) {
  UnitBench tb(env);
  if (!env.start()) return false;
  if (!flip_rows(env, tag_rams(env), 1)) return false;
  tb.write(reg::kScrubInterval, 2);
  tb.write(reg::kControl, 0);
  tb.run(6000);
  env.chk.check(corr_count(tb) == 0, "%u errors found with SCRUB_EN clear", corr_count(tb));
  tb.write(reg::kScrubInterval, 0);
  tb.write(reg::kControl, 1);
  tb.run(6000);
  env.chk.check(corr_count(tb) == 0, "%u errors found with SCRUB_INTERVAL 0", corr_count(tb));

  // A long interval: no more passes than it allows
  const unsigned interval = 500;
  tb.write(reg::kScrubInterval, interval);
  uint64_t start = env.cycle();
  tb.run(5 * interval);
  uint32_t seen = corr_count(tb);
  uint64_t passes = (env.cycle() - start) / interval + 1;
  env.chk.check(seen > 0, "no error found after %llu cycles at interval %u", (unsigned long long)(env.cycle() - start), interval);
  env.chk.check(seen <= (passes / env.build.ways + 1) * env.build.banks, "%u errors found in %llu cycles at interval %u", seen,
                (unsigned long long)(env.cycle() - start), interval);
  tb.write(reg::kControl, 0);
  uint32_t stopped = corr_count(tb);
  tb.run(4 * interval);
  env.chk.check(corr_count(tb) == stopped, "the scrubber went on after SCRUB_EN was cleared");
  return true;
}

// RESET

// Registers of the units after a reset alone
static bool unit_reset_values(Env& env, UnitBench& tb) {
  static const uint32_t zero_regs[] = {kMaintCmd,     kMaintStatus,   kMaintBaseLo,    kMaintBaseHi,     kMaintSizeLo,
                                       kMaintSizeHi,  kDoneIrqEnable, kFlipAddrLo,     kFlipAddrHi,      kFlipCmd,
                                       kFlipStatus,   kErrStatus,     kErrIrqEnable,   kErrCountCorr,    kErrCountUncorr,
                                       kErrCountFatal, kErrCountPoison, kErrFirstInfo, kErrFirstAddrLo, kErrFirstAddrHi,
                                       kErrLastInfo,  kErrLastAddrLo, kErrLastAddrHi};
  for (uint32_t addr : zero_regs) {
    bool error = false;
    uint32_t value = tb.read(addr, &error);
    env.chk.check(!error && value == 0, "register 0x%03x reads 0x%08x%s after reset, expected 0", addr, value,
                  error ? " with PSLVERR" : "");
  }
  env.chk.check(!env.top->irq_done_o && !env.top->irq_correctable_o && !env.top->irq_uncorrectable_o,
                "an interrupt is high after reset");
  return !env.chk.stop();
}

HDC_TEST(reset_units_alone) {
  UnitBench tb(env);
  if (!env.start()) return false;
  tb.write(kDoneIrqEnable, 3);
  tb.write(kErrIrqEnable, 0xf);
  tb.write_addr(kMaintBaseLo, 0x1234567840ull);
  tb.write(reg::kScrubInterval, 7);
  env.chk.check(tb.read(kDoneIrqEnable) == 3, "DONE_IRQ_ENABLE does not read back");
  env.chk.check(tb.read(kMaintBaseLo) == 0x34567840u && tb.read(kMaintBaseHi) == 0x12, "MAINT_BASE does not read back");
  env.reset_assert();
  for (unsigned n = 0; n < 6; n++) {
    env.step();
    env.chk.check(!env.top->irq_done_o, "irq_done_o high in reset");
  }
  if (!env.start()) return false;
  return unit_reset_values(env, tb);
}

// Reset while a flip runs, a maintenance command is busy and the scrubber is on
HDC_TEST(reset_mid_flip_maint_scrub) {
  UnitBench tb(env);
  const uint64_t page = 420;
  env.model.set_bias(page, false);
  env.model.set_bias(page + 1, true);
  env.host.knobs.latency = 200;
  if (!env.start()) return false;
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < 64; n += 3) {
    lines.push_back(device_line(page, n));
    lines.push_back(device_line(page + 1, n));
    lines.push_back(host_line(500 + n));
  }
  for (unsigned round = 0; round < 2 && !env.chk.stop(); round++) {
    for (unsigned i = 0; i < 120; i++) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
    tb.run(200);
    tb.write(reg::kScrubInterval, 3);
    tb.write(reg::kControl, 1);
    tb.push_flip(page_addr(page), round == 0);
    tb.maint(kMaintWhole, 0, 0);
    tb.run(60 + env.rng.below(200));
    uint32_t flip = tb.read(kFlipStatus), maint = tb.read(kMaintStatus);
    env.chk.info("reset with FLIP_STATUS 0x%08x and MAINT_STATUS 0x%08x", flip, maint);
    env.reset_assert();
    env.cycles(4 + env.rng.below(8));
    tb.flips.reset();
    env.model.resync({});
    if (!env.start()) return false;
    unit_reset_values(env, tb);
    env.chk.check(tb.read(reg::kControl) == 0, "CONTROL.SCRUB_EN survived the reset");
  }

  // The units work after the resets, under the bias HBM holds
  for (unsigned i = 0; i < 120; i++) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
  if (!tb.push_flip(page_addr(page + 1), !tb.flips.bias_after(page + 1)) || !tb.wait_flips()) return false;
  if (!tb.maint(0, device_line(page, 0) << kLineShift, 64 * 64) || !tb.wait_maint()) return false;
  if (!tb.settle()) return false;
  return env.drain();
}

// An APB access and an AXI read presented in the first cycle after reset ends
HDC_TEST(reset_first_cycle_unit_access) {
  UnitBench tb(env);
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, 3);
  env.reset_assert();
  env.cycles(5);
  read_line(env, host_line(77));
  env.reset_release();
  uint32_t value = 0xffffffff;
  bool done = false, error = true;
  env.apb.access(false, kFlipStatus, 0, [&](uint32_t data, bool err) {
    value = data;
    error = err;
    done = true;
  });
  if (!tb.until([&] { return done; }, 400, "an APB read presented as reset ended")) return false;
  env.chk.check(!error && value == 0, "FLIP_STATUS read as reset ended gave 0x%08x%s", value, error ? " with PSLVERR" : "");
  if (!tb.settle()) return false;
  env.chk.check(tb.read(kErrIrqEnable) == 0, "ERR_IRQ_ENABLE survived the reset");
  return true;
}

}  // namespace hdc
