#ifndef PPU_UTIL_H
#define PPU_UTIL_H

#include <cstdint>
#include <vector>

namespace ppu {

// RANDOM NUMBERS
// splitmix64, so a seed gives the same draws on every host and compiler
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(next() % limit) : 0; }
  bool chance(uint32_t percent) { return below(100) < percent; }
};

// WORD VECTORS
// Bit i of a field sits at bit i % 32 of word i / 32, as in an SV packed vector.
inline void put_bits(uint32_t *words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit & 31);
    if ((value >> i) & 1) words[bit >> 5] |= m;
    else words[bit >> 5] &= ~m;
  }
}

inline uint64_t get_bits(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

inline void put_bytes(uint32_t *words, const uint8_t *bytes, int count) {
  for (int w = 0; w < (count + 3) / 4; w++) words[w] = 0;
  for (int b = 0; b < count; b++) words[b >> 2] |= static_cast<uint32_t>(bytes[b]) << (8 * (b & 3));
}

inline void get_bytes(const uint32_t *words, uint8_t *bytes, int count) {
  for (int b = 0; b < count; b++) bytes[b] = static_cast<uint8_t>(words[b >> 2] >> (8 * (b & 3)));
}

// ONES' COMPLEMENT
// fold(T) is 0 only for T == 0, so it never depends on the order of addition.
inline uint16_t fold(uint64_t total) {
  if (total == 0) return 0;
  return static_cast<uint16_t>(((total - 1) % 65535) + 1);
}

inline uint16_t inv16(uint32_t x) { return static_cast<uint16_t>(~x & 0xFFFF); }

inline uint16_t swap16(uint16_t x) { return static_cast<uint16_t>((x >> 8) | (x << 8)); }

// Integer sum of the 16-bit words of bytes [first, last), taken from first,
// with a lone last byte as the upper half of a word.
inline uint64_t word_sum(const uint8_t *bytes, int first, int last) {
  uint64_t total = 0;
  for (int p = first; p < last; p += 2) {
    uint32_t hi = bytes[p];
    uint32_t lo = (p + 1 < last) ? bytes[p + 1] : 0;
    total += (hi << 8) | lo;
  }
  return total;
}

}  // namespace ppu

#endif
