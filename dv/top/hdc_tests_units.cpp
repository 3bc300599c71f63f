#include "hdc_tests_units.h"

namespace hdc {

UnitBench::UnitBench(Env& e) : env(e), flips(e.chk, e.model, e.host, e.hbm, e.hm), errs(e.chk) { flips.attach(); }

// CLOCK

void UnitBench::tick() {
  env.step();
  Vhdc_top& top = *env.top;

  // The pins hold what the next edge samples, so a handshake seen here is one
  // cycle ahead, which only widens the window in which keep is free.
  if (top.hbm_awvalid_o && top.hbm_awready_i && ((top.hbm_awid_o >> 8) & 3) == 2) {
    if (!table_aw_cycle) table_aw_cycle = env.cycle();
    flips.table_aw_presented();
  }
  irq_done = top.irq_done_o;
  irq_corr = top.irq_correctable_o;
  irq_uncorr = top.irq_uncorrectable_o;
  if (irq_done && !last_done_) done_rise.push_back(env.cycle());
  if (irq_corr && !last_corr_) corr_rise.push_back(env.cycle());
  if (irq_uncorr && !last_uncorr_) uncorr_rise.push_back(env.cycle());
  last_done_ = irq_done;
  last_corr_ = irq_corr;
  last_uncorr_ = irq_uncorr;
  if (each_cycle) each_cycle();
}

void UnitBench::run(uint64_t n) {
  for (uint64_t i = 0; i < n && !env.chk.stop(); i++) tick();
}

bool UnitBench::until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = env.cycle() + limit;
  while (!done()) {
    if (env.chk.stop()) return false;
    if (env.cycle() >= end || env.cycle() >= env.opt.max_cycles) {
      env.chk.error("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
      if (!describing_) describe();
      return false;
    }
    tick();
  }
  return true;
}

void UnitBench::describe() {
  describing_ = true;
  bool settled = env.apb.idle();
  if (settled) {
    env.chk.info("FLIP_STATUS 0x%08x MAINT_STATUS 0x%08x ERR_STATUS 0x%08x, counts %u %u %u %u", read(unit_reg::kFlipStatus),
                 read(unit_reg::kMaintStatus), read(unit_reg::kErrStatus), read(unit_reg::kErrCountCorr),
                 read(unit_reg::kErrCountUncorr), read(unit_reg::kErrCountFatal), read(unit_reg::kErrCountPoison));
  }
  const auto& n = env.host.request_count;
  env.chk.info("host requests: RdShared %llu RdOwn %llu RdCurr %llu RdOwnNoData %llu CleanEvict %llu DirtyEvict %llu, HBM %llu reads "
               "%llu writes, %llu table writes, %zu flips open",
               (unsigned long long)n[0], (unsigned long long)n[1], (unsigned long long)n[2], (unsigned long long)n[3],
               (unsigned long long)n[4], (unsigned long long)n[5], (unsigned long long)env.hbm.reads,
               (unsigned long long)env.hbm.writes, (unsigned long long)flips.table_writes, flips.open());
  describing_ = false;
}

bool UnitBench::settle(uint64_t limit) {
  return until(
      [&] {
        for (auto& p : env.ports)
          if (!p->idle()) return false;
        return env.hm.idle() && env.host.quiet() && env.hbm.in_flight() == 0 && env.apb.idle();
      },
      limit, "every port to go idle");
}

// REGISTERS

uint32_t UnitBench::read(uint32_t addr, bool* error) {
  uint32_t value = 0;
  bool done = false, slverr = false;
  env.apb.access(false, addr, 0, [&](uint32_t data, bool err) {
    value = data;
    slverr = err;
    done = true;
  });
  until([&] { return done; }, 5000, "an APB read");
  if (error)
    *error = slverr;
  else
    env.chk.check(!slverr, "APB read of 0x%03x answered PSLVERR", addr);
  return value;
}

bool UnitBench::write(uint32_t addr, uint32_t data) {
  bool done = false, slverr = false;
  env.apb.access(true, addr, data, [&](uint32_t, bool err) {
    slverr = err;
    done = true;
  });
  until([&] { return done; }, 5000, "an APB write");
  return done && !slverr;
}

void UnitBench::write_addr(uint32_t lo, uint64_t addr) {
  env.chk.check(write(lo, uint32_t(addr)), "APB write of 0x%03x answered PSLVERR", lo);
  env.chk.check(write(lo + 4, uint32_t(addr >> 32) & 0xffff), "APB write of 0x%03x answered PSLVERR", lo + 4);
}

// FLIPS

bool UnitBench::push_flip(uint64_t addr, bool to_device) {
  write_addr(unit_reg::kFlipAddrLo, addr);
  bool taken = write(unit_reg::kFlipCmd, to_device ? unit_reg::kFlipToDevice : 0);
  if (taken) flips.pushed(addr, to_device);
  return taken;
}

uint32_t UnitBench::flip_status() {
  uint32_t status = read(unit_reg::kFlipStatus);
  flips.finished(status >> unit_reg::kFlipCountShift);
  unsigned level = status & unit_reg::kFlipLevelMask;
  env.chk.check(level == flips.open() || (level == 8 && flips.open() == 8),
                "FLIP_STATUS 0x%08x: LEVEL %u with %zu flips pushed and not reported done", status, level, flips.open());
  env.chk.check(((status & unit_reg::kFlipFull) != 0) == (level >= 8), "FLIP_STATUS 0x%08x: FULL does not match LEVEL %u", status,
                level);
  env.chk.check(!(status & unit_reg::kFlipBusy) || level > 0, "FLIP_STATUS 0x%08x: BUSY with no flip queued", status);
  return status;
}

bool UnitBench::wait_flips(uint64_t limit) {
  uint64_t end = env.cycle() + limit;
  while (flips.open() && !env.chk.stop()) {
    if (env.cycle() >= end) {
      env.chk.error("timed out after %llu cycles waiting for %zu flips to finish", (unsigned long long)limit, flips.open());
      describe();
      return false;
    }
    flip_status();
    run(8);
  }
  return !env.chk.stop();
}

// MAINTENANCE

bool UnitBench::maint(uint32_t cmd, uint64_t base, uint64_t size) {
  write_addr(unit_reg::kMaintBaseLo, base);
  write_addr(unit_reg::kMaintSizeLo, size);
  return write(unit_reg::kMaintCmd, cmd);
}

bool UnitBench::wait_maint(uint64_t limit) {
  uint32_t status = 0;
  return until(
      [&] {
        status = read(unit_reg::kMaintStatus);
        return !(status & unit_reg::kMaintBusy) || env.chk.stop();
      },
      limit, "MAINT_STATUS.BUSY to fall") &&
         env.chk.check(status & unit_reg::kMaintDone, "MAINT_STATUS 0x%08x: BUSY fell without DONE", status);
}

// ERROR LOG

ErrRegs UnitBench::read_errs() {
  ErrRegs r;
  r.status = read(unit_reg::kErrStatus);
  for (unsigned c = 0; c < 4; c++) r.counts[c] = read(unit_reg::kErrCountCorr + 4 * c);
  r.first_info = read(unit_reg::kErrFirstInfo);
  r.first_addr = read(unit_reg::kErrFirstAddrLo) | uint64_t(read(unit_reg::kErrFirstAddrHi) & 0xffff) << 32;
  r.last_info = read(unit_reg::kErrLastInfo);
  r.last_addr = read(unit_reg::kErrLastAddrLo) | uint64_t(read(unit_reg::kErrLastAddrHi) & 0xffff) << 32;
  return r;
}

bool UnitBench::check_errs(const char* when, bool exact_last) {
  run(20);  // an event is logged within 16 cycles of its access
  return errs.check(read_errs(), when, exact_last);
}

void UnitBench::clear_errs() {
  write(unit_reg::kErrStatus, 0xf);
  for (unsigned c = 0; c < 4; c++) write(unit_reg::kErrCountCorr + 4 * c, 0);
  write(unit_reg::kErrFirstInfo, unit_reg::kInfoValid);
  write(unit_reg::kErrLastInfo, unit_reg::kInfoValid);
  errs.cleared_counts();
  errs.cleared_records();
  errs.cleared_status(0xf);
}

// STIMULUS

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port, unsigned id, bool full, double poison) {
  return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, poison, full);
}

Line random_line(Env& env) {
  Line l;
  for (auto& w : l.w) w = env.rng.next();
  return l;
}

// RAM ERRORS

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

std::vector<int> tag_rams(Env& env) { return find_rams(env, true); }
std::vector<int> data_rams(Env& env) { return find_rams(env, false); }

// Bits 0 and 16 of a row share a code word whether the row keeps each word
// whole or interleaves words bit by bit.
bool flip_rows(Env& env, const std::vector<int>& rams, unsigned bits) {
  if (rams.empty()) return false;
  for (int ram : rams) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++) {
      env.chk.check(hdc_ram_flip_request(path.c_str(), row, 0) == 0, "flip request refused for %s", path.c_str());
      if (bits > 1) hdc_ram_flip_request(path.c_str(), row, 16);
    }
  }
  env.step();
  return true;
}

}  // namespace hdc
