#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;
using hdc::Line;
using hdc::LineMask;

namespace {

unsigned lookup(const std::map<uint64_t, unsigned>& counts, uint64_t line) {
  auto found = counts.find(line);
  return found == counts.end() ? 0 : found->second;
}

unsigned fills_of(const Env& env, uint64_t line) { return lookup(env.fills, line); }

bool saw(const Snoop& snp, unsigned result) {
  for (unsigned seen : snp.results)
    if (seen == result) return true;
  return false;
}

Op& serial_read(Env& env, uint64_t line, unsigned port = 0, bool alloc = true) {
  Op& op = env.read(line, port, alloc);
  env.drain(kDrain);
  return op;
}

Op& serial_write(Env& env, uint64_t line, bool full, unsigned port = 0) {
  Op& op = env.write_random(line, port, full);
  env.drain(kDrain);
  return op;
}

Snoop& serial_snoop(Env& env, uint64_t line, unsigned op) {
  Snoop& snp = env.snoop(line, op);
  env.drain(kDrain);
  return snp;
}

int tracker_of(const Env& env, uint64_t line) {
  for (unsigned i = 0; i < env.trackers().size(); i++) {
    const TrackerView& trk = env.trackers()[i];
    if (trk.host_open && trk.host_addr == line) return int(i);
  }
  return -1;
}

// Lines of one memory kind: 0 host memory, 1 host-bias device memory, 2 device bias
uint64_t line_of_kind(Env& env, unsigned kind, unsigned set, uint64_t index) {
  set %= env.geo_.sets();
  if (kind == 0) return env.host_line(set, index);
  return env.dev_line(set, index, kind == 2);
}

uint64_t host(Env& env, unsigned set, uint64_t index) { return line_of_kind(env, 0, set, index); }

uint64_t dev(Env& env, unsigned set, uint64_t index, bool device_bias = true) {
  return line_of_kind(env, device_bias ? 2 : 1, set, index);
}

const char* kind_name(unsigned kind) {
  static const char* names[] = {"host memory", "host-bias device", "device bias"};
  return names[kind];
}

// Brings a fresh line into a state by port traffic alone.
bool make_state(Env& env, uint64_t line, unsigned kind, unsigned state) {
  switch (state) {
    case kStateI: return true;
    case kStateS:
      if (kind == 2) return false;
      if (kind == 0) {
        env.knobs.go_e_for_shared = 0.0;
        serial_read(env, line);
      } else {
        serial_read(env, line);
        serial_snoop(env, line, kSnpData);
      }
      return true;
    case kStateE:
      env.knobs.go_e_for_shared = 1.0;
      serial_read(env, line);
      env.knobs.go_e_for_shared = 0.0;
      return true;
    default: serial_write(env, line, true); return true;
  }
}

}  // namespace

// SNOOP OF EVERY STATE WITH EVERY KIND
bool test_snoop_states(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 3; kind++) {
    for (unsigned state = kStateI; state <= kStateM; state++) {
      for (unsigned op = kSnpData; op <= kSnpCur; op++) {
        unsigned set = unsigned(index % env.geo_.sets());
        uint64_t line = line_of_kind(env, kind, set, 10 + index++);
        if (!make_state(env, line, kind, state)) continue;
        env.chk.check(env.model->state(line) == state, "%s line %llx is %s in the model after set-up, wanted %s",
                      kind_name(kind), (unsigned long long)line, state_name(env.model->state(line)),
                      state_name(state));
        unsigned fills = fills_of(env, line);
        Snoop& snp = serial_snoop(env, line, op);
        SnoopOutcome want = kind == 2 ? SnoopOutcome{kRspIHitI, false, state} : snoop_table(state, op);
        env.chk.check(snp.state == Snoop::kDone && !snp.results.empty() && snp.results.back() == kSnrAnswer &&
                          !saw(snp, kSnrWait) && snp.rsp == want.rsp,
                      "%s line in %s, %s: answered %s after %zu passes, expected %s", kind_name(kind),
                      state_name(state), snp_name(op), rsp_name(snp.rsp), snp.results.size(), rsp_name(want.rsp));
        // The line is still held exactly when the table keeps it.
        serial_read(env, line);
        bool held = want.next != kStateI;
        unsigned extra = fills_of(env, line) - fills;
        env.chk.check(held ? extra == 0 : extra >= 1, "%s line in %s after %s: read saw %u fills, line %s",
                      kind_name(kind), state_name(state), snp_name(op), extra, held ? "kept" : "dropped");
      }
    }
  }
  return finish(env);
}

