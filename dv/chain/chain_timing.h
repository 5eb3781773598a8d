#pragma once

#include <cmath>

#include "chain_link.h"
#include "eu_double_model.h"

namespace eu {

// Acquisition raises detect in stream cycle t, the frame timer turns it into
// the DETECT event in t + 1, and the status bit drives irq from t + 2 or
// t + 3 depending on whether irq is itself a flop. We take the middle, so the
// frame holding the detection is known unless it lies within two samples of
// a frame edge, and such frames are counted.
constexpr double kDetectToIrqCycles = 2.5;
constexpr int kFrontLatency = 12;

struct FrameTiming {
  DoubleAccumulation accumulation;
  int last_symbol = 0;  // K, the code symbol of the last SFD symbol
  int nonzero_symbols = 0;
  bool near_edge = false;
};

// Frame k + 1 starts at B - (K - k) N, and frame 0 holds the detection. Code
// symbols up to the settle count carry no weight, and every later one is
// weighted by its decision, which for a frame received without error is the
// value sent: +1 in the preamble and the pattern value in the SFD.
inline FrameTiming frame_timing(LinkReceiver& rx, const LinkOutcome& outcome, const TxFrameConfig& frame,
                                unsigned settle_syms) {
  FrameTiming timing;
  const int size = frame.sym_samples();
  const double frame_units = double(kUnitsPerSample) * size;
  const double since_detect = double(ts_signed(outcome.boundary - rx.ts().counter_at(outcome.detect_cycle))) +
                              (kDetectToIrqCycles + kFrontLatency) * double(kUnitsPerCycle);
  const int frames_to_boundary = int(std::ceil(since_detect / frame_units));
  timing.last_symbol = frames_to_boundary - 1;
  const double detect_address = (frames_to_boundary * frame_units - since_detect) / double(kUnitsPerSample);
  timing.near_edge = detect_address < 2.0 || detect_address > size - 2.0;

  const int sent = frame.pre_syms + frame.sfd_len();
  for (int k = timing.last_symbol; k > int(settle_syms); --k) {
    const int symbol = sent - 1 - (timing.last_symbol - k);
    double weight = 1.0;
    if (symbol < 0) weight = 0.0;
    else if (symbol >= frame.pre_syms) weight = double(frame.sfd[size_t(symbol - frame.pre_syms)]);
    timing.accumulation.weights.push_back(weight);
    timing.nonzero_symbols += weight != 0.0;
  }
  timing.accumulation.boundary = rx.sample_of(outcome.boundary);
  timing.accumulation.sym_samples = size;

  // Acquisition is not modelled, so the derotation uses the coarse word it
  // reports. It holds for the frame only while the loop is disabled. The
  // phase at the load is common to every accumulated sample.
  const int32_t coarse = int32_t(rx.ts().read(EU_REG_ACQ_STATUS) << 8) >> 8;
  timing.accumulation.frequency = double(coarse) / 16777216.0;
  return timing;
}

}  // namespace eu
