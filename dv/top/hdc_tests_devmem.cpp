#include <algorithm>
#include <cstdio>

#include "hdc_tb.h"

namespace hdc {

static unsigned max_size() { return kLarge ? 6 : 5; }
static unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

// DEVICE-BIAS LINES THAT MISS
// The streams use the lowest sets of every bank, one cache stride apart, so no
// line is read twice and the drain has few sets to evict.
constexpr unsigned kSetsPerBank = 16;

static uint64_t strides(Env& env) { return (kDevmemSize >> kLineShift) / env.build.sets(); }

// Line k of bank b. Sets kSetsPerBank and above of a bank are left to other uses.
static uint64_t bank_line(Env& env, unsigned bank, uint64_t k) {
  uint64_t set = bank + uint64_t(env.build.banks) * (k % kSetsPerBank);
  return (kDevmemBase >> kLineShift) + set + (k / kSetsPerBank) * env.build.sets();
}

// The bank is the low bits of the set index
static unsigned bank_of(Env& env, uint64_t line) { return unsigned(line & (env.build.banks - 1)); }

static void device_bias_window(Env& env) {
  for (uint64_t page = 0; page < (kDevmemSize >> kPageShift); page++) env.model.set_bias(page, true);
}

// Fixed HBM timing, plain ports. RREADY is never low, so an R beat is taken in
// the cycle it is presented and its t_presented is its handshake cycle.
static void plain_timing(Env& env, unsigned hbm_latency) {
  env.hbm.knobs = HbmKnobs();
  env.hbm.knobs.read_latency = hbm_latency;
  env.hbm.knobs.jitter = 0;
  for (auto& p : env.ports) p->knobs = AxiMasterKnobs();
}

// COMPLETION HOOKS
// Reads of the test are counted on top of the testbench's own hooks, which
// are put back before the drain.
struct ReadMeter {
  Env& env;
  std::vector<std::function<void(const AxiTxnPtr&)>> saved_done;
  std::function<void(unsigned, uint64_t)> saved_read;
  std::function<void(unsigned port, const AxiTxn& t)> on_read_done;
  uint64_t fills = 0;  // HBM reads of the bank fill client

  explicit ReadMeter(Env& e) : env(e) {
    for (unsigned p = 0; p < kPorts; p++) {
      saved_done.push_back(env.ports[p]->on_done);
      env.ports[p]->on_done = [this, p](const AxiTxnPtr& t) {
        saved_done[p](t);
        if (!t->write && on_read_done) on_read_done(p, *t);
      };
    }
    saved_read = env.hbm.on_read;
    env.hbm.on_read = [this](unsigned id, uint64_t addr) {
      saved_read(id, addr);
      if (((id >> 8) & 3) == 0) fills++;
    };
  }
  void restore() {
    for (unsigned p = 0; p < kPorts; p++) env.ports[p]->on_done = saved_done[p];
    env.hbm.on_read = saved_read;
  }
};

static unsigned beats_in(const AxiTxn& t, uint64_t from, uint64_t to) {
  unsigned n = 0;
  for (const Beat& b : t.beats)
    if (b.t_presented >= from && b.t_presented < to) n++;
  return n;
}

// DEVICE MEMORY READ BANDWIDTH
// Every port keeps its 64 line reads in the cache and a few more queued, each
// a full line of a new device-bias line, so every read is a fill from HBM.
// Consecutive lines go to different banks.

constexpr unsigned kBandwidthLatency = 100;
constexpr uint64_t kBandwidthWarmup = 2000;
constexpr uint64_t kBandwidthWindow = 6000;
constexpr unsigned kPendingPerPort = 80;

HDC_TEST(devmem_read_bandwidth) {
  device_bias_window(env);
  plain_timing(env, kBandwidthLatency);
  if (!env.start()) return false;
  env.watchdog = 5000;

  ReadMeter meter(env);
  std::vector<unsigned> pending(kPorts, 0), sequence(kPorts, 0);
  std::vector<uint64_t> beats(kPorts, 0);
  uint64_t from = 0, to = 0, first_half = 0;
  meter.on_read_done = [&](unsigned p, const AxiTxn& t) {
    pending[p]--;
    beats[p] += beats_in(t, from, to);
    first_half += beats_in(t, from, from + kBandwidthWindow / 2);
  };

  uint64_t capacity = strides(env) * kSetsPerBank * env.build.banks;
  uint64_t issued = 0, host_requests = env.host.requests, fills = meter.fills;
  size_t most_in_flight = 0;
  from = env.cycle() + kBandwidthWarmup;
  to = from + kBandwidthWindow;
  while (env.cycle() < to && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts; p++) {
      while (pending[p] < kPendingPerPort && issued < capacity) {
        uint64_t line = bank_line(env, unsigned(issued % env.build.banks), issued / env.build.banks);
        env.read(p, sequence[p]++ % 16, line << kLineShift, line_beats(), max_size());
        pending[p]++;
        issued++;
      }
    }
    env.step();
    if (env.cycle() > from) most_in_flight = std::max(most_in_flight, env.hbm.reads_in_flight());
  }
  env.chk.check(issued < capacity, "the stream ran out of device memory lines after %llu reads", (unsigned long long)issued);
  if (!env.quiesce()) return false;

