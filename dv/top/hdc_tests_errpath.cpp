#include <algorithm>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

namespace {

// RAMS BY NAME
// A RAM is picked by a part of its instance path and its shape as the RAM hook
// lists them. When none matches, the whole list is printed.
std::vector<int> rams_named(Env& env, const char* part, int depth, int min_width) {
  std::vector<int> found;
  for (int i = 0; i < hdc_ram_count(); i++) {
    std::string path = hdc_ram_path(i);
    if (path.find(part) != std::string::npos && (depth < 0 || hdc_ram_depth(i) == depth) && hdc_ram_width(i) >= min_width)
      found.push_back(i);
  }
  if (found.empty()) {
    env.chk.error("no RAM under a %s instance with depth %d and at least %d bits among %d", part, depth, min_width, hdc_ram_count());
    for (int i = 0; i < hdc_ram_count(); i++)
      env.chk.info("RAM %d: %s, %d x %d", i, hdc_ram_path(i), hdc_ram_depth(i), hdc_ram_width(i));
  }
  return found;
}

// Bits 0 and 16 of a row fall in one code word whether a row keeps its words
// whole or interleaves them bit by bit, so the pair cannot be corrected.
bool break_every_row(Env& env, const std::vector<int>& rams) {
  uint64_t before = hdc_ram_flips_applied(), requested = 0;
  for (int ram : rams) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++)
      for (int bit : {0, 16}) {
        requested++;
        if (!env.chk.check(hdc_ram_flip_request(path.c_str(), row, bit) == 0, "flip of %s row %d bit %d refused", path.c_str(), row,
                           bit))
          return false;
      }
  }
  env.step();
  return env.chk.check(hdc_ram_flips_applied() - before == requested, "%llu of %llu flips landed",
                       (unsigned long long)(hdc_ram_flips_applied() - before), (unsigned long long)requested);
}

uint64_t record_addr(UnitBench& tb, uint32_t lo) {
  uint64_t low = tb.read(lo);
  return low | uint64_t(tb.read(lo + 4) & 0xffff) << 32;
}

unsigned info_class(uint32_t info) { return (info >> 24) & 3; }
unsigned info_source(uint32_t info) { return (info >> 16) & 15; }

}  // namespace

// VICTIM WRITE-BACK ERRORS WHILE THE LOG IS BUSY
// Dirty lines are flushed while their victim entries are held with the data in
// the victim data RAM, and two bits of one code word are then flipped in every
// row. Device-bias victims are held by HBM keeping its ready low, host-memory
// victims by the host holding back its WritePull. When the write-back goes
// ahead, each line read from the RAM goes out poisoned and is logged as
// uncorrectable with source VICTIM. Each kind runs once on a quiet log and
// once on a busy one: there more lines of the range reuse the entries as they
// retire, and every data RAM row carries a single-bit error while every port
// sends a burst of reads of those lines as the write-backs start, so the log
// has a backlog of correctable events from every bank over the write-back
// errors. Once the backlog is gone, events still queued are logged last.
//
// Which victims were still in the RAM at the flip, and which had moved on to
// the HBM write queue, is not seen at the ports. A victim that was held at
// the flip may therefore leave poisoned or clean, and each poisoned one must
// be one uncorrectable event. The small build's write queue takes all four of
// its dirty victims, so no device-bias line waits in the RAM there, and only
// the host-memory rounds run in it. The register description fixes no address
// format for VICTIM events, so a record may name the line by its physical or
// its HBM address, but it must name a line that left poisoned. A quiet round
// must show at least one VICTIM record, and a busy round checks every one it
// manages to read.

