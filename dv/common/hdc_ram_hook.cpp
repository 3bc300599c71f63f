#include "hdc_ram_hook.h"

#include <cstdlib>
#include <cstring>
#include <deque>

namespace {

struct Flip {
  int row;
  int bit_index;
};

struct Ram {
  hdc_ram::RamInfo info;
  uint64_t path_hash;
  std::deque<Flip> flips;
};

struct HookState {
  bool seed_set = false;
  uint64_t seed = 1;
  std::vector<Ram> rams;
  int pending = 0;
  uint64_t applied = 0;
};

HookState& state() {
  static HookState hook;
  return hook;
}

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

uint64_t hash_text(const std::string& text) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char c : text) {
    hash ^= c;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

std::string normal_path(const char* path) {
  std::string text = path ? path : "";
  if (text.compare(0, 4, "TOP.") == 0) text.erase(0, 4);
  return text;
}

void settle_seed() {
  HookState& hook = state();
  if (hook.seed_set) return;
  hook.seed_set = true;
  if (const char* text = std::getenv("HDC_RAM_SEED")) {
    hook.seed = std::strtoull(text, nullptr, 10);
  }
}

bool suffix_matches(const std::string& path, const std::string& suffix) {
  if (suffix.empty() || suffix.size() > path.size()) return false;
  size_t start = path.size() - suffix.size();
  if (path.compare(start, suffix.size(), suffix) != 0) return false;
  return start == 0 || path[start - 1] == '.';
}

bool valid(int ram) { return ram >= 0 && ram < static_cast<int>(state().rams.size()); }

}  // namespace

// MODEL SIDE
int hdc_ram_register(const char* path, int depth, int width) {
  settle_seed();
  Ram ram;
  ram.info = {normal_path(path), depth, width};
  ram.path_hash = hash_text(ram.info.path);
  state().rams.push_back(ram);
  return static_cast<int>(state().rams.size()) - 1;
}

int hdc_ram_flip_pending() { return state().pending; }

int hdc_ram_flip_take(int ram, int* row, int* bit_index) {
  if (!valid(ram)) return 0;
  std::deque<Flip>& flips = state().rams[ram].flips;
  if (flips.empty()) return 0;
  *row = flips.front().row;
  *bit_index = flips.front().bit_index;
  flips.pop_front();
  state().pending--;
  state().applied++;
  return 1;
}

unsigned int hdc_ram_random_word(int ram, int row, int word) {
  if (!valid(ram)) return 0;
  uint64_t value = mix(state().seed ^ state().rams[ram].path_hash);
  value = mix(value ^ static_cast<uint32_t>(row));
  value = mix(value ^ static_cast<uint32_t>(word));
  return static_cast<unsigned int>(value);
}

// TESTBENCH SIDE
void hdc_ram_set_seed(uint64_t seed) {
  state().seed_set = true;
  state().seed = seed;
}

uint64_t hdc_ram_seed() {
  settle_seed();
  return state().seed;
}

int hdc_ram_count() { return static_cast<int>(state().rams.size()); }

const char* hdc_ram_path(int ram) { return valid(ram) ? state().rams[ram].info.path.c_str() : ""; }

int hdc_ram_depth(int ram) { return valid(ram) ? state().rams[ram].info.depth : 0; }

int hdc_ram_width(int ram) { return valid(ram) ? state().rams[ram].info.width : 0; }

int hdc_ram_find(const char* path_suffix) {
  std::string suffix = path_suffix ? path_suffix : "";
  int found = -1;
  for (int ram = 0; ram < hdc_ram_count(); ram++) {
    if (suffix_matches(state().rams[ram].info.path, suffix)) {
      if (found >= 0) return -2;
      found = ram;
    }
  }
  return found;
}

int hdc_ram_flip_request(const char* path_suffix, int row, int bit_index) {
  int ram = hdc_ram_find(path_suffix);
  if (ram < 0) return ram;
  const hdc_ram::RamInfo& info = state().rams[ram].info;
  if (row < 0 || row >= info.depth || bit_index < 0 || bit_index >= info.width) return -3;
  state().rams[ram].flips.push_back({row, bit_index});
  state().pending++;
  return 0;
}

uint64_t hdc_ram_flips_applied() { return state().applied; }

std::vector<hdc_ram::RamInfo> hdc_ram::rams() {
  std::vector<RamInfo> list;
  for (const Ram& ram : state().rams) list.push_back(ram.info);
  return list;
}

// READ WATCH

namespace {

struct Watch {
  int ram;
  int row;  // -1 for every row
};

struct WatchState {
  std::vector<Watch> watches;
  uint64_t hits = 0;
  uint64_t reported = 0;
};

WatchState& watch_state() {
  static WatchState watch;
  return watch;
}

}  // namespace

void hdc_ram_row_read(int ram, int row) {
  WatchState& w = watch_state();
  w.reported++;
  for (const Watch& watch : w.watches)
    if (watch.ram == ram && (watch.row < 0 || watch.row == row)) {
      w.hits++;
      return;
    }
}

int hdc_ram_watch(const char* path_suffix, int row) {
  int ram = hdc_ram_find(path_suffix);
  if (ram < 0) return ram;
  if (row >= hdc_ram_depth(ram)) return -3;
  watch_state().watches.push_back({ram, row});
  return 0;
}

void hdc_ram_watch_clear() {
  watch_state().watches.clear();
  watch_state().hits = 0;
}

uint64_t hdc_ram_watch_hits() { return watch_state().hits; }

uint64_t hdc_ram_reads_reported() { return watch_state().reported; }
