#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

namespace {

bool written = false;

// HDC_COV_FILE names a folder, and every run writes a file of its own there,
// because some tests run their model several times.
void write_counts() {
  if (written) return;
  written = true;
  const char* folder = std::getenv("HDC_COV_FILE");
  std::string path = folder ? std::string(folder) + "/" + std::to_string(getpid()) + ".dat" : "coverage.dat";
  Verilated::threadContextp()->coveragep()->write(path);
}

void write_on_exit(void*) { write_counts(); }

}  // namespace

extern "C" void hdc_cov_start() { Verilated::addExitCb(write_on_exit, nullptr); }

extern "C" void hdc_cov_write() { write_counts(); }
