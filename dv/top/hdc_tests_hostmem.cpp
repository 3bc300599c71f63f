#include <algorithm>

#include "hdc_ram_hook.h"
#include "hdc_tb.h"

namespace hdc {

namespace {

// HELPERS

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

uint64_t device_line(unsigned page, unsigned n) { return (kDevmemBase >> kLineShift) + page * 64 + n; }
uint64_t host_line(unsigned n) { return (kHostBase >> kLineShift) + 0xc000 + n; }

constexpr unsigned kDevicePage = 48, kHostBiasPage = 49;
constexpr LineMask kSparseMask = 0x00ff'0f00'00f0'ff0full;

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port = 0, unsigned id = 0) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port = 0, double poison = 0.0) {
  return env.write(port, 1, line << kLineShift, line_beats(), max_size(), kIncr, poison, true);
}

AxiTxnPtr write_partial(Env& env, uint64_t line, unsigned port = 0) {
  return env.write(port, 2, (line << kLineShift) + 8, 0, 3, kIncr, 0.0, true);
}

bool wait_done(Env& env, const std::vector<HmAccessPtr>& list, uint64_t limit = 20000) {
  return env.wait_for(
      [&] {
        for (auto& a : list)
          if (!a->done) return false;
        return true;
      },
      limit, "host memory completions");
}

HmAccessPtr read_wait(Env& env, uint64_t line) {
  HmAccessPtr a = env.hm.read(line);
  wait_done(env, {a});
  return a;
}

HmAccessPtr write_wait(Env& env, uint64_t line, LineMask mask, bool poison = false) {
  HmAccessPtr a = env.hm.write(line, env.rng.line(), mask, poison);
  wait_done(env, {a});
  return a;
}

// HBM writes of the host memory engine, for their strobes and poison
struct HbmWrite {
  uint64_t line;
  uint64_t strb;
  bool poison;
};

std::vector<HbmWrite>* watch_engine_writes(Env& env) {
  auto* list = new std::vector<HbmWrite>;
  auto base = env.hbm.on_write;
  env.hbm.on_write = [&env, base, list](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (base) base(id, addr, data, strb, poison);
    if (((id >> 8) & 3) == 3) list->push_back({(kDevmemBase + addr) >> kLineShift, strb, poison});
  };
  return list;
}

bool last_engine_write(Env& env, std::vector<HbmWrite>& list, uint64_t line, uint64_t strb, bool poison, const char* what) {
  auto it = std::find_if(list.rbegin(), list.rend(), [&](const HbmWrite& w) { return w.line == line; });
  if (!env.chk.check(it != list.rend(), "%s: no HBM write of line 0x%llx", what, (unsigned long long)line)) return false;
  return env.chk.check(it->strb == strb && it->poison == poison, "%s: HBM write of line 0x%llx with strobes 0x%016llx poison %d, expected 0x%016llx poison %d",
                       what, (unsigned long long)line, (unsigned long long)it->strb, it->poison, (unsigned long long)strb, poison);
}

void setup_pages(Env& env) {
  env.model.set_bias(kDevicePage, true);
  env.model.set_bias(kHostBiasPage, false);
}

}  // namespace

// SELF-SNOOPS BY LINE STATE
// Reads and writes of device-bias lines held M, E and not held, of host-bias
// lines not held and held S by the device, and of lines outside the window.

