#include <algorithm>

#include "hdc_ram_hook.h"
#include "hdc_tb.h"

namespace hdc {

namespace {

// HELPERS

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

uint64_t host_line(unsigned n) { return (kHostBase >> kLineShift) + 0x8000 + n; }
uint64_t device_line(unsigned page, unsigned n) { return (kDevmemBase >> kLineShift) + page * 64 + n; }

constexpr unsigned kDevicePage = 40, kHostBiasPage = 41;

const char* snoop_name(unsigned op) {
  static const char* names[] = {"SnpData", "SnpInv", "SnpCur", "Reserved"};
  return names[op & 3];
}

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port = 0) {
  return env.read(port, 0, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port = 0, bool full = true, double poison = 0.0) {
  return env.write(port, 1, line << kLineShift, line_beats(), max_size(), kIncr, poison, full);
}

// 8 bytes at offset 24, a write that leaves most of the line as it was
AxiTxnPtr write_partial(Env& env, uint64_t line, unsigned port = 0, double poison = 0.0) {
  return env.write(port, 2, (line << kLineShift) + 24, 0, 3, kIncr, poison, true);
}

// Answer that the snoop table gives for a line held in a state (0 I, 1 S, 2 E, 3 M)
unsigned table_answer(unsigned op, unsigned state) {
  if (state == 0) return kRspIHitI;
  if (state == 3) return op == kSnpCur ? kRspVFwdV : kRspIFwdM;
  if (op == kSnpCur) return kRspVHitV;
  return op == kSnpInv ? kRspIHitSE : kRspSHitSE;
}

// One snoop, sent now and waited for until its answer is complete
bool snoop_and_wait(Env& env, unsigned op, uint64_t line, SnoopRecord* done, uint64_t limit = 4000) {
  size_t before = env.host.snoop_log.size();
  if (!env.chk.check(env.host.snoop(op, line), "the host model could not send %s of line 0x%llx", snoop_name(op),
                     (unsigned long long)line))
    return false;
  auto found = [&]() -> const SnoopRecord* {
    for (size_t i = before; i < env.host.snoop_log.size(); i++)
      if (env.host.snoop_log[i].line == line) return &env.host.snoop_log[i];
    return nullptr;
  };
  if (!env.wait_for([&] { return found() != nullptr; }, limit, "a snoop answer")) return false;
  if (done) *done = *found();
  return true;
}

bool expect_answer(Env& env, const SnoopRecord& r, unsigned want, const char* what) {
  return env.chk.check(r.rsp == want, "%s: %s of line 0x%llx answered %s, expected %s", what, snoop_name(r.op),
                       (unsigned long long)r.line, d2h_rsp_name(r.rsp), d2h_rsp_name(want));
}

// Put one line in a state through accelerator traffic
bool hold_line(Env& env, uint64_t line, unsigned state) {
  if (state == 0) return true;
  if (state == 3) {
    write_line(env, line);
  } else {
    env.host.knobs.go_e_for_shared = state == 2 ? 1.0 : 0.0;
    read_line(env, line);
  }
  if (!env.quiesce()) return false;
  if (state == 1 && env.model.home(line) == kHostBiasDevice) {
    SnoopRecord r;
    if (!snoop_and_wait(env, kSnpData, line, &r)) return false;
    return expect_answer(env, r, kRspSHitSE, "SnpData that turns a host-bias E line into S");
  }
  return true;
}

void setup_pages(Env& env) {
  env.model.set_bias(kDevicePage, true);
  env.model.set_bias(kHostBiasPage, false);
}

}  // namespace

// LINE STATES
// Every snoop of every state of host memory and host-bias lines, and of device-bias lines held E and M

HDC_TEST(snoop_line_states) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned n = 0;
  for (unsigned home : {kHostMemory, kHostBiasDevice}) {
    for (unsigned state = 0; state < 4; state++) {
      for (unsigned op = 0; op < 3; op++) {
        uint64_t line = home == kHostMemory ? host_line(n) : device_line(kHostBiasPage, n % 64);
        n++;
        if (!hold_line(env, line, state)) return false;
        SnoopRecord r;
        if (!snoop_and_wait(env, op, line, &r)) return false;
        expect_answer(env, r, table_answer(op, state), home == kHostMemory ? "host memory line" : "host-bias line");
        read_line(env, line, kPorts - 1);
        if (!env.quiesce()) return false;
      }
    }
  }
  return env.drain();
}

