#include <algorithm>
#include <set>

#include "hdc_tb.h"

namespace hdc {

// A HOST READ THAT PASSED A DEVICE WRITE, AND THAT WRITE EVICTED TO HBM FIRST
// A full-line write of a device-bias line parks while every port tracker of
// its bank waits for a GO. A host read of the line then passes it, so by
// BI-E-08 the read must not see the write. The read's HBM read is held on the
// read address channel while the GOs are let go, the write installs the line
// in M, and full-line writes of the same set evict it to HBM. Only then is the
// read address taken.

namespace {

constexpr unsigned kBank = 1;

unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }
unsigned max_size() { return kLarge ? 6 : 5; }

AxiTxnPtr full_line_write(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0.0, true);
}

}  // namespace

HDC_TEST(self_snoop_read_passed_write_evicted) {
  env.serialize_conflicts = false;
  env.host.knobs.latency = 80;
  env.host.knobs.jitter = 0;
  env.host.knobs.data_first = 0.0;
  if (!env.start()) return false;

  // The line, its set's other lines, and one line in every bias word they use
  const uint64_t stride = env.build.sets();
  const uint64_t base = kDevmemBase >> kLineShift;
  const uint64_t line = base + 2 * 40 + kBank;
  std::vector<uint64_t> set_lines;
  for (unsigned n = 1; n <= 2 * env.build.ways + 4; n++) set_lines.push_back(line + n * stride);  // past 2 x ways misses
  std::set<uint64_t> words;
  for (uint64_t l : set_lines) words.insert(((l - base) << kLineShift >> kPageShift) / 64);
  words.insert(((line - base) << kLineShift >> kPageShift) / 64);
  for (uint64_t word : words) {
    uint64_t warm = base + (word * 64 << (kPageShift - kLineShift)) + 2 * 7;  // bank 0, another set
    env.read(0, 1, warm << kLineShift, line_beats(), max_size());
  }
  if (!env.quiesce()) return false;

  // EVERY PORT TRACKER OF THE BANK WAITS FOR A GO
  env.host.knobs.hold_go = true;
  uint32_t trackers = (env.apb_read(HDC_REG_TRACKERS) & HDC_TRACKERS_HOST_MASK) >> HDC_TRACKERS_HOST_SHIFT;
  unsigned port_trackers = trackers / env.build.banks - 2;
  uint64_t requests = env.host.requests;
  std::vector<AxiTxnPtr> misses;
  uint64_t host_base = (kHostBase >> kLineShift) + 0x9000;
  for (unsigned n = 0; n <= port_trackers; n++)
    misses.push_back(env.read(n % kPorts, n / kPorts % 14, (host_base + uint64_t(n) * env.build.banks + kBank) << kLineShift,
                              line_beats(), max_size()));
  if (!env.wait_for([&] { return env.host.requests - requests >= port_trackers; }, 5000, "every port tracker's request"))
    return false;
  env.cycles(200);

  // THE WRITE PARKS, THE HOST READ PASSES IT
  MemLine before = env.model.current(line);
  AxiTxnPtr write = full_line_write(env, line, kPorts - 1, 15);
  if (!env.wait_for([&] { return write->addressed; }, 2000, "the write's AW handshake")) return false;
  env.cycles(60);
  if (!env.chk.check(!write->done, "the write of line 0x%llx completed while every port tracker waits for a GO",
                     (unsigned long long)line))
    return false;

  // The read's HBM read follows its self-snoop and is sent only for a line that is not M, so a read
  // address of the line from the host memory engine shows that the self-snoop came before the write.
  const uint64_t hbm_addr = env.model.hbm_addr(line);
  env.model.host_read_first = [line](const HmAccess& a) { return a.line == line; };
  env.hbm_hold_reads = true;
  HmAccessPtr read = env.hm.read(line);
  bool presented = env.wait_for(
      [&] { return env.top->hbm_arvalid_o && ((env.top->hbm_arid_o >> 8) & 3) == 3 && env.top->hbm_araddr_o == hbm_addr; },
      3000, "the host read's HBM read address");
  env.model.host_read_first = nullptr;
  if (!presented) return false;
  if (!env.chk.check(!write->done, "the write of line 0x%llx completed before the host read's self-snoop",
                     (unsigned long long)line))
    return false;
  uint64_t read_address_at = env.cycle();

  // THE WRITE IS PERFORMED AND EVICTED WHILE THE READ ADDRESS WAITS
  // The write is ordered after the read, so the block may also hold it until the
  // read's HBM data has come back. HBM then has to answer first (HP-T-08).
  env.host.knobs.hold_go = false;
  for (unsigned n = 0; n < 3000 && !write->done && !env.chk.stop(); n++) env.cycles(1);
  if (!write->done) {
    env.chk.info("the parked write waits behind the host read, whose HBM read address is held");
    env.hbm_hold_reads = false;
    if (!env.wait_for([&] { return read->done; }, 5000, "the host read's completion")) return false;
    env.chk.check(read->cpl_poison == before.poison && (before.poison || read->cpl_data == before.data),
                  "host read of line 0x%llx passed the write at its self-snoop but returned another line (BI-E-08)",
                  (unsigned long long)line);
    if (!env.wait_for([&] { return write->done; }, 5000, "the parked write's B after the host read")) return false;
    if (!env.wait_for([&] { return std::all_of(misses.begin(), misses.end(), [](const AxiTxnPtr& t) { return t->done; }); },
                      20000, "the held misses"))
      return false;
    return env.drain();
  }
  MemLine written = env.model.current(line);
  bool evicted = false, evict_acked = false;
  auto on_write = env.hbm.on_write;
  env.hbm.on_write = [&](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (on_write) on_write(id, addr, data, strb, poison);
    if (((id >> 8) & 3) == 1 && addr == hbm_addr) evicted = true;
  };
  auto on_write_done = env.hbm.on_write_done;
  env.hbm.on_write_done = [&](unsigned id, uint64_t addr, unsigned bresp) {
    if (on_write_done) on_write_done(id, addr, bresp);
    if (((id >> 8) & 3) == 1 && addr == hbm_addr) evict_acked = true;
  };
  unsigned evicting = 0;
  for (uint64_t other : set_lines) {
    if (evicted) break;
    AxiTxnPtr t = full_line_write(env, other, evicting % kPorts, 2 + evicting % 8);  // one at a time, each completed
    evicting++;
    if (!env.wait_for([&] { return t->done; }, 5000, "a write of the line's set")) return false;
  }
  if (evicted) env.wait_for([&] { return evict_acked; }, 2000, "HBM's response to the line's eviction");
  env.chk.info("host read address presented at %llu, write done at %llu, line %s after %u writes of its set",
               (unsigned long long)read_address_at, (unsigned long long)write->t_done,
               evicted ? (evict_acked ? "evicted and acknowledged" : "evicted") : "not evicted", evicting);
  env.chk.check(!read->done, "the host read completed while its HBM read address was held");

  // THE READ ADDRESS IS TAKEN
  env.hbm_hold_reads = false;
  if (!env.wait_for([&] { return read->done; }, 5000, "the host read's completion")) return false;
  env.hbm.on_write = on_write;
  env.hbm.on_write_done = on_write_done;
  env.chk.check(read->cpl_poison == before.poison && (before.poison || read->cpl_data == before.data),
                "host read of line 0x%llx passed the write at its self-snoop but returned %s (BI-E-08)",
                (unsigned long long)line,
                read->cpl_data == written.data ? "the write, which reached HBM first by the line's eviction" : "another line");
  if (!env.wait_for([&] { return std::all_of(misses.begin(), misses.end(), [](const AxiTxnPtr& t) { return t->done; }); }, 20000,
                    "the held misses"))
    return false;
  return env.drain();
}

}  // namespace hdc
