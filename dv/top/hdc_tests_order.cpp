#include <map>
#include <tuple>

#include "hdc_tb.h"

namespace hdc {

// READ, THEN A WRITE OF THE SAME LINE ON THE SAME PORT

namespace {

enum LineKind { kHostS, kHostE, kDeviceBiasE, kHostBiasE };
const char* kind_names[] = {"host memory S", "host memory E", "device-bias E", "host-bias device E"};

constexpr unsigned kDevicePage = 24, kHostBiasPage = 25;

struct Trial {
  LineKind kind;
  unsigned gap;  // cycles from the AR handshake to the AW handshake
  bool full;
  bool error;
  uint64_t line;
  unsigned port;
  uint64_t fills = 0;
};

uint64_t trial_line(LineKind kind, unsigned index) {
  switch (kind) {
    case kHostS:
    case kHostE: return (kHostBase >> kLineShift) + 0x3000 + kind * 32 + index;
    case kDeviceBiasE: return (kDevmemBase >> kLineShift) + kDevicePage * 64 + index;
    default: return (kDevmemBase >> kLineShift) + kHostBiasPage * 64 + index;
  }
}

uint64_t fills(Env& env) {
  const auto& count = env.host.request_count;
  return count[kRdShared] + count[kRdOwn] + count[kRdCurr] + count[kRdOwnNoData] + env.hbm.reads;
}

AxiTxnPtr read_line(Env& env, uint64_t line, unsigned port) {
  return env.read(port, 0, line << kLineShift, 64 / (kPortBits / 8) - 1, kLarge ? 6 : 5);
}

// Host memory lines take GO-S or GO-E by their kind, on the first fill and on a refetch
void grant_for(Env& env, LineKind kind) { env.host.knobs.go_e_for_shared = kind == kHostS ? 0.0 : 1.0; }

bool prefill(Env& env, const std::vector<Trial>& trials) {
  for (LineKind kind : {kHostS, kHostE, kDeviceBiasE, kHostBiasE}) {
    grant_for(env, kind);
    for (const Trial& t : trials)
      if (t.kind == kind) read_line(env, t.line, t.port);
    if (!env.quiesce()) return false;
  }
  return true;
}

bool run_trial(Env& env, Trial& t) {
  grant_for(env, t.kind);
  uint64_t before = fills(env);
  AxiTxnPtr read = read_line(env, t.line, t.port);
  AxiTxnPtr write = env.write(t.port, 1, t.line << kLineShift, 64 / (kPortBits / 8) - 1, kLarge ? 6 : 5, kIncr, 0.0, t.full);
  if (t.gap > 0) {
    uint64_t gap = t.gap;
    hold_until(env, write, [&env, read, gap] { return read->addressed && env.cycle() + 1 >= read->t_addr + gap; });
  }
  if (!env.quiesce()) return false;
  t.fills = fills(env) - before;
  env.chk.check(write->t_addr == read->t_addr + t.gap,
                "%s line 0x%llx: AW handshake %lld cycles after the AR handshake, the trial needs %u", kind_names[t.kind],
                (unsigned long long)t.line, (long long)(write->t_addr - read->t_addr), t.gap);

  read_line(env, t.line, (t.port + 1) % kPorts);
  return env.quiesce();
}

}  // namespace

// Gap 0 puts both handshakes in one cycle, where the write is ordered first.
// Every read's data is checked by the reference model, which takes the line
// as it stands at the AR handshake.
HDC_TEST(read_then_write_error) {
  env.model.set_bias(kHostBiasPage, false);
  if (!env.start()) return false;

  std::vector<Trial> trials;
  unsigned index[4] = {0, 0, 0, 0};
  for (bool error : {true, false})
    for (LineKind kind : {kHostS, kHostE, kDeviceBiasE, kHostBiasE})
      for (unsigned gap = 0; gap < 4; gap++)
        for (bool full : {true, false}) {
          unsigned n = index[kind]++;
          trials.push_back({kind, gap, full, error, trial_line(kind, n), unsigned(trials.size() % kPorts)});
        }

  // The double-bit error goes into every data row while only the clean lines
  // of the error trials are cached, so every one of them holds the error
  std::vector<Trial> with_error, without_error;
  for (const Trial& t : trials) (t.error ? with_error : without_error).push_back(t);
  if (!prefill(env, with_error)) return false;
  if (!flip_data_granule(env, 3, 2)) return false;
  for (Trial& t : with_error)
    if (!run_trial(env, t)) return false;
  if (!prefill(env, without_error)) return false;
  for (Trial& t : without_error)
    if (!run_trial(env, t)) return false;

  // A read ordered ahead of the write finds the error and refetches the line.
  // A write in the read's own cycle goes first, and it removes the error
  // without a refetch when it is a full line or needs ownership of an S line,
  // whose RdOwn brings the whole line again.
  std::map<std::tuple<int, unsigned, bool>, uint64_t> plain;
  for (const Trial& t : without_error) plain[{t.kind, t.gap, t.full}] = t.fills;
  for (const Trial& t : with_error) {
    if (t.gap == 0 && (t.full || t.kind == kHostS)) continue;
    uint64_t base = plain[{t.kind, t.gap, t.full}];
    env.chk.check(t.fills > base, "%s line 0x%llx, gap %u, %s write: %llu fills with the data error, %llu without", kind_names[t.kind],
                  (unsigned long long)t.line, t.gap, t.full ? "full" : "partial", (unsigned long long)t.fills,
                  (unsigned long long)base);
  }
  env.chk.info("%zu trials, %llu reads checked", trials.size(), (unsigned long long)env.model.reads_checked);
  return env.drain();
}

}  // namespace hdc
