#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace eu {

// STS LAYOUT
struct StsShape {
  int segs = 1;
  int kchips = 1;
  bool spacing8 = false;
  int gap_chips = 0;  // between segments, a multiple of 8

  int spacing() const { return spacing8 ? 8 : 4; }
  int taps() const { return spacing8 ? 256 : 128; }
  int64_t pulses() const { return int64_t(segs) * kchips * 1024 / spacing(); }
  int64_t slots() const { return (int64_t(segs) * kchips * 1024 + int64_t(segs - 1) * gap_chips) / spacing(); }
};

inline std::vector<int8_t> random_polarities(int64_t pulses, std::mt19937_64 &engine) {
  std::vector<int8_t> polarity(size_t(pulses), 1);
  uint64_t bits = 0;
  for (int64_t n = 0; n < pulses; n++) {
    if (n % 64 == 0) bits = engine();
    polarity[size_t(n)] = (bits >> (n % 64)) & 1 ? 1 : -1;
  }
  return polarity;
}

// Aperiodic autocorrelation of the pulse polarities on the slot grid of the
// layout, for pulse lags 0 to `lags`. Gap slots hold no pulse.
inline std::vector<double> polarity_lags(const StsShape &shape, const std::vector<int8_t> &polarity, int lags) {
  const int64_t per_segment = int64_t(shape.kchips) * 1024 / shape.spacing();
  const int64_t gap_slots = shape.gap_chips / shape.spacing();
  std::vector<int8_t> slot(size_t(shape.slots()), 0);
  for (int64_t n = 0; n < int64_t(polarity.size()); n++)
    slot[size_t(n / per_segment * (per_segment + gap_slots) + n % per_segment)] = polarity[size_t(n)];
  std::vector<double> sum(size_t(lags + 1), 0.0);
  for (int j = 0; j <= lags; j++) {
    int64_t total = 0;
    for (size_t s = 0; s + size_t(j) < slot.size(); s++) total += slot[s] * slot[s + size_t(j)];
    sum[size_t(j)] = double(total);
  }
  return sum;
}

// Raised-cosine chip pulse (roll-off 0.5) under a Hann taper of eight chips
// each side, the pulse that the receive channel of the top-level bench sends
inline double tapered_pulse(double chips) {
  constexpr double kSpan = 8.0;
  if (std::fabs(chips) >= kSpan) return 0.0;
  const double taper = 0.5 + 0.5 * std::cos(M_PI * chips / kSpan);
  if (std::fabs(chips) < 1e-12) return taper;
  const double sinc = std::sin(M_PI * chips) / (M_PI * chips);
  const double edge = chips;  // 2 beta t with beta = 0.5
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) return M_PI / 4.0 * sinc * taper;
  return sinc * std::cos(M_PI * 0.5 * chips) / (1.0 - edge * edge) * taper;
}

struct StsPath {
  double tap;               // position in the window, in samples
  std::complex<double> gain;  // peak tap of the path, M pulses summed
};

// STS CIR of W taps: every path at its tap with the sidelobes R(j)/M of the
// polarities at j pulse spacings ahead of and behind it, plus complex noise
// of `sigma` per part and tap
inline std::vector<std::complex<double>> sts_cir(const StsShape &shape, const std::vector<double> &lags,
                                                 const std::vector<StsPath> &paths, double sigma,
                                                 std::mt19937_64 &engine) {
  const int taps = shape.taps();
  const int period = 2 * shape.spacing();  // samples per pulse spacing
  const double pulses = double(shape.pulses());
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::vector<std::complex<double>> cir(static_cast<size_t>(taps));
  for (int t = 0; t < taps; t++) {
    std::complex<double> value = 0.0;
    for (const StsPath &path : paths)
      for (int j = -int(lags.size()) + 1; j < int(lags.size()); j++) {
        const double offset = (t - path.tap - period * j) / 2.0;
        if (std::fabs(offset) >= 8.0) continue;
        value += path.gain * (lags[size_t(std::abs(j))] / pulses) * tapered_pulse(offset);
      }
    cir[size_t(t)] = value + std::complex<double>(sigma * gauss(engine), sigma * gauss(engine));
  }
  return cir;
}

// Pulse lags that reach across a window of the layout
inline int window_lags(const StsShape &shape) { return shape.taps() / (2 * shape.spacing()) + 2; }

}  // namespace eu
