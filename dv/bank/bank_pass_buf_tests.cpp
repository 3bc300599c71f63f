#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;
using hdc::Line;

namespace {

// Arbiter classes as the probes number them
enum Class : unsigned { kSnoopClass = 0, kSelfSnoopClass = 3, kPortClass = 4, kMaintClass = 5 };

// Why a pass accepted at its port was not taken into stage 1 in a cycle
enum Cause : unsigned {
  kHeldBlocked = 1,   // stage 1 held for a tag write
  kHeldDrain = 2,     // its set drains for a snoop sent back, or it is that snoop
  kHeldAged = 4,      // a class that has waited too long went first
  kHeldPriority = 8,  // a class ahead of it went first
};

constexpr unsigned kBusyDepth = 3;  // port requests kept queued while the ports are kept busy

// Sets are spread so that no set holds more lines than it has ways
unsigned set_at(const Env& env, uint64_t number) { return unsigned(number % env.geo_.sets()); }

unsigned lookup(const std::map<uint64_t, unsigned>& counts, uint64_t line) {
  auto found = counts.find(line);
  return found == counts.end() ? 0 : found->second;
}

bool saw(const Snoop& snp, unsigned result) {
  for (unsigned seen : snp.results)
    if (seen == result) return true;
  return false;
}

Op& serial_read(Env& env, uint64_t line, unsigned port = 0) {
  Op& op = env.read(line, port);
  env.drain(kDrain);
  return op;
}

// A fresh host-memory line in a state, by port traffic alone
void host_state(Env& env, uint64_t line, unsigned state) {
  if (state == kStateI) return;
  if (state == kStateM) {
    env.write_random(line, 0, true);
  } else {
    env.knobs.go_e_for_shared = state == kStateE ? 1.0 : 0.0;
    env.read(line, 0);
  }
  env.drain(kDrain);
  env.knobs.go_e_for_shared = 0.0;
}

// A fresh device-bias line, M when dirty and E otherwise
void device_state(Env& env, uint64_t line, bool dirty) {
  if (dirty)
    env.write_random(line, 0, true);
  else
    env.read(line, 0);
  env.drain(kDrain);
}

// The causes seen in each cycle that an accepted pass waited in its buffer,
// those of its handshake cycle, and the cycles it waited, by pass id
struct Holds {
  std::map<uint64_t, unsigned> causes;
  std::map<uint64_t, unsigned> arrival;
  std::map<uint64_t, unsigned> cycles;

  unsigned of(uint64_t id) const { return lookup(causes, id); }
  unsigned at_arrival(uint64_t id) const { return lookup(arrival, id); }
  unsigned waited(uint64_t id) const { return lookup(cycles, id); }
};

unsigned causes_now(Env& env, unsigned cls) {
  Vhdc_bank_tb& t = *env.top();
  unsigned grant = t.probe_arb_grant_o, aged = t.probe_arb_aged_o, held = t.probe_arb_held_o;
  unsigned others = grant & ~(1u << cls);
  unsigned causes = 0;
  if (t.probe_arb_block_o) causes |= kHeldBlocked;
  if (((held >> cls) & 1) || (cls == kSnoopClass && t.probe_arb_snoop_waits_o)) causes |= kHeldDrain;
  if (others & aged) causes |= kHeldAged;
  if (others & ~aged) causes |= kHeldPriority;
  return causes;
}

void record_hold(Env& env, Holds& holds, uint64_t id, uint64_t accepted, unsigned cls) {
  unsigned causes = causes_now(env, cls);
  holds.causes[id] |= causes;
  holds.cycles[id]++;
  if (accepted == env.now()) holds.arrival[id] = causes;
}

// Called once a cycle after the sample: a pass accepted and not taken in this
// cycle waits in its buffer
void watch_holds(Env& env, Holds& holds) {
  uint64_t now = env.now();
  for (auto& entry : env.snoops()) {
    const Snoop& snp = entry.second;
    if (snp.state == Snoop::kBank && !snp.take_cycle && snp.accept_cycle <= now)
      record_hold(env, holds, snp.id, snp.accept_cycle, kSnoopClass);
  }
  for (auto& entry : env.self_snoops()) {
    const SelfSnoop& ss = entry.second;
    if (ss.state == SelfSnoop::kBank && !ss.take_cycle && ss.accept_cycle <= now)
      record_hold(env, holds, ss.id, ss.accept_cycle, kSelfSnoopClass);
  }
  for (auto& entry : env.maint_passes()) {
    const MaintPass& pass = entry.second;
    if (pass.state == MaintPass::kBank && !pass.take_cycle && pass.accept_cycle <= now)
      record_hold(env, holds, pass.id, pass.accept_cycle, kMaintClass);
  }
}

// Reads of resident lines kept queued at the ports every cycle while on,
// so the port class is ready in every cycle and a maintenance pass behind it
// goes only once it has waited too long
struct PortStream {
  std::vector<uint64_t> lines;
  bool on = false;

