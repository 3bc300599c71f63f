#include <algorithm>
#include <string>

#include "hdc_ram_hook.h"
#include "hdc_tb.h"

namespace hdc {

// Short directed cases for events that random traffic seldom makes: a snoop
// in the cycle of its line's GO, WritePulls right behind their DirtyEvicts,
// containment rising over a held R beat, and a full wait buffer.

namespace {

constexpr unsigned kBank = 1;

unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }
unsigned max_size() { return kLarge ? 6 : 5; }

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0.0, true);
}

bool all_done(const std::vector<AxiTxnPtr>& txns) {
  return std::all_of(txns.begin(), txns.end(), [](const AxiTxnPtr& t) { return t->done; });
}

uint64_t host_line(Env& env, unsigned n) { return (kHostBase >> kLineShift) + 0xa000 + uint64_t(n) * env.build.banks + kBank; }

uint64_t device_line(Env& env, unsigned n) { return (kDevmemBase >> kLineShift) + 0x800 + uint64_t(n) * env.build.banks + kBank; }

}  // namespace

// GO AND SNOOP OF ONE LINE IN ONE CYCLE (HP-E-14, HP-E-26)
// The host holds the GO of a miss and queues a snoop of its line behind it.
// The snoop may not overtake the GO, so the host presents both in the cycle
// the GO is let go. Each snoop kind meets a RdShared and a RdOwn.

HDC_TEST(snoop_with_go_same_cycle) {
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 0;
  env.host.knobs.data_first = 0.0;
  env.host.knobs.gap = 20;
  env.host.knobs.go_m_for_own = 0.5;
  if (!env.start()) return false;
  unsigned same_cycle = 0, cases = 0;
  for (unsigned op = kSnpData; op <= kSnpCur; op++) {
    for (bool write : {false, true}) {
      uint64_t line = host_line(env, cases);
      cases++;
      env.host.knobs.hold_go = true;
      uint64_t requests = env.host.requests;
      AxiTxnPtr t = write ? write_line(env, line, 0, 3) : read_line(env, line, 0, 3);
      if (!env.wait_for([&] { return env.host.requests > requests; }, 2000, "the miss's request")) return false;
      env.cycles(100);
      if (!env.chk.check(env.host.snoop(op, line), "the host model could not queue a snoop of line 0x%llx", (unsigned long long)line))
        return false;
      env.cycles(20);
      env.host.knobs.hold_go = false;
      bool seen = false;
      uint64_t end = env.cycle() + 400;
      while (env.cycle() < end && !env.chk.stop()) {
        env.step();
        bool go = env.top->host_h2d_rsp_valid_i && env.top->host_h2d_rsp_op_i <= 3;
        if (go && env.top->host_h2d_snp_valid_i && env.top->host_h2d_snp_addr_i == line) seen = true;
      }
      same_cycle += seen ? 1 : 0;
      if (!env.quiesce()) return false;
      env.chk.check(t->done, "the miss of line 0x%llx did not complete", (unsigned long long)line);
    }
  }
  env.chk.info("%u of %u snoops presented in the cycle of their line's GO", same_cycle, cases);
  env.chk.check(same_cycle == cases, "only %u of %u snoops were presented with their line's GO", same_cycle, cases);
  return env.drain();
}

// WRITEPULLS RIGHT BEHIND THEIR DIRTYEVICTS
// The host answers every eviction in the cycle after it arrives. Each port
// streams full-line writes into one set of its own bank, host memory lines
// with a device-bias line every third write, so both banks evict M lines to
// the victim buffer at once, and its entries take new data while others send
// EVICT data or write HBM. Then M lines that hold an uncorrectable data error
// are evicted, whose data is marked poisoned on its way to the buffer.

