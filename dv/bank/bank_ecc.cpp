#include <string>
#include <vector>

#include "bank_env.h"
#include "hdc_ram_hook.h"

using namespace bank_tb;
using hdc::Line;

namespace {

constexpr unsigned kTagCheckBits = 7;
constexpr unsigned kGranuleBits = 72;
constexpr unsigned kDataRowBits = 576;

// RAM GEOMETRY
// The arrays are found by their shape. A tag row holds one codeword per way,
// way w at [w*cw +: cw]. The data row of a line is found by probing: one bit is
// flipped in a candidate row, the line is read, and a correctable event for the
// line names the row; the bit is then flipped back.
struct Rams {
  std::string tag, data;
  unsigned codeword = 0;
};

Rams find_rams(Env& env) {
  Rams rams;
  unsigned tag_bits = 48 - 6 - env.geo_.bank_bits - env.geo_.set_bits;
  unsigned tag_word = tag_bits + 4;  // state, poison and bias
  rams.codeword = tag_word + kTagCheckBits;
  for (int ram = 0; ram < hdc_ram_count(); ram++) {
    int depth = hdc_ram_depth(ram), width = hdc_ram_width(ram);
    if (depth == int(env.geo_.sets()) && width == int(env.geo_.ways * rams.codeword)) rams.tag = hdc_ram_path(ram);
    if (depth == int(env.geo_.sets() * env.geo_.ways) && width == int(kDataRowBits)) rams.data = hdc_ram_path(ram);
  }
  env.list_rams();
  env.chk.check(!rams.tag.empty(), "no tag RAM of %u x %u registered", env.geo_.sets(), env.geo_.ways * rams.codeword);
  env.chk.check(!rams.data.empty(), "no data RAM of %u x %u registered", env.geo_.sets() * env.geo_.ways,
                kDataRowBits);
  return rams;
}

std::vector<int> data_rows(const Env& env, unsigned set) {
  std::vector<int> rows;
  for (unsigned way = 0; way < env.geo_.ways; way++) {
    rows.push_back(int(set * env.geo_.ways + way));
    int other = int(way * env.geo_.sets() + set);
    if (other != rows.back()) rows.push_back(other);
  }
  return rows;
}

// Bits [64g+8 .. 64g+63] lie in data granule g both when granules are packed as
// 72-bit groups and when the data bits come first, for g up to 7.
unsigned granule_bit(unsigned granule, unsigned offset) {
  unsigned low = granule * kGranuleBits;
  unsigned high = granule * 64 + 63;
  unsigned span = high - low + 1;
  return low + offset % span;
}

int locate(Env& env, const Rams& rams, uint64_t line) {
  for (int row : data_rows(env, env.set_of(line))) {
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

void flip_data(Env& env, const Rams& rams, int row, const std::vector<unsigned>& bits) {
  if (row < 0) return;
  for (unsigned bit : bits) env.flip(rams.data.c_str(), row, int(bit));
  env.steps(2);
}

Op& serial_read(Env& env, uint64_t line, unsigned port) {
  Op& op = env.read(line, port);
  env.drain(kDrain);
  return op;
}

void serial_write(Env& env, uint64_t line, unsigned port, bool full) {
  env.write_random(line, port, full);
  env.drain(kDrain);
}

unsigned fills_of(const Env& env, uint64_t line) {
  auto found = env.fills.find(line);
  return found == env.fills.end() ? 0 : found->second;
}

unsigned notices_of(const Env& env, uint64_t line) {
  unsigned count = 0;
  for (const auto& entry : env.vb_log)
    if (entry.second == line && entry.first == kVbCleanNotice) count++;
  return count;
}

// Line kinds used by the error tests
enum Kind { kHostM, kHostE, kHostS, kDeviceE, kDeviceM, kHostBiasE };

const char* kind_name(Kind kind) {
  switch (kind) {
    case kHostM: return "host M";
    case kHostE: return "host E";
    case kHostS: return "host S";
    case kDeviceE: return "device-bias E";
    case kDeviceM: return "device-bias M";
    default: return "host-bias E";
  }
}

uint64_t install(Env& env, Kind kind, unsigned set, uint64_t index) {
  uint64_t line;
  switch (kind) {
    case kHostM:
    case kHostE:
    case kHostS: line = env.host_line(set, index); break;
    case kDeviceE:
    case kDeviceM: line = env.dev_line(set, index, true); break;
    default: line = env.dev_line(set, index, false); break;
  }
  env.knobs.go_e_for_shared = kind == kHostE ? 1.0 : 0.0;
  if (kind == kHostM || kind == kDeviceM)
    serial_write(env, line, 0, true);
  else
    serial_read(env, line, 0);
  return line;
}

bool dirty(Kind kind) { return kind == kHostM || kind == kDeviceM; }

// A host-bias fill is a RdOwnNoData and an HBM read
unsigned fill_steps(Kind kind) { return kind == kHostBiasE ? 2 : 1; }

bool notice_expected(Kind kind) { return kind == kHostE || kind == kHostBiasE; }

}  // namespace

// DATA ERRORS: single-bit corrected at the same latency, double-bit by line state
bool test_data_ecc(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind kinds[] = {kHostM, kHostE, kHostS, kDeviceE, kDeviceM, kHostBiasE};
  unsigned set = 5;
  uint64_t index = 0;

  for (Kind kind : kinds) {
    // One line alone in its set
    uint64_t line = install(env, kind, set, index++);
    flip_data(env, rams, locate(env, rams, line), {granule_bit(3, unsigned(env.rng.below(64)))});
    unsigned before = env.errs.data_correctable;
    env.steps(20);
    Op& hit = serial_read(env, line, 1);
    unsigned latency = unsigned(hit.first_valid_cycle - hit.accept_cycle);
    env.chk.check(latency == 8, "%s: read hit with a corrected data bit took %u cycles, expected 8", kind_name(kind),
                  latency);
    env.chk.check(env.errs.data_correctable > before, "%s: single-bit data error not reported as correctable",
                  kind_name(kind));
    env.chk.check(env.errs.data_other == 0, "%s: single-bit data error reported as uncorrectable", kind_name(kind));
    set++;
  }

  for (Kind kind : kinds) {
    uint64_t line = install(env, kind, set, index++);
    unsigned fills = fills_of(env, line);
    unsigned uncorrectable = env.errs.data_other;
    unsigned granule = unsigned(env.rng.below(8));
    flip_data(env, rams, locate(env, rams, line), {granule_bit(granule, 1), granule_bit(granule, 5)});
    if (dirty(kind)) env.model->mark_poisoned(line);
    serial_read(env, line, 1);
    serial_read(env, line, 0);
    env.chk.check(env.errs.data_other > uncorrectable, "%s: double-bit data error not reported as uncorrectable",
                  kind_name(kind));
    if (dirty(kind)) {
      env.chk.check(fills_of(env, line) == fills, "%s: dirty line with a double-bit error was fetched again",
                    kind_name(kind));
    } else {
      env.chk.check(fills_of(env, line) == fills + fill_steps(kind),
                    "%s: clean line with a double-bit error made %u fill requests, expected %u", kind_name(kind),
                    fills_of(env, line) - fills, fill_steps(kind));
      env.chk.check(notices_of(env, line) == (notice_expected(kind) ? 1u : 0u),
                    "%s: %u clean-evict notices after invalidation", kind_name(kind), notices_of(env, line));
    }
    set++;
  }
  return finish(env);
}

// FINDING 6: a double-bit error in one granule, then a partial write to another
bool test_ecc_granule(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind kinds[] = {kHostM, kDeviceM, kHostE, kDeviceE, kHostBiasE, kHostS};
  unsigned set = 50;
  uint64_t index = 0;
  for (unsigned round = 0; round < 2; round++) {
    for (Kind kind : kinds) {
      uint64_t line = install(env, kind, set, index++);
      unsigned fills = fills_of(env, line);
      unsigned bad = 5, written = round == 0 ? 0 : 7;
      flip_data(env, rams, locate(env, rams, line), {granule_bit(bad, 2), granule_bit(bad, 9)});
      if (dirty(kind)) env.model->mark_poisoned(line);

      // Partial write to another granule, then reads
      Line data = env.rng.line();
      env.write(line, 1, data, hdc::LineMask(0xff) << (8 * written));
      env.drain(kDrain);
      serial_read(env, line, 0);
      serial_read(env, line, 1);
      if (dirty(kind)) {
        env.chk.check(fills_of(env, line) == fills, "%s: dirty line fetched again after a double-bit error",
                      kind_name(kind));
      } else if (kind == kHostS) {
        // A write to S sends RdOwn whatever the old copy holds
        env.chk.check(fills_of(env, line) == fills + 1, "%s: write to S made %u fills", kind_name(kind),
                      fills_of(env, line) - fills);
      } else {
        env.chk.check(fills_of(env, line) == fills + fill_steps(kind),
                      "%s: partial write over a double-bit error made %u fill requests, expected %u (replay as a miss)",
                      kind_name(kind), fills_of(env, line) - fills, fill_steps(kind));
        env.chk.check(notices_of(env, line) == (notice_expected(kind) ? 1u : 0u),
                      "%s: %u clean-evict notices after invalidation", kind_name(kind), notices_of(env, line));
      }

      // A full-line write without poison clears the line
      env.write(line, 0, env.rng.line(), hdc::kFullMask);
      env.drain(kDrain);
      serial_read(env, line, 1);
      set++;
    }
  }
  return finish(env);
}

// TAG ERRORS: single-bit with younger same-set requests, then double-bit containment
bool test_tag_ecc(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.tag.empty()) return false;
  unsigned set = 20;
  unsigned ways = env.geo_.ways;
  std::vector<uint64_t> lines = {
      install(env, kHostM, set, 0), install(env, kHostE, set, 1), install(env, kDeviceE, set, 2),
      install(env, kHostBiasE, set, 3), install(env, kDeviceM, set, 4),
  };

  // One flipped bit per round, in each way in turn, then a burst of same-set requests
  for (unsigned way = 0; way < ways; way++) {
    for (unsigned pass = 0; pass < 2; pass++) {
      unsigned bit = way * rams.codeword + unsigned(env.rng.below(rams.codeword));
      env.flip(rams.tag.c_str(), int(set), int(bit));
      env.steps(2);
      unsigned before = env.errs.tag_correctable;
      uint64_t at = env.now() + 1;
      env.read(lines[way % lines.size()], 0, true, at);
      env.write_random(lines[(way + 1) % lines.size()], 1, false, at);
      env.read(lines[(way + 2) % lines.size()], 2, true, at);
      env.read(env.host_line(set, 100 + way * 2 + pass), 3, true, at);
      env.read(lines[way % lines.size()], 1, true, at);
      env.drain(kDrain);
      env.chk.check(env.errs.tag_correctable > before, "tag bit %u of set %u: no correctable event", bit, set);
      // The row was rewritten, so reading the set again reports nothing
      before = env.errs.tag_correctable;
      serial_read(env, lines[(way + 3) % lines.size()], 0);
      env.chk.check(env.errs.tag_correctable == before, "tag row of set %u not rewritten after correction", set);
    }
  }
  env.chk.check(!env.errs.fatal && env.errs.tag_other == 0, "single-bit tag errors raised a fatal or other event");
  bool ok = env.drain(kDrain);
  ok = env.read_back_all(kDrain) && ok;

  // Double-bit error in the way of each line: fatal, held, and every request still answered
  unsigned dead = 30;
  uint64_t victim = install(env, kHostM, dead, 0);
  for (unsigned way = 0; way < ways; way++) {
    env.flip(rams.tag.c_str(), int(dead), int(way * rams.codeword + 1));
    env.flip(rams.tag.c_str(), int(dead), int(way * rams.codeword + 6));
  }
  env.steps(2);
  env.read(victim, 0);
  env.drain(kDrain);
  env.chk.check(env.errs.fatal, "double-bit tag error did not raise fatal_o");
  env.chk.check(env.errs.tag_other > 0, "double-bit tag error not reported on err_tag_o");
  for (unsigned i = 0; i < 300; i++) {
    uint64_t line = env.rng.chance(0.5) ? lines[env.rng.below(lines.size())] : env.host_line(dead, env.rng.below(40));
    if (env.rng.chance(0.3))
      env.write_random(line, i, env.rng.chance(0.5));
    else
      env.read(line, i);
  }
  ok = env.drain(kDrain) && ok;
  env.chk.check(env.top()->fatal_o, "fatal_o not held");
  return ok && env.flush_and_compare(kDrain);
}

// FINDING 17: reads parked by stalled responses meet double-bit errors in clean lines on release
bool test_ecc_full_wait(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind clean_kinds[] = {kHostE, kHostS, kDeviceE};
  std::vector<uint64_t> clean, filler;
  std::vector<unsigned> fills;
  for (unsigned i = 0; i < 6; i++) clean.push_back(install(env, clean_kinds[i % 3], 80 + i, i));
  for (unsigned i = 0; i < 16; i++) filler.push_back(install(env, kHostS, 110 + i % 4, 100 + i));
  unsigned uncorrectable = env.errs.data_other;

  // A different granule per line, so that flips of two lines never cancel
  std::vector<int> rows;
  for (uint64_t line : clean) rows.push_back(locate(env, rams, line));
  for (uint64_t line : clean) fills.push_back(fills_of(env, line));
  for (unsigned i = 0; i < clean.size(); i++) flip_data(env, rams, rows[i], {granule_bit(i, 3), granule_bit(i, 11)});

  env.knobs.rsp_ready = 0.0;
  for (unsigned i = 0; i < 64; i++) env.read(i % 3 == 0 ? clean[(i / 3) % clean.size()] : filler[i % filler.size()], i);
  env.steps(500);
  env.knobs.rsp_ready = 0.5;
  bool ok = env.drain(kDrain);
  for (unsigned i = 0; i < clean.size(); i++)
    env.chk.check(fills_of(env, clean[i]) == fills[i] + fill_steps(clean_kinds[i % 3]),
                  "%s line %llx with a double-bit error: %u new fill requests",
                  kind_name(clean_kinds[i % 3]), (unsigned long long)clean[i], fills_of(env, clean[i]) - fills[i]);
  env.chk.check(env.errs.data_other >= uncorrectable + clean.size(), "expected %zu uncorrectable data events, saw %u",
                clean.size(), env.errs.data_other - uncorrectable);
  return finish(env) && ok;
}

// HP-X-10: operations right behind a read that finds an uncorrectable granule
// keep their place after it, and a dirty line's poison mark comes before a
// later full-line write
bool test_ecc_order(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  Kind kinds[] = {kHostE, kHostS, kDeviceE, kHostBiasE, kHostM, kDeviceM};
  unsigned round = 0;
  for (unsigned follow = 0; follow < 4; follow++) {
    for (Kind kind : kinds) {
      for (unsigned delay = 0; delay < 4; delay++) {
        unsigned set = 4 + round % 100;
        uint64_t line = install(env, kind, set, 200 + round);
        round++;
        unsigned granule = unsigned(env.rng.below(8));
        flip_data(env, rams, locate(env, rams, line), {granule_bit(granule, 4), granule_bit(granule, 7)});
        if (dirty(kind)) env.model->mark_poisoned(line);

        // A read, then a full write, a partial write, a second read and a full
        // write, or a mixed train one cycle apart
        uint64_t at = env.now() + 2;
        env.read(line, 0, true, at);
        if (follow == 3) {
          unsigned written = (granule + 3) % 8;
          env.read(line, 1, true, at + delay);
          env.read(line, 2, true, at + delay + 1);
          env.write(line, 3, env.rng.line(), hdc::LineMask(0xff) << (8 * written), false, at + delay + 2);
          env.read(line, 0, true, at + delay + 3);
          env.write(line, 1, env.rng.line(), hdc::kFullMask, false, at + delay + 4);
        } else if (follow == 0) {
          env.write(line, 1, env.rng.line(), hdc::kFullMask, false, at + delay);
        } else if (follow == 1) {
          unsigned written = (granule + 1) % 8;
          env.write(line, 1, env.rng.line(), hdc::LineMask(0xff) << (8 * written), false, at + delay);
        } else {
          env.read(line, 1, true, at + delay);
          env.write(line, 2, env.rng.line(), hdc::kFullMask, false, at + delay + 1);
        }
        env.read(line, 3, true, at + delay + 2);
        env.drain(kDrain);
        serial_read(env, line, 0);
      }
    }
  }
  return finish(env);
}

// SNOOP OF AN M LINE WITH AN UNCORRECTABLE GRANULE
bool test_snoop_ecc(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  unsigned set = 20;
  uint64_t index = 0;
  for (unsigned op : {unsigned(kSnpCur), unsigned(kSnpData), unsigned(kSnpInv)}) {
    uint64_t line = install(env, kHostM, set++, index++);
    unsigned uncorrectable = env.errs.data_other;
    flip_data(env, rams, locate(env, rams, line), {granule_bit(5, 3), granule_bit(5, 17)});
    env.model->mark_poisoned(line);
    Snoop& snp = env.snoop(line, op);
    env.drain(kDrain);
    env.chk.check(snp.state == Snoop::kDone && snp.forwards && snp.poison_seen,
                  "%s of an M line with an uncorrectable granule: %s, poison %d", snp_name(op), rsp_name(snp.rsp),
                  snp.poison_seen);
    env.chk.check(env.errs.data_other > uncorrectable, "%s of an M line: uncorrectable granule not logged",
                  snp_name(op));
    unsigned fills = fills_of(env, line);
    serial_read(env, line, 1);
    // SnpCur leaves the line M and poisoned, the others leave it I.
    bool held = op == kSnpCur;
    env.chk.check(held ? fills_of(env, line) == fills : fills_of(env, line) > fills,
                  "%s of an M line with an uncorrectable granule: line %s afterwards", snp_name(op),
                  fills_of(env, line) == fills ? "held" : "fetched again");
  }
  return finish(env);
}

// SNOOPS OF DIRTY LINES WITH UNCORRECTABLE GRANULES WHILE THE FIX-UP QUEUE IS FULL
// Clean lines with uncorrectable granules queue invalidations that wait for a
// clean-evict notice, which is held back. SnpCur of dirty lines with
// uncorrectable granules then needs room for their poison marks. The bad bits
// are mended afterwards, so only the poison mark in the tag row can make a
// later read of a dirty line come back poisoned.
bool test_fixup_full(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  std::vector<uint64_t> clean, dirty_lines;
  std::vector<int> clean_rows, dirty_rows;
  for (unsigned i = 0; i < 6; i++) clean.push_back(install(env, kHostE, 40 + i, 900 + i));
  for (unsigned i = 0; i < 4; i++) dirty_lines.push_back(install(env, kHostM, 50 + i, 950 + i));
  for (uint64_t line : clean) clean_rows.push_back(locate(env, rams, line));
  for (uint64_t line : dirty_lines) dirty_rows.push_back(locate(env, rams, line));
  std::vector<unsigned> bits = {granule_bit(3, 5), granule_bit(3, 21)};
  for (int row : clean_rows) flip_data(env, rams, row, bits);
  for (int row : dirty_rows) flip_data(env, rams, row, bits);
  for (uint64_t line : dirty_lines) env.model->mark_poisoned(line);

  // The next notice grant comes long after the one held now is used
  env.knobs.grant_min = env.knobs.grant_max = 4000;
  std::vector<Op*> reads;
  for (unsigned i = 0; i < clean.size(); i++) reads.push_back(&env.read(clean[i], i));
  env.steps(300);
  unsigned waiting = 0;
  for (const Op* rd : reads) waiting += rd->done ? 0 : 1;
  std::vector<Snoop*> snoops;
  for (uint64_t line : dirty_lines) snoops.push_back(&env.snoop(line, kSnpCur));
  env.run_until(
      [&] {
        for (const Snoop* snp : snoops)
          if (snp->state != Snoop::kDone) return false;
        return true;
      },
      3000, "the snoops of the dirty lines");
  unsigned retried = 0;
  for (const Snoop* snp : snoops) {
    retried += snp->retries ? 1 : 0;
    env.chk.check(snp->state == Snoop::kDone && snp->rsp == kRspVFwdV && snp->poison_seen,
                  "SnpCur of line %llx with an uncorrectable granule: %s, poison %d", (unsigned long long)snp->addr,
                  rsp_name(snp->rsp), snp->poison_seen);
  }
  unsigned still = 0;
  for (const Op* rd : reads) still += rd->done ? 0 : 1;
  env.chk.info("%u of %zu clean reads waited for their invalidation, %u when the snoops were answered, %u snoops retried",
               waiting, reads.size(), still, retried);
  env.chk.check(waiting >= 4 && still >= 4, "only %u clean reads waited for an invalidation", still);
  env.chk.check(retried > 0, "no snoop found the fix-up queue without room");

  env.knobs.grant_min = env.knobs.grant_max = 1;
  env.drain(kDrain);
  for (int row : dirty_rows) flip_data(env, rams, row, bits);
  unsigned uncorrectable = env.errs.data_other;
  for (uint64_t line : dirty_lines) {
    Op& rd = serial_read(env, line, 1);
    env.chk.check(rd.done && rd.poison_seen, "dirty line %llx read back without poison after SnpCur",
                  (unsigned long long)line);
  }
  env.chk.check(env.errs.data_other == uncorrectable, "a mended line still logged an uncorrectable granule");
  return finish(env);
}

// PATROL SCRUB OF PLANTED ERRORS
namespace {

void scrub_set(Env& env, unsigned set) {
  for (unsigned way = 0; way < env.geo_.ways; way++) env.maint_way(kMopScrub, set, way);
  env.drain(kDrain);
}

unsigned events_of(const std::vector<uint64_t>& addrs, size_t from, uint64_t line) {
  unsigned count = 0;
  for (size_t i = from; i < addrs.size(); i++) count += addrs[i] == line ? 1 : 0;
  return count;
}

}  // namespace

bool test_scrub(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty() || rams.tag.empty()) return false;
  unsigned set = 33 % env.geo_.sets();
  uint64_t index = 700;
  uint64_t clean = install(env, kHostE, set, index++);
  uint64_t dirty_line = install(env, kHostM, set, index++);
  int clean_row = locate(env, rams, clean);
  int dirty_row = locate(env, rams, dirty_line);