HDC_TEST(self_snoop_line_states) {
  setup_pages(env);
  auto model_hook = env.hbm.on_write;
  std::unique_ptr<std::vector<HbmWrite>> writes(watch_engine_writes(env));
  if (!env.start()) return false;
  for (unsigned state : {0u, 2u, 3u}) {
    for (unsigned round = 0; round < 2; round++) {
      uint64_t line = device_line(kDevicePage, state * 4 + round);
      if (state == 3) write_line(env, line, round % kPorts);
      if (state == 2) read_line(env, line, round % kPorts);
      if (!env.quiesce()) return false;
      uint64_t fills = env.hbm.reads;
      HmAccessPtr r = read_wait(env, line);
      if (state == 3)
        env.chk.check(env.hbm.reads == fills, "read of device-bias M line 0x%llx went to HBM", (unsigned long long)line);

      // A read leaves the line in its state, so an accelerator read of a held line still hits
      read_line(env, line, (round + 1) % kPorts);
      if (!env.quiesce()) return false;
      if (state >= 2)
        env.chk.check(env.hbm.reads - fills <= 1, "device-bias line 0x%llx was refetched after a host read", (unsigned long long)line);

      LineMask mask = round ? kFullMask : kSparseMask;
      write_wait(env, line, mask);
      last_engine_write(env, *writes, line, state == 3 ? kFullMask : mask, false, "host write of a device-bias line");
      read_line(env, line, round % kPorts);
      if (!env.quiesce()) return false;
    }
  }

  // Host-bias lines, not held and held S by the device
  uint64_t free_line = device_line(kHostBiasPage, 1);
  read_wait(env, free_line);
  write_wait(env, free_line, kSparseMask);
  last_engine_write(env, *writes, free_line, kSparseMask, false, "host write of a host-bias line");
  uint64_t shared = device_line(kHostBiasPage, 2);
  read_line(env, shared);
  if (!env.quiesce()) return false;
  if (!env.chk.check(env.host.snoop(kSnpData, shared), "could not snoop line 0x%llx", (unsigned long long)shared)) return false;
  if (!env.quiesce()) return false;
  read_wait(env, shared);

  // Outside the device memory window
  uint64_t outside = host_line(5);
  HmAccessPtr r = read_wait(env, outside);
  env.chk.check(r->done && r->cpl_poison && !r->keep, "read outside the window: poison %d keep %d", r->cpl_poison, r->keep);
  uint64_t hbm_writes = env.hbm.writes;
  HmAccessPtr w = write_wait(env, outside, kFullMask);
  env.chk.check(w->done && !w->error && env.hbm.writes == hbm_writes, "write outside the window: error %d, %llu HBM writes", w->error,
                (unsigned long long)(env.hbm.writes - hbm_writes));
  env.hbm.on_write = model_hook;
  return env.drain();
}

// A MODIFIED LINE MERGED UNDER A MASK
// The cached line and the host bytes go to HBM with every strobe set. The
// result is poisoned when the host write is, or when the cached line is and
// the mask leaves some of its bytes.

HDC_TEST(host_write_merge_modified) {
  setup_pages(env);
  auto model_hook = env.hbm.on_write;
  std::unique_ptr<std::vector<HbmWrite>> writes(watch_engine_writes(env));
  if (!env.start()) return false;
  struct Case {
    bool cached_poison, host_poison;
    LineMask mask;
  };
  const Case cases[] = {{false, false, kSparseMask}, {false, false, 1},           {false, true, kSparseMask},
                        {true, false, kSparseMask},  {true, false, kFullMask},   {true, true, kFullMask},
                        {false, false, ~kSparseMask}, {true, false, ~LineMask(1)}};
  unsigned n = 0;
  for (const Case& c : cases) {
    uint64_t line = device_line(kDevicePage, 20 + n++);
    write_line(env, line, n % kPorts, c.cached_poison ? 1.0 : 0.0);
    if (!env.quiesce()) return false;
    write_wait(env, line, c.mask, c.host_poison);
    bool poisoned = c.host_poison || (c.cached_poison && c.mask != kFullMask);
    last_engine_write(env, *writes, line, kFullMask, poisoned, "host write merged into an M line");
    read_wait(env, line);
    read_line(env, line, (n + 1) % kPorts);
    if (!env.quiesce()) return false;
  }
  env.hbm.on_write = model_hook;
  return env.drain();
}

// HOST WRITES TO A POISONED LINE

HDC_TEST(host_write_poisoned_line) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned n = 0;
  for (unsigned where = 0; where < 3; where++) {
    for (bool full : {false, true}) {
      // where: 0 device-bias M, 1 device-bias in HBM only, 2 host-bias in HBM only
      uint64_t line = device_line(where == 2 ? kHostBiasPage : kDevicePage, 40 + n++);
      if (where == 0) {
        write_line(env, line, 0, 1.0);
        if (!env.quiesce()) return false;
      } else {
        MemLine m = env.hbm.read(env.model.hbm_addr(line));
        m.poison = true;
        env.hbm.put(env.model.hbm_addr(line), m);
      }
      write_wait(env, line, full ? kFullMask : kSparseMask);
      HmAccessPtr r = read_wait(env, line);
      env.chk.check(r->done && r->cpl_poison == !full, "line 0x%llx after a %s clean host write: poison %d, expected %d",
                    (unsigned long long)line, full ? "full" : "partial", r->cpl_poison, !full);
      if (where != 2) read_line(env, line, 1 % kPorts);
      if (!env.quiesce()) return false;
    }
  }
  return env.drain();
}

