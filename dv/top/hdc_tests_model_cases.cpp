#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>

#include "hdc_ram_hook.h"
#include "hdc_tests_units.h"

namespace hdc {

// STIMULUS HELPERS

void hold_until(Env& env, const AxiTxnPtr& txn, std::function<bool()> ready) {
  AxiMaster& port = *env.ports[txn->port];
  auto base = port.may_issue;
  auto open = std::make_shared<bool>(true);
  const AxiTxn* held = txn.get();
  port.may_issue = [base, held, open, ready](const AxiTxn& t) {
    if (*open && &t == held) {
      if (!ready()) return false;
      *open = false;
    }
    return base ? base(t) : true;
  };
}

// The chosen bits fall in granule g whether a row keeps each granule as a
// 72-bit word, puts the check bits after the 512 data bits, or interleaves the
// eight code words bit by bit.
bool flip_data_granule(Env& env, unsigned granule, unsigned bits) {
  std::vector<int> positions;
  for (unsigned b = 72 * granule; b <= 64 * granule + 63 && positions.size() < bits; b++)
    if (b % 8 == granule) positions.push_back(int(b));
  if (!env.chk.check(granule < 8 && positions.size() == bits, "no %u bits of granule %u lie in it under every row layout", bits,
                     granule))
    return false;

  std::vector<int> rams;
  for (int i = 0; i < hdc_ram_count(); i++)
    if (hdc_ram_width(i) == 576 && hdc_ram_depth(i) == int(128 * env.build.ways)) rams.push_back(i);
  if (!env.chk.check(rams.size() == env.build.banks, "found %zu data arrays among %d RAMs, expected %u", rams.size(),
                     hdc_ram_count(), env.build.banks))
    return false;

  uint64_t before = hdc_ram_flips_applied();
  uint64_t requested = 0;
  for (int ram : rams) {
    std::string path = hdc_ram_path(ram);
    for (int row = 0; row < hdc_ram_depth(ram); row++)
      for (int bit : positions) {
        if (!env.chk.check(hdc_ram_flip_request(path.c_str(), row, bit) == 0, "flip request refused for %s row %d", path.c_str(),
                           row))
          return false;
        requested++;
      }
  }
  env.step();
  uint64_t landed = hdc_ram_flips_applied() - before;
  return env.chk.check(landed == requested, "%llu of %llu data RAM bit flips landed", (unsigned long long)landed,
                       (unsigned long long)requested);
}

// CASE FILES
// The format is given in the protocol models document, section Cases.

namespace {

using namespace unit_reg;

struct CaseLine {
  enum Kind { kInit, kEvent, kExpect } kind;
  unsigned number = 0;  // line of the file
  unsigned step = 0;
  std::string channel;
  bool none = false;  // expect none
  std::map<std::string, std::string> fields;

  bool has(const std::string& key) const { return fields.count(key) != 0; }
  std::string get(const std::string& key) const {
    auto it = fields.find(key);
    return it == fields.end() ? std::string() : it->second;
  }
};

// One output of the block as an expectation sees it. The cycle is the one the
// output was first presented in.
struct Output {
  std::string channel;
  uint64_t cycle = 0;
  uint64_t line = 0;
  bool has_line = false;
  Line data;
  bool has_data = false;
  bool poison = false;
  unsigned tag = 0;
  std::map<std::string, std::string> fields;  // op, kind, resp, keep
  int block = -1;  // block whose expectation took it
};

constexpr LineMask kPartialMask = 0x0ff0'00ff'f00f'ff00ull;  // bytes of a partial write

const char* response_name(unsigned op) {
  static const char* names[] = {"GO-I", "GO-S", "GO-E", "GO-M", "WritePull", "WritePullDrop", "Reserved6", "Reserved7"};
  return names[op & 7];
}

std::string case_dir() {
  if (const char* dir = getenv("HDC_CASE_DIR")) return dir;
  std::string here = __FILE__;
  return here.substr(0, here.rfind("/top/")) + "/tests/cases";
}

std::vector<std::string> split(const std::string& text, char by) {
  std::vector<std::string> parts;
  std::stringstream in(text);
  std::string part;
  while (std::getline(in, part, by))
    if (!part.empty()) parts.push_back(part);
  return parts;
}

// The host link model sends its own responses and data. The replay holds the
// responses of every line that a case names in a request expectation, as a
// home that is busy with another transaction of the line would, and lets one
// through at each host_rsp step. H2D data credits are kept from the host model
// until the first host_data step, so the data of a case's request waits for it.
class Replay {
 public:
  Replay(Env& env, const std::string& name) : env_(env), name_(name) {}

