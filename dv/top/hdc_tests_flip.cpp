#include <algorithm>
#include <map>
#include <set>
#include <string>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

static uint64_t requests(Env& env, unsigned op) { return env.host.request_count[op]; }

static void quick_host(Env& env) {
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
}

// One flip from its push to irq_done_o, in cycles
static uint64_t timed_flip(UnitBench& tb, uint64_t page, bool to_device) {
  Env& env = tb.env;
  tb.write(kFlipStatus, kFlipDone);
  size_t rises = tb.done_rise.size();
  if (!env.chk.check(tb.push_flip(page_addr(page), to_device), "FLIP_CMD for page %llu answered PSLVERR", (unsigned long long)page))
    return 0;
  uint64_t start = env.cycle();
  if (!tb.until([&] { return tb.done_rise.size() > rises; }, 60000, "irq_done_o after a flip")) return 0;
  uint64_t took = tb.done_rise.back() - start;
  tb.wait_flips();
  return took;
}

// IDLE PAGE, BOTH DIRECTIONS

HDC_TEST(flip_idle_page) {
  UnitBench tb(env);
  const uint64_t page = 40;
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;
  env.chk.check(tb.read(kFlipStatus) == 0, "FLIP_STATUS is not 0 after reset");
  env.chk.check(tb.write(kDoneIrqEnable, kDoneIrqFlip), "DONE_IRQ_ENABLE write answered PSLVERR");

  // Host to device: 64 RdOwnNoData, one table write, no install
  uint64_t own = requests(env, kRdOwnNoData), table = tb.flips.table_writes;
  if (!env.chk.check(tb.push_flip(page_addr(page), true), "FLIP_CMD answered PSLVERR")) return false;
  if (!tb.until([&] { return tb.irq_done; }, 60000, "irq_done_o after the flip")) return false;
  uint32_t status = tb.flip_status();
  env.chk.check((status & kFlipDone) && (status >> kFlipCountShift) == 1 && !(status & kFlipBusy),
                "FLIP_STATUS 0x%08x after one flip, expected DONE, COUNT 1 and not BUSY", status);
  env.chk.check(requests(env, kRdOwnNoData) - own == 64, "the flip of an idle page sent %llu RdOwnNoData, expected 64",
                (unsigned long long)(requests(env, kRdOwnNoData) - own));
  env.chk.check(tb.flips.table_writes - table == 1, "the flip made %llu bias table writes, expected 1",
                (unsigned long long)(tb.flips.table_writes - table));
  env.chk.check(env.model.device_bias(device_line(page, 0)), "page %llu is not device bias in the HBM table after the flip",
                (unsigned long long)page);

  // DONE is W1C and irq_done_o follows it
  tb.write(kFlipStatus, kFlipDone);
  tb.run(2);
  env.chk.check(!tb.irq_done, "irq_done_o stays high after FLIP_STATUS.DONE was cleared");
  status = tb.flip_status();
  env.chk.check(!(status & kFlipDone) && (status >> kFlipCountShift) == 1, "FLIP_STATUS 0x%08x after clearing DONE", status);

  // Device to host: no RdOwnNoData, DONE raises irq_done_o only while enabled
  tb.write(kDoneIrqEnable, 0);
  own = requests(env, kRdOwnNoData);
  if (!env.chk.check(tb.push_flip(page_addr(page), false), "FLIP_CMD answered PSLVERR")) return false;
  if (!tb.wait_flips()) return false;
  env.chk.check(!tb.irq_done, "irq_done_o high with DONE_IRQ_ENABLE.FLIP clear");
  tb.write(kDoneIrqEnable, kDoneIrqFlip);
  tb.run(2);
  env.chk.check(tb.irq_done, "irq_done_o low with FLIP_STATUS.DONE and DONE_IRQ_ENABLE.FLIP set");
  env.chk.check(requests(env, kRdOwnNoData) == own, "a flip to host bias sent RdOwnNoData");
  env.chk.check(!env.model.device_bias(device_line(page, 0)), "page %llu is not host bias after the second flip",
                (unsigned long long)page);
  status = tb.flip_status();
  env.chk.check((status >> kFlipCountShift) == 2, "FLIP_STATUS.COUNT %u after two flips", status >> kFlipCountShift);

  // The page works under host bias again
  own = requests(env, kRdOwnNoData);
  for (unsigned n = 0; n < 8; n++) (n & 1 ? write_line(env, device_line(page, n), n % kPorts) : read_line(env, device_line(page, n), n % kPorts));
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdOwnNoData) - own == 8, "8 misses of the host-bias page sent %llu RdOwnNoData",
                (unsigned long long)(requests(env, kRdOwnNoData) - own));
  return env.drain();
}

// FLIP TIME, IDLE AND WITH 64 DIRTY LINES