  void fill(Env& env, unsigned set, uint64_t first) {
    for (unsigned i = 0; i < env.geo_.ways / 2; i++) {
      lines.push_back(env.host_line(set, first + i));
      env.read(lines.back(), i % env.geo_.ports);
    }
    env.drain(kDrain);
  }

  void feed(Env& env) {
    if (!on) return;
    while (env.queued() < kBusyDepth)
      env.read(lines[env.rng.below(lines.size())], unsigned(env.rng.below(env.geo_.ports)));
  }
};

// Reads of fresh lines of four sets, whose installs and evictions write the
// tag rows and so hold stage 1 now and then
struct MissStream {
  unsigned first_set = 0;
  uint64_t next = 0;
  bool on = false;

  void feed(Env& env) {
    if (!on) return;
    while (env.queued() < kBusyDepth) {
      env.read(env.host_line(set_at(env, first_set + next % 4), 20000 + next), unsigned(next % env.geo_.ports));
      next++;
    }
  }
};

// Sets of the lines a test passes over, clear of the streams' sets
constexpr unsigned kLineSets = 90;
constexpr unsigned kMissSets = 112;
constexpr unsigned kStreamSet = 120;

// The snoop's final answer from the snoop table, for the line's state in the model before it
bool check_snoop(Env& env, const Snoop& snp, unsigned state, const char* where) {
  SnoopOutcome want = snoop_table(state, snp.op);
  bool answered = snp.state == Snoop::kDone && !snp.results.empty() && snp.results.back() == kSnrAnswer;
  return env.chk.check(answered && snp.rsp == want.rsp && snp.forwards == want.data,
                       "%s: %s of line %llx in %s answered %s%s, expected %s", where, snp_name(snp.op),
                       (unsigned long long)snp.addr, state_name(state), answered ? rsp_name(snp.rsp) : "nothing",
                       snp.forwards ? " with data" : "", rsp_name(want.rsp));
}

// A self-snoop read answers from the cache only for an M line, with the line
// the model held when the bank took it
bool check_ss_read(Env& env, const SelfSnoop& ss, const char* where) {
  bool m_line = ss.state_before == kStateM;
  bool ok = env.chk.check(ss.state == SelfSnoop::kDone && ss.take_cycle && ss.m_data == m_line,
                          "%s: self-snoop read of line %llx in %s: m_data %d", where, (unsigned long long)ss.addr,
                          state_name(ss.state_before), ss.m_data);
  if (ok && m_line)
    ok = env.chk.check(ss.result.data == ss.before.data && ss.result.poison == ss.before.poison,
                       "%s: self-snoop read of M line %llx returned other data than the model's", where,
                       (unsigned long long)ss.addr);
  return ok;
}

// Victim entries of a line made from a cycle's mark of the victim log on
unsigned victims_of(const Env& env, uint64_t line, size_t mark, unsigned* kind) {
  unsigned made = 0;
  for (size_t i = mark; i < env.vb_log.size(); i++) {
    if (env.vb_log[i].second != line) continue;
    made++;
    *kind = env.vb_log[i].first;
  }
  return made;
}

// A flush or invalidation of a host line: the victim entry the model's state
// asks for, and the line gone, so a read fills it again
bool check_line_pass(Env& env, const MaintPass& pass, unsigned state, size_t mark, const char* where) {
  unsigned kind = 0;
  unsigned made = victims_of(env, pass.addr, mark, &kind);
  int want = -1;
  if (pass.op == kMopFlush && state == kStateM) want = kVbDirtyHost;
  if (pass.op == kMopFlush && state == kStateE) want = kVbCleanNotice;
  bool ok = env.chk.check(pass.state == MaintPass::kDone && pass.take_cycle >= pass.accept_cycle,
                          "%s: pass of line %llx not done", where, (unsigned long long)pass.addr);
  ok = env.chk.check(want < 0 ? made == 0 : made == 1 && kind == unsigned(want),
                     "%s: %s of line %llx in %s made %u victim entries of kind %u", where,
                     pass.op == kMopFlush ? "flush" : "inval", (unsigned long long)pass.addr, state_name(state), made,
                     kind) && ok;
  env.wait_vb_empty(kDrain);
  unsigned fills = lookup(env.fills, pass.addr);
  serial_read(env, pass.addr);
  return env.chk.check(lookup(env.fills, pass.addr) > fills, "%s: line %llx still held after its %s", where,
                       (unsigned long long)pass.addr, pass.op == kMopFlush ? "flush" : "inval") && ok;
}

// Passes sent among the installs of a miss stream in each round, and the rounds
constexpr unsigned kMissPasses = 12, kMissRounds = 8;

// Cycles after a maintenance pass's handshake in which it may go first for
// having waited too long behind a stream of port reads
constexpr unsigned kAgedFirst = 12, kAgedLast = 22;

}  // namespace

