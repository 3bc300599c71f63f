#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_secded.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// REFERENCE CODE
// Built from the construction rule of the SECDED package: for each data bit in
// turn, the lowest odd weight >= 3 with columns left, then the column whose
// rows carry the fewest ones, then the smaller mask.
struct HsiaoCode {
  int data_w = 0;
  int check_w = 0;
  std::vector<unsigned> columns;
};

void combinations(int rows, int weight, int first, unsigned mask, std::vector<unsigned>& out) {
  if (weight == 0) {
    out.push_back(mask);
    return;
  }
  for (int row = first; row <= rows - weight; row++) {
    combinations(rows, weight - 1, row + 1, mask | (1u << row), out);
  }
}

HsiaoCode build_code(int data_w) {
  HsiaoCode code;
  code.data_w = data_w;
  code.check_w = data_w <= 57 ? 7 : 8;
  std::vector<int> row_weight(code.check_w, 0);
  std::vector<unsigned> pool;
  int weight = 1;
  while (static_cast<int>(code.columns.size()) < data_w) {
    if (pool.empty()) {
      weight += 2;
      if (weight > code.check_w) break;
      combinations(code.check_w, weight, 0, 0, pool);
      std::sort(pool.begin(), pool.end());
    }
    auto cost = [&](unsigned mask) {
      int total = 0;
      for (int row = 0; row < code.check_w; row++) {
        if (mask >> row & 1) total += row_weight[row];
      }
      return total;
    };
    auto best = std::min_element(pool.begin(), pool.end(), [&](unsigned a, unsigned b) {
      int cost_a = cost(a);
      int cost_b = cost(b);
      return cost_a != cost_b ? cost_a < cost_b : a < b;
    });
    unsigned chosen = *best;
    pool.erase(best);
    code.columns.push_back(chosen);
    for (int row = 0; row < code.check_w; row++) {
      if (chosen >> row & 1) row_weight[row]++;
    }
  }
  return code;
}

unsigned encode(const HsiaoCode& code, uint64_t data) {
  unsigned check = 0;
  for (int i = 0; i < code.data_w; i++) {
    if (data >> i & 1) check ^= code.columns[i];
  }
  return check;
}

struct Decoded {
  uint64_t data;
  unsigned syndrome;
  bool corrected;
  bool uncorrectable;
};

Decoded decode(const HsiaoCode& code, uint64_t data, unsigned check) {
  Decoded result{data, encode(code, data) ^ check, false, false};
  if (result.syndrome == 0) return result;
  if (__builtin_popcount(result.syndrome) == 1) {
    result.corrected = true;
    return result;
  }
  for (int i = 0; i < code.data_w; i++) {
    if (code.columns[i] == result.syndrome) {
      result.data ^= uint64_t{1} << i;
      result.corrected = true;
      return result;
    }
  }
  result.uncorrectable = true;
  return result;
}