// READS AND WRITES OF ONE LINE IN FLIGHT TOGETHER

HDC_TEST(host_read_write_same_line) {
  setup_pages(env);
  env.hbm.knobs.write_latency = 120;
  env.hbm.knobs.jitter = 60;
  if (!env.start()) return false;
  for (unsigned page : {kDevicePage, kHostBiasPage}) {
    for (unsigned held = 0; held < (page == kDevicePage ? 2u : 1u); held++) {
      uint64_t line = device_line(page, 50 + held);
      if (held) write_line(env, line);
      if (!env.quiesce()) return false;
      std::vector<HmAccessPtr> list;
      for (unsigned i = 0; i < 12; i++) {
        if (i % 3 == 1)
          list.push_back(env.hm.read(line));
        else
          list.push_back(env.hm.write(line, env.rng.line(), i % 2 ? kFullMask : env.rng.next(), env.rng.chance(0.2)));
      }
      if (!wait_done(env, list)) return false;
      unsigned overlapped = 0;
      for (size_t i = 1; i < list.size(); i++) overlapped += list[i]->t_accepted < list[i - 1]->t_done;
      env.chk.info("line 0x%llx: %u of %zu accesses accepted while the one before was open", (unsigned long long)line, overlapped,
                   list.size());
      read_line(env, line);
      if (!env.quiesce()) return false;
    }
  }
  return env.drain();
}

// A READ AND A WRITE OF ONE LINE ACCEPTED IN ONE CYCLE
// The write is ordered first, so the read returns the written line.

HDC_TEST(host_read_write_same_cycle) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned together = 0;
  for (unsigned i = 0; i < 16; i++) {
    uint64_t line = device_line(i % 2 ? kHostBiasPage : kDevicePage, i);
    if (i % 4 == 0) write_line(env, line);
    if (!env.quiesce()) return false;
    env.hm.hold_requests = true;
    HmAccessPtr w = env.hm.write(line, env.rng.line(), i % 3 ? kFullMask : kSparseMask, false);
    HmAccessPtr r = env.hm.read(line);
    env.step();
    env.hm.hold_requests = false;
    if (!wait_done(env, {w, r})) return false;
    if (w->t_accepted == r->t_accepted) together++;
    if (w->t_accepted <= r->t_accepted && !r->cpl_poison) {
      MemLine after = env.model.current(line);
      env.chk.check(r->cpl_data == after.data, "read of line 0x%llx accepted with or after a write did not return the write",
                    (unsigned long long)line);
    }
  }
  env.chk.check(together > 0, "no read and write of one line were accepted in one cycle in 16 tries, the case did not run");
  env.chk.info("%u of 16 pairs accepted in one cycle", together);
  return env.drain();
}

// A HOST ACCESS RACING A DEVICE MISS OF THE LINE
// The host write is accepted while the line's fill from HBM is in flight. The
// device access is ordered first, and the host write then acts on the
// installed line.