HDC_TEST(flip_time) {
  UnitBench tb(env);
  const uint64_t idle = 50, dirty_host = 51, dirty_device = 52;
  env.model.set_bias(idle, false);
  env.model.set_bias(dirty_host, false);
  env.model.set_bias(dirty_device, true);
  quick_host(env);
  if (!env.start()) return false;
  tb.write(kDoneIrqEnable, kDoneIrqFlip);

  uint64_t idle_to_device = timed_flip(tb, idle, true);
  uint64_t idle_to_host = timed_flip(tb, idle, false);

  for (unsigned n = 0; n < 64; n++) {
    write_line(env, device_line(dirty_host, n), n % kPorts, n % 16);
    write_line(env, device_line(dirty_device, n), (n + 1) % kPorts, n % 16);
  }
  if (!tb.settle()) return false;
  uint64_t dirty = requests(env, kDirtyEvict), own = requests(env, kRdOwnNoData);
  uint64_t dirty_to_device = timed_flip(tb, dirty_host, true);
  env.chk.check(requests(env, kDirtyEvict) - dirty == 64, "flush of 64 dirty host-bias lines sent %llu DirtyEvict",
                (unsigned long long)(requests(env, kDirtyEvict) - dirty));
  env.chk.check(requests(env, kRdOwnNoData) - own == 64, "flip of a flushed page sent %llu RdOwnNoData",
                (unsigned long long)(requests(env, kRdOwnNoData) - own));
  uint64_t writes = env.hbm.writes;
  uint64_t dirty_to_host = timed_flip(tb, dirty_device, false);
  env.chk.check(env.hbm.writes - writes == 65, "flush of 64 dirty device-bias lines made %llu HBM writes with the table word, expected 65",
                (unsigned long long)(env.hbm.writes - writes));
  if (env.chk.stop()) return false;

  env.print_figure("flip of an idle page to device bias", double(idle_to_device), "cycles", "reported");
  env.print_figure("flip of an idle page to host bias", double(idle_to_host), "cycles", "reported");
  env.print_figure("flip of 64 dirty lines to device bias", double(dirty_to_device), "cycles", "reported");
  env.print_figure("flip of 64 dirty lines to host bias", double(dirty_to_host), "cycles", "reported");

  // Every line is back in memory and reads under the new bias
  for (unsigned n = 0; n < 64; n += 3) {
    read_line(env, device_line(dirty_host, n), n % kPorts);
    read_line(env, device_line(dirty_device, n), (n + 1) % kPorts);
  }
  if (!tb.settle()) return false;
  return env.drain();
}

// DIRTY AND CLEAN LINES OF THE PAGE

HDC_TEST(flip_cached_lines) {
  UnitBench tb(env);
  const uint64_t page = 70;
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;

  // Host bias: E lines from reads, M lines from full and partial writes
  for (unsigned n = 0; n < 64; n++) {
    if (n % 2 == 0)
      read_line(env, device_line(page, n), n % kPorts);
    else
      write_line(env, device_line(page, n), n % kPorts, 1, n % 4 == 1);
  }
  if (!tb.settle()) return false;
  uint64_t clean = requests(env, kCleanEvict), dirty = requests(env, kDirtyEvict);
  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips()) return false;
  env.chk.check(requests(env, kCleanEvict) - clean == 32, "flush of 32 E lines sent %llu CleanEvict",
                (unsigned long long)(requests(env, kCleanEvict) - clean));
  env.chk.check(requests(env, kDirtyEvict) - dirty == 32, "flush of 32 M lines sent %llu DirtyEvict",
                (unsigned long long)(requests(env, kDirtyEvict) - dirty));

  // Device bias: E lines from reads, M lines from writes, then back to host bias
  for (unsigned n = 0; n < 64; n++) {
    if (n % 3 == 0)
      write_line(env, device_line(page, n), n % kPorts, 2, n % 2 == 0);
    else
      read_line(env, device_line(page, n), n % kPorts);
  }
  if (!tb.settle()) return false;
  uint64_t messages = env.host.requests, writes = env.hbm.writes;
  if (!tb.push_flip(page_addr(page), false) || !tb.wait_flips()) return false;
  env.chk.check(env.host.requests == messages, "flush of device-bias lines sent %llu host messages",
                (unsigned long long)(env.host.requests - messages));
  env.chk.check(env.hbm.writes - writes == 22 + 1, "flush of 22 device-bias M lines made %llu HBM writes with the table word",
                (unsigned long long)(env.hbm.writes - writes));

  uint64_t own = requests(env, kRdOwnNoData);
  for (unsigned n = 0; n < 64; n++) read_line(env, device_line(page, n), n % kPorts);
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdOwnNoData) - own == 64, "after the flush, 64 reads of the page sent %llu RdOwnNoData",
                (unsigned long long)(requests(env, kRdOwnNoData) - own));
  return env.drain();
}

// FIRST AND LAST PAGE OF THE WINDOW, AND A PAGE OUTSIDE IT

