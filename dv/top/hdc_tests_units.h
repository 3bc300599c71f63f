#pragma once

#include <functional>
#include <string>
#include <vector>

#include "hdc_ram_hook.h"
#include "hdc_ref_flip.h"
#include "hdc_tb.h"

namespace hdc {

// The testbench of the flip, maintenance, scrubber and error log tests. Every
// cycle runs through tick(), so the monitors see each one.
class UnitBench {
 public:
  explicit UnitBench(Env& env);

  Env& env;
  FlipModel flips;
  ErrModel errs;

  // CLOCK
  void tick();
  void run(uint64_t n);
  bool until(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool settle(uint64_t limit = 200000);  // every port and model idle
  std::function<void()> each_cycle;  // a test's own monitor

  // REGISTERS
  uint32_t read(uint32_t addr, bool* error = nullptr);
  bool write(uint32_t addr, uint32_t data);  // true when PSLVERR is low
  void write_addr(uint32_t lo, uint64_t addr);  // a LO and HI pair

  // FLIPS
  bool push_flip(uint64_t addr, bool to_device);  // true when the queue took it
  uint32_t flip_status();  // also reports the finished flips to the model
  bool wait_flips(uint64_t limit = 60000);  // every pushed flip reported done
  uint64_t table_aw_cycle = 0;

  // MAINTENANCE
  bool maint(uint32_t cmd, uint64_t base = 0, uint64_t size = 0);  // true when MAINT_CMD took it
  bool wait_maint(uint64_t limit = 60000);

  // ERROR LOG
  ErrRegs read_errs();
  bool check_errs(const char* when, bool exact_last = true);
  void clear_errs();  // counters, status and records
  void describe();  // unit registers and host request counts, for a failing test

  // INTERRUPTS, cycles each output rose and fell
  std::vector<uint64_t> done_rise, corr_rise, uncorr_rise;
  bool irq_done = false, irq_corr = false, irq_uncorr = false;

 private:
  bool last_done_ = false, last_corr_ = false, last_uncorr_ = false;
  bool describing_ = false;
};

// STIMULUS HELPERS
inline unsigned max_size() { return kLarge ? 6 : 5; }
inline unsigned line_beats() { return 64 / (kPortBits / 8) - 1; }
inline uint64_t host_line(uint64_t n) { return (kHostBase >> kLineShift) + n; }
inline uint64_t device_line(uint64_t page, unsigned n) { return (kDevmemBase >> kLineShift) + page * 64 + n; }
inline uint64_t page_addr(uint64_t page) { return kDevmemBase + (page << kPageShift); }
inline uint64_t last_page() { return (kDevmemSize >> kPageShift) - 1; }
AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port = 0, unsigned id = 0);
AxiTxnPtr write_line(Env& env, uint64_t line, unsigned port = 0, unsigned id = 1, bool full = true, double poison = 0.0);
Line random_line(Env& env);

// RAM errors. Row and bit of the arrays are found from their shapes, because
// which row holds a line is not visible at the ports.
std::vector<int> tag_rams(Env& env);
std::vector<int> data_rams(Env& env);
bool flip_rows(Env& env, const std::vector<int>& rams, unsigned bits);  // bit 0, and bit 16 for two bits, of every row

}  // namespace hdc