HDC_TEST(snoop_device_bias_line) {
  setup_pages(env);
  if (!env.start()) return false;
  for (unsigned state : {2u, 3u}) {
    for (unsigned op = 0; op < 3; op++) {
      uint64_t line = device_line(kDevicePage, state * 4 + op);
      if (!hold_line(env, line, state)) return false;
      uint64_t hbm_writes = env.hbm.writes, fills = env.hbm.reads;
      SnoopRecord r;
      if (!snoop_and_wait(env, op, line, &r)) return false;
      expect_answer(env, r, kRspIHitI, state == 3 ? "device-bias M line" : "device-bias E line");
      env.chk.check(!r.has_data, "a snoop of device-bias line 0x%llx sent data", (unsigned long long)line);

      // The line is left as it was: still cached, nothing written back
      read_line(env, line, kPorts - 1);
      if (!env.quiesce()) return false;
      env.chk.check(env.hbm.writes == hbm_writes && env.hbm.reads == fills,
                    "a snoop of device-bias line 0x%llx changed the cached line (%llu HBM writes, %llu reads after it)",
                    (unsigned long long)line, (unsigned long long)(env.hbm.writes - hbm_writes),
                    (unsigned long long)(env.hbm.reads - fills));
    }
  }
  return env.drain();
}

// SNOOP AFTER GO, BEFORE DATA
// The host sends GO, then the snoop, and the data a long time after. The snoop
// must wait for the install and act on the installed line (case model-01).

static bool snoop_after_go(Env& env, bool write, unsigned home) {
  setup_pages(env);
  env.host.knobs.data_first = 0.0;
  env.host.knobs.gap = 150;
  env.host.knobs.jitter = 0;
  env.host.knobs.go_m_for_own = 1.0;
  env.hbm.knobs.read_latency = 300;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  for (unsigned op = 0; op < 3; op++) {
    for (unsigned go_e : {0u, 1u}) {
      if (write && go_e) continue;
      uint64_t line = home == kHostMemory ? host_line(100 + op * 2 + go_e) : device_line(kHostBiasPage, 10 + op * 2 + go_e);
      env.host.knobs.go_e_for_shared = go_e;
      if (home == kHostMemory) env.host.write(line, HostLink::pattern(line ^ 0x55), false);
      bool snooped = false;
      uint64_t snoop_cycle = 0;
      env.host.on_granted = [&](uint64_t granted) {
        if (granted != line || snooped) return;
        snooped = env.host.snoop(op, line);
        snoop_cycle = env.cycle();
      };
      env.host.on_response = [&](unsigned rsp, unsigned, uint64_t granted) {
        if (granted == line && rsp == kGoS && !snooped) {
          snooped = env.host.snoop(op, line);
          snoop_cycle = env.cycle();
        }
      };
      // The line's data is the H2D data message, or for RdOwnNoData the HBM read after the GO,
      // which the HBM model answers a fixed latency after its AR handshake
      size_t before = env.host.snoop_log.size();
      uint64_t data_cycle = 0;
      uint64_t fills = env.hbm.reads, data_messages = env.host.data_sent;
      AxiTxnPtr t = write ? write_partial(env, line) : read_line(env, line);
      bool ok = env.wait_for(
          [&] {
            if (!data_cycle && snooped && env.host.data_sent > data_messages) data_cycle = env.cycle();
            if (!data_cycle && snooped && home != kHostMemory && env.hbm.reads > fills)
              data_cycle = env.cycle() + env.hbm.knobs.read_latency;
            return env.host.snoop_log.size() > before && t->done;
          },
          6000, "the snoop after GO and the access");
      env.host.on_granted = nullptr;
      env.host.on_response = nullptr;
      if (!ok) return false;
      const SnoopRecord& r = env.host.snoop_log.back();
      env.chk.check(snooped && r.line == line, "no snoop of line 0x%llx went out after its GO", (unsigned long long)line);
      unsigned state = write ? 3 : home == kHostBiasDevice ? 2 : go_e ? 2 : 1;
      expect_answer(env, r, table_answer(op, state), write ? "snoop after GO of a write miss" : "snoop after GO of a read miss");
      env.chk.check(r.t_response > data_cycle && data_cycle > snoop_cycle,
                    "%s of line 0x%llx sent at %llu answered at %llu, before the line's data arrived (%llu)", snoop_name(op),
                    (unsigned long long)line, (unsigned long long)r.t_sent, (unsigned long long)r.t_response,
                    (unsigned long long)data_cycle);
      if (!env.quiesce()) return false;
    }
  }
  return env.drain();
}

