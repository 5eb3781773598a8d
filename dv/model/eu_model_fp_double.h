#pragma once

#include <complex>
#include <vector>

#include "eu_model_fp.h"

namespace eu {

struct FpDoubleResult {
  bool found = false;
  double first_path = 0;  // time units
  int peak_idx = 0;
  int crossing = 0;  // f0
  int top = 0;       // m
  int dropped = 0;   // crossings the guard removed
  int floored = 0;   // crossings under the peak-relative floor
};

FpDoubleResult fp_double_model(const FpJob &job, const std::vector<std::complex<double>> &taps);

}  // namespace eu