uint64_t width_mask(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

// CODE PROPERTIES
// Checked on the reference matrices so that a slip in the construction above
// cannot pass as a Hsiao code.
void check_properties(TbCheck& check, const HsiaoCode& code) {
  check.expect(static_cast<int>(code.columns.size()) == code.data_w, "%d-bit code has %zu columns",
               code.data_w, code.columns.size());
  std::vector<unsigned> sorted = code.columns;
  std::sort(sorted.begin(), sorted.end());
  check.expect(std::adjacent_find(sorted.begin(), sorted.end()) == sorted.end(),
               "%d-bit code repeats a column", code.data_w);
  int total = 0;
  for (unsigned column : code.columns) {
    int weight = __builtin_popcount(column);
    total += weight;
    check.expect(weight >= 3 && (weight & 1), "%d-bit code column %#x has weight %d", code.data_w,
                 column, weight);
  }

  // least total weight: fill the odd weight classes in order
  int least = 0;
  int left = code.data_w;
  for (int weight = 3; weight <= code.check_w && left > 0; weight += 2) {
    int size = 1;
    for (int i = 0; i < weight; i++) size = size * (code.check_w - i) / (i + 1);
    int taken = std::min(size, left);
    least += taken * weight;
    left -= taken;
  }
  check.expect(total == least, "%d-bit code total weight %d, least %d", code.data_w, total, least);

  std::vector<int> rows(code.check_w, 0);
  for (unsigned column : code.columns) {
    for (int row = 0; row < code.check_w; row++) rows[row] += column >> row & 1;
  }
  auto [low, high] = std::minmax_element(rows.begin(), rows.end());
  std::printf("%d-bit code: %d check bits, total weight %d, row weights %d to %d\n", code.data_w,
              code.check_w, total, *low, *high);
  check.expect(*high - *low <= 1, "%d-bit code rows unbalanced, %d to %d", code.data_w, *low,
               *high);
}

// ONE CODE AGAINST THE RTL
struct WordPort {
  int data_w;
  std::function<void(uint64_t, unsigned)> drive;
  std::function<unsigned()> enc;
  std::function<Decoded()> dec;
};

void check_word(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code, const WordPort& port,
                uint64_t data, unsigned stored_check, const char* what) {
  port.drive(data, stored_check);
  dut.eval();
  Decoded want = decode(code, data, stored_check);
  Decoded got = port.dec();
  check.expect(got.data == want.data && got.syndrome == want.syndrome &&
                   got.corrected == want.corrected && got.uncorrectable == want.uncorrectable,
               "%d-bit %s: data %#llx check %#x: rtl data %#llx syn %#x c%d u%d, ref data %#llx "
               "syn %#x c%d u%d",
               code.data_w, what, (unsigned long long)data, stored_check,
               (unsigned long long)got.data, got.syndrome, got.corrected, got.uncorrectable,
               (unsigned long long)want.data, want.syndrome, want.corrected, want.uncorrectable);
}

void run_word_code(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code, const WordPort& port,
                   std::mt19937_64& random, int words) {
  const int n = code.data_w + code.check_w;
  const uint64_t mask = width_mask(code.data_w);
  uint64_t singles = 0, doubles = 0;
  for (int w = 0; w < words; w++) {
    uint64_t data = w == 0 ? 0 : w == 1 ? mask : random() & mask;
    unsigned good = encode(code, data);

    port.drive(data, good);
    dut.eval();
    check.expect(port.enc() == good, "%d-bit encode %#llx: rtl %#x ref %#x", code.data_w,
                 (unsigned long long)data, port.enc(), good);
    Decoded clean = port.dec();
    check.expect(clean.data == data && clean.syndrome == 0 && !clean.corrected &&
                     !clean.uncorrectable,
                 "%d-bit clean word %#llx not passed through", code.data_w,
                 (unsigned long long)data);

    auto flip = [&](uint64_t& d, unsigned& c, int position) {
      if (position < code.data_w) {
        d ^= uint64_t{1} << position;
      } else {
        c ^= 1u << (position - code.data_w);
      }
    };

    for (int a = 0; a < n; a++) {
      uint64_t d = data;
      unsigned c = good;
      flip(d, c, a);
      check_word(check, dut, code, port, d, c, "single");
      Decoded got = port.dec();
      check.expect(got.data == data && got.corrected && !got.uncorrectable,
                   "%d-bit single error at %d of %#llx not corrected", code.data_w, a,
                   (unsigned long long)data);
      singles++;
      for (int b = a + 1; b < n; b++) {
        uint64_t d2 = d;
        unsigned c2 = c;
        flip(d2, c2, b);
        check_word(check, dut, code, port, d2, c2, "double");
        Decoded got2 = port.dec();
        check.expect(got2.uncorrectable && !got2.corrected,
                     "%d-bit double error at %d,%d of %#llx not flagged", code.data_w, a, b,
                     (unsigned long long)data);
        doubles++;
      }
    }
  }
  std::printf("%d-bit code: %d words, %llu single and %llu double errors\n", code.data_w, words,
              (unsigned long long)singles, (unsigned long long)doubles);
}

// LINE
constexpr int kGranules = 8;

struct Line {
  std::array<uint64_t, kGranules> data{};
  std::array<unsigned, kGranules> check{};
};

void drive_line(Vtb_secded& dut, const Line& line) {
  for (int g = 0; g < kGranules; g++) {
    dut.line_data_i[2 * g] = static_cast<uint32_t>(line.data[g]);
    dut.line_data_i[2 * g + 1] = static_cast<uint32_t>(line.data[g] >> 32);
  }
  uint64_t check = 0;
  for (int g = 0; g < kGranules; g++) check |= uint64_t{line.check[g] & 0xff} << (8 * g);
  dut.line_check_i = check;
}

void check_line(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code, const Line& line,
                const char* what) {
  drive_line(dut, line);
  dut.eval();
  for (int g = 0; g < kGranules; g++) {
    Decoded want = decode(code, line.data[g], line.check[g]);
    uint64_t got_data = uint64_t{dut.line_dec_data_o[2 * g]} |
                        uint64_t{dut.line_dec_data_o[2 * g + 1]} << 32;
    unsigned got_syndrome = (dut.line_syndrome_o >> (8 * g)) & 0xff;
    bool got_corrected = dut.line_corrected_o >> g & 1;
    bool got_uncorrectable = dut.line_uncorrectable_o >> g & 1;
    check.expect(got_data == want.data && got_syndrome == want.syndrome &&
                     got_corrected == want.corrected && got_uncorrectable == want.uncorrectable,
                 "line %s granule %d: rtl data %#llx syn %#x c%d u%d, ref data %#llx syn %#x c%d "
                 "u%d",
                 what, g, (unsigned long long)got_data, got_syndrome, got_corrected,
                 got_uncorrectable, (unsigned long long)want.data, want.syndrome,
                 want.corrected, want.uncorrectable);
  }
}

Line random_line(const HsiaoCode& code, std::mt19937_64& random) {
  Line line;
  for (int g = 0; g < kGranules; g++) {
    line.data[g] = random();
    line.check[g] = encode(code, line.data[g]);
  }
  return line;
}

void flip_line(Line& line, int granule, int position) {
  if (position < 64) {
    line.data[granule] ^= uint64_t{1} << position;
  } else {
    line.check[granule] ^= 1u << (position - 64);
  }
}

void run_line(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code, std::mt19937_64& random) {
  // encoder
  for (int i = 0; i < 1000; i++) {
    Line line = random_line(code, random);
    drive_line(dut, line);
    dut.eval();
    for (int g = 0; g < kGranules; g++) {
      unsigned got = (dut.line_enc_o >> (8 * g)) & 0xff;
      check.expect(got == line.check[g], "line encode granule %d: rtl %#x ref %#x", g, got,
                   line.check[g]);
    }
  }

  // every single error of a line
  for (int i = 0; i < 16; i++) {
    Line line = random_line(code, random);
    for (int g = 0; g < kGranules; g++) {
      for (int p = 0; p < 72; p++) {
        Line bad = line;
        flip_line(bad, g, p);
        check_line(check, dut, code, bad, "single");
      }
    }
  }

  // every double error inside each granule
  for (int i = 0; i < 2; i++) {
    Line line = random_line(code, random);
    for (int g = 0; g < kGranules; g++) {
      for (int a = 0; a < 72; a++) {
        for (int b = a + 1; b < 72; b++) {
          Line bad = line;
          flip_line(bad, g, a);
          flip_line(bad, g, b);
          check_line(check, dut, code, bad, "double");
        }
      }
    }
  }

  // mixed error classes across the granules
  std::uniform_int_distribution<int> position(0, 71);
  for (int i = 0; i < 20000; i++) {
    Line bad = random_line(code, random);
    for (int g = 0; g < kGranules; g++) {
      int errors = static_cast<int>(random() % 3);
      int a = position(random);
      int b = position(random);
      while (b == a) b = position(random);
      if (errors >= 1) flip_line(bad, g, a);
      if (errors == 2) flip_line(bad, g, b);
    }
    check_line(check, dut, code, bad, "mixed");
  }
}

// UNCORRECTABLE PATTERN
// The package documents the pattern as the granule check bits inverted.
void run_poison(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code, std::mt19937_64& random) {
  for (int i = 0; i < 2000; i++) {
    uint64_t data = random();
    dut.data64_i = data;
    dut.eval();
    unsigned pattern = dut.poison64_o;
    check.expect(pattern == (encode(code, data) ^ 0xffu), "poison check of %#llx: rtl %#x",
                 (unsigned long long)data, pattern);
    Decoded want = decode(code, data, pattern);
    check.expect(want.uncorrectable, "poison pattern of %#llx decodes correctable in the reference",
                 (unsigned long long)data);
    for (int p = -1; p < 8; p++) {
      unsigned stored = p < 0 ? pattern : pattern ^ (1u << p);
      dut.check64_i = stored;
      dut.eval();
      check.expect(dut.dec64_uncorrectable_o && !dut.dec64_corrected_o &&
                       dut.dec64_data_o == data,
                   "poisoned granule %#llx with check bit %d flipped not uncorrectable",
                   (unsigned long long)data, p);
    }
  }
}

// LINE WITH POISON
// The poison bit is data bit 64 of granule 0, which uses the 65-bit code.
// Error positions follow the RAM entry: data 0 to 511, check 512 to 575 and
// poison 576.
constexpr int kDataBits = 512;
constexpr int kCheckBits = 64;
constexpr int kEntryBits = kDataBits + kCheckBits + 1;
constexpr int kPoisonPosition = kEntryBits - 1;

struct PoisonLine {
  Line line;
  bool poison = false;
};

// Reference for the 65-bit code, with bit 64 held apart from the low word
unsigned encode_first(const HsiaoCode& code, uint64_t data, bool poison) {
  unsigned check = 0;
  for (int i = 0; i < code.data_w; i++) {
    bool set = i < 64 ? (data >> i & 1) : poison;
    if (set) check ^= code.columns[i];
  }
  return check;
}

struct DecodedFirst {
  uint64_t data;
  bool poison;
  unsigned syndrome;
  bool corrected;
  bool uncorrectable;
};

DecodedFirst decode_first(const HsiaoCode& code, uint64_t data, bool poison, unsigned check) {
  DecodedFirst result{data, poison, encode_first(code, data, poison) ^ check, false, false};
  if (result.syndrome == 0) return result;
  if (__builtin_popcount(result.syndrome) == 1) {
    result.corrected = true;
    return result;
  }
  for (int i = 0; i < code.data_w; i++) {
    if (code.columns[i] == result.syndrome) {
      if (i < 64) {
        result.data ^= uint64_t{1} << i;
      } else {
        result.poison = !result.poison;
      }
      result.corrected = true;
      return result;
    }
  }
  result.uncorrectable = true;
  return result;
}

PoisonLine random_poison_line(const HsiaoCode& code64, const HsiaoCode& code65, bool poison,
                              std::mt19937_64& random) {
  PoisonLine entry;
  entry.poison = poison;
  for (int g = 0; g < kGranules; g++) {
    entry.line.data[g] = random();
    entry.line.check[g] = g == 0 ? encode_first(code65, entry.line.data[0], poison)
                                 : encode(code64, entry.line.data[g]);
  }
  return entry;
}

int granule_of(int position) {
  if (position < kDataBits) return position / 64;
  if (position < kDataBits + kCheckBits) return (position - kDataBits) / 8;
  return 0;
}

void flip_entry(PoisonLine& entry, int position) {
  if (position < kDataBits) {
    entry.line.data[position / 64] ^= uint64_t{1} << (position % 64);
  } else if (position < kDataBits + kCheckBits) {
    int bit = position - kDataBits;
    entry.line.check[bit / 8] ^= 1u << (bit % 8);
  } else {
    entry.poison = !entry.poison;
  }
}

struct PoisonLineResult {
  std::array<uint64_t, kGranules> data{};
  bool poison = false;
  unsigned corrected = 0;
  unsigned uncorrectable = 0;
};

void drive_poison_line(Vtb_secded& dut, const PoisonLine& entry) {
  for (int g = 0; g < kGranules; g++) {
    dut.pline_data_i[2 * g] = static_cast<uint32_t>(entry.line.data[g]);
    dut.pline_data_i[2 * g + 1] = static_cast<uint32_t>(entry.line.data[g] >> 32);
  }
  uint64_t check = 0;
  for (int g = 0; g < kGranules; g++) check |= uint64_t{entry.line.check[g] & 0xff} << (8 * g);
  dut.pline_check_i = check;
  dut.pline_poison_i = entry.poison;
}

// Compares every decoder output with the reference and returns what the RTL gave
PoisonLineResult check_poison_line(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code64,
                                   const HsiaoCode& code65, const PoisonLine& entry,
                                   const char* what) {
  drive_poison_line(dut, entry);
  dut.eval();
  PoisonLineResult got;
  got.poison = dut.pline_dec_poison_o;
  got.corrected = dut.pline_corrected_o;
  got.uncorrectable = dut.pline_uncorrectable_o;
  for (int g = 0; g < kGranules; g++) {
    got.data[g] = uint64_t{dut.pline_dec_data_o[2 * g]} |
                  uint64_t{dut.pline_dec_data_o[2 * g + 1]} << 32;
    unsigned got_syndrome = (dut.pline_syndrome_o >> (8 * g)) & 0xff;
    bool got_corrected = got.corrected >> g & 1;
    bool got_uncorrectable = got.uncorrectable >> g & 1;
    DecodedFirst want{};
    if (g == 0) {
      want = decode_first(code65, entry.line.data[0], entry.poison, entry.line.check[0]);
    } else {
      Decoded plain = decode(code64, entry.line.data[g], entry.line.check[g]);
      want = DecodedFirst{plain.data, got.poison, plain.syndrome, plain.corrected,
                          plain.uncorrectable};
    }
    check.expect(got.data[g] == want.data && got.poison == want.poison &&
                     got_syndrome == want.syndrome && got_corrected == want.corrected &&
                     got_uncorrectable == want.uncorrectable,
                 "poison line %s granule %d: rtl data %#llx poison %d syn %#x c%d u%d, ref data "
                 "%#llx poison %d syn %#x c%d u%d",
                 what, g, (unsigned long long)got.data[g], got.poison, got_syndrome,
                 got_corrected, got_uncorrectable, (unsigned long long)want.data, want.poison,
                 want.syndrome, want.corrected, want.uncorrectable);
  }
  return got;
}

bool same_line(const PoisonLineResult& got, const PoisonLine& entry) {
  return got.data == entry.line.data && got.poison == entry.poison;
}

void run_poison_line(TbCheck& check, Vtb_secded& dut, const HsiaoCode& code64,
                     const HsiaoCode& code65, std::mt19937_64& random, int single_lines,
                     int double_lines) {
  // encoder
  for (int i = 0; i < 2000; i++) {
    PoisonLine entry = random_poison_line(code64, code65, i & 1, random);
    drive_poison_line(dut, entry);
    dut.eval();
    for (int g = 0; g < kGranules; g++) {
      unsigned got = (dut.pline_enc_o >> (8 * g)) & 0xff;
      check.expect(got == entry.line.check[g],
                   "poison line encode granule %d poison %d: rtl %#x ref %#x", g, entry.poison,
                   got, entry.line.check[g]);
    }
    PoisonLineResult clean = check_poison_line(check, dut, code64, code65, entry, "clean");
    check.expect(same_line(clean, entry) && clean.corrected == 0 && clean.uncorrectable == 0,
                 "clean poison line %d not passed through", i);
  }

  // every single error of the entry, corrected with poison intact
  uint64_t singles = 0;
  for (int i = 0; i < single_lines; i++) {
    PoisonLine entry = random_poison_line(code64, code65, i & 1, random);
    for (int a = 0; a < kEntryBits; a++) {
      PoisonLine bad = entry;
      flip_entry(bad, a);
      PoisonLineResult got = check_poison_line(check, dut, code64, code65, bad, "single");
      check.expect(same_line(got, entry) && got.corrected == (1u << granule_of(a)) &&
                       got.uncorrectable == 0,
                   "single error at %d (poison %d) not corrected: poison %d c%#x u%#x", a,
                   entry.poison, got.poison, got.corrected, got.uncorrectable);
      singles++;
    }
  }

  // every double error of the entry: one granule uncorrectable and the line poisoned, or two
  // granules corrected
  uint64_t doubles = 0;
  uint64_t poison_doubles = 0;
  for (int i = 0; i < double_lines; i++) {
    PoisonLine entry = random_poison_line(code64, code65, i & 1, random);
    for (int a = 0; a < kEntryBits; a++) {
      PoisonLine once = entry;
      flip_entry(once, a);
      for (int b = a + 1; b < kEntryBits; b++) {
        PoisonLine bad = once;
        flip_entry(bad, b);
        PoisonLineResult got = check_poison_line(check, dut, code64, code65, bad, "double");
        int granule_a = granule_of(a);
        int granule_b = granule_of(b);
        if (granule_a == granule_b) {
          bool delivered_poison = got.poison || got.uncorrectable != 0;
          check.expect(got.uncorrectable == (1u << granule_a) && got.corrected == 0 &&
                           delivered_poison,
                       "double error at %d,%d (poison %d) not detected: poison %d c%#x u%#x", a,
                       b, entry.poison, got.poison, got.corrected, got.uncorrectable);
        } else {
          check.expect(same_line(got, entry) &&
                           got.corrected == ((1u << granule_a) | (1u << granule_b)) &&
                           got.uncorrectable == 0,
                       "errors at %d,%d in two granules (poison %d) not corrected: poison %d "
                       "c%#x u%#x",
                       a, b, entry.poison, got.poison, got.corrected, got.uncorrectable);
        }
        doubles++;
        if (b == kPoisonPosition) poison_doubles++;
      }
    }
  }
  std::printf("poison line: %d and %d lines, %llu single and %llu double errors, %llu doubles "
              "with the poison bit\n",
              single_lines, double_lines, (unsigned long long)singles, (unsigned long long)doubles,
              (unsigned long long)poison_doubles);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_secded>(context.get());
  TbCheck check("lib_secded");
  std::mt19937_64 random(seed_from_args(argc, argv, 1));

  HsiaoCode code36 = build_code(36);
  HsiaoCode code38 = build_code(38);
  HsiaoCode code64 = build_code(64);
  HsiaoCode code65 = build_code(65);
  for (const HsiaoCode* code : {&code36, &code38, &code64, &code65}) {
    check_properties(check, *code);
  }

  WordPort port36{36,
                  [&](uint64_t d, unsigned c) {
                    dut->data36_i = d;
                    dut->check36_i = c;
                  },
                  [&]() { return unsigned{dut->enc36_o}; },
                  [&]() {
                    return Decoded{dut->dec36_data_o, dut->dec36_syndrome_o,
                                   bool(dut->dec36_corrected_o), bool(dut->dec36_uncorrectable_o)};
                  }};
  WordPort port38{38,
                  [&](uint64_t d, unsigned c) {
                    dut->data38_i = d;
                    dut->check38_i = c;
                  },
                  [&]() { return unsigned{dut->enc38_o}; },
                  [&]() {
                    return Decoded{dut->dec38_data_o, dut->dec38_syndrome_o,
                                   bool(dut->dec38_corrected_o), bool(dut->dec38_uncorrectable_o)};
                  }};
  WordPort port64{64,
                  [&](uint64_t d, unsigned c) {
                    dut->data64_i = d;
                    dut->check64_i = c;
                  },
                  [&]() { return unsigned{dut->enc64_o}; },
                  [&]() {
                    return Decoded{dut->dec64_data_o, dut->dec64_syndrome_o,
                                   bool(dut->dec64_corrected_o), bool(dut->dec64_uncorrectable_o)};
                  }};

  run_word_code(check, *dut, code36, port36, random, 200);
  run_word_code(check, *dut, code38, port38, random, 200);
  run_word_code(check, *dut, code64, port64, random, 100);
  run_line(check, *dut, code64, random);
  run_poison(check, *dut, code64, random);
  run_poison_line(check, *dut, code64, code65, random, 128, 24);

  dut->final();
  return check.finish();
}
