#include <algorithm>

#include "hdc_ram_hook.h"
#include "hdc_tb.h"

namespace hdc {

static unsigned max_size() { return kLarge ? 6 : 5; }
static unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

// RANDOM TRAFFIC

// Lines that crowd a few sets, so misses, hits, evictions and set conflicts all happen
static std::vector<uint64_t> traffic_lines(Env& env, unsigned host_sets, unsigned device_pages) {
  std::vector<uint64_t> lines;
  uint64_t stride = env.build.sets();
  for (unsigned s = 0; s < host_sets; s++)
    for (unsigned k = 0; k < env.build.ways + 4; k++) lines.push_back((kHostBase >> kLineShift) + 17 * s + k * stride);
  for (unsigned p = 0; p < device_pages; p++)
    for (unsigned n = 0; n < 64; n += 5) lines.push_back((kDevmemBase >> kLineShift) + p * 64 * 5 + n);
  return lines;
}

// SNOOPS AND HOST MEMORY PORT TRAFFIC MIXED IN
// The host snoops host memory and host-bias lines of the traffic, and reads and
// writes device lines over the host memory port within its duties.

static void enable_snoops(Env& env, const std::vector<uint64_t>& lines, double rate) {
  env.host.snoop_lines.clear();
  for (uint64_t line : lines)
    if (env.model.home(line) != kDeviceBias) env.host.snoop_lines.push_back(line);
  env.host.knobs.snoop_rate = rate;
  env.host.knobs.snoop_before_go = 0.2;
}

// With open_writes, the host also writes device-bias lines that have accelerator
// writes in flight, whose order against the host write is free.
struct OpenWriteCount {
  uint64_t reads = 0, writes = 0;
};

static void host_accesses(Env& env, const std::vector<uint64_t>& lines, double rate, OpenWriteCount* open_writes = nullptr) {
  if (!env.rng.chance(rate)) return;
  uint64_t line = lines[env.rng.below(lines.size())];
  auto device_writes_of = [&](uint64_t l) { return env.device_writes_in_flight(l) > 0 && env.model.home(l) == kDeviceBias; };
  for (unsigned tries = 0; open_writes && tries < 8 && !device_writes_of(line); tries++) line = lines[env.rng.below(lines.size())];
  if (!env.model.in_window(line)) return;
  bool device_writes = device_writes_of(line);
  if (env.rng.chance(0.5)) {
    if (env.hm.reads_outstanding() < 16 && env.host_read_allowed(line)) {
      env.hm.read(line);
      if (open_writes && device_writes) open_writes->reads++;
    }
  } else if (env.hm.writes_outstanding() < 8 &&
             (env.host_write_allowed(line) || (open_writes && device_writes && env.host.may_access(line)))) {
    LineMask mask = env.rng.chance(0.4) ? kFullMask : env.rng.next();
    env.hm.write(line, env.rng.line(), mask, env.rng.chance(0.02));
    if (open_writes && device_writes) open_writes->writes++;
  }
}

static void mixed_summary(Env& env) {
  env.chk.info("mixed traffic: %llu snoops answered, %llu held behind a response, %llu to dirty victims, %llu host reads, %llu host writes",
               (unsigned long long)env.host.snoop_log.size(), (unsigned long long)env.host.snoops_held,
               (unsigned long long)env.host.snoops_to_victims, (unsigned long long)env.hm.reads_done,
               (unsigned long long)env.hm.writes_done);
  env.chk.check(env.host.snoop_log.size() > 50 && env.hm.reads_done > 20 && env.hm.writes_done > 20,
                "mixed traffic ran too few snoops or host accesses to count");
}

static bool random_traffic(Env& env, unsigned bursts, double stall, bool mixed = false, bool open_writes = false) {
  for (unsigned page = 0; page < 64; page++) env.model.set_bias(page * 5, page % 3 != 0);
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
  env.host.knobs.go_e_for_shared = 0.3;
  env.host.knobs.req_credits = 4 + unsigned(env.rng.below(28));
  env.hbm.knobs.ready_stall = stall;
  env.hbm.knobs.response_idle = stall;
  if (!env.start()) return false;

  std::vector<uint64_t> lines = traffic_lines(env, 6, 12);
  if (mixed) {
    enable_snoops(env, lines, 0.05);
    env.hm.cpl_stall = stall;
    env.hm.req_idle = stall / 2;
  }
  unsigned issued = 0;
  OpenWriteCount open_count;
  while (issued < bursts && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts && issued < bursts; p++) {
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() > 24) continue;
      env.random_burst(p, env.rng.chance(0.45), lines, 0.02);
      issued++;
    }
    unsigned wait = unsigned(1 + env.rng.below(6));
    for (unsigned c = 0; c < wait && !env.chk.stop(); c++) {
      if (mixed) host_accesses(env, lines, 0.3, open_writes ? &open_count : nullptr);
      env.step();
    }
  }
  env.host.knobs.snoop_rate = 0;
  if (!env.quiesce(400000)) return false;
  env.chk.info("random traffic: %u bursts, %llu host requests, %llu HBM reads, %llu HBM writes", bursts,
               (unsigned long long)env.host.requests, (unsigned long long)env.hbm.reads, (unsigned long long)env.hbm.writes);
  if (mixed) mixed_summary(env);
  if (open_writes) {
    env.chk.info("host accesses of device-bias lines with accelerator writes in flight: %llu reads, %llu writes; "
                 "%llu orders split off, %llu dropped, at most %llu orders of one line",
                 (unsigned long long)open_count.reads, (unsigned long long)open_count.writes,
                 (unsigned long long)env.model.orders_split, (unsigned long long)env.model.orders_dropped,
                 (unsigned long long)env.model.max_orders);
    env.chk.check(open_count.writes >= 20 && env.model.orders_split > 0,
                  "too few host writes met accelerator writes of their line in flight to count");
  }
  return env.drain();
}