HDC_TEST(flip_window_ends) {
  UnitBench tb(env);
  const uint64_t first = 0, last = last_page();
  env.model.set_bias(first, false);
  env.model.set_bias(last, true);
  quick_host(env);
  if (!env.start()) return false;
  for (unsigned n = 0; n < 64; n += 7) {
    write_line(env, device_line(first, n), n % kPorts);
    write_line(env, device_line(last, 63 - n), n % kPorts);
  }
  if (!tb.settle()) return false;
  if (!tb.push_flip(page_addr(first), true) || !tb.push_flip(page_addr(last), false)) return false;

  // A flip outside the window changes nothing and is reported done
  uint64_t table = tb.flips.table_writes, messages = env.host.requests;
  if (!tb.wait_flips()) return false;
  table = tb.flips.table_writes;
  messages = env.host.requests;
  if (!tb.push_flip(kHostBase + (5ull << kPageShift), true) || !tb.push_flip(page_addr(last + 1), false)) return false;
  if (!tb.wait_flips()) return false;
  env.chk.check(tb.flips.table_writes == table && env.host.requests == messages,
                "flips outside the window made %llu table writes and %llu host messages",
                (unsigned long long)(tb.flips.table_writes - table), (unsigned long long)(env.host.requests - messages));
  env.chk.check(tb.flips.done_count() == 4, "%u flips reported done, expected 4", tb.flips.done_count());
  env.chk.check(env.model.device_bias(device_line(first, 0)) && !env.model.device_bias(device_line(last, 0)),
                "the window's end pages did not change bias");

  for (unsigned n = 0; n < 64; n += 5) {
    read_line(env, device_line(first, n), n % kPorts);
    write_line(env, device_line(last, n), (n + 1) % kPorts, 1, false);
  }
  if (!tb.settle()) return false;
  if (!tb.push_flip(page_addr(first), false) || !tb.push_flip(page_addr(last), true) || !tb.wait_flips()) return false;
  return env.drain();
}

// EIGHT QUEUED FLIPS

HDC_TEST(flip_queue_full) {
  UnitBench tb(env);
  env.host.knobs.latency = 200;
  env.model.set_bias(80, false);
  for (uint64_t page = 81; page < 89; page++) env.model.set_bias(page, true);
  if (!env.start()) return false;

  // A slow flip to device bias in front, seven quick flips to host bias behind it
  for (uint64_t page = 80; page < 88; page++)
    if (!env.chk.check(tb.push_flip(page_addr(page), page == 80), "push %llu of 8 answered PSLVERR", (unsigned long long)(page - 79)))
      return false;
  uint32_t status = tb.flip_status();
  env.chk.check((status & kFlipLevelMask) == 8 && (status & kFlipFull) && (status & kFlipBusy),
                "FLIP_STATUS 0x%08x with eight flips queued, expected LEVEL 8, FULL and BUSY", status);

  // The ninth push is refused and changes nothing
  tb.write_addr(kFlipAddrLo, page_addr(88));
  env.chk.check(!tb.write(kFlipCmd, 0), "FLIP_CMD with the queue full did not answer PSLVERR");
  status = tb.flip_status();
  env.chk.check((status & kFlipLevelMask) == 8, "FLIP_STATUS 0x%08x after a refused push", status);
  if (!tb.wait_flips(100000)) return false;
  status = tb.flip_status();
  env.chk.check((status >> kFlipCountShift) == 8 && !(status & kFlipFull) && (status & kFlipLevelMask) == 0,
                "FLIP_STATUS 0x%08x after eight flips", status);
  env.chk.check(env.model.device_bias(device_line(88, 0)), "the refused flip of page 88 ran");
  env.chk.check(env.model.device_bias(device_line(80, 0)), "page 80 did not flip to device bias");
  for (uint64_t page = 81; page < 88; page++)
    env.chk.check(!env.model.device_bias(device_line(page, 0)), "page %llu did not flip to host bias", (unsigned long long)page);

  // Space again after the queue drained
  if (!env.chk.check(tb.push_flip(page_addr(88), false), "FLIP_CMD answered PSLVERR after the queue drained")) return false;
  if (!tb.wait_flips()) return false;
  return env.drain();
}

// DEVICE TRAFFIC ON THE PAGE ACROSS FLIPS

static bool flips_under_traffic(Env& env, UnitBench& tb, const std::vector<uint64_t>& pages, unsigned flips, unsigned bursts,
                                double poison) {
  std::vector<uint64_t> lines;
  for (uint64_t page : pages)
    for (unsigned n = 0; n < 64; n += 3) lines.push_back(device_line(page, n));
  for (unsigned n = 0; n < 24; n++) lines.push_back(host_line(3000 + 41 * n));
  unsigned issued = 0, pushed = 0;
  uint64_t next_flip = env.cycle() + 200;
  while ((issued < bursts || pushed < flips) && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts && issued < bursts; p++) {
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() > 24) continue;
      env.random_burst(p, env.rng.chance(0.45), lines, poison);
      issued++;
    }
    if (pushed < flips && env.cycle() >= next_flip && tb.flips.open() < 3) {
      uint64_t page = pages[env.rng.below(pages.size())];
      if (!env.chk.check(tb.push_flip(page_addr(page), !tb.flips.bias_after(page)), "FLIP_CMD answered PSLVERR")) return false;
      pushed++;
      next_flip = env.cycle() + 100 + env.rng.below(600);
    }
    if (tb.flips.open()) tb.flip_status();
    tb.run(1 + env.rng.below(6));
  }
  if (!tb.wait_flips(100000)) return false;
  return tb.settle(400000);
}

HDC_TEST(flip_device_traffic) {
  UnitBench tb(env);
  const std::vector<uint64_t> pages = {100, 101, 102};
  env.model.set_bias(100, false);
  env.model.set_bias(101, true);
  env.model.set_bias(102, false);
  env.host.knobs.latency = 80;
  env.host.knobs.jitter = 60;
  env.hbm.knobs.read_latency = 120;
  env.hbm.knobs.jitter = 100;
  if (!env.start()) return false;
  if (!flips_under_traffic(env, tb, pages, 12, 1200, 0.02)) return false;
  env.chk.info("%u flips under traffic, %llu RdOwnNoData of flips", tb.flips.done_count(), (unsigned long long)tb.flips.own_requests);
  return env.drain();
}

