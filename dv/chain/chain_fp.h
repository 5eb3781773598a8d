#pragma once

#include <complex>
#include <vector>

namespace eu {

// First-path registers as programmed, apart from the model headers, whose
// ternary helpers clash with the frame builder's
struct LinkFpConfig {
  unsigned thresh_mult = 0xFF;
  unsigned bound = 32;
  unsigned tail_start = 0;
  unsigned tail_log2 = 5;
  unsigned sidelobe_shift = 4;
};

struct LinkFirstPath {
  double first_path = 0;  // time units
  int peak = 0;
  int crossing = 0;
  bool found = false;
};

// Double-precision first-path engine on a preamble CIR of the loaded code
LinkFirstPath double_first_path(int size, const LinkFpConfig& config, const std::vector<int>& code, int delta_log2,
                                const std::vector<std::complex<double>>& taps);

}  // namespace eu