HDC_TEST(random_light) { return random_traffic(env, 1500, 0.0); }
HDC_TEST(random_stall) { return random_traffic(env, 1500, 0.3); }
HDC_TEST(random_light_mixed) { return random_traffic(env, 1500, 0.0, true); }
HDC_TEST(random_stall_mixed) { return random_traffic(env, 1500, 0.3, true); }
HDC_TEST(random_stall_mixed_open_writes) { return random_traffic(env, 1500, 0.3, true, true); }

// Heavy flow control on every channel, long jittered host and HBM latencies,
// data mostly ahead of GO, and a few lines poisoned in the memory images. No
// RAM error is injected, so containment must stay low.
static bool harsh_traffic(Env& env, bool mixed) {
  for (unsigned page = 0; page < 64; page++) env.model.set_bias(page * 5, page % 3 != 0);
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
  env.host.knobs.go_e_for_shared = 0.3;
  env.host.knobs.go_m_for_own = 0.5;
  env.host.knobs.evict_latency = 150;
  env.host.knobs.req_credits = 1 + unsigned(env.rng.below(3));
  env.host.knobs.rsp_credits = 1;
  env.host.knobs.data_credits = 1 + unsigned(env.rng.below(2));
  env.hbm.knobs.read_latency = 150;
  env.hbm.knobs.write_latency = 120;
  env.hbm.knobs.jitter = 150;
  env.hbm.knobs.ready_stall = 0.5;
  env.hbm.knobs.response_idle = 0.5;

  // Poisoned lines, set in the images before any line is touched
  std::vector<uint64_t> lines = traffic_lines(env, 6, 12);
  for (unsigned n = 0; n < 6; n++) {
    uint64_t line = lines[env.rng.below(lines.size())];
    if (env.model.in_window(line)) {
      MemLine m = env.hbm.read(env.model.hbm_addr(line));
      m.poison = true;
      env.hbm.put(env.model.hbm_addr(line), m);
    } else {
      env.host.write(line, env.host.read(line).data, true);
    }
  }
  if (!env.start()) return false;
  if (mixed) {
    enable_snoops(env, lines, 0.08);
    env.hm.cpl_stall = 0.5;
    env.hm.req_idle = 0.3;
  }

  unsigned issued = 0;
  while (issued < 1200 && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts && issued < 1200; p++) {
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() > 24) continue;
      env.random_burst(p, env.rng.chance(0.45), lines, 0.03);
      issued++;
    }
    unsigned wait = unsigned(1 + env.rng.below(6));
    for (unsigned c = 0; c < wait && !env.chk.stop(); c++) {
      if (mixed) host_accesses(env, lines, 0.3);
      env.step();
    }
  }
  env.host.knobs.snoop_rate = 0;
  if (!env.quiesce(800000)) return false;
  env.chk.check(!env.containment_seen, "containment_o rose with no tag error injected");
  env.chk.info("harsh traffic: %llu host requests, %llu HBM reads, %llu HBM writes, %llu poisoned beats checked",
               (unsigned long long)env.host.requests, (unsigned long long)env.hbm.reads, (unsigned long long)env.hbm.writes,
               (unsigned long long)env.model.poisoned_beats);

  // The drain runs with plain timing, because the large build's drain under
  // these stalls takes longer than the test timeout. The credit counts stay.
  for (auto& p : env.ports) p->knobs = AxiMasterKnobs();
  env.host.knobs.credit_stall = 0;
  env.host.knobs.send_stall = 0;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 20;
  env.host.knobs.evict_latency = 40;
  env.hbm.knobs = HbmKnobs();
  env.hm.cpl_stall = 0;
  env.hm.req_idle = 0;
  if (mixed) mixed_summary(env);
  bool drained = env.drain();
  env.chk.check(!env.containment_seen, "containment_o rose with no tag error injected");
  return drained;
}

