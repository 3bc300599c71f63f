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
    {HDC_REG_MAINT_BASE_LO, HDC_LINE_LO_MASK, HDC_MAINT_BASE_LO_RESET},
    {HDC_REG_MAINT_BASE_HI, HDC_ADDR_HI_MASK, HDC_MAINT_BASE_HI_RESET},
    {HDC_REG_MAINT_SIZE_LO, HDC_LINE_LO_MASK, HDC_MAINT_SIZE_LO_RESET},
    {HDC_REG_MAINT_SIZE_HI, HDC_ADDR_HI_MASK, HDC_MAINT_SIZE_HI_RESET},
    {HDC_REG_DONE_IRQ_ENABLE, HDC_DONE_IRQ_MASK, HDC_DONE_IRQ_ENABLE_RESET},
    {HDC_REG_FLIP_ADDR_LO, HDC_PAGE_LO_MASK, HDC_FLIP_ADDR_LO_RESET},
    {HDC_REG_FLIP_ADDR_HI, HDC_ADDR_HI_MASK, HDC_FLIP_ADDR_HI_RESET},
};

// Registers with side effects, checked by their own sections
const std::vector<uint32_t> kSpecial = {HDC_REG_MAINT_CMD, HDC_REG_MAINT_STATUS, HDC_REG_FLIP_CMD,
                                        HDC_REG_FLIP_STATUS};