HDC_TEST(dirty_evictions_pulled_at_once) {
  env.host.knobs.latency = 40;
  env.host.knobs.jitter = 0;
  env.host.knobs.evict_latency = 0;
  env.host.knobs.go_m_for_own = 1.0;
  if (!env.start()) return false;
  const uint64_t stride = env.build.sets();
  const unsigned per_port = 4 * env.build.ways;
  uint64_t dirty = env.host.request_count[kDirtyEvict];
  uint64_t victim_writes = env.hbm_writes_by_client[1];
  std::vector<AxiTxnPtr> writes;
  for (unsigned n = 0; n < per_port; n++)
    for (unsigned p = 0; p < kPorts; p++) {
      unsigned bank = p % env.build.banks;
      uint64_t base = n % 3 == 2 ? (kDevmemBase >> kLineShift) + 0x400 : (kHostBase >> kLineShift) + 0xa000;
      writes.push_back(write_line(env, base + bank + 2 * 5 + n * stride, p, n % 16));
    }
  if (!env.wait_for([&] { return all_done(writes); }, 15000, "the writes of both sets")) return false;
  if (!env.quiesce()) return false;
  uint64_t evictions = env.host.request_count[kDirtyEvict] - dirty;
  env.chk.info("%llu DirtyEvicts answered in the cycle after they arrived, %llu HBM victim writes", (unsigned long long)evictions,
               (unsigned long long)(env.hbm_writes_by_client[1] - victim_writes));
  env.chk.check(evictions >= 2 * env.build.ways, "only %llu DirtyEvicts from %u full-line writes of host memory lines",
                (unsigned long long)evictions, kPorts * per_port);
  if (!env.drain()) return false;


  // Then one set of M lines, every one with a double-bit error in granule 3,
  // evicted one at a time, so each victim's data leaves poisoned (HP-X-05)
  const uint64_t set_base = (kHostBase >> kLineShift) + 0xb000 + kBank + 2 * 9;
  std::vector<uint64_t> held;
  for (unsigned n = 0; n < env.build.ways; n++) {
    held.push_back(set_base + n * stride);
    write_line(env, held.back(), n % kPorts, n % 16);
  }
  if (!env.quiesce()) return false;
  if (!flip_data_granule(env, 3, 2)) return false;
  for (uint64_t line : held) env.model.poison_line(line);
  dirty = env.host.request_count[kDirtyEvict];
  for (unsigned n = 0; n < 2 * env.build.ways; n++) {
    AxiTxnPtr t = write_line(env, set_base + (env.build.ways + n) * stride, n % kPorts, n % 16);
    if (!env.wait_for([&] { return t->done; }, 4000, "a write of the poisoned lines' set")) return false;
  }
  if (!env.quiesce()) return false;
  env.chk.info("%llu DirtyEvicts of lines with a double-bit error", (unsigned long long)(env.host.request_count[kDirtyEvict] - dirty));
  return env.drain();
}

// CONTAINMENT RISES WHILE AN R BEAT WAITS (HP-X-08, HP-X-11)
// Port 0 holds RREADY low over a read hit. A double-bit error in every tag
// row then meets a read hit of port 1, which raises containment with port
// 0's first beat still waiting. That line was first presented before
// containment, so it is returned as it was.

namespace {

bool flip_tag_rows(Env& env) {
  std::vector<int> found;
  for (int i = 0; i < hdc_ram_count(); i++) {
    int depth = hdc_ram_depth(i), width = hdc_ram_width(i);
    if (depth == 128 && width % int(env.build.ways) == 0 && width / int(env.build.ways) >= 36 &&
        width / int(env.build.ways) <= 48)
      found.push_back(i);
  }
  if (!env.chk.check(found.size() == env.build.banks, "found %zu tag arrays, expected one per bank (%u)", found.size(),
                     env.build.banks))
    return false;
  uint64_t applied = hdc_ram_flips_applied(), requested = 0;
  for (int ram : found) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++) {
      env.chk.check(hdc_ram_flip_request(path.c_str(), row, 0) == 0, "flip request refused for %s", path.c_str());
      env.chk.check(hdc_ram_flip_request(path.c_str(), row, 16) == 0, "flip request refused for %s", path.c_str());
      requested += 2;
    }
  }
  return env.wait_for([&] { return hdc_ram_flips_applied() >= applied + requested; }, 2000, "the tag rows' bit flips");
}

}  // namespace