// A 16-line burst over the end of the page, with Hold landing part way through
// it, so its first lines are performed under the old bias and the rest under
// the new one. An INCR burst may not cross the page itself.
HDC_TEST(flip_drain_split_burst) {
  UnitBench tb(env);
  const uint64_t page = 120;
  env.model.set_bias(page, true);
  env.model.set_bias(page + 1, true);
  env.hbm.knobs.read_latency = 200;
  quick_host(env);
  if (!env.start()) return false;
  for (unsigned round = 0; round < 8 && !env.chk.stop(); round++) {
    uint64_t start = device_line(round % 4 < 2 ? page : page + 1, 48) << kLineShift;
    unsigned beats = 16 * (line_beats() + 1) - 1;
    unsigned port = round % kPorts;
    if (round % 2)
      env.write(port, round, start, std::min(beats, 255u), max_size());
    else
      env.read(port, round, start, std::min(beats, 255u), max_size());
    read_line(env, device_line(page, 60), (port + 1) % kPorts, 3);
    tb.run(4 + 3 * round);
    uint64_t target = round % 4 < 2 ? page : page + 1;
    if (!tb.push_flip(page_addr(target), !tb.flips.bias_after(target))) return false;
    if (!tb.wait_flips()) return false;
    if (!tb.settle()) return false;
  }
  return env.drain();
}

// Reads of the page that passed the ingress before Hold and wait in a bank's
// input queue behind other reads of the bank
HDC_TEST(flip_drain_input_queue) {
  UnitBench tb(env);
  const uint64_t page = 130;
  env.model.set_bias(page, true);
  env.hbm.knobs.read_latency = 400;
  env.hbm.knobs.jitter = 40;
  quick_host(env);
  if (!env.start()) return false;
  std::set<uint64_t> owned;  // page lines requested with RdOwnNoData while recording
  bool recording = false;
  auto seen = env.host.on_request;
  env.host.on_request = [&, seen](unsigned op, unsigned tag, uint64_t line) {
    if (seen) seen(op, tag, line);
    if (recording && op == kRdOwnNoData && (line >> 6) == (device_line(page, 0) >> 6)) owned.insert(line);
  };
  for (unsigned round = 0; round < 4 && !env.chk.stop(); round++) {
    bool to_device = round % 2 == 1;
    for (unsigned k = 0; k < 48; k++) {
      unsigned p = k % kPorts;
      uint64_t bank_mate = device_line(page + 8 + k, (round * 7) % 64);
      read_line(env, bank_mate, p, k % 16);
      read_line(env, device_line(page, (k * 5 + round) % 64), p, (k + 8) % 16);
      if (k % 6 == 0) write_line(env, device_line(page, (k * 3 + round) % 64), p, k % 16, false);
    }
    tb.run(20 + 10 * round);
    owned.clear();
    recording = !to_device;
    if (!tb.push_flip(page_addr(page), to_device)) return false;
    if (!tb.wait_flips(100000)) return false;
    recording = true;
    if (!tb.settle()) return false;

    // After Flush every line of the page misses under the new bias: under host
    // bias each line is owned again by RdOwnNoData, held reads included, and
    // under device bias no line of the page is requested
    for (unsigned n = 0; n < 64; n++) write_line(env, device_line(page, n), n % kPorts, n % 16, true);
    if (!tb.settle()) return false;
    unsigned missing = 0;
    for (unsigned n = 0; n < 64; n++) missing += !owned.count(device_line(page, n));
    if (to_device)
      env.chk.check(owned.empty(), "%zu lines of the page were requested with RdOwnNoData after its flip to device bias",
                    owned.size());
    else
      env.chk.check(missing == 0, "%u lines of the page were written after its flip to host bias without RdOwnNoData", missing);
  }
  return env.drain();
}

// One port holds RREADY low with reads of the page performed, another port waits on the page
HDC_TEST(flip_drain_r_stall) {
  UnitBench tb(env);
  const uint64_t page = 140;
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;
  env.ports[0]->knobs.r_stall = 1.0;
  for (unsigned n = 0; n < 6; n++) read_line(env, device_line(page, n), 0, n);
  tb.run(400);
  if (!tb.push_flip(page_addr(page), true)) return false;
  for (unsigned n = 0; n < 6; n++) {
    read_line(env, device_line(page, n + 10), 1, n);
    write_line(env, device_line(page, n + 20), 1, n + 6);
  }
  if (!tb.wait_flips(200000)) return false;
  env.chk.check(env.ports[0]->reads_in_flight() == 6, "port 0 finished %zu of its stalled reads before RREADY rose",
                6 - env.ports[0]->reads_in_flight());
  env.ports[0]->knobs.r_stall = 0.0;
  if (!tb.settle()) return false;
  return env.drain();
}

// HOST READS OF THE PAGE IN FLIGHT

