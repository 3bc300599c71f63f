#include <algorithm>
#include <string>
#include <vector>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

namespace {

unsigned bank_of(Env& env, uint64_t line) { return unsigned(line & (env.build.banks - 1)); }
uint64_t fetches(Env& env) { return env.host.request_count[kRdShared] + env.host.request_count[kRdOwn]; }

ErrEvent event(unsigned cls, unsigned source, int unit, uint64_t line, bool has_line) {
  return ErrEvent{cls, source, unit, line, has_line};
}

// A bank takes one scrub pass at a time, so an interval under 8 cycles gives passes back to back
uint64_t patrol_cycles(Env& env, unsigned interval) { return 128ull * env.build.ways * std::max(interval, 8u); }

// TAG ROW OF A LINE
// Which RAM and row hold a set is not visible at the ports. A read of a line
// reads only the tag row of its set, so the row is found with the RAM hook's
// read watch: first the array, then the row by halving.

struct TagRow {
  int ram = -1;
  int row = -1;
  std::string path;
};

// True when a read of line reads one of count rows from first (count 0 for every row)
bool line_reads_rows(Env& env, UnitBench& tb, int ram, int first, int count, uint64_t line) {
  hdc_ram_watch_clear();
  std::string path = hdc_ram_path(ram);
  if (count == 0)
    env.chk.check(hdc_ram_watch(path.c_str(), -1) == 0, "watch refused for %s", path.c_str());
  for (int row = first; row < first + count; row++)
    env.chk.check(hdc_ram_watch(path.c_str(), row) == 0, "watch refused for %s row %d", path.c_str(), row);
  read_line(env, line, 0);
  bool settled = tb.settle();
  bool hit = hdc_ram_watch_hits() > 0;
  hdc_ram_watch_clear();
  return settled && hit;
}

bool find_tag_row(Env& env, UnitBench& tb, uint64_t line, TagRow& found) {
  std::vector<int> rams = tag_rams(env);
  if (rams.empty()) return false;
  uint64_t reported = hdc_ram_reads_reported();
  std::vector<int> read;
  for (int ram : rams)
    if (line_reads_rows(env, tb, ram, 0, 0, line)) read.push_back(ram);
  if (!env.chk.check(hdc_ram_reads_reported() > reported,
                     "the RAM models report no reads to the hook, so no tag row can be found"))
    return false;
  if (!env.chk.check(read.size() == 1, "a read of line 0x%llx read %zu tag arrays, expected one", (unsigned long long)line,
                     read.size()))
    return false;

  int ram = read.front(), first = 0, count = hdc_ram_depth(ram);
  while (count > 1 && !env.chk.stop()) {
    int half = count / 2;
    if (line_reads_rows(env, tb, ram, first, half, line)) {
      count = half;
    } else {
      first += half;
      count -= half;
    }
  }
  if (!env.chk.check(line_reads_rows(env, tb, ram, first, 1, line), "no single tag row of %s is read for line 0x%llx",
                     hdc_ram_path(ram), (unsigned long long)line))
    return false;
  found.ram = ram;
  found.row = first;
  found.path = hdc_ram_path(ram);
  env.chk.info("line 0x%llx is in row %d of %s", (unsigned long long)line, found.row, found.path.c_str());
  return true;
}

bool flip_row(Env& env, const TagRow& row, const std::vector<int>& bits) {
  uint64_t before = hdc_ram_flips_applied();
  for (int bit : bits)
    if (!env.chk.check(hdc_ram_flip_request(row.path.c_str(), row.row, bit) == 0, "flip request refused for %s row %d bit %d",
                       row.path.c_str(), row.row, bit))
      return false;
  env.step();
  return env.chk.check(hdc_ram_flips_applied() - before == bits.size(), "%llu of %zu tag bit flips landed",
                       (unsigned long long)(hdc_ram_flips_applied() - before), bits.size());
}

// Cycles in which the watched rows were read, from tb.each_cycle
struct RowReads {
  std::vector<uint64_t> cycles;
  uint64_t seen = 0;

