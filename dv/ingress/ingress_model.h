#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "hdc_axi.h"
#include "hdc_check.h"
#include "hdc_types.h"

namespace hdc {

// One line operation of a burst: a run of consecutive beats in one line
struct LineOp {
  uint64_t line = 0;
  unsigned first_beat = 0;
  unsigned beats = 0;
  LineMask mask = 0;  // bytes written, writes only
  Line data;
  bool poison = false;
};

std::vector<LineOp> split_burst(const AxiTxn& txn, unsigned bus_bytes);

// Contents of one line as a sequence of versions, one per write line operation
struct LineVersion {
  Line data;
  bool poison = false;
};

// Write line operation still owed to a bank
struct WriteExpect {
  LineMask mask = 0;
  Line data;
  bool poison = false;
  uint64_t burst = 0;  // serial of the AW burst
};

// AXI memory model of the ports. Each port works in an address region of its
// own, so the order of line operations on one line is fixed by one port.
class IngressModel {
 public:
  IngressModel(Checker& chk, unsigned ports, unsigned bus_bytes);

  static Line initial_line(uint64_t line);

  // Address handshakes and completions seen at the AXI ports
  void on_addr(const AxiTxnPtr& txn);
  void on_done(const AxiTxnPtr& txn, bool contain);

  // Line operations seen at the banks
  void bank_read(unsigned port, uint64_t line, bool alloc);
  void bank_write(unsigned port, uint64_t line, bool partial, LineMask mask, const Line& data, bool poison);
  void bank_write_done(unsigned port, uint64_t line);

  // After a reset the bank contents are taken as they stand
  void restart(const std::map<uint64_t, std::pair<Line, bool>>& image);

  // Final contents of every line written, for the end-of-run check
  std::map<uint64_t, LineVersion> final_lines() const;
  bool quiet() const;
  void report_leftovers();

  uint64_t reads_checked = 0, writes_checked = 0, beats_checked = 0, poisoned_reads = 0;

 private:
  struct ReadExpect {
    bool alloc;
    unsigned count;
  };
  struct BurstState {
    unsigned ops = 0;
    unsigned done = 0;
  };

  std::vector<LineVersion>& versions(uint64_t line);

  Checker& chk_;
  unsigned ports_;
  unsigned bus_bytes_;
  std::map<uint64_t, std::vector<LineVersion>> lines_;
  std::vector<std::map<std::pair<uint64_t, bool>, unsigned>> reads_;  // per port
  std::vector<std::map<uint64_t, std::deque<WriteExpect>>> writes_;  // per port, per line
  std::vector<std::map<uint64_t, std::deque<uint64_t>>> write_bursts_;  // burst of each issued write, per line
  std::map<uint64_t, BurstState> bursts_;
  std::map<uint64_t, std::vector<size_t>> read_floor_;  // version each line operation of a read must return
};

}  // namespace hdc