// Host reads of the page keep going before the push, through the flip and after it.
// The flip model checks every keep flag and the order of keep = 1 against RdOwnNoData.
static bool host_reads_across_flip(Env& env, UnitBench& tb, uint64_t page, bool to_device, bool stall_completions) {
  env.model.set_bias(page, !to_device);
  env.hbm.knobs.read_latency = 150;
  env.hbm.knobs.jitter = 100;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 80;
  if (!env.start()) return false;
  if (stall_completions) env.hm.cpl_stall = 0.6;
  std::vector<HmAccessPtr> reads;
  // The host keeps at most two reads per read tracker of the engine outstanding. Under HP-E-22 the host's
  // GO to a RdOwnNoData waits for every read of the line that it has queued, so a queue that grows without
  // bound would stretch every GO, and the flip with them, without bound.
  const size_t read_bound = 2 * (env.build.hm_trackers - env.build.hm_trackers / 4);
  auto host_read = [&](unsigned n) {
    uint64_t line = device_line(page, n % 64);
    if (env.hm.reads_outstanding() < read_bound && env.host.may_access(line)) reads.push_back(env.hm.read(line));
  };
  for (unsigned n = 0; n < 24; n++) host_read(n * 3);
  tb.run(30);
  if (!tb.push_flip(page_addr(page), to_device)) return false;
  unsigned n = 0;
  uint64_t end = env.cycle() + 60000;
  while (tb.flips.open() && !env.chk.stop()) {
    if (env.cycle() > end) {
      env.chk.error("the flip did not finish in 60000 cycles under host reads");
      tb.describe();
      return false;
    }
    host_read(n++ * 7);
    tb.flip_status();
    tb.run(4 + env.rng.below(16));
  }
  for (unsigned k = 0; k < 16; k++) host_read(k * 5);
  if (!tb.settle()) return false;
  unsigned kept = 0;
  for (auto& a : reads) kept += a->keep;
  env.chk.info("%zu host reads of the flipping page, %u with keep = 1", reads.size(), kept);
  env.chk.check(env.host.check_invariants([&](uint64_t line) { return env.model.in_window(line) && env.model.device_bias(line); }) ==
                    0,
                "the host holds a copy of a device-bias line");
  return env.drain();
}

HDC_TEST(flip_to_device_host_reads) {
  UnitBench tb(env);
  return host_reads_across_flip(env, tb, 150, true, false);
}

HDC_TEST(flip_to_device_host_reads_stalled) {
  UnitBench tb(env);
  return host_reads_across_flip(env, tb, 151, true, true);
}

HDC_TEST(flip_to_host_host_reads) {
  UnitBench tb(env);
  return host_reads_across_flip(env, tb, 152, false, false);
}

// While Own runs, the host reads lines whose RdOwnNoData has not come yet. Each
// such read must come back with keep = 0, or the host would keep a copy of a
// line that the device takes as device bias.
HDC_TEST(flip_host_recache_during_own) {
  UnitBench tb(env);
  const uint64_t page = 160;
  env.model.set_bias(page, false);
  env.host.knobs.latency = 300;
  env.host.knobs.jitter = 250;
  if (!env.start()) return false;
  std::vector<HmAccessPtr> reads;
  std::set<uint64_t> asked;
  tb.each_cycle = [&] {
    uint64_t owned = env.host.request_count[kRdOwnNoData];
    if (!owned || !tb.flips.open()) return;
    for (unsigned n = 0; n < 64; n++) {
      uint64_t line = device_line(page, n);
      if (asked.count(line) || !env.host.may_access(line)) continue;
      asked.insert(line);
      reads.push_back(env.hm.read(line));
      return;
    }
  };
  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips(60000)) return false;
  tb.each_cycle = nullptr;
  if (!tb.settle()) return false;
  unsigned kept = 0;
  for (auto& a : reads) kept += a->done && a->keep;
  env.chk.check(!reads.empty(), "no host read was issued during Own");
  env.chk.check(kept == 0, "%u of %zu host reads issued during Own completed with keep = 1", kept, reads.size());
  env.chk.check(env.host.check_invariants([&](uint64_t line) { return env.model.in_window(line) && env.model.device_bias(line); }) ==
                    0,
                "the host holds a copy of a device-bias line");
  return env.drain();
}

// HOST WRITES OF THE PAGE IN FLIGHT

