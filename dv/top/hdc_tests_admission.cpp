#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "hdc_tb.h"

namespace hdc {

namespace {

unsigned full_size() { return kLarge ? 6 : 5; }
unsigned line_len() { return 64 / (kPortBits / 8) - 1; }

// LINES OF ONE BANK
// The bank is the low bits of the set index. The misses of the hot bank cycle
// through its first sets, and the lines cached beforehand sit in sets above
// them in every bank, so the misses never evict them.
constexpr unsigned kHotBank = 0;
constexpr unsigned kMissSets = 16;
constexpr unsigned kHitSetBase = 32;
constexpr unsigned kHitSets = 4;
constexpr unsigned kHitLinesPerSet = 4;

uint64_t bank_line(Env& env, bool device, unsigned bank, unsigned set, uint64_t k) {
  uint64_t base = (device ? kDevmemBase : kHostBase) >> kLineShift;
  return base + bank + uint64_t(env.build.banks) * set + k * env.build.sets();
}

unsigned bank_of(Env& env, uint64_t line) { return unsigned(line & (env.build.banks - 1)); }

// COMPLETION HOOK
// Reads are counted on top of the testbench's own hooks, which are put back
// before the drain.
struct Meter {
  Env& env;
  std::vector<std::function<void(const AxiTxnPtr&)>> saved;
  std::function<void(unsigned, uint64_t)> saved_hbm_read;
  std::function<void(unsigned port, const AxiTxn& t)> on_read;
  uint64_t fills = 0;  // HBM reads of the bank fill client

