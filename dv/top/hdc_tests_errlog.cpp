#include <algorithm>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

static uint64_t requests(Env& env, unsigned op) { return env.host.request_count[op]; }
static unsigned bank_of(Env& env, uint64_t line) { return unsigned(line & (env.build.banks - 1)); }

static ErrEvent event(unsigned cls, unsigned source, int unit, uint64_t line, bool has_line) {
  return ErrEvent{cls, source, unit, line, has_line};
}

// Cycle of the first HBM R beat with an error response or poison after from
static uint64_t hbm_error_beat(UnitBench& tb, uint64_t& seen) {
  Vhdc_top& top = *tb.env.top;
  if (!seen && top.hbm_rvalid_i && top.hbm_rready_o && (top.hbm_rresp_i >= 2 || top.hbm_ruser_i)) seen = tb.env.cycle();
  return seen;
}

// POISONED INPUTS, ONE SOURCE AT A TIME

HDC_TEST(errlog_poison_inputs) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  env.model.set_bias(500, true);
  env.model.set_bias(501, false);
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr);

  // Accelerator write with WUSER, one event for its one line
  uint64_t line = host_line(1000);
  unsigned port = kPorts - 1;
  write_line(env, line, port, 2, true, 1.0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcWlb, int(port), line, true));
  tb.check_errs("poisoned accelerator write");

  // Poisoned H2D data of a read miss
  line = host_line(1001);
  env.host.poison_fills.insert(line);
  MemLine m = env.host.read(line);
  env.host.write(line, m.data, true);
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcRxPool, int(bank_of(env, line)), line, false));
  tb.check_errs("poisoned H2D data");

  // HBM read with RUSER set and OKAY
  line = device_line(500, 3);
  MemLine h = env.hbm.read(env.model.hbm_addr(line));
  h.poison = true;
  env.hbm.put(env.model.hbm_addr(line), h);
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcHbm, int(bank_of(env, line)), line, false));
  tb.check_errs("poisoned HBM read");

  // Host memory port write with poison, to a device-bias and a host-bias line
  line = device_line(500, 9);
  env.hm.write(line, random_line(env), kFullMask, true);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcHost, -1, line, true));
  tb.check_errs("poisoned host memory write, device bias");
  line = device_line(501, 10);
  env.hm.write(line, random_line(env), 0xff, true);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcHost, -1, line, true));
  tb.check_errs("poisoned host memory write, host bias");

  env.chk.check(tb.corr_rise.empty() && tb.uncorr_rise.empty(), "poisoned inputs raised an error interrupt");
  return env.drain();
}

// UNCORRECTABLE ERRORS OF HBM RESPONSES

HDC_TEST(errlog_hbm_errors) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  env.model.set_bias(510, true);
  env.model.set_bias(511, false);
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrUncorr);

  // A fill answered SLVERR reaches the bank as poison: a poisoned input of source HBM, and no interrupt
  uint64_t line = device_line(510, 5), beat = 0;
  env.hbm.error_reads[env.model.hbm_addr(line) >> kLineShift] = kSlvErr;
  env.model.poison_line(line);
  tb.each_cycle = [&] { hbm_error_beat(tb, beat); };
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcHbm, int(bank_of(env, line)), line, false));
  tb.check_errs("HBM fill answered SLVERR");
  env.chk.check(beat && tb.uncorr_rise.empty(), "irq_uncorrectable_o rose for a fill answered SLVERR");
  env.hbm.error_reads.clear();
  env.model.forget(line);

  // A device-bias victim write answered SLVERR, by the flush of a range
  line = device_line(510, 20);
  write_line(env, line, 1);
  if (!tb.settle()) return false;
  env.hbm.error_writes[env.model.hbm_addr(line) >> kLineShift] = kSlvErr;
  if (!tb.maint(0, line << kLineShift, 64) || !tb.wait_maint()) return false;
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassUncorr, kSrcVictim, -1, line, false));
  tb.check_errs("victim write answered SLVERR");
  env.model.forget(line);

  // A host memory write answered SLVERR completes with the error bit
  line = device_line(511, 7);
  env.hbm.error_writes[env.model.hbm_addr(line) >> kLineShift] = kDecErr;
  HmAccessPtr write = env.hm.write(line, random_line(env), kFullMask, false);
  if (!tb.settle()) return false;
  env.chk.check(write->done && write->error, "a host memory write answered DECERR by HBM completed without the error bit");
  tb.errs.expect(event(kClassUncorr, kSrcHostMem, -1, line, true));
  tb.check_errs("host memory write answered DECERR");
  env.model.forget(line);
  env.hbm.error_writes.clear();
  tb.each_cycle = nullptr;
  return env.drain();
}