// SNOOP ONE TO SIX CYCLES BEHIND A PARTIAL WRITE TO AN M LINE
bool test_write_snoop_same_line(Env& env) {
  start(env);
  uint64_t index = 0;
  for (int offset = -1; offset <= 6; offset++) {
    for (unsigned op = kSnpData; op <= kSnpCur; op++) {
      uint64_t line = host(env, 20 + unsigned(index % 8), 40 + index);
      index++;
      serial_write(env, line, true);
      LineValue before = env.model->arch(line);
      unsigned rdown = 0;
      for (const auto& entry : env.d2h_log)
        if (entry.second == line) rdown++;
      Op& write = env.write_random(line, 1, false);
      Snoop* snp = nullptr;
      // Offset 0 puts the snoop one cycle behind the write.
      env.on_cycle = [&] {
        if (!snp && write.accepted) snp = &env.snoop(line, op, write.accept_cycle + 1 + unsigned(offset));
      };
      if (offset < 0) snp = &env.snoop(line, op);
      env.drain(kDrain);
      env.on_cycle = nullptr;
      if (!snp) {
        env.chk.error("snoop at offset %d was never issued", offset);
        continue;
      }
      LineValue after = write.expect;
      unsigned requests = 0;
      for (const auto& entry : env.d2h_log)
        if (entry.second == line) requests++;
      requests -= rdown;
      bool saw_write = snp->data_seen == after.data;
      bool saw_old = snp->data_seen == before.data;
      env.chk.check(snp->forwards && (saw_write || saw_old),
                    "%s at offset %d from a partial write to an M line: %s with data %s", snp_name(op), offset,
                    rsp_name(snp->rsp), saw_write ? "with the write" : saw_old ? "without the write" : "of neither");
      // A snoop that took the old line makes the write miss and ask again, and SnpCur leaves M.
      if (saw_old && op != kSnpCur)
        env.chk.check(requests == 1, "%s at offset %d took the old line, and the write sent %u requests",
                      snp_name(op), offset, requests);
      if (saw_write || op == kSnpCur)
        env.chk.check(requests == 0, "%s at offset %d: the write sent %u requests to the host", snp_name(op),
                      offset, requests);
      env.chk.info("%s at offset %d: %s, %u waits, %u retries", snp_name(op), offset,
                   saw_write ? "after the write" : "before the write", snp->waits, snp->retries);
    }
  }
  return finish(env);
}

// SNOOP AFTER GO AND BEFORE DATA, READ AND WRITE MISS (HP-E-14)
bool test_snoop_after_go(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 2; kind++) {
    for (unsigned write = 0; write < 2; write++) {
      for (unsigned op = kSnpData; op <= kSnpCur; op++) {
        uint64_t line = line_of_kind(env, kind, 30 + unsigned(index % 4), 60 + index);
        index++;
        env.pool_fill_hold = true;
        env.knobs.hbm_min = env.knobs.hbm_max = 150;
        env.go_hold = true;
        Op& req = write ? env.write_random(line, 0, false) : env.read(line, 0);
        if (!env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the host request")) continue;
        int trk = tracker_of(env, line);
        env.go_hold = false;
        Snoop* snp = nullptr;
        // The snoop is accepted in the cycle after the GO.
        env.on_cycle = [&] {
          if (!snp && env.trackers()[trk].go_sent) snp = &env.snoop(line, op, env.now() + 1);
        };
        env.run_until([&] { return snp != nullptr && snp->accept_cycle != 0; }, 2000, "the snoop");
        env.on_cycle = nullptr;
        env.steps(60);
        env.chk.check(snp && snp->state == Snoop::kParked && saw(*snp, kSnrWait),
                      "%s %s miss: %s one cycle after GO was not parked", kind_name(kind),
                      write ? "write" : "read", snp_name(op));
        if (snp)
          env.chk.check(snp->accept_cycle == env.trackers()[trk].go_cycle + 1,
                        "snoop accepted %llu cycles after the GO, wanted 1",
                        (unsigned long long)(snp->accept_cycle - env.trackers()[trk].go_cycle));
        env.pool_fill_hold = false;
        env.knobs.hbm_min = 8;
        env.knobs.hbm_max = 40;
        env.drain(kDrain);
        if (!snp) continue;
        unsigned installed = kStateM;
        if (!write) installed = kind == 0 ? (env.trackers()[trk].go == kGoS ? kStateS : kStateE) : kStateE;
        SnoopOutcome want = snoop_table(installed, op);
        env.chk.check(snp->state == Snoop::kDone && snp->rsp == want.rsp,
                      "%s %s miss: %s after the install answered %s, expected %s", kind_name(kind),
                      write ? "write" : "read", snp_name(op), rsp_name(snp->rsp), rsp_name(want.rsp));
        if (write && snp->forwards)
          env.chk.check(snp->data_seen == req.expect.data, "%s write miss: %s forwarded a line without the write",
                        kind_name(kind), snp_name(op));
      }
    }
  }
  return finish(env);
}