  void start(Env& env, UnitBench& tb, const TagRow& row) {
    cycles.clear();
    hdc_ram_watch_clear();
    seen = 0;
    env.chk.check(hdc_ram_watch(row.path.c_str(), row.row) == 0, "watch refused for %s row %d", row.path.c_str(), row.row);
    tb.each_cycle = [this, &env] {
      uint64_t hits = hdc_ram_watch_hits();
      if (hits != seen) cycles.push_back(env.cycle());
      seen = hits;
    };
  }
  void stop(UnitBench& tb) {
    tb.each_cycle = nullptr;
    hdc_ram_watch_clear();
  }
};

// RECORD FIELDS THE EVENT MODEL LEAVES OUT

bool syndrome_recorded(Env& env, const ErrRegs& r, const char* when) {
  return env.chk.check((r.last_info & 0xff) != 0, "%s: ECC event recorded with syndrome 0 (last record 0x%08x)", when,
                       r.last_info);
}

// The interrupt rose once since rises_before, within 20 cycles of an access made in [earliest, latest]
bool irq_rose(Env& env, const std::vector<uint64_t>& rises, size_t rises_before, uint64_t earliest, uint64_t latest,
              const char* name, const char* when) {
  if (!env.chk.check(rises.size() == rises_before + 1, "%s: %s rose %zu times, expected once", when, name,
                     rises.size() - rises_before))
    return false;
  uint64_t rise = rises.back();
  env.chk.info("%s: %s rose at cycle %llu, the access was in cycles %llu to %llu", when, name, (unsigned long long)rise,
               (unsigned long long)earliest, (unsigned long long)latest);
  return env.chk.check(rise >= earliest && rise <= latest + 20, "%s: %s rose at cycle %llu, limit 20 cycles after the access",
                       when, name, (unsigned long long)rise);
}

// SNOOPS

bool snoop_wait(Env& env, UnitBench& tb, unsigned op, uint64_t line, SnoopRecord& done) {
  size_t before = env.host.snoop_log.size();
  if (!env.chk.check(env.host.snoop(op, line), "the host model could not snoop line 0x%llx", (unsigned long long)line))
    return false;
  const SnoopRecord* found = nullptr;
  bool answered = tb.until(
      [&] {
        for (size_t i = before; i < env.host.snoop_log.size() && !found; i++)
          if (env.host.snoop_log[i].line == line) found = &env.host.snoop_log[i];
        return found != nullptr;
      },
      4000, "a snoop answer");
  if (!answered) return false;
  done = *found;
  return true;
}

bool answer_is(Env& env, const SnoopRecord& r, std::initializer_list<unsigned> allowed, const char* what) {
  bool ok = std::find(allowed.begin(), allowed.end(), r.rsp) != allowed.end();
  return env.chk.check(ok, "%s: snoop of line 0x%llx answered %s", what, (unsigned long long)r.line, d2h_rsp_name(r.rsp));
}

}  // namespace

// SINGLE-BIT TAG ERROR, BY AN ACCESS AND BY A SCRUB PASS

