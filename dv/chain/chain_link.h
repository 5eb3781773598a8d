#pragma once

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "eu_channel.h"
#include "eu_frame.h"
#include "chain_fp.h"
#include "eu_target_setting.h"
#include "txts_bench.h"

namespace eu {

constexpr uint64_t kUnitsPerSample = 64;
constexpr int kD0Samples = 48;
constexpr uint64_t kLinkWatchdogCycles = 4000000;
constexpr double kPicoPerUnit = 15.65;
constexpr uint64_t kTransmitterSeed = 0x3B1;
constexpr uint32_t kLinkRxErrors = EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS;
constexpr uint32_t kFixedGainFrontCfg = 0x20100608;  // AGC off at code 32, other fields at reset
constexpr int kLinkSfdLen = 16;
constexpr uint64_t kCirCycles = 12000;
constexpr int64_t kChannelLead = 4;  // cycles from the channel's first sample to the RX_START pulse

// Settle symbols above the first soft value that the rake can give (window
// CFO_PAIRS + 6 at the reset CFO_PAIRS), so every weight comes from the
// settle rule and the decisions, never from the rake start.
constexpr unsigned kSettleSyms = 24;

// CODES AND FRAMES

inline const CodeBook& link_code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

inline TxFrameConfig link_frame(int code_len, int delta_log2, int pre_syms, int sfd_len = kLinkSfdLen) {
  TxFrameConfig config;
  const Trits code = link_code_book().code(code_len);
  const Trits sfd = link_code_book().sfd(sfd_len);
  config.code.assign(code.begin(), code.end());
  config.sfd.assign(sfd.begin(), sfd.end());
  config.delta_log2 = delta_log2;
  config.pre_syms = pre_syms;
  return config;
}

struct Pair {
  int code_len;
  int delta_log2;
};

inline std::string pair_name(const Pair& pair) {
  return std::to_string(pair.code_len) + "_" + std::to_string(1 << pair.delta_log2);
}

const std::vector<Pair> kTargetPairs = {{31, 1}, {31, 2}, {63, 1}, {63, 2}, {127, 1}, {127, 2}};

// TRANSMITTER

struct Burst {
  Trits chips;  // from lane 0 of the first cycle with tx_en
  uint64_t t0 = 0;
  uint64_t rmarker = 0;
  size_t preamble_chips = 0;
};

// One frame sent by a separate eu_top, checked chip by chip against the TX
// model and kept as it left the port
inline bool capture_burst(const TxFrameConfig& frame, int lane, Burst& burst, std::string& why) {
  TxFrameConfig config = frame;
  TsBench tx(kTransmitterSeed + uint64_t(lane), kLinkWatchdogCycles, "transmitter");
  tx.reset();
  tx.write_frame(config, 0);
  tx.read_counter();
  const TxSchedule span = tx_schedule(config);
  const uint64_t first = ts_wrap((tx.counter_at(tx.cycle()) & kCycleTimeMask) + kUnitsPerCycle * 300 +
                                 kUnitsPerChip * uint64_t(lane));
  config.tx_time = ts_wrap(first + kUnitsPerChip * span.span_chips);
  tx.write_tx_time(config.tx_time);
  tx.write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE);
  tx.bench().tx().clear();
  tx.command(EU_CTRL_TX_START);
  if (!tx.run_until([&] { return tx.top().irq != 0; }, 300 + span.port_cycles + 1000)) {
    why = "transmitter gave no TX_DONE";
    return false;
  }

  const std::vector<TxCycle>& seen = tx.bench().tx();
  const std::vector<PortCycle> expected = tx_port_cycles(config);
  if (seen.size() != expected.size()) {
    why = "transmitter sent " + std::to_string(seen.size()) + " cycles, model " + std::to_string(expected.size());
    return false;
  }
  burst.chips.clear();
  for (size_t n = 0; n < seen.size(); ++n) {
    const int chip0 = chip_value(seen[n].chips);
    const int chip1 = chip_value(seen[n].chips >> 2);
    if (seen[n].cycle != seen[0].cycle + n || chip0 != expected[n].chip[0] || chip1 != expected[n].chip[1]) {
      why = "transmitted chips differ from the model at cycle " + std::to_string(n);
      return false;
    }
    burst.chips.push_back(int8_t(chip0));
    burst.chips.push_back(int8_t(chip1));
  }
  const TxSchedule schedule = tx_schedule(config);
  burst.t0 = tx.counter_at(seen[0].cycle);
  burst.rmarker = schedule.rmarker;
  burst.preamble_chips = size_t(schedule.lane) + size_t(config.pre_syms) * size_t(config.symbol_chips());
  if (burst.t0 != schedule.first_cycle) {
    why = "first port cycle not on the scheduled counter";
    return false;
  }
  return tx.healthy();
}