  // Single-bit errors in the tag row and in both lines
  size_t tag_mark = env.errs.tag_addrs.size(), data_mark = env.errs.data_addrs.size();
  unsigned uncorrectable = env.errs.data_other;
  env.flip(rams.tag.c_str(), int(set), int(rams.codeword + 2));
  flip_data(env, rams, clean_row, {granule_bit(2, 11)});
  flip_data(env, rams, dirty_row, {granule_bit(6, 40)});
  scrub_set(env, set);
  env.chk.check(env.errs.tag_addrs.size() > tag_mark, "scrub of set %u logged no tag error", set);
  for (size_t i = tag_mark; i < env.errs.tag_addrs.size(); i++)
    env.chk.check(env.errs.tag_classes[i] == kErrCorrectable && env.errs.tag_srcs[i] == 0,
                  "scrub tag event class %u source %u, expected correctable from TAG", env.errs.tag_classes[i],
                  env.errs.tag_srcs[i]);
  for (uint64_t line : {clean, dirty_line})
    env.chk.check(events_of(env.errs.data_addrs, data_mark, line) == 1, "scrub logged %u data events for line %llx",
                  events_of(env.errs.data_addrs, data_mark, line), (unsigned long long)line);
  for (size_t i = data_mark; i < env.errs.data_addrs.size(); i++)
    env.chk.check(env.errs.data_classes[i] == kErrCorrectable && env.errs.data_srcs[i] == 1,
                  "scrub data event class %u source %u, expected correctable from DATA", env.errs.data_classes[i],
                  env.errs.data_srcs[i]);
  env.chk.check(env.errs.data_other == uncorrectable, "single-bit errors logged as uncorrectable");