// SNOOPS HELD IN THE BUFFER
// A snoop arrives in a cycle in which stage 1 is held for a tag write of a
// miss stream's installs and evictions, or in which a maintenance pass that
// has waited too long behind port reads goes first. It is accepted, held and
// taken later, and answered as the model's state of its line gives.
bool test_pass_buf_snoop(Env& env) {
  start(env);
  Holds holds;
  PortStream stream;
  MissStream misses;
  misses.first_set = kMissSets;
  stream.fill(env, kStreamSet, 3000);
  env.on_cycle = [&] {
    stream.feed(env);
    misses.feed(env);
    watch_holds(env, holds);
  };

  unsigned blocked = 0, aged = 0;
  uint64_t index = 0;
  for (unsigned round = 0; round < kMissRounds && !blocked; round++) {
    std::vector<uint64_t> lines;
    std::vector<unsigned> states;
    for (unsigned i = 0; i < kMissPasses; i++) {
      lines.push_back(env.host_line(set_at(env, index % kLineSets), 200 + index));
      states.push_back(unsigned(index % 4));
      host_state(env, lines.back(), states.back());
      index++;
    }
    misses.on = true;
    env.steps(60);
    std::vector<Snoop*> sent;
    for (unsigned i = 0; i < kMissPasses; i++) sent.push_back(&env.snoop(lines[i], i % 3, env.now() + 3 * i));
    env.run_until([&] { return env.snoops_open() == 0; }, 4000, "the snoops among the misses");
    misses.on = false;
    env.drain(kDrain);
    for (unsigned i = 0; i < kMissPasses; i++) {
      check_snoop(env, *sent[i], states[i], "snoop among misses");
      if (holds.at_arrival(sent[i]->id) & kHeldBlocked) blocked++;
    }
  }

  for (unsigned offset = kAgedFirst; offset <= kAgedLast; offset++) {
    uint64_t victim = env.host_line(set_at(env, index % kLineSets), 300 + index);
    index++;
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 400 + index);
    unsigned state = unsigned(index % 4);
    unsigned op = unsigned(index % 3);
    index++;
    host_state(env, victim, kStateM);
    host_state(env, line, state);
    stream.on = true;
    env.steps(4);
    MaintPass& pass = env.maint(kMopFlush, victim);
    env.run_until([&] { return pass.accept_cycle != 0; }, 100, "the flush");
    Snoop& snp = env.snoop(line, op, pass.accept_cycle + offset);
    env.run_until([&] { return snp.state == Snoop::kDone; }, 2000, "the snoop");
    stream.on = false;
    env.drain(kDrain);
    check_snoop(env, snp, state, "snoop beside an aged flush");
    if (holds.at_arrival(snp.id) & kHeldAged) aged++;
  }
  env.on_cycle = nullptr;

  unsigned held = 0;
  for (const auto& entry : env.snoops())
    if (holds.waited(entry.first)) held++;
  env.chk.info("%u snoops waited in the buffer, %u arrived while stage 1 was held, %u beside an aged class", held,
               blocked, aged);
  env.chk.check(blocked > 0, "no snoop arrived while stage 1 was held for a tag write");
  env.chk.check(aged > 0, "no snoop arrived while an aged maintenance pass went first");
  return finish(env);
}

