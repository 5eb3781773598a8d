#pragma once

#include <complex>
#include <cstdint>
#include <vector>

#include "eu_frame.h"
#include "eu_random.h"

namespace eu {

using Complex = std::complex<double>;

constexpr double SAMPLE_RATE_HZ = 998.4e6;
constexpr double UNITS_PER_SAMPLE = 64.0;

struct ChannelPath {
  double delay = 0.0;  // samples
  Complex gain = 1.0;
};

enum class Attack { None, Overlay, Replace };

struct ChannelConfig {
  std::vector<ChannelPath> paths{ChannelPath{}};
  double amplitude = 8.0;    // pulse peak of a unit-gain path, LSB at the reference gain
  double noise_sigma = 0.0;  // per rail, LSB at the reference gain
  double carrier_hz = 8.0e9;
  double cfo_ppm = 0.0;  // receiver carrier above the transmitter, in ppm of the carrier
  double sco_ppm = 0.0;  // receiver sample period longer than the transmitter's, in ppm
  double phase = 0.0;    // carrier phase at receiver sample 0, radians
  double rolloff = 0.5;  // raised-cosine pulse
  int pulse_span_chips = 8;

  // front-end gain
  double gain_db_per_step = 1.0;
  int gain_ref_code = 32;

  // attacker copy of the preamble, on its own single path
  Attack attack = Attack::None;
  double attack_advance = 0.0;  // samples ahead of the earliest genuine path
  Complex attack_gain = 1.0;
};

// A transmitter with its own multipath and oscillator, such as a relay that
// builds the preamble itself. Its carrier and sample clock run ppm above the
// genuine transmitter's, and both clocks agree at receiver sample pivot.
struct Emitter {
  std::vector<ChannelPath> paths{ChannelPath{}};  // delays in samples
  double ppm = 0.0;
  double pivot = 0.0;
  double phase = 0.0;  // radians, added to the genuine carrier phase
};

class Channel {
 public:
  Channel(const ChannelConfig& config, uint64_t seed);

  // Chip 0 is centred at transmitter time start (samples), chips 2 samples apart.
  void transmit(const Trits& chips, double start, size_t preamble_chips);
  // Attacker burst on a single path at the earliest genuine delay, with no
  // multipath and no preamble copy
  void inject(const Trits& chips, double start, Complex gain);
  // Chips first to last - 1 of a burst through an emitter's own paths and
  // oscillator, with chip 0 centred at transmitter time start
  void transmit_from(const Emitter& emitter, const Trits& chips, double start, size_t first, size_t last);
  void clear();

  // Receiver sample k before the front-end gain, with noise. Noise is drawn in
  // call order, so samples should be requested once each, in order.
  Complex sample(int64_t k) { return sample_at(double(k)); }
  Complex sample_at(double k);
  Complex clean(double k) const;

  // Four 6-bit ADC lanes of a cycle, earliest in the lowest field.
  void adc_cycle(int64_t cycle, int agc_code, uint32_t& adc_i, uint32_t& adc_q);

  // keep every ADC sample before quantization, gain included
  void record(std::vector<Complex>* sink) { recording_ = sink; }
  void record_codes(std::vector<int>* sink) { code_recording_ = sink; }  // agc_code of every ADC cycle

  double gain(int agc_code) const;
  static int quantize(double value, int bits);

  // Receiver sample index at which the earliest genuine path of transmitter
  // time t arrives.
  double arrival(double t) const;
  double first_path_delay() const;

  const ChannelConfig& config() const { return config_; }
  double pulse(double chips) const;

 private:
  struct Burst {
    Trits chips;
    double start;
    size_t preamble_chips;
    bool single = false;
    Complex gain = 1.0;
    int emitter = -1;
    size_t first = 0;
    size_t last = 0;
  };

  Complex shaped(const Burst& burst, double t, size_t first, size_t last) const;

  ChannelConfig config_;
  Random random_;
  std::vector<Burst> bursts_;
  std::vector<Emitter> emitters_;
  std::vector<double> pulse_table_;
  std::vector<Complex>* recording_ = nullptr;
  std::vector<int>* code_recording_ = nullptr;
  double table_step_;
};

}  // namespace eu