// Host writes to the page are accepted before the push and through steps 4 and
// 5 while HBM acknowledges writes slowly. Device reads of the lines written
// before the push wait at Hold, and must see those writes once released.
HDC_TEST(flip_host_write_in_flight) {
  UnitBench tb(env);
  const uint64_t page = 170;
  env.model.set_bias(page, false);
  env.hbm.knobs.write_latency = 600;
  env.hbm.knobs.jitter = 200;
  quick_host(env);
  if (!env.start()) return false;
  // The host keeps at most two writes per write tracker of the engine outstanding, for the reason given
  // for reads above: its GO to a RdOwnNoData waits for its queued writes of the line.
  const size_t write_bound = 2 * (env.build.hm_trackers / 4);
  auto host_write = [&](unsigned n, bool paced = true) {
    uint64_t line = device_line(page, n % 64);
    if ((paced && env.hm.writes_outstanding() >= write_bound) || !env.host.may_access(line)) return;
    LineMask mask = env.rng.chance(0.5) ? kFullMask : env.rng.next();
    env.hm.write(line, random_line(env), mask, false);
  };
  for (unsigned n = 0; n < 16; n++) host_write(n, false);
  if (!tb.until([&] { return env.hm.writes_outstanding() == 0 || tb.env.hm.idle(); }, 20000, "the first host writes")) return false;
  if (!tb.push_flip(page_addr(page), true)) return false;
  for (unsigned n = 0; n < 16; n++) read_line(env, device_line(page, n), n % kPorts, n);
  // Held reads take their data at their AR handshake, so later host writes go to other lines
  unsigned n = 0;
  uint64_t end = env.cycle() + 60000;
  while (tb.flips.open() && !env.chk.stop()) {
    if (env.cycle() > end) {
      env.chk.error("the flip did not finish in 60000 cycles under host writes");
      tb.describe();
      return false;
    }
    host_write(32 + n++ % 32);
    tb.flip_status();
    tb.run(4 + env.rng.below(16));
  }
  if (!tb.settle()) return false;
  for (unsigned k = 0; k < 64; k++) read_line(env, device_line(page, k), k % kPorts, k % 16);
  if (!tb.settle()) return false;

  // And back to host bias with device writes held and host writes going on
  for (unsigned k = 0; k < 64; k += 2) write_line(env, device_line(page, k), k % kPorts, k % 16, false);
  if (!tb.settle()) return false;
  if (!tb.push_flip(page_addr(page), false)) return false;
  for (unsigned k = 1; k < 64; k += 8) write_line(env, device_line(page, k), k % kPorts, k % 16, false);
  if (!tb.wait_flips() || !tb.settle()) return false;
  for (unsigned k = 0; k < 64; k += 4) host_write(k + 2);
  if (!tb.settle()) return false;
  return env.drain();
}

// A DEVICE-BIAS VICTIM OF THE PAGE MADE BEFORE THE FLIP

// A dirty line of the page is evicted by misses to its set and its HBM write is
// slow. Flush must wait for it: the table write may not start while the
// victim's write is unacknowledged, and a host read after the flip sees it.
HDC_TEST(flip_to_host_prior_victim) {
  UnitBench tb(env);
  const uint64_t page = 180;
  env.model.set_bias(page, true);
  quick_host(env);
  if (!env.start()) return false;
  uint64_t line = device_line(page, 9);
  write_line(env, line, 0, 1, false);
  if (!tb.settle()) return false;

  // HBM write acknowledgements become slow, then one miss at a time evicts the line
  env.hbm.knobs.write_latency = 3000;
  env.hbm.knobs.jitter = 0;
  std::map<unsigned, uint64_t> victim_ids;  // page victim writes awaiting B, by ID
  bool early = false;
  tb.each_cycle = [&] {
    Vhdc_top& top = *env.top;
    if (top.hbm_awvalid_o && top.hbm_awready_i) {
      unsigned client = (top.hbm_awid_o >> 8) & 3;
      uint64_t addr = top.hbm_awaddr_o;
      if (client == 1 && ((kDevmemBase + addr) >> kPageShift) == (page_addr(page) >> kPageShift)) victim_ids[top.hbm_awid_o] = addr;
      if (client == 2 && tb.flips.open() && !victim_ids.empty()) early = true;
    }
    if (top.hbm_bvalid_i && top.hbm_bready_o) victim_ids.erase(top.hbm_bid_i);
  };
  for (unsigned k = 1; k <= 2 * env.build.ways; k++) {
    read_line(env, host_line(line % env.build.sets() + k * env.build.sets()) , k % kPorts);
    if (!tb.until([&] { for (auto& p : env.ports) if (!p->idle()) return false; return true; }, 20000, "a conflicting miss")) return false;
  }
  env.chk.check(!victim_ids.empty(), "no victim write of the page is outstanding before the flip");
  if (!tb.push_flip(page_addr(page), false) || !tb.wait_flips(100000)) return false;
  env.chk.check(!early, "the bias table write started while a victim write of the page was unacknowledged");

  // Host bias now: the host reads and partly writes the line over the host memory port
  env.hbm.knobs.write_latency = 40;
  HmAccessPtr first = env.hm.read(line);
  env.hm.write(line, random_line(env), 0x00000000ffff0000ull, false);
  HmAccessPtr second = env.hm.read(line);
  tb.each_cycle = nullptr;
  if (!tb.settle()) return false;
  env.chk.check(first->done && second->done && first->keep && second->keep, "host reads of the host-bias line did not complete with keep = 1");
  return env.drain();
}

// THE BIAS CACHE ENTRY OF THE FLIPPING WORD

