#include <algorithm>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

// DRAIN WITH SLOW OPERATIONS ON OTHER PAGES

// A device read miss and a partial line write, each on a page of its own, wait
// for fills that HBM returns only after kSlowLatency cycles, and both were
// issued before Hold. A flip of an idle page to host bias runs meanwhile. Its
// drain has nothing of its page to wait for, so the flip ends long before the
// slow fills return.
HDC_TEST(flip_drain_other_page) {
  UnitBench tb(env);
  const uint64_t flipped = 160, read_page = 150, write_page = 151;
  const unsigned kSlowLatency = 1500;
  env.model.set_bias(flipped, true);
  env.model.set_bias(read_page, true);
  env.model.set_bias(write_page, true);
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  env.hbm.knobs.read_latency = 60;
  env.hbm.knobs.write_latency = 40;
  env.hbm.knobs.jitter = 20;
  if (!env.start()) return false;
  tb.write(kDoneIrqEnable, kDoneIrqFlip);

  // Bound on the flip to host bias, from its steps. Hold settles in a few
  // cycles and Drain finds nothing. Flush looks up the 64 lines of the page,
  // which hold nothing, and Switch reads the table word and writes it back
  // through HBM. Fixed costs of the steps (register paths, bias cache, pipeline
  // depth) are given 256 cycles, and each line of the flush 4.
  const unsigned kFixedCycles = 256, kFlushCyclesPerLine = 4;
  const uint64_t bound = kFixedCycles + 64 * kFlushCyclesPerLine + (env.hbm.knobs.read_latency + env.hbm.knobs.jitter) +
                         (env.hbm.knobs.write_latency + env.hbm.knobs.jitter);
  env.chk.check(2 * bound < kSlowLatency, "flip bound %llu cycles is not well below the slow latency %u",
                (unsigned long long)bound, kSlowLatency);

  // Bias entries of both slow pages in the bias cache, so only the fills are slow
  read_line(env, device_line(read_page, 0), 0, 0);
  read_line(env, device_line(write_page, 0), 1, 0);
  if (!tb.settle()) return false;

  const uint64_t read_target = device_line(read_page, 5), write_target = device_line(write_page, 9);
  bool read_fill = false, write_fill = false;
  auto seen = env.hbm.on_read;
  env.hbm.on_read = [&, seen](unsigned id, uint64_t addr) {
    if (seen) seen(id, addr);
    if (((id >> 8) & 3) != 0) return;
    read_fill |= addr == env.model.hbm_addr(read_target);
    write_fill |= addr == env.model.hbm_addr(write_target);
  };
  env.hbm.knobs.read_latency = kSlowLatency;
  env.hbm.knobs.jitter = 0;
  AxiTxnPtr read = read_line(env, read_target, 0, 2);
  AxiTxnPtr write = write_line(env, write_target, 1, 3, false);
  bool fills = tb.until([&] { return read_fill && write_fill; }, 400, "HBM fills of the slow read and the partial write");
  env.hbm.on_read = seen;
  env.hbm.knobs.read_latency = 60;
  env.hbm.knobs.jitter = 20;
  if (!fills) return false;
  uint64_t slow_start = env.cycle();

  tb.write(kFlipStatus, kFlipDone);
  size_t rises = tb.done_rise.size();
  if (!env.chk.check(tb.push_flip(page_addr(flipped), false), "FLIP_CMD for page %llu answered PSLVERR",
                     (unsigned long long)flipped))
    return false;
  uint64_t pushed = env.cycle();
  if (!tb.until([&] { return tb.done_rise.size() > rises; }, 4 * kSlowLatency, "irq_done_o after the flip")) return false;
  uint64_t took = tb.done_rise.back() - pushed;
  env.chk.check(took <= bound, "flip of an idle page took %llu cycles with slow operations on other pages, bound %llu",
                (unsigned long long)took, (unsigned long long)bound);
  env.chk.check(!read->done && !write->done,
                "the slow operations finished before the flip (read %s, write %s), so the test shows nothing",
                read->done ? "done" : "open", write->done ? "done" : "open");
  env.chk.check(tb.done_rise.back() - slow_start < kSlowLatency,
                "the flip ended %llu cycles after the slow fills were requested, not before they returned",
                (unsigned long long)(tb.done_rise.back() - slow_start));
  if (!tb.wait_flips()) return false;
  env.chk.check(!env.model.device_bias(device_line(flipped, 0)), "page %llu is not host bias after its flip",
                (unsigned long long)flipped);
  env.print_figure("flip of an idle page beside slow operations on other pages", double(took), "cycles", "reported");

  // The slow operations finish with the data of the reference model
  if (!tb.settle()) return false;
  env.chk.check(read->done && write->done, "the slow read or write never finished");
  env.chk.check(read->t_done - read->t_addr >= kSlowLatency, "the slow read took %llu cycles, less than its fill",
                (unsigned long long)(read->t_done - read->t_addr));
  for (unsigned n = 0; n < 16; n += 3) {
    read_line(env, device_line(read_page, 5 + n % 8), n % kPorts);
    read_line(env, device_line(write_page, 9 + n % 8), (n + 1) % kPorts);
    read_line(env, device_line(flipped, n), (n + 2) % kPorts);
  }
  if (!tb.settle()) return false;
  return env.drain();
}

}  // namespace hdc
