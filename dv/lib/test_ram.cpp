#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ram.h"
#include "hdc_ram_hook.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// SHAPES, as instantiated by tb_ram
constexpr int kSpCount = 7;
constexpr int kRfCount = 6;
constexpr int kSpDepth[kSpCount] = {128, 128, 2048, 1024, 1024, 256, 16};
constexpr int kSpWidth[kSpCount] = {688, 360, 576, 576, 93, 95, 40};
constexpr int kRfDepth[kRfCount] = {64, 32, 16, 4, 32, 272};
constexpr int kRfWidth[kRfCount] = {577, 641, 577, 577, 577, 521};
constexpr int kSpPortWords = (688 + 31) / 32;
constexpr int kRfPortWords = (641 + 31) / 32;

using Row = std::vector<uint32_t>;

int words_of(int width) { return (width + 31) / 32; }

void clip(Row& row, int width) {
  if (width % 32) row.back() &= (1u << (width % 32)) - 1;
}

Row random_row(std::mt19937_64& random, int width) {
  Row row(words_of(width));
  for (uint32_t& word : row) word = static_cast<uint32_t>(random());
  clip(row, width);
  return row;
}

// Reference contents; a row is unknown until written, unless the models
// start from the hook's pattern.
struct RefRam {
  int depth;
  int width;
  std::vector<Row> rows;
  std::vector<bool> known;
};

std::string hex(const Row& row) {
  std::string text;
  char buffer[16];
  for (int i = static_cast<int>(row.size()) - 1; i >= 0; i--) {
    std::snprintf(buffer, sizeof buffer, "%08x", row[i]);
    text += buffer;
  }
  return text;
}

class Bench {
 public:
  Bench(Vtb_ram& dut, TbCheck& check, bool hooked) : dut_(dut), check_(check), hooked_(hooked) {
    for (int i = 0; i < kSpCount; i++) sp_.push_back({kSpDepth[i], kSpWidth[i], {}, {}});
    for (int i = 0; i < kRfCount; i++) rf_.push_back({kRfDepth[i], kRfWidth[i], {}, {}});
    for (RefRam* ram : all()) {
      ram->rows.assign(ram->depth, Row(words_of(ram->width), 0));
      ram->known.assign(ram->depth, false);
    }
    idle();
    dut_.clk_i = 0;
    dut_.eval();
  }

  std::vector<RefRam*> all() {
    std::vector<RefRam*> list;
    for (RefRam& ram : sp_) list.push_back(&ram);
    for (RefRam& ram : rf_) list.push_back(&ram);
    return list;
  }

  RefRam& sp(int i) { return sp_[i]; }
  RefRam& rf(int i) { return rf_[i]; }

  void idle() {
    dut_.sp_req_i = 0;
    dut_.sp_we_i = 0;
    dut_.rf_re_i = 0;
    dut_.rf_we_i = 0;
  }

  // Drive a write of every port's data bus in one go; the wrappers take the low bits.
  void set_sp_wdata(const Row& row) {
    for (int w = 0; w < kSpPortWords; w++) dut_.sp_wdata_i[w] = w < int(row.size()) ? row[w] : 0;
  }
  void set_rf_wdata(const Row& row) {
    for (int w = 0; w < kRfPortWords; w++) dut_.rf_wdata_i[w] = w < int(row.size()) ? row[w] : 0;
  }

  // The read buses pack one port after another at a bit offset.
  template <typename Wide>
  static Row slice(const Wide& bus, int offset, int width) {
    Row row(words_of(width), 0);
    for (int b = 0; b < width; b++) {
      int source = offset + b;
      if (bus[source / 32] >> (source % 32) & 1) row[b / 32] |= 1u << (b % 32);
    }
    return row;
  }

  Row sp_rdata(int i) { return slice(dut_.sp_rdata_o, i * 688, kSpWidth[i]); }
  Row rf_rdata(int i) { return slice(dut_.rf_rdata_o, i * 641, kRfWidth[i]); }

  void tick() {
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    cycles_++;
  }

  // ONE CYCLE OF ACCESSES
  // Each port gets an optional read and write; expected read data is taken
  // from the reference before the write of the same cycle.
  struct SpOp {
    bool req = false;
    bool we = false;
  };

  void sp_cycle(int index, bool we, int addr, const Row& data) {
    idle();
    dut_.sp_req_i = 1u << index;
    dut_.sp_we_i = we;
    dut_.sp_addr_i = addr;
    if (we) set_sp_wdata(data);
    RefRam& ram = sp_[index];
    Row expected = ram.rows[addr];
    bool check_read = !we && ram.known[addr];
    tick();
    if (we) {
      ram.rows[addr] = data;
      ram.known[addr] = true;
    } else if (check_read) {
      Row got = sp_rdata(index);
      check_.expect(got == expected, "sp%d row %d: read %s, expected %s", index, addr,
                    hex(got).c_str(), hex(expected).c_str());
    }
    idle();
  }

