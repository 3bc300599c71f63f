#include <cstdio>
#include <string>
#include <vector>

#include "bank_env.h"

using namespace bank_tb;

namespace {

std::vector<unsigned> host_requests(const Env& env, uint64_t line, size_t from) {
  std::vector<unsigned> ops;
  for (size_t i = from; i < env.d2h_log.size(); i++)
    if (env.d2h_log[i].second == line) ops.push_back(env.d2h_log[i].first);
  return ops;
}

std::string op_names(const std::vector<unsigned>& ops) {
  std::string names;
  for (unsigned op : ops) names += std::string(names.empty() ? "" : ", ") + d2h_name(op);
  return names.empty() ? "none" : names;
}

}  // namespace

// TWO READS OF A MISSING HOST LINE, ONE OF THEM NO-ALLOCATE
// A read of a missing host memory line sends its request, and a second read of
// the line, allocating or not, follows 1 to 30 cycles later while the GO and
// data are held back. The model decides whether the second read takes the
// first one's data. Where it does not, the second read must wait for the first
// to complete and send its own request, and an allocating read must then leave
// the line installed, so a third read hits.
bool test_order_curr_alloc(Env& env) {
  start(env);
  env.knobs.go_min = env.knobs.go_max = 60;
  env.knobs.data_min = env.knobs.data_max = 60;
  const unsigned sets = env.geo_.sets(), ports = env.geo_.ports;
  unsigned runs = 0, joined = 0;

  for (bool first_alloc : {false, true}) {
    for (bool second_alloc : {true, false}) {
      for (unsigned gap : {1u, 4u, 13u, 30u}) {
        uint64_t line = env.host_line(unsigned((7 * runs + 3) % sets), 8000 + runs);
        runs++;
        size_t mark = env.d2h_log.size();
        Op& first = env.read(line, 0, first_alloc);
        if (!env.run_until([&] { return !host_requests(env, line, mark).empty(); }, 2000,
                           "the first read's host request"))
          return finish(env);
        unsigned first_op = host_requests(env, line, mark).front();
        Op& second = env.read(line, 1 % ports, second_alloc, env.now() + gap);
        if (!env.drain(kDrain)) return finish(env);

        // Requests and install the model expects
        bool joins = BankModel::read_joins(second_alloc, first_op);
        std::vector<unsigned> want = {unsigned(first_alloc ? kRdShared : kRdCurr)};
        bool installed = first_alloc;
        if (!joins && !installed) {
          want.push_back(second_alloc ? kRdShared : kRdCurr);
          installed = second_alloc;
        }
        joined += joins ? 1 : 0;

        const char* first_kind = first_alloc ? "allocating" : "no-allocate";
        const char* second_kind = second_alloc ? "allocating" : "no-allocate";
        std::vector<unsigned> seen = host_requests(env, line, mark);
        env.chk.check(seen == want, "%s read then %s read %u cycles after its %s: host requests %s, expected %s",
                      first_kind, second_kind, gap, d2h_name(first_op), op_names(seen).c_str(),
                      op_names(want).c_str());
        env.chk.check(first.done && second.done, "%s read then %s read, gap %u: a read did not complete", first_kind,
                      second_kind, gap);
        if (!joins)
          env.chk.check(second.done_cycle > first.done_cycle,
                        "%s read then %s read, gap %u: the second read completed in cycle %llu, before the first in "
                        "cycle %llu",
                        first_kind, second_kind, gap, (unsigned long long)second.done_cycle,
                        (unsigned long long)first.done_cycle);
        env.chk.check((env.model->state(line) != kStateI) == installed,
                      "%s read then %s read, gap %u: line state %s, expected %s", first_kind, second_kind, gap,
                      state_name(env.model->state(line)), installed ? "installed" : "not installed");

        // A third read hits an installed line and misses otherwise
        size_t before = host_requests(env, line, mark).size();
        env.read(line, 2 % ports);
        if (!env.drain(kDrain)) return finish(env);
        size_t extra = host_requests(env, line, mark).size() - before;
        env.chk.check(extra == (installed ? 0u : 1u), "%s read then %s read, gap %u: a third read sent %zu requests",
                      first_kind, second_kind, gap, extra);
      }
    }
  }
  env.chk.info("%u pairs of reads, %u of them merged", runs, joined);
  return finish(env);
}