namespace {

// Storm reads per port, issued at once as the write-backs start
constexpr unsigned kStormBurst = 48;
constexpr unsigned kWritePullLatency = 1500;  // host answer to the flush's DirtyEvicts
constexpr int kStormBit = 3;

struct VictimRound {
  bool device;
  bool busy;
};

bool victim_round(Env& env, UnitBench& tb, const std::vector<int>& victim_rams, const std::vector<uint64_t>& storm_lines,
                  const VictimRound& round, unsigned number) {
  const unsigned victims = env.build.link.dirty_victims;
  const unsigned count = round.busy ? 3 * victims : victims;
  const char* kind = round.device ? "device-bias" : "host-memory";
  std::vector<uint64_t> lines;
  for (unsigned n = 0; n < count; n++) {
    lines.push_back(round.device ? device_line(200 + number, n) : host_line(0x8000 + 64 * number + n));
    write_line(env, lines.back(), n % kPorts, 1);
  }
  // The storm lines are written again, so that their rows take the storm flip afresh
  if (round.busy)
    for (size_t n = 0; n < storm_lines.size(); n++) write_line(env, storm_lines[n], unsigned(n % kPorts), unsigned(n % 16));
  if (!tb.settle()) return false;
  tb.clear_errs();

  // Write-backs of the range, and the poison of those that left the RAM after the flips
  std::set<uint64_t> in_range(lines.begin(), lines.end()), written, poisoned, held_at_flip;
  bool flipped = false;
  auto leaves = [&](uint64_t line, bool poison) {
    if (!in_range.count(line)) return;
    written.insert(line);
    if (poison && flipped && held_at_flip.count(line) && !poisoned.count(line)) {
      env.model.poison_line(line);
      poisoned.insert(line);
    }
  };
  auto saved_write = env.hbm.on_write;
  auto saved_data = env.host.check_data;
  env.hbm.on_write = [&](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (((id >> 8) & 3) == 1) leaves((kDevmemBase + addr) >> kLineShift, poison);
    saved_write(id, addr, data, strb, poison);
  };
  env.host.check_data = [&](uint64_t line, const Line& data, bool poison, const char* what) {
    if (!strcmp(what, "EVICT data")) leaves(line, poison);
    saved_data(line, data, poison, what);
  };
  struct Restore {
    Env& env;
    std::function<void(unsigned, uint64_t, const Line&, uint64_t, bool)> on_write;
    std::function<void(uint64_t, const Line&, bool, const char*)> check_data;
    unsigned evict_latency;
    ~Restore() {
      env.hbm.on_write = on_write;
      env.host.check_data = check_data;
      env.hbm.knobs.ready_stall = 0;
      env.host.knobs.evict_latency = evict_latency;
    }
  } restore{env, saved_write, saved_data, env.host.knobs.evict_latency};

  // Flush the range with the write-backs held until every victim entry is taken
  uint64_t first_evict = 0, evicts = env.host.request_count[5];
  tb.each_cycle = [&] {
    if (!first_evict && env.host.request_count[5] != evicts) first_evict = env.cycle();
  };
  if (round.device)
    env.hbm.knobs.ready_stall = 1.0;
  else
    env.host.knobs.evict_latency = kWritePullLatency;
  if (!env.chk.check(tb.maint(0, lines.front() << kLineShift, uint64_t(count) * 64), "MAINT_CMD refused the flush")) return false;
  tb.run(800);
  tb.each_cycle = nullptr;
  for (uint64_t line : lines)
    if (!written.count(line)) held_at_flip.insert(line);
  env.chk.check(held_at_flip.size() == lines.size(), "round %u: %zu of %zu %s lines were written back while held", number,
                lines.size() - held_at_flip.size(), lines.size(), kind);
  if (!round.device && !env.chk.check(first_evict != 0, "round %u: no DirtyEvict was sent for the flush", number)) return false;
  if (!break_every_row(env, victim_rams)) return false;
  flipped = true;
  env.host.knobs.evict_latency = 10;

  // The busy round: a single-bit error in every data row, and a burst of reads
  // of those lines from every port just as the write-backs start, so that the
  // log has a backlog of correctable events from every bank over them
  uint64_t storm_reads = 0;
  if (round.busy) {
    // The same bit in every busy round, so that no row ever holds two flips
    uint64_t before = hdc_ram_flips_applied(), requested = 0;
    for (int ram : data_rams(env))
      for (int row = 0; row < hdc_ram_depth(ram); row++, requested++)
        if (!env.chk.check(hdc_ram_flip_request(hdc_ram_path(ram), row, kStormBit) == 0, "flip of %s refused", hdc_ram_path(ram)))
          return false;
    env.step();
    if (!env.chk.check(requested > 0 && hdc_ram_flips_applied() - before == requested, "%llu of %llu data RAM flips landed",
                       (unsigned long long)(hdc_ram_flips_applied() - before), (unsigned long long)requested))
      return false;
    if (!round.device && first_evict + kWritePullLatency > env.cycle() + 20) tb.run(first_evict + kWritePullLatency - env.cycle() - 20);
    for (unsigned p = 0; p < kPorts; p++)
      for (unsigned n = 0; n < kStormBurst; n++, storm_reads++)
        read_line(env, storm_lines[storm_reads % storm_lines.size()], p, unsigned(storm_reads % 16));
  }

  // Let the write-backs go, and read both records all along. The first is
  // cleared whenever it holds another event, so that it takes a later one.
  env.hbm.knobs.ready_stall = 0;
  std::vector<std::pair<uint32_t, uint64_t>> polled;
  uint64_t limit = env.cycle() + 8000, stop_at = 0;
  while (!env.chk.stop()) {
    bool all_written = std::all_of(held_at_flip.begin(), held_at_flip.end(), [&](uint64_t line) { return written.count(line) != 0; });
    if (all_written && !stop_at) stop_at = env.cycle();
    if ((stop_at && env.cycle() >= stop_at + 300) || env.cycle() >= limit) break;
    // The last record can change between the reads of its words, so a sample
    // counts only when the words read the same twice
    for (uint32_t reg : {kErrLastInfo, kErrFirstInfo}) {
      uint32_t info = tb.read(reg);
      bool uncorrectable = (info & kInfoValid) && info_class(info) == kClassUncorr;
      if (uncorrectable) {
        uint64_t addr = record_addr(tb, reg + 4);
        if (tb.read(reg) == info && record_addr(tb, reg + 4) == addr) polled.push_back({info, addr});
      }
      if (round.busy && reg == kErrFirstInfo && (info & kInfoValid) && !(uncorrectable && info_source(info) == kSrcVictim))
        tb.write(kErrFirstInfo, kInfoValid);
    }
  }
  env.chk.check(stop_at != 0, "round %u: the held %s lines were not all written back within 8000 cycles", number, kind);
  if (!tb.wait_maint() || !tb.settle()) return false;
  env.chk.check(written.size() == lines.size(), "round %u: %zu of %zu flushed %s lines were written back", number, written.size(),
                lines.size(), kind);

  // Counters and records
  tb.run(20);
  ErrRegs r = tb.read_errs();
  auto names_poisoned = [&](uint64_t addr) {
    for (uint64_t line : poisoned)
      if (addr == line << kLineShift || (round.device && addr == env.model.hbm_addr(line))) return true;
    return false;
  };
  env.chk.info("round %u, %s %s log: %zu victims held at the flips, %zu left poisoned, %llu storm reads, counts %u %u %u %u", number,
               kind, round.busy ? "busy" : "quiet", held_at_flip.size(), poisoned.size(), (unsigned long long)storm_reads,
               r.counts[kClassCorr], r.counts[kClassUncorr], r.counts[kClassFatal], r.counts[kClassPoison]);
  env.chk.check(!poisoned.empty(), "round %u: no %s victim left poisoned after every victim data row was broken", number, kind);
  env.chk.check(r.counts[kClassUncorr] == poisoned.size(), "round %u: ERR_COUNT_UNCORR reads %u, %zu victims left poisoned", number,
                r.counts[kClassUncorr], poisoned.size());
  env.chk.check(r.counts[kClassFatal] == 0 && r.counts[kClassPoison] == 0, "round %u: ERR_COUNT_FATAL %u and ERR_COUNT_POISON %u",
                number, r.counts[kClassFatal], r.counts[kClassPoison]);
  if (round.busy)
    env.chk.check(r.counts[kClassCorr] > 0, "round %u: the storm reads logged no correctable event", number);
  else
    env.chk.check(r.counts[kClassCorr] == 0, "round %u: ERR_COUNT_CORR reads %u on a quiet log", number, r.counts[kClassCorr]);

  unsigned victim_records = 0, wrong = 0;
  auto check_record = [&](const char* which, uint32_t info, uint64_t addr) {
    if (!(info & kInfoValid) || info_class(info) != kClassUncorr) return;
    if (!env.chk.check(info_source(info) == kSrcVictim, "round %u: %s uncorrectable record has source %u, expected VICTIM", number,
                       which, info_source(info)))
      return;
    victim_records++;
    if (!names_poisoned(addr) && ++wrong <= 4)
      env.chk.error("round %u: %s VICTIM record names 0x%llx, which is no %s line that left poisoned%s", number, which,
                    (unsigned long long)addr, kind, in_range.count(addr >> kLineShift) ? " (a line of the range written clean)" : "");
  };
  check_record("first", r.first_info, r.first_addr);
  check_record("last", r.last_info, r.last_addr);
  for (auto& [info, addr] : polled) check_record("polled last", info, addr);
  if (!round.busy)
    env.chk.check((r.last_info & kInfoValid) && info_class(r.last_info) == kClassUncorr,
                  "round %u: the last record is not an uncorrectable event", number);
  // On a busy log the correctable events can overwrite every VICTIM record
  // before it is read, so there the count is printed and not required
  if (!round.busy) env.chk.check(victim_records > 0, "round %u: no VICTIM record was read", number);
  env.chk.info("round %u: %u VICTIM records read, %zu polled while the write-backs ran", number, victim_records, polled.size());
  char name[96];
  if (round.busy) {
    snprintf(name, sizeof name, "%s victim errors, busy log, VICTIM records read", round.device ? "device" : "host");
    env.print_figure(name, double(victim_records), "records", "reported");
  }
  snprintf(name, sizeof name, "%s victim errors, %s log, records of another line", round.device ? "device" : "host",
           round.busy ? "busy" : "quiet");
  env.print_figure(name, double(wrong), "records", "0");
  return !env.chk.stop();
}

}  // namespace