HDC_TEST(snoop_after_go_read_miss) { return snoop_after_go(env, false, kHostMemory); }
HDC_TEST(snoop_after_go_write_miss) { return snoop_after_go(env, true, kHostMemory); }
HDC_TEST(snoop_rdownnodata_hbm_read) { return snoop_after_go(env, false, kHostBiasDevice); }
HDC_TEST(snoop_rdownnodata_write) { return snoop_after_go(env, true, kHostBiasDevice); }

// SNOOPS OF VICTIMS
// A line is pushed out of its set by reads of other lines one at a time. The
// snoop goes out when the device's eviction arrives, ahead of the host's answer.

static bool snoop_victim(Env& env, bool dirty, bool poisoned, unsigned home) {
  setup_pages(env);
  env.host.knobs.evict_latency = 400;
  env.host.knobs.jitter = 0;
  if (!env.start()) return false;
  for (unsigned op = 0; op < 3; op++) {
    uint64_t line = home == kHostMemory ? host_line(300 + 32 * op) : device_line(kHostBiasPage, 32 + op);
    if (dirty)
      write_line(env, line, 0, true, poisoned ? 1.0 : 0.0);
    else
      hold_line(env, line, 2);
    if (!env.quiesce()) return false;

    bool snooped = false;
    unsigned evict = dirty ? kDirtyEvict : kCleanEvict;
    env.host.on_request = [&](unsigned req, unsigned, uint64_t l) {
      if (l == line && req == evict && !snooped) snooped = env.host.snoop(op, line);
    };
    size_t before = env.host.snoop_log.size();
    for (unsigned k = 1; k <= 2 * env.build.ways && !snooped; k++) {
      read_line(env, line + uint64_t(k) * env.build.sets() + (home == kHostMemory ? 0 : 0x100000), k % kPorts);
      if (!env.quiesce()) break;
    }
    env.host.on_request = nullptr;
    if (!env.chk.check(snooped, "line 0x%llx was never evicted by %u conflicting reads", (unsigned long long)line,
                       2 * env.build.ways))
      return false;
    if (!env.quiesce()) return false;
    const SnoopRecord* r = nullptr;
    for (size_t i = before; i < env.host.snoop_log.size(); i++)
      if (env.host.snoop_log[i].line == line) r = &env.host.snoop_log[i];
    if (!env.chk.check(r != nullptr, "the snoop of the victim line 0x%llx was not answered", (unsigned long long)line)) return false;
    unsigned want = dirty ? (op == kSnpCur ? kRspVFwdV : kRspIFwdM) : kRspIHitI;
    expect_answer(env, *r, want, dirty ? "snoop of a dirty victim awaiting write-pull" : "snoop of a clean-evict notice");
    if (dirty)
      env.chk.check(r->has_data && r->data_poison == poisoned, "victim snoop data of line 0x%llx: data %d poison %d, expected poison %d",
                    (unsigned long long)line, r->has_data, r->data_poison, poisoned);
  }
  return env.drain();
}

HDC_TEST(snoop_dirty_victim) { return snoop_victim(env, true, false, kHostMemory); }
HDC_TEST(snoop_dirty_victim_poisoned) { return snoop_victim(env, true, true, kHostMemory); }
HDC_TEST(snoop_dirty_victim_host_bias) { return snoop_victim(env, true, false, kHostBiasDevice); }
HDC_TEST(snoop_clean_evict_notice) { return snoop_victim(env, false, false, kHostMemory); }

// SNOOP BEHIND A PARTIAL WRITE TO AN M LINE
// The snoop reaches the block 0 to 15 cycles after the write's AW handshake,
// so some land one cycle behind the write's lock. The write must be neither
// lost nor performed beside a second owner.

