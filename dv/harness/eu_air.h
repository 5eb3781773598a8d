#pragma once

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Veu_top.h"
#include "eu_apb.h"
#include "eu_channel.h"
#include "eu_random.h"
#include "eu_watchdog.h"

namespace eu {

// True time is counted in nominal samples (1 / 998.4 MHz).
struct AirNodeConfig {
  double ppm = 0.0;          // oscillator error, positive when fast
  double start = 0.0;        // true time of cycle 0
  double noise_sigma = 1.0;  // per rail, LSB at the reference gain
  std::string name = "node";
};

struct AirPath {
  double delay = 0.0;  // true samples, antenna to antenna
  Complex gain = 1.0;
};

struct AirBurst {
  double start = 0.0;      // receiver sample count of chip 0
  double amplitude = 0.0;  // relative to the link's unit-gain path
  std::vector<int8_t> chips;
};

class Air;

class AirNode {
 public:
  AirNode(Air& air, int index, const AirNodeConfig& config, uint64_t seed, uint64_t watchdog_cycles);
  ~AirNode() { top_->final(); }

  Veu_top& top() { return *top_; }
  ApbDriver& apb() { return *apb_; }
  Watchdog& watchdog() { return watchdog_; }
  const AirNodeConfig& config() const { return config_; }
  uint64_t cycle() const { return cycle_; }
  bool hung() const { return watchdog_.expired(); }
  bool assertion_failed() const { return context_->gotError(); }

  // true time of a sample count on this oscillator, and back
  double true_time(double samples) const { return config_.start + samples / rate(); }
  double samples_at(double time) const { return (time - config_.start) * rate(); }
  double next_time() const { return true_time(4.0 * double(cycle_)); }
  double rate() const { return 1.0 + config_.ppm * 1e-6; }

  // Port cycles with tx_en high, grouped into frames of consecutive cycles
  struct TxFrame {
    uint64_t first_cycle = 0;
    std::vector<int8_t> chips;  // lane 0 of the first cycle first
    uint64_t last_cycle() const { return first_cycle + chips.size() / 2 - 1; }
  };
  const std::vector<TxFrame>& sent() const { return sent_; }

  // called after every clock edge of this instance
  void set_monitor(std::function<void()> monitor) { monitor_ = std::move(monitor); }

  void reset(int cycles);

 private:
  friend class Air;
  void tick();  // this instance only, ADC pins set from the air

  Air& air_;
  int index_;
  AirNodeConfig config_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Veu_top> top_;
  std::unique_ptr<ApbDriver> apb_;
  Random noise_;
  Watchdog watchdog_;
  uint64_t cycle_ = 0;
  std::vector<TxFrame> sent_;
  std::function<void()> monitor_;
};

// Every instance runs on its own oscillator, so its cycles fall at their own
// true times, and the air always steps the instance that is due next. A
// sender's chips reach a receiver over the paths of their link, resampled
// onto the receiver's clock and turned by the carrier difference.
class Air {
 public:
  explicit Air(const ChannelConfig& pulse_config = ChannelConfig()) : shape_(pulse_config, 1) {}

  AirNode& add(const AirNodeConfig& config, uint64_t seed, uint64_t watchdog_cycles) {
    nodes_.emplace_back(new AirNode(*this, int(nodes_.size()), config, seed, watchdog_cycles));
    links_.resize(nodes_.size() * nodes_.size());
    extra_.resize(nodes_.size());
    return *nodes_.back();
  }
  AirNode& node(int index) { return *nodes_[size_t(index)]; }
  size_t size() const { return nodes_.size(); }

  // Paths from one antenna to another, with a carrier phase and an amplitude
  // scale that a test can change between frames (zero mutes the link)
  void connect(int from, int to, const std::vector<AirPath>& paths, double phase) {
    Link& link = links_[index(from, to)];
    link.paths = paths;
    link.phase = phase;
    link.connected = true;
  }
  void set_scale(int from, int to, double scale) { links_[index(from, to)].scale = scale; }