  uint64_t bytes = 0;
  for (unsigned p = 0; p < kPorts; p++) {
    bytes += beats[p] * (kPortBits / 8);
    env.chk.info("port %u: %llu R beats in the window", p, (unsigned long long)beats[p]);
  }
  env.chk.info("%.3f bytes per cycle in the first half of the window, %.3f in the second",
               double(first_half * (kPortBits / 8)) / double(kBandwidthWindow / 2),
               double(bytes - first_half * (kPortBits / 8)) / double(kBandwidthWindow / 2));
  env.chk.info("%llu line reads, %llu HBM fills, window cycles %llu to %llu", (unsigned long long)issued,
               (unsigned long long)(meter.fills - fills), (unsigned long long)from, (unsigned long long)to);
  env.chk.check(env.host.requests == host_requests, "device-bias reads sent %llu host requests",
                (unsigned long long)(env.host.requests - host_requests));
  env.chk.check(meter.fills - fills == issued, "%llu reads of new lines made %llu HBM fills", (unsigned long long)issued,
                (unsigned long long)(meter.fills - fills));
  env.chk.check(bytes > 0, "no R data was delivered in the measurement window");

  double per_cycle = double(bytes) / double(kBandwidthWindow);
  double peak = double(kPorts * (kPortBits / 8));
  char name[96];
  snprintf(name, sizeof name, "device memory read, HBM %u cycles, bandwidth", kBandwidthLatency);
  env.print_figure(name, per_cycle, "B/cycle", "reported");
  snprintf(name, sizeof name, "device memory read, HBM %u cycles, port peak", kBandwidthLatency);
  env.print_figure(name, 100.0 * per_cycle / peak, "%", "reported");
  snprintf(name, sizeof name, "device memory read, HBM %u cycles, most reads", kBandwidthLatency);
  env.print_figure(name, double(most_in_flight), "in flight", "reported");
  meter.restore();
  return env.drain();
}

// ONE BANK BACKLOGGED
// The stream ports read new lines of every bank but the first at a rate set
// by their outstanding reads, and the other ports keep the first bank busy
// with hits of lines cached beforehand. After a baseline window they also pile
// misses on the first bank, in its own sets, so that bank takes its fill data
// slowly. The large build gives two ports to the streams, one to the misses
// and one to the hits. The small build has one stream port and one port that
// alternates misses and hits, so there its hit rate follows its miss rate.

constexpr unsigned kBacklogLatency = 100;
constexpr uint64_t kBacklogWarmup = 1000;
constexpr uint64_t kBaselineWindow = 3000;
constexpr uint64_t kBacklogWindow = 4000;
constexpr unsigned kStreamPending = 16;
constexpr unsigned kHotPending = 80;
constexpr unsigned kHitSets = 4, kHitLinesPerSet = 4;

