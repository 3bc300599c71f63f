#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_regs.h"
#include "hdc_regs.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// EXPECTED VALUES
// BUILD and TRACKERS of each build, from the build table of the block's
// requirements: sets, ways, banks, ports, host trackers, bias cache entries.
struct BuildFigures {
  uint32_t sets, ways, banks, ports, host_trackers, bias_entries;
};
constexpr BuildFigures kLarge = {1024, 16, 8, 4, 256, 1024};
constexpr BuildFigures kSmall = {256, 8, 2, 2, 64, 256};

struct RwRegister {
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
};

const std::vector<RwRegister> kRw = {
    {HDC_REG_CONTROL, HDC_CONTROL_SCRUB_EN, HDC_CONTROL_RESET},
    {HDC_REG_DEVMEM_BASE_LO, HDC_PAGE_LO_MASK, HDC_DEVMEM_BASE_LO_RESET},
    {HDC_REG_DEVMEM_BASE_HI, HDC_ADDR_HI_MASK, HDC_DEVMEM_BASE_HI_RESET},
    {HDC_REG_DEVMEM_SIZE_LO, HDC_PAGE_LO_MASK, HDC_DEVMEM_SIZE_LO_RESET},
    {HDC_REG_DEVMEM_SIZE_HI, HDC_ADDR_HI_MASK, HDC_DEVMEM_SIZE_HI_RESET},
    {HDC_REG_BIAS_TABLE_BASE_LO, HDC_LINE_LO_MASK, HDC_BIAS_TABLE_BASE_LO_RESET},
    {HDC_REG_BIAS_TABLE_BASE_HI, HDC_ADDR_HI_MASK, HDC_BIAS_TABLE_BASE_HI_RESET},
    {HDC_REG_SCRUB_INTERVAL, 0xFFFFFFFFu, HDC_SCRUB_INTERVAL_RESET},
};

const std::vector<uint32_t> kReadOnly = {HDC_REG_ID, HDC_REG_VERSION, HDC_REG_BUILD,
                                         HDC_REG_TRACKERS, HDC_REG_STATUS};

struct Response {
  uint32_t data;
  bool ready;
  bool error;
};

class Bench {
 public:
  Bench(Vtb_regs& dut, TbCheck& check, const BuildFigures& build, uint64_t seed)
      : dut_(dut), check_(check), build_(build), random_(seed) {
    fatal_seen_ = false;
  }

  void edge() {
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 1;
    dut_.eval();
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 0;
    dut_.eval();
  }

  void idle_bus() {
    dut_.apb_psel_i = 0;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = 0;
    dut_.apb_pstrb_i = 0;
  }

  void reset() {
    dut_.clk_i = 0;
    idle_bus();
    dut_.fatal_i = 0;
    dut_.init_done_i = 0;
    dut_.rst_ni = 0;
    dut_.eval();
    edge();
    edge();
    dut_.rst_ni = 1;
    dut_.eval();
    for (const RwRegister& reg : kRw) model_[reg.offset] = reg.reset;
    fatal_seen_ = false;
    limit_pending_ = false;
    lagged_limit_ = 0;
  }

  // APB TRANSFER
  // Setup cycle, then an access cycle whose response is sampled before the
  // closing edge. No idle cycle follows, so transfers run back to back.
  Response transfer(bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
    dut_.apb_psel_i = 1;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = write;
    dut_.apb_paddr_i = addr;
    dut_.apb_pwdata_i = write ? data : static_cast<uint32_t>(random_());
    dut_.apb_pstrb_i = write ? strobe : 0;
    dut_.apb_pprot_i = static_cast<uint32_t>(random_() & 7);
    dut_.eval();
    edge();
    dut_.apb_penable_i = 1;
    dut_.eval();
    Response response{dut_.apb_prdata_o, bool(dut_.apb_pready_o), bool(dut_.apb_pslverr_o)};
    check_.expect(response.ready, "pready low in the access phase of %#x", addr);
    edge();
    idle_bus();
    dut_.eval();
    return response;
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    Response response = transfer(false, addr, 0, 0);
    check_.expect(response.error == expect_error, "read of %#x: pslverr %d, expected %d", addr,
                  response.error, expect_error);
    if (expect_error) {
      check_.expect(response.data == 0, "read of unmapped %#x returned %#x", addr, response.data);
    }
    return response.data;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strobe, bool expect_error) {
    Response response = transfer(true, addr, data, strobe);
    check_.expect(response.error == expect_error, "write of %#x: pslverr %d, expected %d", addr,
                  response.error, expect_error);
    auto found = model_.find(addr & ~3u);
    if (!expect_error && found != model_.end()) {
      lagged_limit_ = limit_of_model();
      uint32_t lanes = 0;
      for (int lane = 0; lane < 4; lane++) lanes |= (strobe >> lane & 1) ? 0xFFu << (8 * lane) : 0;
      uint32_t mask = mask_of(addr & ~3u) & lanes;
      found->second = (found->second & ~mask) | (data & mask);
      limit_pending_ = true;
    }
  }