bool in_error_window(uint32_t offset) { return offset >= 0x180 && offset < 0x200; }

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

  // The maintenance engine and flip queue outputs are sampled at the rising
  // edge, as the units would take them.
  void edge() {
    dut_.eval();
    if (dut_.maint_start_o) {
      starts_++;
      start_inval_ = dut_.maint_inval_o;
      start_whole_ = dut_.maint_whole_o;
      start_base_ = dut_.maint_base_o;
      start_limit_ = dut_.maint_limit_o;
    }
    if (dut_.flip_push_o) {
      pushes_++;
      push_page_ = dut_.flip_page_o;
      push_to_ = dut_.flip_to_o;
    }
    bool start_seen = dut_.maint_start_o;
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 1;
    dut_.eval();
    if (start_seen && engine_follows_) dut_.maint_busy_i = 1;
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 0;
    dut_.eval();
    // Any edge after a write's access phase brings the limit up to date, reads included
    limit_pending_ = false;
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
    dut_.bank_fatal_i = 0;
    dut_.bias_fatal_i = 0;
    dut_.bank_init_done_i = 0;
    dut_.maint_busy_i = 0;
    dut_.maint_done_i = 0;
    dut_.flip_level_i = 0;
    dut_.flip_full_i = 0;
    dut_.flip_busy_i = 0;
    dut_.flip_count_i = 0;
    dut_.flip_done_i = 0;
    dut_.elog_rdata_i = 0;
    dut_.elog_error_i = 0;
    // Reset falls after an evaluation, so the asynchronous reset sees an edge
    // and clears flops that start from a random value
    dut_.rst_ni = 1;
    dut_.eval();
    dut_.rst_ni = 0;
    dut_.eval();
    edge();
    edge();
    dut_.rst_ni = 1;
    dut_.eval();
    reset_model();
  }

  void reset_model() {
    for (const RwRegister& reg : kRw) model_[reg.offset] = reg.reset;
    fatal_seen_ = false;
    limit_pending_ = false;
    lagged_limit_ = 0;
    maint_cmd_ = 0;
    maint_done_ = false;
    flip_done_ = false;
  }

  // TRANSFERS ACROSS A RESET
  // The bench drives the block's synchronized reset. Its synchronizer releases it after the
  // second edge that follows the rise of the reset input, so a transfer whose setup phase is
  // the first cycle after that rise sees the block in reset at both of its edges. The reset
  // falls in the access phase of a write, the input stays low for `length` edges with the bus
  // driven at random, and then the transfer runs. It must wait with PREADY low until the
  // block is out of reset, and then complete.
  Response transfer_across_reset(int length, bool write, uint32_t addr, uint32_t data) {
    const RwRegister& victim = kRw[random_() % kRw.size()];
    dut_.apb_psel_i = 1;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = 1;
    dut_.apb_paddr_i = victim.offset;
    dut_.apb_pwdata_i = static_cast<uint32_t>(random_());
    dut_.apb_pstrb_i = 0xF;
    dut_.eval();
    edge();
    dut_.apb_penable_i = 1;
    dut_.eval();
    check_.expect(dut_.apb_pready_o, "pready low in an access phase before the reset");
    dut_.rst_ni = 0;
    dut_.eval();
    check_.expect(!dut_.apb_pready_o && !dut_.apb_pslverr_o,
                  "pready %d pslverr %d in the cycle the reset falls", dut_.apb_pready_o,
                  dut_.apb_pslverr_o);
    for (int cycle = 0; cycle < length; cycle++) {
      dut_.apb_psel_i = random_() & 1;
      dut_.apb_penable_i = dut_.apb_psel_i && (random_() & 1);
      dut_.apb_pwrite_i = random_() & 1;
      dut_.apb_paddr_i = (random_() & 1) ? 0x180u + 4u * static_cast<uint32_t>(random_() % 32)
                                         : kRw[random_() % kRw.size()].offset;
      dut_.apb_pwdata_i = static_cast<uint32_t>(random_());
      dut_.apb_pstrb_i = 0xF;
      dut_.eval();
      check_.expect(!dut_.apb_pready_o && !dut_.apb_pslverr_o && !dut_.elog_sel_o,
                    "reset of %d cycles, cycle %d: pready %d pslverr %d elog_sel %d with psel %d "
                    "penable %d",
                    length, cycle, dut_.apb_pready_o, dut_.apb_pslverr_o, dut_.elog_sel_o,
                    dut_.apb_psel_i, dut_.apb_penable_i);
      edge();
    }

    // The reset input rises here; setup phase, then access phase, both in the block's reset
    dut_.apb_psel_i = 1;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = write;
    dut_.apb_paddr_i = addr;
    dut_.apb_pwdata_i = write ? data : static_cast<uint32_t>(random_());
    dut_.apb_pstrb_i = write ? 0xF : 0;
    dut_.eval();
    check_.expect(!dut_.apb_pready_o, "pready high in the setup phase of %#x", addr);
    edge();
    dut_.apb_penable_i = 1;
    dut_.eval();
    // The bench ends the transfer at the first edge that sees PREADY, as a master does
    Response response{dut_.apb_prdata_o, bool(dut_.apb_pready_o), bool(dut_.apb_pslverr_o)};
    check_.expect(!response.ready && !dut_.elog_sel_o,
                  "reset of %d cycles: transfer of %#x completes while the block is in reset "
                  "(pready %d elog_sel %d)",
                  length, addr, response.ready, dut_.elog_sel_o);
    edge();
    dut_.rst_ni = 1;
    if (!response.ready) {
      dut_.eval();
      bool window = in_error_window(addr & 0xFFFu);
      check_.expect(bool(dut_.elog_sel_o) == window, "elog_sel %d for %#x after the reset",
                    dut_.elog_sel_o, addr);
      response = Response{dut_.apb_prdata_o, bool(dut_.apb_pready_o), bool(dut_.apb_pslverr_o)};
      check_.expect(response.ready,
                    "reset of %d cycles: pready low for %#x after the block left reset", length,
                    addr);
      edge();
    }
    idle_bus();
    dut_.eval();
    // The write takes effect, whenever the block let it complete
    reset_model();
    if (write) model_write(addr, data, 0xF);
    return response;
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
    check_.expect(!dut_.elog_sel_o, "elog_sel high in the setup phase of %#x", addr);
    edge();
    dut_.apb_penable_i = 1;
    dut_.eval();
    // The error log answers in the access phase, from its own model
    bool window = in_error_window(addr & 0xFFFu);
    check_.expect(bool(dut_.elog_sel_o) == window, "elog_sel %d for %#x", dut_.elog_sel_o, addr);
    if (window) {
      uint32_t word = (addr >> 2) & 0x1Fu;
      check_.expect(dut_.elog_word_o == word && bool(dut_.elog_write_o) == write,
                    "error log word %u write %d, expected %u %d", dut_.elog_word_o,
                    dut_.elog_write_o, word, write);
      if (write) {
        check_.expect(dut_.elog_wdata_o == data && dut_.elog_strb_o == strobe,
                      "error log write data %#x strobe %#x, expected %#x %#x", dut_.elog_wdata_o,
                      dut_.elog_strb_o, data, strobe);
      }
      elog_answer_ = static_cast<uint32_t>(random_());
      elog_refuse_ = (random_() % 4) == 0;
      dut_.elog_rdata_i = elog_answer_;
      dut_.elog_error_i = elog_refuse_;
      dut_.eval();
    }
    Response response{dut_.apb_prdata_o, bool(dut_.apb_pready_o), bool(dut_.apb_pslverr_o)};
    check_.expect(response.ready, "pready low in the access phase of %#x", addr);
    edge();
    idle_bus();
    dut_.elog_rdata_i = static_cast<uint32_t>(random_());
    dut_.elog_error_i = random_() & 1;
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
    if (!expect_error) model_write(addr, data, strobe);
  }

  void model_write(uint32_t addr, uint32_t data, uint32_t strobe) {
    auto found = model_.find(addr & ~3u);
    if (found != model_.end()) {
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
        return (dut_.bank_init_done_i == all_banks() ? HDC_STATUS_INIT_DONE : 0) |
               (fatal_seen_ ? HDC_STATUS_FATAL | HDC_STATUS_CONTAINMENT : 0);
      case HDC_REG_MAINT_CMD:
        return maint_cmd_;
      case HDC_REG_MAINT_STATUS:
        return (dut_.maint_busy_i ? HDC_MAINT_STATUS_BUSY : 0) |
               (maint_done_ ? HDC_MAINT_STATUS_DONE : 0);
      case HDC_REG_FLIP_CMD:
        return 0;
      case HDC_REG_FLIP_STATUS:
        return (uint32_t(dut_.flip_level_i) << HDC_FLIP_STATUS_LEVEL_SHIFT) |
               (dut_.flip_full_i ? HDC_FLIP_STATUS_FULL : 0) |
               (dut_.flip_busy_i ? HDC_FLIP_STATUS_BUSY : 0) |
               (flip_done_ ? HDC_FLIP_STATUS_DONE : 0) |
               (uint32_t(dut_.flip_count_i) << HDC_FLIP_STATUS_COUNT_SHIFT);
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
    for (uint32_t offset : kSpecial) {
      uint32_t got = read(offset);
      check_.expect(got == expected_read(offset), "%s: %#x reads %#x, expected %#x", when, offset,
                    got, expected_read(offset));
    }
    check_.expect(bool(dut_.irq_done_o) == irq_done_expected(), "%s: irq_done %d, expected %d",
                  when, dut_.irq_done_o, irq_done_expected());
  }

  bool irq_done_expected() {
    uint32_t enable = model_[HDC_REG_DONE_IRQ_ENABLE];
    return (maint_done_ && (enable & HDC_DONE_IRQ_MAINT)) ||
           (flip_done_ && (enable & HDC_DONE_IRQ_FLIP));
  }

  // A limit is base plus size. It may be the top of the address space itself, and a sum past
  // the top keeps only the bits below it, so that the window or range covers nothing.
  static uint64_t limit_of(uint64_t base, uint64_t size, int bits) {
    uint64_t top = uint64_t{1} << bits;
    uint64_t sum = base + size;
    return sum > top ? sum - top : sum;
  }

  // Line numbers of the maintenance range, 42 bits
  uint64_t maint_base_of_model() {
    return (uint64_t(model_[HDC_REG_MAINT_BASE_HI] & 0xFFFF) << 26) |
           (model_[HDC_REG_MAINT_BASE_LO] >> 6);
  }

  uint64_t maint_size_of_model() {
    return (uint64_t(model_[HDC_REG_MAINT_SIZE_HI] & 0xFFFF) << 26) |
           (model_[HDC_REG_MAINT_SIZE_LO] >> 6);
  }

  uint64_t maint_limit_of_model() {
    return limit_of(maint_base_of_model(), maint_size_of_model(), 42);
  }

  uint64_t flip_page_of_model() {
    return (uint64_t(model_[HDC_REG_FLIP_ADDR_HI] & 0xFFFF) << 20) |
           (model_[HDC_REG_FLIP_ADDR_LO] >> 12);
  }

  // One-cycle inputs from the engine and the flip queue
  void pulse_maint_done() {
    dut_.maint_done_i = 1;
    dut_.maint_busy_i = 0;
    edge();
    dut_.maint_done_i = 0;
    dut_.eval();
    maint_done_ = true;
  }

  void pulse_flip_done() {
    dut_.flip_done_i = 1;
    edge();
    dut_.flip_done_i = 0;
    dut_.eval();
    flip_done_ = true;
  }

  uint64_t starts_ = 0;
  bool start_inval_ = false, start_whole_ = false;
  uint64_t start_base_ = 0, start_limit_ = 0;
  uint64_t pushes_ = 0;
  uint64_t push_page_ = 0;
  bool push_to_ = false;
  bool engine_follows_ = true;  // busy rises the cycle after a start
  uint32_t maint_cmd_ = 0;
  bool maint_done_ = false;
  bool flip_done_ = false;
  uint32_t elog_answer_ = 0;
  bool elog_refuse_ = false;

  // CONFIGURATION OUTPUTS
  // Base and size are 36-bit page numbers and the bias table base a 42-bit line number. The
  // limit follows the registers by one clock.
  uint64_t base_of_model() {
    return (uint64_t(model_[HDC_REG_DEVMEM_BASE_HI] & 0xFFFF) << 20) |
           (model_[HDC_REG_DEVMEM_BASE_LO] >> 12);
  }

  uint64_t size_of_model() {
    return (uint64_t(model_[HDC_REG_DEVMEM_SIZE_HI] & 0xFFFF) << 20) |
           (model_[HDC_REG_DEVMEM_SIZE_LO] >> 12);
  }

  uint64_t limit_of_model() { return limit_of(base_of_model(), size_of_model(), 36); }

  // Device memory is every page from the base up to, not including, base plus size, and no
  // page when that sum runs past the top of the 48-bit address space.
  bool in_window_of_model(uint64_t page) {
    uint64_t end = base_of_model() + size_of_model();
    return end <= (uint64_t{1} << 36) && page >= base_of_model() && page < end;
  }

  void check_window(const char* when, uint64_t page) {
    page &= (uint64_t{1} << 36) - 1;
    dut_.probe_line_i = (page << 6) | (random_() & 63);
    dut_.eval();
    check_.expect(bool(dut_.probe_devmem_o) == in_window_of_model(page),
                  "%s: page %#llx in the window %d, expected %d (base %#llx size %#llx)", when,
                  (unsigned long long)page, dut_.probe_devmem_o, in_window_of_model(page),
                  (unsigned long long)base_of_model(), (unsigned long long)size_of_model());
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
    uint64_t end = base + size_of_model();
    for (uint64_t page : {base - 1, base, base + 1, end - 1, end, uint64_t{0},
                          (uint64_t{1} << 36) - 1, static_cast<uint64_t>(random_())}) {
      check_window(when, page);
    }
    check_.expect(dut_.bias_table_base_o == bias, "%s: bias_table_base %#llx, expected %#llx", when,
                  (unsigned long long)dut_.bias_table_base_o, (unsigned long long)bias);
    check_.expect(dut_.scrub_interval_o == interval, "%s: scrub_interval %#x, expected %#x", when,
                  dut_.scrub_interval_o, interval);
    check_.expect(dut_.contain_o == fatal_seen_ && dut_.irq_fatal_o == fatal_seen_,
                  "%s: contain %d irq %d, fatal %d", when, dut_.contain_o, dut_.irq_fatal_o,
                  fatal_seen_);
    check_.expect(bool(dut_.init_done_o) == (dut_.bank_init_done_i == all_banks()),
                  "%s: init_done %d with the banks' flags %#x", when, dut_.init_done_o,
                  dut_.bank_init_done_i);
    check_.expect(dut_.maint_base_o == maint_base_of_model() &&
                      dut_.maint_limit_o == maint_limit_of_model(),
                  "%s: maintenance range [%#llx, %#llx), expected [%#llx, %#llx)", when,
                  (unsigned long long)dut_.maint_base_o, (unsigned long long)dut_.maint_limit_o,
                  (unsigned long long)maint_base_of_model(),
                  (unsigned long long)maint_limit_of_model());
    check_.expect(dut_.flip_page_o == flip_page_of_model(), "%s: flip page %#llx, expected %#llx",
                  when, (unsigned long long)dut_.flip_page_o,
                  (unsigned long long)flip_page_of_model());
  }

  // FATAL REPORTS
  // Sources 0 to banks - 1 are the banks, and source banks is the bias unit.
  uint32_t all_banks() const { return (1u << build_.banks) - 1; }
  int fatal_sources() const { return int(build_.banks) + 1; }

  void set_fatal(int source, bool value) {
    if (source < int(build_.banks)) {
      uint32_t bit = 1u << source;
      dut_.bank_fatal_i = value ? (dut_.bank_fatal_i | bit) : (dut_.bank_fatal_i & ~bit);
    } else {
      dut_.bias_fatal_i = value;
    }
  }

  void fatal_pulse(int source) {
    set_fatal(source, true);
    dut_.eval();
    check_.expect(dut_.contain_o && dut_.irq_fatal_o,
                  "source %d: containment and the fatal interrupt not raised in the cycle of the "
                  "report",
                  source);
    edge();
    set_fatal(source, false);
    dut_.eval();
    fatal_seen_ = true;
  }

  // A STATUS read whose access phase is the cycle of the report. The outputs rise at once and
  // FATAL and CONTAINMENT read 1 only from the next clock. The flag is left raised.
  uint32_t read_status_in_report(int source) {
    dut_.apb_psel_i = 1;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = 0;
    dut_.apb_paddr_i = HDC_REG_STATUS;
    dut_.apb_pstrb_i = 0;
    dut_.eval();
    edge();
    dut_.apb_penable_i = 1;
    set_fatal(source, true);
    dut_.eval();
    check_.expect(dut_.contain_o && dut_.irq_fatal_o,
                  "source %d: contain %d irq_fatal %d in the cycle of the report", source,
                  dut_.contain_o, dut_.irq_fatal_o);
    check_.expect(dut_.apb_pready_o && !dut_.apb_pslverr_o,
                  "source %d: STATUS read pready %d pslverr %d", source, dut_.apb_pready_o,
                  dut_.apb_pslverr_o);
    uint32_t data = dut_.apb_prdata_o;
    edge();
    idle_bus();
    dut_.eval();
    fatal_seen_ = true;
    return data;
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
  if (in_error_window(offset)) return true;
  for (uint32_t special : kSpecial) {
    if (special == offset) return true;
  }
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
  const BuildFigures& build = small ? kSmall : kLarge;
  Bench bench(*dut, check, build, seed_from_args(argc, argv, 1));

  // RESET VALUES, with an access in the first cycle after reset
  bench.reset();
  bench.check_all_registers("after reset");
  bench.check_outputs("after reset");

  // INITIALIZATION FLAGS
  // INIT_DONE reads 1 only while every bank's flag is set: each bank alone, each bank missing,
  // random sets, and the banks finishing one at a time.
  std::vector<uint32_t> init_sets = {0, bench.all_banks()};
  for (uint32_t bank = 0; bank < build.banks; bank++) {
    init_sets.push_back(1u << bank);
    init_sets.push_back(bench.all_banks() & ~(1u << bank));
  }
  for (int n = 0; n < 32; n++) {
    init_sets.push_back(static_cast<uint32_t>(bench.random()()) & bench.all_banks());
  }
  for (uint32_t done = 0, bank = 0; bank < build.banks; bank++) {
    done |= 1u << bank;
    init_sets.push_back(done);
  }
  for (uint32_t banks_done : init_sets) {
    dut->bank_init_done_i = banks_done;
    dut->eval();
    bool all_done = banks_done == bench.all_banks();
    check.expect(bool(dut->init_done_o) == all_done, "init_done %d with the banks' flags %#x",
                 dut->init_done_o, banks_done);
    uint32_t status = bench.read(HDC_REG_STATUS);
    check.expect(status == (all_done ? HDC_STATUS_INIT_DONE : 0u),
                 "STATUS %#x with the banks' flags %#x", status, banks_done);
  }
  dut->bank_init_done_i = bench.all_banks();
  dut->eval();
  check.expect(bench.read(HDC_REG_STATUS) == HDC_STATUS_INIT_DONE, "INIT_DONE not shown");

  // READ-ONLY AND UNMAPPED
  for (uint32_t offset : kReadOnly) {
    bench.write(offset, 0xFFFFFFFFu, 0xF, true);
    bench.write(offset, 0u, 0xF, true);
  }
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (mapped(offset)) continue;
    if (offset > 0x200 && offset < 0xFC0 && offset % 0x40 != 0) continue;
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
  set_window(0xFFFFFFFFFull, 1);      // last page, ends at the top
  set_window(0xFFFFFFF00ull, 0x100);  // last 1 MiB
  set_window(1, 0xFFFFFFFFFull);      // all but page 0, ends at the top
  set_window(0, 0xFFFFFFFFFull);      // all but the last page
  set_window(0xFFFFFFFFFull, 2);      // past the top, matches nothing
  set_window(0xFFFFFFF00ull, 0x101);
  set_window(0x12345678Aull, 0xFEDCBA98ull);
  set_window(0, 0);

  // MAINTENANCE COMMAND
  // A start pulses once, the cycle after the access, with the range as it
  // stands; the engine model raises busy in the next cycle.
  auto maint_command = [&](uint32_t data, uint32_t strobe) {
    uint64_t before = bench.starts_;
    bench.write(HDC_REG_MAINT_CMD, data, strobe, false);
    bool started = strobe != 0;
    check.expect(bench.starts_ == before, "start pulsed in the access cycle");
    bench.edge();
    check.expect(bench.starts_ == before + (started ? 1 : 0), "%llu starts for one write of %#x",
                 (unsigned long long)(bench.starts_ - before), strobe);
    if (started) {
      uint32_t lanes = (strobe & 1) ? 0xFFu : 0;
      bench.maint_cmd_ = (bench.maint_cmd_ & ~lanes) | (data & lanes & HDC_MAINT_CMD_MASK);
      check.expect(bench.start_inval_ == bool(bench.maint_cmd_ & HDC_MAINT_CMD_INVAL) &&
                       bench.start_whole_ == bool(bench.maint_cmd_ & HDC_MAINT_CMD_WHOLE),
                   "start with inval %d whole %d, MAINT_CMD %#x", bench.start_inval_,
                   bench.start_whole_, bench.maint_cmd_);
      check.expect(bench.start_base_ == bench.maint_base_of_model() &&
                       bench.start_limit_ == bench.maint_limit_of_model(),
                   "start with range [%#llx, %#llx)", (unsigned long long)bench.start_base_,
                   (unsigned long long)bench.start_limit_);
    }
    return started;
  };

  for (int n = 0; n < 40; n++) {
    // a range, then a command, refused writes while busy, then the done pulse
    bench.write(HDC_REG_MAINT_BASE_LO, static_cast<uint32_t>(bench.random()()), 0xF, false);
    bench.write(HDC_REG_MAINT_BASE_HI, static_cast<uint32_t>(bench.random()()), 0xF, false);
    bench.write(HDC_REG_MAINT_SIZE_LO, static_cast<uint32_t>(bench.random()()), 0xF, false);
    bench.write(HDC_REG_MAINT_SIZE_HI,
                (n % 3 == 0) ? 0xFFFFu : static_cast<uint32_t>(bench.random()() & 0xF), 0xF,
                false);
    bench.check_outputs("maintenance range");
    uint32_t strobe = (n % 5 == 0) ? 0 : (n % 5 == 1) ? 0xEu : 0xFu;
    bool started = maint_command(static_cast<uint32_t>(bench.random()()), strobe);
    if (!started) {
      check.expect(!dut->maint_busy_i, "engine busy after a write without strobes");
      bench.check_all_registers("command write without strobes");
      continue;
    }
    check.expect((bench.read(HDC_REG_MAINT_STATUS) & HDC_MAINT_STATUS_BUSY) != 0, "BUSY not shown");
    uint64_t before = bench.starts_;
    uint32_t kept = bench.maint_cmd_;
    bench.write(HDC_REG_MAINT_CMD, ~kept, 0xF, true);
    bench.edge();
    check.expect(bench.starts_ == before, "a write while busy started a command");
    check.expect(bench.read(HDC_REG_MAINT_CMD) == kept, "a refused write changed MAINT_CMD");
    bench.write(HDC_REG_MAINT_STATUS, 0xFFFFFFFFu, 0xF, false);  // DONE clear, BUSY kept
    bench.maint_done_ = false;
    bench.check_all_registers("command running");
    if (n % 4 == 0) bench.write(HDC_REG_DONE_IRQ_ENABLE, n & 3 ? 0 : 1, 0xF, false);
    bench.pulse_maint_done();
    bench.check_all_registers("command done");
    check.expect(bench.read(HDC_REG_MAINT_STATUS) == HDC_MAINT_STATUS_DONE, "MAINT_STATUS after done");
    bench.write(HDC_REG_DONE_IRQ_ENABLE, HDC_DONE_IRQ_MAINT, 0xF, false);
    check.expect(dut->irq_done_o, "irq_done low with MAINT enabled and DONE set");
    bench.write(HDC_REG_DONE_IRQ_ENABLE, HDC_DONE_IRQ_FLIP, 0xF, false);
    check.expect(!dut->irq_done_o, "irq_done high with MAINT disabled");
    bench.write(HDC_REG_DONE_IRQ_ENABLE, HDC_DONE_IRQ_MAINT, 0xF, false);
    if (n % 2) {
      // a clear without DONE's strobe or bit changes nothing
      bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xE, false);
      bench.write(HDC_REG_MAINT_STATUS, ~HDC_MAINT_STATUS_DONE, 0xF, false);
      bench.check_all_registers("DONE kept");
      bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xF, false);
      bench.maint_done_ = false;
      check.expect(!dut->irq_done_o, "irq_done high after DONE cleared");
    }
    bench.check_all_registers("after the command");
  }

  // Ranges at the top of the address space: one that ends there keeps its limit, and one
  // that runs past it wraps
  const uint64_t kLineTop = uint64_t{1} << 42;
  for (uint64_t size : {uint64_t{64}, uint64_t{1}, kLineTop - 1, uint64_t{65}, uint64_t{2}}) {
    uint64_t base = kLineTop - (size == 65 || size == 2 ? size - 1 : size);
    bench.write(HDC_REG_MAINT_BASE_LO, uint32_t(base << 6), 0xF, false);
    bench.write(HDC_REG_MAINT_BASE_HI, uint32_t(base >> 26), 0xF, false);
    bench.write(HDC_REG_MAINT_SIZE_LO, uint32_t(size << 6), 0xF, false);
    bench.write(HDC_REG_MAINT_SIZE_HI, uint32_t(size >> 26), 0xF, false);
    bench.check_outputs("maintenance range at the top");
    maint_command(0, 0xF);
    bench.pulse_maint_done();
    bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xF, false);
    bench.maint_done_ = false;
  }

  // A done pulse in the cycle of a clear leaves DONE set
  bench.maint_done_ = false;
  bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xF, false);
  dut->maint_done_i = 1;
  bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xF, false);
  dut->maint_done_i = 0;
  dut->eval();
  bench.maint_done_ = true;
  bench.check_all_registers("done against a clear");
  bench.write(HDC_REG_MAINT_STATUS, HDC_MAINT_STATUS_DONE, 0xF, false);
  bench.maint_done_ = false;

  // Busy from the engine alone refuses a start
  bench.engine_follows_ = false;
  dut->maint_busy_i = 1;
  bench.write(HDC_REG_MAINT_CMD, 1, 0xF, true);
  bench.edge();
  dut->maint_busy_i = 0;
  dut->eval();
  bench.check_all_registers("start refused while the engine is busy");
  bench.engine_follows_ = true;

  // FLIP COMMAND QUEUE
  for (int n = 0; n < 60; n++) {
    bench.write(HDC_REG_FLIP_ADDR_LO, static_cast<uint32_t>(bench.random()()), 0xF, false);
    bench.write(HDC_REG_FLIP_ADDR_HI, static_cast<uint32_t>(bench.random()()), 0xF, false);
    dut->flip_level_i = bench.random()() % 9;
    dut->flip_full_i = dut->flip_level_i == 8;
    dut->flip_busy_i = dut->flip_level_i != 0;
    dut->flip_count_i = static_cast<uint16_t>(bench.random()());
    dut->eval();
    bench.check_outputs("flip address");
    bool full = dut->flip_full_i;
    uint32_t data = static_cast<uint32_t>(bench.random()());
    uint32_t strobe = (n % 7 == 0) ? 0 : (n % 7 == 1) ? 0xEu : 0xFu;
    uint64_t before = bench.pushes_;
    bench.write(HDC_REG_FLIP_CMD, data, strobe, full);
    check.expect(bench.pushes_ == before, "push in the access cycle");
    bench.edge();
    bool pushed = !full && strobe != 0;
    check.expect(bench.pushes_ == before + (pushed ? 1 : 0), "%llu pushes, full %d strobe %#x",
                 (unsigned long long)(bench.pushes_ - before), full, strobe);
    if (pushed) {
      check.expect(bench.push_page_ == bench.flip_page_of_model() &&
                       bench.push_to_ == bool(data & strobe & HDC_FLIP_CMD_TO_DEVICE),
                   "pushed page %#llx to %d", (unsigned long long)bench.push_page_,
                   bench.push_to_);
    }
    bench.check_all_registers("flip queue");
    if (n % 3 == 0) {
      bench.write(HDC_REG_DONE_IRQ_ENABLE, static_cast<uint32_t>(bench.random()()), 0xF, false);
      bench.pulse_flip_done();
      bench.check_all_registers("flip done");
    }
    if (n % 3 == 2) {
      bench.write(HDC_REG_FLIP_STATUS, HDC_FLIP_STATUS_DONE, 0xD, false);  // lane 1 not strobed
      bench.check_all_registers("flip DONE kept");
      bench.write(HDC_REG_FLIP_STATUS, 0xFFFFFFFFu, 0xF, false);
      bench.flip_done_ = false;
      bench.check_all_registers("flip DONE cleared");
    }
  }
  dut->flip_level_i = 0;
  dut->flip_full_i = 0;
  dut->flip_busy_i = 0;
  dut->eval();

  // ERROR LOG WINDOW
  // Every word is forwarded; read data and PSLVERR come from the log.
  for (int n = 0; n < 400; n++) {
    uint32_t offset = 0x180u + 4u * static_cast<uint32_t>(bench.random()() % 32) +
                      static_cast<uint32_t>(bench.random()() % 4);
    bool write = bench.random()() & 1;
    uint32_t data = static_cast<uint32_t>(bench.random()());
    uint32_t strobe = static_cast<uint32_t>(bench.random()() % 16);
    Response response = bench.transfer(write, offset, data, strobe);
    check.expect(response.error == bench.elog_refuse_, "window %#x: pslverr %d, log said %d",
                 offset, response.error, bench.elog_refuse_);
    if (!write) {
      uint32_t expected = bench.elog_refuse_ ? 0 : bench.elog_answer_;
      check.expect(response.data == expected, "window %#x read %#x, expected %#x", offset,
                   response.data, expected);
    }
  }
  bench.check_all_registers("after the error log window");

  // STICKY FATAL
  bench.fatal_pulse(static_cast<int>(bench.random()() % bench.fatal_sources()));
  for (int i = 0; i < 20; i++) bench.edge();
  bench.check_outputs("after fatal");
  check.expect(bench.read(HDC_REG_STATUS) ==
                   (HDC_STATUS_INIT_DONE | HDC_STATUS_FATAL | HDC_STATUS_CONTAINMENT),
               "STATUS after fatal");
  bench.write(HDC_REG_STATUS, 0, 0xF, true);
  check.expect(bench.read(HDC_REG_STATUS) & HDC_STATUS_FATAL, "FATAL cleared by a write");

  // FATAL SOURCES
  // Each bank and the bias unit in turn sets FATAL and CONTAINMENT while the others stay quiet.
  // The first round holds the flag as a unit does until reset, and the second drops it after a
  // clock, when FATAL must stay set on its own.
  for (int round = 0; round < 2; round++) {
    for (int source = 0; source < bench.fatal_sources(); source++) {
      bool held = round == 0;
      bench.reset();
      dut->bank_init_done_i = bench.all_banks();
      dut->eval();
      bench.check_outputs("before a fatal report");
      check.expect(bench.read(HDC_REG_STATUS) == HDC_STATUS_INIT_DONE,
                   "source %d: STATUS before the report", source);
      uint32_t status = bench.read_status_in_report(source);
      check.expect(status == HDC_STATUS_INIT_DONE,
                   "source %d: STATUS %#x in the cycle of the report", source, status);
      if (!held) bench.set_fatal(source, false);
      for (int i = 0; i < 5; i++) bench.edge();
      status = bench.read(HDC_REG_STATUS);
      check.expect(status == (HDC_STATUS_INIT_DONE | HDC_STATUS_FATAL | HDC_STATUS_CONTAINMENT),
                   "source %d held %d: STATUS %#x after the report", source, held, status);
      bench.check_outputs("after a fatal report");
      bench.set_fatal(source, false);
      dut->eval();
      bench.check_all_registers("fatal source dropped");
    }
  }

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
  dut->bank_init_done_i = 0;
  dut->eval();
  bench.check_outputs("after reset in mid-transfer");
  bench.check_all_registers("after reset in mid-transfer");

  // A transfer held through the end of a reset, for several reset lengths: a write that must
  // take effect, reads of a constant and of a reset value, and an error log read
  dut->bank_init_done_i = bench.all_banks();
  dut->eval();
  for (int length : {1, 2, 3, 4, 7, 12}) {
    uint32_t value = 0x1234u + static_cast<uint32_t>(length);
    Response response = bench.transfer_across_reset(length, true, HDC_REG_SCRUB_INTERVAL, value);
    check.expect(!response.error, "held write of SCRUB_INTERVAL ended with pslverr");
    check.expect(bench.read(HDC_REG_SCRUB_INTERVAL) == value,
                 "reset of %d cycles: SCRUB_INTERVAL reads %#x after a held write of %#x", length,
                 bench.read(HDC_REG_SCRUB_INTERVAL), value);
    bench.check_all_registers("after a held write");

    uint32_t base = static_cast<uint32_t>(bench.random()()) & HDC_PAGE_LO_MASK;
    response = bench.transfer_across_reset(length, true, HDC_REG_DEVMEM_BASE_LO, base);
    check.expect(!response.error, "held write of DEVMEM_BASE_LO ended with pslverr");
    bench.check_outputs("after a held write of the window");
    bench.check_all_registers("after a held write of the window");

    response = bench.transfer_across_reset(length, false, HDC_REG_ID, 0);
    check.expect(!response.error && response.data == HDC_ID_VALUE,
                 "held read of ID: %#x pslverr %d", response.data, response.error);
    response = bench.transfer_across_reset(length, false, HDC_REG_SCRUB_INTERVAL, 0);
    check.expect(!response.error && response.data == HDC_SCRUB_INTERVAL_RESET,
                 "held read of SCRUB_INTERVAL: %#x pslverr %d", response.data, response.error);

    uint32_t answer = static_cast<uint32_t>(bench.random()());
    dut->elog_rdata_i = answer;
    dut->elog_error_i = 0;
    response = bench.transfer_across_reset(length, false, 0x184u, 0);
    check.expect(!response.error && response.data == answer,
                 "held read of the error log: %#x pslverr %d, expected %#x", response.data,
                 response.error, answer);
  }
  bench.check_all_registers("after the held transfers");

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
