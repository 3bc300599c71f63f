#pragma once

#include <array>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vhdc_top.h"
#include "hdc_apb.h"
#include "hdc_axi.h"
#include "hdc_check.h"
#include "hdc_hbm.h"
#include "hdc_hm_driver.h"
#include "hdc_host_link.h"
#include "hdc_ref_model.h"
#include "hdc_regs.h"
#include "hdc_types.h"
#include "verilated.h"

namespace hdc {

// BUILD, FROM THE PORT WIDTHS OF THE DESIGN
constexpr unsigned kPorts = sig_bits<decltype(Vhdc_top::acc_awaddr_i)>() / 48;
constexpr unsigned kPortBits = sig_bits<decltype(Vhdc_top::acc_rdata_o)>() / kPorts;
constexpr bool kLarge = kPorts == 4;
static_assert(kPorts == 4 || kPorts == 2, "unexpected number of accelerator ports");
static_assert(kPortBits == (kLarge ? 512 : 256), "unexpected accelerator data width");

// REGISTER MAP
namespace reg {
constexpr uint32_t kId = HDC_REG_ID;
constexpr uint32_t kBuild = HDC_REG_BUILD;
constexpr uint32_t kStatus = HDC_REG_STATUS;
constexpr uint32_t kControl = HDC_REG_CONTROL;
constexpr uint32_t kDevmemBaseLo = HDC_REG_DEVMEM_BASE_LO;
constexpr uint32_t kDevmemBaseHi = HDC_REG_DEVMEM_BASE_HI;
constexpr uint32_t kDevmemSizeLo = HDC_REG_DEVMEM_SIZE_LO;
constexpr uint32_t kDevmemSizeHi = HDC_REG_DEVMEM_SIZE_HI;
constexpr uint32_t kBiasTableBaseLo = HDC_REG_BIAS_TABLE_BASE_LO;
constexpr uint32_t kBiasTableBaseHi = HDC_REG_BIAS_TABLE_BASE_HI;
constexpr uint32_t kScrubInterval = HDC_REG_SCRUB_INTERVAL;
constexpr uint32_t kMaintCmd = HDC_REG_MAINT_CMD;
constexpr uint32_t kMaintStatus = HDC_REG_MAINT_STATUS;
constexpr uint32_t kMaintBaseLo = HDC_REG_MAINT_BASE_LO;
constexpr uint32_t kMaintBaseHi = HDC_REG_MAINT_BASE_HI;
constexpr uint32_t kMaintSizeLo = HDC_REG_MAINT_SIZE_LO;
constexpr uint32_t kMaintSizeHi = HDC_REG_MAINT_SIZE_HI;
constexpr uint32_t kStatusInitDone = HDC_STATUS_INIT_DONE;
constexpr uint32_t kStatusFatal = HDC_STATUS_FATAL;
constexpr uint32_t kStatusContainment = HDC_STATUS_CONTAINMENT;
constexpr uint32_t kMaintWhole = HDC_MAINT_CMD_WHOLE;
constexpr uint32_t kMaintBusy = HDC_MAINT_STATUS_BUSY;
constexpr uint32_t kMaintDone = HDC_MAINT_STATUS_DONE;
constexpr uint32_t kBuildValue = kLarge ? 0x04004810u : 0x01002208u;
}  // namespace reg

// Address plan of the tests
constexpr uint64_t kDevmemBase = 0x0000'4000'0000ull;  // 1 GiB
constexpr uint64_t kDevmemSize = 0x0000'0100'0000ull;  // 16 MiB, 4096 pages
constexpr uint64_t kBiasTableBase = 0x0000'0200'0000ull;  // HBM address, above device memory
constexpr uint64_t kHostBase = 0x0000'1000'0000ull;
constexpr uint64_t kDrainBase = 0x0000'2000'0000ull;  // host memory that tests never write

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 2'000'000;
  bool verbose = false;
  bool eviction_drain = false;  // end by conflicting reads instead of a whole-cache flush
  int argc = 0;  // the command line, whose +verilator+ arguments take the place of the seed's defaults
  char** argv = nullptr;
};

// The testbench: the design, every port model and the reference model
class Env {
 public:
  explicit Env(const Options& options);
  ~Env();

  Options opt;
  BuildInfo build;
  Checker chk;
  Rng rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vhdc_top> top;
  HostLink host;
  HbmModel hbm;
  ApbDriver apb;
  HmDriver hm;
  std::vector<std::unique_ptr<AxiMaster>> ports;
  RefModel model;