HDC_TEST(tag_single_bit_logged) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr);

  // Cached lines of one set, and the row that holds it
  const uint64_t stride = env.build.sets();
  uint64_t a = host_line(40);
  std::vector<uint64_t> same_set = {a, a + stride, a + 2 * stride, a + 3 * stride};
  read_line(env, a, 0);
  write_line(env, a + stride, kPorts - 1);
  if (!tb.settle()) return false;
  TagRow row;
  if (!find_tag_row(env, tb, a, row)) return false;
  if (!env.chk.check(line_reads_rows(env, tb, row.ram, row.row, 1, a + stride),
                     "line 0x%llx of the same set does not read row %d", (unsigned long long)(a + stride), row.row))
    return false;
  tb.check_errs("before the error");

  // One flipped bit, then same-set requests back to back from every port
  if (!flip_row(env, row, {0})) return false;
  RowReads reads;
  reads.start(env, tb, row);
  read_line(env, a, 0, 0);
  read_line(env, a + stride, 0, 1);
  write_line(env, a + 2 * stride, 1, 2);
  if (kPorts > 2) {
    read_line(env, a + stride, 2, 3);
    write_line(env, a + 3 * stride, 3, 4);
  }
  if (!tb.settle()) return false;
  tb.run(4);
  reads.stop(tb);

  if (!env.chk.check(reads.cycles.size() >= 2, "the row was read %zu times by same-set requests", reads.cycles.size()))
    return false;
  env.chk.info("same-set requests read the row %zu times, first at cycles %llu and %llu", reads.cycles.size(),
               (unsigned long long)reads.cycles[0], (unsigned long long)reads.cycles[1]);
  env.chk.check(reads.cycles[1] - reads.cycles[0] <= 4,
                "the second same-set request read the row %llu cycles after the first, so no younger request was in flight "
                "when the error was found",
                (unsigned long long)(reads.cycles[1] - reads.cycles[0]));
  tb.errs.expect(event(kClassCorr, kSrcTag, int(bank_of(env, a)), a, false));
  tb.check_errs("single-bit tag error with younger same-set requests");
  ErrRegs r = tb.read_errs();
  bool known_line = false;
  for (uint64_t line : same_set) known_line |= r.last_addr == line << kLineShift;
  env.chk.info("single-bit tag error recorded with address 0x%llx, first line of the set 0x%llx", (unsigned long long)r.last_addr,
               (unsigned long long)(a << kLineShift));
  env.chk.check(known_line, "single-bit tag error recorded with address 0x%llx, not a line of the requests to the set",
                (unsigned long long)r.last_addr);
  syndrome_recorded(env, r, "single-bit tag error");
  irq_rose(env, tb.corr_rise, 0, reads.cycles[0], reads.cycles[0], "irq_correctable_o", "single-bit tag error");
  env.chk.check(tb.irq_corr, "irq_correctable_o low with ERR_STATUS.CORR and its enable set");

  // The same error in an idle set, found by the scrubber
  uint64_t idle = host_line(40 + 2 * env.build.banks + 1);
  read_line(env, idle, kPorts - 1);
  if (!tb.settle()) return false;
  TagRow idle_row;
  if (!find_tag_row(env, tb, idle, idle_row)) return false;
  if (!env.chk.check(idle_row.ram != row.ram || idle_row.row != row.row, "lines 0x%llx and 0x%llx share a tag row",
                     (unsigned long long)a, (unsigned long long)idle))
    return false;
  tb.clear_errs();
  tb.run(2);
  env.chk.check(!tb.irq_corr, "irq_correctable_o stays high after ERR_STATUS.CORR was cleared");
  if (!flip_row(env, idle_row, {0})) return false;
  size_t rises = tb.corr_rise.size();
  reads.start(env, tb, idle_row);
  const unsigned interval = 4;
  tb.write(reg::kScrubInterval, interval);
  tb.write(reg::kControl, 1);
  uint64_t limit = patrol_cycles(env, interval) + 2000;
  if (!tb.until([&] { return tb.corr_rise.size() > rises; }, limit, "a scrub pass to find the error")) return false;

  // A second patrol finds nothing, because the first pass rewrote the row
  tb.run(patrol_cycles(env, interval) + 500);
  tb.write(reg::kControl, 0);
  tb.run(20);
  reads.stop(tb);
  if (!env.chk.check(!reads.cycles.empty(), "no scrub pass read the row")) return false;
  tb.errs.expect(event(kClassCorr, kSrcTag, int(bank_of(env, idle)), idle, false));
  tb.check_errs("single-bit tag error found by the scrubber");
  r = tb.read_errs();
  syndrome_recorded(env, r, "single-bit tag error found by the scrubber");
  irq_rose(env, tb.corr_rise, rises, reads.cycles[0], reads.cycles[0], "irq_correctable_o",
           "single-bit tag error found by the scrubber");

  // A later access reads the row and finds no error
  tb.clear_errs();
  reads.start(env, tb, idle_row);
  read_line(env, idle, 0);
  if (!tb.settle()) return false;
  tb.run(4);
  reads.stop(tb);
  env.chk.check(!reads.cycles.empty(), "the read of line 0x%llx did not read its row", (unsigned long long)idle);
  tb.check_errs("a read of the scrubbed row");
  env.chk.check(!env.containment_seen, "a single-bit tag error raised containment");
  return env.drain();
}

// SNOOPS OF A LINE WITH AN UNCORRECTABLE GRANULE, AND THE LOG
// Two flipped bits in granule 5 of every data row. Only the line under test
// is read while its error stands, so each case expects its own events.

