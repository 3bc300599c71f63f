#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "bank_env.h"
#include "hdc_ram_hook.h"

using namespace bank_tb;
using hdc::Line;
using hdc::LineMask;

namespace {

constexpr unsigned kGranuleBits = 72;
constexpr unsigned kDataRowBits = 576;

// DATA RAM
struct Rams {
  std::string data;
};

Rams find_rams(Env& env) {
  Rams rams;
  for (int ram = 0; ram < hdc_ram_count(); ram++)
    if (hdc_ram_depth(ram) == int(env.geo_.sets() * env.geo_.ways) && hdc_ram_width(ram) == int(kDataRowBits))
      rams.data = hdc_ram_path(ram);
  env.chk.check(!rams.data.empty(), "no data RAM of %u x %u registered", env.geo_.sets() * env.geo_.ways,
                kDataRowBits);
  return rams;
}

unsigned granule_bit(unsigned granule, unsigned offset) { return granule * kGranuleBits + offset % 64; }

// The row of a line is found by flipping one bit in each way's row of the set in
// turn until a read of the line reports a correctable error, then flipping it back.
int locate(Env& env, const Rams& rams, uint64_t line) {
  unsigned set = env.set_of(line);
  for (unsigned way = 0; way < env.geo_.ways; way++) {
    int row = int(set * env.geo_.ways + way);
    env.flip(rams.data.c_str(), row, 0);
    env.steps(2);
    size_t events = env.errs.data_addrs.size();
    env.read(line, 0);
    env.drain(kDrain);
    bool found = false;
    for (size_t i = events; i < env.errs.data_addrs.size(); i++) found = found || env.errs.data_addrs[i] == line;
    env.flip(rams.data.c_str(), row, 0);
    env.steps(2);
    if (found) return row;
  }
  env.chk.error("no data row of line %llx answered a probe", (unsigned long long)line);
  return -1;
}

// Two bits of one granule, which SECDED detects and cannot correct
void break_granule(Env& env, const Rams& rams, int row, unsigned granule) {
  if (row < 0) return;
  env.flip(rams.data.c_str(), row, int(granule_bit(granule, 3)));
  env.flip(rams.data.c_str(), row, int(granule_bit(granule, 29)));
  env.steps(2);
}

unsigned count_of(const std::map<uint64_t, unsigned>& counts, uint64_t line) {
  auto found = counts.find(line);
  return found == counts.end() ? 0 : found->second;
}

// LINE KINDS
enum Kind { kHostE, kHostM, kDeviceE, kDeviceM, kHostBiasE };

const char* kind_name(Kind kind) {
  switch (kind) {
    case kHostE: return "host E";
    case kHostM: return "host M";
    case kDeviceE: return "device-bias E";
    case kDeviceM: return "device-bias M";
    default: return "host-bias E";
  }
}

bool dirty(Kind kind) { return kind == kHostM || kind == kDeviceM; }
bool device_bias(Kind kind) { return kind == kDeviceE || kind == kDeviceM; }

uint64_t install(Env& env, Kind kind, unsigned set, uint64_t index) {
  uint64_t line;
  if (kind == kHostE || kind == kHostM)
    line = env.host_line(set, index);
  else
    line = env.dev_line(set, index, device_bias(kind));
  env.knobs.go_e_for_shared = 1.0;
  env.knobs.go_m_for_own = 1.0;
  if (dirty(kind))
    env.write(line, 0, env.rng.line(), hdc::kFullMask);
  else
    env.read(line, 0);
  env.drain(kDrain);
  return line;
}

// CYCLE TRACE OF ONE LINE
// Sampled from the bench's ports after every cycle, for the order of events
// that the scoreboard does not keep.
struct Event {
  uint64_t cycle = 0;
  unsigned value = 0;
};

struct Trace {
  uint64_t line = 0;
  std::vector<uint64_t> accepts;  // snoop of the line taken by the bank
  std::vector<Event> answers;     // snoop result
  std::vector<Event> waits;       // tracker named by a WAIT answer
  std::vector<Event> releases;    // tracker
  std::vector<Event> errors;      // error class
  std::vector<Event> requests;    // host request opcode, or ~0 for an HBM read
  std::vector<Event> victims;     // victim kind