// SELF-SNOOPS HELD IN THE BUFFER
// A snoop sent back by a write hit of its set comes again while port reads
// keep the set busy, and waits for the set to drain. A self-snoop of the set
// that arrives with it is held back with the set, waits in its buffer and is
// taken after the snoop. A self-snoop that arrives in the cycle of a snoop
// waits one cycle behind it.
bool test_pass_buf_self_snoop(Env& env) {
  start(env);
  Holds holds;
  const unsigned set = set_at(env, 100);
  PortStream stream;
  stream.fill(env, set, 5000);
  SelfSnoop* ss = nullptr;
  Snoop* snp = nullptr;
  uint64_t ss_line = 0;
  bool ss_write = false;
  env.on_cycle = [&] {
    stream.feed(env);
    watch_holds(env, holds);
    if (snp && !ss && snp->retries > 0 && snp->state == Snoop::kIssue)
      ss = &env.self_snoop(ss_line, ss_write, env.rng.line(), hdc::kFullMask, false, env.now() + 1);
  };

  unsigned drained = 0, rounds = 0;
  for (unsigned round = 0; round < 24 && drained < 4; round++) {
    for (unsigned offset = 0; offset < 4 && drained < 4; offset++) {
      rounds++;
      uint64_t hit = env.host_line(set, 5100 + rounds);
      uint64_t line = env.host_line(set, 5200 + rounds);
      ss_line = env.dev_line(set, 5300 + rounds, true);
      ss_write = rounds % 2 == 0;
      unsigned state = kStateE + rounds % 2;
      host_state(env, hit, kStateE);
      host_state(env, line, state);
      device_state(env, ss_line, rounds % 3 != 0);
      ss = nullptr;
      stream.on = true;
      env.steps(4);
      Op& write = env.write_random(hit, 1, true);
      env.run_until([&] { return write.accepted; }, 100, "the write hit");
      snp = &env.snoop(line, unsigned(rounds % 3), env.now() + 1 + offset);
      env.run_until([&] { return snp->state == Snoop::kDone && (!ss || ss->state != SelfSnoop::kQueued); }, 4000,
                    "the snoop");
      env.run_until([&] { return !ss || ss->take_cycle != 0; }, 4000, "the self-snoop");
      stream.on = false;
      env.drain(kDrain);
      check_snoop(env, *snp, state, "snoop sent back in a busy set");
      snp = nullptr;
      if (ss) {
        if (!ss_write) check_ss_read(env, *ss, "self-snoop in a draining set");
        if (holds.at_arrival(ss->id) & kHeldDrain) drained++;
      }
      // The set keeps room for the next round's lines
      for (uint64_t old : {hit, line, ss_line}) env.maint(kMopInval, old);
      env.drain(kDrain);
    }
  }

  // A self-snoop and a snoop in one cycle
  unsigned behind = 0;
  for (unsigned i = 0; i < 8; i++) {
    uint64_t line = env.host_line(set_at(env, 2 * i), 6000 + i);
    uint64_t dev = env.dev_line(set_at(env, 2 * i + 1), 6100 + i, true);
    unsigned state = kStateS + i % 3;
    host_state(env, line, state);
    device_state(env, dev, i % 2 == 0);
    uint64_t at = env.now() + 2;
    Snoop& first = env.snoop(line, i % 3, at);
    SelfSnoop& second = env.self_snoop(dev, false, env.rng.line(), hdc::kFullMask, false, at);
    env.drain(kDrain);
    check_snoop(env, first, state, "snoop beside a self-snoop");
    check_ss_read(env, second, "self-snoop beside a snoop");
    bool waited = second.accept_cycle == first.accept_cycle && second.take_cycle == first.take_cycle + 1 &&
                  (holds.at_arrival(second.id) & kHeldPriority);
    if (waited) behind++;
  }
  env.on_cycle = nullptr;

  env.chk.info("%u self-snoops held while their set drained in %u rounds, %u of 8 behind a snoop of their cycle",
               drained, rounds, behind);
  env.chk.check(drained > 0, "no self-snoop waited in its buffer while its set drained for a snoop");
  env.chk.check(behind == 8, "%u of 8 self-snoops accepted beside a snoop waited one cycle behind it", behind);
  return finish(env);
}

