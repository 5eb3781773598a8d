#include "eu_model_loop_fit.h"

#include <algorithm>
#include <climits>
#include <cmath>

namespace eu {

namespace {

constexpr double kResultScale = 4194304.0;  // 2^22, 2^-16 turn per cycle to 2^-40 turn per sample
constexpr int64_t kResultMax = (int64_t(1) << 39) - 1;
constexpr int64_t kResultMin = -(int64_t(1) << 39);
constexpr int kZeroExp = -256;
constexpr int kQuotientShift = 10;  // 2^32 of the quotient against 2^22 of the result

using Wide = unsigned __int128;

int bit_length(Wide x) {
  int bits = 0;
  while (x) {
    x >>= 1;
    ++bits;
  }
  return bits;
}

// 32-bit mantissa, truncated, and its exponent
struct Float {
  uint64_t mantissa = 0;
  int exp = kZeroExp;
};

Float to_float(Wide x) {
  Float f;
  if (x == 0) return f;
  const int bits = bit_length(x);
  f.exp = bits - 32;
  f.mantissa = uint64_t(bits > 32 ? x >> (bits - 32) : x << (32 - bits));
  return f;
}

Wide magnitude(__int128 x) { return x < 0 ? Wide(-x) : Wide(x); }

Wide shift_down(Wide x, int shift) { return shift >= 128 ? 0 : x >> shift; }

}  // namespace

void LoopFitModel::clear() {
  sums_ = {};
  trace_ = {};
  result_valid_ = false;
  result_ = 0;
  sat_ = false;
  full_drop_ = false;
}

bool LoopFitModel::add(int part, uint32_t time, int64_t phase, uint32_t weight, int32_t error) {
  full_drop_ = false;
  if (weight == 0) return false;
  FitSums& s = sums_[size_t(part)];
  if (s.count >= kCountMax) {
    full_drop_ = true;
    return false;
  }
  const __int128 w = weight;
  const __int128 t = time;
  ++s.count;
  s.weight += w;
  s.time += w * t;
  s.square += w * t * t;
  s.phase += w * phase;
  s.product += w * t * phase;
  s.residual += w * __int128(error) * error;
  return true;
}

void LoopFitModel::solve() {
  trace_ = {};
  result_valid_ = false;
  result_ = 0;
  sat_ = false;

  // CROSS SUMS
  int parts = 0;
  for (size_t k = 0; k < kParts; ++k) {
    const FitSums& s = sums_[k];
    trace_.cross[k] = s.weight * s.product - s.time * s.phase;
    trace_.spread[k] = s.weight * s.square - s.time * s.time;
    trace_.noise[k] = std::max(s.residual, __int128(s.count)) * s.weight;
    trace_.used[k] = s.count >= kMinCount && trace_.spread[k] > 0;
    parts += trace_.used[k];
  }
  if (parts == 0) return;

  // PART FACTORS
  for (size_t k = 0; k < kParts; ++k)
    trace_.factor[k] = parts == 2 ? __int128(sums_[k].count) * trace_.noise[1 - k] : 1;

  // TERMS
  std::array<uint64_t, 2> alpha{}, beta{};
  std::array<int, 2> x{}, y{};
  std::array<bool, 2> negative{};
  int top_x = INT32_MIN, top_y = INT32_MIN;
  for (size_t k = 0; k < kParts; ++k) {
    if (!trace_.used[k]) continue;
    const Float cross = to_float(magnitude(trace_.cross[k]));
    const Float spread = to_float(Wide(trace_.spread[k]));
    const Float factor = to_float(Wide(trace_.factor[k]));
    negative[k] = trace_.cross[k] < 0;
    alpha[k] = cross.mantissa * factor.mantissa;
    x[k] = cross.exp + factor.exp;
    beta[k] = spread.mantissa * factor.mantissa;
    y[k] = spread.exp + factor.exp;
    top_x = std::max(top_x, x[k]);
    top_y = std::max(top_y, y[k]);
  }
  __int128 numerator = 0;
  Wide denominator = 0;
  for (size_t k = 0; k < kParts; ++k) {
    if (!trace_.used[k]) continue;
    const __int128 term = __int128(shift_down(alpha[k], top_x - x[k]));
    numerator += negative[k] ? -term : term;
    denominator += shift_down(beta[k], top_y - y[k]);
  }
  trace_.numerator = numerator;
  trace_.denominator = __int128(denominator);
  trace_.numerator_exp = top_x;
  trace_.denominator_exp = top_y;
  result_valid_ = true;
  if (numerator == 0) return;

  // QUOTIENT
  const Float top = to_float(magnitude(numerator));
  const Float bottom = to_float(denominator);
  const Wide quotient = (Wide(top.mantissa) << 32) / bottom.mantissa;
  const int shift = top.exp + top_x - bottom.exp - top_y - kQuotientShift;
  trace_.quotient = uint64_t(quotient);
  trace_.shift = shift;
  Wide size = 0;
  bool large = false;
  if (shift >= 0) {
    large = shift >= 64 || bit_length(quotient) + shift > 41;
    if (!large) size = quotient << shift;
  } else if (-shift < 64) {
    size = (quotient + (Wide(1) << (-shift - 1))) >> -shift;
  }
  const bool negative_result = numerator < 0;
  const Wide limit = negative_result ? Wide(1) << 39 : (Wide(1) << 39) - 1;
  sat_ = large || size > limit;
  if (sat_) result_ = negative_result ? kResultMin : kResultMax;
  else result_ = negative_result ? -int64_t(size) : int64_t(size);
}

// DOUBLE REFERENCE

namespace {

FitReference solve_reference(const std::vector<FitSample>& samples, bool scaled) {
  FitReference fit;
  std::array<double, 2> weight{}, time{}, phase{};
  std::array<int, 2> count{};
  for (const FitSample& s : samples) {
    const size_t k = size_t(s.part);
    weight[k] += double(s.weight);
    time[k] += double(s.weight) * double(s.time);
    phase[k] += double(s.weight) * double(s.phase);
    ++count[k];
  }
  std::array<double, 2> spread{}, cross{}, residual{};
  for (const FitSample& s : samples) {
    const size_t k = size_t(s.part);
    const double dt = double(s.time) - time[k] / weight[k];
    const double dp = double(s.phase) - phase[k] / weight[k];
    spread[k] += double(s.weight) * dt * dt;
    cross[k] += double(s.weight) * dt * dp;
    residual[k] += double(s.weight) * double(s.error) * double(s.error);
  }
  double numerator = 0, denominator = 0;
  for (size_t k = 0; k < 2; ++k) {
    // a part of fewer than three samples has no slope, and a noise-free one
    // takes one unit of noise per sample
    if (count[k] < 3 || weight[k] <= 0 || spread[k] <= 0) continue;
    fit.scale[k] = scaled ? double(count[k]) / std::max(residual[k], double(count[k])) : 1.0;
    numerator += fit.scale[k] * cross[k];
    denominator += fit.scale[k] * spread[k];
  }
  fit.valid = denominator > 0;
  if (fit.valid) {
    fit.slope = numerator / denominator;
    fit.result = fit.slope * kResultScale;
  }
  return fit;
}

}  // namespace

FitReference fit_reference(const std::vector<FitSample>& samples) { return solve_reference(samples, true); }

FitReference fit_reference_unscaled(const std::vector<FitSample>& samples) { return solve_reference(samples, false); }

}  // namespace eu