HDC_TEST(errpath_victim_address_log_busy) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  env.hbm.knobs.write_latency = 6;
  env.hbm.knobs.read_latency = 40;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  std::vector<int> victim_rams = rams_named(env, "victim", int(env.build.link.dirty_victims), 577);
  if (victim_rams.empty()) return false;
  for (int ram : victim_rams) env.chk.info("victim data RAM %s, %d x %d", hdc_ram_path(ram), hdc_ram_depth(ram), hdc_ram_width(ram));

  // Lines the busy rounds read all through, cached clean beforehand
  std::vector<uint64_t> storm_lines;
  for (unsigned n = 0; n < 8 * env.build.banks; n++) storm_lines.push_back(device_line(300, n));
  for (size_t n = 0; n < storm_lines.size(); n++) read_line(env, storm_lines[n], unsigned(n % kPorts), unsigned(n % 16));
  if (!tb.settle()) return false;

  std::vector<VictimRound> rounds = {{false, false}, {false, true}};
  if (kLarge) rounds.insert(rounds.begin(), {{true, false}, {true, true}});
  for (unsigned n = 0; n < rounds.size(); n++)
    if (!victim_round(env, tb, victim_rams, storm_lines, rounds[n], n)) return false;
  return env.drain();
}

// AN UNCORRECTABLE ERROR IN THE DEVICE MEMORY INTERFACE'S RETURN RAM
// Partial write misses of device-bias lines of bank 0 hold the bank's line
// buffers while their HBM reads take 3000 cycles. Twelve read misses of that
// bank are then answered at once, and their data waits in the return RAM for
// a line buffer. Two bits of one code word are flipped in every row of the
// RAM as soon as HBM has answered them all. Each read whose data was still
// held there returns SLVERR, and its error is logged once, as an
// uncorrectable event of source DMI with the line's HBM address, with no
// poisoned-input event of the bank. Only the cached copy is poisoned, so
// memory keeps its data.