  bool run() {
    if (!load() || !refuse_unsupported()) return false;
    if (uses("flip") || expects("flip_done")) bench_.reset(new UnitBench(env_));

    // The host answers what the case does not name quickly, so a flip's 64 ownership
    // requests fit in the 2,000 cycles an expectation may take
    if (uses("host_rsp") || uses("flip")) {
      env_.host.knobs.latency = 20;
      env_.host.knobs.jitter = 0;
    }
    if (!apply_inits_before_start()) return false;
    gate_data_ = uses("host_data");

    // A host write of a host-bias line is performed ahead of a device write that its
    // step follows, because the device needs ownership first, so the harness need not
    // keep the device write back until the host write completes
    bool host_bias_writes = true;
    for (const CaseLine& c : lines_)
      if (c.kind == CaseLine::kEvent && c.channel == "hm_write")
        host_bias_writes &= env_.model.home(line_named(c.get("line"))) == kHostBiasDevice;
    if (uses("hm_write") && host_bias_writes) env_.hold_writes_behind_host_writes = false;
    tap_link();
    if (!env_.start()) return false;
    if (bench_ && !env_.chk.check(bench_->write(kDoneIrqEnable, kDoneIrqFlip), "DONE_IRQ_ENABLE write answered PSLVERR"))
      return false;
    watch_outputs();
    if (!apply_inits_after_start()) return false;
    hold_named_lines();
    bool played = play();
    release_all();
    if (bench_ && bench_->table_aw_cycle)
      env_.chk.info("%s: first bias table write address at cycle %llu", name_.c_str(), (unsigned long long)bench_->table_aw_cycle);
    if (!played || !env_.quiesce()) return false;
    if (bench_ && !bench_->wait_flips()) return false;
    return env_.drain();
  }

 private:
  // PARSING

  bool load() {
    std::string path = case_dir() + "/" + name_;
    std::ifstream in(path);
    if (!env_.chk.check(bool(in), "cannot open case file %s", path.c_str())) return false;
    std::string text;
    unsigned number = 0;
    while (std::getline(in, text)) {
      number++;
      std::vector<std::string> words = split(text, ' ');
      if (number == 1) {
        if (!env_.chk.check(text.rfind("#", 0) == 0, "%s: the first line is not a comment", name_.c_str())) return false;
        env_.chk.info("case %s: %s", name_.c_str(), text.c_str() + 1);
        continue;
      }
      if (words.empty() || words[0][0] == '#') continue;
      CaseLine c;
      c.number = number;
      size_t first = 1;
      if (words[0] == "init") {
        c.kind = CaseLine::kInit;
        if (words.size() > 1 && words[1].find('=') == std::string::npos) c.channel = words[first++];
      } else if (words[0] == "expect") {
        c.kind = CaseLine::kExpect;
        if (words.size() > 1 && words[1] == "none") {
          c.none = true;
          first++;
        }
        if (words.size() > first) c.channel = words[first++];
      } else {
        c.kind = CaseLine::kEvent;
        char* end = nullptr;
        c.step = unsigned(strtoul(words[0].c_str(), &end, 10));
        if (!env_.chk.check(*end == 0 && words.size() > 1, "%s line %u: not an init, event or expectation", name_.c_str(), number))
          return false;
        c.channel = words[first++];
      }
      for (size_t i = first; i < words.size(); i++) {
        size_t eq = words[i].find('=');
        if (!env_.chk.check(eq != std::string::npos, "%s line %u: '%s' is not a field", name_.c_str(), number, words[i].c_str()))
          return false;
        c.fields[words[i].substr(0, eq)] = words[i].substr(eq + 1);
      }
      if (c.kind == CaseLine::kInit && c.channel.empty()) c.channel = c.fields.begin()->first;
      lines_.push_back(c);
    }
    return env_.chk.check(!lines_.empty(), "%s holds no events", name_.c_str());
  }

  bool uses(const std::string& channel) const {
    for (const CaseLine& c : lines_)
      if (c.kind == CaseLine::kEvent && c.channel == channel) return true;
    return false;
  }

  bool expects(const std::string& channel) const {
    for (const CaseLine& c : lines_)
      if (c.kind == CaseLine::kExpect && c.channel == channel) return true;
    return false;
  }

