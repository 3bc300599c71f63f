#pragma once

#include <cstdint>
#include <string>
#include <vector>

// Functions called by the RAM simulation models through DPI-C. A testbench
// does not call these.
extern "C" {
int hdc_ram_register(const char* path, int depth, int width);
int hdc_ram_flip_pending();
int hdc_ram_flip_take(int ram, int* row, int* bit_index);
unsigned int hdc_ram_random_word(int ram, int row, int word);
}

// Functions for testbenches, with C linkage so that a C testbench can use
// them as well.
extern "C" {
void hdc_ram_set_seed(uint64_t seed);
uint64_t hdc_ram_seed();
int hdc_ram_count();
const char* hdc_ram_path(int ram);
int hdc_ram_depth(int ram);
int hdc_ram_width(int ram);
int hdc_ram_find(const char* path_suffix);
int hdc_ram_flip_request(const char* path_suffix, int row, int bit_index);
uint64_t hdc_ram_flips_applied();
}

namespace hdc_ram {

struct RamInfo {
  std::string path;  // hierarchical name without a leading "TOP."
  int depth;
  int width;
};

std::vector<RamInfo> rams();

}  // namespace hdc_ram

// RAM HOOK API
//
// Every instance of hdc_ram_sp and hdc_ram_1r1w registers itself in its
// initial block with hdc_ram_register(), which returns the handle that the
// model passes to the other calls. The model then fills each row from
// hdc_ram_random_word(), one 32-bit word at a time from bit 0 up, and takes
// its read data register from row DEPTH. A word is a hash of the seed, the
// instance path, the row and the word number. The path is taken without a
// leading "TOP." so that simulators that name the root differently fill the
// same contents.
//
// Seed. hdc_ram_set_seed() must be called before the first evaluation of the
// design, because the contents are filled then. Without a call the seed is
// read from the environment variable HDC_RAM_SEED (decimal), and is 1 when
// that is not set.
//
// Bit flips. hdc_ram_flip_request(path_suffix, row, bit_index) queues the
// inversion of one stored bit. path_suffix must match the end of exactly one
// registered path, at a boundary of the hierarchy (the whole path or a part
// after a dot). The call returns 0 when the flip is queued, -1 when no RAM
// matches, -2 when several match and -3 when the row or bit is out of range.
// The RAM must have registered, so requests are made after the first
// evaluation. At each rising clock edge a model calls hdc_ram_flip_pending(),
// a global count of queued flips, and only when it is nonzero drains its own
// queue with hdc_ram_flip_take(). A flip lands after the read and the write of
// that edge, so a read in the same cycle still sees the old bit, and a write
// to the row in that cycle is followed by the flip. Flips of one RAM land in
// request order; two flips of one bit cancel.
//
// Listing. hdc_ram_count(), hdc_ram_path(), hdc_ram_depth(), hdc_ram_width()
// and hdc_ram::rams() list the registered RAMs in registration order.
// hdc_ram_find() returns the handle that a suffix selects, or the negative
// codes above. hdc_ram_flips_applied() counts the flips that have landed.

// READ WATCH
//
// A RAM model reports each row it reads with hdc_ram_row_read(), called at the
// rising edge that performs the read. A testbench sets a watch on one row of a
// RAM, or on every row with row -1, and polls hdc_ram_watch_hits() after each
// edge to learn the cycle the watched row was read. hdc_ram_reads_reported()
// counts every report, so a test can tell a quiet RAM from a model that does
// not report at all.
extern "C" {
void hdc_ram_row_read(int ram, int row);
int hdc_ram_watch(const char* path_suffix, int row);  // 0, or the negative codes of hdc_ram_flip_request
void hdc_ram_watch_clear();
uint64_t hdc_ram_watch_hits();
uint64_t hdc_ram_reads_reported();
}