HDC_TEST(random_harsh) { return harsh_traffic(env, false); }
HDC_TEST(random_harsh_mixed) { return harsh_traffic(env, true); }

// RAM ERRORS
// Which row holds a line is not visible at the ports, so a bit is flipped in
// every row of every matching RAM. The test keeps one valid line in the
// cache, so only that line is hit by the error.

static std::vector<int> find_rams(Env& env, bool tag) {
  std::vector<int> found;
  for (int i = 0; i < hdc_ram_count(); i++) {
    int depth = hdc_ram_depth(i), width = hdc_ram_width(i);
    bool data_array = width == 576 && depth == int(128 * env.build.ways);
    bool tag_array = depth == 128 && width % int(env.build.ways) == 0 && width / int(env.build.ways) >= 36 &&
                     width / int(env.build.ways) <= 48;
    if (tag ? tag_array : data_array) found.push_back(i);
  }
  if (found.size() != env.build.banks)
    env.chk.error("found %zu %s arrays among %d RAMs, expected one per bank (%u)", found.size(), tag ? "tag" : "data",
                  hdc_ram_count(), env.build.banks);
  return found;
}

// Bits 0 and 16 of a row share a code word whether the row keeps each word
// whole or interleaves words bit by bit.
static bool flip_all_rows(Env& env, bool tag, bool double_bit) {
  std::vector<int> rams = find_rams(env, tag);
  if (rams.empty()) return false;
  for (int ram : rams) {
    for (int row = 0; row < hdc_ram_depth(ram); row++) {
      std::string path = hdc_ram_path(ram);
      env.chk.check(hdc_ram_flip_request(path.c_str(), row, 0) == 0, "flip request refused for %s", path.c_str());
      if (double_bit) hdc_ram_flip_request(path.c_str(), row, 16);
    }
  }
  env.step();
  return true;
}

static AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port = 0) {
  return env.read(port, 0, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

HDC_TEST(tag_single_bit_replay) {
  if (!env.start()) return false;
  uint64_t a = (kHostBase >> kLineShift) + 11, b = a + env.build.sets();
  read_line(env, a);
  env.write(0, 1, b << kLineShift, line_beats(), max_size());
  if (!env.quiesce()) return false;
  if (!flip_all_rows(env, true, false)) return false;

  // Back-to-back same-set accesses on every port, the first meets the error
  for (unsigned p = 0; p < kPorts; p++) {
    read_line(env, p & 1 ? b : a, p);
    env.write(p, 2, (a << kLineShift) + 8 * p, 0, 3);
  }
  if (!env.quiesce()) return false;
  env.chk.check(!env.containment_seen, "a single-bit tag error raised containment");
  return env.drain();
}

HDC_TEST(tag_uncorrectable) {
  if (!env.start()) return false;
  uint64_t a = (kHostBase >> kLineShift) + 21;
  read_line(env, a);
  if (!env.quiesce()) return false;
  if (!flip_all_rows(env, true, true)) return false;
  uint64_t start = env.cycle();
  read_line(env, a);
  if (!env.quiesce()) return false;
  env.chk.check(env.containment_seen, "an uncorrectable tag error did not raise containment_o");
  env.chk.check(env.containment_cycle <= start + 40, "containment_o rose %llu cycles after the access",
                (unsigned long long)(env.containment_cycle - start));
  uint32_t status = env.apb_read(reg::kStatus);
  env.chk.check((status & reg::kStatusFatal) && (status & reg::kStatusContainment), "STATUS 0x%08x lacks FATAL and CONTAINMENT",
                status);
  env.model.lose_lines();

  // Everything after containment is poisoned, and every port keeps answering
  for (unsigned p = 0; p < kPorts; p++) {
    read_line(env, a + p * 3, p);
    env.write(p, 4, (a + 64 + p) << kLineShift, line_beats(), max_size());
    read_line(env, (kDevmemBase >> kLineShift) + p, p);
  }
  if (!env.quiesce()) return false;
  env.chk.check(env.top->containment_o, "containment_o fell before reset");
  return true;
}

static bool data_error_case(Env& env, bool dirty, bool double_bit, bool partial_write) {
  if (!env.start()) return false;
  uint64_t line = (kHostBase >> kLineShift) + 33;
  if (dirty)
    env.write(0, 1, line << kLineShift, line_beats(), max_size());
  else
    read_line(env, line);
  if (!env.quiesce()) return false;
  if (!flip_all_rows(env, false, double_bit)) return false;
  if (double_bit && dirty) env.model.poison_line(line);
  uint64_t shared = env.host.request_count[kRdShared];
  if (partial_write) env.write(kPorts - 1, 5, (line << kLineShift) + 40, 0, 3);
  read_line(env, line, kPorts - 1);
  if (!env.quiesce()) return false;
  if (double_bit && !dirty)
    env.chk.check(env.host.request_count[kRdShared] + env.host.request_count[kRdOwn] > shared,
                  "an uncorrectable error in a clean line did not refetch it");
  read_line(env, line);
  if (!env.quiesce()) return false;
  return env.drain();
}

HDC_TEST(data_single_bit_clean) { return data_error_case(env, false, false, false); }
HDC_TEST(data_single_bit_dirty) { return data_error_case(env, true, false, false); }
HDC_TEST(data_uncorrectable_clean) { return data_error_case(env, false, true, false); }
HDC_TEST(data_uncorrectable_dirty) { return data_error_case(env, true, true, false); }
HDC_TEST(partial_write_uncorrectable_clean) { return data_error_case(env, false, true, true); }
HDC_TEST(partial_write_uncorrectable_dirty) { return data_error_case(env, true, true, true); }

// HOST DATA CHANNEL BANDWIDTH
// Every port streams one-line reads of lines that miss. The share is taken
// over the middle 80% of the H2D data messages, so the 400 ns start and the
// tail do not count.

static double bandwidth(Env& env, unsigned sharing, bool data_first, unsigned lines_per_port) {
  env.host.knobs.latency = 213;
  env.host.knobs.jitter = 0;
  env.host.knobs.gap = data_first ? 28 : 2;
  env.host.knobs.data_first = data_first ? 1.0 : 0.0;
  env.host.knobs.go_e_for_shared = 0.0;
  env.host.knobs.req_credits = 255;
  env.host.knobs.data_credits = 64;
  if (!env.start()) return -1;
  env.watchdog = 5000;
  uint64_t base = (kHostBase >> kLineShift) + 0x100000;
  for (unsigned n = 0; n < lines_per_port; n++)
    for (unsigned p = 0; p < kPorts; p++) {
      unsigned group = p / sharing;
      uint64_t line = base + uint64_t(group) * lines_per_port + n;
      env.read(p, n % 16, line << kLineShift, line_beats(), max_size());
    }
  if (!env.quiesce(2000000)) return -1;
  const auto& t = env.host.data_cycles;
  if (t.size() < 100) {
    env.chk.error("only %zu H2D data messages were sent", t.size());
    return -1;
  }
  size_t lo = t.size() / 10, hi = t.size() - t.size() / 10;
  double share = double(hi - lo) / double(t[hi] - t[lo]);
  env.chk.info("%zu H2D data messages, middle 80%% from cycle %llu to %llu", t.size(), (unsigned long long)t[lo],
               (unsigned long long)t[hi]);
  return share;
}

HDC_TEST(host_bandwidth) {
  double share = bandwidth(env, 1, false, 2048);
  env.print_figure("H2D data share, 4 ports, 400 ns", share * 100, "%", ">= 85");
  env.chk.check(share >= 0.85, "H2D data channel share %.1f%%, target 85%%", share * 100);
  return share >= 0;
}

HDC_TEST(host_bandwidth_data_first) {
  double share = bandwidth(env, 1, true, 2048);
  env.print_figure("H2D data share, data before GO", share * 100, "%", "reported");
  return share >= 0;
}

HDC_TEST(host_bandwidth_two_share) {
  double share = bandwidth(env, 2, false, 2048);
  env.print_figure("H2D data share, two ports per line", share * 100, "%", "reported");
  return share >= 0;
}

HDC_TEST(host_bandwidth_four_share) {
  double share = bandwidth(env, 4, false, 2048);
  env.print_figure("H2D data share, four ports per line", share * 100, "%", "reported");
  return share >= 0;
}

}  // namespace hdc
