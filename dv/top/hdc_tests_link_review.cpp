#include <functional>

#include "hdc_tb.h"

namespace hdc {

namespace {

// HELPERS

unsigned max_size() { return kLarge ? 6 : 5; }
unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }

uint64_t host_line(unsigned n) { return (kHostBase >> kLineShift) + 0x20000 + n; }

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port, unsigned id, unsigned cache = 0xf) {
  return env.read(port, id, line << kLineShift, line_beats(), max_size(), kIncr, cache);
}

AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port, unsigned id, bool full = true) {
  if (full) return env.write(port, id, line << kLineShift, line_beats(), max_size(), kIncr, 0.0, true);
  return env.write(port, id, (line << kLineShift) + 24, 0, 3, kIncr, 0.0, true);
}

// A fault test raises errors on purpose. They are taken back only when they are
// every error of the run, so that any other error still fails the test.
bool take_back(Env& env, size_t flagged, const char* what) {
  unsigned errors = env.chk.errors;
  if (!env.chk.check(errors == flagged, "%u errors in the run, %zu of them the %s flagged", errors, flagged, what)) return false;
  env.chk.info("%zu %s flagged as the fault of this test, taken back", flagged, what);
  env.chk.errors = 0;
  return true;
}

// Hooks chained onto any that the environment already set
void watch_requests(Env& env, std::function<void(unsigned, unsigned, uint64_t)> fn) {
  auto earlier = env.host.on_request;
  env.host.on_request = [earlier, fn](unsigned op, unsigned tag, uint64_t line) {
    if (earlier) earlier(op, tag, line);
    fn(op, tag, line);
  };
}

void watch_responses(Env& env, std::function<void(unsigned, unsigned, uint64_t)> fn) {
  auto earlier = env.host.on_response;
  env.host.on_response = [earlier, fn](unsigned op, unsigned tag, uint64_t line) {
    if (earlier) earlier(op, tag, line);
    fn(op, tag, line);
  };
}

}  // namespace

// SNOOP AHEAD OF A GO
// A write miss gets GO-M, and the link keeps every response 80 cycles. The host
// snoops the line 20 cycles after it sent the GO. The snoop must wait for the GO,
// and is then answered from the installed M line. With the fault that lets the
// snoop pass, the device answers RspIHitI from the old state (design review row 16),
// and the host link model must flag the snoop.

struct OvertakeCase {
  bool fault = false;
  uint64_t line = 0;
  uint64_t snoop_queued = 0;
  uint64_t go_seen = 0;
  SnoopRecord answer;
};

static bool snoop_behind_delayed_go(Env& env, OvertakeCase& c) {
  env.host.knobs.fault_snoop_passes = c.fault;
  auto request_hook = env.host.on_request;
  auto response_hook = env.host.on_response;
  uint64_t requested = 0;
  watch_requests(env, [&](unsigned op, unsigned, uint64_t line) {
    if (line == c.line && op == kRdOwn) requested = env.cycle();
  });
  watch_responses(env, [&](unsigned op, unsigned, uint64_t line) {
    if (line == c.line && op == kGoM && !c.go_seen) c.go_seen = env.cycle();
  });
  AxiTxnPtr t = write_line(env, c.line, 0, 1);
  if (!env.wait_for([&] { return requested != 0; }, 2000, "the RdOwn of the line")) return false;

  uint64_t go_sent = requested + env.host.knobs.latency;
  if (!env.wait_for([&] { return env.cycle() >= go_sent + 20; }, 1000, "the GO to enter the link")) return false;
  env.chk.check(c.go_seen == 0, "GO-M of line 0x%llx reached the device %llu cycles after the home sent it, before the snoop",
                (unsigned long long)c.line, (unsigned long long)(c.go_seen - go_sent));
  size_t before = env.host.snoop_log.size();
  c.snoop_queued = env.cycle();
  if (!env.chk.check(env.host.snoop(kSnpInv, c.line), "the host model could not snoop line 0x%llx", (unsigned long long)c.line))
    return false;
  if (!env.wait_for([&] { return env.host.snoop_log.size() > before && t->done; }, 4000, "the snoop answer and the write"))
    return false;
  c.answer = env.host.snoop_log.back();
  env.host.on_request = request_hook;
  env.host.on_response = response_hook;
  env.host.knobs.fault_snoop_passes = false;
  return env.quiesce();
}