// The table write is slow. Meanwhile lookups of other pages of the same table
// word miss and hit, and the bias cache RAM takes an uncorrectable error in
// every row. No table read of the word may go out while the write is open, and
// the page must read as device bias after release.
HDC_TEST(flip_bias_entry_pinned) {
  UnitBench tb(env);
  const uint64_t page = 192;  // first page of table word 3
  for (uint64_t p = page; p < page + 8; p++) env.model.set_bias(p, p % 2 == 1);
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;

  std::vector<int> bias_rams;
  unsigned entries = kLarge ? 1024 : 256;
  for (int i = 0; i < hdc_ram_count(); i++)
    if (hdc_ram_depth(i) == int(entries) && hdc_ram_width(i) < 128 && std::string(hdc_ram_path(i)).find("bias") != std::string::npos)
      bias_rams.push_back(i);
  if (!env.chk.check(bias_rams.size() == 1, "%zu RAMs of %u rows on a bias path, expected the one bias cache RAM", bias_rams.size(),
                     entries))
    return false;

  env.hbm.knobs.write_latency = 1500;
  env.hbm.knobs.jitter = 0;
  uint64_t word_line = (kBiasTableBase + 8 * (page / 64)) & ~uint64_t(63);
  bool write_open = false, read_while_open = false, flipped = false;
  tb.each_cycle = [&] {
    Vhdc_top& top = *env.top;
    if (top.hbm_awvalid_o && top.hbm_awready_i && ((top.hbm_awid_o >> 8) & 3) == 2) write_open = true;
    if (top.hbm_bvalid_i && top.hbm_bready_o && ((top.hbm_bid_i >> 8) & 3) == 2) write_open = false;
    if (top.hbm_arvalid_o && top.hbm_arready_i && ((top.hbm_arid_o >> 8) & 3) == 2 && top.hbm_araddr_o == word_line && write_open)
      read_while_open = true;
    if (write_open && !flipped) {
      flipped = true;
      for (int ram : bias_rams)
        for (int row = 0; row < hdc_ram_depth(ram); row++) {
          hdc_ram_flip_request(hdc_ram_path(ram), row, 0);
          hdc_ram_flip_request(hdc_ram_path(ram), row, 16);
        }
    }
  };
  if (!tb.push_flip(page_addr(page), true)) return false;
  unsigned k = 0;
  while (tb.flips.open() && !env.chk.stop()) {
    if (write_open) {
      uint64_t other = page + 1 + (k % 7);
      read_line(env, device_line(other, (k * 3) % 64), k % kPorts, k % 16);
      k++;
    }
    tb.flip_status();
    tb.run(6);
    if (k > 5000) {
      env.chk.error("the flip did not finish");
      tb.describe();
      return false;
    }
  }
  tb.each_cycle = nullptr;
  if (!tb.settle()) return false;
  env.chk.check(flipped, "the table write was never seen open");
  env.chk.check(!read_while_open, "a bias table read of the flipping word went out while its write was open");

  // A dropped bias cache entry loses no data, but its check bits could not correct it, so it is
  // logged as uncorrectable and never as fatal
  tb.run(20);
  env.chk.check(tb.read(kErrCountUncorr) > 0 && tb.read(kErrCountFatal) == 0 && tb.read(kErrCountCorr) == 0,
                "bias cache errors logged as %u correctable, %u uncorrectable and %u fatal, expected uncorrectable only "
                "(last record 0x%08x)",
                tb.read(kErrCountCorr), tb.read(kErrCountUncorr), tb.read(kErrCountFatal), tb.read(kErrLastInfo));
  env.chk.check(!env.containment_seen, "a bias cache error raised containment");
  uint64_t own = requests(env, kRdOwnNoData);
  for (unsigned n = 0; n < 64; n += 4) read_line(env, device_line(page, n), n % kPorts);
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdOwnNoData) == own, "reads of the page after its flip to device bias sent RdOwnNoData");
  return env.drain();
}

// A SNOOP OF A LINE WHOSE FLIP TRACKER HAS ITS GO

HDC_TEST(snoop_flip_tracker_go) {
  UnitBench tb(env);
  const uint64_t page = 200;
  env.model.set_bias(page, false);
  env.host.knobs.latency = 150;
  env.host.knobs.jitter = 100;
  if (!env.start()) return false;
  unsigned snooped = 0;
  tb.each_cycle = [&] {
    if (!tb.flips.open() || env.host.snoop_credits() == 0) return;
    for (unsigned n = 0; n < 64; n += 9) {
      uint64_t line = device_line(page, n);
      const HostLine* r = env.host.record(line);
      if (!r || r->state != 2 || r->busy || r->snooped) continue;
      bool seen = false;
      for (const SnoopRecord& s : env.host.snoop_log) seen |= s.line == line;
      if (seen) continue;
      if (env.host.snoop(n % 2 ? kSnpInv : kSnpData, line)) snooped++;
      return;
    }
  };
  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips()) return false;
  tb.each_cycle = nullptr;
  if (!tb.settle()) return false;
  env.chk.check(snooped > 0, "no snoop was sent after a flip GO-E (snoop credits %u)", env.host.snoop_credits());
  for (const SnoopRecord& s : env.host.snoop_log)
    if (((s.line << kLineShift) >> kPageShift) == (page_addr(page) >> kPageShift))
      env.chk.check(s.rsp == kRspIHitI, "snoop of line 0x%llx after its flip GO-E answered %s, expected RspIHitI",
                    (unsigned long long)s.line, d2h_rsp_name(s.rsp));
  return env.drain();
}

// THE HOST KEEPS ITS E RECORD ACROSS A ROUND TRIP