// MAINTENANCE PASSES HELD IN THE BUFFER
// A flush or invalidation arrives while port reads keep the port class ready
// in every cycle, so it waits in its buffer until it has waited too long, or
// arrives in a cycle in which stage 1 is held for a tag write of a miss
// stream. Its victim entry follows the model's state of the line when the
// bank took it.
bool test_pass_buf_maint(Env& env) {
  start(env);
  Holds holds;
  PortStream stream;
  MissStream misses;
  misses.first_set = kMissSets;
  stream.fill(env, kStreamSet, 7000);
  env.on_cycle = [&] {
    stream.feed(env);
    misses.feed(env);
    watch_holds(env, holds);
  };

  unsigned behind_ports = 0, blocked = 0, longest = 0;
  uint64_t index = 0;
  for (unsigned round = 0; round < 6; round++) {
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 8000 + index);
    index++;
    unsigned op = round % 2 ? kMopInval : kMopFlush;
    unsigned state = (round / 2) % 2 ? kStateM : kStateE;
    host_state(env, line, state);
    env.wait_vb_empty(kDrain);
    size_t mark = env.vb_log.size();
    stream.on = true;
    env.steps(4);
    MaintPass& pass = env.maint(op, line);
    env.run_until([&] { return pass.state == MaintPass::kDone; }, 2000, "the pass");
    stream.on = false;
    env.drain(kDrain);
    check_line_pass(env, pass, state, mark, "pass behind port reads");
    // The age counter lets it through after 16 cycles at the most
    unsigned waited = holds.waited(pass.id);
    if ((holds.at_arrival(pass.id) & kHeldPriority) && !(holds.of(pass.id) & kHeldBlocked)) {
      behind_ports++;
      env.chk.check(waited <= 16, "%s pass waited %u cycles behind port reads", op == kMopFlush ? "flush" : "inval",
                    waited);
    }
    longest = std::max(longest, waited);
  }

  for (unsigned round = 0; round < kMissRounds && !blocked; round++) {
    for (unsigned i = 0; i < kMissPasses; i++) {
      uint64_t line = env.host_line(set_at(env, index % kLineSets), 9000 + index);
      unsigned state = kStateE + unsigned(index % 2);
      index++;
      host_state(env, line, state);
      env.wait_vb_empty(kDrain);
      size_t mark = env.vb_log.size();
      misses.on = true;
      env.steps(20 + i);
      MaintPass& pass = env.maint(kMopFlush, line);
      env.run_until([&] { return pass.state == MaintPass::kDone; }, 2000, "the flush among misses");
      misses.on = false;
      env.drain(kDrain);
      check_line_pass(env, pass, state, mark, "flush among misses");
      if (holds.at_arrival(pass.id) & kHeldBlocked) blocked++;
    }
  }
  env.on_cycle = nullptr;

  env.chk.info("%u of 6 passes waited behind port reads, %u cycles at the most, %u arrived while stage 1 was held",
               behind_ports, longest, blocked);
  env.chk.check(behind_ports == 6, "%u of 6 passes waited in their buffer behind port reads", behind_ports);
  env.chk.check(blocked > 0, "no maintenance pass arrived while stage 1 was held for a tag write");
  return finish(env);
}