HDC_TEST(snoop_overtakes_go_flagged) {
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 0;
  env.host.knobs.data_first = 0.0;
  env.host.knobs.gap = 150;
  env.host.knobs.go_m_for_own = 1.0;
  env.host.knobs.response_delay = 80;
  if (!env.start()) return false;

  // Order kept: the snoop waits for the GO and meets the installed M line
  OvertakeCase kept;
  kept.line = host_line(1);
  uint64_t held = env.host.snoops_held;
  if (!snoop_behind_delayed_go(env, kept)) return false;
  env.chk.check(env.host.snoops_held > held, "the snoop of line 0x%llx was not held behind its GO",
                (unsigned long long)kept.line);
  env.chk.check(kept.answer.t_sent >= kept.go_seen, "the snoop reached the device at %llu, the GO at %llu",
                (unsigned long long)kept.answer.t_sent, (unsigned long long)kept.go_seen);
  env.chk.check(kept.answer.rsp == kRspIFwdM, "SnpInv of line 0x%llx behind its GO-M answered %s, expected RspIFwdM",
                (unsigned long long)kept.line, d2h_rsp_name(kept.answer.rsp));
  env.chk.info("order kept: snoop queued at %llu, seen at %llu with the GO at %llu, answered %s",
               (unsigned long long)kept.snoop_queued, (unsigned long long)kept.answer.t_sent, (unsigned long long)kept.go_seen,
               d2h_rsp_name(kept.answer.rsp));
  if (env.chk.errors) return false;

  // Fault: the snoop passes the GO and must be flagged
  OvertakeCase passed;
  passed.fault = true;
  passed.line = host_line(2);
  if (!snoop_behind_delayed_go(env, passed)) return false;
  const auto& flags = env.host.overtaking_snoops;
  env.chk.info("snoop sent at %llu, seen at %llu, GO seen at %llu, answered %s", (unsigned long long)passed.snoop_queued,
               (unsigned long long)passed.answer.t_sent, (unsigned long long)passed.go_seen, d2h_rsp_name(passed.answer.rsp));
  bool flagged = flags.size() == 1 && flags[0].line == passed.line && flags[0].snoop_tag == passed.answer.tag &&
                 flags[0].response_op == kGoM && flags[0].queued < flags[0].snoop_queued &&
                 flags[0].snoop_queued == passed.snoop_queued && flags[0].cycle == passed.answer.t_sent;
  if (!env.chk.check(flagged, "the snoop that passed GO-M of line 0x%llx was not flagged alone (%zu flagged)",
                     (unsigned long long)passed.line, flags.size()))
    return false;
  env.chk.check(passed.answer.t_sent < passed.go_seen, "the faulty link did not deliver the snoop ahead of the GO");
  env.chk.check(passed.answer.rsp == kRspIHitI, "SnpInv of line 0x%llx ahead of its GO-M answered %s, expected RspIHitI",
                (unsigned long long)passed.line, d2h_rsp_name(passed.answer.rsp));
  if (!take_back(env, flags.size(), "overtaking snoop")) return false;
  return env.drain();
}

