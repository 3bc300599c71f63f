#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <type_traits>

namespace hdc {

// LINE GEOMETRY
constexpr unsigned kLineBytes = 64;
constexpr unsigned kLineWords = 8;
constexpr unsigned kLineShift = 6;
constexpr unsigned kPageShift = 12;
constexpr uint64_t kAddrMask = (uint64_t(1) << 48) - 1;

inline uint64_t line_of(uint64_t addr) { return addr >> kLineShift; }
inline uint64_t page_of(uint64_t addr) { return addr >> kPageShift; }

struct Line {
  std::array<uint64_t, kLineWords> w{};

  uint8_t byte(unsigned i) const { return uint8_t(w[i / 8] >> (8 * (i % 8))); }
  void set_byte(unsigned i, uint8_t v) {
    uint64_t& word = w[i / 8];
    word &= ~(uint64_t(0xff) << (8 * (i % 8)));
    word |= uint64_t(v) << (8 * (i % 8));
  }
  bool operator==(const Line& o) const { return w == o.w; }
  bool operator!=(const Line& o) const { return w != o.w; }
};

// Byte mask of a line, bit i covers byte i
using LineMask = uint64_t;
constexpr LineMask kFullMask = ~LineMask(0);

// A line of a memory image with its poison bit
struct MemLine {
  Line data;
  bool poison = false;
};

inline void merge(Line& dst, const Line& src, LineMask mask) {
  for (unsigned i = 0; i < kLineBytes; i++)
    if ((mask >> i) & 1) dst.set_byte(i, src.byte(i));
}

std::string hex(const Line& line);

// RANDOM SOURCE
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void seed(uint64_t s) { gen_.seed(s); }
  uint64_t next() { return gen_(); }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return p > 0 && (p >= 1 || double(next() >> 11) * 0x1.0p-53 < p); }
  Line line() {
    Line l;
    for (auto& word : l.w) word = next();
    return l;
  }

 private:
  std::mt19937_64 gen_;
};

// VERILATOR SIGNAL ACCESS
// Scalars up to 64 bits are integers and wider buses are arrays of 32-bit words.
template <typename T>
uint64_t sig_get(const T& sig, unsigned lsb, unsigned width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
  if constexpr (std::is_integral_v<T>) {
    return lsb >= 64 ? 0 : (uint64_t(sig) >> lsb) & mask;
  } else {
    uint64_t v = 0;
    for (unsigned i = 0; i < width; i += 32) {
      unsigned bit = lsb + i;
      uint64_t chunk = uint64_t(sig[bit / 32]) >> (bit % 32);
      if (bit % 32 && bit / 32 + 1 < sizeof(T) / 4) chunk |= uint64_t(sig[bit / 32 + 1]) << (32 - bit % 32);
      v |= (chunk & 0xffffffffull) << i;
    }
    return v & mask;
  }
}

template <typename T>
void sig_set(T& sig, unsigned lsb, unsigned width, uint64_t v) {
  if constexpr (std::is_integral_v<T>) {
    using U = std::make_unsigned_t<T>;
    U mask = U(width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
    sig = T((U(sig) & ~U(mask << lsb)) | (U(v & mask) << lsb));
  } else {
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      uint32_t b = uint32_t(1) << (bit % 32);
      if ((v >> i) & 1)
        sig[bit / 32] |= b;
      else
        sig[bit / 32] &= ~b;
    }
  }
}

// Whole 64-bit words of a wide bus; lsb must be a multiple of 64
template <typename T>
void sig_get_words(const T& sig, unsigned lsb, unsigned words, uint64_t* out) {
  for (unsigned i = 0; i < words; i++) {
    if constexpr (std::is_integral_v<T>)
      out[i] = uint64_t(sig);
    else
      out[i] = uint64_t(sig[lsb / 32 + 2 * i]) | (uint64_t(sig[lsb / 32 + 2 * i + 1]) << 32);
  }
}

template <typename T>
void sig_set_words(T& sig, unsigned lsb, unsigned words, const uint64_t* in) {
  for (unsigned i = 0; i < words; i++) {
    if constexpr (std::is_integral_v<T>) {
      sig = T(in[i]);
    } else {
      sig[lsb / 32 + 2 * i] = uint32_t(in[i]);
      sig[lsb / 32 + 2 * i + 1] = uint32_t(in[i] >> 32);
    }
  }
}

template <typename T>
constexpr unsigned sig_bits() {
  return unsigned(sizeof(std::remove_reference_t<T>) * 8);
}

}  // namespace hdc