HDC_TEST(host_write_racing_device_miss) {
  setup_pages(env);
  env.hbm.knobs.read_latency = 400;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  for (unsigned i = 0; i < 6; i++) {
    uint64_t line = device_line(kDevicePage, 10 + i);
    bool device_write = i >= 3;
    MemLine before = env.model.current(line);
    HmAccessPtr host;
    auto base = env.hbm.on_read;
    env.hbm.on_read = [&](unsigned id, uint64_t addr) {
      if (base) base(id, addr);
      if (!host && ((id >> 8) & 3) == 0 && addr == env.model.hbm_addr(line))
        host = env.hm.write(line, env.rng.line(), i % 2 ? kFullMask : kSparseMask, false);
    };
    AxiTxnPtr t = device_write ? write_partial(env, line, i % kPorts) : read_line(env, line, i % kPorts);
    if (!device_write) before = env.model.current(line);
    bool ok = env.quiesce();
    env.hbm.on_read = base;
    if (!ok) return false;
    if (!env.chk.check(host != nullptr, "no fill of line 0x%llx was seen", (unsigned long long)line)) return false;
    if (!device_write) {
      // The read was ordered ahead of the host write, so it returns the line from before it
      Line got;
      unsigned bus = kPortBits / 8;
      for (unsigned n = 0; n < t->beats.size(); n++)
        for (unsigned l = 0; l < bus; l++) got.set_byte(n * bus + l, t->beats[n].byte(l));
      env.chk.check(got == before.data, "device read of line 0x%llx, whose fill was in flight, saw the later host write",
                    (unsigned long long)line);
    }
    read_line(env, line, (i + 1) % kPorts);
    read_wait(env, line);
    if (!env.quiesce()) return false;
  }
  return env.drain();
}

// HBM ERRORS ON HOST ACCESSES

HDC_TEST(host_hbm_errors) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned n = 0;
  for (unsigned page : {kDevicePage, kHostBiasPage}) {
    for (unsigned resp : {2u, 3u}) {
      uint64_t line = device_line(page, 30 + n++);
      env.hbm.error_reads[env.model.hbm_addr(line) >> kLineShift] = resp;
      HmAccessPtr r = read_wait(env, line);
      env.chk.check(r->done && r->cpl_poison, "read of line 0x%llx answered %s by HBM: poison %d", (unsigned long long)line,
                    resp == 2 ? "SLVERR" : "DECERR", r->cpl_poison);
      env.hbm.error_reads.erase(env.model.hbm_addr(line) >> kLineShift);

      uint64_t wline = device_line(page, 30 + n++);
      env.hbm.error_writes[env.model.hbm_addr(wline) >> kLineShift] = resp;
      HmAccessPtr w = write_wait(env, wline, n % 2 ? kFullMask : kSparseMask);
      env.chk.check(w->done && w->error, "write of line 0x%llx answered %s by HBM: error bit %d", (unsigned long long)wline,
                    resp == 2 ? "SLVERR" : "DECERR", w->error);
      env.hbm.error_writes.erase(env.model.hbm_addr(wline) >> kLineShift);
    }
    uint64_t line = device_line(page, 30 + n++);
    env.hbm.poison_reads.insert(env.model.hbm_addr(line) >> kLineShift);
    HmAccessPtr r = read_wait(env, line);
    env.chk.check(r->done && r->cpl_poison, "read of line 0x%llx with RUSER set by HBM: poison %d", (unsigned long long)line,
                  r->cpl_poison);
    env.hbm.poison_reads.erase(env.model.hbm_addr(line) >> kLineShift);
  }

  // A device-bias M line is read from the cache, so a failing HBM read does not reach it
  uint64_t held = device_line(kDevicePage, 60);
  write_line(env, held);
  if (!env.quiesce()) return false;
  env.hbm.error_reads[env.model.hbm_addr(held) >> kLineShift] = 2;
  HmAccessPtr r = read_wait(env, held);
  env.chk.check(r->done && !r->cpl_poison, "read of device-bias M line 0x%llx went to a failing HBM read", (unsigned long long)held);
  env.hbm.error_reads.clear();
  return env.drain();
}

// A HOST MEMORY REQUEST IN THE FIRST CYCLE AFTER RESET
// The window is not programmed yet, so both accesses fall outside it.