  void sample(Env& env) {
    Vhdc_bank_tb& t = *env.top();
    uint64_t now = env.now();
    if (t.snp_valid_i && t.snp_ready_o && t.snp_addr_i == line) accepts.push_back(now);
    if (t.snp_rsp_valid_o) {
      answers.push_back({now, unsigned(t.snp_rsp_result_o)});
      if (t.snp_rsp_result_o == kSnrWait) waits.push_back({now, unsigned(t.snp_rsp_trk_o)});
    }
    if (t.release_valid_o) releases.push_back({now, unsigned(t.release_trk_o)});
    if (t.err_data_valid_o && t.err_data_addr_o == line) errors.push_back({now, unsigned(t.err_data_cls_o)});
    if (t.d2h_req_valid_o && t.d2h_req_ready_i && t.d2h_req_addr_o == line)
      requests.push_back({now, unsigned(t.d2h_req_op_o)});
    if (t.hbm_rd_valid_o && t.hbm_rd_ready_i && t.hbm_rd_addr_o + env.geo_.devmem_base_line() == line)
      requests.push_back({now, ~0u});
    if (t.vb_alloc_valid_o && t.vb_alloc_addr_o == line) victims.push_back({now, unsigned(t.vb_alloc_kind_o)});
  }

  uint64_t first_error() const {
    for (const Event& event : errors)
      if (event.value != kErrCorrectable) return event.cycle;
    return 0;
  }

  uint64_t release_after(unsigned tracker, uint64_t cycle) const {
    for (const Event& event : releases)
      if (event.value == tracker && event.cycle >= cycle) return event.cycle;
    return 0;
  }

  uint64_t request_after(uint64_t cycle) const {
    for (const Event& event : requests)
      if (event.cycle >= cycle) return event.cycle;
    return 0;
  }

  unsigned count_victims(unsigned kind) const {
    unsigned count = 0;
    for (const Event& event : victims) count += event.value == kind ? 1 : 0;
    return count;
  }

  std::string answer_text(uint64_t base) const {
    static const char* names[] = {"answer", "victim", "wait", "retry"};
    std::string text;
    for (const Event& event : answers) {
      char item[32];
      snprintf(item, sizeof item, " %s+%llu", names[event.value & 3], (unsigned long long)(event.cycle - base));
      text += item;
    }
    return text;
  }
};

}  // namespace

