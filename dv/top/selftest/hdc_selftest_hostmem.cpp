#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "hdc_check.h"
#include "hdc_hbm.h"
#include "hdc_hm_driver.h"
#include "hdc_host_link.h"
#include "hdc_ref_model.h"

using namespace hdc;

// HOST MEMORY PORT STAND-IN
// Answers the host memory driver from the HBM model and the device-bias lines
// it holds itself, and reports its HBM writes and responses to the reference
// model as the block's HBM master would. Each fault breaks one rule.
namespace {

enum Fault {
  kNoFault,
  kWrongData,
  kWrongKeep,
  kEarlyCompletion,
  kWrongErrorBit,
  kStaleRead,
  kWithdrawn,
  kLostPoison,
};

constexpr uint64_t kBase = 0x4000'0000ull, kSize = 0x10'0000ull, kTable = 0x20'0000ull;

struct Run {
  unsigned errors = 0;
  std::string last;
  uint64_t reads = 0, writes = 0;
};

class Engine {
 public:
  Engine(Checker& chk, Rng& rng, RefModel& model, HbmModel& hbm, Fault fault)
      : chk_(chk), rng_(rng), model_(model), hbm_(hbm), fault_(fault) {}

  HmIn in;

  void cycle(const HmOut& o) {
    uint64_t now = chk_.cycle;
    bool rd_taken = in.rd_cpl_valid && o.rd_cpl_ready;
    bool wr_taken = in.wr_cpl_valid && o.wr_cpl_ready;

    // Requests, one per channel per cycle
    if (o.wr_req_valid && in.wr_req_ready) take_write(o);
    if (o.rd_req_valid && in.rd_req_ready) take_read(o);

    // Completions
    if (rd_taken || !in.rd_cpl_valid) {
      in.rd_cpl_valid = false;
      if (!reads_.empty() && reads_.front().due <= now) {
        Pending p = reads_.front();
        reads_.pop_front();
        in.rd_cpl_valid = true;
        in.rd_cpl_tag = p.tag;
        in.rd_cpl_keep = p.keep;
        in.rd_cpl_poison = p.value.poison;
        in.rd_cpl_data = p.value.data;
      }
    } else if (fault_ == kWithdrawn && withdraw_once_) {
      withdraw_once_ = false;
      in.rd_cpl_valid = false;
      reads_.push_front({now, in.rd_cpl_tag, in.rd_cpl_keep, {in.rd_cpl_data, in.rd_cpl_poison}});
    }
    if (wr_taken || !in.wr_cpl_valid) {
      in.wr_cpl_valid = false;
      for (auto it = writes_.begin(); it != writes_.end(); ++it) {
        if (it->due > now) continue;
        if (!it->acked && fault_ != kEarlyCompletion) {
          model_.hbm_write_done(it->id, it->addr, it->error ? 2 : 0);
          it->acked = true;
        }
        in.wr_cpl_valid = true;
        in.wr_cpl_tag = it->tag;
        in.wr_cpl_error = fault_ == kWrongErrorBit ? !it->error : it->error;
        writes_.erase(it);
        break;
      }
    }
    in.rd_req_ready = rng_.chance(0.7);
    in.wr_req_ready = rng_.chance(0.7);
  }

  std::map<uint64_t, MemLine> cached;  // device-bias lines held M

 private:
  struct Pending {
    uint64_t due;
    unsigned tag;
    bool keep;
    MemLine value;
  };
  struct Write {
    uint64_t due;
    unsigned tag;
    unsigned id;
    uint64_t addr;
    bool error;
    bool acked = false;
  };