HDC_TEST(host_access_first_cycle) {
  env.reset_assert();
  env.cycles(5);
  uint64_t saved_size = env.model.devmem_size;
  env.model.devmem_size = 0;
  uint64_t line = device_line(kDevicePage, 3);
  env.reset_release();
  HmAccessPtr r = env.hm.read(line);
  HmAccessPtr w = env.hm.write(line + 1, env.rng.line(), kFullMask, false);
  uint64_t released = env.cycle();
  uint64_t first_ready = 0, last_not_done = released;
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
      if (!first_ready && (env.top->hm_rd_req_ready_o || env.top->hm_wr_req_ready_o)) first_ready = env.cycle();
    }
  }
  env.chk.check(r->t_presented <= released + 2 && w->t_presented <= released + 2, "requests presented at %llu and %llu, released at %llu",
                (unsigned long long)r->t_presented, (unsigned long long)w->t_presented, (unsigned long long)released);
  env.chk.check(done, "STATUS.INIT_DONE never set");
  env.chk.check(!first_ready || first_ready > last_not_done,
                "the host memory port was ready at cycle %llu, before STATUS.INIT_DONE (clear at %llu)", (unsigned long long)first_ready,
                (unsigned long long)last_not_done);
  if (!wait_done(env, {r, w})) return false;
  env.chk.check(r->cpl_poison && !r->keep && !w->error, "accesses with no window: read poison %d keep %d, write error %d",
                r->cpl_poison, r->keep, w->error);

  // Then the window, and an access inside it
  env.model.devmem_size = saved_size;
  env.apb_write(reg::kDevmemBaseLo, uint32_t(kDevmemBase));
  env.apb_write(reg::kDevmemBaseHi, uint32_t(kDevmemBase >> 32));
  env.apb_write(reg::kDevmemSizeLo, uint32_t(kDevmemSize));
  env.apb_write(reg::kDevmemSizeHi, uint32_t(kDevmemSize >> 32));
  env.apb_write(reg::kBiasTableBaseLo, uint32_t(kBiasTableBase));
  env.apb_write(reg::kBiasTableBaseHi, uint32_t(kBiasTableBase >> 32));
  write_wait(env, line, kSparseMask);
  read_wait(env, line);
  return env.drain();
}

// RESET IN MID-TRAFFIC ON THE HOST MEMORY PORT

HDC_TEST(host_reset_mid_traffic) {
  setup_pages(env);
  env.hbm.knobs.write_latency = 80;
  if (!env.start()) return false;
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < 24; n++) lines.push_back(device_line(n % 3 ? kDevicePage : kHostBiasPage, n));
  for (unsigned round = 0; round < 3; round++) {
    uint64_t end = env.cycle() + 400 + env.rng.below(600);
    while (env.cycle() < end && !env.chk.stop()) {
      uint64_t line = lines[env.rng.below(lines.size())];
      if (env.hm.reads_outstanding() < 20 && env.host_read_allowed(line)) env.hm.read(line);
      line = lines[env.rng.below(lines.size())];
      if (env.hm.writes_outstanding() < 12 && env.host_write_allowed(line))
        env.hm.write(line, env.rng.line(), env.rng.chance(0.5) ? kFullMask : env.rng.next(), env.rng.chance(0.05));
      if (env.rng.chance(0.1)) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
      env.step();
    }
    if (round == 2) break;
    env.reset_assert();
    env.cycles(4 + env.rng.below(8));
    env.model.resync({});
    if (!env.start()) return false;
  }
  if (!env.quiesce()) return false;
  for (uint64_t line : lines)
    if (env.host_read_allowed(line)) env.hm.read(line);
  if (!env.quiesce()) return false;
  return env.drain();
}

// HOST ACCESS TO A LINE WHOSE DEVICE-BIAS VICTIM IS STILL BEING WRITTEN

HDC_TEST(host_access_after_evict) {
  setup_pages(env);
  env.hbm.knobs.write_latency = 1500;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  for (unsigned i = 0; i < 3; i++) {
    uint64_t line = device_line(kDevicePage, 2 + i);
    write_line(env, line, i % kPorts);
    if (!env.quiesce()) return false;
    bool queued = false;
    auto base = env.hbm.on_write;
    env.hbm.on_write = [&](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
      if (base) base(id, addr, data, strb, poison);
      if (queued || ((id >> 8) & 3) != 1 || addr != env.model.hbm_addr(line)) return;
      queued = true;
      env.hm.read(line);
      env.hm.write(line, env.rng.line(), kSparseMask, false);
      env.hm.read(line);
    };
    for (unsigned k = 1; k <= 2 * env.build.ways && !queued; k++) {
      read_line(env, line + uint64_t(k) * env.build.sets(), k % kPorts);
      if (!env.quiesce()) break;
    }
    bool ok = env.quiesce();
    env.hbm.on_write = base;
    if (!ok) return false;
    if (!env.chk.check(queued, "line 0x%llx was never written back to HBM by its eviction", (unsigned long long)line)) return false;
    read_line(env, line);
    if (!env.quiesce()) return false;
  }
  return env.drain();
}