// SNOOPS AMONG DELAYED RESPONSES
// Random reads and writes crowd a few sets of host memory, and the host snoops
// their lines before and after their GOs while the link keeps every response 60
// cycles. Many snoops then wait behind a response of their line, and the check
// of HP-E-26 must stay quiet.
HDC_TEST(snoops_behind_delayed_responses) {
  env.host.knobs.latency = 60;
  env.host.knobs.jitter = 40;
  env.host.knobs.gap = 30;
  env.host.knobs.data_first = 0.5;
  env.host.knobs.go_e_for_shared = 0.3;
  env.host.knobs.evict_latency = 30;
  env.host.knobs.response_delay = 60;
  if (!env.start()) return false;

  std::vector<uint64_t> lines;
  uint64_t stride = env.build.sets();
  for (unsigned set = 0; set < 4; set++)
    for (unsigned way = 0; way < env.build.ways + 4; way++) lines.push_back(host_line(0x1000 + 29 * set) + way * stride);
  env.host.snoop_lines = lines;
  env.host.knobs.snoop_rate = 0.2;
  env.host.knobs.snoop_before_go = 0.3;

  // Traffic runs until enough snoops were held, within a cycle budget
  const unsigned min_bursts = 1200, min_held = 30, min_snoops = 300;
  const uint64_t budget = env.cycle() + 60000;
  unsigned issued = 0;
  auto enough = [&] {
    return issued >= min_bursts && env.host.snoops_held >= min_held && env.host.snoop_log.size() >= min_snoops;
  };
  while (!enough() && env.cycle() < budget && !env.chk.stop()) {
    for (unsigned p = 0; p < kPorts; p++) {
      if (env.ports[p]->reads_in_flight() + env.ports[p]->writes_in_flight() > 16) continue;
      env.random_burst(p, env.rng.chance(0.45), lines);
      issued++;
    }
    env.cycles(1 + env.rng.below(6));
  }
  env.host.knobs.snoop_rate = 0;
  if (!env.quiesce(400000)) return false;

  env.chk.info("%u bursts, %llu host requests, %zu snoops answered, %llu held behind a response, %llu to dirty victims", issued,
               (unsigned long long)env.host.requests, env.host.snoop_log.size(), (unsigned long long)env.host.snoops_held,
               (unsigned long long)env.host.snoops_to_victims);
  env.chk.check(enough(), "too few snoops (%zu) or snoops held behind a response (%llu) to count", env.host.snoop_log.size(),
                (unsigned long long)env.host.snoops_held);
  return env.drain();
}

// RECEIVE POOL FULL OF DATA THAT WAITS FOR ITS GO
// Every request is a host-memory miss, half as many again as the pool has
// entries: allocating and no-allocate reads, full and partial writes. The host
// sends every data message first and holds the GOs back until the pool is full.

struct PoolRun {
  std::function<void(unsigned, unsigned, uint64_t)> response_hook;
  std::vector<AxiTxnPtr> txns;
  uint64_t filled = 0;
  uint64_t gos = 0;
  uint64_t first_go = 0;
  uint64_t data_at_first_go = 0, data_pulses_at_first_go = 0;
  unsigned data_credits_at_first_go = 0;
};

// A pool is full when every data credit that the device gave is spent on data
// that it holds, and more data waits at the host
static bool pool_full(Env& env, const PoolRun& run) {
  unsigned pool = env.build.link.data;
  return env.host.h2d_credit_pulses[2] == pool && env.host.data_sent == pool && env.host.h2d_data_credits() == 0 &&
         env.host.data_waiting() > 0 && run.gos == 0;
}

static bool all_done(const PoolRun& run) {
  for (const AxiTxnPtr& t : run.txns)
    if (!t->done) return false;
  return true;
}

static bool fill_pool(Env& env, PoolRun& run) {
  env.host.knobs.latency = 40;
  env.host.knobs.jitter = 0;
  env.host.knobs.data_first = 1.0;
  env.host.knobs.gap = 0;
  env.host.knobs.go_e_for_shared = 0.3;
  env.host.knobs.go_m_for_own = 0.5;
  env.host.knobs.hold_go = true;
  if (!env.start()) return false;

  unsigned count = env.build.link.data * 3 / 2;
  uint64_t requests = env.host.requests;
  for (unsigned n = 0; n < count; n++) {
    unsigned port = n % kPorts;
    unsigned id = (n / kPorts) % 16;
    uint64_t line = host_line(64 + n);
    switch (n % 4) {
      case 0:
        run.txns.push_back(read_line(env, line, port, id));
        break;
      case 1:
        run.txns.push_back(read_line(env, line, port, id, 0x3));
        break;
      case 2:
        run.txns.push_back(write_line(env, line, port, id, true));
        break;
      default:
        run.txns.push_back(write_line(env, line, port, id, false));
    }
  }
  run.response_hook = env.host.on_response;
  watch_responses(env, [&env, &run](unsigned op, unsigned, uint64_t) {
    if (op > kGoM) return;
    run.gos++;
    if (run.first_go) return;
    run.first_go = env.cycle();
    run.data_at_first_go = env.host.data_sent;
    run.data_pulses_at_first_go = env.host.h2d_credit_pulses[2];
    run.data_credits_at_first_go = env.host.h2d_data_credits();
  });

  if (!env.wait_for([&] { return pool_full(env, run) && env.host.requests - requests == count; }, 5000,
                    "the receive pool to fill with data waiting for its GO"))
    return false;
  run.filled = env.cycle();
  env.cycles(500);
  return env.chk.check(pool_full(env, run), "the pool did not stay full while the GOs were held");
}