// BACK-TO-BACK PASSES
// With the bank free, each pass enters stage 1 in its handshake cycle and the
// next one is accepted in the cycle after. Behind a pass held in its buffer,
// behind a snoop of its cycle or an aged maintenance pass, the next is
// accepted in the cycle after the held one is taken. A maintenance pass is
// accepted in the cycle after the previous one's done pulse.
bool test_pass_buf_back_to_back(Env& env) {
  start(env);
  Holds holds;
  PortStream stream;
  stream.fill(env, kStreamSet, 11000);
  env.on_cycle = [&] {
    stream.feed(env);
    watch_holds(env, holds);
  };
  uint64_t index = 0;

  // Free bank
  for (unsigned round = 0; round < 4; round++) {
    uint64_t a = env.host_line(set_at(env, index % kLineSets), 11100 + index);
    index++;
    uint64_t b = env.host_line(set_at(env, index % kLineSets), 11100 + index);
    index++;
    unsigned state_a = round % 4, state_b = (round + 1) % 4;
    host_state(env, a, state_a);
    host_state(env, b, state_b);
    uint64_t at = env.now() + 2;
    Snoop& first = env.snoop(a, round % 3, at);
    Snoop& second = env.snoop(b, (round + 1) % 3, at);
    env.drain(kDrain);
    check_snoop(env, first, state_a, "first of two snoops");
    check_snoop(env, second, state_b, "second of two snoops");
    env.chk.check(first.accept_cycle == at && first.take_cycle == at && second.accept_cycle == at + 1 &&
                      second.take_cycle == at + 1,
                  "two snoops presented from cycle %llu: accepted at +%lld and +%lld, taken at +%lld and +%lld",
                  (unsigned long long)at, (long long)(first.accept_cycle - at), (long long)(second.accept_cycle - at),
                  (long long)(first.take_cycle - at), (long long)(second.take_cycle - at));

    uint64_t c = env.dev_line(set_at(env, index % kLineSets), 2200 + index, true);
    index++;
    uint64_t d = env.dev_line(set_at(env, index % kLineSets), 2200 + index, true);
    index++;
    device_state(env, c, round % 2 == 0);
    device_state(env, d, round % 2 == 1);
    at = env.now() + 2;
    SelfSnoop& ss_first = env.self_snoop(c, false, env.rng.line(), hdc::kFullMask, false, at);
    SelfSnoop& ss_second = env.self_snoop(d, false, env.rng.line(), hdc::kFullMask, false, at);
    env.drain(kDrain);
    check_ss_read(env, ss_first, "first of two self-snoops");
    check_ss_read(env, ss_second, "second of two self-snoops");
    env.chk.check(ss_first.accept_cycle == at && ss_first.take_cycle == at && ss_second.accept_cycle == at + 1 &&
                      ss_second.take_cycle == at + 1,
                  "two self-snoops presented from cycle %llu: accepted at +%lld and +%lld, taken at +%lld and +%lld",
                  (unsigned long long)at, (long long)(ss_first.accept_cycle - at),
                  (long long)(ss_second.accept_cycle - at), (long long)(ss_first.take_cycle - at),
                  (long long)(ss_second.take_cycle - at));

    // Two self-snoops behind a snoop of their cycle: the first waits a cycle
    // in its buffer, and the second is accepted in the cycle after its take
    uint64_t g = env.host_line(set_at(env, index % kLineSets), 11250 + index);
    index++;
    uint64_t h = env.dev_line(set_at(env, index % kLineSets), 2300 + index, true);
    index++;
    uint64_t k = env.dev_line(set_at(env, index % kLineSets), 2300 + index, true);
    index++;
    unsigned state_g = (round + 2) % 4;
    host_state(env, g, state_g);
    device_state(env, h, round % 2 == 1);
    device_state(env, k, round % 2 == 0);
    at = env.now() + 2;
    Snoop& ahead = env.snoop(g, round % 3, at);
    SelfSnoop& held = env.self_snoop(h, false, env.rng.line(), hdc::kFullMask, false, at);
    SelfSnoop& behind = env.self_snoop(k, false, env.rng.line(), hdc::kFullMask, false, at);
    env.drain(kDrain);
    check_snoop(env, ahead, state_g, "snoop ahead of two self-snoops");
    check_ss_read(env, held, "self-snoop held behind a snoop");
    check_ss_read(env, behind, "self-snoop behind a held one");
    env.chk.check(held.accept_cycle == at && held.take_cycle == at + 1 && behind.accept_cycle == at + 2 &&
                      behind.take_cycle == at + 2,
                  "two self-snoops behind a snoop from cycle %llu: accepted at +%lld and +%lld, taken at +%lld and "
                  "+%lld",
                  (unsigned long long)at, (long long)(held.accept_cycle - at), (long long)(behind.accept_cycle - at),
                  (long long)(held.take_cycle - at), (long long)(behind.take_cycle - at));

    uint64_t e = env.host_line(set_at(env, index % kLineSets), 11300 + index);
    index++;
    uint64_t f = env.host_line(set_at(env, index % kLineSets), 11300 + index);
    index++;
    host_state(env, e, kStateM);
    host_state(env, f, kStateE);
    env.wait_vb_empty(kDrain);
    size_t mark = env.vb_log.size();
    MaintPass& flush_e = env.maint(kMopFlush, e);
    MaintPass& flush_f = env.maint(kMopFlush, f);
    env.drain(kDrain);
    env.chk.check(flush_e.take_cycle == flush_e.accept_cycle && flush_f.accept_cycle == flush_e.done_cycle + 1 &&
                      flush_f.take_cycle == flush_f.accept_cycle,
                  "two flushes: the second accepted %lld cycles after the first's done pulse, taken %lld after it",
                  (long long)(flush_f.accept_cycle - flush_e.done_cycle),
                  (long long)(flush_f.take_cycle - flush_f.accept_cycle));
    check_line_pass(env, flush_e, kStateM, mark, "first of two flushes");
    check_line_pass(env, flush_f, kStateE, mark, "second of two flushes");
  }

  // Behind a snoop held for an aged maintenance pass
  unsigned pairs = 0;
  for (unsigned offset = kAgedFirst; offset <= kAgedLast; offset++) {
    uint64_t victim = env.host_line(set_at(env, index % kLineSets), 11400 + index);
    index++;
    uint64_t a = env.host_line(set_at(env, index % kLineSets), 11500 + index);
    index++;
    uint64_t b = env.host_line(set_at(env, index % kLineSets), 11500 + index);
    index++;
    unsigned state_a = offset % 4, state_b = (offset + 2) % 4;
    host_state(env, victim, kStateE);
    host_state(env, a, state_a);
    host_state(env, b, state_b);
    stream.on = true;
    env.steps(4);
    MaintPass& pass = env.maint(kMopInval, victim);
    env.run_until([&] { return pass.accept_cycle != 0; }, 100, "the invalidation");
    Snoop& first = env.snoop(a, offset % 3, pass.accept_cycle + offset);
    Snoop& second = env.snoop(b, (offset + 1) % 3, pass.accept_cycle + offset);
    env.run_until([&] { return first.state == Snoop::kDone && second.state == Snoop::kDone; }, 2000, "the snoops");
    stream.on = false;
    env.drain(kDrain);
    check_snoop(env, first, state_a, "snoop held for an aged pass");
    check_snoop(env, second, state_b, "snoop behind a held snoop");
    if (!holds.waited(first.id)) continue;
    pairs++;
    env.chk.check(second.accept_cycle == first.take_cycle + 1 && second.take_cycle == second.accept_cycle,
                  "snoop behind one held %u cycles: accepted %lld cycles after its take, taken %lld after that",
                  holds.waited(first.id), (long long)(second.accept_cycle - first.take_cycle),
                  (long long)(second.take_cycle - second.accept_cycle));
  }
  env.on_cycle = nullptr;
  env.chk.info("%u snoops followed one held in the buffer", pairs);
  env.chk.check(pairs > 0, "no snoop was held in its buffer with another behind it");
  return finish(env);
}