// SELF-SNOOPS AND PARKED PORT REQUESTS (BI-E-08, BI-E-10)
// First every tracker of one bank waits on a slow fill, and port reads of a
// line wait for a tracker while the host reads and writes that line. Then a
// port read waits behind a write miss of its line while the host streams
// writes to it, and must return the write's line, since it is never passed.

HDC_TEST(self_snoop_behind_port_requests) {
  setup_pages(env);
  env.serialize_conflicts = false;
  env.hbm.knobs.read_latency = 1200;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  unsigned bank = 1;
  std::vector<uint64_t> bank_lines;
  for (unsigned n = 0; bank_lines.size() < 40; n++) {
    uint64_t line = device_line(kDevicePage + 2 + n / 64, n % 64);
    if ((line & (env.build.banks - 1)) == bank) bank_lines.push_back(line);
  }
  for (unsigned i = 0; i + 1 < bank_lines.size(); i++) read_line(env, bank_lines[i], i % kPorts, i % 16);
  uint64_t target = bank_lines.back();
  env.cycles(100);
  std::vector<AxiTxnPtr> parked;
  for (unsigned i = 0; i < 3; i++) parked.push_back(read_line(env, target, i % kPorts, 8 + i));
  env.cycles(20);
  HmAccessPtr w = env.hm.write(target, env.rng.line(), kSparseMask, false);
  HmAccessPtr r = env.hm.read(target);
  if (!wait_done(env, {w, r}, 20000)) return false;
  uint64_t first_parked = ~uint64_t(0);
  for (auto& t : parked)
    if (t->done) first_parked = std::min(first_parked, t->t_done);
  env.chk.info("host accesses done at %llu and %llu, first parked read done at %llu", (unsigned long long)w->t_done,
               (unsigned long long)r->t_done, (unsigned long long)first_parked);
  if (!env.quiesce()) return false;

  // A read from another port parks behind a write miss of its line, then the host streams writes to
  // the line. The read and the write are in a free order, so the read may return the line from
  // before or after the write, but never a host write.
  env.hbm.knobs.read_latency = 600;
  uint64_t line = device_line(kDevicePage, 62);
  MemLine before_write = env.model.current(line);
  AxiTxnPtr wr = write_partial(env, line, 0);
  if (!env.wait_for([&] { return wr->addressed; }, 2000, "the write's AW handshake")) return false;
  MemLine after_write = env.model.current(line);
  AxiTxnPtr rd = read_line(env, line, 1 % kPorts, 5);
  if (!env.wait_for([&] { return rd->addressed; }, 2000, "the read's AR handshake")) return false;
  rd->alternatives[line].push_back(before_write);
  env.cycles(100);
  if (!env.chk.check(!rd->done, "the read behind the write miss finished before the host writes began")) return false;
  std::vector<HmAccessPtr> stream;
  for (unsigned i = 0; i < 24; i++) stream.push_back(env.hm.write(line, env.rng.line(), kFullMask, false));
  if (!wait_done(env, stream, 40000)) return false;
  if (!env.quiesce()) return false;
  Line got;
  unsigned bus = kPortBits / 8;
  for (unsigned n = 0; n < rd->beats.size(); n++)
    for (unsigned l = 0; l < bus; l++) got.set_byte(n * bus + l, rd->beats[n].byte(l));
  env.chk.check(got == after_write.data || got == before_write.data,
                "read parked behind a write miss of line 0x%llx was passed by a host write", (unsigned long long)line);
  env.chk.check(rd->t_done < stream.back()->t_done, "read parked behind a write miss finished only after the whole host stream");
  return env.drain();
}

// READS OF ONE MISSING LINE WITH A HOST WRITE BETWEEN THEM

