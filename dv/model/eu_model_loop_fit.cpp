#include "eu_model_loop_fit.h"

#include <cmath>

namespace eu {

namespace {

constexpr double kResultScale = 4194304.0;  // 2^22, 2^-16 turn per cycle to 2^-40 turn per sample
constexpr int64_t kResultMax = (int64_t(1) << 39) - 1;
constexpr int64_t kResultMin = -(int64_t(1) << 39);

}  // namespace

void LoopFitModel::clear() {
  sums_ = {};
  result_valid_ = false;
  result_ = 0;
  sat_ = false;
}

void LoopFitModel::add(int part, uint32_t time, int64_t phase, uint32_t weight, int32_t error) {
  FitSums& s = sums_[size_t(part)];
  const __int128 w = weight;
  const __int128 t = time;
  ++s.count;
  s.weight += w;
  s.time += w * t;
  s.square += w * t * t;
  s.phase += w * phase;
  s.product += w * t * phase;
  s.residual += w * __int128(error) * error;
}

void LoopFitModel::solve() {
  long double numerator = 0;
  long double denominator = 0;
  for (const FitSums& s : sums_) {
    if (s.count == 0 || s.weight == 0 || s.residual == 0) continue;
    const long double scale = (long double)s.count / (long double)s.residual;
    numerator += scale * (long double)(s.weight * s.product - s.time * s.phase) / (long double)s.weight;
    denominator += scale * (long double)(s.weight * s.square - s.time * s.time) / (long double)s.weight;
  }
  result_valid_ = denominator > 0;
  if (!result_valid_) return;
  const long double value = std::floor(numerator / denominator * kResultScale + 0.5L);
  sat_ = value > kResultMax || value < kResultMin;
  result_ = sat_ ? (value > 0 ? kResultMax : kResultMin) : int64_t(value);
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
    if (count[k] == 0 || weight[k] <= 0 || (scaled && residual[k] <= 0)) continue;
    fit.scale[k] = scaled ? double(count[k]) / residual[k] : 1.0;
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
