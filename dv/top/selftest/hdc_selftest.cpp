#include <cstdio>
#include <deque>
#include <map>
#include <vector>

#include "hdc_apb.h"
#include "hdc_axi.h"
#include "hdc_check.h"
#include "hdc_hbm.h"
#include "hdc_host_link.h"
#include "hdc_ref_model.h"

using namespace hdc;

// AXI SLAVE STAND-IN
// A plain memory behind one AXI4 port. Its burst addressing is written out
// here again, apart from the master's, so the two check each other.
class MemorySlave {
 public:
  MemorySlave(Rng& rng, unsigned bus) : rng_(rng), bus_(bus) {}
  AxiSlaveOut out;
  double stall = 0.3;
  bool corrupt_next = false;

  uint8_t byte(uint64_t a) {
    uint64_t line = a >> 6;
    if (!mem_.count(line)) mem_[line] = HostLink::pattern(line);
    return mem_[line].byte(unsigned(a & 63));
  }
  bool poisoned(uint64_t line) { return poison_.count(line) && poison_[line]; }

  void edge(const AxiMasterOut& in) {
    if (out.rvalid && in.rready) {
      out.rvalid = false;
      if (++r_beat_ == reads_.front().len + 1) {
        reads_.pop_front();
        r_beat_ = 0;
      }
    }
    if (out.bvalid && in.bready) {
      out.bvalid = false;
      bq_.pop_front();
    }
    if (in.arvalid && out.arready) reads_.push_back({in.arid, in.araddr, in.arlen, in.arsize, in.arburst});
    if (in.awvalid && out.awready) aw_.push_back({in.awid, in.awaddr, in.awlen, in.awsize, in.awburst});
    if (in.wvalid && out.wready) w_.push_back(in.w);
    perform_writes();

    if (!out.rvalid && !reads_.empty() && !rng_.chance(stall)) {
      const Burst& b = reads_.front();
      uint64_t a = address(b, r_beat_);
      uint64_t base = a & ~uint64_t(bus_ - 1);
      out.r = Beat();
      for (unsigned l = 0; l < bus_; l++) out.r.set_byte(l, byte(base + l));
      if (corrupt_next) {
        out.r.set_byte(unsigned(a % bus_), out.r.byte(unsigned(a % bus_)) ^ 0x10);
        corrupt_next = false;
      }
      bool p = poisoned(a >> 6);
      out.r.resp = p ? kSlvErr : kOkay;
      out.r.user = p ? uint8_t((1u << (bus_ / 8)) - 1) : 0;
      out.r.last = r_beat_ == b.len;
      out.rid = b.id;
      out.rvalid = true;
    }
    if (!out.bvalid && !bq_.empty() && !rng_.chance(stall)) {
      out.bvalid = true;
      out.bid = bq_.front();
      out.bresp = kOkay;
    }
    out.arready = !rng_.chance(stall);
    out.awready = !rng_.chance(stall);
    out.wready = !rng_.chance(stall);
  }

