#include <cstdio>
#include <deque>

#include "bank_env.h"

using namespace bank_tb;

// SELF-SNOOP ORDER IN THE REFERENCE MODEL
// The bank's reference model alone, without the design: port requests of one
// line parked ahead of a self-snoop write, and the values each read may then
// return. Every case is checked for the outcomes it must accept and for those
// it must reject.

namespace {

struct ModelBench {
  hdc::Checker chk;
  Geometry geo;
  BankModel model;
  std::deque<Op> ops;
  hdc::Rng rng{7};
  uint64_t cycle = 100;
  uint64_t seq = 1;
  uint64_t line;

  ModelBench() : model(chk, geo, 11), line(geo.devmem_base_line() + 8 * 40 + 1) {
    chk.quiet = true;
    model.set_bias(line >> 6, true);
  }

  Op& read() {
    ops.emplace_back();
    Op& op = ops.back();
    op.seq = seq++;
    op.addr = line;
    op.slot = unsigned(op.seq);
    model.accept(op, cycle++);
    return op;
  }

  Op& write(bool full) {
    ops.emplace_back();
    Op& op = ops.back();
    op.seq = seq++;
    op.addr = line;
    op.write = true;
    op.partial = !full;
    op.wdata = rng.line();
    op.mask = full ? hdc::kFullMask : LineMask(0x00ff00ff00ff00ffull);
    model.accept(op, cycle++);
    return op;
  }

  // A self-snoop write accepted now over base, leaving a fresh full line
  LineValue self_snoop(const LineValue& base, bool passes_reads, bool* fits = nullptr) {
    uint64_t accepted = cycle++;
    LineValue written;
    written.data = rng.line();
    model.write_back(line, written.data, false);
    bool ok = model.order_self_snoop_write(line, accepted, base, written,
                                           [&](const Op& op) { return passes_reads && !op.write; });
    if (fits) *fits = ok;
    return written;
  }

  // Completes a read with a value and reports whether the model took it
  bool complete(Op& op, const LineValue& value) {
    unsigned before = chk.errors;
    model.complete(op, value.data, value.poison, cycle++, false);
    return chk.errors == before;
  }
  void complete_write(Op& op) { model.complete(op, Line(), false, cycle++, false); }
};

}  // namespace

bool test_model_order(Env& env) {
  unsigned cases = 0;
  auto expect = [&](bool cond, const char* what) {
    cases++;
    env.chk.check(cond, "model order: %s", what);
  };

  // A parked read that cannot have been performed sees the write
  {
    ModelBench bench;
    Op& parked = bench.read();
    LineValue old = parked.expect;
    LineValue written = bench.self_snoop(old, true);
    expect(parked.choices.empty() && parked.expect.data == written.data, "a passed read expects the host write");
    expect(!bench.complete(parked, old), "a passed read returning the old line is rejected");
  }
  {
    ModelBench bench;
    Op& parked = bench.read();
    LineValue written = bench.self_snoop(parked.expect, true);
    expect(bench.complete(parked, written), "a passed read returning the host write is taken");
  }

  // A read that may have been performed takes either side, and its neighbours follow it
  {
    ModelBench bench;
    Op& first = bench.read();
    Op& second = bench.read();
    LineValue old = first.expect;
    LineValue written = bench.self_snoop(old, false);
    expect(first.choices.size() == 2 && second.choices.size() == 2, "reads that may have been passed keep both sides");
    expect(bench.complete(first, written), "an older read returning the host write is taken");
    expect(second.choices.empty() && second.expect.data == written.data, "a younger read then expects the host write");
    expect(!bench.complete(second, old), "the younger read returning the old line is rejected");
  }
  {
    ModelBench bench;
    Op& first = bench.read();
    Op& second = bench.read();
    LineValue old = first.expect;
    LineValue written = bench.self_snoop(old, false);
    Op& third = bench.read();
    expect(third.choices.empty() && third.expect.data == written.data,
           "a read accepted after the self-snoop expects the host write");
    expect(bench.complete(first, old), "an older read returning the old line is taken");
    expect(bench.complete(second, written), "a younger read returning the host write is then taken");
    expect(!bench.complete(third, old), "a read accepted after the self-snoop returning the old line is rejected");
  }

  // A parked write after a passed read is replayed over the host write
  {
    ModelBench bench;
    Op& parked = bench.read();
    Op& write = bench.write(false);
    Op& behind = bench.read();
    LineValue written = bench.self_snoop(parked.prior, true);
    LineValue merged = written;
    hdc::merge(merged.data, write.wdata, write.mask);
    expect(write.prior.data == written.data && behind.expect.data == merged.data,
           "a parked write is performed over the host write");
    bench.complete(parked, written);
    bench.complete_write(write);
    expect(bench.complete(behind, merged), "the read behind the parked write returns both writes");
  }

  // A write performed before the self-snoop stays ahead of it
  {
    ModelBench bench;
    Op& write = bench.write(true);
    Op& read = bench.read();
    LineValue performed = write.expect;
    LineValue written = bench.self_snoop(performed, false);
    expect(read.choices.size() == 2 && read.choices.front().second.data == performed.data,
           "a read behind a performed write takes the write or the host write");
    bench.complete_write(write);
    expect(bench.complete(read, written), "the read behind a performed write returns the host write");
  }

  // A merged line that no order gives is reported
  {
    ModelBench bench;
    bench.write(true);
    bench.read();
    LineValue stray;
    stray.data = bench.rng.line();
    bool fits = true;
    bench.self_snoop(stray, false, &fits);
    expect(!fits, "a self-snoop over a line that no order gives is reported");
  }

  // Two self-snoop writes in one run: each read returns one of three lines, in line order
  {
    ModelBench bench;
    Op& first = bench.read();
    Op& second = bench.read();
    LineValue old = first.expect;
    LineValue one = bench.self_snoop(old, false);
    LineValue two = bench.self_snoop(one, false);
    expect(first.choices.size() == 3, "a read passed by two self-snoops keeps three values");
    expect(bench.model.self_snoop_read_fits(bench.line, bench.cycle, two), "a self-snoop read after both fits");
    expect(!bench.model.self_snoop_read_fits(bench.line, bench.cycle, old), "a self-snoop read of the old line does not");
    expect(bench.complete(first, one), "an older read between the self-snoops is taken");
    expect(second.choices.size() == 2 && second.choices.front().second.data == one.data,
           "the younger read is left the two later values");
    expect(!bench.complete(second, old), "the younger read returning the old line is rejected");
  }

  env.chk.info("%u checks of the model's self-snoop order", cases);
  printf("FIGURE bank model-order checks %u\n", cases);
  return env.chk.errors == 0;
}

