#include <algorithm>
#include <string>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

namespace {

constexpr uint64_t kTop = uint64_t(1) << 48;  // end of the physical address space

uint64_t requests(Env& env, unsigned op) { return env.host.request_count[op]; }

bool expect_count(Env& env, unsigned op, uint64_t before, uint64_t want, const char* why) {
  uint64_t got = requests(env, op) - before;
  return env.chk.check(got == want, "%s: %llu %s requests, expected %llu", why, (unsigned long long)got, d2h_req_name(op),
                       (unsigned long long)want);
}

// Every host request taken by the host model, with its cycle
struct RequestLog {
  struct Entry {
    unsigned op, tag;
    uint64_t line, cycle;
  };
  std::vector<Entry> entries;

  explicit RequestLog(Env& env) {
    auto prior = env.host.on_request;
    env.host.on_request = [this, &env, prior](unsigned op, unsigned tag, uint64_t line) {
      if (prior) prior(op, tag, line);
      entries.push_back({op, tag, line, env.cycle()});
    };
  }
  const Entry* find(unsigned op, uint64_t line) const {
    for (const Entry& e : entries)
      if (e.op == op && e.line == line) return &e;
    return nullptr;
  }
  unsigned count(unsigned op, uint64_t line) const {
    return unsigned(std::count_if(entries.begin(), entries.end(), [&](const Entry& e) { return e.op == op && e.line == line; }));
  }
};

// RESET EDGES
// The tests drive the APB pins themselves around the release of rst_ni,
// because the driver only starts a transfer a cycle after it is queued. The
// pins are set after each step, over what the driver left on them.

// Ready and credit outputs, which stay low until the cycle after INIT_DONE is set
struct QuietWatch {
  bool seen = false;
  uint64_t first = 0;
  std::string name;