HDC_TEST(write_snoop_m_line) {
  setup_pages(env);
  env.host.knobs.go_m_for_own = 1.0;
  if (!env.start()) return false;
  unsigned n = 0;
  for (unsigned home : {kHostMemory, kHostBiasDevice}) {
    for (unsigned offset = 0; offset < 16; offset++) {
      for (unsigned op = 0; op < 3; op++) {
        uint64_t line = home == kHostMemory ? host_line(600 + n) : device_line(kHostBiasPage, n % 64);
        n++;
        if (!hold_line(env, line, 3)) return false;
        AxiTxnPtr w = write_partial(env, line, n % kPorts);
        if (!env.wait_for([&] { return w->addressed; }, 2000, "the partial write's AW handshake")) return false;
        env.cycles(offset);
        SnoopRecord r;
        if (!snoop_and_wait(env, op, line, &r)) return false;
        expect_answer(env, r, op == kSnpCur ? kRspVFwdV : kRspIFwdM, "snoop behind a partial write to an M line");
        if (!env.quiesce()) return false;
        read_line(env, line, (n + 1) % kPorts);
        if (!env.quiesce()) return false;
      }
    }
  }
  return env.drain();
}

// POISON AND CONTAINMENT

HDC_TEST(snoop_poisoned_line) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned n = 0;
  for (unsigned home : {kHostMemory, kHostBiasDevice}) {
    for (unsigned op = 0; op < 3; op++) {
      // M lines poisoned by a write, clean lines poisoned in memory
      uint64_t dirty = home == kHostMemory ? host_line(900 + n) : device_line(kHostBiasPage, n);
      uint64_t clean = home == kHostMemory ? host_line(950 + n) : device_line(kHostBiasPage, 32 + n);
      n++;
      write_line(env, dirty, 0, false, 1.0);
      if (home == kHostMemory) {
        env.host.write(clean, env.host.read(clean).data, true);
      } else {
        MemLine m = env.hbm.read(env.model.hbm_addr(clean));
        m.poison = true;
        env.hbm.put(env.model.hbm_addr(clean), m);
      }
      if (!hold_line(env, clean, 2)) return false;
      SnoopRecord r;
      if (!snoop_and_wait(env, op, dirty, &r)) return false;
      expect_answer(env, r, op == kSnpCur ? kRspVFwdV : kRspIFwdM, "snoop of a poisoned M line");
      env.chk.check(r.has_data && r.data_poison, "snoop data of poisoned line 0x%llx: data %d poison %d", (unsigned long long)dirty,
                    r.has_data, r.data_poison);
      if (!snoop_and_wait(env, op, clean, &r)) return false;
      expect_answer(env, r, table_answer(op, 2), "snoop of a poisoned E line");
      read_line(env, dirty, 1 % kPorts);
      read_line(env, clean, 1 % kPorts);
      if (!env.quiesce()) return false;
    }
  }
  return env.drain();
}

// Every tag row takes two flipped bits, so the lines are lost and containment
// rises. Snoops are still answered, and any data they forward is poisoned.
HDC_TEST(snoop_containment) {
  setup_pages(env);
  env.host.knobs.go_e_for_shared = 0.5;
  if (!env.start()) return false;
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < 12; i++) lines.push_back(i < 6 ? host_line(1200 + i) : device_line(kHostBiasPage, 50 + i));
  for (unsigned i = 0; i < lines.size(); i++) {
    if (i % 2)
      write_line(env, lines[i], i % kPorts);
    else
      read_line(env, lines[i], i % kPorts);
  }
  if (!env.quiesce()) return false;

  unsigned flipped = 0;
  for (int ram = 0; ram < hdc_ram_count(); ram++) {
    int depth = hdc_ram_depth(ram), width = hdc_ram_width(ram);
    if (depth != 128 || width % int(env.build.ways) || width / int(env.build.ways) < 36 || width / int(env.build.ways) > 48)
      continue;
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < depth; row++) {
      hdc_ram_flip_request(path.c_str(), row, 0);
      hdc_ram_flip_request(path.c_str(), row, 16);
    }
    flipped++;
  }
  if (!env.chk.check(flipped == env.build.banks, "found %u tag arrays, expected %u", flipped, env.build.banks)) return false;
  env.step();
  read_line(env, lines[0]);
  if (!env.wait_for([&] { return env.containment_seen; }, 2000, "containment_o")) return false;
  env.model.lose_lines();

  for (unsigned i = 0; i < lines.size(); i++) {
    SnoopRecord r;
    if (!snoop_and_wait(env, i % 3, lines[i], &r)) return false;
    if (r.has_data)
      env.chk.check(r.data_poison, "snoop data of line 0x%llx under containment is not poisoned", (unsigned long long)lines[i]);
  }
  if (!env.quiesce()) return false;
  env.chk.check(env.top->containment_o, "containment_o fell before reset");
  return true;
}

