#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace eu {

// TIME BASE
constexpr int kLanes = 4;
constexpr int kD0Samples = 48;
constexpr int kFracBits = 6;

// CIR WIDTHS
constexpr int kSampleMax = 127;
constexpr int kAccBits = 20;
constexpr int kTapBits = 28;
constexpr int kCirTapsMax = 1024;
constexpr int kAccSymsMax = 4128;
constexpr int kPcirLanes = 32;

struct Cplx {
  int64_t i = 0;
  int64_t q = 0;
  bool operator==(const Cplx &other) const { return i == other.i && q == other.q; }
  bool operator!=(const Cplx &other) const { return !(*this == other); }
};

inline int64_t sat_max(int bits) { return (int64_t(1) << (bits - 1)) - 1; }
inline int64_t sat_min(int bits) { return -(int64_t(1) << (bits - 1)); }

// Saturate to a signed width, flagging any clip.
inline int64_t saturate(int64_t value, int bits, bool &clipped) {
  if (value > sat_max(bits)) {
    clipped = true;
    return sat_max(bits);
  }
  if (value < sat_min(bits)) {
    clipped = true;
    return sat_min(bits);
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int bits) {
  uint64_t mask = (bits >= 64) ? ~uint64_t(0) : ((uint64_t(1) << bits) - 1);
  value &= mask;
  if (bits < 64 && (value >> (bits - 1)) & 1) return int64_t(value | ~mask);
  return int64_t(value);
}

// Ternary elements: 01 is +1, 11 is -1, 00 and 10 read as 0.
inline int trit_value(unsigned bits) {
  bits &= 3;
  return bits == 1 ? 1 : bits == 3 ? -1 : 0;
}
inline unsigned trit_bits(int value) { return value > 0 ? 1u : value < 0 ? 3u : 0u; }

// Exact squared magnitude of a tap.
inline unsigned __int128 power(const Cplx &tap) {
  __int128 i = tap.i;
  __int128 q = tap.q;
  return (unsigned __int128)(i * i + q * q);
}

// TEST CODES
// Binary m-sequence of length 2^order - 1 mapped to +1/-1.
std::vector<int> m_sequence(int order);

// Code of any length: an m-sequence trimmed or padded with random signs.
std::vector<int> test_code(int length, std::mt19937_64 &rng);

}  // namespace eu
