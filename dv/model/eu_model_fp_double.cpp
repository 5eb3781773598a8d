#include "eu_model_fp_double.h"

#include <algorithm>
#include <cmath>

namespace eu {

FpDoubleResult fp_double_model(const FpJob &job, const std::vector<std::complex<double>> &taps) {
  int size = job.size;
  FpWindow w = fp_window(job);

  // COPY CANCELLATION
  std::vector<std::complex<double>> mean(size_t(std::max(w.lag, 1)), 0.0);
  if (w.cancel) {
    std::vector<int> members(mean.size(), 0);
    for (int i = 0; i < size; i++) {
      if (!w.in_tail(i, job)) continue;
      mean[size_t(w.residue(i, job))] += taps[size_t(i)];
      members[size_t(w.residue(i, job))]++;
    }
    for (size_t r = 0; r < mean.size(); r++)
      if (members[r] != 0) mean[r] /= members[r];
  }
  auto power_of = [&](int index) -> double {
    if (job.src == CirSource::sts && (index < 0 || index >= size)) return 0.0;
    const int i = ((index % size) + size) % size;
    return std::norm(taps[size_t(i)] - mean[size_t(w.residue(i, job))]);
  };

  // NOISE AND THRESHOLD
  double sum = 0;
  int count = 0;
  for (int i = 0; i < size; i++) {
    if (!w.in_noise(i, job)) continue;
    sum += w.lag == 0 ? power_of(i) : std::norm(taps[size_t(i)] - taps[size_t((i - w.lag + size) % size)]) / 2;
    count++;
  }
  double noise = count ? sum / count : 0.0;
  const double class_noise = !w.cancel ? 0.0 : double(w.lag) / (1 << w.tail_exp);
  double threshold = noise * (1 + class_noise) * job.cfg.thresh_mult / 16.0;

  // COPY RESIDUAL BAR
  double copy = 0;
  int copy_taps = 0;
  if (w.cancel)
    for (int i = 0; i < size; i++)
      if (w.in_tail(i, job) && !w.in_noise(i, job)) {
        copy += std::norm(taps[size_t(i)]);
        copy_taps++;
      }
  const double bar = copy_taps ? std::ldexp(copy / copy_taps, -kCopyBarShift) : 0.0;

  // PEAK
  int peak = w.start;
  double peak_power = 0;
  bool any = false;
  for (int i = 0; i < size; i++) {
    if (!w.in_window(i, job)) continue;
    double p = power_of(i);
    if (!any || p > peak_power) {
      peak = i;
      peak_power = p;
      any = true;
    }
  }

  // STS SIDELOBE LEVEL
  auto level = [](double x) { return x < 2.0 ? 0 : int(std::floor(std::log2(x))); };
  if (job.src == CirSource::sts)
    noise += std::ldexp(any ? peak_power : 0.0, 1 - power_level(uint64_t(sts_pulses(job.context))));

  // CROSSINGS WITHOUT SIDELOBES
  double ratio = std::ldexp(1.0, int(job.cfg.sidelobe_shift));
  int dropped = 0;
  int floored = 0;
  std::vector<bool> map(size, false);
  for (int i = 0; i < size; i++) {
    if (!w.in_window(i, job) || power_of(i) < threshold || power_of(i) < bar) continue;
    bool side = false;
    if (job.cfg.sidelobe_shift != 0)
      for (int j : w.guard_taps(i, job))
        if (power_of(j) > std::ldexp(ratio, w.guard_extra(i, j, job)) * power_of(i)) side = true;
    if (side) dropped++;
    map[i] = !side;
  }

  // PEAK-RELATIVE AND STS FLOOR, the same octave levels as the integer engine
  int distance = floor_distance(job);
  int floor_level = -1;
  if (distance >= 0) floor_level = std::min(level(any ? peak_power : 0.0) - distance, level(threshold) + kFloorRelMax);
  if (job.src == CirSource::sts && job.floor_margin != 0)
    floor_level = std::min({level(noise) + int(job.floor_margin), level(any ? peak_power : 0.0), level(threshold) + kFloorRelMax});
  if (floor_level > level(threshold))
    for (int i = 0; i < size; i++)
      if (map[i] && level(power_of(i)) < floor_level) {
        map[i] = false;
        floored++;
      }

  bool found = false;
  int f0 = w.search(map, peak, job, &found);

  // WALK
  int m = w.walk(f0, peak, job, power_of);

  // PARABOLA WITH PULSE CORRECTION
  double left = power_of(m - 1);
  double centre = power_of(m);
  double right = power_of(m + 1);
  double shift = 0;
  if (centre - left >= 0 && centre - right >= 0 && (2 * centre - left - right) != 0) {
    double x = (right - left) / (2 * (2 * centre - left - right));
    double ax = std::fabs(x);
    const double alpha = 8996.0 / 4096.0;
    const double beta = -23675.0 / 4096.0;
    double h = ax + ax * (0.25 - x * x) * (alpha + beta * x * x);
    shift = x < 0 ? -h : h;
  }

  double f = 64.0 * (m + shift);
  if (job.src == CirSource::pre) {
    if (f < 0) f += 64.0 * size;
  } else {
    f = std::max(0.0, f);
  }

  FpDoubleResult r;
  r.found = found;
  r.first_path = f;
  r.peak_idx = peak;
  r.crossing = f0;
  r.top = m;
  r.dropped = dropped;
  r.floored = floored;
  return r;
}

}  // namespace eu