// READ REPLAY WITH A YOUNGER FULL-LINE WRITE FROM THE SAME PORT (HP-X-10)
// A read hits a line with an uncorrectable granule and a full-line write of the
// line from the same port follows it into the bank 1 to 4 cycles later. Gap 1
// puts the write's stage 5 right behind the read's.
bool test_replay_younger_write(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind kinds[] = {kHostE, kHostM, kDeviceE, kDeviceM};
  unsigned round = 0, overlapped = 0;
  for (Kind kind : kinds) {
    for (unsigned gap = 1; gap <= 4; gap++) {
      uint64_t line = install(env, kind, 12 + round % 64, 300 + round);
      unsigned port = round % env.geo_.ports;
      round++;
      LineValue before = env.model->arch(line);
      unsigned fills = count_of(env.fills, line);
      break_granule(env, rams, locate(env, rams, line), unsigned(env.rng.below(8)));
      if (dirty(kind)) env.model->mark_poisoned(line);

      // Read and write
      Trace trace;
      trace.line = line;
      env.on_cycle = [&] { trace.sample(env); };
      uint64_t at = env.now() + 2;
      Line written = env.rng.line();
      Op& read = env.read(line, port, true, at);
      Op& write = env.write(line, port, written, hdc::kFullMask, false, at + gap);
      env.drain(kDrain);
      env.on_cycle = nullptr;

      const char* name = kind_name(kind);
      uint64_t error = trace.first_error();
      unsigned refetches = count_of(env.fills, line) - fills;
      env.chk.info("%s, gap %u: read accepted %llu done %llu, write accepted %llu done %llu, error %llu, %u refetches",
                   name, gap, (unsigned long long)read.accept_cycle, (unsigned long long)read.done_cycle,
                   (unsigned long long)write.accept_cycle, (unsigned long long)write.done_cycle,
                   (unsigned long long)error, refetches);

      // The case: the write was in the bank before the read found the error
      bool timed = read.done && write.done && write.accept_cycle == read.accept_cycle + gap;
      env.chk.check(timed, "%s, gap %u: write accepted %lld cycles after the read", name, gap,
                    (long long)(write.accept_cycle - read.accept_cycle));
      env.chk.check(error != 0, "%s, gap %u: the read reported no uncorrectable error", name, gap);
      bool raced = timed && error > write.accept_cycle;
      env.chk.check(error == 0 || raced, "%s, gap %u: the error was reported in cycle %llu, before the write came in",
                    name, gap, (unsigned long long)error);
      if (raced && gap == 1) overlapped++;

      // The read keeps its place ahead of the write
      env.chk.check(read.done_cycle < write.done_cycle,
                    "%s, gap %u: the write finished in cycle %llu, the read in %llu", name, gap,
                    (unsigned long long)write.done_cycle, (unsigned long long)read.done_cycle);
      if (dirty(kind)) {
        // HP-X-05: the dirty line is poisoned in place, not fetched again
        env.chk.check(read.poison_seen, "%s, gap %u: the read of a dirty line with a bad granule was not poisoned",
                      name, gap);
        env.chk.check(refetches == 0, "%s, gap %u: the dirty line was fetched %u times", name, gap, refetches);
        env.chk.check(trace.victims.empty(), "%s, gap %u: %zu victim entries for the dirty line", name, gap,
                      trace.victims.size());
      } else {
        // HP-X-04: invalidated, then fetched again once, and the old line returned
        env.chk.check(!read.poison_seen && read.data_seen == before.data,
                      "%s, gap %u: the replayed read returned %s", name, gap,
                      read.poison_seen            ? "poison"
                      : read.data_seen == written ? "the younger write's data"
                                                  : "data of neither the line nor the write");
        env.chk.check(refetches == 1, "%s, gap %u: %u fill requests after the error, expected 1", name, gap, refetches);
        unsigned notices = trace.count_victims(kVbCleanNotice);
        unsigned expected = kind == kHostE ? 1 : 0;
        env.chk.check(notices == expected && trace.victims.size() == notices,
                      "%s, gap %u: %zu victim entries (%u clean-evict notices), expected %u notices", name, gap,
                      trace.victims.size(), notices, expected);
        uint64_t refetch = trace.request_after(error);
        env.chk.check(refetch != 0, "%s, gap %u: no fill request after the error", name, gap);
        if (notices != 0 && refetch != 0)
          env.chk.check(trace.victims.front().cycle < refetch,
                        "%s, gap %u: the CleanEvict notice came in cycle %llu, after the new request in %llu", name,
                        gap, (unsigned long long)trace.victims.front().cycle, (unsigned long long)refetch);
      }

      // The line holds the write, unpoisoned, with no further fetch. A poison
      // mark written after the write would show here.
      unsigned fetched = count_of(env.fills, line);
      Op& check = env.read(line, port);
      env.drain(kDrain);
      env.chk.check(check.done && !check.poison_seen && check.data_seen == written,
                    "%s, gap %u: the line read back %s after the write", name, gap,
                    check.poison_seen ? "poisoned" : "without the write's data");
      env.chk.check(count_of(env.fills, line) == fetched, "%s, gap %u: the written line was fetched again", name, gap);
      if (!device_bias(kind)) {
        // The host sees M with the write's data, and SnpCur leaves it so.
        Snoop& snp = env.snoop(line, kSnpCur);
        env.drain(kDrain);
        env.chk.check(snp.state == Snoop::kDone && snp.rsp == kRspVFwdV && !snp.poison_seen &&
                          snp.data_seen == written,
                      "%s, gap %u: SnpCur after the write answered %s, poison %d, %s", name, gap, rsp_name(snp.rsp),
                      snp.poison_seen, snp.data_seen == written ? "the write's data" : "other data");
      }
    }
  }
  unsigned expected = sizeof kinds / sizeof kinds[0];
  env.chk.check(overlapped == expected, "only %u of %u line kinds had the write one cycle behind the read when the "
                "error was found", overlapped, expected);
  return finish(env);
}

