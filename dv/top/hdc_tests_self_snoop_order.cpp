#include <algorithm>
#include <string>

#include "hdc_tb.h"

namespace hdc {

// HOST MEMORY ACCESSES AND PARKED PORT REQUESTS OF ONE DEVICE-BIAS LINE
// Every port tracker of one bank waits for a GO that the host holds back, so
// device requests of a device-bias line of that bank park for a free tracker,
// and host memory reads and writes of the line meet them there. The reference
// model checks every read and completion. The tests check besides that the
// host accesses complete while the GOs are held, that they are ordered ahead
// of every parked request, and that every access completes once the GOs are
// let go.

namespace {

constexpr unsigned kDevicePage = 40;
constexpr unsigned kBank = 1;
constexpr uint64_t kHold = 4000;  // cycles the GOs are held after the device requests park
constexpr uint64_t kLimit = 40000;

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

uint64_t line_of_bank(uint64_t base, unsigned banks, unsigned n) { return base + uint64_t(n) * banks + kBank; }

uint64_t device_line(const Env& env, unsigned n) {
  return line_of_bank((kDevmemBase >> kLineShift) + kDevicePage * 64, env.build.banks, n);
}

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port, unsigned id) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0xf);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port, unsigned id, bool full) {
  if (full) return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0.0, true);
  return env.write(port, id, (line << kLineShift) + 16, 0, 3, kIncr, 0.0, true);
}

Line data_of(const AxiTxn& t) {
  Line got;
  unsigned bus = kPortBits / 8;
  for (unsigned n = 0; n < t.beats.size(); n++)
    for (unsigned lane = 0; lane < bus; lane++) got.set_byte(n * bus + lane, t.beats[n].byte(lane));
  return got;
}

// Steps until done holds or limit cycles have passed, without an error
bool run_until(Env& env, const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = env.cycle() + limit;
  while (!done() && env.cycle() < end && !env.chk.stop()) env.step();
  return done();
}

bool all_done(const std::vector<AxiTxnPtr>& txns, const std::vector<HmAccessPtr>& accesses) {
  for (const AxiTxnPtr& t : txns)
    if (!t->done) return false;
  for (const HmAccessPtr& a : accesses)
    if (!a->done) return false;
  return true;
}

// Port trackers of one bank: the host trackers of the build shared by the
// banks, less the two kept for self-snoops
unsigned port_trackers(Env& env) {
  uint32_t trackers = (env.apb_read(HDC_REG_TRACKERS) & HDC_TRACKERS_HOST_MASK) >> HDC_TRACKERS_HOST_SHIFT;
  return trackers / env.build.banks - 2;
}

// BANK HELD BY HOST MEMORY MISSES
// One miss more than the bank has port trackers, so that exactly that many
// requests reach the host and the last miss parks for a free tracker.
struct Held {
  std::vector<AxiTxnPtr> misses;
  uint64_t since = 0;
};

bool hold_bank(Env& env, unsigned round, Held& held) {
  env.host.knobs.hold_go = true;
  unsigned trackers = port_trackers(env);
  uint64_t requests = env.host.requests;
  uint64_t host_base = (kHostBase >> kLineShift) + 0x8000 + uint64_t(round) * 0x400;
  for (unsigned n = 0; n <= trackers; n++)
    held.misses.push_back(read_line(env, line_of_bank(host_base, env.build.banks, n), n % kPorts, (n / kPorts) % 14));
  if (!env.wait_for([&] { return env.host.requests - requests >= trackers; }, 5000, "every port tracker of the bank to send its request"))
    return false;
  env.cycles(200);
  held.since = env.cycle();
  return env.chk.check(env.host.requests - requests == trackers,
                       "round %u: %llu requests reached the host from %u misses of one bank, expected one per port tracker (%u)",
                       round, (unsigned long long)(env.host.requests - requests), trackers + 1, trackers);
}

