#include <algorithm>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

constexpr unsigned kLineBuffers = 8;  // per bank
constexpr unsigned kHold = 1500;      // pull to write data of the writes that hold the buffers
constexpr unsigned kAnswerLimit = 600;


bool all_done(const std::vector<Op*>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const Op* op) { return op->done; });
}

struct Seen {
  uint64_t park_cycle = 0;     // the target write parked for a line buffer
  uint64_t pass_cycle = 0;     // a self-snoop answered over a line-buffer wait of its line
  unsigned pass_parked = 0;    // entries of the line parked at that answer
  unsigned pass_free = kLineBuffers;
  unsigned answer_free = kLineBuffers;  // free buffers when the self-snoop answered
};

}  // namespace

// A SELF-SNOOP BEHIND A REQUEST THAT WAITS FOR A LINE BUFFER
// Eight full-line write hits to device-bias lines in other sets hold every
// line buffer of the bank while the write data is held back. A partial write
// hit of a cached device-bias line then parks for a line buffer, with a read
// of the line parked behind it, and a host self-snoop of the line follows. The
// self-snoop must answer while the buffers stay held and pass both requests
// (BI-E-10). They then complete in line order with the data of the model,
// which places a self-snoop write ahead of them.
bool test_lb_wait_self_snoop(Env& env) {
  start(env);
  fixed_timing(env, 40, 4);
  env.knobs.watchdog = 20000;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  unsigned reached = 0;

  for (unsigned write = 0; write < 2; write++) {
    // Lines to hold the buffers with, and the target, installed first
    std::vector<uint64_t> holders;
    for (unsigned i = 0; i < kLineBuffers; i++) holders.push_back(env.dev_line((40 + 3 * i) % sets, 500 + 16 * write + i, true));
    uint64_t line = env.dev_line((17 + 5 * write) % sets, 700 + write, true);
    for (unsigned i = 0; i < kLineBuffers; i++) env.read(holders[i], i % ports);
    env.read(line, 0);
    if (!env.drain(kDrain)) return false;

    Seen seen;
    env.on_cycle = [&] {
      Vhdc_bank_tb* top = env.top();
      if (top->probe_lb_park_o && top->probe_lb_park_addr_o == line && !seen.park_cycle) seen.park_cycle = env.now();
      if (top->probe_ss_pass_lb_o && !seen.pass_cycle) {
        seen.pass_cycle = env.now();
        seen.pass_parked = top->probe_ss_line_parked_o;
        seen.pass_free = top->probe_lb_free_count_o;
      }
      if (top->ss_rsp_valid_o) seen.answer_free = top->probe_lb_free_count_o;
    };

    // Every buffer held by a write lock whose data is late
    env.knobs.wdata_min = env.knobs.wdata_max = kHold;
    std::vector<Op*> holds;
    for (unsigned i = 0; i < kLineBuffers; i++) holds.push_back(&env.write_random(holders[i], i % ports, true));
    if (!env.run_until([&] { return std::all_of(holds.begin(), holds.end(), [](const Op* op) { return op->pulls > 0; }); },
                       2000, "the holding writes to be pulled"))
      return false;
    env.knobs.wdata_min = env.knobs.wdata_max = 4;
    env.chk.check(env.top()->probe_lb_free_count_o == 0, "round %u: %u line buffers free with every holding write pulled", write,
                  unsigned(env.top()->probe_lb_free_count_o));

    // The target write parks for a buffer, and a read of the line behind it
    std::vector<Op*> passed;
    passed.push_back(&env.write_random(line, 0, false));
    if (!env.run_until([&] { return seen.park_cycle != 0; }, 400, "the target write to park for a line buffer")) return false;
    passed.push_back(&env.read(line, 1 % ports));
    env.steps(30);

    SelfSnoop& snoop = env.self_snoop(line, write == 1, env.rng.line(), write ? LineMask(0xf0f0f0f00f0f0f0full) : hdc::kFullMask);
    uint64_t sent = env.now();
    bool answered = env.run_until([&] { return snoop.rsp_cycle != 0; }, kAnswerLimit,
                                  "the self-snoop while the line buffers are held");
    env.chk.check(answered, "round %u (%s): the self-snoop sent at cycle %llu did not answer in %u cycles while the line buffers were held",
                  write, write ? "write" : "read", (unsigned long long)sent, kAnswerLimit);
    if (answered) {
      env.chk.check(seen.answer_free == 0, "round %u: the self-snoop answered with %u line buffers free, so no wait was passed", write,
                    seen.answer_free);
      env.chk.check(!passed[0]->done && !passed[1]->done, "round %u: a request of the line completed before the self-snoop answered",
                    write);
    }

    // Reach: the answer left stage 5 while the oldest parked entry of the line
    // waited for a buffer. The answer port is registered once after stage 5.
    bool reach = seen.pass_cycle != 0 && seen.pass_cycle + 1 == snoop.rsp_cycle && seen.pass_parked >= 2 && seen.pass_free == 0;
    env.chk.check(reach, "round %u: no self-snoop answer over a line-buffer wait of its line (answer %llu, pass %llu, %u parked, %u free)",
                  write, (unsigned long long)snoop.rsp_cycle, (unsigned long long)seen.pass_cycle, seen.pass_parked, seen.pass_free);
    reached += reach ? 1 : 0;

    if (!env.drain(kDrain)) return false;
    env.on_cycle = nullptr;
    env.chk.check(all_done(passed) && all_done(holds) && snoop.state == SelfSnoop::kDone,
                  "round %u: a passed request, a holding write or the self-snoop did not complete", write);
    env.chk.check(passed[0]->done_cycle > snoop.rsp_cycle && passed[1]->done_cycle > passed[0]->done_cycle,
                  "round %u: the write (%llu) and the read (%llu) did not complete in line order after the self-snoop (%llu)", write,
                  (unsigned long long)passed[0]->done_cycle, (unsigned long long)passed[1]->done_cycle,
                  (unsigned long long)snoop.rsp_cycle);

    // The read returns the line the model gives, with the write over the self-snoop's
    LineValue want = passed[1]->expect;
    if (write) {
      LineValue merged = snoop.result;
      hdc::merge(merged.data, snoop.data, snoop.mask);
      hdc::merge(merged.data, passed[0]->wdata, passed[0]->mask);
      env.chk.check(merged.data == want.data, "round %u: the model does not place the self-snoop write ahead of the passed write",
                    write);
    }
    env.chk.check(!passed[1]->poison_seen && passed[1]->data_seen == want.data,
                  "round %u: the read behind the passed write returned\n  seen     %s\n  expected %s", write,
                  hdc::hex(passed[1]->data_seen).c_str(), hdc::hex(want.data).c_str());
    env.chk.info("round %u (%s): parked at %llu, self-snoop sent %llu, answered %llu over %u parked with no buffer free, "
                 "write done %llu, read done %llu",
                 write, write ? "write" : "read", (unsigned long long)seen.park_cycle, (unsigned long long)sent,
                 (unsigned long long)snoop.rsp_cycle, seen.pass_parked, (unsigned long long)passed[0]->done_cycle,
                 (unsigned long long)passed[1]->done_cycle);
  }
  env.chk.info("%u of 2 self-snoops passed a line-buffer wait", reached);
  return finish(env);
}
