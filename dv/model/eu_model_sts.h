#pragma once

#include <cstdint>
#include <vector>

#include "eu_model_common.h"

namespace eu {

constexpr int kStsTapBits = 25;
constexpr int kStsBlockPulses = 16;

struct StsLayout {
  int segs = 1;  // 1 to 4
  bool spacing8 = false;
  int seg_kchips = 1;  // 1 to 128
  int gap0 = 256;  // chips, bits 2:0 ignored
  int gap = 0;  // chips, bits 2:0 ignored
  int margin = 0;  // samples
};

// Pulse spacing s in chips and window length W in taps.
int sts_spacing(const StsLayout &layout);
int sts_window(const StsLayout &layout);

// Chip offset from RMARKER of every pulse, in the order sent.
std::vector<int64_t> sts_pulse_chips(const StsLayout &layout);

// Window lead w from the early first-path estimate, kept inside the window.
int sts_lead(const StsLayout &layout, int early_chips);

// First and last window positions, counted in samples from the reference RMARKER.
int64_t sts_first_position(const StsLayout &layout, int lead);
int64_t sts_last_position(const StsLayout &layout, int lead);

struct StsResult {
  std::vector<Cplx> taps;  // W taps
  int ref_tap = -1;  // chosen reference tap, -1 before the two choice blocks
  std::vector<Cplx> ref_sums;  // chosen tap, one per block of 16 pulses after the first two
  bool saturated = false;
};

// Correlate a position-indexed sample sequence (zero where a position was
// passed over or never given) with the pulse polarities (+1 or -1).
StsResult sts_correlate(const StsLayout &layout, const std::vector<Cplx> &samples,
                        const std::vector<int> &polarities, int lead);

}  // namespace eu