  explicit Meter(Env& e) : env(e) {
    for (unsigned p = 0; p < kPorts; p++) {
      saved.push_back(env.ports[p]->on_done);
      env.ports[p]->on_done = [this, p](const AxiTxnPtr& t) {
        saved[p](t);
        if (!t->write && on_read) on_read(p, *t);
      };
    }
    saved_hbm_read = env.hbm.on_read;
    env.hbm.on_read = [this](unsigned id, uint64_t addr) {
      saved_hbm_read(id, addr);
      if (((id >> 8) & 3) == 0) fills++;
    };
  }
  void restore() {
    for (unsigned p = 0; p < kPorts; p++) env.ports[p]->on_done = saved[p];
    env.hbm.on_read = saved_hbm_read;
  }
};

// HITS TO A CONGESTED BANK AND READS OF OTHER BANKS
// One port keeps more misses of the hot bank outstanding than the bank has
// trackers and wait-buffer entries, each a new line whose fill is slow (a
// device-memory line with a long HBM latency, or a host-memory line with a
// long host latency). Beside it, reads of lines cached beforehand go to the
// hot bank (hits) and to every other bank. They come from other ports, or
// from the port that piles the misses, with IDs of their own so that R order
// does not tie them to the misses.

constexpr unsigned kFillLatency = 500;
constexpr unsigned kHostLatency = 800;
constexpr uint64_t kWarmup = 1000;
constexpr uint64_t kBaselineWindow = 2000;
constexpr uint64_t kWindow = 3000;
constexpr unsigned kMissIds = 8, kHitId = 8, kOtherId = 12;  // IDs 0-7 misses, 8-11 hits, 12-15 reads of other banks

struct Plan {
  bool device_misses;
  bool same_port;
};

struct Rates {
  double hits = 0, others = 0, misses = 0;
};

bool admission(Env& env, const Plan& plan) {
  const unsigned banks = env.build.banks;
  const unsigned miss_port = 0;
  std::vector<unsigned> hit_ports, other_ports;
  if (plan.same_port) {
    hit_ports = {miss_port};
    other_ports = {miss_port};
  } else if (kPorts == 4) {
    hit_ports = {1};
    other_ports = {2, 3};
  } else {
    hit_ports = {1};
    other_ports = {1};
  }
  // The port that piles the misses keeps room for its hits and reads within its 64 reads
  const unsigned miss_pending = plan.same_port ? 48 : 80;
  const unsigned hit_pending = plan.same_port ? 8 : 16;
  const unsigned other_pending = plan.same_port ? 8 : 16;

  env.hbm.knobs = HbmKnobs();
  env.hbm.knobs.read_latency = plan.device_misses ? kFillLatency : 60;
  env.hbm.knobs.jitter = 0;
  env.host.knobs.latency = plan.device_misses ? 60 : kHostLatency;
  env.host.knobs.jitter = 0;
  env.host.knobs.go_e_for_shared = 0;
  for (auto& p : env.ports) p->knobs = AxiMasterKnobs();
  if (!env.start()) return false;
  env.watchdog = 8000;

  // Lines cached beforehand, device-bias E lines of every bank
  std::vector<uint64_t> hot_lines, other_lines;
  std::set<uint64_t> hot_set, other_set;
  for (unsigned b = 0; b < banks; b++)
    for (unsigned s = 0; s < kHitSets; s++)
      for (unsigned k = 0; k < kHitLinesPerSet; k++) {
        uint64_t line = bank_line(env, true, b, kHitSetBase + s, k);
        (b == kHotBank ? hot_lines : other_lines).push_back(line);
      }
  hot_set.insert(hot_lines.begin(), hot_lines.end());
  other_set.insert(other_lines.begin(), other_lines.end());
  for (size_t n = 0; n < hot_lines.size() + other_lines.size(); n++) {
    uint64_t line = n < hot_lines.size() ? hot_lines[n] : other_lines[n - hot_lines.size()];
    env.read(unsigned(n % kPorts), unsigned(n % 16), line << kLineShift, line_len(), full_size());
  }
  if (!env.quiesce()) return false;

  Meter meter(env);
  std::vector<unsigned> misses_out(kPorts, 0), hits_out(kPorts, 0), others_out(kPorts, 0), sequence(kPorts, 0);
  uint64_t from = 0, to = 0, hits_done = 0, others_done = 0, misses_done = 0;
  std::vector<uint64_t> others_by_bank(banks, 0);
  meter.on_read = [&](unsigned p, const AxiTxn& t) {
    uint64_t line = t.addr >> kLineShift;
    bool hit = hot_set.count(line), other = other_set.count(line);
    if (hit)
      hits_out[p]--;
    else if (other)
      others_out[p]--;
    else
      misses_out[p]--;
    if (t.t_done < from || t.t_done >= to) return;
    if (hit)
      hits_done++;
    else if (other) {
      others_done++;
      others_by_bank[bank_of(env, line)]++;
    } else
      misses_done++;
  };

  uint64_t miss_index = 0, issued_misses = 0, hit_turn = 0, other_turn = 0;
  const uint64_t strides = plan.device_misses ? (kDevmemSize >> kLineShift) / env.build.sets() : 1u << 20;
  const uint64_t miss_capacity = (strides - 8) * kMissSets;
  auto issue = [&](bool congest) {
    if (congest)
      while (misses_out[miss_port] < miss_pending && miss_index < miss_capacity) {
        uint64_t line = bank_line(env, plan.device_misses, kHotBank, unsigned(miss_index % kMissSets), 8 + miss_index / kMissSets);
        env.read(miss_port, unsigned(sequence[miss_port]++ % kMissIds), line << kLineShift, line_len(), full_size());
        misses_out[miss_port]++;
        miss_index++;
        issued_misses++;
      }
    for (unsigned p : hit_ports)
      while (hits_out[p] < hit_pending) {
        uint64_t line = hot_lines[hit_turn++ % hot_lines.size()];
        env.read(p, kHitId + unsigned(hit_turn % 4), line << kLineShift, line_len(), full_size());
        hits_out[p]++;
      }
    for (unsigned p : other_ports)
      while (others_out[p] < other_pending) {
        uint64_t line = other_lines[(7 * other_turn++) % other_lines.size()];
        env.read(p, kOtherId + unsigned(other_turn % 4), line << kLineShift, line_len(), full_size());
        others_out[p]++;
      }
  };
  auto run = [&](uint64_t cycles, bool congest) {
    uint64_t end = env.cycle() + cycles;
    while (env.cycle() < end && !env.chk.stop()) {
      issue(congest);
      env.step();
    }
  };
  auto rates = [&](uint64_t window) {
    Rates r;
    r.hits = 1000.0 * double(hits_done) / double(window);
    r.others = 1000.0 * double(others_done) / double(window);
    r.misses = 1000.0 * double(misses_done) / double(window);
    hits_done = others_done = misses_done = 0;
    std::fill(others_by_bank.begin(), others_by_bank.end(), 0);
    return r;
  };

  // Baseline without misses, then the congested window, each after a warm-up
  uint64_t fills = meter.fills, shared_requests = env.host.request_count[0];
  run(kWarmup, false);
  from = env.cycle();
  to = from + kBaselineWindow;
  run(kBaselineWindow, false);
  Rates baseline = rates(kBaselineWindow);
  run(kWarmup, true);
  from = env.cycle();
  to = from + kWindow;
  run(kWindow, true);
  std::vector<uint64_t> by_bank = others_by_bank;
  Rates congested = rates(kWindow);
  if (!env.quiesce()) return false;

  env.chk.check(miss_index < miss_capacity, "the misses ran out of lines after %llu reads", (unsigned long long)miss_index);
  if (plan.device_misses)
    env.chk.check(meter.fills - fills == issued_misses, "%llu misses of new device lines made %llu HBM fills",
                  (unsigned long long)issued_misses, (unsigned long long)(meter.fills - fills));
  else
    env.chk.check(env.host.request_count[0] - shared_requests == issued_misses, "%llu misses of new host lines sent %llu RdShared",
                  (unsigned long long)issued_misses, (unsigned long long)(env.host.request_count[0] - shared_requests));
  env.chk.check(congested.misses > 0, "no miss of the hot bank completed in the window");
  env.chk.check(congested.hits > 0, "no hit of the congested bank completed in the window");
  env.chk.check(congested.others > 0, "no read of another bank completed in the window");
  for (unsigned b = 0; b < banks; b++)
    if (b != kHotBank) env.chk.info("bank %u: %llu reads in the congested window", b, (unsigned long long)by_bank[b]);

  std::string prefix = std::string(plan.device_misses ? "device" : "host") + " misses, " + (plan.same_port ? "same" : "other") + " port, ";
  env.print_figure((prefix + "hot-bank fills").c_str(), congested.misses, "lines/kc", "reported");
  env.print_figure((prefix + "hot-bank hits, baseline").c_str(), baseline.hits, "lines/kc", "reported");
  env.print_figure((prefix + "hot-bank hits").c_str(), congested.hits, "lines/kc", "reported");
  env.print_figure((prefix + "other-bank reads, baseline").c_str(), baseline.others, "lines/kc", "reported");
  env.print_figure((prefix + "other-bank reads").c_str(), congested.others, "lines/kc", "reported");
  meter.restore();

  env.hbm.knobs = HbmKnobs();
  env.host.knobs.latency = 60;
  return env.drain();
}

}  // namespace

HDC_TEST(admission_device_misses_other_port) { return admission(env, {true, false}); }
HDC_TEST(admission_device_misses_same_port) { return admission(env, {true, true}); }
HDC_TEST(admission_host_misses_other_port) { return admission(env, {false, false}); }
HDC_TEST(admission_host_misses_same_port) { return admission(env, {false, true}); }

// RANDOM TRAFFIC WITH ONE HOT BANK
// About half of the lines that bursts start on lie in bank 0, host memory and
// device memory of both biases, so that bank's trackers and wait buffer stay
// full while the other banks carry the rest. Every port reads and writes.

namespace {

std::vector<uint64_t> hot_bank_lines(Env& env) {
  std::vector<uint64_t> lines;
  const uint64_t stride = env.build.sets();
  const unsigned banks = env.build.banks;
  // Hot bank: crowded host-memory sets and device lines of every page of the traffic
  for (unsigned s = 0; s < 4; s++)
    for (unsigned k = 0; k < env.build.ways + 4; k++) lines.push_back((kHostBase >> kLineShift) + banks * (3 * s + 1) + k * stride);
  for (unsigned p = 0; p < 12; p++)
    for (unsigned n = 0; n < 64; n += banks) lines.push_back((kDevmemBase >> kLineShift) + p * 64 * 5 + n);
  // Every bank
  for (unsigned s = 0; s < 6; s++)
    for (unsigned k = 0; k < env.build.ways + 4; k++) lines.push_back((kHostBase >> kLineShift) + 17 * s + 5 + k * stride);
  for (unsigned p = 0; p < 12; p++)
    for (unsigned n = 1; n < 64; n += 5) lines.push_back((kDevmemBase >> kLineShift) + p * 64 * 5 + n);
  return lines;
}

}  // namespace

HDC_TEST(random_hot_bank) {
  for (unsigned page = 0; page < 64; page++) env.model.set_bias(page * 5, page % 3 != 0);
  for (auto& p : env.ports) {
    p->knobs.addr_idle = 0.1;
    p->knobs.w_idle = 0.1;
    p->knobs.r_stall = 0.1;
    p->knobs.b_stall = 0.1;
  }
  env.host.knobs.latency = 150;
  env.host.knobs.jitter = 80;
  env.host.knobs.gap = 30;
  env.host.knobs.go_e_for_shared = 0.3;
  env.hbm.knobs.read_latency = 200;
  env.hbm.knobs.jitter = 80;
  if (!env.start()) return false;

  std::vector<uint64_t> lines = hot_bank_lines(env);
  unsigned hot = 0;
  for (uint64_t line : lines) hot += bank_of(env, line) == 0 ? 1 : 0;
  env.chk.info("%u of %zu start lines in bank 0", hot, lines.size());

  std::vector<uint64_t> started_by_bank(env.build.banks, 0);
  unsigned issued = 0;
  const unsigned bursts = 1200;
  while (issued < bursts && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts && issued < bursts; p++) {
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() > 24) continue;
      AxiTxnPtr t = env.random_burst(p, env.rng.chance(0.45), lines, 0.02);
      started_by_bank[bank_of(env, t->addr >> kLineShift)]++;
      issued++;
    }
    unsigned wait = unsigned(1 + env.rng.below(4));
    for (unsigned c = 0; c < wait && !env.chk.stop(); c++) env.step();
  }
  if (!env.quiesce(400000)) return false;
  // Bank 0 takes at least twice the bursts of an average other bank
  uint64_t others = issued - started_by_bank[0];
  env.chk.check(started_by_bank[0] * (env.build.banks - 1) >= 2 * others, "only %llu of %u bursts started in bank 0",
                (unsigned long long)started_by_bank[0], issued);
  env.chk.info("random hot bank: %u bursts, %llu in bank 0, %llu host requests, %llu HBM reads, %llu HBM writes", issued,
               (unsigned long long)started_by_bank[0], (unsigned long long)env.host.requests, (unsigned long long)env.hbm.reads,
               (unsigned long long)env.hbm.writes);
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 20;
  env.hbm.knobs = HbmKnobs();
  for (auto& p : env.ports) p->knobs = AxiMasterKnobs();
  return env.drain();
}

}  // namespace hdc
