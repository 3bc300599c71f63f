#include <cstdlib>
#include <fstream>
#include <memory>
#include <sstream>

#include "hdc_ram_hook.h"
#include "hdc_tb.h"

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
// The format is given with the cases in doc/protocol_models.rst.

namespace {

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

struct Output {
  std::string channel;
  uint64_t cycle;
  uint64_t line;
  Line data;
  bool poison;
  unsigned resp;
  bool used = false;
};

constexpr LineMask kPartialMask = 0x0ff0'00ff'f00f'ff00ull;  // bytes of a partial write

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

class Replay {
 public:
  Replay(Env& env, const std::string& name) : env_(env), name_(name) {}

  bool run() {
    if (!load() || !refuse_unsupported()) return false;
    if (!apply_inits_before_start()) return false;
    if (!env_.start()) return false;
    watch_outputs();
    if (!apply_inits_after_start()) return false;
    if (!play()) return false;
    if (!env_.quiesce()) return false;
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

  // Channels that need units the design does not have yet fail the case, so
  // a case never passes without having run.
  bool refuse_unsupported() {
    static const std::set<std::string> missing_units = {"host_snoop", "hm_read", "hm_write", "flip"};
    static const std::set<std::string> host_driven = {"host_rsp", "host_data"};
    static const std::set<std::string> events = {"acc_read", "acc_write"};
    static const std::set<std::string> expectations = {"acc_rdata", "acc_bresp"};
    static const std::set<std::string> inits = {"bias", "hbm", "memory", "cached", "data_error", "hbm_read_latency",
                                                "hbm_write_latency"};
    bool ok = true;
    for (const CaseLine& c : lines_) {
      const char* where = name_.c_str();
      if (c.kind == CaseLine::kEvent && missing_units.count(c.channel)) {
        env_.chk.error("%s line %u: %s is refused, because the design has no unit to take it yet", where, c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kEvent && host_driven.count(c.channel)) {
        env_.chk.error("%s line %u: %s is refused, because the host link model sends its responses and data by itself", where,
                       c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kEvent && !events.count(c.channel)) {
        env_.chk.error("%s line %u: unknown event channel %s", where, c.number, c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kExpect && !expectations.count(c.channel)) {
        env_.chk.error("%s line %u: expectations on %s are refused, because the replayer does not observe it yet", where, c.number,
                       c.channel.c_str());
        ok = false;
      } else if (c.kind == CaseLine::kInit && !inits.count(c.channel)) {
        env_.chk.error("%s line %u: unknown init %s", where, c.number, c.channel.c_str());
        ok = false;
      }
    }
    return ok;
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
    for (Output& o : outputs_) o.used = true;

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

  // OUTPUTS
  // Every completed read and write of port 0 is kept, and an expectation takes
  // the oldest unused output that matches it.
  void watch_outputs() {
    AxiMaster& port = *env_.ports[0];
    auto base = port.on_done;
    port.on_done = [this, base](const AxiTxnPtr& t) {
      if (base) base(t);
      Output o{t->write ? "acc_bresp" : "acc_rdata", env_.cycle(), t->addr >> kLineShift, Line(), false, t->bresp};
      if (!t->write) {
        unsigned bus = kPortBits / 8;
        for (unsigned n = 0; n < t->beats.size(); n++) {
          unsigned lo, hi;
          beat_lanes(*t, n, bus, lo, hi);
          uint64_t base_addr = beat_addr(*t, n) & ~uint64_t(bus - 1);
          for (unsigned l = lo; l <= hi; l++) o.data.set_byte(unsigned((base_addr + l) & 63), t->beats[n].byte(l));
          o.poison |= t->beats[n].resp == kSlvErr;
        }
      }
      outputs_.push_back(o);
    };
  }

  bool matches(const CaseLine& e, const Output& o) {
    if (o.used || o.channel != e.channel) return false;
    if (e.has("poison") && !member(e.get("poison"), o.poison ? "1" : "0")) return false;
    if (e.has("data") && !o.poison && !(value(e.get("data")) == o.data)) return false;
    static const char* resp_names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
    if (e.has("resp") && !member(e.get("resp"), resp_names[o.resp & 3])) return false;
    return true;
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

  // A step that follows another with no expectation between them is held
  // until every address handshake of the earlier step is done, and must then
  // take its own handshakes exactly one cycle later.
  bool play() {
    std::vector<Block> list = blocks();
    std::vector<AxiTxnPtr> earlier;
    for (size_t b = 0; b < list.size() && !env_.chk.stop(); b++) {
      Block& block = list[b];
      bool chained = b > 0 && list[b - 1].expects.empty();
      std::vector<AxiTxnPtr> issued;
      for (const CaseLine* e : block.events) {
        uint64_t line = line_named(e->get("line"));
        AxiTxnPtr t;
        if (e->channel == "acc_read") {
          t = push_read(line, e->get("alloc") != "0");
        } else {
          bool full = e->get("bytes") == "full";
          t = push_write(line, value(e->get("data")), full ? kFullMask : kPartialMask);
        }
        if (chained) {
          std::vector<AxiTxnPtr> before = earlier;
          hold_until(env_, t, [before] {
            for (auto& p : before)
              if (!p->addressed) return false;
            return true;
          });
        }
        issued.push_back(t);
      }
      if (chained) {
        std::vector<AxiTxnPtr> both = earlier;
        both.insert(both.end(), issued.begin(), issued.end());
        if (!env_.wait_for(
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
      if (!expect(block)) return false;
    }
    return !env_.chk.stop();
  }

  bool expect(const Block& block) {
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
        for (Output& o : outputs_)
          if (matches(e, o)) {
            o.used = true;
            met[i] = true;
            break;
          }
        if (!met[i] && e.has("before")) {
          for (const Output& o : outputs_)
            if (!o.used && o.channel == e.get("before")) {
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
      env_.step();
    }
    for (const CaseLine* e : block.expects) {
      if (!e->none) continue;
      for (const Output& o : outputs_)
        if (!o.used && o.channel == e->channel)
          return env_.chk.check(false, "%s line %u: %s appeared at cycle %llu, none expected", name_.c_str(), e->number,
                                o.channel.c_str(), (unsigned long long)o.cycle);
    }
    return !env_.chk.stop();
  }

  Env& env_;
  std::string name_;
  std::vector<CaseLine> lines_;
  std::vector<Output> outputs_;
  std::map<uint64_t, std::string> cached_state_;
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