// SNOOP WHILE THE REQUEST HAS NO GO, AND AFTER GO-I OF A RDCURR
bool test_snoop_no_go(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned what = 0; what < 3; what++) {
    for (unsigned op = kSnpData; op <= kSnpCur; op++) {
      uint64_t line = host(env, 40 + unsigned(index % 4), 80 + index);
      index++;
      bool rdcurr = what == 2;
      env.go_hold = !rdcurr;
      env.pool_fill_hold = true;
      if (what == 1)
        env.write_random(line, 0, false);
      else
        env.read(line, 0, !rdcurr);
      if (!env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the host request")) continue;
      int trk = tracker_of(env, line);
      if (rdcurr) env.run_until([&] { return env.trackers()[trk].go_sent; }, 2000, "GO-I");
      env.steps(5);
      Snoop& snp = env.snoop(line, op);
      env.run_until([&] { return snp.state == Snoop::kDone || snp.state == Snoop::kParked; }, 500, "the snoop");
      env.chk.check(snp.state == Snoop::kDone && snp.rsp == kRspIHitI && !saw(snp, kSnrWait),
                    "%s of a line whose %s %s: %s, answered %s", snp_name(op),
                    what == 0 ? "read" : what == 1 ? "write" : "RdCurr",
                    rdcurr ? "holds GO-I" : "has no GO", saw(snp, kSnrWait) ? "waited" : "did not wait",
                    rsp_name(snp.rsp));
      env.go_hold = false;
      env.pool_fill_hold = false;
      env.drain(kDrain);
    }
  }
  return finish(env);
}

// SNOOP OF A LINE IN THE VICTIM BUFFER
bool test_snoop_victim(Env& env) {
  start(env);
  unsigned set = 50;
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 3; kind++) {
    for (unsigned op = kSnpData; op <= kSnpCur; op++) {
      for (unsigned dirty = 0; dirty < 2; dirty++) {
        if (kind == 2 && !dirty) continue;  // a clean device-bias line leaves silently
        uint64_t line = line_of_kind(env, kind, set, 100 + index++);
        make_state(env, line, kind, dirty ? kStateM : kStateE);
        env.knobs.retire_min = env.knobs.retire_max = 3000;
        unsigned victims = 0;
        for (unsigned i = 0; victims == 0 && i < 2 * env.geo_.ways; i++) {
          serial_read(env, host(env, set, 500 + index++));
          for (const auto& entry : env.vb_log)
            if (entry.second == line) victims++;
        }
        env.knobs.retire_min = 4;
        env.knobs.retire_max = 40;
        if (!env.chk.check(victims == 1, "%s line was not evicted", kind_name(kind))) continue;
        Snoop& snp = env.snoop(line, op);
        env.run_until([&] { return snp.state == Snoop::kDone; }, 2000, "the snoop");
        if (kind != 2 && dirty)
          env.chk.check(snp.victim, "%s of a dirty %s victim answered %s from the bank", snp_name(op),
                        kind_name(kind), rsp_name(snp.rsp));
        else
          env.chk.check(snp.victim || snp.rsp == kRspIHitI, "%s of a %s %s victim answered %s", snp_name(op),
                        dirty ? "dirty" : "clean", kind_name(kind), rsp_name(snp.rsp));
        env.drain(kDrain);
        env.wait_vb_empty(kDrain);
      }
    }
  }
  return finish(env);
}

// SNOOPS DURING CONTAINMENT
bool test_snoop_contain(Env& env) {
  start(env);
  std::vector<uint64_t> lines;
  for (unsigned i = 0; i < 6; i++) {
    uint64_t line = host(env, 60 + i, 200 + i);
    make_state(env, line, 0, i % 2 ? kStateM : kStateE);
    lines.push_back(line);
  }
  env.force_contain();
  env.steps(10);
  for (unsigned i = 0; i < lines.size(); i++) {
    Snoop& snp = env.snoop(lines[i], i % 3);
    env.run_until([&] { return snp.state == Snoop::kDone; }, 2000, "a snoop under containment");
    env.chk.check(snp.state == Snoop::kDone, "snoop of line %llx under containment was not answered",
                  (unsigned long long)lines[i]);
  }
  for (uint64_t line : lines) env.read(line, 1);
  return env.drain(kDrain);
}

