#include "eu_model_fp.h"

#include <algorithm>

namespace eu {

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

int power_level(unsigned __int128 x) {
  int level = 0;
  while (x > 1) {
    x >>= 1;
    level++;
  }
  return level;
}

CodeSidelobe code_sidelobe(const std::vector<int> &code) {
  CodeSidelobe c;
  const int length = int(code.size());
  int first_side = 0;
  c.equal = true;
  for (int k = 0; k < length; k++) {
    int sum = 0;
    for (int i = 0; i < length; i++) sum += code[size_t(i)] * code[size_t((i + k) % length)];
    if (k == 0) c.zero_lag = sum;
    else c.worst = std::max(c.worst, std::abs(sum));
    if (k == 1) first_side = sum;
    if (k > 1 && sum != first_side) c.equal = false;
  }
  if (c.worst != 0) {
    const int64_t zero_square = int64_t(c.zero_lag) * c.zero_lag;
    const int64_t worst_square = int64_t(c.worst) * c.worst;
    while ((worst_square << (c.spread + 1)) <= zero_square) c.spread++;
  }
  return c;
}

int64_t sts_pulses(const FpContext &context) {
  return int64_t(context.sts_segs) * context.sts_kchips * (context.sts_spacing8 ? 128 : 256);
}

int floor_distance(const FpJob &job) {
  if (job.floor_margin == 0 || job.src == CirSource::sts || job.context.code.empty()) return -1;
  const CodeSidelobe c = code_sidelobe(job.context.code);
  if (c.worst == 0) return -1;
  return std::max(0, c.spread - int(job.floor_margin));
}

FpWindow fp_window(const FpJob &job) {
  FpWindow w;
  int size = job.size;
  int log2_size = 0;
  while ((2 << log2_size) <= size) log2_size++;
  w.tail_exp = std::min<int>(job.cfg.tail_log2, log2_size);
  w.bound = std::min<int>(job.cfg.bound, size - 1);
  if (job.src == CirSource::pre && size > kMapTaps) w.bound = std::min(w.bound, kPreBoundMax);
  w.start = job.src == CirSource::pre ? std::max(0, size - kD0Samples - w.bound) : 0;
  w.wrap = job.src == CirSource::pre && size - kD0Samples - w.bound <= 0;
  const int lag = 2 << job.context.delta_log2;
  if (job.src == CirSource::pre && lag <= kLagMax && 2 * lag <= (1 << w.tail_exp)) w.lag = lag;
  if (w.lag != 0 && !job.context.code.empty()) {
    const CodeSidelobe c = code_sidelobe(job.context.code);
    w.cancel = c.equal && c.worst != 0;
  }
  return w;
}

bool FpWindow::in_noise(int index, const FpJob &job) const {
  if (!in_tail(index, job)) return false;
  if (lag == 0) return true;
  int tail_start = int(job.cfg.tail_start) >= job.size ? 0 : int(job.cfg.tail_start);
  int d = index - tail_start;
  if (d < 0) d += job.size;
  return d >= (1 << (tail_exp - 1));
}

int FpWindow::residue(int index, const FpJob &) const { return cancel ? index % lag : 0; }

int FpWindow::guard_extra(int index, int guard, const FpJob &job) const {
  const int d = guard > index ? guard - index : guard + job.size - index;
  return d == kGuardTaps ? kGuardFarShift : 0;
}

int FpWindow::low(int peak, const FpJob &job) const {
  if (wrap) return (peak - bound + job.size) % job.size;
  return std::max(start, peak - bound);
}

int FpWindow::span(int from, int to, const FpJob &job) const {
  int d = to - from;
  if (wrap && d < 0) d += job.size;
  return d;
}

bool FpWindow::between(int lo, int index, int peak, const FpJob &job) const {
  const int d = span(lo, index, job);
  return d >= 0 && d <= span(lo, peak, job);
}

int FpWindow::search(const std::vector<bool> &map, int peak, const FpJob &job, bool *found) const {
  const int lo = low(peak, job);
  const int reach = wrap ? job.size : job.size - lo;
  for (int d = 0; d < reach; d++) {
    const int i = (lo + d) % job.size;
    if (!map[size_t(i)]) continue;
    *found = d <= span(lo, peak, job);
    return *found ? i : peak;
  }
  *found = false;
  return peak;
}

bool FpWindow::in_tail(int index, const FpJob &job) const {
  int tail_start = int(job.cfg.tail_start) >= job.size ? 0 : int(job.cfg.tail_start);
  int d = index - tail_start;
  if (d < 0) d += job.size;
  return d >= 0 && d < (1 << tail_exp);
}

bool FpWindow::in_window(int index, const FpJob &job) const {
  return index >= start && index <= job.size - 1 && !in_tail(index, job);
}

std::vector<int> FpWindow::guard_taps(int index, const FpJob &job) const {
  std::vector<int> list;
  for (int d = 1; d <= kGuardTaps; d++) {
    int j = index + d;
    if (j >= job.size) {
      if (job.src == CirSource::sts) break;
      j -= job.size;
    }
    if (in_window(j, job)) list.push_back(j);
  }
  return list;
}

FpResult fp_model(const FpJob &job, const std::vector<Cplx> &taps, FpTrace *trace) {
  using u128 = unsigned __int128;
  int size = job.size;
  FpWindow w = fp_window(job);
  auto saturate = [](int64_t v) { return std::clamp<int64_t>(v, -(int64_t(1) << 27), (int64_t(1) << 27) - 1); };

  // COPY CANCELLATION
  // Every tap loses the mean of the tail taps of its class.
  int lag_log2 = 0;
  while (w.lag != 0 && (2 << lag_log2) <= w.lag) lag_log2++;
  std::vector<Cplx> corrected(taps.begin(), taps.end());
  if (w.cancel) {
    int64_t class_i[kLagMax] = {}, class_q[kLagMax] = {};
    for (int i = 0; i < size; i++) {
      if (!w.in_tail(i, job)) continue;
      class_i[w.residue(i, job)] += taps[size_t(i)].i;
      class_q[w.residue(i, job)] += taps[size_t(i)].q;
    }
    const int64_t members = int64_t(1) << (w.tail_exp - lag_log2);
    for (int i = 0; i < size; i++) {
      const int r = w.residue(i, job);
      corrected[size_t(i)].i = saturate(taps[size_t(i)].i - saturate(floor_div(class_i[r], members)));
      corrected[size_t(i)].q = saturate(taps[size_t(i)].q - saturate(floor_div(class_q[r], members)));
    }
  }
  std::vector<uint64_t> p(size);
  for (int i = 0; i < size; i++) p[i] = uint64_t(power(corrected[size_t(i)]));

  // NOISE AND THRESHOLD
  u128 sum = 0;
  for (int i = 0; i < size; i++) {
    if (!w.in_noise(i, job)) continue;
    if (w.lag == 0) {
      sum += p[i];
      continue;
    }
    const Cplx &back = taps[size_t((i - w.lag + size) % size)];
    const Cplx d{saturate(taps[i].i - back.i), saturate(taps[i].q - back.q)};
    sum += uint64_t(power(d));
  }
  const u128 threshold_max = u128(1) << 57;
  const u128 noise = sum >> w.tail_exp;

  // COPY RESIDUAL BAR
  // The copies of a long frame under a clock offset change slowly across the
  // CIR, so a corrected tap far from the tail keeps part of them.
  u128 copy = 0;
  if (w.cancel)
    for (int i = 0; i < size; i++)
      if (w.in_tail(i, job) && !w.in_noise(i, job)) copy += uint64_t(power(taps[size_t(i)]));
  const u128 bar = copy >> (w.tail_exp - 1 + kCopyBarShift);

  // A corrected tap holds the noise of its class mean as well.
  const u128 cnoise = !w.cancel ? noise : noise + (noise >> (w.tail_exp - lag_log2));
  const u128 threshold = std::min((cnoise * job.cfg.thresh_mult) >> 4, threshold_max);

  // PEAK
  int peak = w.start;
  uint64_t peak_power = 0;
  bool any = false;
  for (int i = 0; i < size; i++) {
    if (!w.in_window(i, job)) continue;
    if (!any || p[i] > peak_power) {
      peak = i;
      peak_power = p[i];
      any = true;
    }
  }

  // STS SIDELOBE LEVEL
  // The threshold comes from the tail alone, and the sidelobe term only
  // enters the reported noise and the STS floor.
  u128 noise_out = noise;
  if (job.src == CirSource::sts) {
    const int shift = std::max(0, power_level(uint64_t(sts_pulses(job.context))) - 1);
    noise_out = noise + ((any ? u128(peak_power) : 0) >> shift);
  }

  // SIDELOBE GUARD AND MAP
  int shift = int(job.cfg.sidelobe_shift);
  int low = w.low(peak, job);
  int crossings = 0, dropped = 0, dropped_below_peak = 0;
  std::vector<bool> map(size, false);
  for (int i = 0; i < size; i++) {
    if (!w.in_window(i, job) || p[i] < threshold || p[i] < bar) continue;
    crossings++;
    bool side = false;
    if (shift != 0)
      for (int j : w.guard_taps(i, job))
        if (u128(p[j]) > (u128(p[i]) << (shift + w.guard_extra(i, j, job)))) side = true;
    if (side) {
      dropped++;
      if (w.between(low, i, peak, job)) dropped_below_peak++;
    }
    map[i] = !side;
  }

  // PEAK-RELATIVE FLOOR
  const int distance = floor_distance(job);
  const int threshold_level = power_level(threshold);
  const int peak_level = power_level(any ? peak_power : 0);
  int floored = 0, floored_below_peak = 0, floor_level = -1;
  if (distance >= 0) floor_level = std::min(peak_level - distance, threshold_level + kFloorRelMax);
  if (job.src == CirSource::sts && job.floor_margin != 0)
    floor_level = std::min({power_level(noise_out) + int(job.floor_margin), peak_level, threshold_level + kFloorRelMax});
  if (floor_level <= threshold_level) floor_level = -1;
  if (floor_level >= 0) {
    for (int i = 0; i < size; i++) {
      if (!map[i] || power_level(p[i]) >= floor_level) continue;
      map[i] = false;
      floored++;
      if (w.between(low, i, peak, job)) floored_below_peak++;
    }
  }

  // SEARCH
  bool found = false;
  int f0 = w.search(map, peak, job, &found);

  // WALK
  auto power_at = [&](int index) -> int64_t {
    if (job.src == CirSource::sts && (index < 0 || index >= size)) return 0;
    return int64_t(p[((index % size) + size) % size]);
  };

  int m = w.walk(f0, peak, job, power_at);

  // INTERPOLATION
  int64_t e1 = power_at(m) - power_at(m - 1);
  int64_t e2 = power_at(m) - power_at(m + 1);
  int64_t offset = 0;
  if (!(e1 < 0 || e2 < 0 || e1 + e2 == 0)) {
    __int128 d = (__int128)e1 + e2;
    __int128 a = (__int128)e1 - e2;
    __int128 mag = a < 0 ? -a : a;
    int64_t x = int64_t((mag * 2048) / d);
    int64_t s = (x * x) >> 12;
    int64_t wgt = 1024 - s;
    int64_t v = 8996 + floor_div(-23675 * s, 4096);
    int64_t q = floor_div(x * wgt, 4096);
    int64_t c = floor_div(q * v, 4096);
    int64_t u = floor_div(x + c + 32, 64);
    offset = a < 0 ? -u : u;
  }

  int64_t f = 64 * int64_t(m) + offset;
  if (job.src == CirSource::pre) {
    if (f < 0) f += 64 * int64_t(size);
  } else {
    f = std::max<int64_t>(0, f);
  }

  FpResult r;
  r.src = job.src;
  r.found = found;
  r.first_path = unsigned(f);
  r.peak_idx = unsigned(peak);
  r.peak_power = any ? peak_power : 0;
  r.fp_power = uint64_t(power_at(m));
  r.noise = uint64_t(noise_out);

  if (trace) {
    trace->peak = peak;
    trace->low = low;
    trace->crossing = f0;
    trace->top = m;
    trace->offset = int(offset);
    trace->crossings = crossings;
    trace->dropped = dropped;
    trace->dropped_below_peak = dropped_below_peak;
    trace->floored = floored;
    trace->floored_below_peak = floored_below_peak;
    trace->floor_level = floor_level;
    trace->cancel = w.cancel;
    trace->threshold = uint64_t(threshold);
    trace->bar = uint64_t(bar);
    trace->reads.clear();
    for (int i = f0 - 1; i <= f0 + 5; i++) trace->reads.push_back(((i % size) + size) % size);
  }
  return r;
}

}  // namespace eu
