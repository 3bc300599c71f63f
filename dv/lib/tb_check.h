#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

// Failure counting shared by the library testbenches. A test prints at most
// a few failures of each kind and exits non-zero if any check failed.
class TbCheck {
 public:
  explicit TbCheck(const char* name) : name_(name) {}

  bool expect(bool condition, const char* format, ...) {
    checks_++;
    if (condition) return true;
    failures_++;
    if (failures_ <= 20) {
      std::va_list args;
      va_start(args, format);
      std::fprintf(stderr, "%s: FAIL: ", name_);
      std::vfprintf(stderr, format, args);
      std::fprintf(stderr, "\n");
      va_end(args);
    }
    return false;
  }

  int finish() const {
    std::printf("%s: %llu checks, %llu failures\n", name_,
                static_cast<unsigned long long>(checks_),
                static_cast<unsigned long long>(failures_));
    if (checks_ == 0) {
      std::printf("%s: FAIL: no checks ran\n", name_);
      return 1;
    }
    std::printf("%s: %s\n", name_, failures_ ? "FAIL" : "PASS");
    return failures_ ? 1 : 0;
  }

  uint64_t failures() const { return failures_; }

 private:
  const char* name_;
  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
};

inline uint64_t seed_from_args(int argc, char** argv, uint64_t fallback) {
  for (int i = 1; i < argc; i++) {
    if (std::sscanf(argv[i], "+seed=%llu", reinterpret_cast<unsigned long long*>(&fallback)) == 1) {
      break;
    }
  }
  return fallback;
}
