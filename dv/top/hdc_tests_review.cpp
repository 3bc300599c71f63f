#include <algorithm>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "hdc_tests_units.h"

namespace hdc {

using namespace unit_reg;

namespace {

constexpr uint64_t kDevicePage = 60, kHostBiasPage = 61;

void setup_pages(Env& env) {
  env.model.set_bias(kDevicePage, true);
  env.model.set_bias(kHostBiasPage, false);
}

// FREE ORDER BETWEEN PORTS
// Line operations of different ports to one line are performed in a free order,
// each one atomic. A read must see every write of its own port addressed no later
// than its AR and every write whose B came before its AR, and may see any other
// write addressed before it completed. Every value that allows goes to the
// reference model as an alternative of the read.
class FreeOrder {
 public:
  explicit FreeOrder(Env& env) : env_(env) {
    for (auto& port : env.ports) {
      AxiMaster& master = *port;
      auto addressed = master.on_addr;
      master.on_addr = [this, addressed](const AxiTxnPtr& t) {
        if (addressed) addressed(t);
        if (t->write) record(t);
      };
      auto done = master.on_done;
      master.on_done = [this, done](const AxiTxnPtr& t) {
        if (!t->write) allow(t);
        if (done) done(t);
      };
    }
  }

  // The line must have no write in flight
  void track(uint64_t line) {
    base_[line] = env_.model.current(line);
    ops_[line].clear();
  }

  uint64_t widened = 0;  // reads that were given more than one value

 private:
  struct Op {
    AxiTxnPtr txn;
    Line data;
    LineMask mask = 0;
    bool poison = false;
  };

  void record(const AxiTxnPtr& t) {
    unsigned bus = kPortBits / 8;
    std::map<uint64_t, Op> lines;
    for (unsigned n = 0; n < t->beat_count(); n++) {
      unsigned lo, hi;
      beat_lanes(*t, n, bus, lo, hi);
      uint64_t base = beat_addr(*t, n) & ~uint64_t(bus - 1);
      uint64_t line = (base + lo) >> kLineShift;
      if (!base_.count(line)) continue;
      Op& op = lines[line];
      op.txn = t;
      const Beat& b = t->beats[n];
      op.poison |= b.user != 0;
      for (unsigned l = 0; l < bus; l++) {
        if (!((b.strb >> l) & 1)) continue;
        unsigned offset = unsigned((base + l) & 63);
        op.data.set_byte(offset, b.byte(l));
        op.mask |= uint64_t(1) << offset;
      }
    }
    for (auto& [line, op] : lines) ops_[line].push_back(op);
  }