// SNOOP BESIDE A PARTIAL WRITE'S LOCK THAT THE WRITE DROPS (HP-T-10)
// A partial write hits a clean line with an uncorrectable granule, takes its
// lock, finds the error two stages later, drops the lock and replays as a miss.
// The snoop reaches the bank 1 to 10 cycles behind the write, so its first
// stage 5 falls on every cycle from the one after the lock's to past the
// clean line's invalidation. Taking the lock replays the set in stages 1 to 4
// and the drop follows two cycles later, so no snoop can park on the lock
// before its drop; lockdrop-prove shows this at the formal configuration, and
// this test checks it at full size beside every answer.
bool test_snoop_parked_lock_drop(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind kinds[] = {kHostE, kHostBiasE};
  unsigned round = 0, parked = 0, timings = 0;
  for (Kind kind : kinds) {
    for (unsigned offset = 1; offset <= 10; offset++) {
      for (unsigned op = kSnpData; op <= kSnpCur; op++) {
        uint64_t line = install(env, kind, 30 + round % 32, 500 + round);
        round++;
        break_granule(env, rams, locate(env, rams, line), 6);

        Trace trace;
        trace.line = line;
        env.on_cycle = [&] { trace.sample(env); };
        uint64_t at = env.now() + 2;
        Op& write = env.write(line, 1, env.rng.line(), hdc::LineMask(0xff), false, at);
        Snoop& snp = env.snoop(line, op, at + offset);
        env.drain(kDrain);
        env.on_cycle = nullptr;
        timings++;

        const char* name = kind_name(kind);
        uint64_t base = write.accept_cycle;
        uint64_t error = trace.first_error();
        env.chk.check(write.done && write.accept_cycle == at,
                      "%s, %s at offset %u: write accepted in cycle %llu, not %llu", name, snp_name(op), offset,
                      (unsigned long long)write.accept_cycle, (unsigned long long)at);
        env.chk.check(!trace.accepts.empty() && trace.accepts.front() == at + offset,
                      "%s, %s at offset %u: the snoop did not reach the bank in cycle %llu", name, snp_name(op), offset,
                      (unsigned long long)(at + offset));
        env.chk.check(snp.state == Snoop::kDone, "%s, %s at offset %u: the snoop was not answered", name,
                      snp_name(op), offset);
        env.chk.check(error != 0, "%s, %s at offset %u: the write found no uncorrectable error", name, snp_name(op),
                      offset);
        uint64_t replay = error ? trace.request_after(error) : 0;
        env.chk.check(error == 0 || replay != 0, "%s, %s at offset %u: the write did not replay as a miss", name,
                      snp_name(op), offset);

        // The bank is otherwise idle, so the first release after the write is the
        // write giving up its lock.
        uint64_t drop = 0;
        unsigned lock = 0;
        for (const Event& release : trace.releases) {
          if (release.cycle > base) {
            drop = release.cycle;
            lock = release.value;
            break;
          }
        }
        env.chk.check(drop != 0 && (replay == 0 || drop < replay),
                      "%s, %s at offset %u: no release of the write's lock before its new request", name, snp_name(op),
                      offset);

        // A WAIT on the lock no later than its release is a park before the drop.
        bool on_lock = false;
        for (const Event& wait : trace.waits) {
          env.chk.check(trace.release_after(wait.value, wait.cycle) != 0,
                        "%s, %s at offset %u: tracker %u named by WAIT in cycle %llu was never released", name,
                        snp_name(op), offset, wait.value, (unsigned long long)wait.cycle);
          if (drop && wait.value == lock && wait.cycle <= drop) on_lock = true;
        }
        if (on_lock)
          env.chk.check(snp.done_cycle > drop,
                        "%s, %s at offset %u: answered in cycle %llu, before the lock's release in %llu", name,
                        snp_name(op), offset, (unsigned long long)snp.done_cycle, (unsigned long long)drop);
        parked += on_lock ? 1 : 0;
        env.chk.info("%s, %s at offset %u: error +%lld, lock released +%lld, replay request +%lld, %s,%s", name,
                     snp_name(op), offset, error ? (long long)(error - base) : -1LL,
                     drop ? (long long)(drop - base) : -1LL, replay ? (long long)(replay - base) : -1LL,
                     rsp_name(snp.rsp), trace.answer_text(base).c_str());
      }
    }
  }
  env.chk.info("%u of %u snoops parked on the write lock before it was dropped", parked, timings);
  env.chk.check(parked == 0, "%u snoops parked on a partial write's lock before the lock was dropped, in %u timings",
                parked, timings);
  return finish(env);
}