  void sample(Env& env) {
    Vhdc_top& top = *env.top;
    top.eval();
    const struct {
      const char* name;
      bool high;
    } outputs[] = {{"acc_awready_o", top.acc_awready_o != 0},
                   {"acc_wready_o", top.acc_wready_o != 0},
                   {"acc_arready_o", top.acc_arready_o != 0},
                   {"hm_rd_req_ready_o", top.hm_rd_req_ready_o != 0},
                   {"hm_wr_req_ready_o", top.hm_wr_req_ready_o != 0},
                   {"host_h2d_snp_credit_o", top.host_h2d_snp_credit_o != 0},
                   {"host_h2d_rsp_credit_o", top.host_h2d_rsp_credit_o != 0},
                   {"host_h2d_data_credit_o", top.host_h2d_data_credit_o != 0}};
    for (const auto& o : outputs) {
      if (!o.high || seen) continue;
      seen = true;
      first = env.cycle();
      name = o.name;
    }
  }
};

void set_apb(Env& env, bool psel, bool penable, bool write, uint32_t addr, uint32_t data) {
  Vhdc_top& top = *env.top;
  top.apb_psel_i = psel;
  top.apb_penable_i = penable;
  top.apb_pwrite_i = write;
  top.apb_paddr_i = addr;
  top.apb_pwdata_i = data;
  top.apb_pstrb_i = write ? 0xf : 0;
}

// A transfer whose setup phase is the first cycle after rst_ni rises has
// completed by the fourth edge, because the block leaves reset within three
// cycles and then answers without wait states.
constexpr unsigned kHeldEdges = 4;

struct Transfer {
  bool write = false;
  uint32_t addr = 0, data = 0;
  bool done = false, slverr = false;
  uint32_t rdata = 0;
  unsigned edges = 0;  // setup edge to completion edge, both counted
};

// One transfer whose setup phase is the current cycle
bool raw_transfer(Env& env, Transfer& t, QuietWatch& watch, unsigned limit = 32) {
  set_apb(env, true, false, t.write, t.addr, t.data);
  watch.sample(env);
  env.step();
  t.edges = 1;
  while (t.edges < limit && !env.chk.stop()) {
    set_apb(env, true, true, t.write, t.addr, t.data);
    watch.sample(env);
    bool ready = env.top->apb_pready_o;
    t.slverr = env.top->apb_pslverr_o;
    t.rdata = env.top->apb_prdata_o;
    env.step();
    t.edges++;
    if (ready) {
      t.done = true;
      return true;
    }
  }
  return env.chk.check(false, "APB %s of 0x%03x begun after reset got no PREADY in %u edges", t.write ? "write" : "read",
                       t.addr, limit);
}

bool check_held(Env& env, const Transfer& t, unsigned low, const char* what) {
  bool ok = env.chk.check(t.done && !t.slverr, "%s after %u reset cycles: %s", what, low,
                          !t.done ? "not completed" : "answered PSLVERR");
  return env.chk.check(t.edges <= kHeldEdges, "%s after %u reset cycles completed %u edges after the release, limit %u", what,
                       low, t.edges, kHeldEdges) &&
         ok;
}

// rst_ni low for the given edges, with PSEL and PENABLE driven in every pattern
// when asked, PREADY checked low in every cycle and the pins idle at release
bool hold_reset(Env& env, unsigned low, bool drive_apb, QuietWatch& watch) {
  env.reset_assert();
  for (unsigned n = 0; n < low && !env.chk.stop(); n++) {
    if (drive_apb) {
      static const bool kSel[] = {true, true, true, false, true, true};
      static const bool kEnable[] = {false, true, true, false, true, false};
      unsigned k = n % 6;
      set_apb(env, kSel[k], kEnable[k], n % 2 == 0, reg::kScrubInterval, 0xbad0000u | n);
    }
    watch.sample(env);
    env.chk.check(!env.top->apb_pready_o, "apb_pready_o high with rst_ni low, %u cycles into a reset of %u, PSEL %d PENABLE %d", n,
                  low, env.top->apb_psel_i, env.top->apb_penable_i);
    env.step();
  }
  env.model.resync({});
  env.reset_release();
  return !env.chk.stop();
}

// STATUS polled until INIT_DONE, every cycle watched
bool wait_init(Env& env, QuietWatch& watch, unsigned low) {
  uint64_t released = env.cycle();
  uint64_t last_clear = 0;
  bool done = false, any_clear = false;
  while (!done && !env.chk.stop()) {
    if (env.cycle() > released + 400) return env.chk.check(false, "STATUS.INIT_DONE not set 400 cycles after reset");
    env.apb.read(reg::kStatus, [&](uint32_t value, bool) {
      if (value & reg::kStatusInitDone) {
        done = true;
      } else {
        any_clear = true;
        last_clear = env.cycle();
      }
    });
    while (!env.apb.idle() && !env.chk.stop()) {
      env.step();
      watch.sample(env);
    }
  }
  env.chk.check(!watch.seen || !any_clear || watch.first > last_clear,
                "%s high at cycle %llu after a reset of %u cycles, while STATUS.INIT_DONE still read 0 at cycle %llu", watch.name.c_str(),
                (unsigned long long)watch.first, low, (unsigned long long)last_clear);
  return !env.chk.stop();
}

const unsigned kResetLengths[] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};

}  // namespace

// PSEL and PENABLE in reset, ready and credit outputs until INIT_DONE
HDC_TEST(reset_edge_apb_held_low) {
  if (!env.start()) return false;
  uint64_t line = host_line(1200);
  for (unsigned low : kResetLengths) {
    QuietWatch watch;
    if (!hold_reset(env, low, true, watch)) return false;
    for (unsigned p = 0; p < kPorts; p++) read_line(env, line + p, p, low % 16);
    write_line(env, line + 8, 0, 1);
    Transfer id;
    id.addr = reg::kId;
    if (!raw_transfer(env, id, watch)) return false;
    check_held(env, id, low, "read of ID");
    env.chk.check(id.rdata == HDC_ID_VALUE, "ID read as reset ended gave 0x%08x", id.rdata);
    if (!wait_init(env, watch, low) || !env.quiesce()) return false;
  }
  return env.drain();
}