  // The scrub rewrote what it corrected, so a second patrol and reads find nothing.
  tag_mark = env.errs.tag_addrs.size();
  data_mark = env.errs.data_addrs.size();
  scrub_set(env, set);
  serial_read(env, clean, 1);
  serial_read(env, dirty_line, 2);
  env.chk.check(env.errs.tag_addrs.size() == tag_mark, "tag row of set %u not rewritten by the scrub", set);
  env.chk.check(env.errs.data_addrs.size() == data_mark, "%zu data errors left after the scrub corrected them",
                env.errs.data_addrs.size() - data_mark);
  env.chk.check(fills_of(env, clean) == 1 && fills_of(env, dirty_line) == 1, "a corrected line was fetched again");

  // Uncorrectable: the clean line is invalidated with CleanEvict, the dirty one poisoned.
  data_mark = env.errs.data_addrs.size();
  flip_data(env, rams, clean_row, {granule_bit(1, 4), granule_bit(1, 30)});
  flip_data(env, rams, dirty_row, {granule_bit(4, 4), granule_bit(4, 30)});
  env.model->mark_poisoned(dirty_line);
  scrub_set(env, set);
  env.chk.check(env.errs.data_other >= uncorrectable + 2, "scrub logged %u uncorrectable data errors, expected 2",
                env.errs.data_other - uncorrectable);
  env.chk.check(notices_of(env, clean) == 1, "clean line with an uncorrectable granule: %u clean-evict notices",
                notices_of(env, clean));
  env.wait_vb_empty(kDrain);
  serial_read(env, clean, 0);
  serial_read(env, dirty_line, 0);
  env.chk.check(fills_of(env, clean) == 2, "clean line not fetched again after the scrub invalidated it");
  env.chk.check(fills_of(env, dirty_line) == 1, "dirty line with an uncorrectable granule was dropped");
  return finish(env);
}