  static uint32_t mask_of(uint32_t offset) {
    for (const RwRegister& reg : kRw) {
      if (reg.offset == offset) return reg.mask;
    }
    return 0;
  }

  uint32_t expected_read(uint32_t offset) {
    switch (offset) {
      case HDC_REG_ID:
        return HDC_ID_VALUE;
      case HDC_REG_VERSION:
        return HDC_VERSION_VALUE;
      case HDC_REG_BUILD:
        return (build_.ways << HDC_BUILD_WAYS_SHIFT) | (build_.banks << HDC_BUILD_BANKS_SHIFT) |
               (build_.ports << HDC_BUILD_PORTS_SHIFT) | (build_.sets << HDC_BUILD_SETS_SHIFT);
      case HDC_REG_TRACKERS:
        return (build_.host_trackers << HDC_TRACKERS_HOST_SHIFT) |
               (build_.bias_entries << HDC_TRACKERS_BIAS_SHIFT);
      case HDC_REG_STATUS:
        return (dut_.init_done_i ? HDC_STATUS_INIT_DONE : 0) |
               (fatal_seen_ ? HDC_STATUS_FATAL | HDC_STATUS_CONTAINMENT : 0);
      default:
        return model_.at(offset);
    }
  }

  void check_all_registers(const char* when) {
    for (uint32_t offset : kReadOnly) {
      uint32_t got = read(offset);
      check_.expect(got == expected_read(offset), "%s: %#x reads %#x, expected %#x", when, offset,
                    got, expected_read(offset));
    }
    for (const RwRegister& reg : kRw) {
      uint32_t got = read(reg.offset);
      check_.expect(got == model_[reg.offset], "%s: %#x reads %#x, expected %#x", when, reg.offset,
                    got, model_[reg.offset]);
    }
  }

  // CONFIGURATION OUTPUTS
  // Base and size are 36-bit page numbers, the bias table base a 42-bit line
  // number; the limit is their sum modulo 2^36, one clock after the registers.
  uint64_t base_of_model() {
    return (uint64_t(model_[HDC_REG_DEVMEM_BASE_HI] & 0xFFFF) << 20) |
           (model_[HDC_REG_DEVMEM_BASE_LO] >> 12);
  }

  uint64_t limit_of_model() {
    uint64_t size = (uint64_t(model_[HDC_REG_DEVMEM_SIZE_HI] & 0xFFFF) << 20) |
                    (model_[HDC_REG_DEVMEM_SIZE_LO] >> 12);
    return (base_of_model() + size) & ((uint64_t{1} << 36) - 1);
  }

  void check_outputs(const char* when) {
    uint64_t base = base_of_model();
    uint64_t limit = limit_of_model();
    if (limit_pending_) {
      // right after a write the limit still shows the values before it
      check_.expect(dut_.devmem_limit_o == lagged_limit_,
                    "%s: devmem_limit %#llx one clock early, expected %#llx", when,
                    (unsigned long long)dut_.devmem_limit_o, (unsigned long long)lagged_limit_);
      edge();
      limit_pending_ = false;
    }
    uint64_t bias = (uint64_t(model_[HDC_REG_BIAS_TABLE_BASE_HI] & 0xFFFF) << 26) |
                    (model_[HDC_REG_BIAS_TABLE_BASE_LO] >> 6);
    uint32_t interval = (model_[HDC_REG_CONTROL] & HDC_CONTROL_SCRUB_EN)
                            ? model_[HDC_REG_SCRUB_INTERVAL]
                            : 0;
    check_.expect(dut_.devmem_base_o == base, "%s: devmem_base %#llx, expected %#llx", when,
                  (unsigned long long)dut_.devmem_base_o, (unsigned long long)base);
    check_.expect(dut_.devmem_limit_o == limit, "%s: devmem_limit %#llx, expected %#llx", when,
                  (unsigned long long)dut_.devmem_limit_o, (unsigned long long)limit);
    check_.expect(dut_.bias_table_base_o == bias, "%s: bias_table_base %#llx, expected %#llx", when,
                  (unsigned long long)dut_.bias_table_base_o, (unsigned long long)bias);
    check_.expect(dut_.scrub_interval_o == interval, "%s: scrub_interval %#x, expected %#x", when,
                  dut_.scrub_interval_o, interval);
    check_.expect(dut_.contain_o == fatal_seen_ && dut_.irq_fatal_o == fatal_seen_,
                  "%s: contain %d irq %d, fatal %d", when, dut_.contain_o, dut_.irq_fatal_o,
                  fatal_seen_);
  }

  void fatal_pulse() {
    dut_.fatal_i = 1;
    edge();
    dut_.fatal_i = 0;
    dut_.eval();
    fatal_seen_ = true;
  }

  std::mt19937_64& random() { return random_; }
  std::map<uint32_t, uint32_t>& model() { return model_; }