// SELF-SNOOP WRITE ORDER POINT AFTER A WRITE COMPLETES
// A self-snoop write leaves a point (the write it follows and the value it
// left) that the next self-snoop of the line is ordered after. Once a write
// behind the point completes, the priors of the requests still pending hold
// the point's value and that write, so the next self-snoop is checked against
// the head of the line instead. When the write the point follows completes,
// the point moves to the head.
bool test_model_point(Env& env) {
  unsigned cases = 0;
  auto expect = [&](bool cond, const char* what) {
    cases++;
    env.chk.check(cond, "model point: %s", what);
  };

  // A write passed by the first self-snoop completes, with a younger write still pending
  for (unsigned stale = 0; stale < 2; stale++) {
    ModelBench bench;
    Op& first = bench.write(false);
    LineValue old = first.prior;
    LineValue one = bench.self_snoop(old, false);
    expect(first.prior.data == one.data, "a parked write is performed over the self-snoop write");
    Op& second = bench.write(false);
    if (!stale) {
      expect(bench.model.self_snoop_read_fits(bench.line, bench.cycle, one), "a self-snoop read at the point fits");
      expect(!bench.model.self_snoop_read_fits(bench.line, bench.cycle, old),
             "a self-snoop read of the line ahead of the point does not");
    }
    bench.complete_write(first);
    LineValue head = second.prior;
    expect(head.data != one.data, "the completed write changed the line");
    bool fits = false;
    if (stale) {
      expect(!bench.model.self_snoop_read_fits(bench.line, bench.cycle, one),
             "a self-snoop read of the point's value, older than the completed write, does not fit");
      bench.self_snoop(one, false, &fits);
      expect(!fits, "a self-snoop write over the point's value, older than the completed write, is reported");
    } else {
      expect(bench.model.self_snoop_read_fits(bench.line, bench.cycle, head),
             "a self-snoop read of the prior of the oldest pending request fits");
      LineValue two = bench.self_snoop(head, false, &fits);
      expect(fits, "a self-snoop write over the prior of the oldest pending request is taken");
      LineValue merged = two;
      hdc::merge(merged.data, second.wdata, second.mask);
      expect(second.prior.data == two.data && second.expect.data == merged.data,
             "the pending write is then performed over the second self-snoop write");
    }
  }

  // The write the point follows completes, then a write behind it, with a third still pending
  for (unsigned stale = 0; stale < 2; stale++) {
    ModelBench bench;
    Op& first = bench.write(false);
    Op& second = bench.write(false);
    LineValue one = bench.self_snoop(first.expect, false);
    expect(second.prior.data == one.data, "the write behind the point is performed over the self-snoop write");
    Op& third = bench.write(false);
    bench.complete_write(first);
    expect(bench.model.self_snoop_read_fits(bench.line, bench.cycle, one),
           "a self-snoop read at the point fits once the write it follows completes");
    bench.complete_write(second);
    LineValue head = third.prior;
    bool fits = false;
    if (stale) {
      expect(!bench.model.self_snoop_read_fits(bench.line, bench.cycle, one),
             "a self-snoop read of the moved point's value, older than the completed write, does not fit");
      bench.self_snoop(one, false, &fits);
      expect(!fits, "a self-snoop write over the moved point's value is reported");
    } else {
      expect(bench.model.self_snoop_read_fits(bench.line, bench.cycle, head),
             "a self-snoop read of the prior of the oldest pending request fits");
      bench.self_snoop(head, false, &fits);
      expect(fits, "a self-snoop write over the prior of the oldest pending request is taken");
    }
  }

  // A line that no order gives is still reported
  {
    ModelBench bench;
    Op& first = bench.write(false);
    bench.self_snoop(first.prior, false);
    bench.write(false);
    bench.complete_write(first);
    LineValue stray;
    stray.data = bench.rng.line();
    bool fits = true;
    expect(!bench.model.self_snoop_read_fits(bench.line, bench.cycle, stray), "a self-snoop read of a stray line does not fit");
    bench.self_snoop(stray, false, &fits);
    expect(!fits, "a self-snoop write over a stray line is reported");
  }

  env.chk.info("%u checks of the model's self-snoop order point", cases);
  return env.chk.errors == 0;
}