HDC_TEST(containment_under_held_read_beat) {
  if (!env.start()) return false;
  uint64_t line = host_line(env, 3), other = host_line(env, 5);
  read_line(env, line, 0, 0);
  read_line(env, other, 1, 0);
  if (!env.quiesce()) return false;

  env.ports[0]->knobs.r_stall = 1.0;
  AxiTxnPtr held = read_line(env, line, 0, 1);
  if (!env.wait_for([&] { return env.top->acc_rvalid_o & 1; }, 200, "port 0's first R beat")) return false;
  env.cycles(10);
  if (!flip_tag_rows(env)) return false;
  read_line(env, other, 1, 2);
  bool rose = false, rose_while_waiting = false;
  uint64_t end = env.cycle() + 200;
  while (env.cycle() < end && !env.chk.stop() && !rose) {
    env.step();
    rose = env.top->containment_o;
    rose_while_waiting = rose && (env.top->acc_rvalid_o & 1) && !held->done;
  }
  env.chk.check(rose, "an uncorrectable tag error did not raise containment_o");
  env.chk.check(!rose || rose_while_waiting, "containment_o rose without port 0's R beat waiting");
  env.step();
  env.model.lose_lines();
  env.ports[0]->knobs.r_stall = 0.0;
  if (!env.quiesce()) return false;
  env.chk.check(held->done, "port 0's held read did not complete");
  return env.chk.errors == 0;
}

// A FULL WAIT BUFFER
// Every port tracker of one bank waits on a slow device memory fill. Reads of
// new lines of the bank then park for a free tracker, two host reads of lines
// whose fills are in flight wait for the install, and a range flush of
// another such line waits as well, so the port, self-snoop and maintenance
// shares of the wait buffer are all taken.

HDC_TEST(wait_buffer_full_behind_fills) {
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  uint32_t trackers = (env.apb_read(HDC_REG_TRACKERS) & HDC_TRACKERS_HOST_MASK) >> HDC_TRACKERS_HOST_SHIFT;
  unsigned port_trackers = trackers / env.build.banks - 2;

  // Bias words of the lines cached first, so that the slow HBM holds only fills
  read_line(env, device_line(env, 0) - kBank, 0, 0);
  if (!env.quiesce()) return false;
  env.hbm.knobs.read_latency = 3000;

  std::vector<AxiTxnPtr> reads;
  for (unsigned n = 0; n < port_trackers; n++) reads.push_back(read_line(env, device_line(env, 1 + n), n % kPorts, n / kPorts % 16));
  env.cycles(200);
  for (unsigned n = 0; n < 24; n++)
    reads.push_back(read_line(env, device_line(env, 100 + n), n % kPorts, (8 + n / kPorts) % 16));
  env.cycles(200);
  std::vector<HmAccessPtr> host = {env.hm.read(device_line(env, 1)), env.hm.read(device_line(env, 2))};
  env.cycles(50);
  uint64_t flush = device_line(env, 3) << kLineShift;
  env.apb_write(reg::kMaintBaseLo, uint32_t(flush));
  env.apb_write(reg::kMaintBaseHi, uint32_t(flush >> 32));
  env.apb_write(reg::kMaintSizeLo, 64);
  env.apb_write(reg::kMaintSizeHi, 0);
  env.apb_write(reg::kMaintCmd, 0);
  env.chk.check(!reads.front()->done, "a fill completed before the wait buffer was filled");

  if (!env.wait_for([&] { return all_done(reads) && host[0]->done && host[1]->done; }, 12000, "every read and host read"))
    return false;
  if (!env.wait_for([&] { return env.cycle() % 16 == 0 && !(env.apb_read(reg::kMaintStatus) & reg::kMaintBusy); }, 4000,
                    "the range flush"))
    return false;
  env.apb_write(reg::kMaintStatus, reg::kMaintDone);
  env.hbm.knobs.read_latency = 60;
  return env.drain();
}

}  // namespace hdc