HDC_TEST(snoop_data_error_logged) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr);
  SnoopRecord r;

  // Clean E line. Snoops of a clean line send no data, so the error is found
  // by the snoop or by the later read, and the line is fetched exactly once more.
  uint64_t clean = host_line(60);
  env.host.knobs.go_e_for_shared = 1.0;
  read_line(env, clean, 0);
  if (!tb.settle()) return false;
  env.host.knobs.go_e_for_shared = 0.0;
  const HostLine* record = env.host.record(clean);
  if (!env.chk.check(record && record->state == 2, "line 0x%llx was not granted E", (unsigned long long)clean)) return false;
  if (!flip_data_granule(env, 5, 2)) return false;
  uint64_t fetched = fetches(env);
  if (!snoop_wait(env, tb, kSnpCur, clean, r)) return false;
  answer_is(env, r, {kRspVHitV, kRspIHitI}, "SnpCur of a clean E line with an uncorrectable granule");
  env.chk.info("SnpCur of the clean line answered %s", d2h_rsp_name(r.rsp));
  env.chk.check(!r.has_data, "SnpCur of clean line 0x%llx sent data", (unsigned long long)clean);
  if (!snoop_wait(env, tb, kSnpData, clean, r)) return false;
  answer_is(env, r, {kRspSHitSE, kRspIHitI}, "SnpData of a clean line with an uncorrectable granule");
  env.chk.info("SnpData of the clean line answered %s", d2h_rsp_name(r.rsp));
  env.chk.check(!r.has_data, "SnpData of clean line 0x%llx sent data", (unsigned long long)clean);
  AxiTxnPtr read = read_line(env, clean, kPorts - 1);
  if (!tb.settle()) return false;
  env.chk.check(fetches(env) - fetched == 1, "the clean line was fetched %llu times after the error",
                (unsigned long long)(fetches(env) - fetched));
  tb.errs.expect(event(kClassUncorr, kSrcData, int(bank_of(env, clean)), clean, true));
  tb.check_errs("uncorrectable granule of a clean line, snooped then read");
  syndrome_recorded(env, tb.read_errs(), "uncorrectable granule of a clean line");
  irq_rose(env, tb.uncorr_rise, 0, 0, read->t_first, "irq_uncorrectable_o", "uncorrectable granule of a clean line");
  tb.write(kErrStatus, kErrUncorr);
  tb.errs.cleared_status(kErrUncorr);
  tb.run(2);
  env.chk.check(!tb.irq_uncorr, "irq_uncorrectable_o stays high after ERR_STATUS.UNCORR was cleared");

  // M line, SnpData. RspIFwdM sends the line poisoned and leaves it I, and
  // the host's poisoned copy comes back on the next read as a poisoned input.
  uint64_t dirty = host_line(61);
  write_line(env, dirty, 0);
  if (!tb.settle()) return false;
  if (!flip_data_granule(env, 5, 2)) return false;
  env.model.poison_line(dirty);
  size_t rises = tb.uncorr_rise.size();
  if (!snoop_wait(env, tb, kSnpData, dirty, r)) return false;
  answer_is(env, r, {kRspIFwdM}, "SnpData of an M line with an uncorrectable granule");
  env.chk.check(r.has_data && r.data_poison, "SnpData data of line 0x%llx with an uncorrectable granule: data %d poison %d",
                (unsigned long long)dirty, r.has_data, r.data_poison);
  tb.errs.expect(event(kClassUncorr, kSrcData, int(bank_of(env, dirty)), dirty, true));
  tb.check_errs("SnpData of an M line with an uncorrectable granule");
  syndrome_recorded(env, tb.read_errs(), "SnpData of an M line with an uncorrectable granule");
  irq_rose(env, tb.uncorr_rise, rises, r.t_sent, r.t_data, "irq_uncorrectable_o",
           "SnpData of an M line with an uncorrectable granule");
  read_line(env, dirty, kPorts - 1);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcRxPool, int(bank_of(env, dirty)), dirty, false));
  tb.check_errs("fill of the snooped line with the host's poisoned copy");
  tb.write(kErrStatus, kErrUncorr);
  tb.errs.cleared_status(kErrUncorr);

  // M line, SnpCur. RspVFwdV sends the line poisoned and leaves it M and marked poisoned.
  uint64_t kept = host_line(62);
  write_line(env, kept, 0);
  if (!tb.settle()) return false;
  if (!flip_data_granule(env, 5, 2)) return false;
  env.model.poison_line(kept);
  rises = tb.uncorr_rise.size();
  if (!snoop_wait(env, tb, kSnpCur, kept, r)) return false;
  answer_is(env, r, {kRspVFwdV}, "SnpCur of an M line with an uncorrectable granule");
  env.chk.check(r.has_data && r.data_poison, "SnpCur data of line 0x%llx with an uncorrectable granule: data %d poison %d",
                (unsigned long long)kept, r.has_data, r.data_poison);
  tb.errs.expect(event(kClassUncorr, kSrcData, int(bank_of(env, kept)), kept, true));
  tb.check_errs("SnpCur of an M line with an uncorrectable granule");
  syndrome_recorded(env, tb.read_errs(), "SnpCur of an M line with an uncorrectable granule");
  irq_rose(env, tb.uncorr_rise, rises, r.t_sent, r.t_data, "irq_uncorrectable_o",
           "SnpCur of an M line with an uncorrectable granule");

  // SnpData of the poisoned M line. Its granule is still in error, and whether
  // a second read of a line already marked poisoned logs again is left open,
  // so one more event is allowed and two are not.
  uint64_t before = tb.errs.count(kClassUncorr);
  if (!snoop_wait(env, tb, kSnpData, kept, r)) return false;
  answer_is(env, r, {kRspIFwdM}, "SnpData of a poisoned M line");
  env.chk.check(r.has_data && r.data_poison, "SnpData data of poisoned line 0x%llx: data %d poison %d", (unsigned long long)kept,
                r.has_data, r.data_poison);
  tb.run(20);
  uint32_t uncorr = tb.read(kErrCountUncorr);
  env.chk.check(uncorr == before || uncorr == before + 1, "SnpData of a poisoned M line took ERR_COUNT_UNCORR from %llu to %u",
                (unsigned long long)before, uncorr);
  env.chk.info("SnpData of the poisoned M line logged %s", uncorr == before + 1 ? "another event" : "no event");
  if (uncorr == before + 1) tb.errs.expect(event(kClassUncorr, kSrcData, int(bank_of(env, kept)), kept, true));
  tb.check_errs("SnpData of a poisoned M line");

  env.chk.check(tb.corr_rise.empty(), "irq_correctable_o rose with no correctable error");
  return env.drain();
}