// DATA ARRAY ERRORS, THE LOG ALONGSIDE THE DATA

static bool data_error_logged(Env& env, UnitBench& tb, bool dirty, unsigned bits) {
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr);
  uint64_t line = host_line(1200 + 3);
  if (dirty)
    write_line(env, line, 0);
  else
    read_line(env, line, 0);
  if (!tb.settle()) return false;
  if (!flip_rows(env, data_rams(env), bits)) return false;
  if (bits == 2 && dirty) env.model.poison_line(line);
  uint64_t fetches = requests(env, kRdShared) + requests(env, kRdOwn);
  AxiTxnPtr t = read_line(env, line, kPorts - 1);
  if (!tb.settle()) return false;
  unsigned cls = bits == 1 ? kClassCorr : kClassUncorr;
  tb.errs.expect(event(cls, kSrcData, int(bank_of(env, line)), line, true));
  tb.check_errs(bits == 1 ? "single-bit data error" : dirty ? "uncorrectable error, dirty line" : "uncorrectable error, clean line");
  ErrRegs r = tb.read_errs();
  env.chk.check((r.last_info & 0xff) != 0, "data error recorded with syndrome 0");
  const std::vector<uint64_t>& rise = bits == 1 ? tb.corr_rise : tb.uncorr_rise;
  env.chk.check(!rise.empty() && t->t_first && rise.front() <= t->t_first + 20,
                "the error interrupt rose at %llu, the read's first beat was at %llu",
                (unsigned long long)(rise.empty() ? 0 : rise.front()), (unsigned long long)t->t_first);
  uint64_t refetched = requests(env, kRdShared) + requests(env, kRdOwn) - fetches;
  if (bits == 2)
    env.chk.check(refetched == (dirty ? 0u : 1u), "the %s line was fetched %llu times after the error", dirty ? "dirty" : "clean",
                  (unsigned long long)refetched);
  return env.drain();
}

HDC_TEST(errlog_data_single) {
  UnitBench tb(env);
  return data_error_logged(env, tb, false, 1);
}

HDC_TEST(errlog_data_uncorrectable_clean) {
  UnitBench tb(env);
  return data_error_logged(env, tb, false, 2);
}

HDC_TEST(errlog_data_uncorrectable_dirty) {
  UnitBench tb(env);
  return data_error_logged(env, tb, true, 2);
}

HDC_TEST(errlog_tag_single) {
  UnitBench tb(env);
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr);
  uint64_t line = host_line(1300);
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  if (!flip_rows(env, tag_rams(env), 1)) return false;
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassCorr, kSrcTag, int(bank_of(env, line)), line, true));
  tb.check_errs("single-bit tag error");
  env.chk.check(tb.irq_corr, "irq_correctable_o low with ERR_STATUS.CORR and its enable set");
  tb.write(kErrStatus, kErrCorr);
  tb.run(2);
  env.chk.check(!tb.irq_corr, "irq_correctable_o stays high after ERR_STATUS.CORR was cleared");
  env.chk.check(!env.containment_seen, "a single-bit tag error raised containment");
  return env.drain();
}

// FATAL ERRORS

HDC_TEST(errlog_fatal) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, 0xf);

  // A poisoned bias table read
  const uint64_t page = 640;
  uint64_t table_line = (kBiasTableBase + 8 * (page / 64)) & ~uint64_t(63);
  env.hbm.poison_reads.insert(table_line >> kLineShift);
  read_line(env, device_line(page, 1), 0);
  if (!tb.settle()) return false;
  env.chk.check(env.containment_seen, "a poisoned bias table read did not raise containment_o");
  env.model.lose_lines();
  env.host.containment = true;
  tb.errs.expect(event(kClassFatal, kSrcBiasHbm, -1, 0, false));
  tb.check_errs("poisoned bias table read");
  env.chk.check(tb.corr_rise.empty() && tb.uncorr_rise.empty(), "a fatal error raised a log interrupt");

  // An uncorrectable tag error is logged too
  read_line(env, host_line(1400), 0);
  if (!tb.settle()) return false;
  if (!flip_rows(env, tag_rams(env), 2)) return false;
  read_line(env, host_line(1400), 0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassFatal, kSrcTag, int(bank_of(env, host_line(1400))), host_line(1400), true));
  tb.check_errs("uncorrectable tag error");
  uint32_t status = env.apb_read(reg::kStatus);
  env.chk.check((status & reg::kStatusFatal) && (status & reg::kStatusContainment), "STATUS 0x%08x lacks FATAL and CONTAINMENT",
                status);
  return true;
}

