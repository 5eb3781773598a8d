#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <string>
#include <vector>

#include "eu_channel.h"
#include "eu_regs.h"

namespace eu {

// TARGET RUNS
// The runs of requirement targets 1, 2 and 3 program the receiver as firmware
// is told to: every register at reset except the frame itself, the loop
// (ENABLE, DRIFT_TRACK, STS_ENABLE for a frame with an STS, LOOP_RECIP for the
// carrier), the first-path tails placed as the first-path section gives
// them, the antenna delays, the SFD timeout and the interrupt enables. The
// AGC, the acquisition threshold and both first-path thresholds stay at reset.

// CIR peak-to-noise of the target-2 and target-3 channels, drawn uniformly
// per frame
constexpr double kTargetPnrLowDb = 25.0;
constexpr double kTargetPnrHighDb = 35.0;

// Report bands of the truth peak-to-noise, 2 dB wide from the lowest
constexpr int kTargetPnrBands = 5;
constexpr double kTargetPnrBandDb = 2.0;

inline int target_pnr_band(double pnr_db) {
  return std::clamp(int(std::floor((pnr_db - kTargetPnrLowDb) / kTargetPnrBandDb)), 0, kTargetPnrBands - 1);
}

inline std::string target_pnr_band_name(int band) {
  const int low = int(kTargetPnrLowDb + kTargetPnrBandDb * band);
  return std::to_string(low) + "-" + std::to_string(low + int(kTargetPnrBandDb)) + " dB";
}

// Report bands of target 1, those of targets 2 and 3 up to 35 dB and 5 dB
// wide above
constexpr int kTarget1PnrBands = kTargetPnrBands + 5;
constexpr double kTarget1WideBandDb = 5.0;

inline int target1_pnr_band(double pnr_db) {
  if (pnr_db < kTargetPnrHighDb) return target_pnr_band(pnr_db);
  const int wide = int(std::floor((pnr_db - kTargetPnrHighDb) / kTarget1WideBandDb));
  return std::min(kTargetPnrBands + wide, kTarget1PnrBands - 1);
}

inline std::string target1_pnr_band_name(int band) {
  if (band < kTargetPnrBands) return target_pnr_band_name(band);
  const int low = int(kTargetPnrHighDb + kTarget1WideBandDb * (band - kTargetPnrBands));
  return std::to_string(low) + "-" + std::to_string(low + int(kTarget1WideBandDb)) + " dB";
}

inline uint32_t target_loop_cfg(bool sts) {
  return EU_REG_LOOP_CFG_RESET | EU_LOOP_CFG_ENABLE | EU_LOOP_CFG_DRIFT_TRACK | (sts ? EU_LOOP_CFG_STS_ENABLE : 0u);
}

inline uint32_t target_loop_recip(double carrier_hz) {
  return uint32_t(std::llround(std::ldexp(SAMPLE_RATE_HZ * 1e6 / (256.0 * carrier_hz), EU_LOOP_RECIP_FRAC_BITS)));
}

// Strongest sample of the paths' summed pulse, for a unit-gain path of
// amplitude 1. Close paths can cancel, which the path gains alone miss.
inline double paths_peak(const std::vector<ChannelPath>& paths) {
  static const Channel shape(ChannelConfig{}, 1);
  double earliest = 1e300;
  double latest = -1e300;
  for (const ChannelPath& path : paths) {
    earliest = std::min(earliest, path.delay);
    latest = std::max(latest, path.delay);
  }
  double peak = 0;
  for (double t = earliest - 4.0; t <= latest + 4.0; t += 0.125) {
    Complex sum = 0;
    for (const ChannelPath& path : paths) sum += path.gain * shape.pulse((t - path.delay) / 2.0);
    peak = std::max(peak, std::abs(sum));
  }
  return peak;
}

// Pulses of a preamble, the nonzero code elements of every symbol
inline double preamble_pulses(const std::vector<int>& code, double symbols) {
  return symbols * double(std::count_if(code.begin(), code.end(), [](int value) { return value != 0; }));
}

// Preamble CIR peak-to-noise from the channel's truth: the peak of the
// summed pulse against the noise of the pulses of the whole preamble
inline double truth_pnr_db(const std::vector<ChannelPath>& paths, double amplitude, double noise_sigma,
                           double pulses) {
  const double peak = amplitude * paths_peak(paths);
  return 10.0 * std::log10(peak * peak * pulses / (2.0 * noise_sigma * noise_sigma));
}

// Noise per rail that puts the channel at a truth peak-to-noise
inline double noise_for_truth_pnr(const std::vector<ChannelPath>& paths, double amplitude, double pulses,
                                  double pnr_db) {
  return amplitude * paths_peak(paths) * std::sqrt(pulses / (2.0 * std::pow(10.0, pnr_db / 10.0)));
}

// TARGET 1 RANGE
// A target-1 frame draws its truth peak-to-noise uniformly from 25 dB to the
// strongest frame the AGC can meet on its channel: the frame whose preamble
// peaks at the top ADC code (31) at the gain where the AGC, at its reset
// target of 16 (a mean |I|+|Q| of 4 ADC LSB), holds the noise alone. The
// quantized noise meets that mean at 2.53 LSB per rail. For a single path
// the top is 10 log10(31^2 pulses / (2 2.53^2)), which is 51.7 dB at code
// 31, 54.8 dB at 63 and 57.9 dB at 127. Reflections of neighbouring pulses
// add in the preamble, so a channel's top lies lower by the ratio of its
// preamble peak to its summed pulse peak, up to about 9 dB at spreading 2.
// The AGC dithers one code above that gain in some windows, and noise rides
// on the peak, so the top dB of a range can still clip. The first chip comes
// kTarget1LeadCycles after RX_START, so that the AGC has settled on the noise
// from its initial code and the frame meets that gain.
constexpr double kAdcTopCode = 31.0;
constexpr int64_t kTarget1LeadCycles = 2048;
constexpr double kAgcNoiseSigma = 2.53;  // LSB per rail at the reset AGC target

inline double target1_pnr_high_db(double pulses) {
  return 10.0 * std::log10(kAdcTopCode * kAdcTopCode * pulses / (2.0 * kAgcNoiseSigma * kAgcNoiseSigma));
}

// Strongest sample of the repeated preamble symbol through the paths, for a
// unit-gain path of amplitude 1
inline double preamble_peak(const std::vector<ChannelPath>& paths, const std::vector<int>& code, int delta) {
  static const Channel shape(ChannelConfig{}, 1);
  const double symbol_chips = double(code.size()) * delta;
  double peak = 0;
  for (double t = 0; t < 2.0 * symbol_chips; t += 0.25) {
    Complex sum = 0;
    for (const ChannelPath& path : paths)
      for (size_t element = 0; element < code.size(); ++element) {
        if (code[element] == 0) continue;
        double chips = (t - path.delay) / 2.0 - double(element) * delta;
        chips -= symbol_chips * std::round(chips / symbol_chips);
        sum += path.gain * double(code[element]) * shape.pulse(chips);
      }
    peak = std::max(peak, std::abs(sum));
  }
  return peak;
}

inline double target1_pnr_high_db(const std::vector<ChannelPath>& paths, const std::vector<int>& code, int delta,
                                  double pulses) {
  return target1_pnr_high_db(pulses) - 20.0 * std::log10(preamble_peak(paths, code, delta) / paths_peak(paths));
}

}  // namespace eu