// RESET WITH A FULL BUFFER
// A reset taken while a pass waits in its buffer drops it: nothing enters
// stage 1 after the reset that was not accepted after it, and nothing is
// answered for it. The readies stay low until the bank is initialized and
// rise in the cycle after init_done_o.
namespace {

bool check_readies_after_reset(Env& env) {
  Vhdc_bank_tb& t = *env.top();
  bool ok = true;
  uint64_t start = env.now();
  bool init_seen = false;
  while (env.now() - start < 2000) {
    env.step();
    bool ready = t.snp_ready_o || t.ss_ready_o || t.maint_ready_o;
    if (!init_seen) {
      ok = env.chk.check(!ready, "a pass ready with init_done_o low, %llu cycles after reset",
                         (unsigned long long)(env.now() - start)) && ok;
      if (t.init_done_o) init_seen = true;
      continue;
    }
    return env.chk.check(t.snp_ready_o && t.ss_ready_o && t.maint_ready_o,
                         "readies %d %d %d in the cycle after init_done_o", int(t.snp_ready_o), int(t.ss_ready_o),
                         int(t.maint_ready_o)) && ok;
  }
  return env.chk.check(false, "init_done_o not seen after reset");
}

}  // namespace

bool test_pass_buf_reset(Env& env) {
  start(env);
  Holds holds;
  PortStream stream;
  stream.fill(env, kStreamSet, 13000);
  env.on_cycle = [&] {
    stream.feed(env);
    watch_holds(env, holds);
  };
  uint64_t index = 0;
  unsigned resets = 0;

  auto reset = [&](const char* what) {
    env.chk.info("reset with a %s held in its buffer at cycle %llu", what, (unsigned long long)env.now());
    stream.on = false;
    env.reset_pulse(4);
    check_readies_after_reset(env);
    env.init_cycle = env.now();
    stream.lines.clear();
    stream.fill(env, kStreamSet, 13000 + 100 * ++resets);
  };

  // A maintenance pass behind port reads
  {
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 13500 + index);
    index++;
    host_state(env, line, kStateM);
    stream.on = true;
    env.steps(4);
    MaintPass& pass = env.maint(kMopFlush, line);
    if (env.run_until([&] { return pass.accept_cycle != 0 && !pass.take_cycle && holds.waited(pass.id) >= 2; }, 100,
                      "the flush to wait in its buffer"))
      reset("maintenance pass");
  }

  // A self-snoop beside a snoop of its cycle
  {
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 13600 + index);
    index++;
    uint64_t dev = env.dev_line(set_at(env, index % kLineSets), 2600 + index, true);
    index++;
    host_state(env, line, kStateE);
    device_state(env, dev, true);
    uint64_t at = env.now() + 2;
    env.snoop(line, kSnpInv, at);
    SelfSnoop& ss = env.self_snoop(dev, true, env.rng.line(), hdc::kFullMask, false, at);
    if (env.run_until([&] { return ss.accept_cycle != 0 && !ss.take_cycle; }, 100, "the self-snoop to wait"))
      reset("self-snoop");
  }

  // A snoop beside an aged maintenance pass, at offsets until one is held
  bool snoop_reset = false;
  for (unsigned offset = kAgedFirst; offset <= kAgedLast && !snoop_reset; offset++) {
    uint64_t victim = env.host_line(set_at(env, index % kLineSets), 13700 + index);
    index++;
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 13700 + index);
    index++;
    host_state(env, victim, kStateE);
    host_state(env, line, kStateM);
    stream.on = true;
    env.steps(4);
    MaintPass& pass = env.maint(kMopFlush, victim);
    env.run_until([&] { return pass.accept_cycle != 0; }, 100, "the flush");
    Snoop& snp = env.snoop(line, kSnpData, pass.accept_cycle + offset);
    while (snp.state != Snoop::kDone && env.now() < pass.accept_cycle + 200) {
      env.step();
      if (snp.state == Snoop::kBank && !snp.take_cycle) {
        reset("snoop");
        snoop_reset = true;
        break;
      }
    }
    if (!snoop_reset) {
      stream.on = false;
      env.drain(kDrain);
    }
  }
  env.chk.check(snoop_reset, "no snoop waited in its buffer beside an aged maintenance pass");

  // The bank works on after the resets
  for (unsigned i = 0; i < 4; i++) {
    uint64_t line = env.host_line(set_at(env, index % kLineSets), 13800 + index);
    index++;
    uint64_t dev = env.dev_line(set_at(env, index % kLineSets), 2800 + index, true);
    index++;
    unsigned state = i % 4;
    host_state(env, line, state);
    device_state(env, dev, i % 2 == 0);
    Snoop& snp = env.snoop(line, i % 3);
    SelfSnoop& ss = env.self_snoop(dev, false, env.rng.line(), hdc::kFullMask);
    env.drain(kDrain);
    check_snoop(env, snp, state, "snoop after the resets");
    check_ss_read(env, ss, "self-snoop after the resets");
  }
  env.on_cycle = nullptr;
  env.chk.check(resets == 3, "%u of 3 resets taken with a pass in its buffer", resets);
  return finish(env);
}