  void rf_cycle(int index, bool re, int raddr, bool we, int waddr, const Row& data) {
    idle();
    dut_.rf_re_i = re ? 1u << index : 0;
    dut_.rf_raddr_i = raddr;
    dut_.rf_we_i = we ? 1u << index : 0;
    dut_.rf_waddr_i = waddr;
    if (we) set_rf_wdata(data);
    RefRam& ram = rf_[index];
    Row expected = ram.rows[raddr];
    bool check_read = re && ram.known[raddr];
    tick();
    if (we) {
      ram.rows[waddr] = data;
      ram.known[waddr] = true;
    }
    if (check_read) {
      Row got = rf_rdata(index);
      check_.expect(got == expected, "rf%d row %d%s: read %s, expected %s", index, raddr,
                    we && waddr == raddr ? " (written in the same cycle)" : "", hex(got).c_str(),
                    expected.empty() ? "" : hex(expected).c_str());
    }
    idle();
  }

  uint64_t cycles() const { return cycles_; }

 private:
  Vtb_ram& dut_;
  TbCheck& check_;
  bool hooked_;
  std::vector<RefRam> sp_;
  std::vector<RefRam> rf_;
  uint64_t cycles_ = 0;
};

// START STATE
// The hook's words, laid from bit 0 up, must be what a read returns.
uint64_t check_start_state(Bench& bench, TbCheck& check) {
  uint64_t digest = 0xcbf29ce484222325ull;
  int registered = hdc_ram_count();
  check.expect(registered == kSpCount + kRfCount, "%d RAMs registered, expected %d", registered,
               kSpCount + kRfCount);
  for (int ram = 0; ram < registered; ram++) {
    std::printf("registered %s, %d x %d\n", hdc_ram_path(ram), hdc_ram_depth(ram),
                hdc_ram_width(ram));
  }
  auto expected_row = [&](const char* suffix, int row, int width) {
    int ram = hdc_ram_find(suffix);
    Row words(words_of(width));
    for (int w = 0; w < int(words.size()); w++) words[w] = hdc_ram_random_word(ram, row, w);
    clip(words, width);
    return words;
  };
  for (int i = 0; i < kSpCount; i++) {
    std::string suffix = "gen_sp[" + std::to_string(i) + "].u_ram";
    check.expect(hdc_ram_find(suffix.c_str()) >= 0, "%s not registered", suffix.c_str());
    RefRam& ram = bench.sp(i);
    for (int row = 0; row < ram.depth; row++) {
      ram.rows[row] = expected_row(suffix.c_str(), row, ram.width);
      ram.known[row] = true;
      bench.sp_cycle(i, false, row, {});
      for (uint32_t word : ram.rows[row]) digest = (digest ^ word) * 0x100000001b3ull;
    }
  }
  for (int i = 0; i < kRfCount; i++) {
    std::string suffix = "gen_rf[" + std::to_string(i) + "].u_ram";
    check.expect(hdc_ram_find(suffix.c_str()) >= 0, "%s not registered", suffix.c_str());
    RefRam& ram = bench.rf(i);
    for (int row = 0; row < ram.depth; row++) {
      ram.rows[row] = expected_row(suffix.c_str(), row, ram.width);
      ram.known[row] = true;
      bench.rf_cycle(i, true, row, false, 0, {});
      for (uint32_t word : ram.rows[row]) digest = (digest ^ word) * 0x100000001b3ull;
    }
  }
  return digest;
}

// FILL AND RANDOM TRAFFIC
void run_traffic(Bench& bench, std::mt19937_64& random) {
  for (int i = 0; i < kSpCount; i++) {
    RefRam& ram = bench.sp(i);
    for (int row = 0; row < ram.depth; row++) {
      bench.sp_cycle(i, true, row, random_row(random, ram.width));
    }
    for (int row = 0; row < ram.depth; row++) bench.sp_cycle(i, false, row, {});
    for (int n = 0; n < 4000; n++) {
      int row = static_cast<int>(random() % ram.depth);
      bool we = random() % 2;
      bench.sp_cycle(i, we, row, we ? random_row(random, ram.width) : Row{});
    }
  }
  for (int i = 0; i < kRfCount; i++) {
    RefRam& ram = bench.rf(i);
    for (int row = 0; row < ram.depth; row++) {
      bench.rf_cycle(i, false, 0, true, row, random_row(random, ram.width));
    }
    for (int n = 0; n < 4000; n++) {
      int raddr = static_cast<int>(random() % ram.depth);
      int waddr = random() % 4 == 0 ? raddr : static_cast<int>(random() % ram.depth);
      bool re = random() % 4 != 0;
      bool we = random() % 2;
      bench.rf_cycle(i, re, raddr, we, waddr, we ? random_row(random, ram.width) : Row{});
    }
  }
}

