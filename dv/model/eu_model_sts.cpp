#include "eu_model_sts.h"

#include <algorithm>

namespace eu {

int sts_spacing(const StsLayout &layout) { return layout.spacing8 ? 8 : 4; }

int sts_window(const StsLayout &layout) { return layout.spacing8 ? 256 : 128; }

std::vector<int64_t> sts_pulse_chips(const StsLayout &layout) {
  const int64_t spacing = sts_spacing(layout);
  const int64_t seg_chips = int64_t(layout.seg_kchips) * 1024;
  const int64_t gap0 = layout.gap0 & ~7;
  const int64_t gap = layout.gap & ~7;
  std::vector<int64_t> chips;
  int64_t seg_start = gap0;
  for (int seg = 0; seg < layout.segs; ++seg) {
    for (int64_t chip = 0; chip < seg_chips; chip += spacing) chips.push_back(seg_start + chip);
    seg_start += seg_chips + gap;
  }
  return chips;
}

int sts_lead(const StsLayout &layout, int early_chips) {
  int lead = 2 * early_chips + layout.margin;
  return lead > sts_window(layout) - 1 ? sts_window(layout) - 1 : lead;
}

int64_t sts_first_position(const StsLayout &layout, int lead) {
  return 2 * sts_pulse_chips(layout).front() - lead;
}

int64_t sts_last_position(const StsLayout &layout, int lead) {
  return 2 * sts_pulse_chips(layout).back() - lead + sts_window(layout) - 1;
}

StsResult sts_correlate(const StsLayout &layout, const std::vector<Cplx> &samples,
                        const std::vector<int> &polarities, int lead) {
  const std::vector<int64_t> chips = sts_pulse_chips(layout);
  const int taps = sts_window(layout);
  StsResult result;
  result.taps.assign(taps, Cplx{});
  auto sample = [&](int64_t position) {
    return (position >= 0 && position < int64_t(samples.size())) ? samples[position] : Cplx{};
  };

  // Each tap saturates as it goes, and its terms come in pulse order.
  for (size_t n = 0; n < chips.size(); ++n) {
    const int64_t position = 2 * chips[n];
    const int pol = polarities[n];
    for (int t = 0; t < taps; ++t) {
      Cplx x = sample(position - lead + t);
      Cplx &tap = result.taps[t];
      tap.i = saturate(tap.i + pol * x.i, kStsTapBits, result.saturated);
      tap.q = saturate(tap.q + pol * x.q, kStsTapBits, result.saturated);
    }
  }

  // Reference tap: the strongest of w - 2 .. w + 2 over the first two blocks, the earlier on a tie
  const size_t choice_pulses = 2 * kStsBlockPulses;
  auto term = [&](size_t n, int t) {
    Cplx x = sample(2 * chips[n] - lead + t);
    return Cplx{polarities[n] * x.i, polarities[n] * x.q};
  };
  if (chips.size() < choice_pulses) return result;
  int64_t best = -1;
  for (int t = lead - 2; t <= lead + 2; ++t) {
    if (t < 0 || t >= taps) continue;
    Cplx sum;
    for (size_t n = 0; n < choice_pulses; ++n) {
      Cplx x = term(n, t);
      sum.i += x.i;
      sum.q += x.q;
    }
    const int64_t re = sum.i < 0 ? -sum.i : sum.i;
    const int64_t im = sum.q < 0 ? -sum.q : sum.q;
    const int64_t magnitude = std::max(re, im) + std::min(re, im) / 2;
    if (magnitude > best) {
      best = magnitude;
      result.ref_tap = t;
    }
  }

  // Offered blocks: the chosen tap's third block onwards
  for (size_t block = choice_pulses; block + kStsBlockPulses <= chips.size();
       block += kStsBlockPulses) {
    Cplx sum;
    for (size_t n = block; n < block + kStsBlockPulses; ++n) {
      Cplx x = term(n, result.ref_tap);
      sum.i += x.i;
      sum.q += x.q;
    }
    result.ref_sums.push_back(sum);
  }
  return result;
}

}  // namespace eu