namespace {

// The error log section of the specification logs the return RAM's
// uncorrectable error once, under DMI, and its reader logs no event for it.
constexpr bool kReaderLogsReturnRamError = false;

constexpr unsigned kSlowWrites = 8, kFastFills = 12;

}  // namespace

HDC_TEST(errpath_dmi_return_ram_logged_once) {
  UnitBench tb(env);
  const uint64_t page = 400;
  env.hbm.knobs.read_latency = 20;
  env.hbm.knobs.jitter = 0;
  if (!env.start()) return false;
  std::vector<int> return_rams = rams_named(env, "dmi", -1, 577);
  if (return_rams.empty()) return false;
  for (int ram : return_rams) env.chk.info("DMI RAM %s, %d x %d", hdc_ram_path(ram), hdc_ram_depth(ram), hdc_ram_width(ram));

  // HBM reads and their R handshakes, by ID
  std::map<unsigned, uint64_t> read_addr;
  std::set<uint64_t> issued, answered;
  auto saved_read = env.hbm.on_read;
  env.hbm.on_read = [&](unsigned id, uint64_t addr) {
    read_addr[id] = addr;
    issued.insert(addr);
    saved_read(id, addr);
  };
  struct Restore {
    Env& env;
    std::function<void(unsigned, uint64_t)> on_read;
    ~Restore() { env.hbm.on_read = on_read; }
  } restore{env, saved_read};
  tb.each_cycle = [&] {
    Vhdc_top& top = *env.top;
    if (top.hbm_rvalid_i && top.hbm_rready_o && read_addr.count(top.hbm_rid_i)) answered.insert(read_addr[top.hbm_rid_i]);
  };

  // The page's bias word is cached first, so that only the line fills see the slow latency
  read_line(env, device_line(page, 63), 0, 15);
  if (!tb.settle()) return false;
  tb.clear_errs();

  // Slow partial write misses first, then the fast read misses once HBM has taken the writes' reads
  const unsigned banks = env.build.banks;
  env.hbm.knobs.read_latency = 3000;
  std::vector<AxiTxnPtr> writes;
  for (unsigned n = 0; n < kSlowWrites; n++) writes.push_back(write_line(env, device_line(page, n * banks), n % kPorts, n, false));
  tb.run(400);
  unsigned write_fills = 0;
  for (auto& t : writes) write_fills += issued.count(env.model.hbm_addr(t->addr >> kLineShift)) ? 1 : 0;
  env.chk.info("%u of %u partial write misses read HBM before the read misses", write_fills, kSlowWrites);
  if (!env.chk.check(write_fills > 0, "no partial write miss read HBM in 400 cycles")) return false;
  env.hbm.knobs.read_latency = 20;
  std::vector<AxiTxnPtr> held;
  for (unsigned n = 0; n < kFastFills; n++)
    held.push_back(read_line(env, device_line(page, (kSlowWrites + n) * banks), n % kPorts, n));
  if (!tb.until(
          [&] {
            for (auto& t : held)
              if (!answered.count(env.model.hbm_addr(t->addr >> kLineShift))) return false;
            return true;
          },
          2000, "HBM data of the read misses"))
    return false;
  unsigned returned_early = 0;
  for (auto& t : held) returned_early += t->t_first ? 1 : 0;
  env.chk.info("%u of %u read misses returned data before the flips", returned_early, kFastFills);

  // Only the cached copy of a held line is poisoned, so each read may return it poisoned
  if (!break_every_row(env, return_rams)) return false;
  for (auto& t : held)
    if (!t->t_first) {
      MemLine poisoned;
      poisoned.poison = true;
      t->alternatives[t->addr >> kLineShift].push_back(poisoned);
    }
  tb.each_cycle = nullptr;
  env.hbm.knobs.read_latency = 40;
  if (!tb.settle()) return false;

  // Every fill held in the RAM is poisoned, and logged as the specification says
  unsigned poisoned = 0;
  for (auto& t : held) {
    if (t->beats.empty() || t->beats[0].resp != kSlvErr) continue;
    poisoned++;
    uint64_t line = t->addr >> kLineShift;
    tb.errs.expect({kClassUncorr, kSrcDmi, -1, env.model.hbm_addr(line) >> kLineShift, true});
    if (kReaderLogsReturnRamError) tb.errs.expect({kClassPoison, kSrcHbm, 0, line, false});
  }
  for (auto& t : writes)
    env.chk.check(t->done, "the partial write miss of 0x%llx did not complete", (unsigned long long)t->addr);
  env.chk.info("%u of %u read misses returned SLVERR", poisoned, kFastFills);
  env.chk.check(poisoned > 0, "no read miss returned SLVERR, so no data waited in the return RAM at the flips");
  tb.check_errs("return RAM error", false);
  ErrRegs r = tb.read_errs();
  env.print_figure("return RAM errors, events per poisoned fill",
                   poisoned ? double(r.counts[kClassUncorr] + r.counts[kClassPoison]) / poisoned : 0.0, "events",
                   kReaderLogsReturnRamError ? "2" : "1");
  return env.drain();
}

}  // namespace hdc