  // CLOCK AND RESET
  void step();
  void cycles(uint64_t n);
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);
  void reset_assert();  // rst_ni low, every model dropped to idle
  void reset_release();
  bool start(bool program = true);  // reset, INIT_DONE, registers
  uint32_t apb_read(uint32_t addr, bool* error = nullptr);
  void apb_write(uint32_t addr, uint32_t data);
  bool quiesce(uint64_t limit = 200000);  // every port and model idle
  bool drain();  // empty the cache by the test's drain, then compare the images
  bool drain_by_flush();  // range or whole-cache flushes through the maintenance registers
  bool drain_by_eviction();  // every touched set evicted through conflicting reads
  bool finish();  // prints the result line, true on pass
  uint64_t cycle() const { return chk.cycle; }

  // TRAFFIC
  AxiTxnPtr read(unsigned port, unsigned id, uint64_t addr, unsigned len, unsigned size, AxiBurst burst = kIncr, unsigned cache = 0xf);
  AxiTxnPtr write(unsigned port, unsigned id, uint64_t addr, unsigned len, unsigned size, AxiBurst burst = kIncr,
                  double poison = 0.0, bool full_strobes = true);
  AxiTxnPtr random_burst(unsigned port, bool write, const std::vector<uint64_t>& lines, double poison = 0.0);
  bool serialize_conflicts = true;  // hold a burst that shares a line with another port's burst and either writes
  bool hold_writes_behind_host_writes = true;  // hold a write while a host write of one of its lines is open
  bool host_write_allowed(uint64_t line) const;  // no accelerator write of the line in flight, and the host's duties
  bool host_read_allowed(uint64_t line) const;
  unsigned device_writes_in_flight(uint64_t line) const;

  // OBSERVATION
  bool containment_seen = false;
  uint64_t containment_cycle = 0;
  uint64_t watchdog = 20000;  // cycles without a handshake while work is outstanding
  bool watchdog_stops = true;  // a watchdog error ends the run; when false the test sees watchdog_fired and goes on
  bool watchdog_fired = false;
  std::vector<uint64_t> read_latency;  // AR handshake to first R beat
  std::vector<uint64_t> hm_latency;  // host memory read request to completion
  std::array<uint64_t, 4> hbm_writes_by_client{};  // bank fill, victim, bias, host memory engine
  void print_figure(const char* name, double value, const char* unit, const char* target);
  std::vector<uint64_t> lines_of(const AxiTxn& t) const;
  bool hbm_hold_reads = false;  // ARREADY low to the design, whatever the HBM model offers
  std::function<void(LinkIn&)> link_tap;  // sees, and may hold back, what the host link model samples each cycle

 private:
  void sample();
  void drive();
  uint64_t progress() const;
  bool may_issue(unsigned port, const AxiTxn& t);
  bool compare_images(const std::set<uint64_t>& lines, bool cache_empty);

  uint64_t last_progress_ = 0, last_progress_cycle_ = 0;
  bool in_reset_ = true;
  unsigned reset_edges_ = 0;  // rising clock edges seen since reset was asserted
  std::map<uint64_t, std::map<const AxiTxn*, std::pair<unsigned, bool>>> line_users_;
  std::map<const AxiTxn*, std::vector<uint64_t>> reserved_;
  std::map<uint64_t, unsigned> axi_write_lines_;  // accelerator writes in flight per line
  std::function<void(const AxiTxn&)> read_done_hook_;  // the drain's next read of a set
  std::vector<AxiSlaveOut> port_in_;
  LinkIn link_in_;
  HbmIn hbm_in_;
  ApbIn apb_in_;
  HmIn hm_in_;
};

// DIRECTED STIMULUS HELPERS
// A burst waits at the head of its channel until ready() holds, for a fixed
// distance between the handshakes of one port.
void hold_until(Env& env, const AxiTxnPtr& txn, std::function<bool()> ready);
// Bits flipped in one granule of every data RAM row. Every valid line takes
// the error, so only clean lines may be cached when it is called.
bool flip_data_granule(Env& env, unsigned granule, unsigned bits);

// Tests register themselves by name
using TestFn = std::function<bool(Env&)>;
struct TestEntry {
  const char* name;
  TestFn fn;
};
std::vector<TestEntry>& test_table();
struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn) { test_table().push_back({name, fn}); }
};
#define HDC_TEST(name)                                                 \
  static bool test_##name(Env& env);                                   \
  static ::hdc::TestRegistrar registrar_##name(#name, test_##name);    \
  static bool test_##name(Env& env)

}  // namespace hdc