// A write whose setup phase is the first cycle after rst_ni rises takes effect
HDC_TEST(reset_edge_apb_write) {
  if (!env.start()) return false;
  for (unsigned low : kResetLengths) {
    QuietWatch watch;
    if (!hold_reset(env, low, false, watch)) return false;
    Transfer write;
    write.write = true;
    write.addr = reg::kScrubInterval;
    write.data = 0x00001234u | low << 16;
    if (!raw_transfer(env, write, watch)) return false;
    check_held(env, write, low, "write of SCRUB_INTERVAL");
    if (!wait_init(env, watch, low)) return false;
    uint32_t value = env.apb_read(reg::kScrubInterval);
    env.chk.check(value == write.data, "SCRUB_INTERVAL written as a reset of %u cycles ended reads 0x%08x, expected 0x%08x", low,
                  value, write.data);
  }
  return !env.chk.stop();
}

// A read in the same cycle returns the reset value, and a write and read that follow it at once
HDC_TEST(reset_edge_apb_read) {
  if (!env.start()) return false;
  for (unsigned low : {1u, 2u, 3u, 5u, 8u, 12u}) {
    env.apb_write(reg::kScrubInterval, 0x55u + low);
    QuietWatch watch;
    if (!hold_reset(env, low, false, watch)) return false;
    Transfer first, write, second;
    first.addr = second.addr = write.addr = reg::kScrubInterval;
    write.write = true;
    write.data = 0x00a00000u | low;
    if (!raw_transfer(env, first, watch)) return false;
    check_held(env, first, low, "read of SCRUB_INTERVAL");
    env.chk.check(first.rdata == 0, "SCRUB_INTERVAL read as a reset of %u cycles ended gave 0x%08x, reset value 0", low, first.rdata);
    if (!raw_transfer(env, write, watch) || !raw_transfer(env, second, watch)) return false;
    env.chk.check(write.done && !write.slverr && second.done && !second.slverr, "write and read after the first read failed");
    env.chk.check(second.rdata == write.data, "SCRUB_INTERVAL read 0x%08x after a write of 0x%08x behind the first read", second.rdata,
                  write.data);
    if (!wait_init(env, watch, low)) return false;
    uint32_t value = env.apb_read(reg::kScrubInterval);
    env.chk.check(value == write.data, "SCRUB_INTERVAL reads 0x%08x after INIT_DONE, expected 0x%08x", value, write.data);
  }
  return !env.chk.stop();
}

// DEVMEM_SIZE written as reset ends programs the window: device memory is served as such
HDC_TEST(reset_edge_devmem_window) {
  if (!env.start()) return false;
  unsigned round = 0;
  for (unsigned low : {1u, 3u, 6u, 12u}) {
    QuietWatch watch;
    if (!hold_reset(env, low, false, watch)) return false;
    Transfer size;
    size.write = true;
    size.addr = reg::kDevmemSizeLo;
    size.data = uint32_t(kDevmemSize);
    if (!raw_transfer(env, size, watch)) return false;
    check_held(env, size, low, "write of DEVMEM_SIZE_LO");
    if (!wait_init(env, watch, low)) return false;
    env.apb_write(reg::kDevmemBaseLo, uint32_t(kDevmemBase));
    env.apb_write(reg::kDevmemBaseHi, uint32_t(kDevmemBase >> 32));
    env.apb_write(reg::kDevmemSizeHi, uint32_t(kDevmemSize >> 32));
    env.apb_write(reg::kBiasTableBaseLo, uint32_t(kBiasTableBase));
    env.apb_write(reg::kBiasTableBaseHi, uint32_t(kBiasTableBase >> 32));
    uint32_t value = env.apb_read(reg::kDevmemSizeLo);
    env.chk.check(value == uint32_t(kDevmemSize), "DEVMEM_SIZE_LO written as a reset of %u cycles ended reads 0x%08x, expected 0x%08x",
                  low, value, uint32_t(kDevmemSize));

    // Device-bias lines: an HBM fill and no host request, and a host memory port read served from HBM
    uint64_t line = device_line(20 + round, 3), other = device_line(20 + round, 9);
    uint64_t before = env.host.requests, fills = env.hbm.reads;
    read_line(env, line, round % kPorts, 2);
    env.hm.read(other);
    if (!env.quiesce()) return false;
    env.chk.check(env.host.requests == before, "a device-bias read after a reset of %u cycles sent %llu host requests", low,
                  (unsigned long long)(env.host.requests - before));
    env.chk.check(env.hbm.reads - fills >= 2, "a device-bias read and a host memory port read made %llu HBM reads, expected 2",
                  (unsigned long long)(env.hbm.reads - fills));
    round++;
  }
  return env.drain();
}