// SNOOP OF A POISONED M LINE
bool test_snoop_poison(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned kind = 0; kind < 2; kind++) {
    for (unsigned op = kSnpData; op <= kSnpCur; op++) {
      uint64_t line = line_of_kind(env, kind, 70, 300 + index++);
      env.write(line, 0, env.rng.line(), hdc::kFullMask, true);
      env.drain(kDrain);
      Snoop& snp = serial_snoop(env, line, op);
      env.chk.check(snp.forwards && snp.poison_seen, "%s of a poisoned M %s line: %s, poison %d", snp_name(op),
                    kind_name(kind), rsp_name(snp.rsp), snp.poison_seen);
      serial_read(env, line, 1);
    }
  }
  return finish(env);
}

// SELF-SNOOPS OF M, E AND NOT-HELD LINES
bool test_self_snoop(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned state : {unsigned(kStateI), unsigned(kStateE), unsigned(kStateM)}) {
    for (unsigned write = 0; write < 2; write++) {
      for (unsigned full = 0; full < 2; full++) {
        if (!write && full) continue;
        uint64_t line = dev(env, 80 + unsigned(index % 4), 400 + index);
        index++;
        make_state(env, line, 2, state);
        LineValue before = env.model->arch(line);
        unsigned hbm = lookup(env.hbm_count, line);
        LineMask mask = full ? hdc::kFullMask : (env.rng.next() | 1) & ~(uint64_t(1) << 63);
        SelfSnoop& ss = env.self_snoop(line, write, env.rng.line(), mask);
        env.drain(kDrain);
        env.chk.check(ss.state == SelfSnoop::kDone && ss.m_data == (state == kStateM),
                      "self-snoop %s of a line in %s: m_data %d", write ? "write" : "read", state_name(state),
                      ss.m_data);
        if (!write && ss.m_data)
          env.chk.check(ss.result.data == before.data, "self-snoop read of an M line returned other data");
        if (write) {
          env.chk.check(env.model->state(line) == kStateI, "self-snoop write left the line held");
          auto released = [&] {
            for (const auto& release : env.release_log)
              if (release.second == ss.lock && release.first >= ss.done_cycle) return true;
            return false;
          };
          env.run_until(released, 64, "the release of the self-snoop lock");
        }
        // A read left the line as it was, a write removed it.
        serial_read(env, line);
        unsigned extra = lookup(env.hbm_count, line) - hbm;
        bool held = state != kStateI && !write;
        env.chk.check(held ? extra == 0 : extra == 1, "after self-snoop %s of a line in %s: %u HBM reads",
                      write ? "write" : "read", state_name(state), extra);
      }
    }
  }
  return finish(env);
}