// One H2D queue breaks HP-E-24: the released GOs queue behind data that has no
// credit, and the pool never drains. The model must flag the first of them. The
// host then goes back to two queues so that the run can finish.
HDC_TEST(h2d_one_queue_flagged) {
  env.host.knobs.one_h2d_queue = true;
  PoolRun run;
  if (!fill_pool(env, run)) return false;
  uint64_t released = env.cycle();
  env.host.knobs.hold_go = false;
  const auto& flags = env.host.responses_behind_data;
  if (!env.wait_for([&] { return !flags.empty(); }, 100, "a GO held behind data for a data credit")) return false;

  const LinkFlag flag = flags.front();
  env.chk.info("%s tag 0x%03x of line 0x%llx held for a data credit at %llu, GOs released at %llu, %llu data messages in the "
               "pool, %zu waiting",
               h2d_rsp_name(flag.response_op), flag.response_tag, (unsigned long long)flag.line, (unsigned long long)flag.cycle,
               (unsigned long long)released, (unsigned long long)env.host.data_sent, env.host.data_waiting());
  env.chk.check(flag.response_op <= kGoM && flag.queued >= released && pool_full(env, run),
                "the flagged response is not a released GO behind a full pool");

  // Nothing moves while the host keeps one queue
  uint64_t data = env.host.data_sent, pulses = env.host.h2d_credit_pulses[2];
  env.cycles(1000);
  env.chk.check(run.gos == 0 && env.host.data_sent == data && env.host.h2d_credit_pulses[2] == pulses,
                "the pool drained with one H2D queue: %llu GOs, %llu more data messages, %llu more data credits",
                (unsigned long long)run.gos, (unsigned long long)(env.host.data_sent - data),
                (unsigned long long)(env.host.h2d_credit_pulses[2] - pulses));
  env.chk.check(flags.size() == 1, "%zu responses flagged, expected the first GO only", flags.size());

  env.host.knobs.one_h2d_queue = false;
  if (!env.wait_for([&] { return all_done(run); }, 20000, "every request once the host has two queues")) return false;
  env.host.on_response = run.response_hook;
  if (!env.quiesce()) return false;
  if (!take_back(env, flags.size(), "GO held for a data credit")) return false;
  return env.drain();
}

// HP-E-24 kept: the GOs are released while data still waits for credits. Every
// request completes, and its data is checked by the reference model at each read
// and in the drain.
HDC_TEST(h2d_pool_full_before_go) {
  PoolRun run;
  uint64_t reads_checked = env.model.reads_checked;
  if (!fill_pool(env, run)) return false;
  env.host.knobs.hold_go = false;
  if (!env.wait_for([&] { return all_done(run); }, 20000, "every request after the GOs")) return false;
  env.host.on_response = run.response_hook;
  if (!env.quiesce()) return false;

  unsigned count = unsigned(run.txns.size()), pool = env.build.link.data;
  env.chk.info("pool of %u full at %llu, first GO seen at %llu with %llu data messages in the pool, %llu data credits given "
               "and %u held by the host",
               pool, (unsigned long long)run.filled, (unsigned long long)run.first_go, (unsigned long long)run.data_at_first_go,
               (unsigned long long)run.data_pulses_at_first_go, run.data_credits_at_first_go);
  env.chk.check(run.data_at_first_go == pool && run.data_pulses_at_first_go == pool && run.data_credits_at_first_go == 0,
                "at the first GO the device held %llu data messages and had given %llu data credits, expected a full pool of %u",
                (unsigned long long)run.data_at_first_go, (unsigned long long)run.data_pulses_at_first_go, pool);
  env.chk.check(run.gos == count && env.host.data_sent == count, "%llu GOs and %llu data messages for %u requests",
                (unsigned long long)run.gos, (unsigned long long)env.host.data_sent, count);
  uint64_t reads = 0;
  for (const AxiTxnPtr& t : run.txns) reads += !t->write;
  env.chk.check(env.model.reads_checked - reads_checked >= reads, "the reference model checked %llu reads of %llu",
                (unsigned long long)(env.model.reads_checked - reads_checked), (unsigned long long)reads);
  return env.drain();
}

}  // namespace hdc
