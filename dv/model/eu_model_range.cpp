#include "eu_model_range.h"

namespace eu {

namespace {

using int128 = __int128;

constexpr uint64_t kIntervalMask = (uint64_t(1) << 40) - 1;
constexpr int128 kTofMax = (int128(1) << 31) - 1;
constexpr int128 kTofMin = -(int128(1) << 31);
constexpr int128 kPpmScale = 1000000;
constexpr int kOffsetFracBits = 16;

struct Rounded {
  int32_t value;
  bool overflow;
};

// num/den in time units, given in 2^-6 units, rounded half away from zero and
// saturated to the 32-bit word
Rounded tof_word(int128 num, int128 den) {
  const bool negative = num < 0;
  const int128 magnitude = negative ? -num : num;
  int128 quotient = (magnitude * 128 + den) / (2 * den);
  if (negative) quotient = -quotient;
  if (quotient > kTofMax) return {int32_t(kTofMax), true};
  if (quotient < kTofMin) return {int32_t(kTofMin), true};
  return {int32_t(quotient), false};
}

}  // namespace

RangeResponse range_model(const RangeRequest& request) {
  RangeResponse response;
  const int128 ra = request.ra & kIntervalMask;
  const int128 rb = request.rb & kIntervalMask;
  const int128 da = request.da & kIntervalMask;
  const int128 db = request.db & kIntervalMask;
  const int128 r = request.r & kIntervalMask;
  const int128 d = request.d & kIntervalMask;

  if (request.want_ds) {
    const int128 den = ra + rb + da + db;
    if (den == 0) {
      response.ds_zero = true;
    } else {
      const Rounded tof = tof_word(ra * rb - da * db, den);
      response.ds_valid = true;
      response.ds_tof = tof.value;
      response.ds_overflow = tof.overflow;
    }
  }

  // ToF = (R - D (1 + eps)) / 2 with eps = -offset 2^-16 10^-6, scaled by
  // 2^16 10^6 to stay in integers
  if (request.want_ss) {
    const int128 scale = kPpmScale << kOffsetFracBits;
    const int128 num = (r - d) * scale + d * int128(request.clock_offset);
    const Rounded tof = tof_word(num, 2 * scale);
    response.ss_valid = true;
    response.ss_tof = tof.value;
    response.ss_overflow = tof.overflow;
  }
  return response;
}

}  // namespace eu
