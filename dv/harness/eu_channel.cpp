#include "eu_channel.h"

#include <algorithm>
#include <cmath>

namespace eu {

namespace {
constexpr int TABLE_PER_CHIP = 1024;

double raised_cosine(double x, double beta) {
  if (std::fabs(x) < 1e-12) return 1.0;
  const double sinc = std::sin(M_PI * x) / (M_PI * x);
  const double edge = 2.0 * beta * x;
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) return M_PI / 4.0 * sinc;
  return sinc * std::cos(M_PI * beta * x) / (1.0 - edge * edge);
}
}  // namespace

Channel::Channel(const ChannelConfig& config, uint64_t seed) : config_(config), random_(seed) {
  const int span = config_.pulse_span_chips;
  table_step_ = 1.0 / TABLE_PER_CHIP;
  pulse_table_.resize(size_t(2 * span * TABLE_PER_CHIP + 2));
  for (size_t n = 0; n < pulse_table_.size(); ++n) {
    const double x = -span + double(n) * table_step_;
    // Hann taper keeps the truncated tails from ringing
    const double taper = 0.5 + 0.5 * std::cos(M_PI * x / span);
    pulse_table_[n] = std::fabs(x) >= span ? 0.0 : raised_cosine(x, config_.rolloff) * taper;
  }
}

double Channel::pulse(double chips) const {
  const double position = (chips + config_.pulse_span_chips) / table_step_;
  if (position <= 0.0 || position >= double(pulse_table_.size() - 1)) return 0.0;
  const size_t index = size_t(position);
  const double fraction = position - double(index);
  return pulse_table_[index] + fraction * (pulse_table_[index + 1] - pulse_table_[index]);
}

void Channel::transmit(const Trits& chips, double start, size_t preamble_chips) {
  bursts_.push_back(Burst{chips, start, preamble_chips, false, 1.0});
}

void Channel::inject(const Trits& chips, double start, Complex gain) {
  bursts_.push_back(Burst{chips, start, 0, true, gain});
}

void Channel::transmit_from(const Emitter& emitter, const Trits& chips, double start, size_t first, size_t last) {
  emitters_.push_back(emitter);
  Burst burst{chips, start, 0, false, 1.0};
  burst.emitter = int(emitters_.size()) - 1;
  burst.first = first;
  burst.last = std::min(last, chips.size());
  bursts_.push_back(std::move(burst));
}

void Channel::clear() {
  bursts_.clear();
  emitters_.clear();
}

Complex Channel::shaped(const Burst& burst, double t, size_t first, size_t last) const {
  const double centre = (t - burst.start) / 2.0;
  const double span = config_.pulse_span_chips;
  const double low = std::max(double(first), std::ceil(centre - span));
  const double high = std::min(double(last) - 1.0, std::floor(centre + span));
  double sum = 0.0;
  for (double c = low; c <= high; c += 1.0) {
    const int8_t chip = burst.chips[size_t(c)];
    if (chip != 0) sum += chip * pulse(centre - c);
  }
  return sum;
}

double Channel::arrival(double t) const {
  return (t + first_path_delay()) / (1.0 + config_.sco_ppm * 1e-6);
}

double Channel::first_path_delay() const {
  double earliest = 1e300;
  for (const auto& path : config_.paths) earliest = std::min(earliest, path.delay);
  return earliest;
}

Complex Channel::clean(double k) const {
  const double t = k * (1.0 + config_.sco_ppm * 1e-6);
  const double seconds = k / SAMPLE_RATE_HZ;
  Complex sum = 0.0;
  Complex own = 0.0;  // emitters, already turned by their own carrier offset
  for (const auto& burst : bursts_) {
    const size_t total = burst.chips.size();
    if (burst.emitter >= 0) {
      const Emitter& emitter = emitters_[size_t(burst.emitter)];
      const double pivot = emitter.pivot * (1.0 + config_.sco_ppm * 1e-6);
      const double own_time = pivot + (t - pivot) * (1.0 + emitter.ppm * 1e-6);
      Complex paths = 0.0;
      for (const auto& path : emitter.paths)
        paths += path.gain * shaped(burst, own_time - path.delay, burst.first, burst.last);
      // a carrier above the genuine one turns the baseband positive
      const double angle = emitter.phase + 2.0 * M_PI * emitter.ppm * 1e-6 * config_.carrier_hz * seconds;
      own += paths * Complex(std::cos(angle), std::sin(angle));
      continue;
    }
    if (burst.single) {
      sum += burst.gain * shaped(burst, t - first_path_delay(), 0, total);
      continue;
    }
    const size_t genuine_first = config_.attack == Attack::Replace ? burst.preamble_chips : 0;
    for (const auto& path : config_.paths) sum += path.gain * shaped(burst, t - path.delay, genuine_first, total);
    if (config_.attack != Attack::None) {
      const double delay = first_path_delay() - config_.attack_advance;
      sum += config_.attack_gain * shaped(burst, t - delay, 0, burst.preamble_chips);
    }
  }
  sum += own;
  const double offset_hz = config_.cfo_ppm * 1e-6 * config_.carrier_hz;
  // the receiver mixes with a carrier offset_hz too high, so the baseband turns negative
  const double angle = config_.phase - 2.0 * M_PI * offset_hz * seconds;
  return config_.amplitude * sum * Complex(std::cos(angle), std::sin(angle));
}

Complex Channel::sample_at(double k) {
  Complex value = clean(k);
  if (config_.noise_sigma > 0.0) {
    const double re = random_.gauss();
    const double im = random_.gauss();
    value += config_.noise_sigma * Complex(re, im);
  }
  return value;
}

double Channel::gain(int agc_code) const {
  return std::pow(10.0, (agc_code - config_.gain_ref_code) * config_.gain_db_per_step / 20.0);
}

int Channel::quantize(double value, int bits) {
  const int high = (1 << (bits - 1)) - 1;
  const int low = -(1 << (bits - 1));
  const double rounded = std::floor(value + 0.5);
  return int(std::clamp(rounded, double(low), double(high)));
}

void Channel::adc_cycle(int64_t cycle, int agc_code, uint32_t& adc_i, uint32_t& adc_q) {
  const double g = gain(agc_code);
  if (code_recording_) code_recording_->push_back(agc_code);
  adc_i = 0;
  adc_q = 0;
  for (int lane = 0; lane < 4; ++lane) {
    const Complex value = g * sample(4 * cycle + lane);
    if (recording_) recording_->push_back(value);
    adc_i |= uint32_t(quantize(value.real(), 6) & 0x3F) << (6 * lane);
    adc_q |= uint32_t(quantize(value.imag(), 6) & 0x3F) << (6 * lane);
  }
}

}  // namespace eu