// SNOOP PARKED ON THE LOCK OF A WRITE THAT FINDS AN UNCORRECTABLE GRANULE
bool test_snoop_dropped_lock(Env& env) {
  start(env);
  Rams rams = find_rams(env);
  if (rams.data.empty()) return false;
  unsigned set = 24;
  uint64_t index = 800;
  unsigned parked = 0;
  for (unsigned offset = 0; offset < 6; offset++) {
    for (unsigned op = kSnpData; op <= kSnpCur; op++) {
      uint64_t line = install(env, kHostE, set + offset, index++);
      flip_data(env, rams, locate(env, rams, line), {granule_bit(5, 2), granule_bit(5, 9)});
      Op& write = env.write(line, 1, env.rng.line(), hdc::LineMask(0xff));
      Snoop* snp = nullptr;
      env.on_cycle = [&] {
        if (!snp && write.accepted) snp = &env.snoop(line, op, write.accept_cycle + 1 + offset);
      };
      env.run_until([&] { return snp && snp->state == Snoop::kDone; }, 3000, "the snoop behind the dropped lock");
      env.on_cycle = nullptr;
      env.drain(kDrain);
      if (!snp) continue;
      bool waited = false;
      for (unsigned result : snp->results) waited = waited || result == kSnrWait;
      parked += waited ? 1 : 0;
      env.chk.check(snp->state == Snoop::kDone, "%s at offset %u behind a dropped write lock was not answered",
                    snp_name(op), offset);
      serial_read(env, line, 0);
    }
  }
  env.chk.info("%u snoops parked on a write lock before it was dropped", parked);
  return finish(env);
}