HDC_TEST(self_snoop_between_merged_reads) {
  setup_pages(env);
  env.serialize_conflicts = false;
  env.hbm.knobs.read_latency = 500;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  for (unsigned round = 0; round < 3; round++) {
    uint64_t line = device_line(kDevicePage, 30 + round);
    std::vector<AxiTxnPtr> reads;
    for (unsigned i = 0; i < 8; i++) reads.push_back(read_line(env, line, i % kPorts, i));
    env.cycles(100 + 100 * round);
    env.hm.write(line, env.rng.line(), round == 1 ? kFullMask : kSparseMask, false);
    for (unsigned i = 0; i < 4; i++) reads.push_back(read_line(env, line, i % kPorts, 8 + i));
    if (!env.quiesce()) return false;
  }
  return env.drain();
}

// OWNERSHIP REQUESTS THAT NEED HOST WRITE-BACKS, AGAINST SELF-SNOOPS OF THE SAME BANK
// Large build. The host holds dirty copies of 48 host-bias lines of one bank,
// so every RdOwnNoData waits for a write-back over the host memory port, while
// the read channel is kept full of device-bias reads of that bank.

HDC_TEST(stress_host_bias_ownership) {
  unsigned bank = env.build.banks - 1;
  for (unsigned page = 50; page < 56; page++) env.model.set_bias(page, false);
  for (unsigned page = 56; page < 62; page++) env.model.set_bias(page, true);
  env.host.knobs.hold_write_backs = true;
  env.host.knobs.latency = 150;
  env.hbm.knobs.read_latency = 150;
  env.hbm.knobs.write_latency = 150;
  if (!env.start()) return false;
  env.watchdog = 20000;

  std::vector<uint64_t> owned, device_reads;
  for (unsigned page = 50; page < 56; page++)
    for (unsigned n = 0; n < 64; n++)
      if ((device_line(page, n) & (env.build.banks - 1)) == bank && owned.size() < 48) owned.push_back(device_line(page, n));
  for (unsigned page = 56; page < 62; page++)
    for (unsigned n = 0; n < 64; n++)
      if ((device_line(page, n) & (env.build.banks - 1)) == bank) device_reads.push_back(device_line(page, n));

  // The device writes each line, and the host takes it back dirty
  for (unsigned i = 0; i < owned.size(); i++) write_line(env, owned[i], i % kPorts);
  if (!env.quiesce()) return false;
  for (uint64_t line : owned) env.host.snoop(kSnpInv, line);
  if (!env.quiesce()) return false;
  env.chk.check(env.host.dirty_lines() == owned.size(), "host holds %zu dirty lines, expected %zu", env.host.dirty_lines(), owned.size());

  // Every ownership request at once, with the read channel full
  env.hm.cpl_stall = 0.3;
  for (unsigned i = 0; i < owned.size(); i++) {
    if (i % 2)
      write_line(env, owned[i], i % kPorts);
    else
      read_line(env, owned[i], i % kPorts, i % 16);
  }
  uint64_t start = env.cycle();
  while (!env.chk.stop()) {
    bool ports_idle = true;
    for (auto& p : env.ports) ports_idle &= p->idle();
    if (ports_idle && env.host.dirty_lines() == 0) break;
    while (env.hm.reads_outstanding() < 64) env.hm.read(device_reads[env.rng.below(device_reads.size())]);
    env.step();
    if (env.cycle() - start > 200000) {
      env.chk.error("ownership requests not done after 200,000 cycles");
      break;
    }
  }
  env.hm.cpl_stall = 0;
  if (!env.quiesce()) return false;
  env.chk.info("%llu host reads completed beside %zu ownership requests", (unsigned long long)env.hm.reads_done, owned.size());
  return env.drain();
}

}  // namespace hdc