// SNOOP OF A LINE WITH AN UNCORRECTABLE GRANULE
// The only cached line takes two flipped bits in granule 5. An M line answers
// by the snoop table with poisoned data (HP-X-14), after a partial write in the
// second round. A clean E line is answered from whatever state the error left.

HDC_TEST(snoop_data_error) {
  setup_pages(env);
  if (!env.start()) return false;
  unsigned n = 0;
  for (bool dirty : {true, false}) {
    for (bool partial : {false, true}) {
      if (!dirty && partial) continue;
      uint64_t line = host_line(1700 + n++);
      if (!hold_line(env, line, dirty ? 3 : 2)) return false;
      if (!flip_data_granule(env, 5, 2)) return false;
      if (dirty) env.model.poison_line(line);
      if (partial) {
        write_partial(env, line, 1 % kPorts);
        if (!env.quiesce()) return false;
      }
      SnoopRecord r;
      if (!snoop_and_wait(env, kSnpCur, line, &r)) return false;
      if (dirty) {
        expect_answer(env, r, kRspVFwdV, "SnpCur of an M line with an uncorrectable granule");
        env.chk.check(r.has_data && r.data_poison, "SnpCur data of line 0x%llx with an uncorrectable granule is not poisoned",
                      (unsigned long long)line);
      }
      if (!snoop_and_wait(env, kSnpData, line, &r)) return false;
      if (dirty) {
        expect_answer(env, r, kRspIFwdM, "SnpData of a poisoned M line");
        env.chk.check(r.has_data && r.data_poison, "SnpData data of poisoned line 0x%llx is not poisoned", (unsigned long long)line);
      }
      read_line(env, line);
      if (!env.quiesce()) return false;
    }
  }
  return env.drain();
}

// SNOOP RESPONSE LATENCY
// Cycles from the snoop's handshake at the block to its response, for snoops
// of lines that no tracker holds, with every credit in hand.

static uint64_t percentile(std::vector<uint64_t> v, double p) {
  if (v.empty()) return ~uint64_t(0);
  std::sort(v.begin(), v.end());
  size_t index = size_t(p * double(v.size() - 1) + 0.5);
  return v[std::min(index, v.size() - 1)];
}

HDC_TEST(snoop_latency_idle) {
  setup_pages(env);
  if (!env.start()) return false;
  std::vector<uint64_t> latency;
  unsigned n = 0;
  for (unsigned home : {kHostMemory, kHostBiasDevice, kDeviceBias}) {
    for (unsigned state = 0; state < 4; state++) {
      if (home == kDeviceBias && (state == 0 || state == 1)) continue;
      if (home == kHostBiasDevice && state == 1) continue;
      for (unsigned op = 0; op < 3; op++) {
        uint64_t line = home == kHostMemory     ? host_line(1400 + n)
                        : home == kDeviceBias ? device_line(kDevicePage, n % 64)
                                              : device_line(kHostBiasPage, n % 64);
        n++;
        if (!hold_line(env, line, state)) return false;
        env.cycles(20);
        SnoopRecord r;
        if (!snoop_and_wait(env, op, line, &r)) return false;
        env.chk.check(!r.conflict, "snoop of line 0x%llx met a tracker in the idle latency test", (unsigned long long)line);
        latency.push_back(r.t_response - r.t_sent);
        if (!env.quiesce()) return false;
      }
    }
  }
  uint64_t worst = *std::max_element(latency.begin(), latency.end());
  env.print_figure("snoop response, idle, worst", double(worst), "cycles", "<= 16");
  env.chk.check(worst <= 16, "idle snoop answered in %llu cycles, limit 16", (unsigned long long)worst);
  return env.drain();
}