// PARK REGISTER HAZARDS
// A parked operation reaches the wait buffer a cycle after its stage 5. These
// tests put its line's next operations one to four cycles behind it, free its
// predecessor in the cycle of the write, and fill the buffer while replays from
// the data stages need entries. The model checks every value in line order.

namespace {

void slow_fills(Env& env) {
  env.knobs.go_min = 90;
  env.knobs.go_max = 140;
  env.knobs.data_min = 90;
  env.knobs.data_max = 140;
  env.knobs.hbm_min = 90;
  env.knobs.hbm_max = 140;
}

void quick_fills(Env& env) {
  env.knobs.go_min = 4;
  env.knobs.go_max = 12;
  env.knobs.data_min = 4;
  env.knobs.data_max = 12;
  env.knobs.hbm_min = 8;
  env.knobs.hbm_max = 16;
}

// One line of each kind by round: host, device memory in host bias, device bias
uint64_t round_line(Env& env, unsigned round, unsigned set, uint64_t index) {
  switch (round % 3) {
    case 0: return env.host_line(set, index);
    case 1: return env.dev_line(set, index, false);
    default: return env.dev_line(set, index, true);
  }
}

// Reads, full writes and partial writes in a repeating order from every port
Op& train_op(Env& env, uint64_t line, unsigned k, uint64_t at) {
  unsigned port = k % env.geo_.ports;
  switch (k % 4) {
    case 0: return env.write(line, port, env.rng.line(), hdc::kFullMask, false, at);
    case 1: return env.read(line, port, true, at);
    case 2: return env.write(line, port, env.rng.line(), hdc::LineMask(0xff) << (8 * (k % 8)), false, at);
    default: return env.read(line, port, true, at);
  }
}

}  // namespace