// POISONED FILLS IN THE REFERENCE MODEL
// A host request poisoned in memory is replayed from the request it was sent
// for. Reads ahead of it in line order were performed from an earlier fill and
// keep their values until their R beats leave.
bool test_model_fill_poison(Env& env) {
  unsigned cases = 0;
  auto expect = [&](bool cond, const char* what) {
    cases++;
    env.chk.check(cond, "model fill poison: %s", what);
  };
  auto host_read = [](ModelBench& bench, bool alloc) -> Op& {
    Op& op = bench.read();
    op.alloc = alloc;
    return op;
  };

  // RdCurr read, then a full-line write whose RdOwn fill comes back poisoned
  {
    ModelBench bench;
    Op& read = host_read(bench, false);
    LineValue old = read.expect;
    Op& write = bench.write(true);
    expect(bench.model.pending_position(bench.line, true, false) == 1, "the RdOwn is for the write behind the read");
    bench.model.poison_memory(bench.line, bench.model.pending_position(bench.line, true, false));
    expect(!read.expect.poison && read.expect.data == old.data, "the performed RdCurr read keeps its line");
    expect(write.prior.poison && !write.expect.poison, "the full-line write lands over the poisoned fill");
    expect(!bench.model.arch(bench.line).poison, "the line ends unpoisoned");
    LineValue poisoned = old;
    poisoned.poison = true;
    expect(!bench.complete(read, poisoned), "the RdCurr read returning poison is rejected");
  }
  {
    ModelBench bench;
    Op& read = host_read(bench, false);
    LineValue old = read.expect;
    bench.write(true);
    bench.model.poison_memory(bench.line, bench.model.pending_position(bench.line, true, false));
    expect(bench.complete(read, old), "the RdCurr read returning its own fill is taken");
  }

  // A partial write keeps the poison of its fill
  {
    ModelBench bench;
    Op& read = host_read(bench, false);
    Op& write = bench.write(false);
    bench.model.poison_memory(bench.line, bench.model.pending_position(bench.line, true, false));
    expect(!read.expect.poison, "the RdCurr read ahead of a partial write stays clean");
    expect(write.expect.poison && bench.model.arch(bench.line).poison, "the partial write leaves the line poisoned");
  }

  // The request's own read, and an allocating read behind it, see the poison
  {
    ModelBench bench;
    Op& first = host_read(bench, false);
    Op& second = host_read(bench, true);
    expect(bench.model.pending_position(bench.line, false, false) == 0, "the RdCurr is for the first read");
    bench.model.poison_memory(bench.line, bench.model.pending_position(bench.line, false, false));
    expect(first.expect.poison && second.expect.poison, "reads from the poisoned request on expect poison");
    LineValue clean = first.expect;
    clean.poison = false;
    expect(!bench.complete(first, clean), "the RdCurr read returning its fill unpoisoned is rejected");
  }

  env.chk.info("%u checks of the model's poisoned fills", cases);
  printf("FIGURE bank model-fill-poison checks %u\n", cases);
  return env.chk.errors == 0;
}