// UNCORRECTABLE TAG ERROR FOUND BY A SCRUB PASS
// Two flipped bits in one tag row of an idle cache. The scrubber's read of the
// row is the access that finds the error, so it is fatal, as in the tag pipeline.

HDC_TEST(scrub_tag_uncorrectable) {
  UnitBench tb(env);
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr | kErrFatal | kErrPoison);
  uint64_t line = host_line(90);
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  TagRow row;
  if (!find_tag_row(env, tb, line, row)) return false;
  tb.check_errs("before the error");
  if (!flip_row(env, row, {0, 16})) return false;

  // Nothing reads the row while the cache is idle and the scrubber off
  RowReads reads;
  reads.start(env, tb, row);
  tb.run(200);
  if (!env.chk.check(reads.cycles.empty(), "row %d was read with the cache idle and the scrubber off", row.row)) return false;
  uint64_t fatal_rise = 0;
  auto watch = tb.each_cycle;
  tb.each_cycle = [&, watch] {
    watch();
    if (!fatal_rise && env.top->irq_fatal_o) fatal_rise = env.cycle();
  };

  const unsigned interval = 4;
  tb.write(reg::kScrubInterval, interval);
  tb.write(reg::kControl, 1);
  if (!tb.until([&] { return env.containment_seen; }, patrol_cycles(env, interval) + 2000, "containment_o after a scrub pass"))
    return false;
  tb.run(20);
  if (!env.chk.check(!reads.cycles.empty(), "containment_o rose before any read of the flipped row")) return false;
  uint64_t read_cycle = reads.cycles.front();
  env.chk.info("the scrubber read the row at cycle %llu, containment_o rose at %llu", (unsigned long long)read_cycle,
               (unsigned long long)env.containment_cycle);
  env.chk.check(env.containment_cycle >= read_cycle && env.containment_cycle <= read_cycle + 4,
                "containment_o rose at cycle %llu, the scrubber read the row at %llu, limit 4 cycles",
                (unsigned long long)env.containment_cycle, (unsigned long long)read_cycle);
  env.chk.check(fatal_rise != 0 && fatal_rise <= read_cycle + 4, "irq_fatal_o rose at cycle %llu, the row was read at %llu",
                (unsigned long long)fatal_rise, (unsigned long long)read_cycle);
  env.model.lose_lines();

  tb.errs.expect(event(kClassFatal, kSrcTag, int(bank_of(env, line)), line, false));
  tb.check_errs("uncorrectable tag error found by the scrubber");
  syndrome_recorded(env, tb.read_errs(), "uncorrectable tag error found by the scrubber");
  uint32_t status = tb.read(reg::kStatus);
  env.chk.check((status & reg::kStatusFatal) && (status & reg::kStatusContainment), "STATUS 0x%08x lacks FATAL and CONTAINMENT",
                status);
  env.chk.check(tb.corr_rise.empty() && tb.uncorr_rise.empty(), "a fatal error raised irq_correctable_o or irq_uncorrectable_o");

  // The pass rewrote the way invalid, so neither the next patrol nor a read of the set finds an error.
  // The ports keep answering, with poisoned data.
  tb.run(patrol_cycles(env, interval) + 500);
  tb.write(reg::kControl, 0);
  reads.stop(tb);
  read_line(env, line, 0);
  write_line(env, line + env.build.sets(), kPorts - 1);
  if (!tb.settle()) return false;
  tb.check_errs("a patrol and two accesses to the set after the fatal error");
  env.chk.check(env.top->containment_o && env.top->irq_fatal_o, "containment_o %d irq_fatal_o %d before reset",
                env.top->containment_o, env.top->irq_fatal_o);
  return !env.chk.stop();
}