// BIT FLIPS
void flip_reference(Row& row, int bit_index) { row[bit_index / 32] ^= 1u << (bit_index % 32); }

void run_flips(Bench& bench, TbCheck& check, std::mt19937_64& random) {
  check.expect(hdc_ram_flip_request("no_such_ram", 0, 0) == -1, "unknown RAM accepted");
  check.expect(hdc_ram_flip_request("u_ram", 0, 0) == -2, "ambiguous suffix accepted");
  check.expect(hdc_ram_flip_request("ram", 0, 0) == -1, "suffix inside a name accepted");
  check.expect(hdc_ram_flip_request("gen_sp[0].u_ram", 128, 0) == -3, "row out of range accepted");
  check.expect(hdc_ram_flip_request("gen_sp[0].u_ram", 0, 688) == -3, "bit out of range accepted");
  check.expect(hdc_ram_flip_pending() == 0, "a refused request is pending");

  uint64_t applied = hdc_ram_flips_applied();
  int requested = 0;
  for (int n = 0; n < 400; n++) {
    bool single_port = random() % 2;
    int index = static_cast<int>(random() % (single_port ? kSpCount : kRfCount));
    RefRam& ram = single_port ? bench.sp(index) : bench.rf(index);
    std::string suffix = std::string(single_port ? "gen_sp[" : "gen_rf[") + std::to_string(index) +
                         "].u_ram";
    int row = static_cast<int>(random() % ram.depth);
    int bit_index = static_cast<int>(random() % ram.width);
    int mode = static_cast<int>(random() % 3);
    check.expect(hdc_ram_flip_request(suffix.c_str(), row, bit_index) == 0,
                 "flip of %s row %d bit %d refused", suffix.c_str(), row, bit_index);
    requested++;

    if (mode == 0) {
      // idle edge, then read
      bench.idle();
      bench.tick();
      flip_reference(ram.rows[row], bit_index);
    } else if (mode == 1) {
      // a read at the flip's edge sees the old bit
      if (single_port) {
        bench.sp_cycle(index, false, row, {});
      } else {
        bench.rf_cycle(index, true, row, false, 0, {});
      }
      flip_reference(ram.rows[row], bit_index);
    } else {
      // a write at the flip's edge is followed by the flip
      Row data = random_row(random, ram.width);
      if (single_port) {
        bench.sp_cycle(index, true, row, data);
      } else {
        bench.rf_cycle(index, false, 0, true, row, data);
      }
      flip_reference(ram.rows[row], bit_index);
    }
    check.expect(hdc_ram_flip_pending() == 0, "flip still pending after an edge");

    // the row now differs from before in exactly the requested bit
    if (single_port) {
      bench.sp_cycle(index, false, row, {});
    } else {
      bench.rf_cycle(index, true, row, false, 0, {});
    }
  }
  check.expect(hdc_ram_flips_applied() - applied == uint64_t(requested), "%llu flips landed of %d",
               (unsigned long long)(hdc_ram_flips_applied() - applied), requested);

  // two flips of one bit cancel
  RefRam& ram = bench.sp(0);
  check.expect(hdc_ram_flip_request("gen_sp[0].u_ram", 5, 17) == 0, "first of a pair refused");
  check.expect(hdc_ram_flip_request("gen_sp[0].u_ram", 5, 17) == 0, "second of a pair refused");
  bench.idle();
  bench.tick();
  bench.sp_cycle(0, false, 5, {});
  (void)ram;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = seed_from_args(argc, argv, 1);
  bool tiled = false;
  for (int i = 1; i < argc; i++) tiled |= std::strcmp(argv[i], "+tiled") == 0;

  TbCheck check(tiled ? "lib_ram_tiled" : "lib_ram");
  if (!tiled) hdc_ram_set_seed(seed);
  auto dut = std::make_unique<Vtb_ram>(context.get());
  Bench bench(*dut, check, !tiled);
  std::mt19937_64 random(seed);

  if (!tiled) {
    uint64_t digest = check_start_state(bench, check);
    std::printf("start state digest %016llx for seed %llu\n", (unsigned long long)digest,
                (unsigned long long)seed);
  }
  run_traffic(bench, random);
  if (!tiled) run_flips(bench, check, random);

  std::printf("%llu cycles\n", (unsigned long long)bench.cycles());
  dut->final();
  return check.finish();
}