namespace hdc {

// UPSETS IN THE HOST MEMORY LINE BUFFER AND THE SNOOP DATA BUFFER
// Read completions wait behind a low ready, and forwarded snoop data waits for
// a D2H data credit, while bits flip in every row of the buffer that holds
// them. One flipped bit is corrected. Two in one granule poison the line.

namespace {

std::vector<int> buffer_rams(Env& env, int width, const char* unit) {
  std::vector<int> found;
  for (int i = 0; i < hdc_ram_count(); i++)
    if (hdc_ram_width(i) == width && std::string(hdc_ram_path(i)).find(unit) != std::string::npos) found.push_back(i);
  env.chk.check(!found.empty(), "no %d-bit RAM under a %s instance among %d RAMs", width, unit, hdc_ram_count());
  return found;
}

// The row layout of these buffers is not visible at the ports. Bits 4, 13, 277 and 332 put two
// errors, and never three, in at least one code word whether a row keeps its words whole (72 or
// 73 bits), puts the data first, or interleaves eight or nine words bit by bit.
bool flip_rows(Env& env, const std::vector<int>& rams, bool double_bit) {
  static const int single[] = {4};
  static const int pairs[] = {4, 13, 277, 332};
  const int* bits = double_bit ? pairs : single;
  int count = double_bit ? 4 : 1;
  uint64_t before = hdc_ram_flips_applied(), requested = 0;
  for (int ram : rams) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++) {
      for (int i = 0; i < count; i++) {
        requested++;
        if (!env.chk.check(hdc_ram_flip_request(path.c_str(), row, bits[i]) == 0, "flip refused for %s", path.c_str()))
          return false;
      }
    }
  }
  env.step();
  return env.chk.check(hdc_ram_flips_applied() - before == requested, "%llu of %llu buffer bit flips landed",
                       (unsigned long long)(hdc_ram_flips_applied() - before), (unsigned long long)requested);
}

}  // namespace

static bool host_memory_buffer_upsets(Env& env, bool double_bit) {
  std::vector<int> rams = buffer_rams(env, 649, "hostmem");
  if (rams.empty()) return false;
  std::vector<HmAccessPtr> reads;
  env.hm.hold_completions = true;
  for (unsigned i = 0; i < 6; i++) reads.push_back(env.hm.read(device_line(kDevicePage, 8 + i + (double_bit ? 8 : 0))));
  if (!env.wait_for(
          [&] {
            for (auto& a : reads)
              if (!a->accepted) return false;
            return env.top->hm_rd_cpl_valid_o != 0;
          },
          5000, "read completions held behind a low ready"))
    return false;
  env.cycles(300);
  if (!flip_rows(env, rams, double_bit)) return false;
  uint64_t flipped_at = env.cycle();
  for (auto& a : reads) a->injected = double_bit;
  env.hm.hold_completions = false;
  if (!wait_done(env, reads)) return false;
  for (auto& a : reads)
    if (double_bit && a->t_cpl_presented > flipped_at)
      env.chk.check(a->cpl_poison, "read of line 0x%llx held in a row with two flipped bits completed without poison",
                    (unsigned long long)a->line);
  return true;
}

static bool snoop_buffer_upsets(Env& env, bool double_bit) {
  std::vector<int> rams = buffer_rams(env, 577, "snoop");
  if (rams.empty()) return false;
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < 4; i++) lines.push_back(host_line(200 + i + (double_bit ? 8 : 0)));
  for (unsigned i = 0; i < lines.size(); i++) write_line(env, lines[i], i % kPorts);
  if (!env.quiesce()) return false;

  // The device holds no data credit, so the forwarded data waits in the buffer. The second
  // round flips bit 4 again, which undoes the first round's flip in rows not written since.
  size_t before = env.host.snoop_log.size();
  for (unsigned i = 0; i < lines.size(); i++) env.host.snoop(i % 2 ? kSnpInv : kSnpData, lines[i]);
  env.cycles(400);
  if (!flip_rows(env, rams, double_bit)) return false;
  if (double_bit)
    for (uint64_t line : lines) env.model.poison_line(line);
  env.host.give_credits(2, unsigned(lines.size()));
  if (!env.quiesce()) return false;
  for (size_t i = before; i < env.host.snoop_log.size(); i++) {
    const SnoopRecord& r = env.host.snoop_log[i];
    if (r.has_data && double_bit)
      env.chk.check(r.data_poison, "snoop data of line 0x%llx held in a row with two flipped bits is not poisoned",
                    (unsigned long long)r.line);
  }
  return true;
}

HDC_TEST(buffer_upsets_host_memory_snoop) {
  setup_pages(env);
  env.host.knobs.hold_data_credits = true;
  if (!env.start()) return false;
  for (bool double_bit : {false, true}) {
    if (!host_memory_buffer_upsets(env, double_bit)) return false;
    if (!snoop_buffer_upsets(env, double_bit)) return false;
  }
  env.host.knobs.hold_data_credits = false;
  return env.drain();
}

}  // namespace hdc
