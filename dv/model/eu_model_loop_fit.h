#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace eu {

// One phase sample of the frame fit as the loop hands it over
struct FitSample {
  int part = 0;      // 0 preamble and SFD, 1 STS
  uint32_t time = 0;  // cycles from the clear
  int64_t phase = 0;  // unwrapped carrier phase, 2^-16 turn
  uint32_t weight = 0;
  int32_t error = 0;  // measured residual, 2^-16 turn
};

// Running sums of one part
struct FitSums {
  int64_t count = 0;
  __int128 weight = 0;  // W
  __int128 time = 0;    // T
  __int128 square = 0;  // Q
  __int128 phase = 0;   // P
  __int128 product = 0;  // R
  __int128 residual = 0;  // V
};

// Bit-exact model of eu_loop_fit
class LoopFitModel {
 public:
  static constexpr int kParts = 2;

  LoopFitModel() { clear(); }

  void clear();
  void add(int part, uint32_t time, int64_t phase, uint32_t weight, int32_t error);
  void add(const FitSample& sample) { add(sample.part, sample.time, sample.phase, sample.weight, sample.error); }
  void solve();

  bool result_valid() const { return result_valid_; }
  int64_t result() const { return result_; }  // 2^-40 turn per sample
  bool sat() const { return sat_; }
  const FitSums& sums(int part) const { return sums_[size_t(part)]; }

 private:
  std::array<FitSums, kParts> sums_;
  bool result_valid_ = false;
  int64_t result_ = 0;
  bool sat_ = false;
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