HDC_TEST(errlog_bias_table_write_failed) {
  UnitBench tb(env);
  const uint64_t page = 700;
  env.model.set_bias(page, false);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  uint64_t table_line = (kBiasTableBase + 8 * (page / 64)) & ~uint64_t(63);
  env.hbm.error_writes[table_line >> kLineShift] = kSlvErr;
  if (!tb.push_flip(page_addr(page), true) || !tb.wait_flips()) return false;
  if (!tb.settle()) return false;
  env.chk.check(env.containment_seen, "a failed bias table write did not raise containment_o");
  tb.errs.expect(event(kClassFatal, kSrcBiasHbm, -1, 0, false));
  tb.check_errs("bias table write answered SLVERR");
  return true;
}

// TWO SOURCES IN ONE CYCLE

HDC_TEST(errlog_two_sources) {
  UnitBench tb(env);
  env.model.set_bias(520, true);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  for (unsigned n = 0; n < 8; n++) {
    write_line(env, host_line(1500 + n), 0, 1);
    write_line(env, host_line(1600 + n), 1, 1);
  }
  if (!tb.settle()) return false;

  // Pairs of one-line poisoned writes on two ports, presented together, then
  // a poisoned accelerator write beside a poisoned host memory write
  for (auto& p : env.ports) p->knobs.w_before_aw = true;
  for (unsigned n = 0; n < 8; n++) {
    env.write(0, 2, host_line(1500 + n) << kLineShift, line_beats(), max_size(), kIncr, 1.0, true);
    env.write(1, 2, host_line(1600 + n) << kLineShift, line_beats(), max_size(), kIncr, 1.0, true);
    if (!tb.settle()) return false;
    tb.errs.expect(event(kClassPoison, kSrcWlb, 0, host_line(1500 + n), true));
    tb.errs.expect(event(kClassPoison, kSrcWlb, 1, host_line(1600 + n), true));
  }
  env.write(0, 3, device_line(520, 1) << kLineShift, line_beats(), max_size(), kIncr, 1.0, true);
  env.hm.write(device_line(520, 40), random_line(env), kFullMask, true);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcWlb, 0, device_line(520, 1), true));
  tb.errs.expect(event(kClassPoison, kSrcHost, -1, device_line(520, 40), true));
  tb.check_errs("poisoned writes in pairs", false);
  return env.drain();
}

// COUNTER SATURATION

// Poisoned 16-line bursts on every port, until the poison count passes 0xFFFF
HDC_TEST(errlog_saturation) {
  UnitBench tb(env);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  unsigned beats = 16 * (line_beats() + 1) - 1;
  uint64_t base = host_line(0x4000);
  for (unsigned n = 0; n < 64; n++) write_line(env, base + n, n % kPorts);
  if (!tb.settle()) return false;
  uint64_t events = 0;
  const uint64_t target = 0x10000 + 40;
  while (events < target && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts && events < target; p++) {
      if (env.ports[p]->writes_in_flight() > 6) continue;
      uint64_t first = base + 16 * ((events / 16) % 4);
      env.write(p, unsigned(events % 16), first << kLineShift, beats, max_size(), kIncr, 1.0, true);
      events += 16;
    }
    tb.run(4);
  }
  if (!tb.settle(2000000)) return false;
  tb.run(20);
  uint32_t count = tb.read(kErrCountPoison);
  env.chk.check(count == 0xffff, "ERR_COUNT_POISON reads 0x%x after %llu events, expected 0xffff", count,
                (unsigned long long)events);
  env.chk.check(tb.read(kErrCountCorr) == 0 && tb.read(kErrCountUncorr) == 0 && tb.read(kErrCountFatal) == 0,
                "another counter moved under poisoned writes");
  tb.write(kErrCountPoison, 0x5a5a);
  env.chk.check(tb.read(kErrCountPoison) == 0, "a write of 0x5a5a did not clear ERR_COUNT_POISON");
  env.write(0, 1, base << kLineShift, line_beats(), max_size(), kIncr, 1.0, true);
  if (!tb.settle()) return false;
  tb.run(20);
  env.chk.check(tb.read(kErrCountPoison) == 1, "ERR_COUNT_POISON reads %u after one event", tb.read(kErrCountPoison));
  return env.drain();
}

// W1C STATUS AND RECORDS, COUNTERS CLEARED BY A WRITE

