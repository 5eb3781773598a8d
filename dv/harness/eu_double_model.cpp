#include "eu_double_model.h"

#include <cmath>
#include <stdexcept>

namespace eu {

DoubleCir double_preamble_cir(const std::vector<Complex>& samples, size_t start, int symbols,
                              const Trits& code, int delta, const DoubleFpConfig& config,
                              const Channel& shape) {
  const int length = int(code.size());
  const int n_samples = 2 * length * delta;
  if (start + size_t(symbols) * n_samples > samples.size())
    throw std::runtime_error("double model: too few samples");

  // ACCUMULATION
  std::vector<Complex> acc(n_samples, 0.0);
  for (int k = 0; k < symbols; ++k)
    for (int a = 0; a < n_samples; ++a) acc[a] += samples[start + size_t(k) * n_samples + a];

  // CYCLIC CORRELATION
  DoubleCir cir;
  cir.taps.assign(n_samples, 0.0);
  for (int i = 0; i < n_samples; ++i) {
    Complex sum = 0.0;
    for (int m = 0; m < length; ++m)
      if (code[m] != 0) sum += double(code[m]) * acc[(i + 2 * delta * m) % n_samples];
    cir.taps[i] = sum;
  }

  auto power = [&](int i) { return std::norm(cir.taps[((i % n_samples) + n_samples) % n_samples]); };

  // PEAK AND NOISE FLOOR
  for (int i = 1; i < n_samples; ++i)
    if (power(i) > power(cir.peak)) cir.peak = i;
  const int tail_start = config.tail_start >= 0 ? config.tail_start : cir.peak + n_samples / 2;
  const int tail_len = std::min(config.tail_len, n_samples / 4);
  for (int i = 0; i < tail_len; ++i) cir.noise += power(tail_start + i);
  cir.noise /= tail_len;
  cir.threshold = config.thresh_mult * cir.noise;

  // BACK-SEARCH
  const int bound = std::min(config.bound, n_samples - 1);
  cir.crossing = cir.peak;
  for (int i = cir.peak - bound; i <= cir.peak; ++i)
    if (power(i) > cir.threshold) {
      cir.crossing = i;
      cir.found = true;
      break;
    }

  // Pulse sidelobes of a strong path cross a noise-scaled threshold ahead of
  // it, so the paths are taken apart one at a time (fit, subtract, repeat)
  // and the earliest fitted path above the threshold wins.
  std::vector<Complex> residual = cir.taps;
  const int span = 2 * shape.config().pulse_span_chips;
  auto wrap = [&](int i) { return ((i % n_samples) + n_samples) % n_samples; };

  // A path also leaves the code's own periodic sidelobes, 2 delta samples
  // apart, and they are subtracted with it.
  std::vector<double> autocorrelation(size_t(length), 0.0);
  for (int k = 0; k < length; ++k)
    for (int m = 0; m < length; ++m) autocorrelation[size_t(k)] += double(code[m]) * code[(m + k) % length];
  cir.first_path = cir.peak;
  double earliest = 1e300;
  for (int component = 0; component < 12; ++component) {
    int top = 0;
    for (int i = 1; i < n_samples; ++i)
      if (std::norm(residual[i]) > std::norm(residual[top])) top = i;
    if (std::norm(residual[top]) <= cir.threshold) break;

    double best = -1.0;
    double best_x = top;
    Complex best_gain = 0.0;
    for (int step = -64; step <= 64; ++step) {
      const double x = top + step / 64.0;
      Complex dot = 0.0;
      double norm = 0.0;
      for (int n = top - 2; n <= top + 2; ++n) {
        const double p = shape.pulse((n - x) / 2.0);
        dot += residual[wrap(n)] * p;
        norm += p * p;
      }
      const double score = std::norm(dot) / norm;
      if (score > best) {
        best = score;
        best_x = x;
        best_gain = dot / norm;
      }
    }
    for (int k = 0; k < length; ++k) {
      const double weight = autocorrelation[size_t(k)] / autocorrelation[0];
      if (weight == 0.0) continue;
      const int centre = top + 2 * delta * k;
      for (int n = centre - span; n <= centre + span; ++n)
        residual[wrap(n)] -= best_gain * weight * shape.pulse((n - best_x - 2 * delta * k) / 2.0);
    }

    // position relative to the peak, unwrapped into (peak - N/2, peak + N/2]
    double relative = best_x - cir.peak;
    while (relative > n_samples / 2.0) relative -= n_samples;
    while (relative <= -n_samples / 2.0) relative += n_samples;
    if (relative >= -bound && relative < earliest) {
      earliest = relative;
      cir.first_path = cir.peak + relative;
    }
  }
  return cir;
}

std::vector<Complex> double_receive_cir(const std::vector<Complex>& samples, const DoubleAccumulation& accumulation,
                                        const Trits& code, int delta) {
  constexpr int kD0 = 48;
  const int n_samples = accumulation.sym_samples;
  const int64_t boundary = std::llround(accumulation.boundary);

  // ACCUMULATION
  std::vector<Complex> acc(size_t(n_samples), 0.0);
  for (size_t b = 0; b < accumulation.weights.size(); ++b) {
    const double weight = accumulation.weights[b];
    if (weight == 0.0) continue;
    for (int a = 0; a < n_samples; ++a) {
      const int64_t index = boundary - int64_t(b + 1) * n_samples + a - (a >= n_samples - kD0 ? n_samples : 0);
      if (index < 0 || index >= int64_t(samples.size())) throw std::runtime_error("double model: sample out of range");
      const double turns = accumulation.frequency * double(index);
      acc[size_t(a)] += weight * samples[size_t(index)] * std::polar(1.0, -2.0 * M_PI * (turns - std::floor(turns)));
    }
  }

  // CYCLIC CORRELATION
  std::vector<Complex> taps(size_t(n_samples), 0.0);
  for (int i = 0; i < n_samples; ++i)
    for (size_t m = 0; m < code.size(); ++m)
      if (code[m] != 0) taps[size_t(i)] += double(code[m]) * acc[size_t((i + 2 * delta * int(m)) % n_samples)];
  return taps;
}

}  // namespace eu
