#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "hdc_ram_hook.h"
#include "hm_env.h"

namespace hm_tb {
namespace {

// Error classes and sources of the error log
constexpr unsigned kCorrectable = 0;
constexpr unsigned kUncorrectable = 1;
constexpr unsigned kPoisonIn = 3;
constexpr unsigned kHost = 8;
constexpr unsigned kHostmem = 12;

// LINE BUFFER WORD
constexpr unsigned kDataBit = 0;
constexpr unsigned kMaskBit = 576;
constexpr unsigned kPoisonBit = 640;

// WORLD
// Pages of the window alternate between host bias (even) and device bias (odd).
struct World {
  Env& env;
  explicit World(Env& e) : env(e) {}

  uint64_t host_line(unsigned page, unsigned index) { return env.device_line(uint64_t(2 * page) * 64 + index); }
  uint64_t device_line(unsigned page, unsigned index) {
    return env.device_line(uint64_t(2 * page + 1) * 64 + index);
  }
  uint64_t outside_line(unsigned index) { return env.window_base_line() - 4096 + index; }

  void biases() {
    for (uint64_t page = 0; page < env.window_lines() / 64; page++)
      env.set_bias((env.window_base_line() >> 6) + page, page % 2 == 1);
  }

  void start() {
    biases();
    env.reset();
    env.steps(3);
    env.enable(true);
  }
};

void fill_modified(Env& env, World& world, unsigned pages, unsigned lines, double poison) {
  for (unsigned page = 0; page < pages; page++)
    for (unsigned index = 0; index < lines; index++)
      if (env.rng.chance(0.5))
        env.cache_modified(world.device_line(page, index), env.rng.line(), env.rng.chance(poison));
}

// DIRECTED TESTS
void test_bias(Env& env) {
  World world(env);
  world.start();
  uint64_t host = world.host_line(0, 3);
  uint64_t device_m = world.device_line(0, 5);
  uint64_t device_plain = world.device_line(0, 6);
  uint64_t outside = world.outside_line(7);
  env.cache_modified(device_m, env.rng.line(), false);

  for (uint64_t line : {host, device_m, device_plain, outside}) env.read(line);
  env.drain();
  env.write_random(host, false);
  env.write_random(device_m, false);
  env.write_random(device_plain, true);
  env.write_random(outside, true);
  env.drain();
  for (uint64_t line : {host, device_m, device_plain, outside}) env.read(line);
  env.final_check();
  env.chk.check(env.merges_seen == 1, "%llu merges, expected 1", (unsigned long long)env.merges_seen);
}

void test_merge(Env& env) {
  World world(env);
  world.start();
  // Partial over a poisoned modified line stays poisoned, full clears it
  uint64_t partial = world.device_line(1, 0);
  uint64_t full = world.device_line(1, 1);
  uint64_t poisoned_write = world.device_line(1, 2);
  uint64_t clean_partial = world.device_line(1, 3);
  env.cache_modified(partial, env.rng.line(), true);
  env.cache_modified(full, env.rng.line(), true);
  env.cache_modified(poisoned_write, env.rng.line(), false);
  env.cache_modified(clean_partial, env.rng.line(), false);
  env.write(partial, env.rng.line(), 0x00ff00ff00ff00ffull, false);
  env.write(full, env.rng.line(), hdc::kFullMask, false);
  env.write(poisoned_write, env.rng.line(), 0xf0, true);
  env.write(clean_partial, env.rng.line(), 0x0123456789abcdefull, false);
  env.drain();
  for (uint64_t line : {partial, full, poisoned_write, clean_partial}) env.read(line);
  env.drain();
  env.chk.check(env.truth(partial).poison && !env.truth(full).poison && env.truth(poisoned_write).poison &&
                    !env.truth(clean_partial).poison,
                "reference poison after the merges is not as the rules give");
  // A partial unpoisoned write of a poisoned host-bias line leaves it poisoned in HBM
  uint64_t host = world.host_line(1, 9);
  env.write_random(host, true, true);
  env.write_random(host, false, false);
  env.read(host);
  env.write_random(host, true, false);
  env.read(host);
  env.final_check();
  env.chk.check(env.merges_seen == 4, "%llu merges, expected 4", (unsigned long long)env.merges_seen);
}

void test_order(Env& env) {
  World world(env);
  world.start();
  env.knobs.hbm_min = 20;
  env.knobs.hbm_max = 80;
  env.knobs.ss_max = 30;
  fill_modified(env, world, 1, 4, 0.0);
  std::vector<uint64_t> lines;
  for (unsigned index = 0; index < 4; index++) {
    lines.push_back(world.host_line(0, index));
    lines.push_back(world.device_line(0, index));
  }
  for (unsigned round = 0; round < 300; round++) {
    uint64_t line = lines[env.rng.below(lines.size())];
    if (env.rng.chance(0.5))
      env.read(line);
    else
      env.write_random(line, env.rng.chance(0.3), env.rng.chance(0.1));
  }
  // Runs on one line into an idle engine, so that an access is taken while the one ahead of
  // it is still being linked into the line's chain
  for (unsigned run = 0; run < 4; run++) {
    uint64_t line = (run % 2) ? world.device_line(0, 5 + run) : world.host_line(0, 5 + run);
    env.drain();
    for (unsigned round = 0; round < 12; round++) {
      if (round % 2 == 1)
        env.write_random(line, env.rng.chance(0.3), false);
      else
        env.read(line);
    }
  }
  env.final_check();
  env.chk.check(env.next_cycle_same_line >= 16, "%llu lines taken in the cycle after the same line, expected 16",
                (unsigned long long)env.next_cycle_same_line);
}

void test_pair(Env& env) {
  World world(env);
  world.start();
  // An idle engine takes both requests of a pair in one cycle. Back to back, a fill can
  // hold the write for a cycle, and then the pair is taken apart.
  for (unsigned round = 0; round < 32; round++) {
    uint64_t line = (round % 2) ? world.device_line(2, round) : world.host_line(2, round);
    if (round % 4 == 1) env.cache_modified(line, env.rng.line(), false);
    env.pair(line, env.rng.line(), round % 3 ? hdc::kFullMask : 0xffff0000ull);
    if (round < 16)
      env.drain();
    else
      env.steps(unsigned(env.rng.below(3)));
  }
  env.final_check();
  env.chk.check(env.same_cycle_pairs >= 16, "%llu reads and writes of one line accepted together, expected 16",
                (unsigned long long)env.same_cycle_pairs);
}

void test_land(Env& env) {
  World world(env);
  world.start();
  // Line buffer writes land a cycle after they are chosen. Every neighbour answers at its
  // shortest latency, so each read of a row follows its fill or host write as closely as
  // the engine allows.
  env.knobs.bias_min = env.knobs.bias_max = 1;
  env.knobs.ss_min = env.knobs.ss_max = 2;
  env.knobs.hbm_min = env.knobs.hbm_max = 4;
  for (unsigned round = 0; round < 48; round++) {
    uint64_t line;
    switch (round % 4) {
      case 0: line = world.host_line(3, round); break;
      case 1: line = world.device_line(3, round); break;
      case 2: line = world.device_line(3, round); env.cache_modified(line, env.rng.line(), false); break;
      default: line = world.outside_line(round); break;
    }
    if (round < 24) env.drain();
    env.write(line, env.rng.line(), round % 3 ? hdc::kFullMask : 0x0f0f0f0f0f0f0f0full, false);
    env.read(line);
    env.read(line);
  }
  env.final_check();
  env.chk.check(env.merges_seen >= 12, "%llu merges, expected 12 or more", (unsigned long long)env.merges_seen);
}

void test_hbm_errors(Env& env) {
  World world(env);
  world.start();
  for (unsigned index = 0; index < 8; index++) {
    env.hbm_bad_read(world.host_line(3, index));
    env.hbm_bad_read(world.device_line(3, index));
    env.hbm_bad_write(world.host_line(3, 8 + index));
    env.hbm_bad_write(world.device_line(3, 8 + index));
  }
  env.cache_modified(world.device_line(3, 1), env.rng.line(), false);
  env.cache_modified(world.device_line(3, 9), env.rng.line(), false);
  for (unsigned index = 0; index < 8; index++) {
    env.read(world.host_line(3, index));
    env.read(world.device_line(3, index));
    env.write_random(world.host_line(3, 8 + index), index % 2 == 0);
    env.write_random(world.device_line(3, 8 + index), index % 2 == 1);
    if (index < 4) env.write_random(world.host_line(3, 16 + index), index % 2 == 0, true);
  }
  env.drain();
  for (unsigned index = 0; index < 4; index++) env.read(world.host_line(3, 16 + index));
  env.drain();

  // Every HBM read that fails or returns poison is logged once: eight host-bias reads, seven
  // device-bias reads (one line is served by its bank) and four reads of lines written poisoned.
  size_t read_events = env.events_seen(kPoisonIn, kHostmem);
  size_t write_events = env.events_seen(kUncorrectable, kHostmem);
  size_t host_events = env.events_seen(kPoisonIn, kHost);
  env.chk.check(read_events == 19, "%zu HBM read events logged, expected 19", read_events);
  env.chk.check(write_events == 16, "%zu HBM write events logged, expected 16", write_events);
  env.chk.check(host_events == 4, "%zu poisoned host write events logged, expected 4", host_events);
  env.final_check();
}

// HBM reads poisoned by a return RAM error of the device memory interface come with its logged
// flag. Their completions are poisoned and the engine logs nothing for them, while reads that
// HBM itself poisoned are logged as before.
void test_hbm_logged(Env& env) {
  World world(env);
  world.start();
  for (unsigned index = 0; index < 8; index++) {
    env.hbm_logged_read(world.host_line(4, index));
    env.hbm_logged_read(world.device_line(4, index));
    if (index < 4) env.hbm_bad_read(world.host_line(4, 8 + index));
  }
  for (unsigned index = 0; index < 8; index++) {
    env.read(world.host_line(4, index));
    env.read(world.device_line(4, index));
    if (index < 4) env.read(world.host_line(4, 8 + index));
  }
  env.drain();
  size_t read_events = env.events_seen(kPoisonIn, kHostmem);
  env.chk.check(read_events == 4, "%zu HBM read events logged, expected 4", read_events);
  env.final_check();
}

// Flip bits in the line buffer row of an access while the engine holds it there
void test_lb_flips(Env& env) {
  World world(env);
  world.start();
  env.chk.check(int(env.lb_ram) >= 0, "line buffer RAM not found by the RAM hook");
  const char* ram = "u_hostmem.u_buf.u_ram";

  // Host writes wait for their bias lookup, so their rows hold the host bytes meanwhile.
  env.knobs.bias_min = 30;
  env.knobs.bias_max = 40;
  struct Flip {
    std::vector<unsigned> bits;
    bool bad;
  };
  std::vector<Flip> write_flips = {{{kDataBit + 17}, false},
                                   {{kDataBit + 70, kDataBit + 71}, true},
                                   {{kMaskBit + 3}, false},
                                   {{kMaskBit + 5, kPoisonBit}, true},
                                   {{kPoisonBit}, false},
                                   {{kDataBit + 64 * 7 + 1}, false}};
  std::map<unsigned, size_t> pending;
  std::map<size_t, uint64_t> flip_line;
  size_t next = 0;
  env.on_bias = [&](unsigned tag) {
    auto it = pending.find(tag);
    if (it == pending.end()) return;
    for (unsigned bit : write_flips[it->second].bits)
      env.chk.check(hdc_ram_flip_request(ram, int(tag), int(bit)) == 0, "flip request refused");
    pending.erase(it);
  };
  for (size_t flip = 0; flip < write_flips.size(); flip++) {
    uint64_t line = (flip % 2) ? world.device_line(4, unsigned(flip)) : world.host_line(4, unsigned(flip));
    flip_line[flip] = line;
    env.write_random(line, flip % 3 == 0);
    // The write takes the highest free tracker
    pending[env.trackers() - 1] = flip;
    next = flip;
    env.drain();
    env.chk.check(pending.empty(), "write %zu never looked up its bias", flip);
    env.expect_event(write_flips[flip].bad ? kUncorrectable : kCorrectable, kHostmem, line);
    if (write_flips[flip].bad) env.expect_line_poison(line);
  }
  (void)next;
  env.on_bias = nullptr;
  env.knobs.bias_min = 1;
  env.knobs.bias_max = 6;

  // Reads wait in the buffer while three outside-window completions fill the output path.
  env.knobs.rd_cpl_ready = 0.0;
  for (unsigned index = 0; index < 3; index++) env.read(world.outside_line(index));
  env.steps(40);
  std::map<unsigned, unsigned> read_rows;  // HBM line to tracker
  env.on_hbm_read = [&](unsigned id, unsigned hbm_line) { read_rows[hbm_line] = id; };
  std::vector<Flip> read_flips = {{{kDataBit + 5}, false}, {{kDataBit + 200, kDataBit + 201}, true},
                                  {{kMaskBit + 63}, false}, {{kPoisonBit - 1, kPoisonBit - 2}, true}};
  std::vector<Access*> reads;
  for (size_t flip = 0; flip < read_flips.size(); flip++) reads.push_back(&env.read(world.host_line(5, unsigned(flip))));
  env.steps(200);
  for (size_t flip = 0; flip < read_flips.size(); flip++) {
    uint64_t line = world.host_line(5, unsigned(flip));
    auto row = read_rows.find(unsigned(line - env.window_base_line()));
    if (!env.chk.check(row != read_rows.end(), "read of line %llx never reached HBM", (unsigned long long)line))
      continue;
    for (unsigned bit : read_flips[flip].bits)
      env.chk.check(hdc_ram_flip_request(ram, int(row->second), int(bit)) == 0, "flip request refused");
    env.expect_event(read_flips[flip].bad ? kUncorrectable : kCorrectable, kHostmem, line);
    reads[flip]->force_poison = read_flips[flip].bad;
  }
  env.steps(2);
  env.on_hbm_read = nullptr;
  env.knobs.rd_cpl_ready = 1.0;
  env.final_check();
}

void test_backpressure(Env& env) {
  World world(env);
  world.start();
  env.knobs.rd_cpl_ready = 0.05;
  env.knobs.wr_cpl_ready = 0.4;
  env.knobs.hbm_rd_ready = 0.5;
  env.knobs.hbm_wr_ready = 0.5;
  env.knobs.ss_ready = 0.5;
  env.knobs.bias_ready = 0.5;
  env.knobs.hbm_rsp_hold = 0.3;
  fill_modified(env, world, 4, 16, 0.1);
  for (unsigned round = 0; round < 400; round++) {
    unsigned page = unsigned(env.rng.below(4));
    unsigned index = unsigned(env.rng.below(16));
    uint64_t line = env.rng.chance(0.5) ? world.device_line(page, index) : world.host_line(page, index);
    if (env.rng.chance(0.5))
      env.read(line);
    else
      env.write_random(line, env.rng.chance(0.4));
  }
  env.final_check();
  env.chk.check(env.write_cpl_while_read_held > 0, "no write completed while a read completion was held");
}

void test_limits(Env& env) {
  World world(env);
  world.start();
  env.knobs.rd_cpl_ready = 0.0;
  for (unsigned index = 0; index < env.trackers() * 2; index++) env.read(world.host_line(6, index % 64));
  env.steps(400);
  env.chk.check(env.max_reads_out == env.read_limit(), "reads held %u trackers, expected %u", env.max_reads_out,
                env.read_limit());
  uint64_t writes_before = env.writes_done;
  for (unsigned index = 0; index < env.trackers(); index++) env.write_random(world.device_line(6, index % 64), true);
  env.steps(2000);
  env.chk.check(env.writes_done == writes_before + env.trackers(), "%llu writes completed behind held reads",
                (unsigned long long)(env.writes_done - writes_before));
  env.knobs.rd_cpl_ready = 1.0;
  env.final_check();
}

void test_flip_contain(Env& env) {
  World world(env);
  world.start();
  env.knobs.rd_cpl_ready = 0.2;
  uint64_t flip_page = world.host_line(7, 0) >> 6;
  for (unsigned round = 0; round < 200; round++) {
    if (round == 40) env.set_flip(true, flip_page);
    if (round == 120) env.set_flip(false, flip_page);
    if (round == 160) env.set_contain(true);
    env.read(env.rng.chance(0.6) ? world.host_line(7, unsigned(env.rng.below(64))) : world.host_line(8, 1));
    env.steps(unsigned(env.rng.below(6)));
  }
  env.final_check();
}

void test_reset(Env& env) {
  World world(env);
  world.start();
  env.knobs.hbm_min = 10;
  env.knobs.hbm_max = 60;
  for (unsigned round = 0; round < 3; round++) {
    fill_modified(env, world, 2, 8, 0.1);
    for (unsigned access = 0; access < 200; access++) {
      unsigned page = unsigned(env.rng.below(2));
      unsigned index = unsigned(env.rng.below(8));
      uint64_t line = env.rng.chance(0.5) ? world.device_line(page, index) : world.host_line(page, index);
      if (env.rng.chance(0.5))
        env.read(line);
      else
        env.write_random(line, env.rng.chance(0.5), env.rng.chance(0.05));
    }
    env.steps(unsigned(env.rng.range(100, 400)));
    env.chk.info("reset with %llu reads and %llu writes done", (unsigned long long)env.reads_done,
                 (unsigned long long)env.writes_done);
    env.reset(unsigned(env.rng.range(1, 6)));
    env.steps(3);
    env.enable(true);
  }
  for (unsigned access = 0; access < 200; access++) {
    uint64_t line = env.rng.chance(0.5) ? world.device_line(0, access % 8) : world.host_line(1, access % 8);
    if (env.rng.chance(0.5))
      env.read(line);
    else
      env.write_random(line, env.rng.chance(0.5));
  }
  env.final_check();
}

// The window is moved while the engine is idle and the next accesses are presented in the
// cycle of the move, so an HBM address or a bias lookup made from a stale copy of the base
// is caught.
void test_window(Env& env) {
  World world(env);
  env.set_window(0x50000, 128);
  world.biases();
  env.reset();
  env.steps(3);
  env.enable(true);
  for (unsigned index = 0; index < 8; index++) {
    env.read(world.device_line(0, index));
    env.write_random(world.host_line(0, index), index % 2 == 0);
  }
  env.drain();

  uint64_t left_behind = world.host_line(0, 2);
  env.set_window(0x48000, 64);
  world.biases();
  for (unsigned index = 0; index < 8; index++) {
    env.write_random(world.device_line(1, index), index % 2 == 1);
    env.read(world.host_line(1, index));
    env.read(world.device_line(1, index));
  }
  env.read(left_behind);
  env.drain();
  env.final_check();
  env.chk.check(env.reads_done == 25 && env.writes_done == 16, "%llu reads and %llu writes done, expected 25 and 16",
                (unsigned long long)env.reads_done, (unsigned long long)env.writes_done);
}

// Self-snoops of one bank held long at a bank that is always ready. A send is counted a
// cycle late, and in that cycle only the full request register keeps the engine from a
// second send, so the bank must still hold no more than its limit.
void test_ss_credit(Env& env) {
  World world(env);
  world.start();
  env.knobs.ss_ready = 1.0;
  env.knobs.ss_min = 120;
  env.knobs.ss_max = 120;
  unsigned accesses = 4 * env.ss_trackers();
  for (unsigned access = 0; access < accesses; access++) {
    uint64_t line = world.device_line(access % 2, (access / 2) * env.banks());
    if (access % 3 == 0)
      env.write_random(line, access % 2 == 0);
    else
      env.read(line);
  }
  env.steps(100);
  env.chk.check(env.max_ss_open == env.ss_trackers(), "bank 0 held %u self-snoops, expected %u", env.max_ss_open,
                env.ss_trackers());
  env.final_check();
  env.chk.check(env.max_ss_open == env.ss_trackers(), "bank 0 held %u self-snoops after the drain, expected %u",
                env.max_ss_open, env.ss_trackers());
}

void test_random(Env& env) {
  World world(env);
  world.start();
  Rng& rng = env.rng;
  env.knobs.rd_req_rate = 0.3 + 0.7 * double(rng.below(100)) / 100;
  env.knobs.wr_req_rate = 0.3 + 0.7 * double(rng.below(100)) / 100;
  env.knobs.rd_cpl_ready = rng.chance(0.5) ? 1.0 : 0.3;
  env.knobs.wr_cpl_ready = rng.chance(0.5) ? 1.0 : 0.3;
  env.knobs.ss_ready = rng.chance(0.5) ? 1.0 : 0.6;
  env.knobs.hbm_rd_ready = rng.chance(0.5) ? 1.0 : 0.6;
  env.knobs.hbm_wr_ready = rng.chance(0.5) ? 1.0 : 0.6;
  env.knobs.hbm_max = unsigned(rng.range(8, 80));
  env.knobs.hbm_rsp_hold = rng.chance(0.5) ? 0.0 : 0.2;
  fill_modified(env, world, 4, 32, 0.1);
  for (unsigned index = 0; index < 6; index++) {
    env.hbm_bad_read(world.host_line(unsigned(rng.below(4)), unsigned(rng.below(32))));
    env.hbm_bad_write(world.device_line(unsigned(rng.below(4)), unsigned(rng.below(32))));
  }
  for (unsigned access = 0; access < 3000; access++) {
    unsigned page = unsigned(rng.below(4));
    unsigned index = unsigned(rng.below(32));
    uint64_t line;
    switch (rng.below(5)) {
      case 0: line = world.outside_line(index); break;
      case 1:
      case 2: line = world.device_line(page, index); break;
      default: line = world.host_line(page, index); break;
    }
    if (rng.chance(0.03)) {
      env.pair(line, rng.line(), rng.chance(0.5) ? hdc::kFullMask : rng.next());
    } else if (rng.chance(0.5)) {
      env.read(line);
    } else {
      env.write_random(line, rng.chance(0.4), rng.chance(0.05));
    }
    if (rng.chance(0.01)) env.steps(unsigned(rng.range(1, 200)));
  }
  env.final_check();
}

}  // namespace
}  // namespace hm_tb

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  std::map<std::string, std::function<void(hm_tb::Env&)>> tests = {
      {"bias", hm_tb::test_bias},
      {"merge", hm_tb::test_merge},
      {"order", hm_tb::test_order},
      {"pair", hm_tb::test_pair},
      {"land", hm_tb::test_land},
      {"hbm-errors", hm_tb::test_hbm_errors},
      {"hbm-logged", hm_tb::test_hbm_logged},
      {"lb-flips", hm_tb::test_lb_flips},
      {"backpressure", hm_tb::test_backpressure},
      {"limits", hm_tb::test_limits},
      {"flip-contain", hm_tb::test_flip_contain},
      {"reset", hm_tb::test_reset},
      {"window", hm_tb::test_window},
      {"ss-credit", hm_tb::test_ss_credit},
      {"random", hm_tb::test_random},
  };
  auto it = tests.find(test);
  if (it == tests.end()) {
    std::printf("hdc_hostmem_tb: unknown test '%s'\nhdc_hostmem_tb: FAIL\n", test.c_str());
    return 1;
  }
  hm_tb::Env env(argc, argv, seed);
  try {
    it->second(env);
  } catch (const std::exception& error) {
    env.chk.error("test stopped: %s", error.what());
  }
  if (env.chk.errors) {
    std::printf("hdc_hostmem_tb: %s FAIL with %u errors\n", test.c_str(), env.chk.errors);
    return 1;
  }
  std::printf("hdc_hostmem_tb: %s PASS\n", test.c_str());
  return 0;
}