// After a flip to device bias the host still records E for each line. The
// device caches lines under device bias and drops them when the page goes
// back to host bias, then misses on them, and the host answers GO-E anyway.
HDC_TEST(flip_round_trip_rdownnodata) {
  UnitBench tb(env);
  const uint64_t page = 210;
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;
  tb.flips.keep_stale_records = true;
  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips()) return false;
  unsigned stale = 0;
  for (unsigned n = 0; n < 64; n++) stale += env.host.device_owns(device_line(page, n));
  env.chk.check(stale == 64, "the host records %u lines of the page as held in E after the flip, expected 64", stale);
  for (unsigned n = 0; n < 64; n++) read_line(env, device_line(page, n), n % kPorts, n % 16);
  if (!tb.settle()) return false;
  if (!tb.push_flip(page_addr(page), false) || !tb.wait_flips()) return false;
  uint64_t own = requests(env, kRdOwnNoData);
  for (unsigned n = 0; n < 64; n++) read_line(env, device_line(page, n), n % kPorts, n % 16);
  if (!tb.settle()) return false;
  env.chk.check(requests(env, kRdOwnNoData) - own == 64, "64 misses after the round trip sent %llu RdOwnNoData",
                (unsigned long long)(requests(env, kRdOwnNoData) - own));
  tb.flips.drop_stale();
  return env.drain();
}

// A FLIP UNDER CONTAINMENT

HDC_TEST(flip_during_containment) {
  UnitBench tb(env);
  const uint64_t page = 220;
  env.model.set_bias(page, false);
  quick_host(env);
  if (!env.start()) return false;
  for (unsigned n = 0; n < 8; n++) write_line(env, device_line(page, n), n % kPorts);
  read_line(env, host_line(21));
  if (!tb.settle()) return false;
  if (!flip_rows(env, tag_rams(env), 2)) return false;
  read_line(env, host_line(21));
  if (!tb.settle()) return false;
  if (!env.chk.check(env.containment_seen, "an uncorrectable tag error did not raise containment_o")) return false;
  env.model.lose_lines();
  env.host.containment = true;

  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips()) return false;
  if (!tb.push_flip(page_addr(page), false) || !tb.wait_flips()) return false;
  env.chk.check(tb.flips.done_count() == 2, "%u flips finished under containment, expected 2", tb.flips.done_count());
  for (unsigned n = 0; n < 8; n++) read_line(env, device_line(page, n), n % kPorts);
  if (!tb.settle()) return false;
  env.chk.check(env.top->containment_o, "containment_o fell before reset");
  return true;
}

// RANDOM TRAFFIC WITH FLIPS

static std::vector<uint64_t> flip_pages() { return {300, 301, 305, 310}; }

HDC_TEST(random_stall_flips) {
  UnitBench tb(env);
  const double stall = 0.3;
  for (uint64_t page : flip_pages()) env.model.set_bias(page, page % 2 == 0);
  for (auto& p : env.ports) {
    p->knobs.addr_idle = stall;
    p->knobs.w_idle = stall;
    p->knobs.r_stall = stall;
    p->knobs.b_stall = stall;
  }
  env.host.knobs.credit_stall = stall;
  env.host.knobs.send_stall = stall / 2;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 40;
  env.host.knobs.gap = 30;
  env.host.knobs.req_credits = 4 + unsigned(env.rng.below(28));
  env.hbm.knobs.ready_stall = stall;
  env.hbm.knobs.response_idle = stall;
  if (!env.start()) return false;
  if (!flips_under_traffic(env, tb, flip_pages(), 12, 800, 0.02)) return false;
  return env.drain();
}

HDC_TEST(random_harsh_flips) {
  UnitBench tb(env);
  for (uint64_t page : flip_pages()) env.model.set_bias(page, page % 2 == 1);
  for (auto& p : env.ports) {
    p->knobs.addr_idle = 0.4;
    p->knobs.w_idle = 0.5;
    p->knobs.r_stall = 0.7;
    p->knobs.b_stall = 0.7;
    p->knobs.w_before_aw = env.rng.chance(0.5);
  }
  env.host.knobs.credit_stall = 0.6;
  env.host.knobs.send_stall = 0.4;
  env.host.knobs.latency = 300;
  env.host.knobs.jitter = 250;
  env.host.knobs.gap = 80;
  env.host.knobs.data_first = 0.8;
  env.host.knobs.evict_latency = 150;
  env.host.knobs.req_credits = 1 + unsigned(env.rng.below(3));
  env.host.knobs.rsp_credits = 1;
  env.host.knobs.data_credits = 1 + unsigned(env.rng.below(2));
  env.hbm.knobs.read_latency = 150;
  env.hbm.knobs.write_latency = 120;
  env.hbm.knobs.jitter = 150;
  env.hbm.knobs.ready_stall = 0.5;
  env.hbm.knobs.response_idle = 0.5;
  if (!env.start()) return false;
  if (!flips_under_traffic(env, tb, flip_pages(), 8, 500, 0.03)) return false;
  env.chk.check(!env.containment_seen, "containment_o rose with no tag error injected");

  // The drain runs with plain timing, as in the harsh test without flips
  for (auto& p : env.ports) p->knobs = AxiMasterKnobs();
  env.host.knobs.credit_stall = 0;
  env.host.knobs.send_stall = 0;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 20;
  env.host.knobs.evict_latency = 40;
  env.hbm.knobs = HbmKnobs();
  return env.drain();
}

}  // namespace hdc