  // Extra signal heard only by one receiver, for example a noise burst
  void add_burst(int to, const AirBurst& burst) { extra_[size_t(to)].push_back(burst); }

  // Nominal amplitude of a unit-gain path, LSB at the reference gain
  void set_amplitude(double amplitude) { amplitude_ = amplitude; }
  double amplitude() const { return amplitude_; }
  double carrier_hz() const { return carrier_hz_; }
  void set_carrier(double hz) { carrier_hz_ = hz; }

  // Advance every instance that is due before the given one, then tick it.
  void step(int node_index) {
    AirNode& target = node(node_index);
    for (;;) {
      AirNode* due = nullptr;
      for (auto& other : nodes_)
        if (other.get() != &target && other->next_time() < target.next_time() &&
            (!due || other->next_time() < due->next_time()))
          due = other.get();
      if (!due) break;
      due->tick();
    }
    target.tick();
  }

  // Run until the condition holds or the given instance has run limit cycles
  bool run_until(int node_index, const std::function<bool()>& done, uint64_t limit) {
    AirNode& target = node(node_index);
    const uint64_t end = target.cycle() + limit;
    for (;;) {
      target.top().eval();
      if (done()) return true;
      if (target.cycle() >= end || any_hung()) return false;
      step(node_index);
    }
  }
  void run(int node_index, uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && !any_hung(); ++n) step(node_index);
  }

  bool any_hung() const {
    for (const auto& node : nodes_)
      if (node->hung()) return true;
    return false;
  }

  // ADC samples of one receiver cycle, earliest lane first, before gain
  void render(const AirNode& receiver, uint64_t cycle, Complex samples[4]) const;

  // Shortest path of any link, which must leave room for the pulse tails
  // because a sender's chips are known only up to the present
  double shortest_path() const {
    double shortest = 1e300;
    for (const Link& link : links_)
      for (const AirPath& path : link.paths) shortest = std::min(shortest, path.delay);
    return shortest;
  }
  static constexpr double kCausalSamples = 24.0;

  const Channel& shape() const { return shape_; }

 private:
  struct Link {
    bool connected = false;
    std::vector<AirPath> paths;
    double phase = 0.0;
    double scale = 1.0;
  };
  size_t index(int from, int to) const { return size_t(from) * nodes_.size() + size_t(to); }

  Complex burst_sum(const std::vector<int8_t>& chips, double position, double span) const;

  std::vector<std::unique_ptr<AirNode>> nodes_;
  std::vector<Link> links_;
  std::vector<std::vector<AirBurst>> extra_;
  Channel shape_;
  double amplitude_ = 8.0;
  double carrier_hz_ = 8.0e9;
};

// IMPLEMENTATION

inline AirNode::AirNode(Air& air, int index, const AirNodeConfig& config, uint64_t seed,
                        uint64_t watchdog_cycles)
    : air_(air),
      index_(index),
      config_(config),
      context_(new VerilatedContext),
      noise_(seed * 2654435761u + 17),
      watchdog_(watchdog_cycles) {
  context_->randReset(0);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  context_->assertOn(true);
  context_->fatalOnError(false);
  top_.reset(new Veu_top(context_.get(), config.name.c_str()));
  ApbPins pins{&top_->psel,   &top_->penable, &top_->pwrite, &top_->paddr,
               &top_->pwdata, &top_->pstrb,   &top_->pprot,  &top_->prdata,
               &top_->pready, &top_->pslverr};
  apb_.reset(new ApbDriver(pins, [this] { top_->eval(); }, [this] { air_.step(index_); }));
  apb_->idle();
  watchdog_.arm(watchdog_cycles, config.name);
  top_->clk = 0;
  top_->rst_n = 0;
  top_->adc_valid = 1;
  top_->adc_i = 0;
  top_->adc_q = 0;
  top_->pll_lock = 1;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pprot = 0;
  top_->eval();
}

inline void AirNode::reset(int cycles) {
  top_->rst_n = 0;
  for (int n = 0; n < cycles; ++n) air_.step(index_);
  top_->rst_n = 1;
}