// SELF-SNOOP BEHIND A FILL, A LOCK AND A VICTIM ENTRY
bool test_self_snoop_wait(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned write = 0; write < 2; write++) {
    // Device-bias fill in flight
    {
      uint64_t line = dev(env, 90, 600 + index++);
      env.knobs.hbm_min = env.knobs.hbm_max = 200;
      Op& read = env.read(line, 0);
      env.run_until([&] { return lookup(env.hbm_count, line) == 1; }, 2000, "the fill");
      uint64_t issued = env.now();
      SelfSnoop& ss = env.self_snoop(line, write, env.rng.line(), hdc::kFullMask);
      env.drain(kDrain);
      env.knobs.hbm_min = 8;
      env.knobs.hbm_max = 40;
      env.chk.check(ss.rsp_cycle >= issued + 190, "self-snoop %s answered %llu cycles into a 200-cycle fill",
                    write ? "write" : "read", (unsigned long long)(ss.rsp_cycle - issued));
      env.chk.check(read.done && read.done_cycle <= ss.rsp_cycle + 20, "fill read done at %llu, self-snoop at %llu",
                    (unsigned long long)read.done_cycle, (unsigned long long)ss.rsp_cycle);
    }
    // Write lock of a partial write to an E line
    {
      uint64_t line = dev(env, 91, 600 + index++);
      make_state(env, line, 2, kStateE);
      env.knobs.wdata_min = env.knobs.wdata_max = 150;
      Op& wr = env.write_random(line, 0, false);
      env.run_until([&] { return wr.pulls > 0; }, 2000, "the write pull");
      SelfSnoop& ss = env.self_snoop(line, write, env.rng.line(), hdc::kFullMask);
      env.drain(kDrain);
      env.knobs.wdata_min = 1;
      env.knobs.wdata_max = 4;
      env.chk.check(ss.m_data && ss.result.data == wr.expect.data,
                    "self-snoop %s behind a write lock: m_data %d, %s", write ? "write" : "read", ss.m_data,
                    ss.result.data == wr.expect.data ? "with the write" : "without the write");
    }
    // Dirty victim entry
    {
      uint64_t line = dev(env, 92, 600 + index++);
      make_state(env, line, 2, kStateM);
      env.knobs.retire_min = env.knobs.retire_max = 300;
      bool evicted = false;
      for (unsigned i = 0; !evicted && i < 2 * env.geo_.ways; i++) {
        serial_read(env, host(env, 92, 900 + index++));
        for (const auto& entry : env.vb_log) evicted = evicted || entry.second == line;
      }
      env.knobs.retire_min = 4;
      env.knobs.retire_max = 40;
      if (!env.chk.check(evicted, "device-bias M line was not evicted")) continue;
      LineValue before = env.model->arch(line);
      SelfSnoop& ss = env.self_snoop(line, write, env.rng.line(), hdc::kFullMask);
      env.drain(kDrain);
      env.chk.check(!ss.m_data && ss.result.data == before.data,
                    "self-snoop %s of a line in the victim buffer: m_data %d, %s", write ? "write" : "read",
                    ss.m_data, ss.result.data == before.data ? "line written back first" : "stale line");
    }
  }
  return finish(env);
}

// EVERY PORT TRACKER BUSY: SELF-SNOOPS PASS PARKED REQUESTS (BI-E-10)
bool test_self_snoop_busy(Env& env) {
  start(env);
  env.go_hold = true;
  std::vector<uint64_t> misses;
  for (unsigned i = 0; i < env.geo_.trackers + 2; i++) {
    uint64_t line = host(env, i % env.geo_.sets(), 1000 + i);
    env.read(line, i);
    misses.push_back(line);
  }
  env.run_until([&] { return env.queued() == 0; }, 5000, "the misses to be taken");
  env.steps(200);
  unsigned busy = 0;
  for (const auto& trk : env.trackers()) busy += trk.host_open ? 1 : 0;
  env.chk.info("%u trackers wait for GO", busy);
  env.chk.check(busy + 2 <= env.geo_.trackers, "%u of %u trackers taken by port misses", busy, env.geo_.trackers);

  // A device-bias read that waits for a tracker, then self-snoops to it and other lines
  uint64_t parked_line = dev(env, 3, 1100, true);
  Op& parked = env.read(parked_line, 0);
  env.steps(50);
  std::vector<SelfSnoop*> passes;
  passes.push_back(&env.self_snoop(parked_line, true, env.rng.line(), hdc::kFullMask));
  // The parked read may be passed, so it returns the host write.
  env.run_until([&] { return passes[0]->rsp_cycle != 0; }, 2000, "the self-snoop past the parked read");
  env.rebase(parked_line);
  for (unsigned i = 0; i < 8; i++)
    passes.push_back(&env.self_snoop(dev(env, 5 + i, 1200 + i, true), i % 2, env.rng.line(), hdc::kFullMask));
  env.run_until(
      [&] {
        for (SelfSnoop* ss : passes)
          if (ss->state != SelfSnoop::kDone) return false;
        return true;
      },
      20000, "the self-snoops while every port tracker is busy");
  env.chk.check(!parked.done, "the parked read finished while every tracker waits for GO");
  env.go_hold = false;
  env.drain(kDrain);
  return finish(env);
}

// A PARKED READ BEHIND A LOCK IS NOT PASSED BY A STREAM OF HOST WRITES
bool test_self_snoop_stream(Env& env) {
  start(env);
  uint64_t line = dev(env, 7, 1300, true);
  make_state(env, line, 2, kStateE);
  env.knobs.wdata_min = env.knobs.wdata_max = 100;
  Op& wr = env.write_random(line, 0, false);
  env.run_until([&] { return wr.pulls > 0; }, 2000, "the write pull");
  Op& rd = env.read(line, 1);
  env.run_until([&] { return rd.accepted; }, 2000, "the read");
  env.steps(5);
  std::vector<SelfSnoop*> stream;
  for (unsigned i = 0; i < 8; i++) stream.push_back(&env.self_snoop(line, true, env.rng.line(), hdc::kFullMask));
  env.drain(kDrain);
  env.knobs.wdata_min = 1;
  env.knobs.wdata_max = 4;
  env.chk.check(rd.done && rd.data_seen == wr.expect.data, "parked read returned %s",
                rd.data_seen == wr.expect.data ? "the write" : "a line after a host write");
  env.chk.check(rd.done_cycle <= stream.back()->rsp_cycle, "parked read finished after the whole stream");
  return finish(env);
}