// Large build. Every accelerator port streams bursts to lines that the snoops
// never touch, and the host memory port streams reads of device-bias lines.
HDC_TEST(snoop_latency_loaded) {
  setup_pages(env);
  for (unsigned page = 0; page < 16; page++) env.model.set_bias(page, page % 4 != 0);
  env.host.knobs.latency = 100;
  env.host.knobs.jitter = 40;
  env.host.knobs.go_e_for_shared = 0.5;
  if (!env.start()) return false;

  std::vector<uint64_t> snoop_lines, traffic, device_reads;
  for (unsigned i = 0; i < 192; i++) snoop_lines.push_back(host_line(4000 + i * 3));
  for (unsigned i = 0; i < 400; i++) traffic.push_back((kHostBase >> kLineShift) + 0x40000 + i * 5);
  for (unsigned page = 0; page < 16; page++)
    for (unsigned n = 0; n < 64; n += 3) (page % 4 ? device_reads : traffic).push_back(device_line(page, n));

  // Snooped lines in S, E and M
  for (unsigned i = 0; i < snoop_lines.size(); i++) {
    if (i % 3 == 2)
      write_line(env, snoop_lines[i], i % kPorts);
    else
      read_line(env, snoop_lines[i], i % kPorts);
  }
  if (!env.quiesce()) return false;

  std::vector<uint64_t> latency;
  uint64_t start = env.cycle();
  while (latency.size() < 1200 && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts; p++)
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() < 24)
        env.random_burst(p, env.rng.chance(0.4), traffic, 0.0);
    while (env.hm.reads_outstanding() < 24) env.hm.read(device_reads[env.rng.below(device_reads.size())]);
    if (env.rng.chance(0.3)) {
      uint64_t line = snoop_lines[env.rng.below(snoop_lines.size())];
      const HostLine* r = env.host.record(line);
      if (!r || (!r->snooped && !r->busy)) env.host.snoop(env.rng.chance(0.5) ? kSnpCur : unsigned(env.rng.below(2)), line);
    }
    size_t logged = env.host.snoop_log.size();
    env.step();
    for (size_t i = logged; i < env.host.snoop_log.size(); i++)
      if (!env.host.snoop_log[i].conflict) latency.push_back(env.host.snoop_log[i].t_response - env.host.snoop_log[i].t_sent);
    if (latency.empty() && env.cycle() - start > 30000) {
      env.chk.error("no snoop answered in 30,000 cycles of load");
      break;
    }
    if (env.cycle() - start > 400000) {
      env.chk.error("only %zu snoops answered in 400,000 cycles of load", latency.size());
      break;
    }
  }
  if (!env.quiesce(400000)) return false;
  uint64_t p99 = percentile(latency, 0.99);
  env.print_figure("snoop response, ports saturated, 99th percentile", double(p99), "cycles", "<= 48");
  env.chk.info("%zu snoops measured, median %llu cycles, worst %llu", latency.size(), (unsigned long long)percentile(latency, 0.5),
               (unsigned long long)percentile(latency, 1.0));
  env.chk.check(latency.size() >= 1000, "only %zu snoops measured, at least 1,000 needed", latency.size());
  env.chk.check(p99 <= 48, "99th percentile snoop response %llu cycles under load, limit 48", (unsigned long long)p99);
  return env.drain();
}

// A SNOOP BEFORE THE GO OF A WRITE TO AN S LINE
// A partial write to a host-bias line held in S sends RdOwnNoData. The host
// first snoops the line away and writes it over the host memory port, then
// sends GO-E. The write must be merged into the line as HBM then holds it.

HDC_TEST(partial_write_s_line_host_bias) {
  setup_pages(env);
  env.host.knobs.latency = 200;
  if (!env.start()) return false;
  for (unsigned i = 0; i < 4; i++) {
    uint64_t line = device_line(kHostBiasPage, 20 + i);
    if (!hold_line(env, line, 1)) return false;
    bool snooped = false, written = false;
    env.host.on_request = [&](unsigned req, unsigned, uint64_t l) {
      if (l == line && req == kRdOwnNoData && !snooped) snooped = env.host.snoop(kSnpInv, line);
    };
    env.host.on_snoop_done = [&](const SnoopRecord& r) {
      if (r.line != line || written) return;
      written = true;
      Line data = env.rng.line();
      env.hm.write(line, data, i % 2 ? kFullMask : 0x00ff'00ff'00ff'00ffull, false);
    };
    write_partial(env, line, i % kPorts);
    bool ok = env.quiesce();
    env.host.on_request = nullptr;
    env.host.on_snoop_done = nullptr;
    if (!ok) return false;
    env.chk.check(snooped && written, "line 0x%llx: snoop %d, host write %d before the GO", (unsigned long long)line, snooped, written);
    const SnoopRecord& r = env.host.snoop_log.back();
    expect_answer(env, r, kRspIHitSE, "SnpInv ahead of the GO of a write to an S line");
    read_line(env, line, (i + 1) % kPorts);
    if (!env.quiesce()) return false;
  }
  return env.drain();
}

}  // namespace hdc