// HBM ERROR OF A HOST MEMORY READ

HDC_TEST(errlog_host_read_hbm_error) {
  UnitBench tb(env);
  const uint64_t page = 540;
  env.model.set_bias(page, false);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr);
  unsigned n = 0;
  for (unsigned resp : {unsigned(kSlvErr), unsigned(kDecErr)}) {
    const char* name = resp == kSlvErr ? "SLVERR" : "DECERR";
    uint64_t line = device_line(page, 12 + n++);
    uint64_t hbm_line = env.model.hbm_addr(line) >> kLineShift;
    env.hbm.error_reads[hbm_line] = resp;
    HmAccessPtr access = env.hm.read(line);
    if (!tb.settle()) return false;
    env.hbm.error_reads.erase(hbm_line);
    env.chk.check(access->done && access->cpl_poison && access->keep,
                  "host memory read of host-bias line 0x%llx answered %s by HBM: done %d poison %d keep %d",
                  (unsigned long long)line, name, access->done, access->cpl_poison, access->keep);

    tb.run(20);
    ErrRegs r = tb.read_errs();
    bool recorded = (r.last_info & kInfoValid) && ((r.last_info >> 24) & 3) == kClassPoison &&
                    ((r.last_info >> 16) & 15) == kSrcHostMem && r.last_addr == line << kLineShift;
    env.chk.check(recorded && r.counts[kClassPoison] == tb.errs.count(kClassPoison) + 1,
                  "HBM read answered %s for a host memory read of host-bias line 0x%llx is not logged: expected a "
                  "poisoned-input event of source HOSTMEM at address 0x%llx, found ERR_COUNT_POISON %u and last record 0x%08x at "
                  "0x%llx",
                  name, (unsigned long long)line, (unsigned long long)(line << kLineShift), r.counts[kClassPoison], r.last_info,
                  (unsigned long long)r.last_addr);
    tb.errs.expect(event(kClassPoison, kSrcHostMem, -1, line, true));
    tb.check_errs(resp == kSlvErr ? "host memory read, HBM answered SLVERR" : "host memory read, HBM answered DECERR");
  }
  env.chk.check(tb.corr_rise.empty() && tb.uncorr_rise.empty(), "a poisoned host memory read raised an error interrupt");
  return env.drain();
}

}  // namespace hdc