inline void AirNode::tick() {
  Complex samples[4];
  air_.render(*this, cycle_, samples);
  const double gain = air_.shape().gain(top_->agc_code);
  uint32_t adc_i = 0;
  uint32_t adc_q = 0;
  for (int lane = 0; lane < 4; ++lane) {
    Complex value = samples[lane];
    if (config_.noise_sigma > 0.0) {
      const double re = noise_.gauss();
      const double im = noise_.gauss();
      value += config_.noise_sigma * Complex(re, im);
    }
    value *= gain;
    adc_i |= uint32_t(Channel::quantize(value.real(), 6) & 0x3F) << (6 * lane);
    adc_q |= uint32_t(Channel::quantize(value.imag(), 6) & 0x3F) << (6 * lane);
  }
  top_->adc_i = adc_i;
  top_->adc_q = adc_q;
  top_->eval();

  if (top_->tx_en) {
    if (sent_.empty() || sent_.back().last_cycle() + 1 != cycle_) sent_.push_back(TxFrame{cycle_, {}});
    for (int lane = 0; lane < 2; ++lane) {
      const unsigned bits = (top_->tx_chip >> (2 * lane)) & 3;
      sent_.back().chips.push_back(int8_t(bits == 1 ? 1 : bits == 3 ? -1 : 0));
    }
  }
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycle_;
  watchdog_.tick();
  if (monitor_) monitor_();
}

inline Complex Air::burst_sum(const std::vector<int8_t>& chips, double position, double span) const {
  // position in chips from chip 0 of the burst
  const double low = std::max(0.0, std::ceil(position - span));
  const double high = std::min(double(chips.size()) - 1.0, std::floor(position + span));
  double sum = 0.0;
  for (double c = low; c <= high; c += 1.0) {
    const int8_t chip = chips[size_t(c)];
    if (chip != 0) sum += chip * shape_.pulse(position - c);
  }
  return sum;
}

inline void Air::render(const AirNode& receiver, uint64_t cycle, Complex samples[4]) const {
  const double span = shape_.config().pulse_span_chips;
  for (int lane = 0; lane < 4; ++lane) samples[lane] = 0.0;
  const size_t count = nodes_.size();
  for (size_t from = 0; from < count; ++from) {
    const Link& link = links_[from * count + size_t(receiver.index_)];
    if (!link.connected || link.scale == 0.0) continue;
    const AirNode& sender = *nodes_[from];
    if (sender.sent_.empty()) continue;
    const double offset_hz = (sender.config_.ppm - receiver.config_.ppm) * 1e-6 * carrier_hz_;
    for (int lane = 0; lane < 4; ++lane) {
      const double time = receiver.true_time(4.0 * double(cycle) + lane);
      Complex sum = 0.0;
      for (const AirPath& path : link.paths) {
        const double sent_at = sender.samples_at(time - path.delay);  // sender samples
        for (auto frame = sender.sent_.rbegin(); frame != sender.sent_.rend(); ++frame) {
          const double first = 4.0 * double(frame->first_cycle);
          const double position = (sent_at - first) / 2.0;
          if (position > double(frame->chips.size()) + span) break;
          if (position < -span) continue;
          sum += path.gain * burst_sum(frame->chips, position, span);
          break;
        }
      }
      const double angle = link.phase + 2.0 * M_PI * offset_hz * time / SAMPLE_RATE_HZ;
      samples[lane] += link.scale * amplitude_ * sum * Complex(std::cos(angle), std::sin(angle));
    }
  }
  for (const AirBurst& burst : extra_[size_t(receiver.index_)]) {
    for (int lane = 0; lane < 4; ++lane) {
      const double position = (4.0 * double(cycle) + lane - burst.start) / 2.0;
      if (position < -span || position > double(burst.chips.size()) + span) continue;
      samples[lane] += burst.amplitude * amplitude_ * burst_sum(burst.chips, position, span);
    }
  }
}

}  // namespace eu