// WINDOW AND RANGE AT THE TOP OF THE ADDRESS SPACE

// Device memory is the last MiB below 2^48, in host bias
HDC_TEST(devmem_window_at_top) {
  const uint64_t base = kTop - (uint64_t(1) << 20), size = uint64_t(1) << 20;
  env.model.devmem_base = base;
  env.model.devmem_size = size;
  for (uint64_t page = 0; page < (size >> kPageShift); page++) env.model.set_bias(page, false);
  RequestLog log(env);
  std::vector<std::pair<unsigned, uint64_t>> hbm_reads;
  auto prior = env.hbm.on_read;
  env.hbm.on_read = [&, prior](unsigned id, uint64_t addr) {
    prior(id, addr);
    hbm_reads.push_back({(id >> 8) & 3, addr});
  };
  auto fill_at = [&](uint64_t addr) {
    return std::any_of(hbm_reads.begin(), hbm_reads.end(), [&](const std::pair<unsigned, uint64_t>& r) { return r.first == 0 && r.second == addr; });
  };
  auto engine_at = [&](uint64_t addr) {
    return std::any_of(hbm_reads.begin(), hbm_reads.end(), [&](const std::pair<unsigned, uint64_t>& r) { return r.first == 3 && r.second == addr; });
  };

  if (!env.start(false)) return false;
  env.apb_write(reg::kDevmemBaseLo, uint32_t(base));
  env.apb_write(reg::kDevmemBaseHi, uint32_t(base >> 32));
  env.apb_write(reg::kDevmemSizeLo, uint32_t(size));
  env.apb_write(reg::kDevmemSizeHi, uint32_t(size >> 32));
  env.apb_write(reg::kBiasTableBaseLo, uint32_t(kBiasTableBase));
  env.apb_write(reg::kBiasTableBaseHi, uint32_t(kBiasTableBase >> 32));
  env.chk.check(env.apb_read(reg::kDevmemBaseHi) == 0xffff && env.apb_read(reg::kDevmemBaseLo) == uint32_t(base),
                "DEVMEM_BASE does not read back");

  // First line of the window and first line of its last page
  const uint64_t first = base >> kLineShift, last_page = (kTop - 4096) >> kLineShift;
  for (uint64_t line : {first, last_page}) {
    read_line(env, line, 0, 1);
    if (!env.quiesce()) return false;
    unsigned want = env.model.read_miss_request(line, true);
    env.chk.check(want == kRdOwnNoData, "the reference model does not take line 0x%llx as host-bias device memory",
                  (unsigned long long)line);
    env.chk.check(log.count(kRdOwnNoData, line) == 1 && !log.find(kRdShared, line),
                  "a read of window line 0x%llx sent %u RdOwnNoData and %u RdShared, expected one RdOwnNoData",
                  (unsigned long long)line, log.count(kRdOwnNoData, line), log.count(kRdShared, line));
    env.chk.check(fill_at(env.model.hbm_addr(line)), "no HBM fill of line 0x%llx at HBM address 0x%llx", (unsigned long long)line,
                  (unsigned long long)env.model.hbm_addr(line));
  }
  env.chk.check(env.model.hbm_addr(first) == 0 && fill_at(0), "the window's first line was not filled from HBM address 0");

  // The host memory port serves the window as device memory
  const uint64_t written = first + 64 * 5 + 7, read_only = first + 64 * 9;
  Line data = random_line(env);
  env.hm.write(written, data, kFullMask, false);
  env.hm.read(read_only);
  if (!env.quiesce()) return false;
  env.hm.read(written);
  if (!env.quiesce()) return false;
  env.chk.check(engine_at(env.model.hbm_addr(read_only)) && engine_at(env.model.hbm_addr(written)),
                "host memory port reads of the window made no HBM read at their device memory offsets");
  read_line(env, written, kPorts - 1, 4);
  if (!env.quiesce()) return false;
  env.chk.check(log.count(kRdOwnNoData, written) == 1, "a read of host-written window line 0x%llx sent %u RdOwnNoData, expected 1",
                (unsigned long long)written, log.count(kRdOwnNoData, written));
  return env.drain();
}

