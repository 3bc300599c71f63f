#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>

#include "Vtb_flow.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kQueues = 5;  // four FIFOs and the skid buffer
constexpr int kSkid = 4;
constexpr int kCapacity[kQueues] = {1, 2, 3, 4, 2};
constexpr int kArbN = 5;

// Port of one queue: a producer that holds valid and data until accepted,
// and the items in flight in arrival order.
struct QueueBench {
  std::deque<uint16_t> inside;
  uint16_t next = 0;
  bool holding = false;
  uint64_t pushed = 0;
  uint64_t popped = 0;
};

class Bench {
 public:
  Bench(Vtb_flow& dut, TbCheck& check, uint64_t seed) : dut_(dut), check_(check), random_(seed) {}

  void reset_all() {
    dut_.rst_ni = 0;
    dut_.sync_rst_ni = 0;
    dut_.clk_i = 0;
    dut_.in_valid_i = 0;
    dut_.out_ready_i = 0;
    dut_.req_i = 0;
    dut_.advance_i = 0;
    dut_.eval();
    for (int i = 0; i < 3; i++) edge();
    dut_.rst_ni = 1;
    dut_.sync_rst_ni = 1;
    dut_.eval();
    for (QueueBench& queue : queues_) {
      queue.inside.clear();
      queue.holding = false;
    }
    pointer_ = 0;
  }

  void edge() {
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 1;
    dut_.eval();
    dut_.contextp()->timeInc(5);
    dut_.clk_i = 0;
    dut_.eval();
    cycles_++;
  }

  // One cycle of queue traffic at the given valid and ready rates.
  void queue_cycle(double valid_rate, double ready_rate) {
    std::bernoulli_distribution valid_draw(valid_rate);
    std::bernoulli_distribution ready_draw(ready_rate);
    uint32_t valid = 0, ready = 0;
    for (int q = 0; q < kQueues; q++) {
      QueueBench& queue = queues_[q];
      if (!queue.holding && valid_draw(random_)) queue.holding = true;
      if (queue.holding) valid |= 1u << q;
      if (ready_draw(random_)) ready |= 1u << q;
      dut_.in_data_i[q / 2] &= ~(0xffffu << (16 * (q % 2)));
      dut_.in_data_i[q / 2] |= uint32_t{queue.next} << (16 * (q % 2));
    }
    dut_.in_valid_i = valid;
    dut_.out_ready_i = ready;
    dut_.eval();

    for (int q = 0; q < kQueues; q++) {
      QueueBench& queue = queues_[q];
      int items = static_cast<int>(queue.inside.size());
      bool in_ready = dut_.in_ready_o >> q & 1;
      bool out_valid = dut_.out_valid_o >> q & 1;
      uint16_t out_data = static_cast<uint16_t>(dut_.out_data_o[q / 2] >> (16 * (q % 2)));
      check_.expect(in_ready == (items < kCapacity[q]), "queue %d: in_ready %d with %d items", q,
                    in_ready, items);
      check_.expect(out_valid == (items > 0), "queue %d: out_valid %d with %d items", q, out_valid,
                    items);
      if (q != kSkid) {
        unsigned count = (dut_.count_o >> (3 * q)) & 7;
        check_.expect(count == unsigned(items), "queue %d: count %u with %d items", q, count, items);
      }
      if (out_valid && items > 0) {
        check_.expect(out_data == queue.inside.front(), "queue %d: out %#x, expected %#x", q,
                      out_data, queue.inside.front());
      }
      if (out_valid && (ready >> q & 1) && items > 0) {
        queue.inside.pop_front();
        queue.popped++;
        transfers_[q]++;
      }
      if ((valid >> q & 1) && in_ready) {
        queue.inside.push_back(queue.next++);
        queue.holding = false;
        queue.pushed++;
      }
    }
    edge();
  }

  // ARBITER
  // Reference: the grant is the first requester at or after the pointer, in
  // cyclic order; a used grant moves the pointer just past it.
  void arb_cycle(double request_rate, double advance_rate) {
    std::bernoulli_distribution request_draw(request_rate);
    std::bernoulli_distribution advance_draw(advance_rate);
    uint32_t req = 0;
    for (int i = 0; i < kArbN; i++) req |= request_draw(random_) ? 1u << i : 0;
    dut_.req_i = req;
    dut_.advance_i = 0;
    dut_.eval();
    int winner = -1;
    for (int k = 0; k < kArbN && winner < 0; k++) {
      int i = (pointer_ + k) % kArbN;
      if (req >> i & 1) winner = i;
    }
    uint32_t expected = winner < 0 ? 0 : 1u << winner;
    check_.expect(dut_.gnt_o == expected, "arbiter: req %#x pointer %d, grant %#x, expected %#x",
                  req, pointer_, dut_.gnt_o, expected);
    bool advance = winner >= 0 && advance_draw(random_);
    dut_.advance_i = advance;
    dut_.eval();
    if (advance) {
      pointer_ = (winner + 1) % kArbN;
      grants_[winner]++;
    }
    edge();
  }