 private:
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned len, size, burst;
  };
  uint64_t address(const Burst& b, unsigned n) {
    uint64_t bytes = uint64_t(1) << b.size;
    if (b.burst == 0) return b.addr;
    uint64_t first = b.addr;
    uint64_t a = (first / bytes) * bytes + n * bytes;
    if (n == 0) a = first;
    if (b.burst == 2) {
      uint64_t span = bytes * (b.len + 1);
      uint64_t low = first - first % span;
      a = low + (first - low + n * bytes) % span;
    }
    return a;
  }
  void perform_writes() {
    while (!aw_.empty() && w_.size() >= aw_.front().len + 1) {
      Burst b = aw_.front();
      aw_.pop_front();
      std::map<uint64_t, uint64_t> covered;  // bytes written per line operation
      std::map<uint64_t, bool> poison_in;
      std::vector<std::pair<uint64_t, uint64_t>> ops;  // line, mask, in operation order
      for (unsigned n = 0; n <= b.len; n++) {
        Beat w = w_.front();
        w_.pop_front();
        uint64_t a = address(b, n);
        uint64_t base = a & ~uint64_t(bus_ - 1);
        uint64_t line = a >> 6;
        if (ops.empty() || ops.back().first != line) ops.push_back({line, 0});
        if (w.user) poison_in[line] = true;
        for (unsigned l = 0; l < bus_; l++) {
          if (!((w.strb >> l) & 1)) continue;
          uint64_t at = base + l;
          byte(at);
          mem_[at >> 6].set_byte(unsigned(at & 63), w.byte(l));
          ops.back().second |= uint64_t(1) << (at & 63);
        }
      }
      for (auto& [line, mask] : ops) {
        if (poison_in[line])
          poison_[line] = true;
        else if (mask == ~uint64_t(0))
          poison_[line] = false;
      }
      bq_.push_back(b.id);
    }
  }
  Rng& rng_;
  unsigned bus_;
  std::map<uint64_t, Line> mem_;
  std::map<uint64_t, bool> poison_;
  std::deque<Burst> reads_, aw_;
  std::deque<Beat> w_;
  std::deque<unsigned> bq_;
  unsigned r_beat_ = 0;
};

static int failures = 0, passes = 0;
void host_link_snoop_checks(int& passes, int& failures);
void host_memory_checks(int& passes, int& failures);
static void expect(bool ok, const char* what) {
  printf("%s  %s\n", ok ? "ok  " : "FAIL", what);
  if (ok)
    passes++;
  else
    failures++;
}

// AXI MASTER AND REFERENCE MODEL AGAINST THE MEMORY STAND-IN
static void axi_loopback(unsigned bus, bool corrupt, bool* caught) {
  Checker chk;
  chk.quiet = corrupt;
  chk.max_errors = 1000;
  Rng rng(bus * 7 + corrupt);
  BuildInfo build = bus == 64 ? BuildInfo::large() : BuildInfo::small();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  AxiMaster master(chk, rng, 0, bus, 16);
  MemorySlave slave(rng, bus);
  master.knobs.r_stall = master.knobs.b_stall = master.knobs.addr_idle = 0.2;
  master.on_addr = [&](const AxiTxnPtr& t) { model.axi_addr(*t); };
  master.on_done = [&](const AxiTxnPtr& t) { model.axi_done(*t); };

  // Bursts of every type and size over a few lines, one at a time per line
  std::map<uint64_t, int> busy;
  unsigned issued = 0, max_size = bus == 64 ? 6 : 5;
  uint64_t base = 0x1000'0000;
  for (uint64_t cycle = 0; cycle < 200000 && (issued < 3000 || !master.idle()); cycle++) {
    chk.cycle = cycle;
    if (issued < 3000 && master.idle()) {
      auto t = std::make_shared<AxiTxn>();
      t->write = rng.chance(0.5);
      t->id = unsigned(rng.below(16));
      t->burst = AxiBurst(rng.below(3));
      t->size = unsigned(rng.below(max_size + 1));
      unsigned bytes = 1u << t->size;
      t->addr = base + rng.below(2048);
      if (t->burst == kWrap) {
        static const unsigned lens[] = {1, 3, 7, 15};
        t->len = lens[rng.below(4)];
        t->addr &= ~uint64_t(bytes - 1);
      } else {
        t->len = unsigned(rng.below(t->burst == kFixed ? 4 : 12));
      }
      bool full = rng.chance(0.5);
      bool poison = rng.chance(0.03);
      for (unsigned n = 0; t->write && n <= t->len; n++) {
        Beat b;
        for (auto& w : b.data) w = rng.next();
        unsigned lo, hi;
        beat_lanes(*t, n, bus, lo, hi);
        for (unsigned l = lo; l <= hi; l++)
          if (full || rng.chance(0.8)) b.strb |= uint64_t(1) << l;
        if (poison && n == 0) b.user = 1;
        t->beats.push_back(b);
      }
      if (burst_legal(*t, bus)) {
        if (corrupt && issued == 1500) slave.corrupt_next = true;
        master.push(t);
        issued++;
      }
    }
    AxiMasterOut m = master.out;
    AxiSlaveOut s = slave.out;
    master.edge(s);
    slave.edge(m);
  }
  if (corrupt) {
    *caught = chk.errors > 0 && chk.last.find("expected") != std::string::npos;
    return;
  }
  char text[160];
  snprintf(text, sizeof text, "AXI master and model, %u-bit loopback: %llu reads, %llu beats, %llu poisoned, %u errors", bus * 8,
           (unsigned long long)model.reads_checked, (unsigned long long)model.beats_checked,
           (unsigned long long)model.poisoned_beats, chk.errors);
  expect(chk.errors == 0 && model.reads_checked > 1000 && model.poisoned_beats > 0 && master.idle(), text);
}