  void take_read(const HmOut& o) {
    uint64_t line = o.rd_req_addr;
    Pending p{chk_.cycle + 3 + rng_.below(20), o.rd_req_tag, false, {}};
    if (!model_.in_window(line)) {
      p.value.poison = true;
    } else {
      p.keep = !model_.device_bias(line);
      auto it = cached.find(line);
      p.value = it != cached.end() ? it->second : hbm_.read(model_.hbm_addr(line));
      if (fault_ == kStaleRead && stale_.count(line)) p.value = stale_[line];
    }
    if (fault_ == kWrongData && !p.value.poison) p.value.data.w[3] ^= 0x100;
    if (fault_ == kWrongKeep) p.keep = !p.keep;
    reads_.push_back(p);
  }

  void take_write(const HmOut& o) {
    uint64_t line = o.wr_req_addr;
    Write w{chk_.cycle + 5 + rng_.below(30), o.wr_req_tag, 0x300u | o.wr_req_tag, 0, false};
    if (model_.in_window(line)) {
      uint64_t addr = model_.hbm_addr(line);
      stale_[line] = cached.count(line) ? cached[line] : hbm_.read(addr);
      Line data = o.wr_req_data;
      uint64_t strb = o.wr_req_mask;
      bool poison = o.wr_req_poison;
      auto it = cached.find(line);
      if (it != cached.end()) {
        Line merged = it->second.data;
        merge(merged, data, strb);
        poison = poison || (it->second.poison && strb != kFullMask);
        data = merged;
        strb = kFullMask;
        cached.erase(it);
      }
      if (fault_ == kLostPoison) poison = false;
      w.addr = addr;
      w.error = hbm_.error_writes.count(addr >> 6) != 0;
      model_.hbm_write(w.id, addr, data, strb, poison);
      if (!w.error) hbm_.write(addr, data, strb, poison, true);
    }
    writes_.push_back(w);
  }