  void allow(const AxiTxnPtr& read) {
    std::vector<uint64_t> lines;
    for (unsigned n = 0; n < read->beat_count(); n++) {
      uint64_t line = beat_addr(*read, n) >> kLineShift;
      if (base_.count(line) && std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
    }
    for (uint64_t line : lines) {
      std::vector<const Op*> must, may;
      for (const Op& op : ops_[line]) {
        const AxiTxn& w = *op.txn;
        bool own = w.port == read->port && w.t_addr <= read->t_addr;
        bool settled = w.done && w.t_done < read->t_addr;
        if (own || settled)
          must.push_back(&op);
        else if (w.port != read->port && w.t_addr <= read->t_done)
          may.push_back(&op);
      }
      if (!env_.chk.check(may.size() <= 10, "%zu writes of line 0x%llx in a free order with one read, too many to list", may.size(),
                          (unsigned long long)line))
        return;
      for (unsigned subset = 0; subset < (1u << may.size()); subset++) {
        std::vector<const Op*> seen = must;
        for (size_t i = 0; i < may.size(); i++)
          if ((subset >> i) & 1) seen.push_back(may[i]);
        std::sort(seen.begin(), seen.end(), [](const Op* a, const Op* b) {
          return a->txn->t_addr != b->txn->t_addr ? a->txn->t_addr < b->txn->t_addr : a->txn->port < b->txn->port;
        });
        MemLine value = base_[line];
        for (const Op* op : seen) {
          merge(value.data, op->data, op->mask);
          if (op->poison)
            value.poison = true;
          else if (op->mask == kFullMask)
            value.poison = false;
        }
        read->alternatives[line].push_back(value);
      }
      if (!may.empty()) widened++;
    }
  }

  Env& env_;
  std::map<uint64_t, MemLine> base_;
  std::map<uint64_t, std::vector<Op>> ops_;
};

// A narrow INCR burst that stays inside one line, with random strobes. Every
// lane carries the byte of the pattern at its line offset, so two such writes
// agree on every byte they share and their order cannot change the line.
AxiTxnPtr pattern_write(Env& env, unsigned port, unsigned id, uint64_t line, const Line& pattern) {
  unsigned bus = kPortBits / 8;
  auto t = std::make_shared<AxiTxn>();
  t->write = true;
  t->id = id;
  t->burst = kIncr;
  t->size = unsigned(env.rng.below(max_size() + 1));
  unsigned bytes = 1u << t->size;
  unsigned offset = unsigned(env.rng.below(64));
  if (env.rng.chance(0.5)) offset &= ~(bytes - 1);
  unsigned room = (64 - (offset & ~(bytes - 1))) / bytes;
  t->len = unsigned(env.rng.below(room));
  t->addr = (line << kLineShift) + offset;
  bool any = false;
  for (unsigned n = 0; n <= t->len; n++) {
    Beat b;
    unsigned lo, hi;
    beat_lanes(*t, n, bus, lo, hi);
    uint64_t base = beat_addr(*t, n) & ~uint64_t(bus - 1);
    for (unsigned l = lo; l <= hi; l++) {
      b.set_byte(l, pattern.byte(unsigned((base + l) & 63)));
      if (env.rng.chance(0.6)) {
        b.strb |= uint64_t(1) << l;
        any = true;
      }
    }
    if (!any && n == t->len) b.strb |= uint64_t(1) << lo;
    t->beats.push_back(b);
  }
  env.ports[port]->push(t);
  return t;
}

// A pattern that differs from the line in every byte, so a lost byte shows
Line fresh_pattern(Env& env, uint64_t line) {
  MemLine now = env.model.current(line);
  Line pattern;
  for (unsigned i = 0; i < kLineBytes; i++) pattern.set_byte(i, uint8_t(now.data.byte(i) ^ (1 + env.rng.below(255))));
  return pattern;
}

// True from the edge at which the lead's AW is taken, so that the follower's AW
// is taken one cycle later. The ports run in index order within an edge, so a
// follower with a lower index sees that handshake coming from the lead's valid
// and the design's ready, before the lead's port has recorded it.
std::function<bool()> one_cycle_behind(Env& env, const AxiTxnPtr& lead, unsigned follower) {
  return [&env, lead, follower] {
    if (lead->addressed || lead->port < follower) return lead->addressed;
    const AxiMasterOut& o = env.ports[lead->port]->out;
    bool presented = o.awvalid && o.awaddr == lead->addr && o.awid == lead->id;
    return presented && sig_get(env.top->acc_awready_o, lead->port, 1) != 0;
  };
}

}  // namespace

// TWO PORTS, PARTIAL WRITES TO ONE M LINE ONE CYCLE APART
// Two ports write parts of one M line with their AW handshakes one cycle apart,
// over random offsets, sizes and strobes. Each port then reads the line while
// the other port's write may still be open, and once both B responses are in
// both ports read it again.

HDC_TEST(two_port_partial_writes) {
  setup_pages(env);
  env.serialize_conflicts = false;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  if (!env.start()) return false;

  const std::vector<uint64_t> lines = {host_line(0x4410), device_line(kDevicePage, 9), device_line(kHostBiasPage, 22)};
  for (unsigned i = 0; i < lines.size(); i++) write_line(env, lines[i], i % kPorts);
  if (!env.quiesce()) return false;
  FreeOrder order(env);
  for (uint64_t line : lines) order.track(line);

  const unsigned rounds = kLarge ? 18 : 36;
  unsigned exact = 0;
  for (unsigned round = 0; round < rounds && !env.chk.stop(); round++) {
    uint64_t line = lines[round % lines.size()];
    unsigned lead = round % kPorts;
    unsigned follow = (lead + 1 + (round / kPorts) % (kPorts - 1)) % kPorts;
    Line pattern = fresh_pattern(env, line);

    AxiTxnPtr first = pattern_write(env, lead, 1, line, pattern);
    AxiTxnPtr second = pattern_write(env, follow, 1, line, pattern);
    hold_until(env, second, one_cycle_behind(env, first, follow));

    // Reads from both ports behind both AW handshakes, while the other write can still be open
    std::vector<AxiTxnPtr> reads;
    for (unsigned port : {lead, follow}) {
      reads.push_back(read_line(env, line, port, 2));
      hold_until(env, reads.back(), [first, second] { return first->addressed && second->addressed; });
    }
    if (!env.wait_for([&] { return first->done && second->done; }, 4000, "both partial writes")) return false;
    if (second->t_addr == first->t_addr + 1)
      exact++;
    else
      env.chk.info("round %u: AW handshakes of ports %u and %u were %lld cycles apart", round, lead, follow,
                   (long long)(second->t_addr - first->t_addr));

    // Both writes are in, so every read from here on must see them
    for (unsigned port : {lead, follow}) read_line(env, line, port, 3);
    if (!env.quiesce()) return false;
  }
  env.chk.info("%u of %u rounds had their AW handshakes exactly one cycle apart, %llu reads could see either order", exact, rounds,
               (unsigned long long)order.widened);
  env.chk.check(exact == rounds, "only %u of %u rounds put the two AW handshakes one cycle apart", exact, rounds);
  return env.drain();
}

// A LINE WRITE WHOSE W BEATS ARE HELD BACK
// Port 0 writes a line but holds its W beats after the first few. Until they are
// all in, the write must hold nothing that another port or the host needs: reads
// of that line and of other lines from the other ports, host reads of it and
// host snoops of it complete during the hold. A read of the line from port 0
// must wait for the write.

namespace {

struct SlowWrite {
  const char* name;
  uint64_t line;
  int state;  // 0 not cached, 1 held E or S, 2 held M
  bool two_lines;  // the burst covers the next line too, whose beats are the ones held
  bool snooped;  // the host snoops the line during the hold
};

// W beats of one write are let out until `sent` of them are in, then held
void limit_w(AxiMaster& port, const AxiTxn& t, unsigned sent) {
  unsigned presented = t.wbeats_sent + (port.out.wvalid ? 1 : 0);
  port.knobs.w_idle = presented + 1 <= sent ? 0.0 : 1.0;
}

bool slow_write(Env& env, FreeOrder& order, const SlowWrite& c, unsigned round) {
  const unsigned bus = kPortBits / 8;
  const uint64_t other = c.line + 2 * env.build.banks + 1, cold = host_line(0x7000 + round * 64);
  env.chk.info("held W beats: %s", c.name);

  // Starting state of the line
  if (c.state == 2) write_line(env, c.line, 1);
  if (c.state == 1) read_line(env, c.line, 1);
  read_line(env, other, 1);
  if (!env.quiesce()) return false;
  for (uint64_t line : {c.line, c.line + 1, other, cold}) order.track(line);

  // One line in 8-byte beats, or two lines in 16-byte beats with all of the first line let out
  auto w = std::make_shared<AxiTxn>();
  w->write = true;
  w->id = 3;
  w->addr = c.line << kLineShift;
  w->size = c.two_lines ? 4 : 3;
  w->len = (c.two_lines ? 128 : 64) / (1u << w->size) - 1;
  for (unsigned n = 0; n <= w->len; n++) {
    Beat b;
    for (auto& word : b.data) word = env.rng.next();
    unsigned lo, hi;
    beat_lanes(*w, n, bus, lo, hi);
    for (unsigned l = lo; l <= hi; l++) b.strb |= uint64_t(1) << l;
    w->beats.push_back(b);
  }
  const unsigned let_out = c.two_lines ? 64 / 16 + 1 : 3;
  const uint64_t held_line = c.two_lines ? c.line + 1 : c.line;
  AxiMaster& writer = *env.ports[0];
  writer.knobs.w_idle = 1.0;
  writer.push(w);

  // A write miss may not ask for ownership before its bytes are in. A read miss of a
  // host-bias device line asks for ownership too, so a request while another port's read
  // of the line is outstanding can be that read's.
  uint64_t owns_early = 0;
  bool holding = true;
  auto other_read_open = [&](uint64_t line) {
    for (unsigned p = 1; p < kPorts; p++)
      for (const AxiTxnPtr& t : env.ports[p]->outstanding())
        if (!t->write) {
          std::vector<uint64_t> lines = env.lines_of(*t);
          if (std::find(lines.begin(), lines.end(), line) != lines.end()) return true;
        }
    return false;
  };
  auto seen = env.host.on_request;
  env.host.on_request = [&, seen](unsigned op, unsigned tag, uint64_t line) {
    if (seen) seen(op, tag, line);
    if (holding && line == held_line && (op == kRdOwn || op == kRdOwnNoData) && !other_read_open(line)) owns_early++;
  };

  std::vector<AxiTxnPtr> others, own;
  std::vector<HmAccessPtr> host_reads;
  size_t snoops = 0;
  const uint64_t hold_cycles = 600;
  for (uint64_t cycle = 0; cycle < hold_cycles && !env.chk.stop(); cycle++) {
    limit_w(writer, *w, let_out);
    env.step();
    if (!w->addressed || !own.empty()) continue;

    // Behind the AW: port 0 reads the held line and another line, the other ports and the host read both
    own.push_back(read_line(env, held_line, 0, 4));
    own.push_back(read_line(env, other, 0, 5));
    for (unsigned p = 1; p < kPorts; p++) {
      others.push_back(read_line(env, c.line, p, 6));
      others.push_back(read_line(env, other, p, 7));
      others.push_back(read_line(env, cold, p, 8));
      if (c.two_lines) others.push_back(read_line(env, c.line + 1, p, 9));
    }
    if (env.model.home(c.line) == kDeviceBias) host_reads.push_back(env.hm.read(c.line));
    if (c.snooped) {
      snoops = env.host.snoop_log.size();
      env.chk.check(env.host.snoop(kSnpData, c.line), "%s: the host model could not snoop the line", c.name);
    }
  }
  holding = false;
  env.chk.check(w->addressed, "%s: the held write's AW was never taken", c.name);
  env.chk.check(w->wbeats_sent == let_out, "%s: %u W beats taken during the hold, expected %u", c.name, w->wbeats_sent, let_out);
  for (auto& t : others)
    env.chk.check(t->done, "%s: port %u read of line 0x%llx did not finish while port 0 held W beats", c.name, t->port,
                  (unsigned long long)(t->addr >> kLineShift));
  for (auto& a : host_reads)
    env.chk.check(a->done, "%s: host read of line 0x%llx did not finish while port 0 held W beats", c.name,
                  (unsigned long long)a->line);
  if (c.snooped)
    env.chk.check(env.host.snoop_log.size() > snoops && env.host.snoop_log.back().line == c.line,
                  "%s: the host's snoop of the line was not answered while port 0 held W beats", c.name);
  env.chk.check(!own.empty() && !own[0]->done, "%s: port 0 read of the held line finished before the write's W beats were in",
                c.name);
  env.chk.check(owns_early == 0, "%s: %llu ownership requests of the held line before its W beats were in", c.name,
                (unsigned long long)owns_early);
  if (!own.empty() && own[1]->done)
    env.chk.info("%s: port 0 read of another line finished during the hold", c.name);
  else
    env.chk.info("%s: port 0 read of another line waited for the hold", c.name);

  writer.knobs.w_idle = 0.0;
  uint64_t released = env.cycle();
  if (!env.wait_for([&] { return w->done; }, 4000, "the B of the released write")) return false;
  env.chk.info("%s: B %llu cycles after the W beats were let go", c.name, (unsigned long long)(w->t_done - released));
  env.host.on_request = seen;

  // After the B every port sees the write
  for (unsigned p = 0; p < kPorts; p++) {
    read_line(env, c.line, p, 10);
    if (c.two_lines) read_line(env, c.line + 1, p, 11);
  }
  return env.quiesce();
}

}  // namespace

HDC_TEST(write_slow_wdata) {
  setup_pages(env);
  env.serialize_conflicts = false;
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  if (!env.start()) return false;
  FreeOrder order(env);
  const std::vector<SlowWrite> cases = {
      {"device-bias M line, 3 of 8 beats", device_line(kDevicePage, 3), 2, false, false},
      {"host memory line not cached, 3 of 8 beats", host_line(0x5100), 0, false, false},
      {"device-bias line not cached, first line of two and one beat of the next", device_line(kDevicePage, 40), 0, true, false},
      {"host-bias E line, 3 of 8 beats", device_line(kHostBiasPage, 17), 1, false, false},
      {"host memory M line, first line of two and one beat of the next", host_line(0x5200), 2, true, false},
      {"host memory M line snooped by the host, 3 of 8 beats", host_line(0x5300), 2, false, true},
      {"host-bias M line snooped by the host, 3 of 8 beats", device_line(kHostBiasPage, 29), 2, false, true},
  };
  for (unsigned i = 0; i < cases.size(); i++)
    if (!slow_write(env, order, cases[i], i)) return false;
  env.chk.info("%llu reads could see the held write or not", (unsigned long long)order.widened);
  return env.drain();
}

// POISON BIT UPSETS IN THE HOST MEMORY LINE BUFFER AND THE SNOOP DATA BUFFER
// Host reads wait in the host memory line buffer behind a low completion ready,
// and forwarded snoop data waits in the snoop data buffer for a D2H data credit,
// on clean and on poisoned lines. The poison bit of every row is flipped, alone,
// with a second bit of its own code word, and with a bit of another code word.

namespace {

// A line RAM entry holds the 512 data bits, their 64 check bits and then the poison
// bit, the 65th data bit of granule 0's code. A host memory line buffer entry has
// the 64 mask bits after the check bits, then the poison bit, then the 8 check
// bits of mask and poison.
constexpr int kSnoopPoisonBit = 576;
constexpr int kHostmemMaskBit = 576;
constexpr int kHostmemPoisonBit = 640;
constexpr int kGranuleZeroBit = 3;
constexpr int kOtherWordBit = 5 * 64 + 17;  // outside granule 0 whether a row keeps its data first or granule by granule
constexpr LineMask kSparseMask = 0x00ff'0f00'00f0'ff0full;

std::vector<int> buffer_rams(Env& env, int width, const char* unit) {
  std::vector<int> found;
  for (int i = 0; i < hdc_ram_count(); i++)
    if (hdc_ram_width(i) == width && std::string(hdc_ram_path(i)).find(unit) != std::string::npos) found.push_back(i);
  env.chk.check(found.size() == 1, "found %zu %d-bit RAMs under a %s instance among %d, expected one", found.size(), width, unit,
                hdc_ram_count());
  return found;
}

bool flip_every_row(Env& env, const std::vector<int>& rams, const std::vector<int>& bits) {
  uint64_t before = hdc_ram_flips_applied(), requested = 0;
  for (int ram : rams) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++)
      for (int bit : bits) {
        requested++;
        if (!env.chk.check(hdc_ram_flip_request(path.c_str(), row, bit) == 0, "flip of bit %d refused for %s", bit, path.c_str()))
          return false;
      }
  }
  env.step();
  return env.chk.check(hdc_ram_flips_applied() - before == requested, "%llu of %llu buffer bit flips landed",
                       (unsigned long long)(hdc_ram_flips_applied() - before), (unsigned long long)requested);
}

struct Upset {
  const char* name;
  int hostmem_second;  // -1 for the poison bit alone
  int snoop_second;
  bool poisons;  // the two flips share a code word
};

bool upset_round(Env& env, UnitBench& tb, const Upset& u, unsigned round) {
  std::vector<int> hostmem = buffer_rams(env, 649, "hostmem");
  std::vector<int> snoop = buffer_rams(env, 577, "snoop");
  if (hostmem.empty() || snoop.empty()) return false;
  env.chk.info("buffer upsets: %s", u.name);

  // Host reads of lines clean and poisoned in HBM, and of M lines clean and poisoned in the cache
  std::vector<uint64_t> host_read_lines, hbm_poisoned;
  for (unsigned i = 0; i < 10; i++) {
    uint64_t line = device_line(kDevicePage, round * 16 + i);
    host_read_lines.push_back(line);
    if (i >= 4 && i < 6) {
      env.hbm.put(env.model.hbm_addr(line), {random_line(env), true});
      hbm_poisoned.push_back(line);
    }
    if (i >= 6) write_line(env, line, i % kPorts, 1, true, i >= 8 ? 1.0 : 0.0);
  }

  // Snoops of M lines of host memory, clean and poisoned
  std::vector<uint64_t> snoop_lines;
  for (unsigned i = 0; i < 5; i++) {
    uint64_t line = host_line(0x6000 + round * 64 + i);
    snoop_lines.push_back(line);
    write_line(env, line, i % kPorts, 2, true, i >= 3 ? 1.0 : 0.0);
  }
  if (!env.quiesce()) return false;
  tb.clear_errs();

  // Host writes of host-bias lines, each behind an earlier write of its line whose HBM write is slow
  std::map<uint64_t, unsigned> hbm_writes;
  auto written = env.hbm.on_write;
  env.hbm.on_write = [&hbm_writes, written](unsigned id, uint64_t addr, const Line& data, uint64_t strb, bool poison) {
    if (written) written(id, addr, data, strb, poison);
    if (((id >> 8) & 3) == 3) hbm_writes[(kDevmemBase + addr) >> kLineShift]++;
  };
  struct Restore {
    Env& env;
    std::function<void(unsigned, uint64_t, const Line&, uint64_t, bool)> on_write;
    unsigned latency;
    ~Restore() {
      env.hbm.on_write = on_write;
      env.hbm.knobs.write_latency = latency;
    }
  } restore{env, written, env.hbm.knobs.write_latency};
  env.hbm.knobs.write_latency = 1500;
  std::vector<HmAccessPtr> writes;
  for (unsigned i = 0; i < 2; i++) {
    uint64_t line = device_line(kHostBiasPage, round * 4 + i);
    env.hm.write(line, random_line(env), kFullMask, false);
    writes.push_back(env.hm.write(line, random_line(env), kSparseMask, i == 1));
    if (i == 1) tb.errs.expect({kClassPoison, kSrcHost, -1, line, true});
  }

  env.hm.hold_completions = true;
  std::vector<HmAccessPtr> reads;
  for (uint64_t line : host_read_lines) reads.push_back(env.hm.read(line));
  // A host read that finds poison in HBM is logged as poisoned input
  for (uint64_t line : hbm_poisoned) tb.errs.expect({kClassPoison, kSrcHostMem, -1, line, true});
  size_t logged = env.host.snoop_log.size();
  for (unsigned i = 0; i < snoop_lines.size(); i++) {
    // SnpCur leaves the line M, and its poisoned data would then reach host memory beside a clean cached line
    unsigned op = u.poisons ? (i % 2 ? kSnpInv : kSnpData) : i % 3;
    env.chk.check(env.host.snoop(op, snoop_lines[i]), "the host model could not snoop line 0x%llx",
                  (unsigned long long)snoop_lines[i]);
  }
  if (!env.wait_for(
          [&] {
            for (auto& a : reads)
              if (!a->accepted) return false;
            for (auto& a : writes)
              if (!a->accepted || !hbm_writes.count(a->line)) return false;
            return env.top->hm_rd_cpl_valid_o != 0;
          },
          5000, "host read completions behind a low ready and the first host writes at HBM"))
    return false;
  env.cycles(400);
  if (!env.chk.check(env.host.snoop_log.size() == logged, "%zu snoops finished without a D2H data credit",
                     env.host.snoop_log.size() - logged))
    return false;

  std::vector<int> hostmem_bits = {kHostmemPoisonBit}, snoop_bits = {kSnoopPoisonBit};
  if (u.hostmem_second >= 0) hostmem_bits.push_back(u.hostmem_second);
  if (u.snoop_second >= 0) snoop_bits.push_back(u.snoop_second);
  if (!flip_every_row(env, hostmem, hostmem_bits) || !flip_every_row(env, snoop, snoop_bits)) return false;

  // The completion already presented left its row before the flips
  std::vector<HmAccessPtr> held;
  for (auto& a : reads)
    if (!a->t_cpl_presented) held.push_back(a);
  env.chk.check(held.size() + 1 == reads.size(), "%zu of %zu host reads were still in the line buffer at the flips", held.size(),
                reads.size());
  for (auto& a : writes)
    env.chk.check(hbm_writes[a->line] == 1, "the second host write of line 0x%llx left the line buffer before the flips",
                  (unsigned long long)a->line);
  if (u.poisons) {
    for (auto& a : held) a->injected = true;
    for (uint64_t line : snoop_lines) env.model.poison_line(line);
    for (auto& a : writes) env.model.poison_line(a->line);
  }

  env.hm.hold_completions = false;
  env.host.give_credits(2, unsigned(snoop_lines.size()));
  if (!env.quiesce()) return false;

  // Lines out: poisoned where the two flips share a code word, and as they were otherwise
  for (auto& a : held) {
    bool was = env.model.current(a->line).poison;
    bool want = u.poisons || was;
    env.chk.check(a->cpl_poison == want, "%s: host read of line 0x%llx (poison %d before) completed with poison %d, expected %d",
                  u.name, (unsigned long long)a->line, was, a->cpl_poison, want);
  }
  unsigned forwarded = 0;
  for (size_t i = logged; i < env.host.snoop_log.size(); i++) {
    const SnoopRecord& r = env.host.snoop_log[i];
    if (!r.has_data) continue;
    forwarded++;
    if (u.poisons)
      env.chk.check(r.data_poison, "%s: snoop data of line 0x%llx is not poisoned", u.name, (unsigned long long)r.line);
  }
  env.chk.check(forwarded == snoop_lines.size(), "%s: %u of %zu snoops forwarded data", u.name, forwarded, snoop_lines.size());
  for (unsigned i = 0; i < writes.size(); i++) {
    bool want = u.poisons || i == 1, got = env.hbm.read(env.model.hbm_addr(writes[i]->line)).poison;
    env.chk.check(got == want, "%s: line 0x%llx after its held host write has poison %d in HBM, expected %d", u.name,
                  (unsigned long long)writes[i]->line, got, want);
  }

  // Error log: one event for each entry read after the flips, corrected unless the flips share a code word
  const unsigned entries = unsigned(held.size() + writes.size() + snoop_lines.size());
  env.chk.info("%s: %zu host reads, %zu host writes and %u snoop lines read from their buffers after the flips", u.name, held.size(),
               writes.size(), forwarded);
  if (u.hostmem_second < 0 || u.poisons) {
    unsigned cls = u.poisons ? kClassUncorr : kClassCorr;
    for (auto& a : held) tb.errs.expect({cls, kSrcHostMem, -1, a->line, true});
    for (auto& a : writes) tb.errs.expect({cls, kSrcHostMem, -1, a->line, true});
    for (unsigned i = 0; i < snoop_lines.size(); i++) tb.errs.expect({cls, kSrcSnoop, -1, 0, false});
    return tb.check_errs(u.name, false);
  }

  // Two corrected code words in one entry may count as one event or as two
  tb.run(20);
  ErrRegs regs = tb.read_errs();
  env.chk.check(regs.counts[kClassCorr] >= entries && regs.counts[kClassCorr] <= 2 * entries,
                "%s: ERR_COUNT_CORR reads %u after %u entries with two corrected words each", u.name, regs.counts[kClassCorr],
                entries);
  env.chk.info("%s: ERR_COUNT_CORR %u for %u entries", u.name, regs.counts[kClassCorr], entries);
  const unsigned poison_events = unsigned(1 + hbm_poisoned.size());
  env.chk.check(regs.counts[kClassUncorr] == 0 && regs.counts[kClassFatal] == 0 && regs.counts[kClassPoison] == poison_events,
                "%s: ERR_COUNT_UNCORR %u, FATAL %u and POISON %u, expected 0, 0 and %u", u.name, regs.counts[kClassUncorr],
                regs.counts[kClassFatal], regs.counts[kClassPoison], poison_events);
  env.chk.check((regs.status & 0xf) == (kErrCorr | kErrPoison), "%s: ERR_STATUS 0x%x, expected CORR and POISON", u.name,
                regs.status);
  unsigned source = (regs.last_info >> 16) & 15, cls = (regs.last_info >> 24) & 3;
  env.chk.check((regs.last_info & kInfoValid) && cls == kClassCorr && (source == kSrcHostMem || source == kSrcSnoop),
                "%s: last record class %u source %u, expected a correctable HOSTMEM or SNOOP event", u.name, cls, source);
  return !env.chk.stop();
}

}  // namespace

HDC_TEST(line_ram_poison_upsets) {
  UnitBench tb(env);
  setup_pages(env);
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 10;
  env.host.knobs.hold_data_credits = true;
  if (!env.start()) return false;
  const std::vector<Upset> upsets = {
      {"the poison bit alone", -1, -1, false},
      {"the poison bit and a mask bit or a bit of granule 0", kHostmemMaskBit + 5, kGranuleZeroBit, true},
      {"the poison bit and a data bit of another code word", kOtherWordBit, kOtherWordBit, false},
  };
  for (unsigned round = 0; round < upsets.size(); round++)
    if (!upset_round(env, tb, upsets[round], round)) return false;
  env.host.knobs.hold_data_credits = false;
  return env.drain();
}

}  // namespace hdc