 private:
  Vtb_regs& dut_;
  TbCheck& check_;
  BuildFigures build_;
  std::mt19937_64 random_;
  std::map<uint32_t, uint32_t> model_;
  bool fatal_seen_;
  bool limit_pending_ = false;
  uint64_t lagged_limit_ = 0;
};

bool mapped(uint32_t offset) {
  if (Bench::mask_of(offset)) return true;
  for (uint32_t ro : kReadOnly) {
    if (ro == offset) return true;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  bool small = false;
  for (int i = 1; i < argc; i++) small |= std::string(argv[i]) == "+small";
  auto dut = std::make_unique<Vtb_regs>(context.get());
  TbCheck check(small ? "lib_regs_small" : "lib_regs");
  Bench bench(*dut, check, small ? kSmall : kLarge, seed_from_args(argc, argv, 1));

  // RESET VALUES, with an access in the first cycle after reset
  bench.reset();
  bench.check_all_registers("after reset");
  bench.check_outputs("after reset");
  dut->init_done_i = 1;
  dut->eval();
  check.expect(bench.read(HDC_REG_STATUS) == HDC_STATUS_INIT_DONE, "INIT_DONE not shown");

  // READ-ONLY AND UNMAPPED
  for (uint32_t offset : kReadOnly) {
    bench.write(offset, 0xFFFFFFFFu, 0xF, true);
    bench.write(offset, 0u, 0xF, true);
  }
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (mapped(offset)) continue;
    if (offset > 0x140 && offset < 0xFC0 && offset % 0x40 != 0) continue;
    bench.read(offset, true);
    bench.write(offset, static_cast<uint32_t>(bench.random()()), 0xF, true);
  }
  bench.check_all_registers("after refused writes");

  // RW WITH BYTE STROBES
  for (int n = 0; n < 3000; n++) {
    const RwRegister& reg = kRw[bench.random()() % kRw.size()];
    uint32_t data = static_cast<uint32_t>(bench.random()());
    uint32_t strobe = static_cast<uint32_t>(bench.random()() % 16);
    uint32_t low_bits = static_cast<uint32_t>(bench.random()() % 4);
    bench.write(reg.offset | low_bits, data, strobe, false);
    if (n % 7 == 0) {
      // the limit lags the registers by one clock
      bench.check_outputs("after a write");
    }
    if (n % 50 == 0) bench.check_all_registers("during random writes");
  }
  bench.check_all_registers("after random writes");
  bench.check_outputs("after random writes");

  // window arithmetic at the edges of the page space
  auto set_window = [&](uint64_t base_page, uint64_t size_page) {
    bench.write(HDC_REG_DEVMEM_BASE_LO, uint32_t(base_page << 12), 0xF, false);
    bench.write(HDC_REG_DEVMEM_BASE_HI, uint32_t(base_page >> 20), 0xF, false);
    bench.write(HDC_REG_DEVMEM_SIZE_LO, uint32_t(size_page << 12), 0xF, false);
    bench.write(HDC_REG_DEVMEM_SIZE_HI, uint32_t(size_page >> 20), 0xF, false);
    bench.check_outputs("window");
  };
  set_window(0x100000, 0x40000);      // 4 GiB at 4 GiB
  set_window(0xFFFFFFFFFull, 1);      // last page, limit wraps to zero
  set_window(0x12345678Aull, 0xFEDCBA98ull);
  set_window(0, 0);

  // STICKY FATAL
  bench.fatal_pulse();
  for (int i = 0; i < 20; i++) bench.edge();
  bench.check_outputs("after fatal");
  check.expect(bench.read(HDC_REG_STATUS) ==
                   (HDC_STATUS_INIT_DONE | HDC_STATUS_FATAL | HDC_STATUS_CONTAINMENT),
               "STATUS after fatal");
  bench.write(HDC_REG_STATUS, 0, 0xF, true);
  check.expect(bench.read(HDC_REG_STATUS) & HDC_STATUS_FATAL, "FATAL cleared by a write");

  // RESET IN MID-TRAFFIC
  bench.write(HDC_REG_SCRUB_INTERVAL, 0x1234, 0xF, false);
  bench.write(HDC_REG_CONTROL, 1, 0xF, false);
  bench.check_outputs("scrub enabled");
  dut->apb_psel_i = 1;
  dut->apb_pwrite_i = 1;
  dut->apb_paddr_i = HDC_REG_SCRUB_INTERVAL;
  dut->apb_pwdata_i = 0xFFFF;
  dut->apb_pstrb_i = 0xF;
  dut->eval();
  bench.edge();
  bench.reset();
  dut->init_done_i = 0;
  dut->eval();
  bench.check_outputs("after reset in mid-transfer");
  bench.check_all_registers("after reset in mid-transfer");

  for (int b = 0; b < 2; b++) {
    // back-to-back transfers in both directions
    for (int n = 0; n < 200; n++) {
      const RwRegister& reg = kRw[bench.random()() % kRw.size()];
      bench.write(reg.offset, static_cast<uint32_t>(bench.random()()), 0xF, false);
      bench.check_all_registers("back to back");
    }
  }

  dut->final();
  return check.finish();
}