// A SELF-SNOOP PARKED BEHIND A READ PASSES IT ONCE THE READ WAITS FOR A TRACKER (BI-E-10)
// A device-bias line has a partial write holding its lock. A flush of the line
// and a read park on the lock, and a host read of the line parks behind them.
// Every port tracker is then taken by misses whose GO is held. When the lock
// goes, the flush evicts the line, so the read misses and waits for a tracker.
bool test_self_snoop_parked(Env& env) {
  start(env);
  uint64_t line = dev(env, 9, 1900, true);
  make_state(env, line, 2, kStateE);
  env.knobs.wdata_min = env.knobs.wdata_max = 800;
  Op& wr = env.write_random(line, 0, false);
  env.run_until([&] { return wr.pulls > 0; }, 2000, "the write pull");

  env.go_hold = true;
  std::vector<Op*> misses;
  for (unsigned i = 0; i < env.geo_.trackers + 2; i++)
    misses.push_back(&env.read(host(env, 20 + i, 1950 + i), i));
  env.run_until([&] { return env.queued() == 0; }, 2000, "the misses to be taken");
  MaintPass& flush = env.maint(kMopFlush, line);
  env.steps(30);
  Op& rd = env.read(line, 1);
  env.run_until([&] { return rd.accepted; }, 2000, "the read");
  env.steps(30);
  SelfSnoop& ss = env.self_snoop(line, false, env.rng.line(), hdc::kFullMask);
  env.run_until([&] { return ss.state != SelfSnoop::kQueued; }, 2000, "the self-snoop to be taken");
  uint64_t ss_taken = env.now();

  // What the read waits for, as the testbench sees it
  auto port_trackers_busy = [&] {
    unsigned busy = 0;
    for (const auto& trk : env.trackers()) busy += trk.host_open ? 1 : 0;
    return busy + env.geo_.kept_trackers >= env.geo_.trackers;
  };
  auto wait_of = [&](const Op& op) {
    if (op.seq == wr.seq || !wr.done || flush.state != MaintPass::kDone || env.victim_held(line))
      return PortWait::kLineOperation;
    return port_trackers_busy() ? PortWait::kFreeTracker : PortWait::kNothing;
  };
  bool answered = false, legal = false, busy_at_answer = false, read_pending = false;
  env.on_cycle = [&] {
    if (answered || ss.rsp_cycle == 0) return;
    answered = true;
    legal = env.model->self_snoop_may_pass(line, wait_of);
    busy_at_answer = port_trackers_busy();
    read_pending = !rd.done;
  };
  env.run_until([&] { return ss.rsp_cycle != 0; }, 5000, "the self-snoop behind the read");
  env.on_cycle = nullptr;

  env.chk.check(answered && legal, "self-snoop answered at cycle %llu while the model orders it behind the read",
                (unsigned long long)ss.rsp_cycle);
  env.chk.check(wr.done && ss_taken < wr.done_cycle, "self-snoop taken at %llu, not while the write lock was held",
                (unsigned long long)ss_taken);
  env.chk.check(read_pending && busy_at_answer, "the read %s and port trackers %s when the self-snoop was answered",
                read_pending ? "was parked" : "had finished", busy_at_answer ? "were all busy" : "were free");
  unsigned freed = 0;
  for (const auto& release : env.release_log)
    if (release.first > wr.done_cycle && release.first <= ss.rsp_cycle) freed++;
  env.chk.check(freed == 0, "%u trackers freed between the lock release and the self-snoop answer", freed);
  bool misses_open = true;
  for (const Op* miss : misses) misses_open = misses_open && !miss->done;
  env.chk.check(misses_open, "a miss finished while GO was held");
  env.chk.info("self-snoop taken at %llu, lock gone at %llu, answered at %llu", (unsigned long long)ss_taken,
               (unsigned long long)wr.done_cycle, (unsigned long long)ss.rsp_cycle);

  env.go_hold = false;
  env.knobs.wdata_min = 1;
  env.knobs.wdata_max = 4;
  env.drain(kDrain);
  env.chk.check(rd.done && rd.done_cycle > ss.rsp_cycle, "the passed read did not finish after the self-snoop");
  return finish(env);
}