inline const Burst* cached_burst(const TxFrameConfig& frame, int lane, std::string& why) {
  static std::map<std::tuple<int, int, int, int, int>, Burst> cache;
  const auto key = std::make_tuple(frame.code_len(), frame.delta_log2, frame.pre_syms, frame.sfd_len(), lane);
  auto found = cache.find(key);
  if (found != cache.end()) return &found->second;
  Burst burst;
  if (!capture_burst(frame, lane, burst, why)) return nullptr;
  return &cache.emplace(key, burst).first->second;
}

// CHANNEL DRAWS

// Two or three reflections 2 to 30 samples after the direct path, each 1 to
// 20 dB below it with a random phase
inline std::vector<ChannelPath> draw_reflections(Random& random) {
  std::vector<ChannelPath> paths(2 + random.bits(1));
  for (ChannelPath& path : paths) {
    path.delay = random.uniform(2.0, 30.0);
    path.gain = std::polar(std::pow(10.0, -random.uniform(1.0, 20.0) / 20.0), random.uniform(0.0, 2.0 * M_PI));
  }
  return paths;
}

// Noise per rail that puts a single path at a nominal CIR peak-to-noise for
// the given number of accumulated pulses
inline double noise_for_pnr(double amplitude, double pulses, double pnr_db) {
  return amplitude * std::sqrt(pulses / (2.0 * std::pow(10.0, pnr_db / 10.0)));
}

// One oscillator error e (ppm, positive when the remote oscillator runs fast
// against ours) moves the carrier and the sample clock together. The remote
// carrier sits e ppm above ours and its sample period is e ppm shorter.
inline void apply_oscillator(ChannelConfig& channel, double ppm, double carrier_hz) {
  channel.carrier_hz = carrier_hz;
  channel.cfo_ppm = -ppm;
  channel.sco_ppm = ppm;
}

// CARRIER AND TIMING LOOP


struct LoopSetup {
  bool enable = false;
  bool drift_track = false;
  double carrier_hz = 8.0e9;
};

// The loop runs at its reset gains with GAIN_AUTO, which lowers KI for the
// symbol length and raises the KI of the STS sets at spacing 8. The carrier
// reciprocal is R = 2^21 998.4e6 1e6 / (256 f_c) in u11.21.
inline void program_loop(TsBench& ts, const LoopSetup& loop, int sym_samples) {
  (void)sym_samples;
  const double recip = std::ldexp(SAMPLE_RATE_HZ * 1e6 / (256.0 * loop.carrier_hz), EU_LOOP_RECIP_FRAC_BITS);
  ts.write(EU_REG_LOOP_RECIP, uint32_t(std::llround(recip)));
  ts.write(EU_REG_LOOP_CFG, (loop.enable ? EU_LOOP_CFG_ENABLE : 0u) | (loop.drift_track ? EU_LOOP_CFG_DRIFT_TRACK : 0u) |
                                EU_LOOP_CFG_GAIN_AUTO);
}

// RECEIVER

struct LinkSetup {
  ChannelConfig channel;
  uint32_t rx_ant_dly = 0;
  uint32_t sfd_timeout = 96;
  unsigned settle_syms = kSettleSyms;
  LinkFpConfig fp;
  int64_t arrival_cycles = 400;  // first chip this long after the arm
  bool record = true;            // keep the ADC samples for the double model
  LoopSetup loop;  // programmed only when enabled
  bool target_setting = false;  // FRONT_CFG, PCIR_CFG and FP_PRE_CFG at reset, loop from target_loop_cfg()
};

struct LinkOutcome {
  bool done = false;
  bool detected = false;
  uint32_t events = 0;
  uint64_t detect_cycle = 0;  // first cycle with irq high from DETECT
  uint64_t rx_ts = 0;
  uint32_t pre_fp = 0;
  uint64_t boundary = 0;  // T(B) taken back out of RX_TS and PRE_FP
  double expected = 0;    // true RX timestamp of the direct path, units
  double error = 0;
  std::string why;
};