  // A line of a channel the replayer cannot take fails the case, so a case never
  // passes without having run.
  bool refuse_unsupported() {
    static const std::set<std::string> events = {"acc_read", "acc_write", "host_snoop", "host_rsp",
                                                 "host_data", "hm_read",   "hm_write",   "flip"};
    static const std::set<std::string> expectations = {"acc_rdata", "acc_bresp",    "d2h_req",     "d2h_rsp",
                                                       "d2h_data",  "hm_read_cpl", "hm_write_cpl", "flip_done"};
    static const std::set<std::string> inits = {"bias", "hbm", "memory", "cached", "data_error", "hbm_read_latency",
                                                "hbm_write_latency"};
    bool ok = true;
    const char* where = name_.c_str();
    for (const CaseLine& c : lines_) {
      if (c.kind == CaseLine::kEvent && !events.count(c.channel)) {
        env_.chk.error("%s line %u: unknown event channel %s", where, c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kExpect && !expectations.count(c.channel)) {
        env_.chk.error("%s line %u: unknown expectation channel %s", where, c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kInit && !inits.count(c.channel)) {
        env_.chk.error("%s line %u: unknown init %s", where, c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kInit && c.channel == "cached" && uses("host_data")) {
        // Cached lines are set up through the ports before play, and a host line would need H2D data then
        env_.chk.error("%s line %u: a case with host_data steps cannot start with cached lines", where, c.number);
        ok = false;
      } else if (c.kind == CaseLine::kEvent && (c.channel == "host_rsp" || c.channel == "host_data") &&
                 !named_request(c.get("to"))) {
        env_.chk.error("%s line %u: %s to '%s', which no d2h_req expectation names with as=", where, c.number, c.channel.c_str(),
                       c.get("to").c_str());
        ok = false;
      }
    }
    return ok;
  }

  const CaseLine* named_request(const std::string& name) const {
    for (const CaseLine& c : lines_)
      if (c.kind == CaseLine::kExpect && c.channel == "d2h_req" && !name.empty() && c.get("as") == name) return &c;
    return nullptr;
  }

  // NAMES AND VALUES

  uint64_t line_named(const std::string& name) {
    if (name == "A") return (kHostBase >> kLineShift) + 0x1234;
    if (name.size() > 1 && name[0] == 'P') return (kDevmemBase >> kLineShift) + (20 + std::stoul(name.substr(1))) * 64 + 5;
    env_.chk.error("%s: unknown line name %s", name_.c_str(), name.c_str());
    return 0;
  }

  static Line pattern(unsigned n) {
    Line l;
    for (unsigned i = 0; i < kLineWords; i++) l.w[i] = (0x9e37'79b9'7f4a'7c15ull * (n + 1)) ^ (uint64_t(i) << 56) ^ (0xd0ull << (i * 4));
    return l;
  }

  // d3, or d0+d1 for d0 with the bytes of a partial write of d1
  Line value(const std::string& text) {
    std::vector<std::string> parts = split(text, '+');
    Line v;
    for (size_t i = 0; i < parts.size(); i++) {
      if (parts[i].size() < 2 || parts[i][0] != 'd') {
        env_.chk.error("%s: unknown data value %s", name_.c_str(), text.c_str());
        return v;
      }
      Line p = pattern(unsigned(std::stoul(parts[i].substr(1))));
      if (i == 0)
        v = p;
      else
        merge(v, p, kPartialMask);
    }
    return v;
  }

  static bool member(const std::string& list, const std::string& wanted) {
    for (const std::string& item : split(list, ','))
      if (item == wanted) return true;
    return false;
  }

  // INITIAL STATE

  bool apply_inits_before_start() {
    for (const CaseLine& c : lines_) {
      if (c.kind != CaseLine::kInit) continue;
      if (c.channel == "bias") {
        uint64_t line = line_named(c.get("line"));
        env_.model.set_bias(((line << kLineShift) - kDevmemBase) >> kPageShift, c.get("value") == "device");
      } else if (c.channel == "hbm") {
        uint64_t line = line_named(c.get("line"));
        env_.hbm.put(env_.model.hbm_addr(line), {value(c.get("data")), false});
      } else if (c.channel == "memory") {
        env_.host.write(line_named(c.get("line")), value(c.get("data")), false);
      } else if (c.channel == "hbm_read_latency") {
        env_.hbm.knobs.read_latency = unsigned(std::stoul(c.get(c.channel)));
      } else if (c.channel == "hbm_write_latency") {
        env_.hbm.knobs.write_latency = unsigned(std::stoul(c.get(c.channel)));
      }
    }
    return !env_.chk.stop();
  }

  bool apply_inits_after_start() {
    unsigned cached = 0;
    for (const CaseLine& c : lines_) {
      if (c.kind != CaseLine::kInit || c.channel != "cached") continue;
      uint64_t line = line_named(c.get("line"));
      std::string state = c.get("state");
      Line data = value(c.get("data"));
      cached++;
      cached_state_[line] = state;
      if (state == "M") {
        push_write(line, data, kFullMask);
      } else if (state == "E" || state == "S") {
        MemLine image = env_.model.current(line);
        if (!env_.chk.check(image.data == data && !image.poison, "%s line %u: a clean cached line must hold its memory data",
                            name_.c_str(), c.number))
          return false;
        if (env_.model.home(line) == kHostMemory) env_.host.knobs.go_e_for_shared = state == "E" ? 1.0 : 0.0;
        push_read(line, true);
      } else {
        env_.chk.error("%s line %u: unknown cached state %s", name_.c_str(), c.number, state.c_str());
        return false;
      }
      if (!env_.quiesce()) return false;
    }
    for (Output& o : outputs_) o.block = kSetup;

    for (const CaseLine& c : lines_) {
      if (c.kind != CaseLine::kInit || c.channel != "data_error") continue;
      uint64_t line = line_named(c.get("line"));
      unsigned bits = unsigned(std::stoul(c.get("bits")));
      if (!env_.chk.check(cached == 1 && cached_state_.count(line),
                          "%s line %u: a data error needs its line to be the only cached line", name_.c_str(), c.number))
        return false;
      if (!flip_data_granule(env_, unsigned(std::stoul(c.get("granule"))), bits)) return false;
      if (bits >= 2 && cached_state_[line] == "M") env_.model.poison_line(line);
    }
    return !env_.chk.stop();
  }

  // HOST RESPONSES AND DATA
  // A held line counts as one host memory access that the host keeps open, which
  // holds every response of the line in the host link model (HP-E-22).

  void hold_named_lines() {
    for (const CaseLine& c : lines_)
      if (c.kind == CaseLine::kExpect && c.channel == "d2h_req" && c.has("as") && c.has("line")) {
        uint64_t line = line_named(c.get("line"));
        if (held_.insert(line).second) env_.host.host_access_queued(line);
      }
  }

  void release_all() {
    for (uint64_t line : held_) env_.host.host_access_done(line, false, false);
    held_.clear();
    gate_data_ = false;
  }

  // Picks the GO of a request that a case answers, before the host link model
  // draws it from its knobs in the same edge.
  void choose_answer(unsigned op, uint64_t line) {
    for (const CaseLine& c : lines_) {
      if (c.kind != CaseLine::kExpect || c.channel != "d2h_req" || !c.has("as")) continue;
      if (!member(c.get("op"), d2h_req_name(op)) || line_named(c.get("line")) != line) continue;
      for (const CaseLine& e : lines_) {
        if (e.kind != CaseLine::kEvent || e.channel != "host_rsp" || e.get("to") != c.get("as")) continue;
        std::string go = e.get("op");
        if (op == kRdOwn) env_.host.knobs.go_m_for_own = go == "GO-M" ? 1.0 : 0.0;
        if (op == kRdShared) env_.host.knobs.go_e_for_shared = go == "GO-E" ? 1.0 : 0.0;
        return;
      }
    }
  }

  // Watches the D2H channels as the host link model samples them, and keeps its
  // H2D data credits while the data gate is shut.
  void tap_link() {
    env_.link_tap = [this](LinkIn& in) {
      uint64_t now = env_.cycle();
      if (in.req_valid) {
        choose_answer(in.req_op, in.req_addr);
        Output o;
        o.channel = "d2h_req";
        o.cycle = now;
        o.line = in.req_addr;
        o.has_line = true;
        o.tag = in.req_tag;
        o.fields["op"] = d2h_req_name(in.req_op);
        outputs_.push_back(o);
      }
      if (in.rsp_valid) {
        Output o;
        o.channel = "d2h_rsp";
        o.cycle = now;
        o.tag = in.rsp_tag;
        o.fields["op"] = d2h_rsp_name(in.rsp_op);
        outputs_.push_back(o);
      }
      if (in.data_valid) {
        Output o;
        o.channel = "d2h_data";
        o.cycle = now;
        o.tag = in.data_tag;
        o.data = in.data;
        o.has_data = true;
        o.poison = in.data_poison;
        o.fields["kind"] = in.data_kind == kSnoopData ? "snoop" : "evict";
        outputs_.push_back(o);
      }
      if (gate_data_ && in.data_credit) {
        withheld_++;
        in.data_credit = false;
      } else if (!gate_data_ && withheld_ && !in.data_credit) {
        withheld_--;
        in.data_credit = true;
      }
    };
  }

  // OUTPUTS
  // Reads and writes of port 0, host memory completions, flips reported done
  void watch_outputs() {
    AxiMaster& port = *env_.ports[0];
    auto base = port.on_done;
    port.on_done = [this, base](const AxiTxnPtr& t) {
      if (base) base(t);
      static const char* resp_names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
      Output o;
      o.channel = t->write ? "acc_bresp" : "acc_rdata";
      o.cycle = env_.cycle();
      o.line = t->addr >> kLineShift;
      o.has_line = true;
      if (t->write) {
        o.fields["resp"] = resp_names[t->bresp & 3];
        env_.chk.info("%s: write of line 0x%llx, AW at cycle %llu, B at cycle %llu", name_.c_str(), (unsigned long long)o.line,
                      (unsigned long long)t->t_addr, (unsigned long long)t->t_done);
      } else {
        unsigned bus = kPortBits / 8;
        o.has_data = true;
        for (unsigned n = 0; n < t->beats.size(); n++) {
          unsigned lo, hi;
          beat_lanes(*t, n, bus, lo, hi);
          uint64_t base_addr = beat_addr(*t, n) & ~uint64_t(bus - 1);
          for (unsigned l = lo; l <= hi; l++) o.data.set_byte(unsigned((base_addr + l) & 63), t->beats[n].byte(l));
          o.poison |= t->beats[n].resp == kSlvErr;
        }
        o.fields["resp"] = o.poison ? "SLVERR" : "OKAY";
      }
      outputs_.push_back(o);
    };

    auto done = env_.hm.on_done;
    env_.hm.on_done = [this, done](HmAccess& a) {
      if (done) done(a);
      if (a.origin != kHmTest) return;
      Output o;
      o.channel = a.write ? "hm_write_cpl" : "hm_read_cpl";
      o.cycle = a.t_cpl_presented ? a.t_cpl_presented : env_.cycle();
      o.line = a.line;
      o.has_line = true;
      if (a.write) {
        o.fields["error"] = a.error ? "1" : "0";
      } else {
        o.data = a.cpl_data;
        o.has_data = true;
        o.poison = a.cpl_poison;
        o.fields["keep"] = a.keep ? "1" : "0";
      }
      outputs_.push_back(o);
    };

    auto seen = env_.host.on_response;
    env_.host.on_response = [this, seen](unsigned op, unsigned tag, uint64_t line) {
      if (seen) seen(op, tag, line);
      responses_.push_back({op, tag, line, env_.cycle()});
    };
  }

  // One clock, and a flip reported done becomes an output at the rise of irq_done_o
  void step() {
    if (!bench_) {
      env_.step();
      return;
    }
    bench_->tick();
    if (bench_->done_rise.size() > rises_seen_) {
      rises_seen_ = bench_->done_rise.size();
      Output o;
      o.channel = "flip_done";
      o.cycle = bench_->done_rise.back();
      outputs_.push_back(o);
      bench_->flip_status();
      env_.chk.check(bench_->write(kFlipStatus, kFlipDone), "FLIP_STATUS write answered PSLVERR");
    }
  }

  bool wait(const std::function<bool()>& done, uint64_t limit, const char* what) {
    uint64_t end = env_.cycle() + limit;
    while (!done()) {
      if (env_.chk.stop()) return false;
      if (env_.cycle() >= end) {
        env_.chk.error("%s: timed out after %llu cycles waiting for %s", name_.c_str(), (unsigned long long)limit, what);
        return false;
      }
      step();
    }
    return true;
  }

  bool matches(const CaseLine& e, const Output& o) {
    if (o.block != -1 || o.channel != e.channel) return false;
    if (e.has("line") && (!o.has_line || o.line != line_named(e.get("line")))) return false;
    for (const char* key : {"op", "kind", "resp", "keep"})
      if (e.has(key) && (!o.fields.count(key) || !member(e.get(key), o.fields.at(key)))) return false;
    if (e.has("poison") && !member(e.get("poison"), o.poison ? "1" : "0")) return false;
    if (e.has("data") && o.has_data && !o.poison && !(value(e.get("data")) == o.data)) return false;
    return true;
  }

  // STIMULUS

  AxiTxnPtr push_read(uint64_t line, bool alloc) {
    unsigned size = kLarge ? 6 : 5;
    return env_.read(0, next_id(), line << kLineShift, 64 / (kPortBits / 8) - 1, size, kIncr, alloc ? 0xf : 0x0);
  }

  AxiTxnPtr push_write(uint64_t line, const Line& data, LineMask mask) {
    auto t = std::make_shared<AxiTxn>();
    unsigned bus = kPortBits / 8;
    t->write = true;
    t->id = next_id();
    t->addr = line << kLineShift;
    t->size = kLarge ? 6 : 5;
    t->len = 64 / bus - 1;
    for (unsigned n = 0; n <= t->len; n++) {
      Beat b;
      for (unsigned l = 0; l < bus; l++) {
        unsigned offset = n * bus + l;
        b.set_byte(l, data.byte(offset));
        if ((mask >> offset) & 1) b.strb |= uint64_t(1) << l;
      }
      t->beats.push_back(b);
    }
    env_.ports[0]->push(t);
    return t;
  }

  unsigned next_id() { return id_++ % 16; }

  bool snoop(const CaseLine& e) {
    static const std::map<std::string, unsigned> ops = {{"SnpData", kSnpData}, {"SnpInv", kSnpInv}, {"SnpCur", kSnpCur}};
    auto op = ops.find(e.get("op"));
    if (!env_.chk.check(op != ops.end(), "%s line %u: unknown snoop %s", name_.c_str(), e.number, e.get("op").c_str())) return false;
    uint64_t line = line_named(e.get("line"));
    return env_.chk.check(env_.host.snoop(op->second, line), "%s line %u: the host model could not snoop line 0x%llx", name_.c_str(),
                          e.number, (unsigned long long)line);
  }

  // Lets the held line through until the host link model has sent the named response
  bool respond(const CaseLine& e) {
    auto bound = names_.find(e.get("to"));
    if (!env_.chk.check(bound != names_.end(), "%s line %u: no request has been seen as '%s'", name_.c_str(), e.number,
                        e.get("to").c_str()))
      return false;
    const Output& request = bound->second;
    size_t before = responses_.size();
    bool held = held_.erase(request.line) != 0;
    if (held) env_.host.host_access_done(request.line, false, false);
    bool ok = wait(
        [&] {
          for (size_t i = before; i < responses_.size(); i++)
            if (responses_[i].line == request.line) return true;
          return false;
        },
        2000, "the host's response");
    if (held && held_.insert(request.line).second) env_.host.host_access_queued(request.line);
    if (!ok) return false;
    unsigned sent = 0;
    for (size_t i = before; i < responses_.size(); i++) {
      const Response& r = responses_[i];
      if (r.line != request.line) continue;
      sent++;
      env_.chk.check(r.tag == request.tag && member(e.get("op"), response_name(r.op)),
                     "%s line %u: the host sent %s to tag 0x%03x of line 0x%llx, the case gives %s to '%s' (tag 0x%03x)",
                     name_.c_str(), e.number, response_name(r.op), r.tag, (unsigned long long)r.line, e.get("op").c_str(),
                     e.get("to").c_str(), request.tag);
    }
    return env_.chk.check(sent == 1, "%s line %u: the host sent %u responses of line 0x%llx in one step", name_.c_str(), e.number,
                          sent, (unsigned long long)request.line);
  }

  // Opens the data gate, which only the named request's data waits behind
  bool send_data(const CaseLine& e) {
    auto bound = names_.find(e.get("to"));
    if (!env_.chk.check(bound != names_.end(), "%s line %u: no request has been seen as '%s'", name_.c_str(), e.number,
                        e.get("to").c_str()))
      return false;
    uint64_t line = bound->second.line;
    unsigned op = kRdShared;
    for (unsigned code = kRdShared; code <= kRdCurr; code++)
      if (bound->second.fields.at("op") == d2h_req_name(code)) op = code;
    if (!env_.chk.check(env_.host.response_open(line, op), "%s line %u: the request '%s' has nothing outstanding", name_.c_str(),
                        e.number, e.get("to").c_str()))
      return false;

    // The host link model sends the line as host memory holds it
    MemLine memory = env_.host.read(line);
    bool poison = memory.poison || env_.host.poison_fills.count(line);
    if (!env_.chk.check(memory.data == value(e.get("data")) && member(e.get("poison"), poison ? "1" : "0"),
                        "%s line %u: host memory holds poison %d data %s for line 0x%llx, the case sends %s poison %s",
                        name_.c_str(), e.number, poison, hex(memory.data).c_str(), (unsigned long long)line, e.get("data").c_str(),
                        e.get("poison").c_str()))
      return false;
    uint64_t sent = env_.host.data_sent;
    gate_data_ = false;
    if (!wait([&] { return env_.host.data_sent > sent; }, 2000, "the host's data")) return false;
    return env_.chk.check(env_.host.data_sent == sent + 1 && !env_.host.response_open(line, op),
                          "%s line %u: %llu data messages went out, and the request '%s' is %s", name_.c_str(), e.number,
                          (unsigned long long)(env_.host.data_sent - sent), e.get("to").c_str(),
                          env_.host.response_open(line, op) ? "still open" : "done");
  }

  bool flip(const CaseLine& e) {
    uint64_t line = line_named(e.get("line"));
    uint64_t page = (line << kLineShift) & ~uint64_t((1u << kPageShift) - 1);
    bool to_device = e.get("to") == "device";
    if (!env_.chk.check(to_device || e.get("to") == "host", "%s line %u: a flip goes to host or device", name_.c_str(), e.number))
      return false;
    return env_.chk.check(bench_->push_flip(page, to_device), "%s line %u: FLIP_CMD answered PSLVERR", name_.c_str(), e.number);
  }

  // One step's events, then the expectations up to the next event
  struct Block {
    std::vector<const CaseLine*> events, expects;
  };

  std::vector<Block> blocks() {
    std::vector<Block> list;
    for (const CaseLine& c : lines_) {
      if (c.kind == CaseLine::kInit) continue;
      bool fresh = list.empty() || (c.kind == CaseLine::kEvent &&
                                    (!list.back().expects.empty() || list.back().events.empty() ||
                                     list.back().events.back()->step != c.step));
      if (fresh) list.push_back(Block());
      (c.kind == CaseLine::kEvent ? list.back().events : list.back().expects).push_back(&c);
    }
    return list;
  }

  static bool port_only(const Block& block) {
    for (const CaseLine* e : block.events)
      if (e->channel != "acc_read" && e->channel != "acc_write") return false;
    return !block.events.empty();
  }

  // A port step that follows another with no expectation between them is held
  // until every address handshake of the earlier step is done, and must then
  // take its own handshakes exactly one cycle later. Other steps are applied in
  // order as soon as the step before them is.
  bool play() {
    std::vector<Block> list = blocks();
    std::vector<AxiTxnPtr> earlier;
    for (size_t b = 0; b < list.size() && !env_.chk.stop(); b++) {
      Block& block = list[b];
      bool chained = b > 0 && list[b - 1].expects.empty() && port_only(list[b - 1]) && port_only(block);
      std::vector<AxiTxnPtr> issued;
      for (const CaseLine* e : block.events) {
        bool ok = true;
        env_.chk.info("%s line %u: step %u %s", name_.c_str(), e->number, e->step, e->channel.c_str());
        if (e->channel == "acc_read") {
          issued.push_back(push_read(line_named(e->get("line")), e->get("alloc") != "0"));
        } else if (e->channel == "acc_write") {
          bool full = e->get("bytes") == "full";
          issued.push_back(push_write(line_named(e->get("line")), value(e->get("data")), full ? kFullMask : kPartialMask));
        } else if (e->channel == "host_snoop") {
          ok = snoop(*e);
        } else if (e->channel == "host_rsp") {
          ok = respond(*e);
        } else if (e->channel == "host_data") {
          ok = send_data(*e);
        } else if (e->channel == "hm_read") {
          env_.hm.read(line_named(e->get("line")));
        } else if (e->channel == "hm_write") {
          LineMask mask = e->get("bytes") == "full" ? kFullMask : kPartialMask;
          env_.hm.write(line_named(e->get("line")), value(e->get("data")), mask, e->get("poison") == "1");
        } else if (e->channel == "flip") {
          ok = flip(*e);
        }
        if (!ok) return false;
      }
      if (chained) {
        for (auto& t : issued) {
          std::vector<AxiTxnPtr> before = earlier;
          hold_until(env_, t, [before] {
            for (auto& p : before)
              if (!p->addressed) return false;
            return true;
          });
        }
        std::vector<AxiTxnPtr> both = earlier;
        both.insert(both.end(), issued.begin(), issued.end());
        if (!wait(
                [&] {
                  for (auto& t : both)
                    if (!t->addressed) return false;
                  return true;
                },
                2000, "the address handshakes of two chained steps"))
          return false;
        uint64_t last = 0, first = ~uint64_t(0);
        for (auto& t : earlier) last = std::max(last, t->t_addr);
        for (auto& t : issued) first = std::min(first, t->t_addr);
        if (!env_.chk.check(first == last + 1, "%s step %u: address handshake %lld cycles after step %u, expected 1", name_.c_str(),
                            block.events.front()->step, (long long)(first - last), list[b - 1].events.front()->step))
          return false;
      }
      earlier = issued;
      if (!expect(block, int(b))) return false;
    }
    return !env_.chk.stop();
  }

  // Expectations are met in any order among themselves. One that names a channel
  // with before= fails when an output of that channel, not taken by an earlier
  // block, was presented in an earlier cycle than its own.
  bool expect(const Block& block, int index) {
    if (block.expects.empty()) return true;
    uint64_t start = env_.cycle();
    std::vector<bool> met(block.expects.size(), false);
    bool waiting_none = false;
    for (const CaseLine* e : block.expects) waiting_none |= e->none;
    while (!env_.chk.stop()) {
      bool all = true;
      for (size_t i = 0; i < block.expects.size(); i++) {
        const CaseLine& e = *block.expects[i];
        if (e.none || met[i]) continue;
        for (Output& o : outputs_) {
          if (!matches(e, o)) continue;
          o.block = index;
          met[i] = true;
          env_.chk.info("%s line %u: %s seen at cycle %llu", name_.c_str(), e.number, e.channel.c_str(),
                        (unsigned long long)o.cycle);
          if (e.has("as")) names_[e.get("as")] = o;
          if (e.has("before") && !ordered_before(e, o, index)) return false;
          break;
        }
        if (!met[i] && e.has("before")) {
          for (const Output& o : outputs_)
            if ((o.block == -1 || o.block == index) && o.channel == e.get("before")) {
              env_.chk.error("%s line %u: %s appeared at cycle %llu before the expected %s", name_.c_str(), e.number,
                             o.channel.c_str(), (unsigned long long)o.cycle, e.channel.c_str());
              return false;
            }
        }
        all &= met[i];
      }
      if (all && (!waiting_none || env_.cycle() >= start + 200)) break;
      if (env_.cycle() >= start + 2000) {
        for (size_t i = 0; i < block.expects.size(); i++)
          if (!met[i] && !block.expects[i]->none)
            env_.chk.error("%s line %u: expected %s not seen within 2,000 cycles", name_.c_str(), block.expects[i]->number,
                           block.expects[i]->channel.c_str());
        return false;
      }
      step();
    }
    for (const CaseLine* e : block.expects) {
      if (!e->none) continue;
      for (const Output& o : outputs_)
        if (o.block == -1 && o.channel == e->channel && o.cycle >= start)
          return env_.chk.check(false, "%s line %u: %s appeared at cycle %llu, none expected", name_.c_str(), e->number,
                                o.channel.c_str(), (unsigned long long)o.cycle);
    }
    return !env_.chk.stop();
  }

  bool ordered_before(const CaseLine& e, const Output& o, int index) {
    for (const Output& x : outputs_)
      if ((x.block == -1 || x.block == index) && x.channel == e.get("before") && x.cycle < o.cycle)
        return env_.chk.check(false, "%s line %u: %s at cycle %llu came after %s at cycle %llu", name_.c_str(), e.number,
                              e.channel.c_str(), (unsigned long long)o.cycle, x.channel.c_str(), (unsigned long long)x.cycle);
    return true;
  }

  struct Response {
    unsigned op, tag;
    uint64_t line, cycle;
  };
  static constexpr int kSetup = -2;  // outputs of the cached-line set-up

  Env& env_;
  std::string name_;
  std::unique_ptr<UnitBench> bench_;
  std::vector<CaseLine> lines_;
  std::vector<Output> outputs_;
  std::vector<Response> responses_;
  std::map<std::string, Output> names_;
  std::map<uint64_t, std::string> cached_state_;
  std::set<uint64_t> held_;
  bool gate_data_ = false;
  unsigned withheld_ = 0;
  size_t rises_seen_ = 0;
  unsigned id_ = 0;
};

}  // namespace

// TESTS

static bool replay(Env& env, const char* file) { return Replay(env, file).run(); }

HDC_TEST(model_case_01) { return replay(env, "model-01.txt"); }
HDC_TEST(model_case_02) { return replay(env, "model-02.txt"); }
HDC_TEST(model_case_03) { return replay(env, "model-03.txt"); }
HDC_TEST(model_case_04) { return replay(env, "model-04.txt"); }
HDC_TEST(model_case_05) { return replay(env, "model-05.txt"); }

}  // namespace hdc