// Device requests of the line, parked behind the held misses
std::vector<AxiTxnPtr> park_requests(Env& env, uint64_t line, unsigned reads, bool with_write) {
  std::vector<AxiTxnPtr> parked;
  // Reads behind a write share its port, so that they are ordered after it
  if (with_write) parked.push_back(write_line(env, line, 0, 15, false));
  for (unsigned n = 0; n < reads; n++) parked.push_back(read_line(env, line, with_write ? 0 : (n + 1) % kPorts, 14 + n % 2));
  return parked;
}

bool addressed(Env& env, const std::vector<AxiTxnPtr>& parked) {
  bool ok = env.wait_for(
      [&] {
        for (const AxiTxnPtr& t : parked)
          if (!t->addressed) return false;
        return true;
      },
      2000, "the address handshakes of the parked requests");
  env.cycles(60);
  return ok;
}

// Reads still parked when a host write completed were passed by its
// self-snoop, so they return that write or a later one (BI-E-08). Lines of
// the held bank are never filled while every port tracker waits, so such a
// read cannot have been performed before the write.
unsigned check_passed_reads(Env& env, const char* what, const std::vector<AxiTxnPtr>& parked, const std::vector<MemLine>& allowed) {
  unsigned checked = 0;
  if (allowed.empty()) return checked;
  for (const AxiTxnPtr& t : parked) {
    if (t->write) continue;
    checked++;
    Line got = data_of(*t);
    bool fits = std::any_of(allowed.begin(), allowed.end(), [&](const MemLine& v) { return v.poison || got == v.data; });
    env.chk.check(fits, "%s: port %u ID %u read of line 0x%llx, parked when a host write of it completed, returned a line without that write",
                  what, t->port, t->id, (unsigned long long)(t->addr >> kLineShift));
  }
  return checked;
}

struct Outcome {
  unsigned rounds = 0, host_done_held = 0, passed_reads = 0;
};

// One round: the bank held, device requests parked, then the host accesses
// issued by start. Returns false if the round could not run to its end.
bool run_round(Env& env, unsigned round, const char* what, unsigned reads, bool with_write,
               const std::function<std::vector<HmAccessPtr>(uint64_t line, std::vector<std::pair<uint64_t, MemLine>>& written)>& start,
               Outcome& outcome) {
  Held held;
  if (!hold_bank(env, round, held)) return false;
  uint64_t line = device_line(env, round);
  MemLine before = env.model.current(line);
  std::vector<AxiTxnPtr> parked = park_requests(env, line, reads, with_write);
  if (!addressed(env, parked)) return false;

  // Host writes record the line as they leave it, at their handshake
  std::vector<std::pair<uint64_t, MemLine>> written;
  std::vector<HmAccessPtr> host = start(line, written);
  bool host_done = run_until(env, [&] { return all_done({}, host); }, kHold);
  bool parked_open = std::none_of(parked.begin(), parked.end(), [](const AxiTxnPtr& t) { return t->done; });
  env.chk.check(parked_open, "%s: a device request of line 0x%llx completed while every port tracker waits for GO", what,
                (unsigned long long)line);
  outcome.host_done_held += host_done ? 1 : 0;

  // The oldest parked request waits for a free tracker, so the host accesses
  // pass every parked request and wait for no tracker (BI-E-10)
  env.chk.check(host_done, "%s: host accesses of line 0x%llx not completed after %llu cycles with the GOs held", what,
                (unsigned long long)line, (unsigned long long)kHold);

  // A host read ahead of every host write passed the parked device writes, so it does not see them
  for (const HmAccessPtr& a : host) {
    if (a->write) break;
    if (a->done && parked_open)
      env.chk.check(a->cpl_poison || a->cpl_data == before.data,
                    "%s: host read of line 0x%llx, done while the device requests were parked, saw a parked write", what,
                    (unsigned long long)line);
  }

  // The latest host write that completed with the reads still parked, and every write after it
  std::vector<MemLine> allowed;
  size_t passed_by = host.size();
  for (size_t n = 0; n < host.size(); n++)
    if (host[n]->write && host[n]->done && parked_open) passed_by = n;
  for (size_t n = passed_by; n < host.size(); n++)
    if (host[n]->write) allowed.push_back(written[n].second);
  env.chk.info("%s, round %u: host accesses %s while the GOs were held", what, round,
               host_done ? "completed" : "did not complete");

  env.host.knobs.hold_go = false;
  if (!env.wait_for([&] { return all_done(parked, host) && all_done(held.misses, {}); }, kLimit,
                    "every parked request and host access once the GOs are let go"))
    return false;
  outcome.passed_reads += check_passed_reads(env, what, parked, allowed);
  outcome.rounds++;
  return env.quiesce();
}