// A flush of the last page below 2^48 covers its lines
HDC_TEST(maint_range_at_top) {
  UnitBench tb(env);
  RequestLog log(env);
  env.host.knobs.go_e_for_shared = 1.0;
  if (!env.start()) return false;
  const uint64_t clean = (kTop - 0x1c0) >> kLineShift, dirty = (kTop - 0x80) >> kLineShift, last = (kTop - 0x40) >> kLineShift;
  const uint64_t below = (kTop - 4096 - 64) >> kLineShift;  // outside the range
  read_line(env, clean, 0, 1);
  read_line(env, last, kPorts - 1, 2);
  read_line(env, below, 0, 3);
  write_line(env, dirty, kPorts - 1, 4);
  if (!tb.settle()) return false;
  for (uint64_t line : {clean, last, below}) {
    const HostLine* r = env.host.record(line);
    if (!env.chk.check(r && r->state == 2, "line 0x%llx was not granted E", (unsigned long long)line)) return false;
  }

  if (!env.chk.check(tb.maint(0, kTop - 4096, 4096), "MAINT_CMD answered PSLVERR")) return false;
  if (!tb.wait_maint()) return false;
  uint64_t done = env.cycle();
  tb.write(kMaintStatus, kMaintDone);
  for (uint64_t line : {clean, last}) {
    const RequestLog::Entry* e = log.find(kCleanEvict, line);
    env.chk.check(e && e->cycle < done, "no CleanEvict of E line 0x%llx before MAINT_STATUS.DONE of a range ending at 2^48",
                  (unsigned long long)line);
  }
  const RequestLog::Entry* e = log.find(kDirtyEvict, dirty);
  env.chk.check(e && e->cycle < done, "no DirtyEvict of M line 0x%llx before MAINT_STATUS.DONE of a range ending at 2^48",
                (unsigned long long)dirty);
  env.chk.check(!log.find(kCleanEvict, below), "line 0x%llx below the range was evicted", (unsigned long long)below);
  for (uint64_t line : {clean, last, dirty}) maint_check_flushed(env.chk, env.model, env.host, line);

  // The flushed line misses again
  uint64_t shared = requests(env, kRdShared);
  read_line(env, clean, kPorts - 1, 5);
  if (!tb.settle()) return false;
  expect_count(env, kRdShared, shared, 1, "read of a line after its flush");
  return env.drain();
}

// ALLOCATING READ BEHIND A RDCURR