// The tail sits half a symbol from the reference path at N - D0, where a
// single path leaves only noise and the reflections of the target channel
// never reach. A 16-tap tail is used where 32 taps would reach the path.
inline LinkFpConfig link_fp_config(int sym_samples) {
  LinkFpConfig fp;
  fp.tail_log2 = sym_samples >= 124 ? 5 : 4;
  const int reference = sym_samples - kD0Samples;
  fp.tail_start = unsigned((reference + sym_samples / 2 - (1 << fp.tail_log2) / 2) % sym_samples);
  return fp;
}

class LinkReceiver {
 public:
  LinkReceiver(uint64_t seed, const LinkSetup& setup, const std::string& name)
      : ts_(seed, kLinkWatchdogCycles, name), setup_(setup) {
    channel_ = std::make_unique<Channel>(setup.channel, seed * 977 + 3);
  }

  TsBench& ts() { return ts_; }
  Channel& channel() { return *channel_; }
  const std::vector<Complex>& recorded() const { return recorded_; }
  const std::vector<int>& recorded_codes() const { return recorded_codes_; }
  double attach_time() const { return double(ts_.counter_at(attach_cycle_)); }

  void start(const TxFrameConfig& frame) {
    frame_ = frame;
    ts_.reset();
    ts_.write_frame(frame, 0);
    const bool bench = !setup_.target_setting;
    if (bench) ts_.write(EU_REG_FRONT_CFG, kFixedGainFrontCfg);
    ts_.write(EU_REG_RX_ANT_DLY, setup_.rx_ant_dly);
    ts_.write(EU_REG_SFD_TIMEOUT, setup_.sfd_timeout);
    if (bench) {
      ts_.write(EU_REG_PCIR_CFG, setup_.settle_syms << EU_PCIR_CFG_SETTLE_SYMS_SHIFT);
      ts_.write(EU_REG_FP_PRE_CFG, setup_.fp.thresh_mult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT |
                                       setup_.fp.sidelobe_shift << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                       setup_.fp.bound << EU_FP_PRE_CFG_BOUND_SHIFT);
    }
    ts_.write(EU_REG_FP_PRE_TAIL, setup_.fp.tail_start << EU_FP_PRE_TAIL_START_SHIFT |
                                      setup_.fp.tail_log2 << EU_FP_PRE_TAIL_LOG2_SHIFT);
    if (setup_.loop.enable && bench) program_loop(ts_, setup_.loop, frame.sym_samples());
    if (setup_.loop.enable && !bench) {
      ts_.write(EU_REG_LOOP_RECIP, target_loop_recip(setup_.loop.carrier_hz));
      ts_.write(EU_REG_LOOP_CFG, target_loop_cfg(false));
    }
    ts_.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT | kLinkRxErrors);
    ts_.read_counter();
    ts_.clear_irq();