HDC_TEST(devmem_one_bank_backlog) {
  device_bias_window(env);
  plain_timing(env, kBacklogLatency);
  if (!env.start()) return false;
  env.watchdog = 5000;
  const unsigned banks = env.build.banks, hot = 0;
  const unsigned stream_ports = kPorts / 2;
  const bool split_hot = kPorts - stream_ports > 1;

  // Hit lines, in sets of the hot bank that the misses never use
  std::vector<uint64_t> hit_lines;
  for (unsigned s = 0; s < kHitSets; s++)
    for (unsigned k = 0; k < kHitLinesPerSet; k++)
      hit_lines.push_back(bank_line(env, hot, kSetsPerBank * k) + uint64_t(banks) * (kSetsPerBank + s));
  std::set<uint64_t> hit_set(hit_lines.begin(), hit_lines.end());
  for (size_t n = 0; n < hit_lines.size(); n++)
    env.read(unsigned(n % kPorts), unsigned(n % 16), hit_lines[n] << kLineShift, line_beats(), max_size());
  if (!env.quiesce()) return false;

  ReadMeter meter(env);
  std::vector<unsigned> pending(kPorts, 0), sequence(kPorts, 0);
  uint64_t from = 0, to = 0;
  std::vector<uint64_t> completed(banks, 0);  // misses per bank in the current window
  uint64_t hits_completed = 0, misses_issued = 0;
  meter.on_read_done = [&](unsigned p, const AxiTxn& t) {
    pending[p]--;
    if (t.t_done < from || t.t_done >= to) return;
    uint64_t line = t.addr >> kLineShift;
    if (hit_set.count(line))
      hits_completed++;
    else
      completed[bank_of(env, line)]++;
  };

  uint64_t capacity = strides(env) * kSetsPerBank;
  std::vector<uint64_t> next(banks, 0);
  unsigned stream_bank = 0, hot_turn = 0, hit_index = 0;
  auto issue_miss = [&](unsigned p, unsigned bank) {
    if (!env.chk.check(next[bank] < capacity, "bank %u ran out of device memory lines", bank)) return;
    env.read(p, sequence[p]++ % 16, bank_line(env, bank, next[bank]++) << kLineShift, line_beats(), max_size());
    pending[p]++;
    misses_issued++;
  };
  auto issue_hit = [&](unsigned p) {
    env.read(p, sequence[p]++ % 16, hit_lines[hit_index++ % hit_lines.size()] << kLineShift, line_beats(), max_size());
    pending[p]++;
  };
  auto run = [&](uint64_t cycles, bool backlog) {
    uint64_t end = env.cycle() + cycles;
    while (env.cycle() < end && !env.chk.stop()) {
      for (unsigned p = 0; p < stream_ports; p++)
        while (pending[p] < kStreamPending && !env.chk.stop()) {
          stream_bank = stream_bank % (banks - 1) + 1;
          issue_miss(p, stream_bank);
        }
      for (unsigned p = stream_ports; p < kPorts; p++)
        while (pending[p] < kHotPending && !env.chk.stop() && (backlog || !split_hot || p > stream_ports)) {
          bool hit = !backlog || (split_hot ? p > stream_ports : (hot_turn++ & 1));
          if (hit)
            issue_hit(p);
          else
            issue_miss(p, hot);
        }
      env.step();
    }
  };

  // Baseline, then the backlog, each window after a warm-up
  uint64_t host_requests = env.host.requests, fills = meter.fills;
  run(kBacklogWarmup, false);
  from = env.cycle();
  to = from + kBaselineWindow;
  run(kBaselineWindow, false);
  std::vector<uint64_t> baseline = completed;
  uint64_t baseline_hits = hits_completed;
  std::fill(completed.begin(), completed.end(), 0);
  hits_completed = 0;
  run(kBacklogWarmup, true);
  from = env.cycle();
  to = from + kBacklogWindow;
  run(kBacklogWindow, true);
  if (!env.quiesce()) return false;
  env.chk.check(env.host.requests == host_requests, "device-bias reads sent %llu host requests",
                (unsigned long long)(env.host.requests - host_requests));
  env.chk.check(meter.fills - fills == misses_issued, "%llu reads of new lines made %llu HBM fills", (unsigned long long)misses_issued,
                (unsigned long long)(meter.fills - fills));

  // Rates in lines per 1000 cycles
  double base_rate = 0, backlog_rate = 0, slowest = -1;
  for (unsigned b = 0; b < banks; b++) {
    double before = 1000.0 * double(baseline[b]) / double(kBaselineWindow);
    double during = 1000.0 * double(completed[b]) / double(kBacklogWindow);
    env.chk.info("bank %u: %.1f lines per 1000 cycles in the baseline, %.1f with bank %u backlogged", b, before, during, hot);
    env.chk.check(completed[b] > 0, "bank %u completed no read while bank %u was backlogged", b, hot);
    if (b == hot) continue;
    base_rate += before / (banks - 1);
    backlog_rate += during / (banks - 1);
    double kept = before > 0 ? during / before : 0;
    if (slowest < 0 || kept < slowest) slowest = kept;
  }
  env.chk.check(base_rate > 0, "the other banks completed no read in the baseline window");
  double hot_rate = 1000.0 * double(completed[hot]) / double(kBacklogWindow);
  double hit_rate = 1000.0 * double(hits_completed) / double(kBacklogWindow);
  double base_hit_rate = 1000.0 * double(baseline_hits) / double(kBaselineWindow);
  env.chk.check(hits_completed > 0, "no hit of bank %u completed while it was backlogged", hot);
  env.print_figure("backlogged bank, fills per 1000 cycles", hot_rate, "lines", "reported");
  env.print_figure("backlogged bank, hits per 1000 cycles, baseline", base_hit_rate, "lines", "reported");
  env.print_figure("backlogged bank, hits per 1000 cycles, backlog", hit_rate, "lines", "reported");
  env.print_figure("other banks, baseline, per bank per 1000 cycles", base_rate, "lines", "reported");
  env.print_figure("other banks, backlog, per bank per 1000 cycles", backlog_rate, "lines", "reported");
  env.print_figure("other banks, slowest bank's rate kept", 100.0 * slowest, "%", "reported");
  meter.restore();
  return env.drain();
}

}  // namespace hdc
