#include "hdc_check.h"

#include <cstdio>

#include "hdc_types.h"

namespace hdc {

static std::string format(const char* fmt, va_list args) {
  char buffer[2048];
  vsnprintf(buffer, sizeof buffer, fmt, args);
  return buffer;
}

void Checker::error(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  last = format(fmt, args);
  va_end(args);
  errors++;
  if (!quiet) printf("ERROR  %10llu  %s\n", (unsigned long long)cycle, last.c_str());
}

void Checker::info(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string text = format(fmt, args);
  va_end(args);
  if (!quiet) printf("INFO   %10llu  %s\n", (unsigned long long)cycle, text.c_str());
}

void Checker::debug(const char* fmt, ...) {
  if (!verbose) return;
  va_list args;
  va_start(args, fmt);
  std::string text = format(fmt, args);
  va_end(args);
  printf("DEBUG  %10llu  %s\n", (unsigned long long)cycle, text.c_str());
}

bool Checker::check(bool cond, const char* fmt, ...) {
  if (cond) return true;
  va_list args;
  va_start(args, fmt);
  last = format(fmt, args);
  va_end(args);
  errors++;
  if (!quiet) printf("ERROR  %10llu  %s\n", (unsigned long long)cycle, last.c_str());
  return false;
}

std::string hex(const Line& line) {
  char buffer[8 * 17 + 1];
  for (int i = 7; i >= 0; i--) snprintf(buffer + (7 - i) * 16, 17, "%016llx", (unsigned long long)line.w[i]);
  return buffer;
}

}  // namespace hdc