// FLUSH AND INVALIDATE BY LINE
bool test_maint_line(Env& env) {
  start(env);
  uint64_t index = 0;
  for (unsigned op : {unsigned(kMopFlush), unsigned(kMopInval)}) {
    for (unsigned kind = 0; kind < 3; kind++) {
      for (unsigned state = kStateI; state <= kStateM; state++) {
        if (kind == 2 && state == kStateS) continue;
        uint64_t line = line_of_kind(env, kind, 100 + unsigned(index % 8), 1400 + index);
        index++;
        make_state(env, line, kind, state);
        unsigned fills = fills_of(env, line);
        MaintPass& pass = env.maint(op, line);
        env.drain(kDrain);
        env.chk.check(pass.state == MaintPass::kDone, "%s pass of a %s line in %s not done",
                      op == kMopFlush ? "flush" : "inval", kind_name(kind), state_name(state));
        env.wait_vb_empty(kDrain);
        serial_read(env, line);
        env.chk.check(fills_of(env, line) > fills, "%s line in %s still held after %s", kind_name(kind),
                      state_name(state), op == kMopFlush ? "flush" : "inval");
      }
    }
  }
  // A line pass waits for the tracker of the line
  uint64_t line = host(env, 110, 1500);
  env.go_hold = true;
  Op& rd = env.read(line, 0);
  env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the miss");
  MaintPass& pass = env.maint(kMopFlush, line);
  env.steps(300);
  env.chk.check(pass.state != MaintPass::kDone, "flush of a line with a miss in flight was done before the install");
  env.go_hold = false;
  env.drain(kDrain);
  env.chk.check(pass.done_cycle >= rd.done_cycle, "flush done at %llu, before the miss installed at %llu",
                (unsigned long long)pass.done_cycle, (unsigned long long)rd.done_cycle);
  unsigned fills = fills_of(env, line);
  serial_read(env, line);
  env.chk.check(fills_of(env, line) > fills, "line still held after a flush that waited for its miss");
  return finish(env);
}

// FLUSH AND INVALIDATE BY SET AND WAY
bool test_maint_way(Env& env) {
  start(env);
  unsigned set = 120;
  for (unsigned op : {unsigned(kMopFlush), unsigned(kMopInval)}) {
    std::vector<uint64_t> lines;
    std::map<uint64_t, unsigned> states;
    for (unsigned way = 0; way < env.geo_.ways; way++) {
      unsigned kind = way % 3;
      unsigned state = kind == 2 ? (way % 2 ? kStateM : kStateE) : (way % 4 == 0 ? kStateS : way % 4 == 1 ? kStateE : kStateM);
      uint64_t line = line_of_kind(env, kind, set, 1600 + op * 100 + way);
      make_state(env, line, kind, state);
      lines.push_back(line);
      states[line] = state;
    }
    env.wait_vb_empty(kDrain);
    size_t mark = env.vb_log.size();
    for (unsigned way = 0; way < env.geo_.ways; way++) env.maint_way(op, set, way);
    env.drain(kDrain);
    env.wait_vb_empty(kDrain);
    std::map<uint64_t, unsigned> made;
    for (size_t i = mark; i < env.vb_log.size(); i++) made[env.vb_log[i].second]++;
    for (uint64_t line : lines) {
      unsigned state = states[line];
      bool device = !env.model->host_owned(line);
      bool want = op == kMopFlush && (state == kStateM || (state == kStateE && !device));
      env.chk.check(lookup(made, line) == (want ? 1u : 0u), "%s by way: line %llx in %s (%s) made %u victim entries",
                    op == kMopFlush ? "flush" : "inval", (unsigned long long)line, state_name(state),
                    device ? "device bias" : "host owned", lookup(made, line));
      if (op == kMopInval) env.model->drop(line);
    }
    for (uint64_t line : lines) {
      unsigned fills = fills_of(env, line);
      serial_read(env, line);
      env.chk.check(fills_of(env, line) > fills, "line %llx still held after every way was passed",
                    (unsigned long long)line);
    }
  }
  return finish(env);
}

