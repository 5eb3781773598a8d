#pragma once

#include <complex>
#include <vector>

#include "eu_channel.h"
#include "eu_frame.h"

namespace eu {

struct DoubleFpConfig {
  double thresh_mult = 8.0;  // of the mean tail power
  int bound = 64;            // back-search bound in taps
  int tail_start = -1;       // tap index, negative puts the tail half a symbol after the reference
  int tail_len = 64;
};

struct DoubleCir {
  std::vector<Complex> taps;
  int peak = 0;
  double noise = 0.0;
  double threshold = 0.0;
  bool found = false;
  int crossing = 0;
  double first_path = 0.0;  // samples after the reference code start, with fraction
};

// Coherent accumulation over symbols starting at samples[start], then cyclic
// correlation with the code. A path whose code starts o samples after start
// lands at tap o.
DoubleCir double_preamble_cir(const std::vector<Complex>& samples, size_t start, int symbols,
                              const Trits& code, int delta, const DoubleFpConfig& config,
                              const Channel& shape);

// RECEIVE CHAIN

// Code symbol K - b ends b symbols before the reference RMARKER, D0 samples
// ahead of the boundary B, and weight[b] is its decision. Samples keep the
// frame address they had on arrival, so a symbol spans the end of one frame
// and the start of the next.
struct DoubleAccumulation {
  double boundary = 0.0;  // channel sample index of B
  int sym_samples = 0;
  std::vector<double> weights;
  double frequency = 0.0;  // derotation, turns per sample

};

// Preamble CIR of the receive stream in double precision: the derotator of
// the receive front, the accumulator words of the preamble CIR section, then
// the cyclic correlation, with taps indexed like the tap RAM.
std::vector<Complex> double_receive_cir(const std::vector<Complex>& samples, const DoubleAccumulation& accumulation,
                                        const Trits& code, int delta);

}  // namespace eu