  // RESET SYNCHRONIZER
  void sync_reset_check(int hold_cycles) {
    dut_.sync_rst_ni = 0;
    dut_.eval();
    check_.expect(dut_.sync_rst_no == 0, "synchronized reset not asserted at once");
    for (int i = 0; i < hold_cycles; i++) {
      edge();
      check_.expect(dut_.sync_rst_no == 0, "synchronized reset released during reset");
    }
    dut_.sync_rst_ni = 1;
    dut_.eval();
    int edges = 0;
    while (!dut_.sync_rst_no && edges < 5) {
      check_.expect(dut_.sync_rst_no == 0, "released before an edge");
      edge();
      edges++;
    }
    check_.expect(edges == 2, "synchronized reset released after %d edges, expected 2", edges);
  }

  void mid_traffic_reset() {
    dut_.rst_ni = 0;
    dut_.eval();
    for (int q = 0; q < kQueues; q++) {
      check_.expect(!(dut_.out_valid_o >> q & 1), "queue %d: out_valid during reset", q);
    }
    check_.expect(dut_.count_o == 0, "counts not cleared by reset");
    edge();
    dut_.rst_ni = 1;
    dut_.eval();
    for (QueueBench& queue : queues_) queue.inside.clear();
    pointer_ = 0;
  }

  uint64_t transfers(int q) const { return transfers_[q]; }
  void clear_transfers() {
    for (uint64_t& t : transfers_) t = 0;
  }
  const QueueBench& queue(int q) const { return queues_[q]; }
  uint64_t grants(int i) const { return grants_[i]; }

 private:
  Vtb_flow& dut_;
  TbCheck& check_;
  std::mt19937_64 random_;
  QueueBench queues_[kQueues];
  uint64_t transfers_[kQueues] = {};
  uint64_t grants_[kArbN] = {};
  int pointer_ = 0;
  uint64_t cycles_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_flow>(context.get());
  TbCheck check("lib_flow");
  Bench bench(*dut, check, seed_from_args(argc, argv, 1));
  bench.reset_all();

  // RANDOM TRAFFIC
  const double rates[][2] = {{0.5, 0.5}, {0.9, 0.3}, {0.3, 0.9}, {1.0, 0.7}, {0.7, 1.0}};
  for (int round = 0; round < 20; round++) {
    for (const auto& rate : rates) {
      for (int i = 0; i < 500; i++) bench.queue_cycle(rate[0], rate[1]);
    }
    if (round % 5 == 4) bench.mid_traffic_reset();
  }

  // THROUGHPUT
  // Both sides always ready: every queue but the single-entry FIFO moves one
  // item a cycle once the first item is in.
  for (int i = 0; i < 20; i++) bench.queue_cycle(0.0, 1.0);
  bench.clear_transfers();
  const int kStream = 1000;
  for (int i = 0; i < kStream; i++) bench.queue_cycle(1.0, 1.0);
  for (int q = 0; q < kQueues; q++) {
    uint64_t least = kCapacity[q] >= 2 ? kStream - 1 : kStream / 2 - 1;
    std::printf("queue %d: %llu transfers in %d cycles\n", q,
                (unsigned long long)bench.transfers(q), kStream);
    check.expect(bench.transfers(q) >= least, "queue %d moved %llu items in %d cycles", q,
                 (unsigned long long)bench.transfers(q), kStream);
  }
  for (int q = 0; q < kQueues; q++) {
    check.expect(bench.queue(q).pushed > 10000, "queue %d saw only %llu items", q,
                 (unsigned long long)bench.queue(q).pushed);
  }

  // ARBITER
  for (int i = 0; i < 20000; i++) bench.arb_cycle(0.4, 0.6);
  for (int i = 0; i < 5000; i++) bench.arb_cycle(1.0, 1.0);
  bench.mid_traffic_reset();
  for (int i = 0; i < 5000; i++) bench.arb_cycle(0.7, 0.3);
  for (int i = 0; i < kArbN; i++) {
    check.expect(bench.grants(i) > 1000, "requester %d granted %llu times", i,
                 (unsigned long long)bench.grants(i));
  }

  // RESET SYNCHRONIZER
  for (int hold = 0; hold < 4; hold++) bench.sync_reset_check(hold);

  dut->final();
  return check.finish();
}