HDC_TEST(errlog_clear) {
  UnitBench tb(env);
  env.model.set_bias(530, true);
  env.host.knobs.latency = 60;
  if (!env.start()) return false;
  tb.write(kErrIrqEnable, kErrCorr | kErrUncorr);
  env.chk.check(tb.read(kErrIrqEnable) == (kErrCorr | kErrUncorr), "ERR_IRQ_ENABLE does not read back");

  uint64_t a = host_line(1700), b = device_line(530, 2);
  write_line(env, a, 0, 1, true, 1.0);
  if (!tb.settle()) return false;
  env.hbm.error_writes[env.model.hbm_addr(b) >> kLineShift] = kDecErr;
  HmAccessPtr failed = env.hm.write(b, random_line(env), kFullMask, false);
  if (!tb.settle()) return false;
  env.chk.check(failed->done && failed->error, "a host memory write answered DECERR by HBM completed without the error bit");
  env.hbm.error_writes.clear();
  tb.errs.expect(event(kClassPoison, kSrcWlb, 0, a, true));
  tb.errs.expect(event(kClassUncorr, kSrcHostMem, -1, b, true));
  tb.check_errs("a poisoned write and a failed host memory write");
  env.chk.check(tb.irq_uncorr && !tb.irq_corr, "irq_uncorrectable_o %d irq_correctable_o %d after an uncorrectable error",
                tb.irq_uncorr, tb.irq_corr);

  // W1C of one status bit leaves the others
  tb.write(kErrStatus, kErrPoison);
  tb.errs.cleared_status(kErrPoison);
  tb.check_errs("POISON cleared");
  tb.write(kErrStatus, kErrUncorr);
  tb.errs.cleared_status(kErrUncorr);
  tb.run(2);
  env.chk.check(!tb.irq_uncorr, "irq_uncorrectable_o stays high after ERR_STATUS.UNCORR was cleared");

  // VALID of a record is W1C and takes OVERFLOW with it, then the next event writes the first record again
  tb.write(kErrFirstInfo, kInfoValid);
  tb.write(kErrLastInfo, kInfoValid);
  tb.errs.cleared_records();
  tb.check_errs("records cleared");
  uint64_t c = host_line(1701);
  write_line(env, c, 1, 1, true, 1.0);
  if (!tb.settle()) return false;
  tb.errs.expect(event(kClassPoison, kSrcWlb, 1, c, true));
  tb.check_errs("one event after the records were cleared");

  // A write of any value clears a counter
  for (unsigned k = 0; k < 4; k++) tb.write(kErrCountCorr + 4 * k, 0xffffffffu);
  tb.errs.cleared_counts();
  tb.check_errs("counters cleared");

  // Read-only address registers refuse writes
  bool error = false;
  env.apb.access(true, kErrFirstAddrLo, 0x1234, [&](uint32_t, bool err) { error = err; });
  tb.until([&] { return env.apb.idle(); }, 100, "an APB write");
  env.chk.check(error, "a write of ERR_FIRST_ADDR_LO did not answer PSLVERR");
  env.hbm.error_reads.clear();
  env.model.forget(b);
  return env.drain();
}

// CONTAINMENT FROM THE READ OF THE FLIPPED TAG ROW

// Every tag row of every bank holds two flipped bits and every row is watched.
// The first watched read after that is the access that finds the error, and
// containment_o must follow within 4 cycles.
HDC_TEST(tag_uncorrectable_containment_time) {
  UnitBench tb(env);
  if (!env.start()) return false;
  uint64_t line = host_line(21);
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  std::vector<int> rams = tag_rams(env);
  if (!flip_rows(env, rams, 2)) return false;
  tb.run(4);
  hdc_ram_watch_clear();
  for (int ram : rams) env.chk.check(hdc_ram_watch(hdc_ram_path(ram), -1) == 0, "watch refused for %s", hdc_ram_path(ram));
  uint64_t reported = hdc_ram_reads_reported();
  uint64_t read_cycle = 0;
  tb.each_cycle = [&] {
    if (!read_cycle && hdc_ram_watch_hits()) read_cycle = env.cycle();
  };
  read_line(env, line, 0);
  if (!tb.settle()) return false;
  tb.each_cycle = nullptr;
  if (!env.chk.check(hdc_ram_reads_reported() > reported, "the RAM models report no reads to the hook, so the tag row read cannot be timed"))
    return false;
  env.chk.check(read_cycle != 0, "no read of a tag row was reported for the access");
  env.chk.check(env.containment_seen, "an uncorrectable tag error did not raise containment_o");
  if (read_cycle && env.containment_seen)
    env.chk.check(env.containment_cycle >= read_cycle && env.containment_cycle <= read_cycle + 4,
                  "containment_o rose at cycle %llu, the tag row was read at %llu, limit 4 cycles",
                  (unsigned long long)env.containment_cycle, (unsigned long long)read_cycle);
  hdc_ram_watch_clear();
  return true;
}

}  // namespace hdc