// Device memory window of the model tests: 1 MiB at 1 GiB, bias table at 2 MiB
static void set_window(RefModel& model) {
  model.devmem_base = 0x4000'0000;
  model.devmem_size = 0x10'0000;
  model.bias_table_base = 0x20'0000;
}

// HOST LINK AGAINST A DEVICE STAND-IN
// The stand-in sends requests with the credits the host gives, and collects GO and data.
struct LinkResult {
  unsigned errors;
  std::string last;
  unsigned completed;
};

static LinkResult link_run(int fault) {
  Checker chk;
  chk.quiet = fault != 0;
  chk.max_errors = 1000;
  Rng rng(5);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  set_window(model);
  for (unsigned page = 0; page < 256; page++) model.set_bias(page, page & 1);
  host.home = [&](uint64_t line) { return model.home(line); };
  host.check_data = [&](uint64_t line, const Line& d, bool p, const char* w) { model.check_line(line, d, p, w); };
  host.knobs.latency = 50;
  host.knobs.credit_stall = 0.3;
  host.knobs.send_stall = 0.2;

  unsigned credits[3] = {0, 0, 0};
  std::map<unsigned, std::pair<bool, bool>> waiting;  // tag: GO seen, data seen
  std::map<unsigned, uint64_t> line_of;
  unsigned completed = 0, next = 0;
  LinkIn in;
  for (uint64_t cycle = 0; cycle < 20000; cycle++) {
    chk.cycle = cycle;
    LinkOut o = host.out;
    if (o.req_credit) credits[0]++;
    if (o.data_credit) credits[2]++;
    if (o.rsp_valid) waiting[o.rsp_tag].first = true;
    if (o.data_valid) {
      waiting[o.data_tag].second = true;
      if (!(o.data == HostLink::pattern(line_of[o.data_tag]))) chk.error("stand-in: fill data of the wrong line");
    }
    for (auto it = waiting.begin(); it != waiting.end();)
      if (it->second.first && it->second.second) {
        completed++;
        it = waiting.erase(it);
      } else {
        ++it;
      }

    in = LinkIn();
    // Device gives its H2D credits once, one per cycle
    if (cycle > 5 && cycle <= 5 + 8) in.rsp_credit = true;
    if (cycle > 5 && cycle <= 5 + 32) in.data_credit = true;
    if (fault == 3 && cycle == 100) in.rsp_credit = true;
    if (o.rsp_valid) in.rsp_credit = true;
    if (o.data_valid) in.data_credit = true;

    bool send = (credits[0] > 0 && waiting.size() < 24 && next < 400 && cycle > 50) || (fault == 1 && cycle > 50 && next < 200);
    if (send) {
      unsigned bank = next % 8, index = (next / 8) % 32;
      unsigned tag = (bank << 5) | index;
      uint64_t line = 0x100000 + next * 8 + bank;
      if (fault == 2 && next == 30) tag = waiting.empty() ? tag : waiting.begin()->first;
      if (fault == 4 && next == 30) line = (0x4000'0000 >> 6) + 64 * 1 + bank;  // device-bias page
      if (!waiting.count(tag) || fault == 2) {
        in.req_valid = true;
        in.req_op = kRdShared;
        in.req_tag = tag;
        in.req_addr = line;
        line_of[tag] = line;
        waiting[tag] = {false, false};
        if (credits[0]) credits[0]--;
        next++;
      }
    }
    host.edge(in);
  }
  return {chk.errors, chk.last, completed};
}

// HBM MODEL DRIVEN DIRECTLY
static void hbm_check() {
  Checker chk;
  Rng rng(9);
  HbmModel hbm(chk, rng);
  hbm.knobs.read_latency = 30;
  hbm.knobs.jitter = 40;
  HbmIn in;
  std::vector<unsigned> order;
  Line ones;
  for (auto& w : ones.w) w = ~uint64_t(0);
  hbm.poison_reads.insert(7);
  hbm.error_reads[8] = kDecErr;
  uint64_t first_r = 0;
  unsigned writes_done = 0, next_ar = 0;
  for (uint64_t cycle = 0; cycle < 2000; cycle++) {
    chk.cycle = cycle;
    HbmOut o = hbm.out;
    in = HbmIn();
    in.rready = in.bready = true;
    if (next_ar < 16) {  // sixteen reads on distinct IDs
      in.arvalid = true;
      in.arid = next_ar;
      in.araddr = next_ar * 64;
      in.arsize = 6;
      in.arburst = 1;
    }
    if (cycle == 20 || cycle == 21) {  // partial poisoned write, then a full clean one to another line
      in.awvalid = in.wvalid = true;
      in.awid = 0x100 + unsigned(cycle);
      in.awaddr = cycle == 20 ? 64 * 100 : 64 * 101;
      in.awsize = 6;
      in.awburst = 1;
      in.wdata = ones;
      in.wstrb = cycle == 20 ? 0xff : ~uint64_t(0);
      in.wuser = cycle == 20 ? 0xff : 0;
      in.wlast = true;
    }
    if (o.rvalid) {
      order.push_back(o.rid);
      if (!first_r) first_r = cycle;
      if (o.rid == 7) expect(o.ruser == 0xff, "HBM: RUSER set on a chosen address");
      if (o.rid == 8) expect(o.rresp == kDecErr, "HBM: DECERR on a chosen address");
      if (o.rid == 3) expect(o.rdata == HbmModel::pattern(3 * 64) && o.ruser == 0, "HBM: data of an unwritten line");
    }
    if (o.bvalid) writes_done++;
    if (in.arvalid && o.arready) next_ar++;
    hbm.edge(in);
  }
  bool reordered = false;
  for (size_t i = 1; i < order.size(); i++) reordered |= order[i] < order[i - 1];
  expect(order.size() == 16 && reordered, "HBM: every read answered, out of order across IDs");
  expect(first_r >= 30, "HBM: no read answered before its latency");
  expect(writes_done == 2, "HBM: both writes answered");
  HbmLine a = hbm.read(64 * 100), b = hbm.read(64 * 101);
  expect(a.poison && a.data.w[0] == ~uint64_t(0) && a.data.w[1] == HbmModel::pattern(6400).w[1],
         "HBM: partial write with WUSER merges its strobes and poisons the line");
  expect(!b.poison && b.data == ones, "HBM: full clean write");
  hbm.write(64 * 100, ones, 0xff00, false, true);
  expect(hbm.read(64 * 100).poison, "HBM: partial clean write leaves poison");
  hbm.write(64 * 100, ones, ~uint64_t(0), false, true);
  expect(!hbm.read(64 * 100).poison, "HBM: full clean write clears poison");
  expect(chk.errors == 0, "HBM: no protocol error on legal traffic");
}

// APB DRIVER AGAINST A REGISTER FILE WITH WAIT STATES
static void apb_check() {
  Checker chk;
  ApbDriver apb(chk);
  std::map<uint32_t, uint32_t> regs;
  ApbIn in;
  uint32_t got = 0;
  unsigned wait = 0;
  apb.write(0x20, 0x1234'5678);
  apb.write(0x24, 0x9abc);
  apb.read(0x20, [&](uint32_t v, bool) { got = v; });
  for (int cycle = 0; cycle < 100; cycle++) {
    in = ApbIn();
    const ApbOut& o = apb.out;
    if (o.psel && o.penable) {
      if (++wait == 3) {
        in.pready = true;
        wait = 0;
        if (o.pwrite)
          regs[o.paddr] = o.pwdata;
        else
          in.prdata = regs[o.paddr];
      }
    }
    apb.edge(in);
  }
  expect(got == 0x1234'5678 && regs[0x24] == 0x9abc && chk.errors == 0, "APB: writes and a read back through wait states");
}

// REFERENCE MODEL VERSIONS
static void model_check() {
  Checker chk;
  chk.quiet = true;
  Rng rng(3);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  auto t = std::make_shared<AxiTxn>();
  t->write = true;
  t->addr = 0x2000'0000;
  t->size = 6;
  Beat b;
  b.strb = ~uint64_t(0);
  b.data[0] = 42;
  t->beats.push_back(b);
  Line old = HostLink::pattern(t->addr >> 6);
  model.axi_addr(*t);
  Line fresh = old;
  fresh.w = b.data;
  model.check_line(t->addr >> 6, old, false, "old");
  model.check_line(t->addr >> 6, fresh, false, "new");
  expect(chk.errors == 0, "model: old and new data both accepted while the write is open");
  model.axi_done(*t);
  model.check_line(t->addr >> 6, old, false, "old");
  expect(chk.errors == 1, "model: old data refused once the write has its B");
  host.write(t->addr >> 6, old, false);
  expect(model.check_images() == 1, "model: a stale host memory image is found");
  host.write(t->addr >> 6, fresh, false);
  unsigned before = chk.errors;
  expect(model.check_images() == 0 && chk.errors == before, "model: a current image passes");
}

// A HOST WRITE AND AN OPEN ACCELERATOR WRITE OF A DEVICE-BIAS LINE
// Their order is free, so the line may end with either write on top, and no
// other value. A host read that the test declares ahead of the open write
// must not return it.
struct OrderRun {
  unsigned errors = 0;
  size_t orders_after_host_write = 0;
};

static OrderRun order_run(int final_case, bool read_passes, bool read_sees_write) {
  Checker chk;
  chk.quiet = true;
  Rng rng(5);
  BuildInfo build = BuildInfo::small();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  set_window(model);
  model.set_bias(0, true);
  uint64_t line = model.devmem_base >> 6;
  Line old = hbm.read(0).data;

  // Accelerator write of bytes 0 to 31, open
  auto t = std::make_shared<AxiTxn>();
  t->write = true;
  t->addr = line << 6;
  t->size = 5;
  Beat b;
  b.strb = 0xffffffffull;
  for (unsigned i = 0; i < 4; i++) b.data[i] = 0x1111'0000ull + i;
  t->beats.push_back(b);
  model.axi_addr(*t);
  Line device = old;
  for (unsigned i = 0; i < 32; i++) device.set_byte(i, b.byte(i));

  // Host read, then a host write of bytes 16 to 47
  HmAccess read;
  read.line = line;
  model.host_read_first = [read_passes](const HmAccess&) { return read_passes; };
  model.hm_accept(read);
  HmAccess write;
  write.write = true;
  write.line = line;
  write.tag = 1;
  write.mask = 0x0000'ffff'ffff'0000ull;
  for (unsigned i = 0; i < 8; i++) write.data.w[i] = 0x2222'0000ull + i;
  model.hm_accept(write);
  OrderRun run;
  run.orders_after_host_write = model.orders(line);

  read.cpl_data = read_sees_write ? device : old;
  model.hm_done(read);
  model.axi_done(*t);
  model.hbm_write_done(3u << 8, 0, 0);
  write.error = false;
  model.hm_done(write);

  Line host_last = device, device_last = old;
  merge(host_last, write.data, write.mask);
  merge(device_last, write.data, write.mask);
  for (unsigned i = 0; i < 32; i++) device_last.set_byte(i, b.byte(i));
  Line image = final_case == 0 ? host_last : final_case == 1 ? device_last : device;
  hbm.write(0, image, kFullMask, false, true);
  model.check_images();
  run.errors = chk.errors;
  return run;
}

// A PORT READ OPEN ACROSS A HOST WRITE OF A DEVICE-BIAS LINE
// A port write of bytes 0 to 31 completes, then a port read of the line
// takes its AR, a second port write of bytes 16 to 47 is accepted after it,
// and a host write of bytes 32 to 63 arrives while both are open. The read
// must see the first write. Against the host write and the second port
// write it is free, since the host write may pass both while they are parked,
// so it may return the host write without the second port write.
enum class ReadSees { kFirst, kHost, kSecondThenHost, kHostThenSecond, kSecond, kInitial, kHostOnly, kStray };

static unsigned read_window_run(ReadSees sees) {
  Checker chk;
  chk.quiet = true;
  Rng rng(9);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  set_window(model);
  model.set_bias(0, true);
  uint64_t line = model.devmem_base >> 6;
  Line initial = hbm.read(0).data;

  auto port_write = [&](unsigned from, unsigned fill) {
    auto t = std::make_shared<AxiTxn>();
    t->write = true;
    t->addr = line << 6;
    t->size = 6;
    Beat b;
    for (unsigned i = from; i < from + 32; i++) {
      b.set_byte(i, uint8_t(fill + i));
      b.strb |= uint64_t(1) << i;
    }
    t->beats.push_back(b);
    model.axi_addr(*t);
    return t;
  };
  auto apply = [&](Line& value, unsigned from, unsigned fill) {
    for (unsigned i = from; i < from + 32; i++) value.set_byte(i, uint8_t(fill + i));
  };

  auto first = port_write(0, 0x10);
  model.axi_done(*first);

  auto read = std::make_shared<AxiTxn>();
  read->addr = line << 6;
  read->size = 6;
  model.axi_addr(*read);

  auto second = port_write(16, 0x60);
  HmAccess write;
  write.write = true;
  write.line = line;
  write.tag = 1;
  write.mask = 0xffff'ffff'0000'0000ull;
  for (unsigned i = 32; i < 64; i++) write.data.set_byte(i, uint8_t(0xa0 + i));
  model.hm_accept(write);

  Line seen = initial;
  bool first_seen = sees != ReadSees::kInitial && sees != ReadSees::kHostOnly;
  if (first_seen) apply(seen, 0, 0x10);
  if (sees == ReadSees::kSecondThenHost || sees == ReadSees::kSecond) apply(seen, 16, 0x60);
  if (sees != ReadSees::kFirst && sees != ReadSees::kSecond && sees != ReadSees::kInitial) merge(seen, write.data, write.mask);
  if (sees == ReadSees::kHostThenSecond) apply(seen, 16, 0x60);
  if (sees == ReadSees::kStray) seen.set_byte(8, uint8_t(seen.byte(8) ^ 0x01));

  Beat got;
  for (unsigned i = 0; i < 64; i++) got.set_byte(i, seen.byte(i));
  got.strb = kFullMask;
  got.last = true;
  read->beats.push_back(got);
  model.axi_done(*read);
  return chk.errors;
}

// AXI MASTER RESET INSIDE A LINE
// A 256-bit port takes two beats per line. The first beat of ID 1 arrives,
// then either a beat of ID 2 follows at once, or the master is reset and a
// new read of ID 2 is answered.
static unsigned axi_reset_run(bool reset_between) {
  Checker chk;
  chk.quiet = true;
  Rng rng(5);
  AxiMaster master(chk, rng, 0, 32, 16);
  auto read = [&](unsigned id) {
    auto t = std::make_shared<AxiTxn>();
    t->id = id;
    t->addr = 0x1000'0000;
    t->len = 1;
    t->size = 5;
    master.push(t);
  };
  AxiSlaveOut in;
  in.arready = true;
  read(1);
  if (!reset_between) read(2);
  for (unsigned i = 0; i < 4; i++) master.edge(in);
  in.arready = false;
  in.rvalid = true;
  in.rid = 1;
  master.edge(in);
  if (reset_between) {
    master.reset();
    read(2);
    in = AxiSlaveOut();
    in.arready = true;
    for (unsigned i = 0; i < 4; i++) master.edge(in);
    in.arready = false;
  }
  in.rvalid = true;
  in.rid = 2;
  master.edge(in);
  return chk.errors;
}

int main() {
  axi_loopback(64, false, nullptr);
  axi_loopback(32, false, nullptr);
  bool caught = false;
  axi_loopback(64, true, &caught);
  expect(caught, "AXI: one corrupted read byte is reported");

  LinkResult clean = link_run(0);
  char text[200];
  snprintf(text, sizeof text, "host link: 400 RdShared completed with GO and data under credit stalls (%u completed, %u errors)",
           clean.completed, clean.errors);
  expect(clean.errors == 0 && clean.completed == 400, text);
  LinkResult no_credit = link_run(1);
  expect(no_credit.errors > 0 && no_credit.last.find("without a credit") != std::string::npos, "host link: request without credit is reported");
  LinkResult reuse = link_run(2);
  expect(reuse.errors > 0, "host link: tag reuse is reported");
  LinkResult extra = link_run(3);
  expect(extra.errors > 0 && extra.last.find("beyond") != std::string::npos, "host link: extra H2D credit is reported");
  LinkResult bias = link_run(4);
  expect(bias.errors > 0, "host link: RdShared of a device-bias line is reported");

  expect(axi_reset_run(false) > 0, "AXI: a beat of another ID inside a line is reported");
  expect(axi_reset_run(true) == 0, "AXI: a reset clears the line in progress");

  hbm_check();
  apb_check();
  model_check();
  OrderRun host_last = order_run(0, false, true), device_last = order_run(1, false, false);
  expect(host_last.orders_after_host_write == 2, "model: a host write and an open accelerator write of a device-bias line give two orders");
  expect(host_last.errors == 0 && device_last.errors == 0, "model: either write may end on top of the line");
  expect(order_run(2, false, true).errors == 1, "model: a line without the host write is refused");
  expect(order_run(1, false, true).errors == 1,
         "model: a host read that saw the open write, then the write on top of the host's, is refused");
  expect(order_run(1, true, false).errors == 0, "model: a host read ahead of the open write returns the line without it");
  expect(order_run(1, true, true).errors == 1, "model: a host read ahead of the open write that returns it is refused");
  expect(read_window_run(ReadSees::kFirst) == 0, "model: a port read open across a host write may return the line at its AR");
  expect(read_window_run(ReadSees::kHost) == 0,
         "model: a port read open across a host write may return it ahead of a port write accepted after the read");
  expect(read_window_run(ReadSees::kSecondThenHost) == 0 && read_window_run(ReadSees::kHostThenSecond) == 0,
         "model: a port read open across a host write may return it with the later port write in either order");
  expect(read_window_run(ReadSees::kSecond) == 0, "model: a port read open across a host write may return the later port write alone");
  expect(read_window_run(ReadSees::kInitial) == 1, "model: a port read without a port write completed before its AR is refused");
  expect(read_window_run(ReadSees::kHostOnly) == 1,
         "model: a port read with the host write but without a port write completed before its AR is refused");
  expect(read_window_run(ReadSees::kStray) == 1, "model: a port read of a line that no order gives is refused");
  host_link_snoop_checks(passes, failures);
  host_memory_checks(passes, failures);
  printf("%d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
