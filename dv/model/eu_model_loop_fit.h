#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace eu {

// One phase sample of the frame fit as the loop hands it over
struct FitSample {
  int part = 0;       // 0 preamble and SFD, 1 STS
  uint32_t time = 0;  // cycles since the clear, 21 bits
  int64_t phase = 0;  // unwrapped carrier phase, 2^-16 turn, 32 bits signed
  uint32_t weight = 0;  // 12 bits
  int32_t error = 0;  // angle error, 2^-16 turn, 16 bits signed
};

// Exact sums of one part
struct FitSums {
  int64_t count = 0;      // n
  __int128 weight = 0;    // W
  __int128 time = 0;      // T
  __int128 square = 0;    // Q
  __int128 phase = 0;     // P
  __int128 product = 0;   // R
  __int128 residual = 0;  // V
};

// Steps of the last solve, for a bench that wants to show where it differs
struct FitSolveTrace {
  std::array<bool, 2> used = {false, false};
  std::array<__int128, 2> cross = {0, 0};   // N_k
  std::array<__int128, 2> spread = {0, 0};  // D_k
  std::array<__int128, 2> noise = {0, 0};   // U_k
  std::array<__int128, 2> factor = {0, 0};  // h_k
  __int128 numerator = 0;  // A
  __int128 denominator = 0;  // B
  int numerator_exp = 0;  // X
  int denominator_exp = 0;  // Y
  uint64_t quotient = 0;  // q
  int shift = 0;  // s
};

// Bit-exact model of eu_loop_fit, one call per event. The bench keeps the
// cycles: a sample lands 12 cycles after it is offered and done comes at
// most 700 cycles after the solve.
class LoopFitModel {
 public:
  static constexpr int kParts = 2;
  static constexpr int64_t kCountMax = 16383;
  static constexpr int kLandCycles = 12;
  static constexpr int kSampleSpacing = 13;
  static constexpr int kSolveCyclesMax = 700;
  static constexpr int kSolveDoneCycles = 383;  // done in cycle s + 383
  static constexpr int kMinCount = 3;

  LoopFitModel() { clear(); }

  void clear();
  // False when the sample is not added: weight zero, or its part full, which
  // also raises full_drop()
  bool add(int part, uint32_t time, int64_t phase, uint32_t weight, int32_t error);
  bool add(const FitSample& sample) { return add(sample.part, sample.time, sample.phase, sample.weight, sample.error); }
  void solve();

  bool result_valid() const { return result_valid_; }
  int64_t result() const { return result_; }  // 2^-40 turn per sample
  bool sat() const { return sat_; }  // the last solve clamped its result
  bool full_drop() const { return full_drop_; }  // the last add found its part full
  const FitSums& sums(int part) const { return sums_[size_t(part)]; }
  const FitSolveTrace& trace() const { return trace_; }

 private:
  std::array<FitSums, kParts> sums_;
  FitSolveTrace trace_;
  bool result_valid_ = false;
  int64_t result_ = 0;
  bool sat_ = false;
  bool full_drop_ = false;
};

// DOUBLE REFERENCE

// Weighted least squares with one slope and an intercept per part, each part
// scaled by its sample count over its weighted squared residual. Solved on
// times and phases centred per part, so it shares no sum with the model.
struct FitReference {
  bool valid = false;
  double slope = 0;   // 2^-16 turn per cycle
  double result = 0;  // 2^-40 turn per sample
  std::array<double, 2> scale = {0, 0};  // a_k
};

FitReference fit_reference(const std::vector<FitSample>& samples);

// Plain WLS of the same samples without the per-part scale, for the truth
// cases where every sample weight is already the inverse phase variance
FitReference fit_reference_unscaled(const std::vector<FitSample>& samples);

}  // namespace eu