    // The channel starts a fixed number of cycles ahead of the RX_START pulse,
    // so the noise that meets the frame does not depend on the APB timing.
    attach_cycle_ = ts_.cycle();
    recorded_.clear();
    recorded_codes_.clear();
    channel_->record(setup_.record ? &recorded_ : nullptr);
    channel_->record_codes(setup_.record ? &recorded_codes_ : nullptr);
    ts_.bench().attach(channel_.get(), int64_t(attach_cycle_));
    ts_.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
    arm_cycle_ = ts_.command(EU_CTRL_RX_START);
    if (arm_cycle_ != attach_cycle_ + uint64_t(kChannelLead))
      ts_.fail("RX_START pulse %" PRIu64 " cycles after the channel start", arm_cycle_ - attach_cycle_);
  }

  // The burst's first chip reaches the antenna the given number of cycles
  // after the arm. Returns the true RX timestamp of the direct path.
  double send(const Burst& burst) {
    const double start =
        4.0 * double(int64_t(arm_cycle_) + setup_.arrival_cycles - int64_t(attach_cycle_)) + 0.5;
    channel_->transmit(burst.chips, start, burst.preamble_chips);
    const double rmarker_offset = double(ts_wrap(burst.rmarker - burst.t0));
    const double transmitted = 64.0 * (start + channel_->first_path_delay()) + rmarker_offset;
    const double arrival = attach_time() + transmitted / (1.0 + setup_.channel.sco_ppm * 1e-6);
    return rx_truth(arrival, setup_.rx_ant_dly);
  }

  // Detection, then CIR_DONE or an RX error
  LinkOutcome finish(double expected, uint64_t limit) {
    LinkOutcome outcome;
    outcome.expected = expected;
    const uint64_t begin = ts_.cycle();
    if (!ts_.run_until([&] { return ts_.top().irq != 0; }, limit)) {
      outcome.why = "no detection within " + std::to_string(limit) + " cycles";
      return outcome;
    }
    outcome.detect_cycle = ts_.cycle();
    const uint32_t first = ts_.irq_status();
    outcome.detected = (first & EU_IRQ_DETECT) != 0;
    ts_.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kLinkRxErrors);
    ts_.write(EU_REG_IRQ_STATUS, EU_IRQ_DETECT);
    const uint64_t used = ts_.cycle() - begin;
    const bool ended = ts_.run_until([&] { return ts_.top().irq != 0; }, limit > used ? limit - used : 1);
    ts_.run(4);
    outcome.events = ts_.irq_status() | first;
    outcome.rx_ts = ts_.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_fp = ts_.read(EU_REG_PRE_FP);
    outcome.done = ended && outcome.detected && (outcome.events & EU_IRQ_CIR_DONE) &&
                   (outcome.events & EU_IRQ_RX_DONE);
    outcome.error = ts_error(outcome.rx_ts, expected);
    const uint64_t first_path = outcome.pre_fp & EU_PRE_FP_INDEX_MASK;
    outcome.boundary = ts_wrap(outcome.rx_ts + setup_.rx_ant_dly - first_path +
                               kUnitsPerSample * uint64_t(frame_.sym_samples()));
    if (!ended) outcome.why = "no CIR_DONE within " + std::to_string(limit) + " cycles";
    else if (!outcome.done) outcome.why = "events 0x" + hex(outcome.events);
    return outcome;
  }

  LinkOutcome run(const Burst& burst) {
    const double expected = send(burst);
    return finish(expected, uint64_t(setup_.arrival_cycles) + burst.chips.size() / 2 + kCirCycles);
  }

  // Channel sample index of a receiver time in units
  double sample_of(uint64_t time) const {
    return double(ts_signed(time - uint64_t(std::llround(attach_time())))) / double(kUnitsPerSample);
  }

  Complex tap(int index) {
    const double i = double(int32_t(ts_.read(uint16_t(EU_TAP_I(index)))));
    const double q = double(int32_t(ts_.read(uint16_t(EU_TAP_Q(index)))));
    return Complex(i, q);
  }

  // Peak tap power and the mean power over the programmed tail
  void peak_and_noise(uint32_t pre_fp, double& peak_power, double& noise_power) {
    const int size = frame_.sym_samples();
    int tail_log2 = int(setup_.fp.tail_log2);
    while ((1 << tail_log2) > size) --tail_log2;
    double noise = 0;
    for (int d = 0; d < (1 << tail_log2); ++d) noise += std::norm(tap(int((setup_.fp.tail_start + d) % size)));
    noise_power = std::max(noise / double(1 << tail_log2), 1.0);
    peak_power = std::norm(tap(int((pre_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT)));
  }

  std::vector<Complex> taps() {
    std::vector<Complex> cir(size_t(frame_.sym_samples()));
    for (int n = 0; n < frame_.sym_samples(); ++n) cir[size_t(n)] = tap(n);
    return cir;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%03x", value);
    return text;
  }

 private:
  TsBench ts_;
  LinkSetup setup_;
  TxFrameConfig frame_;
  std::unique_ptr<Channel> channel_;
  std::vector<Complex> recorded_;
  std::vector<int> recorded_codes_;
  uint64_t attach_cycle_ = 0;
  uint64_t arm_cycle_ = 0;
};

// TALLIES

struct Tally {
  int count = 0;
  double sum = 0;
  double square = 0;
  double worst = 0;

  void add(double value) {
    ++count;
    sum += value;
    square += value * value;
    if (std::fabs(value) > std::fabs(worst)) worst = value;
  }
  double mean() const { return count ? sum / count : 0.0; }
  double rms() const { return count ? std::sqrt(square / count) : 0.0; }
};

}  // namespace eu