// FLIP OWNERSHIP PASS
bool test_maint_own(Env& env) {
  start(env);
  for (unsigned i = 0; i < 4; i++) {
    uint64_t line = dev(env, 130 + i, 1800 + i, false);
    env.knobs.go_min = env.knobs.go_max = 100;
    MaintPass& pass = env.maint(kMopOwn, line, true);
    env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the RdOwnNoData");
    int trk = tracker_of(env, line);
    env.run_until([&] { return pass.state == MaintPass::kDone; }, 2000, "the own pass");
    env.knobs.go_min = 4;
    env.knobs.go_max = 40;
    if (trk >= 0)
      env.chk.check(pass.done_cycle >= env.trackers()[trk].go_cycle, "own pass done before its GO-E");
    // The flip tracker installs nothing, so a snoop acts on the cache.
    Snoop& snp = serial_snoop(env, line, i % 3);
    env.chk.check(snp.rsp == kRspIHitI && !saw(snp, kSnrWait), "snoop after the own pass: %s%s", rsp_name(snp.rsp),
                  saw(snp, kSnrWait) ? ", waited" : "");
    unsigned fills = fills_of(env, line);
    serial_read(env, line);
    env.chk.check(fills_of(env, line) > fills, "own pass left line %llx installed", (unsigned long long)line);
  }
  // Snoop while the own pass waits for its GO
  uint64_t line = dev(env, 140, 1900, false);
  env.go_hold = true;
  env.maint(kMopOwn, line, true);
  env.run_until([&] { return tracker_of(env, line) >= 0; }, 2000, "the RdOwnNoData");
  Snoop& snp = env.snoop(line, kSnpInv);
  env.run_until([&] { return snp.state == Snoop::kDone || snp.state == Snoop::kParked; }, 2000, "the snoop");
  env.chk.check(snp.state == Snoop::kDone && snp.rsp == kRspIHitI, "snoop before the own pass's GO: %s",
                rsp_name(snp.rsp));
  env.go_hold = false;
  return finish(env);
}

// RANDOM TRAFFIC WITH SNOOPS, SELF-SNOOPS AND MAINTENANCE PASSES
static void random_passes(Env& env, const std::vector<uint64_t>& lines, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    uint64_t line = lines[env.rng.below(lines.size())];
    uint64_t not_before = env.now() + env.rng.below(2000);
    unsigned pick = unsigned(env.rng.below(100));
    if (pick < 60) {
      bool open = false;
      for (const auto& entry : env.snoops())
        if (entry.second.addr == line && entry.second.state != Snoop::kDone) open = true;
      if (!open) env.snoop(line, unsigned(env.rng.below(3)), not_before);
    } else if (pick < 85) {
      if (!env.model->is_devmem(line) || !env.model->device_bias(line)) continue;
      if (!env.line_quiet(line)) continue;
      bool open = false;
      for (const auto& entry : env.self_snoops())
        if (entry.second.state != SelfSnoop::kDone) open = true;
      if (open) continue;
      bool write = env.rng.chance(0.5);
      env.self_snoop(line, write, env.rng.line(), env.rng.chance(0.5) ? hdc::kFullMask : env.rng.next() | 1);
    } else if (pick < 95) {
      env.maint(kMopFlush, line, false, not_before);
    } else {
      env.maint_way(env.rng.chance(0.5) ? kMopFlush : kMopScrub, env.set_of(line),
                    unsigned(env.rng.below(env.geo_.ways)), not_before);
    }
  }
}

// Shared with the random test
void randomize_bank_knobs(Env& env);
std::vector<uint64_t> random_bank_lines(Env& env);
void random_bank_ops(Env& env, const std::vector<uint64_t>& lines, unsigned count);

bool test_random_mix(Env& env) {
  start(env);
  randomize_bank_knobs(env);
  std::vector<uint64_t> lines = random_bank_lines(env);
  for (unsigned round = 0; round < 8; round++) {
    random_bank_ops(env, lines, 500);
    for (unsigned step = 0; step < 20; step++) {
      random_passes(env, lines, 6);
      env.steps(100);
    }
    env.drain(kDrain * 4);
    if (round == 4) randomize_bank_knobs(env);
  }
  unsigned snoops = 0, waits = 0, victims = 0;
  for (const auto& entry : env.snoops()) {
    snoops++;
    waits += entry.second.waits;
    victims += entry.second.victim ? 1 : 0;
  }
  env.chk.info("%u snoops (%u waits, %u to the victim buffer), %zu self-snoops, %zu maintenance passes", snoops, waits,
               victims, env.self_snoops().size(), env.maint_passes().size());
  return finish(env);
}