  Checker& chk_;
  Rng& rng_;
  RefModel& model_;
  HbmModel& hbm_;
  Fault fault_;
  std::deque<Pending> reads_;
  std::vector<Write> writes_;
  std::map<uint64_t, MemLine> stale_;
  bool withdraw_once_ = true;
};

Run host_memory_run(Fault fault) {
  Checker chk;
  chk.quiet = true;
  chk.max_errors = 1000;
  Rng rng(17 + fault);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  model.devmem_base = kBase;
  model.devmem_size = kSize;
  model.bias_table_base = kTable;
  for (uint64_t page = 0; page < 4; page++) model.set_bias(page, page % 2 == 0);
  HmDriver hm(chk, rng);
  hm.cpl_stall = 0.3;
  hm.on_accept = [&](HmAccess& a) { model.hm_accept(a); };
  hm.on_done = [&](HmAccess& a) { model.hm_done(a); };
  Engine engine(chk, rng, model, hbm, fault);
  hbm.error_writes[model.hbm_addr((kBase >> 6) + 70) >> 6] = 2;

  // Two lines of device-bias page 0 start in the cache, modified by an accelerator write
  for (uint64_t line : {kBase >> 6, (kBase >> 6) + 1}) {
    MemLine m{HostLink::pattern(line ^ 7), false};
    engine.cached[line] = m;
    AxiTxn t;
    t.write = true;
    t.addr = line << 6;
    t.size = 6;
    Beat b;
    b.strb = kFullMask;
    b.data = m.data.w;
    t.beats.push_back(b);
    model.axi_addr(t);
    model.axi_done(t);
  }
  std::vector<uint64_t> lines = {kBase >> 6, (kBase >> 6) + 1};
  for (unsigned n = 0; n < 8; n++) lines.push_back((kBase >> 6) + 64 + n);  // host-bias page 1
  for (unsigned n = 0; n < 8; n++) lines.push_back((kBase >> 6) + 128 + n);  // device-bias page 2
  lines.push_back((kBase >> 6) + 70);
  lines.push_back(0x10'0000);  // outside the window

  Run run;
  for (uint64_t cycle = 0; cycle < 6000; cycle++) {
    chk.cycle = cycle;
    if (cycle < 5000 && rng.chance(0.2)) {
      uint64_t line = lines[rng.below(lines.size())];
      if (rng.chance(0.5))
        hm.read(line);
      else
        hm.write(line, rng.line(), rng.chance(0.5) ? kFullMask : rng.next(), rng.chance(0.1));
    }
    HmOut seen = hm.out;
    hm.edge(engine.in);
    engine.cycle(seen);
  }
  run.errors = chk.errors;
  run.last = chk.last;
  run.reads = model.hm_reads_checked;
  run.writes = model.hm_writes_checked;
  return run;
}

// HOST LINK RULES OF THE HOST ITSELF
// One RdOwn of a host memory line and one RdOwnNoData of a host-bias line,
// driven by hand. The first checks the snoop answer of a dirty owner, the
// second that the host holds its GO-E while its own access of the line is open.
struct LinkRun {
  unsigned errors = 0;
  std::string last;
  uint64_t go_cycle = 0;
  bool wrote_back = false;
};

LinkRun link_rules(bool answer_hit, uint64_t access_done_at) {
  Checker chk;
  chk.quiet = true;
  Rng rng(29);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  model.devmem_base = kBase;
  model.devmem_size = kSize;
  model.bias_table_base = kTable;
  model.set_bias(1, false);
  host.home = [&](uint64_t line) { return model.home(line); };
  host.knobs.latency = 10;
  host.knobs.jitter = 0;
  host.knobs.gap = 0;
  host.knobs.go_m_for_own = 1.0;
  LinkRun run;
  host.write_back = [&](uint64_t, const Line&, bool) { run.wrote_back = true; };
  host.reset();

  uint64_t own = 0x200003, nodata = (kBase >> 6) + 64 + 3;
  unsigned own_tag = (3 << 5) | 1, nodata_tag = (3 << 5) | 2;
  bool snooped = false;
  LinkIn in;
  for (uint64_t cycle = 0; cycle < 300; cycle++) {
    chk.cycle = cycle;
    const LinkOut& o = host.out;
    in = LinkIn();
    if (cycle >= 2 && cycle < 6) in.snp_credit = in.rsp_credit = in.data_credit = true;
    if (cycle == 10) {
      in.req_valid = true;
      in.req_op = kRdOwn;
      in.req_tag = own_tag;
      in.req_addr = own;
    }
    if (cycle == 12) host.host_access_queued(nodata);
    if (cycle == 14) {
      in.req_valid = true;
      in.req_op = kRdOwnNoData;
      in.req_tag = nodata_tag;
      in.req_addr = nodata;
    }
    if (cycle == access_done_at) host.host_access_done(nodata, true, false);
    if (o.rsp_valid) in.rsp_credit = true;
    if (o.data_valid) in.data_credit = true;
    if (o.rsp_valid && o.rsp_tag == nodata_tag) run.go_cycle = cycle;
    if (cycle == 80 && !snooped) snooped = host.snoop(kSnpInv, own);
    if (o.snp_valid) {
      in.snp_credit = true;
      in.rsp_valid = true;
      in.rsp_op = answer_hit ? kRspIHitI : kRspIFwdM;
      in.rsp_tag = o.snp_tag;
      if (!answer_hit) {
        in.data_valid = true;
        in.data_kind = kSnoopData;
        in.data_tag = o.snp_tag;
        in.data = host.read(own).data;
      }
    }
    host.edge(in);
  }
  run.errors = chk.errors;
  run.last = chk.last;
  return run;
}

// EVICT DATA OF A HOST-BIAS LINE GOES BACK OVER THE HOST MEMORY PORT
bool write_back_run() {
  Checker chk;
  chk.quiet = true;
  Rng rng(31);
  BuildInfo build = BuildInfo::large();
  HostLink host(chk, rng, build.link);
  HbmModel hbm(chk, rng);
  RefModel model(chk, build, host, hbm);
  model.devmem_base = kBase;
  model.devmem_size = kSize;
  model.bias_table_base = kTable;
  model.set_bias(1, false);
  host.home = [&](uint64_t line) { return model.home(line); };
  host.knobs.latency = 10;
  host.knobs.jitter = 0;
  host.knobs.evict_latency = 5;
  unsigned backs = 0;
  host.write_back = [&](uint64_t, const Line&, bool) { backs++; };
  host.reset();
  uint64_t line = (kBase >> 6) + 64 + 9;
  unsigned tag = (1 << 5) | 4;
  bool pulled = false;
  for (uint64_t cycle = 0; cycle < 200; cycle++) {
    chk.cycle = cycle;
    const LinkOut& o = host.out;
    LinkIn in;
    if (cycle >= 2 && cycle < 6) in.snp_credit = in.rsp_credit = in.data_credit = true;
    if (cycle == 10) {
      in.req_valid = true;
      in.req_op = kRdOwnNoData;
      in.req_tag = tag;
      in.req_addr = line;
    }
    if (cycle == 60) {
      in.req_valid = true;
      in.req_op = kDirtyEvict;
      in.req_tag = 0x100;
      in.req_addr = line;
    }
    if (o.rsp_valid) in.rsp_credit = true;
    if (o.rsp_valid && o.rsp_op == kWritePull) pulled = true;
    if (pulled && cycle == 100) {
      in.data_valid = true;
      in.data_kind = kEvictData;
      in.data_tag = 0x100;
    }
    host.edge(in);
  }
  return chk.errors == 0 && backs == 1 && host.read(line).data == HostLink::pattern(line);
}

}  // namespace

void host_memory_checks(int& passes, int& failures) {
  auto expect = [&](bool ok, const char* what) {
    printf("%s  %s\n", ok ? "ok  " : "FAIL", what);
    (ok ? passes : failures)++;
  };
  char text[240];

  Run clean = host_memory_run(kNoFault);
  snprintf(text, sizeof text, "host memory: legal completions pass (%llu reads, %llu writes, %u errors)",
           (unsigned long long)clean.reads, (unsigned long long)clean.writes, clean.errors);
  expect(clean.errors == 0 && clean.reads > 200 && clean.writes > 200, text);
  if (clean.errors) printf("      last error: %s\n", clean.last.c_str());

  struct Planted {
    Fault fault;
    const char* words;
    const char* what;
  };
  const Planted planted[] = {
      {kWrongData, "data", "host memory: a wrong byte in a read completion is reported"},
      {kWrongKeep, "keep", "host memory: a wrong keep flag is reported"},
      {kEarlyCompletion, "before HBM acknowledged", "host memory: a write completion ahead of its HBM response is reported"},
      {kWrongErrorBit, "error bit", "host memory: a wrong error bit is reported"},
      {kStaleRead, "host memory read", "host memory: a read that misses an earlier host write is reported"},
      {kWithdrawn, "withdrawn", "host memory: a completion withdrawn before its handshake is reported"},
      {kLostPoison, "poison", "host memory: poison lost by a write is reported"},
  };
  for (const Planted& p : planted) {
    Run run = host_memory_run(p.fault);
    bool found = run.errors > 0 && run.last.find(p.words) != std::string::npos;
    expect(found, p.what);
    if (!found) printf("      %u errors, last: %s\n", run.errors, run.last.c_str());
  }

  LinkRun fwd = link_rules(false, 40);
  snprintf(text, sizeof text, "host link: legal answers pass, GO-E held until the host's own access completes (GO at %llu)",
           (unsigned long long)fwd.go_cycle);
  expect(fwd.errors == 0 && fwd.go_cycle > 40, text);
  if (fwd.errors) printf("      last error: %s\n", fwd.last.c_str());
  LinkRun hit = link_rules(true, 40);
  expect(hit.errors > 0 && hit.last.find("owns dirty") != std::string::npos,
         "host link: RspIHitI from a line the device owns dirty is reported");
  expect(write_back_run(), "host link: EVICT data of a host-bias line goes to the host memory port, not host memory");
}
