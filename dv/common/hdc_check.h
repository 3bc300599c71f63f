#pragma once

#include <cstdarg>
#include <cstdint>
#include <string>

namespace hdc {

// Error count and log shared by every model of one run. After max_errors
// the run stops at the next cycle, because later errors follow from the first.
class Checker {
 public:
  uint64_t cycle = 0;
  unsigned errors = 0;
  unsigned max_errors = 20;
  bool verbose = false;
  bool quiet = false;  // self-tests that expect an error

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void debug(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool cond, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  bool stop() const { return errors >= max_errors; }
  std::string last;  // text of the latest error
};

}  // namespace hdc