HDC_TEST(rdcurr_then_allocating_read) {
  RequestLog log(env);
  uint64_t go_cycle = 0, data_cycle = 0;
  unsigned curr_tag = ~0u;
  env.host.knobs.latency = 120;
  env.host.knobs.jitter = 0;
  if (!env.start()) return false;
  const uint64_t line = host_line(4321);
  env.host.on_response = [&](unsigned op, unsigned tag, uint64_t) {
    if (tag == curr_tag && op == kGoI && !go_cycle) go_cycle = env.cycle();
  };
  size_t data_seen = env.host.data_cycles.size();

  env.read(0, 2, line << kLineShift, line_beats(), max_size(), kIncr, 0x0);
  if (!env.wait_for([&] { return log.find(kRdCurr, line) != nullptr; }, 1000, "the RdCurr of the no-allocate read")) return false;
  curr_tag = log.find(kRdCurr, line)->tag;
  env.cycles(13);
  AxiTxnPtr allocating = env.read(kPorts - 1, 3, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
  if (!env.quiesce()) return false;
  if (env.host.data_cycles.size() > data_seen) data_cycle = env.host.data_cycles[data_seen];

  // The expected requests follow the reference model's join rule
  bool joins = env.model.read_joins(line, kRdCurr, true);
  const RequestLog::Entry* shared = log.find(kRdShared, line);
  env.chk.check(log.count(kRdCurr, line) == 1, "%u RdCurr requests of the line, expected 1", log.count(kRdCurr, line));
  env.chk.check(log.count(kRdShared, line) == (joins ? 0u : 1u), "%u RdShared requests of the line after a RdCurr, expected %u",
                log.count(kRdShared, line), joins ? 0u : 1u);
  if (shared) {
    env.chk.check(go_cycle && data_cycle && shared->cycle > go_cycle && shared->cycle > data_cycle,
                  "RdShared at cycle %llu before the RdCurr's tracker completed (GO-I at %llu, data at %llu)",
                  (unsigned long long)shared->cycle, (unsigned long long)go_cycle, (unsigned long long)data_cycle);
    env.chk.check(allocating->t_first > shared->cycle, "the allocating read returned data at cycle %llu, before its RdShared at %llu",
                  (unsigned long long)allocating->t_first, (unsigned long long)shared->cycle);
  }
  env.host.on_response = nullptr;

  // The line is installed: allocating and no-allocate reads hit
  uint64_t curr = requests(env, kRdCurr), all = env.host.requests;
  read_line(env, line, 0, 4);
  env.read(kPorts - 1, 5, line << kLineShift, line_beats(), max_size(), kIncr, 0x0);
  if (!env.quiesce()) return false;
  expect_count(env, kRdCurr, curr, 0, "no-allocate read of the installed line");
  env.chk.check(env.host.requests == all, "reads of the line after its install sent %llu host requests",
                (unsigned long long)(env.host.requests - all));
  return env.drain();
}

// WHOLE-CACHE COMMAND AFTER A RANGE FLUSH
// A range of host memory is flushed under traffic, then a whole-cache flush
// starts with MAINT_BASE and MAINT_SIZE left as they were.

HDC_TEST(maint_whole_after_range) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  env.host.knobs.go_e_for_shared = 0.5;
  if (!env.start()) return false;
  const unsigned range_lines = 232;
  const uint64_t first = host_line(env.build.sets() * 8);
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < 2 * env.build.sets(); n += 5) lines.push_back(first + n);
  for (unsigned n = 0; n < 16; n++) lines.push_back(host_line(300 + n));
  env.host.snoop_lines = lines;
  env.host.knobs.snoop_rate = 0.02;
  auto traffic = [&](unsigned bursts) {
    for (unsigned i = 0; i < bursts; i++) env.random_burst(unsigned(env.rng.below(kPorts)), env.rng.chance(0.5), lines);
  };

  // Range flush
  const uint64_t base = first + 7;
  traffic(100);
  tb.run(200);
  env.chk.info("range flush of %u lines from line 0x%llx", range_lines, (unsigned long long)base);
  if (!env.chk.check(tb.maint(0, base << kLineShift, uint64_t(range_lines) << kLineShift), "MAINT_CMD answered PSLVERR")) return false;
  traffic(40);
  if (!tb.wait_maint()) return false;
  tb.write(kMaintStatus, kMaintDone);

  // Whole-cache flush
  traffic(60);
  env.chk.check((tb.read(kMaintStatus) & kMaintBusy) == 0, "MAINT_STATUS.BUSY set before the whole-cache command");
  tb.run(env.rng.below(24));
  env.chk.info("whole-cache flush");
  if (!env.chk.check(tb.write(kMaintCmd, kMaintWhole), "MAINT_CMD of a whole-cache flush answered PSLVERR")) return false;
  traffic(40);
  if (!tb.wait_maint(200000)) return false;
  tb.write(kMaintStatus, kMaintDone);

  env.host.knobs.snoop_rate = 0;
  if (!tb.settle()) return false;
  return env.drain();
}

}  // namespace hdc