void setup(Env& env) {
  env.model.set_bias(kDevicePage, true);
  env.serialize_conflicts = false;
  env.host.knobs.data_first = 0.0;
  env.host.knobs.latency = 80;
  env.host.knobs.jitter = 0;
}

}  // namespace

// READS PARKED FOR A FREE TRACKER, THEN A HOST READ AND A HOST WRITE
// One parked read waits for a tracker itself. With three, the later two wait
// behind the first. Two rounds park a partial write ahead of two reads, and
// send the host read alone, which must not see the write, or the host write
// alone, which the write then lands over.

HDC_TEST(self_snoop_order_parked_reads) {
  setup(env);
  if (!env.start()) return false;
  auto hook = env.hm.on_accept;
  Outcome outcome;
  struct Round {
    unsigned reads;
    bool with_write;
    bool host_read, host_write;
    const char* what;
  };
  const Round rounds[] = {{1, false, true, true, "one parked read"},
                          {3, false, true, true, "three parked reads"},
                          {2, true, true, false, "a parked write and two reads, host read"},
                          {2, true, false, true, "a parked write and two reads, host write"}};
  unsigned index = 0;
  for (const Round& r : rounds) {
    std::vector<HmAccessPtr> host;
    auto start = [&](uint64_t line, std::vector<std::pair<uint64_t, MemLine>>& written) {
      host.clear();
      written.clear();
      if (r.host_read) {
        host.push_back(env.hm.read(line));
        written.push_back({0, MemLine()});
        if (!env.wait_for([&] { return host[0]->accepted; }, 2000, "the host read's handshake")) return host;
      }
      if (r.host_write) {
        size_t slot = host.size();
        written.push_back({0, MemLine()});
        env.hm.on_accept = [&env, line, hook, &host, &written, slot](HmAccess& a) {
          if (hook) hook(a);
          if (a.write && host.size() > slot && host[slot].get() == &a) written[slot] = {a.t_accepted, env.model.current(line)};
        };
        // The parked write waits for a free tracker, so the host write is ordered ahead of it (BI-E-10)
        if (r.with_write) env.model.host_write_first = [line](const HmAccess& a) { return a.line == line; };
        host.push_back(env.hm.write(line, env.rng.line(), index % 2 ? kFullMask : 0x0ff0'00ff'f00f'0ff0ull, false));
      }
      return host;
    };
    bool ok = run_round(env, index, r.what, r.reads, r.with_write, start, outcome);
    env.hm.on_accept = hook;
    env.model.host_write_first = nullptr;
    if (!ok) return false;
    index++;
  }
  env.chk.info("%u rounds, host accesses completed while the GOs were held in %u, %u passed reads checked", outcome.rounds,
               outcome.host_done_held, outcome.passed_reads);
  return env.drain();
}

// TWO HOST ACCESSES OF THE LINE IN CONSECUTIVE CYCLES
// The second request is presented in the cycle after the first one's
// handshake: read then write, write then read, and two writes.

HDC_TEST(self_snoop_order_back_to_back) {
  setup(env);
  if (!env.start()) return false;
  auto hook = env.hm.on_accept;
  Outcome outcome;
  struct Pair {
    bool first_write, second_write;
    const char* what;
  };
  const Pair pairs[] = {{false, true, "host read, then host write"},
                        {true, false, "host write, then host read"},
                        {true, true, "two host writes"}};
  unsigned index = 0, consecutive = 0;
  for (const Pair& p : pairs) {
    std::vector<HmAccessPtr> host;
    auto start = [&](uint64_t line, std::vector<std::pair<uint64_t, MemLine>>& written) {
      host.clear();
      written.assign(2, {0, MemLine()});
      env.hm.on_accept = [&env, line, hook, &host, &written, &p](HmAccess& a) {
        if (hook) hook(a);
        for (size_t n = 0; n < host.size(); n++)
          if (host[n].get() == &a && a.write) written[n] = {a.t_accepted, env.model.current(line)};
        // The second access is queued at the first one's handshake
        if (host.size() == 1 && host[0].get() == &a)
          host.push_back(p.second_write ? env.hm.write(line, env.rng.line(), kFullMask, false) : env.hm.read(line));
      };
      host.push_back(p.first_write ? env.hm.write(line, env.rng.line(), 0x00ff'ff00'0f0f'f0f0ull, false) : env.hm.read(line));
      env.wait_for([&] { return host.size() == 2 && host[1]->accepted; }, 2000, "both host handshakes");
      return host;
    };
    bool ok = run_round(env, index, p.what, 3, false, start, outcome);
    env.hm.on_accept = hook;
    if (!ok) return false;
    if (host.size() == 2 && host[1]->t_accepted == host[0]->t_accepted + 1) consecutive++;
    index++;
  }
  env.chk.check(consecutive > 0, "no pair of host accesses was accepted in consecutive cycles, the case did not run");
  env.chk.info("%u rounds, %u pairs in consecutive cycles, host accesses completed while the GOs were held in %u, %u passed reads "
               "checked",
               outcome.rounds, consecutive, outcome.host_done_held, outcome.passed_reads);
  return env.drain();
}

// A DEVICE WRITE COMPLETED BEFORE A HOST READ (BI-E-14)
// The host read is sent in the cycle after the write's B handshake and must
// return the write. The write goes to an E line or misses, while every port
// tracker waits, and a read of the line from the same port follows it.

HDC_TEST(self_snoop_order_written_before_read) {
  setup(env);
  if (!env.start()) return false;
  struct Case {
    bool cached;
    bool full;
    const char* what;
  };
  const Case cases[] = {{true, false, "partial write to an E line"},
                        {false, false, "partial write miss"},
                        {false, true, "full-line write miss"}};
  unsigned index = 0;
  for (const Case& c : cases) {
    uint64_t line = device_line(env, 16 + index);
    if (c.cached) {
      read_line(env, line, 0, 3);
      if (!env.quiesce()) return false;
    }
    Held held;
    if (!hold_bank(env, 8 + index, held)) return false;
    AxiTxnPtr write = write_line(env, line, 0, 15, c.full);
    AxiTxnPtr read = read_line(env, line, 0, 14);
    HmAccessPtr host;
    MemLine after_write;
    uint64_t released = 0;
    bool ok = env.wait_for(
        [&] {
          if (!released && env.cycle() > held.since + kHold) {
            env.host.knobs.hold_go = false;
            released = env.cycle();
          }
          if (write->done && !host) {
            after_write = env.model.current(line);
            host = env.hm.read(line);
          }
          return host && host->done && read->done && all_done(held.misses, {});
        },
        kLimit, "the write, the parked read and the host read");
    env.host.knobs.hold_go = false;
    if (!ok) return false;
    env.chk.check(host->t_accepted > write->t_done, "%s: host read accepted at %llu, not after the B handshake at %llu", c.what,
                  (unsigned long long)host->t_accepted, (unsigned long long)write->t_done);
    env.chk.check(host->cpl_poison || host->cpl_data == after_write.data,
                  "%s: host read of line 0x%llx accepted after the write's B handshake returned a line without the write", c.what,
                  (unsigned long long)line);
    env.chk.info("%s: B at %llu %s the GOs were let go, host read done at %llu", c.what, (unsigned long long)write->t_done,
                 released && write->t_done > released ? "after" : "before", (unsigned long long)host->t_done);
    if (!env.quiesce()) return false;
    index++;
  }
  return env.drain();
}

}  // namespace hdc