// A miss takes the line's tracker, and a train of operations to the line
// follows it gap cycles apart. Each operation of the train parks behind the
// one before, which is still in the park register for gap 1 and 2.
bool test_park_order(Env& env) {
  start(env);
  slow_fills(env);
  env.knobs.watchdog = 5000;
  unsigned round = 0, on_time = 0, total = 0;
  for (unsigned gap = 1; gap <= 4; gap++) {
    for (unsigned offset = 1; offset <= 4; offset++) {
      uint64_t line = round_line(env, round, 20 + round % 40, 600 + round);
      round++;
      uint64_t at = env.now() + 2;
      Op& miss = env.read(line, 0, true, at);
      std::vector<Op*> train;
      for (unsigned k = 0; k < 8; k++) train.push_back(&train_op(env, line, k + offset, at + offset + k * gap));
      bool ok = env.drain(kDrain);
      env.chk.check(ok && miss.done, "gap %u, offset %u: the miss of line %llx did not complete", gap, offset,
                    (unsigned long long)line);
      unsigned waited = 0;
      for (size_t k = 0; k < train.size(); k++) {
        Op& op = *train[k];
        env.chk.check(op.done, "gap %u, offset %u: operation %zu of the train did not complete", gap, offset, k);
        on_time += op.accept_cycle == op.not_before ? 1 : 0;
        total++;
        waited += (op.write && op.done_cycle > miss.done_cycle) ? 1 : 0;
      }
      env.chk.check(waited > 0, "gap %u, offset %u: no write of the train waited for the fill", gap, offset);
    }
  }

  // A tag write can hold the arbiter for a cycle and stretch one gap
  env.chk.info("%u of %u train operations accepted in their planned cycle", on_time, total);
  env.chk.check(2 * on_time >= total, "only %u of %u train operations were accepted in their planned cycle", on_time,
                total);
  return finish(env);
}

// Operations stream into one line, one a cycle or two, across its fill and
// install, so that entries of the line are released and freed at stage 5 in
// the cycles where younger ones are written into the buffer. A second line of
// the set runs the same way a few cycles behind.
bool test_park_release(Env& env) {
  start(env);
  quick_fills(env);
  env.knobs.watchdog = 5000;
  unsigned round = 0;
  for (unsigned spacing = 1; spacing <= 2; spacing++) {
    for (unsigned repeat = 0; repeat < 6; repeat++) {
      unsigned set = 70 + round % 30;
      uint64_t first = round_line(env, round, set, 900 + round);
      uint64_t second = round_line(env, round + 1, set, 950 + round);
      round++;
      uint64_t at = env.now() + 2;
      std::vector<Op*> ops;
      for (unsigned k = 0; k < 48; k++) {
        ops.push_back(&train_op(env, first, k + repeat, at + k * spacing));
        if (k % 3 == 2) ops.push_back(&train_op(env, second, k, at + k * spacing + 1));
      }
      bool ok = env.drain(kDrain);
      unsigned done = 0;
      for (Op* op : ops) done += op->done ? 1 : 0;
      env.chk.check(ok && done == ops.size(), "spacing %u, repeat %u: %u of %zu operations completed", spacing, repeat,
                    done, ops.size());
    }
  }
  return finish(env);
}

// Every port tracker is busy and the wait buffer is full of misses and of
// operations behind them, while reads of lines with a double-bit error replay
// from the data stages and need entries of their own.
bool test_park_full_replays(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  std::vector<uint64_t> broken;
  for (unsigned i = 0; i < 4; i++) {
    Kind kind = (i % 2) ? kDeviceE : kHostE;
    uint64_t line = install(env, kind, 100 + i, 700 + i);
    break_granule(env, rams, locate(env, rams, line), i + 2);
    broken.push_back(line);
  }
  slow_fills(env);
  env.knobs.watchdog = 8000;
  unsigned trackers = env.geo_.trackers;
  for (unsigned pass = 0; pass < 2; pass++) {
    uint64_t at = env.now() + 2;
    std::vector<Op*> ops;
    for (unsigned i = 0; i < trackers + 24; i++) {
      uint64_t line = round_line(env, i, (i * 5 + pass) % env.geo_.sets(), 1100 + 64 * pass + i);
      ops.push_back(&env.read(line, i, true, at + i));
      if (i % 4 == 3) ops.push_back(&train_op(env, line, i, at + i + 1));
      if (i % 6 == 5) ops.push_back(&env.read(broken[(i / 6) % broken.size()], i + 1, true, at + i + 2));
    }
    bool ok = env.drain(kDrain);
    unsigned done = 0;
    for (Op* op : ops) done += op->done ? 1 : 0;
    env.chk.check(ok && done == ops.size(), "pass %u: %u of %zu operations completed", pass, done, ops.size());
  }
  return finish(env);
}
