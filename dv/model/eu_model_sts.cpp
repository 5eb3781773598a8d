#include "eu_model_sts.h"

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

  for (size_t block = 0; block + kStsBlockPulses <= chips.size(); block += kStsBlockPulses) {
    Cplx sum;
    for (size_t n = block; n < block + kStsBlockPulses; ++n) {
      Cplx x = sample(2 * chips[n]);
      sum.i += polarities[n] * x.i;
      sum.q += polarities[n] * x.q;
    }
    result.ref_sums.push_back(sum);
  }
  return result;
}

}  // namespace eu
