#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <sstream>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "eu_frame.h"
#include "eu_target_setting.h"
#include "txts_bench.h"

using namespace eu;

namespace {

constexpr uint64_t kWatchdogCycles = 2000000;
constexpr double kPicoPerUnit = 15.65;
constexpr double kTargetPs = 60.0;
constexpr int kD0 = 48;
constexpr uint64_t kTransmitterSeed = 0x7C5;
constexpr uint32_t kRxErrors = EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS;
constexpr uint32_t kFrontCfgFixedGain = EU_REG_FRONT_CFG_RESET & ~EU_FRONT_CFG_AGC_ENABLE_MASK;  // code 32
constexpr unsigned kSidelobeShiftReset =
    (EU_REG_FP_PRE_CFG_RESET & EU_FP_PRE_CFG_SIDELOBE_SHIFT_MASK) >> EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT;
constexpr int64_t kChannelLead = 4;  // cycles from the channel's first sample to the RX_START pulse
constexpr double kSendOffset = 0.5;  // samples from a cycle's first sample to burst chip 0 at zero delay
constexpr int kGuardTaps = 4;  // taps after a crossing that the guard looks at

// A single path with little noise must meet the 60 ps RMS target on its own,
// because nothing averages it: 60 ps is 3.8 units, so 4 units is the bound.
constexpr double kDirectedBoundUnits = 4.0;

// A 16-value pattern puts the first SFD score after the first channel-estimate
// update at window CFO_PAIRS + 5. The 8-value pattern at reset values runs as
// its own case.
constexpr int kLinkSfdLen = 16;

// Symbols of the preamble whose pulses set the noise for a peak-to-noise,
// nominal or the channel's truth. The measured figure is reported.
constexpr double kNominalAccSyms = 64.0;

// TRANSMIT SIDE

struct Burst {
  Trits chips;        // from lane 0 of the first cycle with tx_en
  uint64_t t0 = 0;    // transmitter counter of that lane
  uint64_t rmarker = 0;
  size_t preamble_chips = 0;
};

const CodeBook& code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

TxFrameConfig link_frame(int code_len, int delta_log2, int pre_syms, int sfd_len) {
  TxFrameConfig config;
  const Trits code = code_book().code(code_len);
  const Trits sfd = code_book().sfd(sfd_len);
  config.code.assign(code.begin(), code.end());
  config.sfd.assign(sfd.begin(), sfd.end());
  config.delta_log2 = delta_log2;
  config.pre_syms = pre_syms;
  return config;
}

struct TransmitterDraw {
  uint32_t tx_ant_dly = 0;
  int lane = 0;
};

TransmitterDraw transmitter_draw(uint64_t seed) {
  Random random(seed ^ kTransmitterSeed);
  TransmitterDraw draw;
  draw.tx_ant_dly = uint32_t(random.bits(12));
  draw.lane = int(random.bits(1));
  return draw;
}

// Send one frame from a separate eu_top and keep its chips as they left the port.
bool capture_frame(uint64_t seed, TxFrameConfig config, Burst& burst, std::string& why) {
  TsBench tx(seed ^ kTransmitterSeed, kWatchdogCycles, "transmitter");
  tx.reset();
  const TransmitterDraw draw = transmitter_draw(seed);
  config.tx_ant_dly = draw.tx_ant_dly;
  tx.write_frame(config, 0);
  tx.read_counter();
  const TxSchedule span = tx_schedule(config);
  const uint64_t first = ts_wrap((tx.counter_at(tx.cycle()) & kCycleTimeMask) + kUnitsPerCycle * 300 +
                                 kUnitsPerChip * uint64_t(draw.lane));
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
    if (seen[n].cycle != seen[0].cycle + n) {
      why = "gap in the transmitted cycles";
      return false;
    }
    const int chip0 = chip_value(seen[n].chips);
    const int chip1 = chip_value(seen[n].chips >> 2);
    if (chip0 != expected[n].chip[0] || chip1 != expected[n].chip[1]) {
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
  tx.run(8);
  if (tx.read_ts(EU_REG_TX_TS_LO) != schedule.tx_ts) {
    why = "transmitter TX_TS differs from the model";
    return false;
  }
  return tx.healthy();
}

// The chips depend only on the frame and the start lane, so a burst is sent
// once per process and reused.
const Burst* frame_burst(uint64_t seed, const TxFrameConfig& config, std::string& why) {
  static std::map<std::tuple<int, int, int, std::vector<int>, int>, Burst> cache;
  const auto key = std::make_tuple(config.code_len(), config.delta_log2, config.pre_syms, config.sfd,
                                   transmitter_draw(seed).lane);
  auto found = cache.find(key);
  if (found != cache.end()) return &found->second;
  Burst burst;
  if (!capture_frame(seed, config, burst, why)) return nullptr;
  return &cache.emplace(key, burst).first->second;
}

// RECEIVE SIDE

struct LinkOptions {
  double delay = 40.25;  // samples, direct path
  std::vector<ChannelPath> echoes;  // delay relative to the direct path
  double amplitude = 10.0;
  double noise_sigma = 1.0;  // dithers the 6-bit ADC and gives the noise floor
  double phase = 0.3;
  unsigned sidelobe_shift = kSidelobeShiftReset;
  uint32_t rx_ant_dly = 0;
  uint32_t sfd_timeout = 96;
  int64_t arrival_cycles = 400;  // first chip this long after RX_START
  bool load_counter = false;
  uint64_t counter_value = 0;
  double cfo_ppm = 0.0;
  double sco_ppm = 0.0;
  int32_t drift = 0;  // DRIFT, 2^-24 sample per sample
  bool reference_on_any_path = false;  // acquisition may track any of the paths
  uint32_t loop_cfg = 0;  // LOOP_CFG, left at reset when 0
  uint32_t front_cfg = EU_REG_FRONT_CFG_RESET;
  bool offset_search = true;  // SFD_CFG OFFSET_EN
  double reference_shift = 0.0;  // samples the tracked path lies before the grid at B
  double gain_db_per_step = 1.0;  // front-end gain against agc_code, 0 holds it fixed
  double carrier_hz = 8.0e9;
  std::optional<uint32_t> fp_pre_cfg;   // FP_PRE_CFG as written, over sidelobe_shift
  std::optional<uint32_t> fp_pre_tail;  // FP_PRE_TAIL as written, in place of the placed tail

  // Delay of the strongest path after the direct one, where acquisition puts
  // the reference path
  double reference_offset() const {
    double offset = 0;
    double strongest = 1.0;
    for (const ChannelPath& echo : echoes)
      if (std::abs(echo.gain) > strongest) {
        strongest = std::abs(echo.gain);
        offset = echo.delay;
      }
    return offset;
  }
};

// Noise per rail that gives a nominal CIR peak-to-noise for a single path
double noise_for_pnr(const TxFrameConfig& frame, double amplitude, double pnr_db) {
  return amplitude * std::sqrt(preamble_pulses(frame.code, kNominalAccSyms) / (2.0 * std::pow(10.0, pnr_db / 10.0)));
}

// Direct path and reflections, delays relative to the direct path
std::vector<ChannelPath> channel_paths(const LinkOptions& options) {
  std::vector<ChannelPath> paths = {ChannelPath{0.0, 1.0}};
  paths.insert(paths.end(), options.echoes.begin(), options.echoes.end());
  return paths;
}

struct RxOutcome {
  bool done = false;
  uint32_t irq_status = 0;
  uint64_t rx_ts = 0;
  uint32_t pre_fp = 0;
  double expected = 0;  // true RX timestamp, units
  double error = 0;
  std::string why;
};

class Receiver {
 public:
  Receiver(uint64_t seed, const LinkOptions& options, const std::string& name)
      : ts_(seed, kWatchdogCycles, name), options_(options) {
    ChannelConfig channel;
    channel.paths = {ChannelPath{options.delay, 1.0}};
    for (const ChannelPath& echo : options.echoes)
      channel.paths.push_back(ChannelPath{options.delay + echo.delay, echo.gain});
    channel.amplitude = options.amplitude;
    channel.noise_sigma = options.noise_sigma;
    channel.phase = options.phase;
    channel.cfo_ppm = options.cfo_ppm;
    channel.sco_ppm = options.sco_ppm;
    channel.gain_db_per_step = options.gain_db_per_step;
    channel.carrier_hz = options.carrier_hz;
    channel_ = std::make_unique<Channel>(channel, seed * 977 + 3);
  }

  TsBench& ts() { return ts_; }

  void setup(const TxFrameConfig& frame) {
    ts_.reset();
    sym_samples_ = frame.sym_samples();
    ts_.write_frame(frame, 0);
    if (options_.front_cfg != EU_REG_FRONT_CFG_RESET) ts_.write(EU_REG_FRONT_CFG, options_.front_cfg);
    ts_.write(EU_REG_RX_ANT_DLY, options_.rx_ant_dly);
    ts_.write(EU_REG_SFD_TIMEOUT, options_.sfd_timeout);
    if (options_.drift != 0) ts_.write(EU_REG_DRIFT, uint32_t(options_.drift) & EU_DRIFT_MASK);
    if (options_.loop_cfg != 0) {
      // A 7,987.2 MHz carrier gives the reset reciprocal, which stays unwritten.
      const uint32_t recip = target_loop_recip(options_.carrier_hz);
      if (recip != EU_REG_LOOP_RECIP_RESET) ts_.write(EU_REG_LOOP_RECIP, recip);
      ts_.write(EU_REG_LOOP_CFG, options_.loop_cfg);
    }
    if (!options_.offset_search) ts_.write(EU_REG_SFD_CFG, EU_REG_SFD_CFG_RESET & ~EU_SFD_CFG_OFFSET_EN_MASK);
    write_first_path();
    ts_.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
    if (options_.load_counter) ts_.load_counter(options_.counter_value);
    ts_.read_counter();
  }

  // The tail sits half a symbol from the reference path at N - D0, where a
  // single path leaves only noise. A 16-tap tail is used only where 32 taps
  // would reach the path, because its noise estimate falls below half the
  // true floor often enough to let a noise tap cross in a few hundred noisy
  // frames. A case can give its own tail. FP_PRE_CFG stays at reset unless
  // the case gives it or turns the guard.
  void write_first_path() {
    tail_log2_ = sym_samples_ >= 124 ? 5 : 4;
    const int reference = sym_samples_ - kD0;
    tail_start_ = (reference + sym_samples_ / 2 - (1 << tail_log2_) / 2) % sym_samples_;
    uint32_t tail =
        uint32_t(tail_start_) << EU_FP_PRE_TAIL_START_SHIFT | uint32_t(tail_log2_) << EU_FP_PRE_TAIL_LOG2_SHIFT;
    if (options_.fp_pre_tail) {
      tail = *options_.fp_pre_tail;
      tail_start_ = int((tail & EU_FP_PRE_TAIL_START_MASK) >> EU_FP_PRE_TAIL_START_SHIFT);
      tail_log2_ = int((tail & EU_FP_PRE_TAIL_LOG2_MASK) >> EU_FP_PRE_TAIL_LOG2_SHIFT);
    }
    if (options_.fp_pre_cfg)
      ts_.write(EU_REG_FP_PRE_CFG, *options_.fp_pre_cfg);
    else if (options_.sidelobe_shift != kSidelobeShiftReset)
      ts_.write(EU_REG_FP_PRE_CFG, (EU_REG_FP_PRE_CFG_RESET & ~EU_FP_PRE_CFG_SIDELOBE_SHIFT_MASK) |
                                       options_.sidelobe_shift << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT);
    ts_.write(EU_REG_FP_PRE_TAIL, tail);
  }

  // The first arm starts the channel a fixed number of cycles ahead of the
  // RX_START pulse, so the noise that meets the frame does not depend on the
  // APB timing. A later arm keeps the running channel.
  void arm(int64_t lead = kChannelLead) {
    ts_.clear_irq();
    const bool first = !attached_;
    if (first) {
      attach_cycle_ = ts_.cycle();
      ts_.bench().attach(channel_.get(), int64_t(attach_cycle_));
      attached_ = true;
      ts_.run(uint64_t(lead - 1 - kRegisterWaits));
    }
    arm_cycle_ = ts_.command(EU_CTRL_RX_START);
    if (first && arm_cycle_ != attach_cycle_ + uint64_t(lead))
      ts_.fail("RX_START pulse %" PRIu64 " cycles after the channel start", arm_cycle_ - attach_cycle_);
  }

  // Put a captured burst on the air so that its first chip reaches the
  // antenna the given number of cycles after the last arm. Returns the true
  // RMARKER time of the direct path at the receiver.
  double send(const Burst& burst, int64_t after_arm_cycles) {
    const double start = 4.0 * double(int64_t(arm_cycle_) + after_arm_cycles - int64_t(attach_cycle_)) + kSendOffset;
    channel_->transmit(burst.chips, start, burst.preamble_chips);
    const double rmarker_offset = double(ts_wrap(burst.rmarker - burst.t0));
    const double transmitted = 64.0 * (start + options_.delay) + rmarker_offset;
    const double arrival = attach_time() + transmitted / (1.0 + options_.sco_ppm * 1e-6);
    return rx_truth(arrival, options_.rx_ant_dly);
  }

  double attach_time() const { return double(ts_.counter_at(attach_cycle_)); }
  uint64_t arm_cycle() const { return arm_cycle_; }
  int64_t arm_offset() const { return int64_t(arm_cycle_) - int64_t(attach_cycle_); }

  // Wait for CIR_DONE or an RX error event.
  RxOutcome wait(double expected, uint64_t limit) {
    RxOutcome outcome;
    outcome.expected = expected;
    const bool ended = ts_.run_until([&] { return ts_.top().irq != 0; }, limit);
    ts_.run(4);
    outcome.irq_status = ts_.irq_status();
    outcome.rx_ts = ts_.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_fp = ts_.read(EU_REG_PRE_FP);
    outcome.done = ended && (outcome.irq_status & EU_IRQ_CIR_DONE) && (outcome.irq_status & EU_IRQ_RX_DONE);
    outcome.error = ts_error(outcome.rx_ts, expected);
    if (!ended) outcome.why = "no event within " + std::to_string(limit) + " cycles";
    else if (!outcome.done) outcome.why = "events 0x" + hex(outcome.irq_status);
    return outcome;
  }

  void reattach() { ts_.bench().attach(channel_.get(), int64_t(attach_cycle_)); }

  uint64_t frame_cycles(const Burst& burst) const { return burst.chips.size() / 2; }

  double tap_power(int tap) {
    const double i = double(int32_t(ts_.read(uint16_t(EU_TAP_I(tap)))));
    const double q = double(int32_t(ts_.read(uint16_t(EU_TAP_Q(tap)))));
    return i * i + q * q;
  }

  // Peak tap power and the mean power of the tail taps, read back after
  // CIR_DONE
  void peak_and_noise(uint32_t pre_fp, double& peak_power, double& noise_power) {
    int tail_exp = tail_log2_;
    while ((1 << tail_exp) > sym_samples_) --tail_exp;
    double noise = 0;
    for (int d = 0; d < (1 << tail_exp); ++d) noise += tap_power((tail_start_ + d) % sym_samples_);
    noise_power = std::max(noise / double(1 << tail_exp), 1.0);
    peak_power = tap_power(int((pre_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT));
  }

  // Powers of the taps from six before to two after the first path, for the
  // failure report
  void print_taps(uint32_t pre_fp) {
    const int first = int((pre_fp & EU_PRE_FP_INDEX_MASK) >> 6);
    std::string line;
    for (int t = first - 6; t <= first + 2; ++t) {
      const int tap = (t + sym_samples_) % sym_samples_;
      char text[64];
      std::snprintf(text, sizeof text, " %d:%.4g", tap, tap_power(tap));
      line += text;
    }
    std::fprintf(stderr, "  tap powers%s\n", line.c_str());
  }

  // Strongest tap of the whole CIR against the reported peak
  void print_strongest(uint32_t pre_fp) {
    int strongest = 0;
    double power = -1;
    for (int tap = 0; tap < sym_samples_; ++tap) {
      const double value = tap_power(tap);
      if (value > power) {
        power = value;
        strongest = tap;
      }
    }
    std::fprintf(stderr, "  strongest tap %d:%.4g, reported peak %u\n", strongest, power,
                 unsigned((pre_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT));
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%03x", value);
    return text;
  }

 private:
  TsBench ts_;
  LinkOptions options_;
  std::unique_ptr<Channel> channel_;
  int sym_samples_ = 0;
  int tail_start_ = 0;
  int tail_log2_ = 0;
  uint64_t attach_cycle_ = 0;
  uint64_t arm_cycle_ = 0;
  bool attached_ = false;
};

constexpr uint64_t kCirCycles = 12000;  // correlation and first path after B

struct LinkResult {
  bool sent = false;  // the transmitter gave its burst
  bool good = false;
  bool done = false;
  bool composed = false;  // reference-path RMARKER within kComposeBoundUnits
  double error = 0;
  double pnr_db = 0;
  double peak_power = 0;
  double noise_power = 0;
  uint32_t pre_fp = 0;
  uint32_t events = 0;
  int32_t coarse_freq = 0;  // ACQ_STATUS after the frame
  double boundary_sample = 0;  // channel sample of B, taken back out of RX_TS
  int64_t arm_offset = 0;  // arm cycle after the channel was attached
};

// Acquisition places the reference path on its peak chip, within one chip of
// the true path plus one sample of chip-grid phase.
constexpr double kComposeBoundUnits = 3 * 64;

// Errors past one sample get the taps printed, in every run
constexpr double kGrossErrorUnits = 64;

// Results reported by a case in addition to its own line
std::vector<std::pair<std::string, bool>> extra_results;

// One frame, the timestamp checked against the true delay of the direct path.
LinkResult known_delay(uint64_t seed, int code_len, int delta_log2, const LinkOptions& base, double bound,
                       const char* name, int sfd_len = kLinkSfdLen) {
  LinkResult result;
  const TxFrameConfig frame = link_frame(code_len, delta_log2, 64, sfd_len);
  std::string why;
  const Burst* burst = frame_burst(seed, frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", name, why.c_str());
    return result;
  }
  result.sent = true;
  LinkOptions options = base;
  options.rx_ant_dly = uint32_t(Random(seed * 13 + 5).bits(10));
  Receiver rx(seed, options, name);
  rx.setup(frame);
  rx.arm();
  const double expected = rx.send(*burst, options.arrival_cycles);
  const RxOutcome outcome =
      rx.wait(expected, uint64_t(options.arrival_cycles) + rx.frame_cycles(*burst) + kCirCycles);
  result.error = outcome.error;
  result.done = outcome.done;
  result.pre_fp = outcome.pre_fp;
  result.events = outcome.irq_status;
  result.arm_offset = rx.arm_offset();
  bool good = outcome.done;

  // The reported first path taken back out of RX_TS leaves the RMARKER of the
  // reference path, T(B) - 64 D0, whatever first path the engine chose.
  if (outcome.done) {
    const uint64_t first_path = outcome.pre_fp & EU_PRE_FP_INDEX_MASK;
    const uint64_t reference = ts_wrap(outcome.rx_ts + options.rx_ant_dly - first_path +
                                       64 * uint64_t(frame.sym_samples()) - 64 * kD0);
    const double tracked = options.reference_offset() + options.reference_shift;
    double reference_error = ts_error(reference, expected + options.rx_ant_dly + 64.0 * tracked);
    if (options.reference_on_any_path)
      for (const ChannelPath& echo : options.echoes) {
        const double error = ts_error(reference, expected + options.rx_ant_dly + 64.0 * echo.delay);
        if (std::fabs(error) < std::fabs(reference_error)) reference_error = error;
      }
    result.composed = std::fabs(reference_error) <= kComposeBoundUnits;
    const int64_t since_attach = ts_signed(reference - uint64_t(std::llround(rx.attach_time())));
    result.boundary_sample = double(since_attach) / 64.0 + kD0;
    result.coarse_freq = int32_t(rx.ts().read(EU_REG_ACQ_STATUS));
    if (!result.composed)
      rx.ts().fail("reference RMARKER error %+.2f units, first path 0x%04x", reference_error,
                   unsigned(first_path));
    rx.peak_and_noise(outcome.pre_fp, result.peak_power, result.noise_power);
    result.pnr_db = 10.0 * std::log10(std::max(result.peak_power, 1.0) / result.noise_power);
  }

  if (!outcome.done) {
    rx.ts().fail("%s", outcome.why.c_str());
  } else if (std::fabs(outcome.error) > bound) {
    good = rx.ts().fail("RX_TS 0x%010" PRIx64 ", expected %.2f, error %+.2f units (PRE_FP 0x%08x)",
                        outcome.rx_ts, outcome.expected, outcome.error, outcome.pre_fp);
  }
  if (outcome.done && (std::fabs(outcome.error) > std::min(bound, kGrossErrorUnits) || result.pnr_db < 25.0)) {
    rx.print_taps(outcome.pre_fp);
    rx.print_strongest(outcome.pre_fp);
  }
  std::fprintf(stderr, "%s: L %d delta %d delay %.3f pnr %.1f dB error %+.2f units (%+.1f ps)%s\n", name,
               code_len, 1 << delta_log2, options.delay, result.pnr_db, outcome.error,
               outcome.error * kPicoPerUnit, outcome.done ? "" : " (no timestamp)");
  result.good = rx.ts().healthy() && good;
  return result;
}

// CASES

struct Pair {
  int code_len;
  int delta_log2;
};

std::string pair_name(const Pair& pair) {
  return std::to_string(pair.code_len) + "_" + std::to_string(1 << pair.delta_log2);
}

bool case_known_delay(uint64_t seed, const Pair& pair) {
  LinkOptions options;
  Random random(seed * 31 + uint64_t(pair.code_len) * 7 + uint64_t(pair.delta_log2));
  options.delay = random.uniform(20.0, 200.0);
  options.phase = random.uniform(0.0, 6.28);
  const std::string name = "known_delay_" + pair_name(pair);
  const LinkResult result = known_delay(seed, pair.code_len, pair.delta_log2, options, 1e9, name.c_str());
  extra_results.push_back({"compose_" + pair_name(pair), result.composed});
  if (!result.good) return false;

  // The peak-relative floor keeps every code copy off the first path, so only
  // the path itself is accepted.
  const bool expected = std::fabs(result.error) <= kDirectedBoundUnits;
  if (!expected) std::fprintf(stderr, "%s: error %+.2f units\n", name.c_str(), result.error);
  return expected;
}

// With the guard off and the path more than 30 dB above the noise at the
// largest multiple, the first precursor sidelobe (1.5 chips early, 19 dB
// down) crosses and is reported as the first path. The same frame with the
// guard at its reset value must land on the path.
bool case_sidelobe_guard_off(uint64_t seed) {
  LinkOptions options;
  options.delay = 100.5;  // pulse centres on the sample grid
  options.sidelobe_shift = 0;
  const Pair pair{127, 1};
  const LinkResult off = known_delay(seed, pair.code_len, pair.delta_log2, options, 1e9, "sidelobe_guard_off");
  bool good = off.good;
  if (off.done && off.pnr_db < 33.0) {
    std::fprintf(stderr, "sidelobe_guard_off: peak-to-noise %.1f dB is too low to show the sidelobe\n", off.pnr_db);
    good = false;
  }
  if (off.done && (off.error < -256.0 || off.error > -128.0)) {
    std::fprintf(stderr, "sidelobe_guard_off: error %+.2f units, expected the sidelobe at -192 +-64\n", off.error);
    good = false;
  }
  if (off.done && !(off.pre_fp & EU_PRE_FP_FOUND_MASK)) {
    std::fprintf(stderr, "sidelobe_guard_off: FOUND clear\n");
    good = false;
  }

  options.sidelobe_shift = kSidelobeShiftReset;
  const LinkResult on =
      known_delay(seed, pair.code_len, pair.delta_log2, options, kDirectedBoundUnits, "sidelobe_guard_reset");
  return good && on.good;
}

// A direct path 20 dB below a reflection 8 samples later. The reflection is
// the reference path and the peak, and the direct path is the first path.
// The reflection's pulse tail lies under the direct path's top, so the bound
// is twice the single-path one.
bool case_weak_first_path(uint64_t seed) {
  LinkOptions options;
  options.delay = 60.3;
  options.echoes = {ChannelPath{8.0, Complex(0.0, 10.0)}};
  options.amplitude = 1.0;
  return known_delay(seed, 127, 1, options, 2 * kDirectedBoundUnits, "weak_first_path").good;
}

// A reflection 110 samples after the direct path at (15, 2), longer than the
// 60-sample symbol, aliases to 10 samples ahead of the direct path in the
// cyclic CIR. It lies within the bound and crosses, so it is reported as the
// first path and RX_TS comes 640 units early.
bool case_long_echo(uint64_t seed) {
  LinkOptions options;
  options.delay = 45.7;
  options.echoes = {ChannelPath{110.0, Complex(0.5, 0.0)}};
  const TxFrameConfig frame = link_frame(15, 1, 64, kLinkSfdLen);
  const double alias = 64.0 * (std::fmod(110.0, double(frame.sym_samples())) - frame.sym_samples());
  const LinkResult result = known_delay(seed, 15, 1, options, 1e9, "long_echo_15_2");
  const bool aliased = std::fabs(result.error - alias) <= 2 * kDirectedBoundUnits;
  if (result.done && !aliased)
    std::fprintf(stderr, "long_echo_15_2: error %+.2f units, expected the alias at %+.0f\n", result.error, alias);
  return result.good && aliased;
}

// The receiver counter wraps between the first chip and RMARKER.
bool case_counter_wrap(uint64_t seed) {
  LinkOptions options;
  options.delay = 77.6;
  options.load_counter = true;
  TxFrameConfig frame = link_frame(31, 2, 64, kLinkSfdLen);
  const uint64_t frame_cycles = uint64_t(64 + kLinkSfdLen) * uint64_t(frame.symbol_chips()) / 2;
  options.counter_value = ts_wrap(kTsMask + 1 - kUnitsPerCycle * (frame_cycles / 2 + 500));
  return known_delay(seed, 31, 2, options, kDirectedBoundUnits, "rx_counter_wrap").good;
}

// A preamble longer than the SFD timeout allows, then a good frame in the same
// window. The first is dropped and the second carries the timestamp. The
// second frame arrives 20 samples off the first one's symbol grid, so CIR
// sums left from the dropped frame would show as a path 20 samples ahead.
bool case_sfd_missed(uint64_t seed) {
  LinkOptions options;
  options.delay = 55.3;
  options.sfd_timeout = 40;
  TxFrameConfig long_frame = link_frame(31, 1, 160, kLinkSfdLen);
  TxFrameConfig frame = link_frame(31, 1, 64, kLinkSfdLen);
  Burst lost;
  Burst good_burst;
  std::string why;
  if (!capture_frame(seed, long_frame, lost, why) || !capture_frame(seed + 1, frame, good_burst, why)) {
    std::fprintf(stderr, "sfd_missed: %s\n", why.c_str());
    return false;
  }
  lost.chips.resize(lost.preamble_chips);
  Receiver rx(seed, options, "sfd_missed");
  rx.setup(frame);
  rx.arm();
  rx.send(lost, options.arrival_cycles);
  const int64_t second = options.arrival_cycles + int64_t(rx.frame_cycles(lost)) + 60 * 31 + 5;
  const double expected = rx.send(good_burst, second);
  TsBench& ts = rx.ts();
  bool good = true;

  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_SFD_TIMEOUT);
  if (!ts.run_until([&] { return ts.top().irq != 0; }, uint64_t(second)))
    good = ts.fail("no SFD_TIMEOUT within the long preamble");
  ts.run(4);
  const uint32_t first_events = ts.irq_status();
  if (first_events & (EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE))
    good = ts.fail("frame reported done after an SFD timeout: 0x%03x", first_events);
  const uint32_t state = (ts.read(EU_REG_STATUS) & EU_STATUS_RX_STATE_MASK) >> EU_STATUS_RX_STATE_SHIFT;
  if (state == 0) good = ts.fail("receiver idle after an SFD timeout in an open window");
  if (ts.read_ts(EU_REG_RX_TS_LO) != 0) good = ts.fail("RX_TS latched for a dropped frame");

  // Further timeouts on the rest of the long preamble are expected.
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | EU_IRQ_RX_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS);
  ts.clear_irq();
  const RxOutcome outcome = rx.wait(expected, uint64_t(second) + rx.frame_cycles(good_burst) + kCirCycles);
  if (!outcome.done) {
    good = ts.fail("second frame: %s", outcome.why.c_str());
  } else if (std::fabs(outcome.error) > kDirectedBoundUnits) {
    good = ts.fail("second frame error %+.2f units (PRE_FP 0x%08x)", outcome.error, outcome.pre_fp);
    rx.print_taps(outcome.pre_fp);
  }
  std::fprintf(stderr, "sfd_missed: second frame error %+.2f units\n", outcome.error);
  return ts.healthy() && good;
}

enum class Upset { SampleGap, PllLoss, TxInside };

// The TX-inside case starts its channel further ahead of the pulse than the
// others, which keeps the noise draws of its seeds unchanged.
constexpr int64_t kTxInsideLead = 14;

// Something happens after detection. The frame is dropped with its own event,
// or for a TX inside the frame the TX is refused and the frame completes. A
// clean frame follows in every case.
bool case_upset(uint64_t seed, Upset upset, const char* name) {
  LinkOptions options;
  options.delay = 33.9;
  TxFrameConfig frame = link_frame(63, 2, 64, kLinkSfdLen);
  Burst burst;
  Burst next;
  std::string why;
  if (!capture_frame(seed, frame, burst, why) || !capture_frame(seed + 1, frame, next, why)) {
    std::fprintf(stderr, "%s: %s\n", name, why.c_str());
    return false;
  }
  Receiver rx(seed, options, name);
  rx.setup(frame);
  TsBench& ts = rx.ts();
  bool good = true;

  // TX_TIME is locked during RX, so the refused TX is placed before the arm,
  // with its start in the middle of the preamble that will arrive.
  if (upset == Upset::TxInside) {
    ts.write(EU_REG_TX_ANT_DLY, 0);
    ts.read_counter();
    const uint64_t pulse = ts.cycle() + 3 * (2 + kRegisterWaits) + kTxInsideLead;  // TX_TIME and IRQ_STATUS writes
    const uint64_t middle = uint64_t(options.arrival_cycles) + rx.frame_cycles(burst) / 2 + 12;
    const uint64_t first = ts_wrap((ts.counter_at(pulse) & kCycleTimeMask) + kUnitsPerCycle * middle);
    ts.write_tx_time(ts_wrap(first + kUnitsPerChip * tx_schedule(frame).span_chips));
  }
  rx.arm(upset == Upset::TxInside ? kTxInsideLead : kChannelLead);
  const double expected = rx.send(burst, options.arrival_cycles);

  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT);
  if (!ts.run_until([&] { return ts.top().irq != 0; }, uint64_t(options.arrival_cycles) + rx.frame_cycles(burst)))
    good = ts.fail("no detection");
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
  ts.clear_irq();
  ts.run(2000);

  uint32_t expected_event = 0;
  if (upset == Upset::SampleGap) {
    ts.bench().detach();
    ts.top().adc_valid = 0;
    ts.run(3);
    rx.reattach();
    expected_event = EU_IRQ_SAMPLE_GAP;
  } else if (upset == Upset::PllLoss) {
    ts.top().pll_lock = 0;
    ts.run(6);
    ts.top().pll_lock = 1;
    expected_event = EU_IRQ_PLL_LOSS;
  } else {
    ts.bench().tx().clear();
    ts.command(EU_CTRL_TX_START);
    expected_event = EU_IRQ_TX_DONE | EU_IRQ_TX_LATE;
  }

  if (upset == Upset::TxInside) {
    const RxOutcome outcome =
        rx.wait(expected, uint64_t(options.arrival_cycles) + rx.frame_cycles(burst) + kCirCycles);
    const uint32_t events = outcome.irq_status;
    if ((events & expected_event) != expected_event)
      good = ts.fail("TX inside an RX frame: IRQ_STATUS 0x%03x, expected TX_LATE and TX_DONE", events);
    if (!ts.bench().tx().empty())
      good = ts.fail("TX inside an RX frame left the port (%zu cycles)", ts.bench().tx().size());
    if (!(events & EU_IRQ_RX_DONE) || !(events & EU_IRQ_CIR_DONE))
      good = ts.fail("frame not completed after the refused TX: 0x%03x", events);
    else if (std::fabs(ts_error(ts.read_ts(EU_REG_RX_TS_LO), expected)) > kDirectedBoundUnits)
      good = ts.fail("RX_TS error %+.2f units after the refused TX", ts_error(ts.read_ts(EU_REG_RX_TS_LO), expected));
  } else {
    ts.run(rx.frame_cycles(burst) + kCirCycles);
    const uint32_t events = ts.irq_status();
    if (!(events & expected_event)) good = ts.fail("IRQ_STATUS 0x%03x without the expected event", events);
    if (events & (EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE)) good = ts.fail("dropped frame reported done: 0x%03x", events);
    if (ts.read_ts(EU_REG_RX_TS_LO) != 0) good = ts.fail("RX_TS latched for a dropped frame");
    const uint32_t status = ts.read(EU_REG_STATUS);
    if (status & (EU_STATUS_RX_BUSY | EU_STATUS_RX_STATE_MASK))
      good = ts.fail("receiver busy after the drop: 0x%08x", status);
  }

  // Clean frame
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
  for (int n = 0; n < 100 && (ts.read(EU_REG_STATUS) & (EU_STATUS_RX_BUSY | EU_STATUS_CIR_BUSY)); ++n) ts.run(200);
  rx.arm();
  const double next_expected = rx.send(next, options.arrival_cycles);
  const RxOutcome outcome =
      rx.wait(next_expected, uint64_t(options.arrival_cycles) + rx.frame_cycles(next) + kCirCycles);
  if (!outcome.done) good = ts.fail("frame after the upset: %s", outcome.why.c_str());
  else if (std::fabs(outcome.error) > kDirectedBoundUnits)
    good = ts.fail("frame after the upset: error %+.2f units", outcome.error);
  std::fprintf(stderr, "%s: frame after the upset error %+.2f units\n", name, outcome.error);
  return ts.healthy() && good;
}

// CLOCK AND CARRIER OFFSETS

constexpr double kCarrierHz = 8.0e9;
constexpr double kPhaseTurn = 16777216.0;  // 2^24
constexpr int64_t kRestartCycles = 2;      // arm pulse to the first port cycle at phase 0
constexpr int64_t kBaseArrival = 400;

// The grid must step 1/(1 + s) raw samples when the receiver sample period is
// 1 + s times the transmitter's, so a positive offset takes a negative word.
int32_t drift_word(double sco_ppm) {
  const double s = sco_ppm * 1e-6;
  return int32_t(std::lround(-s / (1.0 + s) * kPhaseTurn));
}

// NCO word that cancels the channel's carrier offset
double coarse_truth(double cfo_ppm) { return -cfo_ppm * 1e-6 * kCarrierHz / SAMPLE_RATE_HZ * kPhaseTurn; }

std::string ppm_name(double ppm) {
  return (ppm < 0 ? "m" : "p") + std::to_string(int(std::lround(std::fabs(ppm))));
}

// The cycles from channel attach to arm depend only on the register writes,
// so a receiver set up and armed without a frame gives them.
int64_t probe_arm_offset(uint64_t seed, const LinkOptions& options, const TxFrameConfig& frame, const char* name) {
  Receiver rx(seed, options, name);
  rx.setup(frame);
  rx.arm();
  return rx.arm_offset();
}

// Interpolator phase wraps, in channel samples
struct WrapGrid {
  double restart = 0;
  double period = 0;

  double nearest(double sample) const { return restart + period * std::round((sample - restart) / period); }
};

WrapGrid wrap_grid(const LinkOptions& options, int64_t arm_offset) {
  return WrapGrid{4.0 * double(arm_offset + kRestartCycles), kPhaseTurn / std::fabs(double(options.drift))};
}

// Arrival after the arm, and a delay moved by under two samples, that put a
// wrap the given number of samples after the direct path's RMARKER
void place_wrap(const Burst& burst, LinkOptions& options, int64_t arm_offset, double after_rmarker,
                int later_wraps = 0) {
  const double scale = 1.0 + options.sco_ppm * 1e-6;
  const double rmarker = double(ts_wrap(burst.rmarker - burst.t0)) / 64.0 + options.delay + kSendOffset;
  const double target = (4.0 * double(arm_offset + kBaseArrival) + rmarker) / scale + after_rmarker;
  const WrapGrid grid = wrap_grid(options, arm_offset);
  const double wrap = grid.restart + grid.period * (std::ceil((target - grid.restart) / grid.period) + later_wraps);
  const double shift = (wrap - target) * scale;
  const int64_t cycles = std::llround(shift / 4.0);
  options.arrival_cycles = kBaseArrival + cycles;
  options.delay += shift - 4.0 * double(cycles);
}

enum class WrapPlace { Away, BeforeBoundary };

// Sample-clock offset with the matching DRIFT. A wrap placed between the
// reference path's RMARKER (B - D0) and B moves RX_TS by one sample unless the
// phase is taken with the boundary sample.
bool case_sample_clock(uint64_t seed, const Pair& pair, double ppm, WrapPlace place, const std::string& name) {
  Random random(seed * 41 + uint64_t(pair.code_len) * 3 + uint64_t(pair.delta_log2) + (ppm < 0 ? 7 : 0));
  LinkOptions options;
  options.delay = random.uniform(20.0, 200.0);
  options.phase = random.uniform(0.0, 6.28);
  options.sco_ppm = ppm;
  options.drift = drift_word(ppm);
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  std::string why;
  const Burst* burst = frame_burst(seed, frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), why.c_str());
    return false;
  }

  const int64_t arm_offset = probe_arm_offset(seed, options, frame, name.c_str());
  const double after_rmarker =
      place == WrapPlace::BeforeBoundary ? kD0 / 2.0 : kD0 - double(frame.sym_samples()) / 2.0;
  place_wrap(*burst, options, arm_offset, after_rmarker);
  const LinkResult result =
      known_delay(seed, pair.code_len, pair.delta_log2, options, kDirectedBoundUnits, name.c_str());
  if (!result.done) return false;
  bool good = result.good;
  if (result.arm_offset != arm_offset) {
    std::fprintf(stderr, "%s: armed %" PRId64 " cycles after attach, probe %" PRId64 "\n", name.c_str(),
                 result.arm_offset, arm_offset);
    good = false;
  }

  // The restart cycle is known to a cycle or two, so the wrap needs 8 samples
  // of margin on each side.
  const WrapGrid grid = wrap_grid(options, arm_offset);
  const double before = result.boundary_sample - grid.nearest(result.boundary_sample - kD0 / 2.0);
  const bool placed = place == WrapPlace::BeforeBoundary ? before > 8.0 && before < kD0 - 8.0
                                                         : std::fabs(before - kD0 / 2.0) > kD0;
  std::fprintf(stderr, "%s: DRIFT %d, nearest wrap %.1f samples before B, error %+.2f units (%+.1f ps)\n",
               name.c_str(), options.drift, before, result.error, result.error * kPicoPerUnit);
  if (!placed) {
    std::fprintf(stderr, "%s: the wrap is not where the case needs it\n", name.c_str());
    good = false;
  }
  return good;
}

// The wrap stepped one sample at a time across B. Somewhere in the scan a
// borrow passes over address 0 itself, or a carry leaves B's slot empty.
// Acquisition puts B on the chip grid, so each step is run against two
// successive wraps, whose distance to that grid differs by an odd sample.
bool case_wrap_scan(uint64_t seed, double ppm, const std::string& name) {
  constexpr int kReach = 8;  // samples each side of B
  const Pair pair{31, 2};
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  std::string why;
  const Burst* burst = frame_burst(seed, frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), why.c_str());
    return false;
  }
  bool good = true;
  std::vector<double> placed;
  for (int run = 0; run < 2 * (2 * kReach + 1); ++run) {
    const int step = run / 2 - kReach;
    Random random(seed * 59 + uint64_t(run));
    LinkOptions options;
    options.delay = random.uniform(20.0, 200.0);
    options.phase = random.uniform(0.0, 6.28);
    options.sco_ppm = ppm;
    options.drift = drift_word(ppm);
    const int64_t arm_offset = probe_arm_offset(seed, options, frame, name.c_str());
    place_wrap(*burst, options, arm_offset, kD0 + step, run % 2);
    const LinkResult result =
        known_delay(seed, pair.code_len, pair.delta_log2, options, kDirectedBoundUnits, name.c_str());
    good = good && result.good;
    if (!result.done) continue;
    const WrapGrid grid = wrap_grid(options, arm_offset);
    placed.push_back(grid.nearest(result.boundary_sample) - result.boundary_sample);
  }

  // Every raw slot within six samples of B must have held a wrap.
  std::sort(placed.begin(), placed.end());
  bool covered = placed.size() == size_t(4 * kReach + 2);
  for (int slot = -6; slot <= 6; ++slot)
    covered = covered && std::any_of(placed.begin(), placed.end(),
                                     [slot](double place) { return int(std::floor(place)) == slot; });
  std::fprintf(stderr, "%s: DRIFT %d, wraps from %+.1f to %+.1f samples about B%s\n", name.c_str(), drift_word(ppm),
               placed.empty() ? 0.0 : placed.front(), placed.empty() ? 0.0 : placed.back(),
               covered ? "" : ", not covered in one-sample steps");
  return good && covered;
}

// Commits begin with the first nonzero soft value, from rake window
// CFO_PAIRS + 6, and detection comes on the second to fourth preamble symbol.
// At the reset CFO_PAIRS of 8 the first commit is transmitted symbol 15 to 19.
constexpr int kFirstCommitEarliest = 15;
constexpr int kFirstCommitLatest = 19;

// With DRIFT at zero the grid stays on raw samples, and for a positive offset
// the path moves N s/(1 + s) samples earlier every frame. The CIR holds the
// mean position of the committed symbols and RMARKER the position of the
// last, so RX_TS comes late by the distance between them.
double smear_error(const TxFrameConfig& frame, double sco_ppm, int first_commit) {
  const double s = sco_ppm * 1e-6;
  const double step = frame.sym_samples() * s / (1.0 + s);
  const int last = frame.pre_syms + frame.sfd_len() - 1;
  double sum = 0;
  int count = 0;
  for (int j = first_commit; j <= last; ++j) {
    if (j >= frame.pre_syms && frame.sfd[size_t(j - frame.pre_syms)] == 0) continue;
    sum += j;
    ++count;
  }
  return 64.0 * step * (last - sum / count);
}

bool case_no_drift(uint64_t seed) {
  const char* name = "sco_no_drift_p20_127_4";
  const Pair pair{127, 2};
  const double ppm = 20.0;
  Random random(seed * 43 + 9);
  LinkOptions options;
  options.delay = random.uniform(20.0, 200.0);
  options.phase = random.uniform(0.0, 6.28);
  options.sco_ppm = ppm;
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);

  // Acquisition placed the reference path about three symbols into the
  // preamble, and the grid has not followed it since.
  const double s = ppm * 1e-6;
  options.reference_shift = double(frame.pre_syms + frame.sfd_len() - 3) * frame.sym_samples() * s / (1.0 + s);

  const LinkResult result = known_delay(seed, pair.code_len, pair.delta_log2, options, 1e9, name);
  const double low = smear_error(frame, ppm, kFirstCommitLatest) - kDirectedBoundUnits;
  const double high = smear_error(frame, ppm, kFirstCommitEarliest) + kDirectedBoundUnits;
  std::fprintf(stderr, "%s: error %+.2f units (%+.1f ps), expected %+.1f to %+.1f units\n", name, result.error,
               result.error * kPicoPerUnit, low, high);
  return result.good && result.error >= low && result.error <= high;
}

// The coarse word from acquisition is the only carrier correction. Its
// residual turns every tap of a symbol by the same phase, so it costs some
// coherent gain over the committed symbols but moves no tap, and the
// single-path bound holds.
bool case_carrier(uint64_t seed, const Pair& pair, double cfo_ppm, double sco_ppm, const std::string& name) {
  Random random(seed * 47 + uint64_t(pair.code_len) * 5 + uint64_t(pair.delta_log2) +
                uint64_t(std::lround(cfo_ppm + 100.0)));
  LinkOptions options;
  options.delay = random.uniform(20.0, 200.0);
  options.phase = random.uniform(0.0, 6.28);
  options.cfo_ppm = cfo_ppm;
  options.sco_ppm = sco_ppm;
  options.drift = drift_word(sco_ppm);
  const LinkResult result =
      known_delay(seed, pair.code_len, pair.delta_log2, options, kDirectedBoundUnits, name.c_str());
  const bool detected = (result.events & EU_IRQ_DETECT) && (result.events & EU_IRQ_SFD_DETECT);
  if (!detected) std::fprintf(stderr, "%s: events 0x%03x without DETECT and SFD_DETECT\n", name.c_str(), result.events);
  const double truth = coarse_truth(cfo_ppm);
  std::fprintf(stderr, "%s: coarse word %d, channel %.1f, residual %+.1f, error %+.2f units (%+.1f ps)\n",
               name.c_str(), result.coarse_freq, truth, result.coarse_freq - truth, result.error,
               result.error * kPicoPerUnit);
  return result.good && detected;
}

// SFD AFTER THE FIRST CHANNEL ESTIMATE

// Acquisition sends zero soft values and amplitudes until its first channel
// estimate. The patterns below let a window of those zeros and preamble
// values reach the SFD threshold, or have differential places that the
// preamble matches, so a hit before the estimate lands in the preamble.
Trits first_estimate_pattern(const std::string& name) {
  const std::string path = std::string(EU_CASES_DIR) + "/sfd_first_estimate.txt";
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string key;
    std::string elements;
    if (fields >> key >> elements && key == name) return parse_trits(elements);
  }
  throw std::runtime_error("no pattern " + name + " in " + path);
}

// The event pulse follows the hit by a cycle, and IRQ_STATUS takes it a cycle
// later, which raises irq.
constexpr int64_t kHitToIrq = 2;

// The reference path lies within a sample of a single clean path.
constexpr double kReferenceSlack = 1.0;  // samples

// Interrupt events of one frame, taken as they come until CIR_DONE or an
// RX error, with the first DETECT and SFD_DETECT cycles
struct FrameEvents {
  int64_t detect = -1;
  int64_t sfd = -1;
  uint32_t events = 0;
};

FrameEvents watch_frame(TsBench& ts, uint64_t limit) {
  FrameEvents out;
  while (ts.cycle() < limit) {
    if (!ts.run_until([&] { return ts.top().irq != 0; }, limit - ts.cycle())) break;
    const int64_t seen = int64_t(ts.cycle());
    const uint32_t status = ts.irq_status();
    if ((status & EU_IRQ_DETECT) && out.detect < 0) out.detect = seen;
    if ((status & EU_IRQ_SFD_DETECT) && out.sfd < 0) out.sfd = seen;
    out.events |= status;
    ts.write(EU_REG_IRQ_STATUS, status & (EU_IRQ_DETECT | EU_IRQ_SFD_DETECT));
    if (status & (EU_IRQ_CIR_DONE | kRxErrors)) break;
  }
  ts.run(4);
  out.events |= ts.irq_status();
  return out;
}

struct SfdFrame {
  double delay = 0;
  double phase = 0;
  double oscillator_ppm = 0;  // remote oscillator against ours
};

// One frame whose SFD the rake must find at the SFD itself. The last pulse of
// the SFD reaches the port 2 delta samples before RMARKER, so no hit can come
// earlier, and the hit comes no later than the frame boundary B at the
// timebase output, D0 samples after RMARKER. Both are taken from the
// channel's own RMARKER.
bool sfd_at_rmarker(uint64_t seed, const Pair& pair, const Trits& pattern, const LinkOptions& base,
                    const SfdFrame& draw, const std::string& name) {
  TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  frame.sfd.assign(pattern.begin(), pattern.end());
  std::string why;
  const Burst* burst = frame_burst(seed, frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), why.c_str());
    return false;
  }
  LinkOptions options = base;
  options.delay = draw.delay;
  options.phase = draw.phase;
  options.cfo_ppm = -draw.oscillator_ppm;
  options.sco_ppm = draw.oscillator_ppm;
  options.rx_ant_dly = uint32_t(Random(seed * 13 + 5).bits(10));
  Receiver rx(seed, options, name);
  rx.setup(frame);
  TsBench& ts = rx.ts();
  rx.arm();
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT);
  const double expected = rx.send(*burst, options.arrival_cycles);

  // events as they come
  const FrameEvents seen = watch_frame(
      ts, ts.cycle() + uint64_t(options.arrival_cycles) + rx.frame_cycles(*burst) + kCirCycles);
  const int64_t detect = seen.detect;
  const int64_t sfd = seen.sfd;
  const uint32_t events = seen.events;
  const uint32_t status = ts.read(EU_REG_STATUS);
  const uint64_t rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
  bool good = true;

  const double arrival = expected + options.rx_ant_dly;
  const int64_t symbol = frame.sym_samples() / 4;
  const int64_t rmarker = ts.cycle_of(ts_wrap(uint64_t(std::llround(arrival))));
  const double last_pulse = arrival - 64.0 * double(2 << pair.delta_log2);
  const int64_t low = ts.cycle_of(ts_wrap(uint64_t(std::llround(last_pulse)))) + kHitToIrq;
  const int64_t high = ts.cycle_of(ts_wrap(uint64_t(std::llround(arrival + 64.0 * (kD0 + kReferenceSlack))))) +
                       kRxPortLatency + kHitToIrq;
  if (!(events & EU_IRQ_CIR_DONE) || !(events & EU_IRQ_RX_DONE) || (events & kRxErrors))
    good = ts.fail("events 0x%03x", events);
  if (detect < 0) good = ts.fail("no DETECT");
  if (sfd < 0) {
    good = ts.fail("no SFD_DETECT");
  } else if (sfd < low || sfd > high) {
    good = ts.fail("SFD_DETECT %+lld cycles from RMARKER (%+.1f symbols), expected %+lld to %+lld", (long long)(sfd - rmarker),
                   double(sfd - rmarker) / double(symbol), (long long)(low - rmarker), (long long)(high - rmarker));
  }
  if (status & EU_STATUS_SFD_BY_OFFSET) good = ts.fail("STATUS 0x%08x with SFD_BY_OFFSET", status);
  const double error = ts_error(rx_ts, expected);
  if (std::fabs(error) > kDirectedBoundUnits)
    good = ts.fail("RX_TS error %+.2f units (%+.1f symbols)", error, error / (64.0 * frame.sym_samples()));
  std::fprintf(stderr,
               "%s: %+.0f ppm delay %.2f, DETECT %+.1f and SFD_DETECT %+.1f symbols from RMARKER, STATUS 0x%08x, "
               "RX_TS error %+.2f units\n",
               name.c_str(), draw.oscillator_ppm, draw.delay, double(detect - rmarker) / double(symbol),
               double(sfd - rmarker) / double(symbol), status, error);
  return ts.healthy() && good;
}

// Frames of one case, each drawn from the seed and its number
bool case_sfd_first_estimate(uint64_t seed, const Pair& pair, const std::string& pattern, const LinkOptions& options,
                             const std::vector<double>& offsets, const std::string& name) {
  const Trits trits = first_estimate_pattern(pattern);
  bool good = true;
  for (size_t n = 0; n < offsets.size(); ++n) {
    Random random(seed * 53 + uint64_t(n) * 11 + uint64_t(pair.code_len));
    SfdFrame draw;
    draw.delay = random.uniform(20.0, 200.0);
    draw.phase = random.uniform(0.0, 6.28);
    draw.oscillator_ppm = offsets[n];
    good &= sfd_at_rmarker(seed * 100 + n, pair, trits, options, draw, name + " frame " + std::to_string(n));
  }
  return good;
}

// RMS ERROR

const std::vector<Pair> kTargetPairs = {{31, 1}, {31, 2}, {63, 1}, {63, 2}, {127, 1}, {127, 2}};

// Noise per rail: a fixed sigma, or zero to set it from a nominal
// peak-to-noise. A target run draws the channel's own peak-to-noise per frame
// instead and programs the receiver at the target setting.
struct RmsRun {
  const char* name;
  std::vector<Pair> pairs;
  int frames_per_pair;
  double noise_sigma;
  double amplitude;
  double nominal_pnr_db;
  bool multipath = false;
  bool target = false;
  bool fixed_gain = false;
};

// Two or three reflections 2 to 30 samples after the direct path, each 1 to
// 20 dB below it with a random phase. Clusters of them can still outgrow the
// direct path, so acquisition may track any path. The CIR stays clear of the
// tail half a symbol away even at (31, 2).
std::vector<ChannelPath> reflections(Random& random) {
  std::vector<ChannelPath> paths(2 + random.bits(1));
  for (ChannelPath& path : paths) {
    path.delay = random.uniform(2.0, 30.0);
    path.gain = std::polar(std::pow(10.0, -random.uniform(1.0, 20.0) / 20.0), random.uniform(0.0, 2.0 * M_PI));
  }
  return paths;
}

struct Tally {
  int count = 0;
  int below = 0;  // frames under 25 dB, left out
  double sum = 0;
  double square = 0;
  double pnr_low = 1e9;
  double pnr_high = -1e9;
  double pnr_sum = 0;
  double worst = 0;

  void add(double error, double pnr_db) {
    ++count;
    sum += error;
    square += error * error;
    pnr_low = std::min(pnr_low, pnr_db);
    pnr_high = std::max(pnr_high, pnr_db);
    pnr_sum += pnr_db;
    if (std::fabs(error) > std::fabs(worst)) worst = error;
  }
  double mean() const { return count ? sum / count : 0.0; }
  double rms() const { return count ? std::sqrt(square / count) : 0.0; }
  double pnr_mean() const { return count ? pnr_sum / count : 0.0; }
};

// Frame options of frame n at a pair. The fixed-sigma draw is the one the
// sweep has always used, so frames found there rerun the same.
LinkOptions rms_options(uint64_t seed, const RmsRun& run, const Pair& pair, int n) {
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  Random random(seed * 1000 + uint64_t(n) * 17 + uint64_t(pair.code_len));
  LinkOptions options;
  options.delay = random.uniform(20.0, 300.0);
  options.phase = random.uniform(0.0, 6.28);
  options.amplitude = run.amplitude;
  options.noise_sigma = run.noise_sigma;
  if (run.noise_sigma == 0.0) options.noise_sigma = noise_for_pnr(frame, run.amplitude, run.nominal_pnr_db);
  if (run.fixed_gain) options.front_cfg = kFrontCfgFixedGain;
  if (run.multipath) {
    Random paths(seed * 7919 + uint64_t(n) * 131 + uint64_t(pair.code_len) * 7 + uint64_t(pair.delta_log2));
    options.echoes = reflections(paths);
    options.reference_on_any_path = true;
  }

  // The peak-to-noise comes after the delay and phase in the frame's stream,
  // so every frame keeps the channel of the nominal runs.
  if (run.target) {
    const double pulses = preamble_pulses(frame.code, kNominalAccSyms);
    const double high_db = target1_pnr_high_db(channel_paths(options), frame.code, frame.delta(), pulses);
    const double pnr_db = random.uniform(kTargetPnrLowDb, high_db);
    options.noise_sigma = noise_for_truth_pnr(channel_paths(options), run.amplitude, pulses, pnr_db);
    options.loop_cfg = target_loop_cfg(false);
    options.arrival_cycles = kTarget1LeadCycles;
  }
  return options;
}

double truth_pnr(const Pair& pair, const LinkOptions& options) {
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  return truth_pnr_db(channel_paths(options), options.amplitude, options.noise_sigma,
                      preamble_pulses(frame.code, kNominalAccSyms));
}

// Every frame must give a timestamp, and the RMS over the frames with a
// peak-to-noise of at least 25 dB must meet the target.
bool case_rms(uint64_t seed, const RmsRun& run) {
  Tally total;
  bool good = true;
  for (const Pair& pair : run.pairs) {
    Tally tally;
    for (int n = 0; n < run.frames_per_pair; ++n) {
      const LinkOptions options = rms_options(seed, run, pair, n);
      const LinkResult result =
          known_delay(seed * 100 + uint64_t(n), pair.code_len, pair.delta_log2, options, 1e9, run.name);
      if (!result.good) {
        good = false;
        continue;
      }
      if (result.pnr_db < 25.0) {
        ++total.below;
        continue;
      }
      tally.add(result.error, result.pnr_db);
      total.add(result.error, result.pnr_db);
    }
    std::fprintf(stderr, "%s: (%d, %d) %d frames, sigma %.2f, pnr %.1f to %.1f dB, mean %+.2f units, RMS %.2f units\n",
                 run.name, pair.code_len, 1 << pair.delta_log2, tally.count,
                 rms_options(seed, run, pair, 0).noise_sigma, tally.pnr_low, tally.pnr_high, tally.mean(),
                 tally.rms());
  }
  const int expected = int(run.pairs.size()) * run.frames_per_pair;
  std::printf("%s: %d of %d frames (%d under 25 dB left out), pnr %.1f to %.1f dB, mean %+.2f units (%+.1f ps), "
              "RMS %.2f units (%.1f ps), target %.0f ps\n",
              run.name, total.count, expected, total.below, total.pnr_low, total.pnr_high, total.mean(),
              total.mean() * kPicoPerUnit, total.rms(), total.rms() * kPicoPerUnit, kTargetPs);
  return good && total.count > 0 && total.rms() * kPicoPerUnit <= kTargetPs;
}

// TARGET 1

struct TargetTally {
  int frames = 0;
  int misses = 0;
  Tally timed;  // error and measured peak-to-noise of the frames with RX_TS

  void print(const char* name, const char* label) const {
    if (timed.count == 0) {
      std::printf("%s: %-12s %6d %6d %8s %8s   -\n", name, label, frames, misses, "-", "-");
      return;
    }
    std::printf("%s: %-12s %6d %6d %8.1f %8.1f   %5.1f (%.1f to %.1f)\n", name, label, frames, misses,
                timed.rms() * kPicoPerUnit, timed.worst * kPicoPerUnit, timed.pnr_mean(), timed.pnr_low,
                timed.pnr_high);
  }
};

// Every frame counts. A frame without RX_TS is a miss, and the RMS is taken
// over the frames with one.
bool case_target1(uint64_t seed, const RmsRun& run) {
  std::vector<TargetTally> bands(kTarget1PnrBands);
  std::vector<TargetTally> pairs(run.pairs.size());
  TargetTally total;
  int broken = 0;
  int undetected = 0;
  int sfd_timeouts = 0;
  for (size_t index = 0; index < run.pairs.size(); ++index) {
    const Pair& pair = run.pairs[index];
    for (int n = 0; n < run.frames_per_pair; ++n) {
      const LinkOptions options = rms_options(seed, run, pair, n);
      const double truth = truth_pnr(pair, options);
      const LinkResult result =
          known_delay(seed * 100 + uint64_t(n), pair.code_len, pair.delta_log2, options, 1e9, run.name);
      if (!result.sent) return false;
      const int band = target1_pnr_band(truth);
      for (TargetTally* tally : {&bands[size_t(band)], &pairs[index], &total}) {
        ++tally->frames;
        if (!result.done) ++tally->misses;
        else tally->timed.add(result.error, result.pnr_db);
      }
      if (!result.done) {
        undetected += !(result.events & EU_IRQ_DETECT);
        sfd_timeouts += (result.events & EU_IRQ_DETECT) && (result.events & EU_IRQ_SFD_TIMEOUT);
        std::printf("%s: miss at (%d, %d) frame %d, truth %.1f dB, events 0x%03x\n", run.name, pair.code_len,
                    1 << pair.delta_log2, n, truth, result.events);
      } else if (!result.good) {
        ++broken;
        std::printf("%s: check failed at (%d, %d) frame %d\n", run.name, pair.code_len, 1 << pair.delta_log2, n);
      }
    }
  }

  std::printf("%s: %d frames, %d without RX_TS, RMS %.1f ps over %d frames with RX_TS (mean %+.1f ps, worst "
              "%+.1f ps), target %.0f ps\n",
              run.name, total.frames, total.misses, total.timed.rms() * kPicoPerUnit, total.timed.count,
              total.timed.mean() * kPicoPerUnit, total.timed.worst * kPicoPerUnit, kTargetPs);
  std::printf("%s: misses %d without DETECT, %d with SFD_TIMEOUT after DETECT, %d with DETECT and no end within "
              "the wait\n",
              run.name, undetected, sfd_timeouts, total.misses - undetected - sfd_timeouts);
  std::printf("%s: %-12s %6s %6s %8s %8s   %s\n", run.name, "truth pnr", "frames", "misses", "RMS ps", "worst ps",
              "measured pnr dB, mean (range)");
  for (int band = 0; band < kTarget1PnrBands; ++band)
    bands[size_t(band)].print(run.name, target1_pnr_band_name(band).c_str());
  for (size_t index = 0; index < run.pairs.size(); ++index) {
    const std::string label =
        "(" + std::to_string(run.pairs[index].code_len) + ", " + std::to_string(1 << run.pairs[index].delta_log2) + ")";
    pairs[index].print(run.name, label.c_str());
  }
  total.print(run.name, "all");

  const int expected = int(run.pairs.size()) * run.frames_per_pair;
  return broken == 0 && total.frames == expected && total.misses == 0 &&
         total.timed.rms() * kPicoPerUnit <= kTargetPs;
}

// FIRST PATH UNDER A LATER REFLECTION

// The reflection's pulse tail lies under the direct path's top, so the bound
// is that of weak_first_path.
constexpr double kUnderDb = 20.0;
constexpr double kUnderBoundUnits = 2 * kDirectedBoundUnits;

struct UnderRun {
  const char* name;
  int frames_per_step;
  std::vector<double> steps;  // truth peak-to-noise, rising
};

// A direct path 20 dB under one reflection 3 to 14 samples after it, at the
// target setting. Frame n of a pair keeps its channel and noise samples at
// every step, so only the noise level changes along a row.
LinkOptions under_options(uint64_t seed, const Pair& pair, int n, double pnr_db) {
  Random random(seed * 7001 + uint64_t(n) * 19 + uint64_t(pair.code_len) * 3 + uint64_t(pair.delta_log2));
  LinkOptions options;
  options.delay = random.uniform(20.0, 300.0);
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  const double spacing = random.uniform(3.0, 14.0);
  const Complex gain = std::polar(std::pow(10.0, kUnderDb / 20.0), random.uniform(0.0, 2.0 * M_PI));
  options.echoes = {ChannelPath{spacing, gain}};
  options.reference_on_any_path = true;
  options.amplitude = 0.6;  // the reflection at 6, as the direct path of the RMS runs
  options.loop_cfg = target_loop_cfg(false);
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  options.noise_sigma = noise_for_truth_pnr(channel_paths(options), options.amplitude,
                                            preamble_pulses(frame.code, kNominalAccSyms), pnr_db);
  return options;
}

// Lowest step from which every frame of every higher step counts, or the
// number of steps when the top step does not
size_t lowest_step(const std::vector<int>& counts, int frames) {
  size_t lowest = counts.size();
  while (lowest > 0 && counts[lowest - 1] == frames) --lowest;
  return lowest;
}

// The case passes when the first path lies on the direct path in every frame
// from the lowest step on.
bool case_under_reflection(uint64_t seed, const UnderRun& run) {
  const size_t steps = run.steps.size();
  bool good = true;
  std::vector<Tally> measured(steps);
  std::string header;
  for (double step : run.steps) header += " " + std::to_string(int(std::lround(step)));
  std::printf("%s: truth pnr dB%s, frames on the direct path (within %.0f units) of %d per step\n", run.name,
              header.c_str(), kUnderBoundUnits, run.frames_per_step);
  for (const Pair& pair : kTargetPairs) {
    std::vector<int> on(steps);
    std::vector<int> near(steps);
    std::vector<int> missed(steps);
    for (size_t step = 0; step < steps; ++step)
      for (int n = 0; n < run.frames_per_step; ++n) {
        const LinkOptions options = under_options(seed, pair, n, run.steps[step]);
        const LinkResult result =
            known_delay(seed * 1000 + uint64_t(n), pair.code_len, pair.delta_log2, options, 1e9, run.name);
        if (!result.sent) return false;
        if (std::fabs(result.error) > kUnderBoundUnits)
          std::fprintf(stderr, "%s: (%d, %d) frame %d at %.0f dB, reflection %.2f samples after, %s\n", run.name,
                       pair.code_len, 1 << pair.delta_log2, n, run.steps[step], options.echoes[0].delay,
                       result.done ? ("error " + std::to_string(result.error) + " units").c_str() : "no RX_TS");
        if (!result.done) {
          ++missed[step];
          continue;
        }
        if (!result.good) {
          std::printf("%s: check failed at (%d, %d) frame %d, %.0f dB\n", run.name, pair.code_len,
                      1 << pair.delta_log2, n, run.steps[step]);
          good = false;
        }
        on[step] += std::fabs(result.error) <= kUnderBoundUnits;
        near[step] += std::fabs(result.error) <= kGrossErrorUnits;
        measured[step].add(result.error, result.pnr_db);
      }

    std::string row;
    std::string near_row;
    std::string missed_row;
    for (size_t step = 0; step < steps; ++step) {
      row += " " + std::to_string(on[step]);
      near_row += " " + std::to_string(near[step]);
      missed_row += " " + std::to_string(missed[step]);
    }
    const size_t from = lowest_step(on, run.frames_per_step);
    const size_t near_from = lowest_step(near, run.frames_per_step);
    auto level = [&](size_t step) {
      return step < steps ? "from " + std::to_string(int(std::lround(run.steps[step]))) + " dB"
                          : std::string("at no step");
    };
    std::printf("%s: (%d, %d) on%s, within a sample%s, no RX_TS%s\n", run.name, pair.code_len,
                1 << pair.delta_log2, row.c_str(), near_row.c_str(), missed_row.c_str());
    std::printf("%s: (%d, %d) first path on the direct path in every frame %s, within a sample %s\n", run.name,
                pair.code_len, 1 << pair.delta_log2, level(from).c_str(), level(near_from).c_str());
    if (from != 0) good = false;
  }

  std::string row;
  for (const Tally& tally : measured) {
    char text[16];
    std::snprintf(text, sizeof text, " %.1f", tally.pnr_mean());
    row += tally.count ? text : " -";
  }
  std::printf("%s: measured pnr dB, mean over the pairs per step%s\n", run.name, row.c_str());
  return good;
}

// Bias and RMS over sample-clock offsets with the matching DRIFT, the phase
// wrap at a random place in each frame
// One frame of the sample-clock sweep, drawn from the seed, the pair, the
// offset and the frame number.
LinkResult drift_frame(uint64_t seed, const Pair& pair, double ppm, int n, const char* name, bool* built) {
  constexpr double kAmplitude = 6.0;
  constexpr double kNominalPnrDb = 34.0;
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64, kLinkSfdLen);
  const uint64_t frame_seed = seed * 10000 + uint64_t(std::lround(ppm + 50.0)) * 100 + uint64_t(n);
  Random random(frame_seed * 29 + uint64_t(pair.code_len));
  LinkOptions options;
  options.delay = random.uniform(20.0, 300.0);
  options.phase = random.uniform(0.0, 6.28);
  options.amplitude = kAmplitude;
  options.noise_sigma = noise_for_pnr(frame, kAmplitude, kNominalPnrDb);
  options.sco_ppm = ppm;
  options.drift = drift_word(ppm);
  std::string why;
  const Burst* burst = frame_burst(frame_seed, frame, why);
  *built = burst != nullptr;
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", name, why.c_str());
    return LinkResult{};
  }
  const int64_t arm_offset = probe_arm_offset(frame_seed, options, frame, name);
  const double period = wrap_grid(options, arm_offset).period;
  place_wrap(*burst, options, arm_offset, random.uniform(-period, 0.0));
  return known_delay(frame_seed, pair.code_len, pair.delta_log2, options, 1e9, name);
}

bool case_drift_sweep(uint64_t seed) {
  const char* name = "sco_sweep";
  const std::vector<Pair> pairs = {{127, 2}, {31, 4}};
  const std::vector<double> offsets = {-40, -30, -20, -10, 10, 20, 30, 40};
  constexpr int kFrames = 12;
  bool good = true;
  Tally total;
  for (const Pair& pair : pairs) {
    for (double ppm : offsets) {
      Tally tally;
      for (int n = 0; n < kFrames; ++n) {
        bool built = false;
        const LinkResult result = drift_frame(seed, pair, ppm, n, name, &built);
        if (!built) return false;
        if (!result.good) {
          std::printf("%s: (%d, %d) %+3.0f ppm, frame %d failed\n", name, pair.code_len, 1 << pair.delta_log2,
                      ppm, n);
          good = false;
          continue;
        }
        if (result.pnr_db < 25.0) {
          ++total.below;
          continue;
        }
        tally.add(result.error, result.pnr_db);
        total.add(result.error, result.pnr_db);
      }
      std::printf("%s: (%d, %d) %+3.0f ppm, %d frames, pnr %.1f to %.1f dB, mean %+.2f units (%+.1f ps), "
                  "RMS %.2f units (%.1f ps)\n",
                  name, pair.code_len, 1 << pair.delta_log2, ppm, tally.count, tally.pnr_low, tally.pnr_high,
                  tally.mean(), tally.mean() * kPicoPerUnit, tally.rms(), tally.rms() * kPicoPerUnit);
      if (tally.count == 0 || tally.rms() * kPicoPerUnit > kTargetPs) good = false;
    }
  }
  std::printf("%s: %d frames (%d under 25 dB left out), mean %+.2f units (%+.1f ps), RMS %.2f units (%.1f ps), "
              "target %.0f ps at every offset\n",
              name, total.count, total.below, total.mean(), total.mean() * kPicoPerUnit, total.rms(),
              total.rms() * kPicoPerUnit, kTargetPs);
  return good;
}

// STRONG FRAMES

// Frames far above the noise that set the gain, at the receiver's reset
// setting. Each frame must give SFD_DETECT and RX_TS on the direct path, and
// its coarse word must lie within the accuracy that the acquisition section
// (Coarse carrier offset, Accuracy) gives for the frame's own SNR.

// Maximal-length sequence of x^n + x + 1 from the all-ones state, a one sent as +1
std::vector<int> m_sequence(int degree) {
  std::vector<int> bits(size_t(degree), 1);
  const size_t length = (size_t(1) << degree) - 1;
  while (bits.size() < length) {
    const size_t n = bits.size() - size_t(degree);
    bits.push_back(bits[n] ^ bits[n + 1]);
  }
  std::vector<int> code;
  for (int bit : bits) code.push_back(bit ? 1 : -1);
  return code;
}

std::vector<int> book_code(int code_len) {
  const Trits code = code_book().code(code_len);
  return std::vector<int>(code.begin(), code.end());
}

std::vector<int> book_sfd(int sfd_len) {
  const Trits sfd = code_book().sfd(sfd_len);
  return std::vector<int>(sfd.begin(), sfd.end());
}

const std::vector<int> kStrongSfd = {-1, -1, 1, -1, 1, 1, -1, -1};
constexpr double kStrongPeak = 9.7;   // ADC LSB, direct path
constexpr double kStrongNoise = 2.0;  // ADC LSB per rail
// With the gain following agc_code, the noise alone sits at AGC_TARGET at
// AGC_INIT and the preamble at four times it
constexpr double kFollowedPeak = 15.5;
constexpr double kFollowedNoise = 2.5;
constexpr double kMultipathBoundUnits = 2 * kDirectedBoundUnits;  // as weak_first_path

// Coarse word bound: this many standard deviations of the Accuracy formula,
// plus the 2 LSB of the CORDIC and the word arithmetic
constexpr double kCoarseSigmas = 4.0;
constexpr double kCoarseArithmetic = 2.0;

constexpr double kRemoteCarrierHz = 7987.2e6;

struct StrongFrame {
  TxFrameConfig frame;
  LinkOptions options;
  double coarse_truth = 0;  // NCO word that cancels the carrier offset
  double bound = kDirectedBoundUnits;  // RX_TS against the direct path
};

// Power of the reference path's correlator output over the noise power of one
// output, from the channel's truth. A chip sums two samples, and the chip grid
// is taken at its least favourable phase to the paths.
double symbol_snr(const StrongFrame& strong) {
  static const Channel shape(ChannelConfig{}, 1);
  const std::vector<ChannelPath> paths = channel_paths(strong.options);
  double latest = 0;
  for (const ChannelPath& path : paths) latest = std::max(latest, path.delay);
  double worst = 1e300;
  for (double phase = 0.0; phase < 2.0; phase += 1.0 / 32) {
    double best = 0;
    for (int chip = -6; chip <= int(latest / 2) + 6; ++chip) {
      Complex sum = 0;
      for (const ChannelPath& path : paths)
        for (int lane = 0; lane < 2; ++lane) sum += path.gain * shape.pulse((2.0 * chip + lane + phase - path.delay) / 2.0);
      best = std::max(best, std::norm(sum));
    }
    worst = std::min(worst, best);
  }
  const double pulses = preamble_pulses(strong.frame.code, 1.0);
  const double amplitude = strong.options.amplitude;
  const double sigma = strong.options.noise_sigma;
  return pulses * amplitude * amplitude * worst / (4.0 * sigma * sigma);
}

// Standard deviation of the coarse word in LSB. The paired sum c_w is taken
// 2 dB below the per-symbol SNR.
double coarse_sigma(const StrongFrame& strong) {
  const int cfo_pairs = int((EU_REG_ACQ_CFG0_RESET & EU_ACQ_CFG0_CFO_PAIRS_MASK) >> EU_ACQ_CFG0_CFO_PAIRS_SHIFT);
  const double pairs = std::min(std::max(cfo_pairs, 1), std::max(1, strong.frame.pre_syms - 14));
  const double rho = symbol_snr(strong) * std::pow(10.0, -0.2);
  const double angle = std::sqrt(1.0 / (pairs * pairs * rho) + 1.0 / (2.0 * pairs * rho * rho));
  return angle * kPhaseTurn / (2.0 * M_PI * strong.frame.sym_samples());
}

const Burst* strong_burst(uint64_t seed, const TxFrameConfig& frame, std::string& why) {
  static std::map<std::tuple<std::vector<int>, int, int, std::vector<int>, int>, Burst> cache;
  const auto key =
      std::make_tuple(frame.code, frame.delta_log2, frame.pre_syms, frame.sfd, transmitter_draw(seed).lane);
  auto found = cache.find(key);
  if (found != cache.end()) return &found->second;
  Burst burst;
  if (!capture_frame(seed, frame, burst, why)) return nullptr;
  return &cache.emplace(key, burst).first->second;
}

struct StrongOutcome {
  bool sent = false;
  bool received = false;  // DETECT, SFD_DETECT, RX_DONE and CIR_DONE, no error event
  bool on_path = false;
  bool coarse_good = false;
  bool good = false;
  uint32_t events = 0;
  double error = 0;
  double coarse_error = 0;
  double coarse_sigma = 0;
};

StrongOutcome strong_frame(uint64_t seed, const StrongFrame& strong, const std::string& label) {
  StrongOutcome result;
  std::string why;
  const Burst* burst = strong_burst(seed, strong.frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", label.c_str(), why.c_str());
    return result;
  }
  result.sent = true;
  LinkOptions options = strong.options;
  options.rx_ant_dly = uint32_t(Random(seed * 13 + 5).bits(10));
  Receiver rx(seed, options, label);
  rx.setup(strong.frame);
  rx.arm();
  const double expected = rx.send(*burst, options.arrival_cycles);
  const RxOutcome outcome =
      rx.wait(expected, uint64_t(options.arrival_cycles) + rx.frame_cycles(*burst) + kCirCycles);
  TsBench& ts = rx.ts();
  const uint32_t events = outcome.irq_status;
  const int32_t coarse = int32_t(ts.read(EU_REG_ACQ_STATUS));
  result.events = events;
  result.error = outcome.error;
  result.coarse_error = double(coarse) - strong.coarse_truth;
  result.coarse_sigma = coarse_sigma(strong);
  const double coarse_bound = kCoarseSigmas * result.coarse_sigma + kCoarseArithmetic;

  result.received = outcome.done && (events & EU_IRQ_DETECT) && (events & EU_IRQ_SFD_DETECT) && !(events & kRxErrors);
  result.on_path = result.received && std::fabs(outcome.error) <= strong.bound;
  result.coarse_good = (events & EU_IRQ_DETECT) && std::fabs(result.coarse_error) <= coarse_bound;
  bool good = true;
  if (!result.received)
    good = ts.fail("events 0x%03x%s", events, outcome.done ? " with RX_DONE and CIR_DONE" : "");
  else if (!result.on_path)
    good = ts.fail("RX_TS error %+.2f units, bound %.0f (PRE_FP 0x%08x)", outcome.error, strong.bound, outcome.pre_fp);
  if (!result.coarse_good)
    good = ts.fail("coarse word %d, truth %.1f, error %+.1f LSB, bound %.1f (%.1f sigma)", coarse,
                   strong.coarse_truth, result.coarse_error, coarse_bound, result.coarse_error / result.coarse_sigma);
  std::fprintf(stderr,
               "%s: delay %.2f arrival %" PRId64 ", events 0x%03x, RX_TS error %+.2f units, coarse word %d truth %.1f "
               "(%+.1f sigma)\n",
               label.c_str(), options.delay, options.arrival_cycles, events, outcome.error, coarse,
               strong.coarse_truth, result.coarse_error / result.coarse_sigma);
  result.good = ts.healthy() && good;
  return result;
}

using StrongDraw = std::function<StrongFrame(uint64_t seed, int n)>;

// Every frame counts. The summary gives the misses, the frames off the direct
// path and the coarse words outside their bound.
bool case_strong(uint64_t seed, const std::string& name, int frames, const StrongDraw& draw) {
  int missed = 0;
  int off_path = 0;
  int coarse_off = 0;
  int failed = 0;
  std::vector<double> coarse_errors;
  double worst_sigmas = 0;
  std::string missed_frames;
  for (int n = 0; n < frames; ++n) {
    const StrongFrame strong = draw(seed, n);
    if (n == 0)
      std::printf("%s: (%d, %d) P %d, frame 0 at truth pnr %.1f dB, coarse sigma %.1f LSB, bound %.1f LSB\n", name.c_str(),
                  strong.frame.code_len(), strong.frame.delta(), strong.frame.pre_syms,
                  truth_pnr_db(channel_paths(strong.options), strong.options.amplitude, strong.options.noise_sigma,
                               preamble_pulses(strong.frame.code, strong.frame.pre_syms)),
                  coarse_sigma(strong), kCoarseSigmas * coarse_sigma(strong) + kCoarseArithmetic);
    const StrongOutcome outcome = strong_frame(seed * 1000 + uint64_t(n), strong, name + " frame " + std::to_string(n));
    if (!outcome.sent) return false;
    missed += !outcome.received;
    off_path += outcome.received && !outcome.on_path;
    coarse_off += !outcome.coarse_good;
    failed += !outcome.good;
    if (!outcome.received) missed_frames += " " + std::to_string(n);
    if (outcome.events & EU_IRQ_DETECT) {
      coarse_errors.push_back(std::fabs(outcome.coarse_error));
      worst_sigmas = std::max(worst_sigmas, std::fabs(outcome.coarse_error) / outcome.coarse_sigma);
    }
  }
  std::sort(coarse_errors.begin(), coarse_errors.end());
  const double median = coarse_errors.empty() ? 0.0 : coarse_errors[coarse_errors.size() / 2];
  const double worst = coarse_errors.empty() ? 0.0 : coarse_errors.back();
  std::printf("%s: %d frames, %d failed: %d without RX_TS%s, %d off the direct path, %d with the coarse word out of "
              "bound (median %.0f LSB, worst %.0f LSB, %.1f sigma)\n",
              name.c_str(), frames, failed, missed, missed_frames.empty() ? "" : (" (frames" + missed_frames + ")").c_str(),
              off_path, coarse_off, median, worst, worst_sigmas);
  return failed == 0;
}

// (63, 2) with its m-sequence, a direct path and reflections 2.65 and 10.82
// samples after it at 0.25 and 0.81, loop on. The same frames run through a
// fixed front-end gain and through one that follows agc_code.
StrongFrame reflected_63_2(uint64_t seed, int n, bool gain_follows) {
  Random random(seed * 6007 + uint64_t(n) * 13);
  StrongFrame strong;
  strong.frame.code = m_sequence(6);
  strong.frame.delta_log2 = 1;
  strong.frame.pre_syms = 64;
  strong.frame.sfd = kStrongSfd;
  LinkOptions& options = strong.options;
  options.delay = random.uniform(20.0, 300.0);
  options.arrival_cycles = 300 + int64_t(random.bits(11));  // with the AGC settled or still stepping
  options.phase = -1.40;
  options.echoes = {ChannelPath{2.65, std::polar(0.25, 1.40 + 1.40)}, ChannelPath{10.82, std::polar(0.81, 2.40 + 1.40)}};
  options.reference_on_any_path = true;
  options.amplitude = kStrongPeak;
  options.noise_sigma = kStrongNoise;
  options.loop_cfg = target_loop_cfg(false);
  options.sfd_timeout = uint32_t(strong.frame.pre_syms + strong.frame.sfd_len() + 16);
  options.gain_db_per_step = 0.0;
  if (gain_follows) {
    options.gain_db_per_step = 1.0;
    options.amplitude = kFollowedPeak;
    options.noise_sigma = kFollowedNoise;
  }
  strong.bound = kMultipathBoundUnits;
  return strong;
}

// (31, 4) with reflections at 0.79 and 0.86, 2.5 and 12.0 samples after the
// direct path, their phases drawn per frame. The first reflection lies inside
// the direct path's main lobe and pulls its leading edge, so RX_TS is held
// only to half a sample, which still tells the direct path from the reflection.
StrongFrame reflected_31_4(uint64_t seed, int n) {
  StrongFrame strong = reflected_63_2(seed, n, false);
  Random random(seed * 6011 + uint64_t(n) * 17);
  strong.frame.code = book_code(31);
  strong.frame.delta_log2 = 2;
  LinkOptions& options = strong.options;
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  options.echoes = {ChannelPath{2.5, std::polar(0.79, random.uniform(0.0, 2.0 * M_PI))},
                    ChannelPath{12.0, std::polar(0.86, random.uniform(0.0, 2.0 * M_PI))}};
  strong.bound = kGrossErrorUnits / 2;
  return strong;
}

// (128, 4) single path from a remote crystal 20 to 40 ppm off, which moves
// the carrier and the sample clock together as the loop expects
StrongFrame carrier_128_4(uint64_t seed, int n) {
  StrongFrame strong = reflected_63_2(seed, n, false);
  Random random(seed * 6029 + uint64_t(n) * 19);
  strong.frame.code = book_code(128);
  strong.frame.delta_log2 = 2;
  LinkOptions& options = strong.options;
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  options.echoes.clear();
  options.reference_on_any_path = false;
  options.cfo_ppm = random.uniform(20.0, 40.0) * (random.bits(1) ? 1.0 : -1.0);
  options.sco_ppm = -options.cfo_ppm;
  strong.coarse_truth = coarse_truth(options.cfo_ppm);
  strong.bound = kDirectedBoundUnits;
  return strong;
}

// A single path from a remote crystal 30 to 40 ppm off on a 7,987.2 MHz
// carrier, which moves the carrier and the sample clock together. PRE_LEN 40,
// peak 14 to 20 ADC LSB at a fixed gain, loop off and DRIFT at zero, so RX_TS
// is held to a sample.
StrongFrame crystal_delta2(uint64_t seed, int n, int degree) {
  Random random(seed * 6047 + uint64_t(n) * 23 + uint64_t(degree));
  StrongFrame strong;
  strong.frame.code = m_sequence(degree);
  strong.frame.delta_log2 = 1;
  strong.frame.pre_syms = 40;
  strong.frame.sfd = book_sfd(8);
  LinkOptions& options = strong.options;
  options.delay = random.uniform(20.0, 300.0);
  options.arrival_cycles = 300 + int64_t(random.bits(9));
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  options.amplitude = random.uniform(14.0, 20.0);
  options.noise_sigma = kStrongNoise;
  options.sfd_timeout = EU_REG_SFD_TIMEOUT_RESET;
  options.gain_db_per_step = 0.0;
  options.carrier_hz = kRemoteCarrierHz;
  const double ppm = random.uniform(30.0, 40.0) * (random.bits(1) ? 1.0 : -1.0);
  options.cfo_ppm = ppm;
  options.sco_ppm = -ppm;
  strong.coarse_truth = -ppm * 1e-6 * kRemoteCarrierHz / SAMPLE_RATE_HZ * kPhaseTurn;
  strong.bound = kGrossErrorUnits;
  return strong;
}

struct StrongCase {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<StrongCase> strong_cases(bool sweep) {
  const int scale = sweep ? 4 : 1;
  std::vector<StrongCase> cases;
  auto add = [&](const std::string& name, int frames, StrongDraw draw) {
    const std::string full = sweep ? name + "_sweep" : name;
    cases.push_back({full, [=](uint64_t seed) { return case_strong(seed, full, frames * scale, draw); }});
  };
  add("strong_reflected_63_2", 160, [](uint64_t seed, int n) { return reflected_63_2(seed, n, false); });
  add("strong_reflected_agc_63_2", 96, [](uint64_t seed, int n) { return reflected_63_2(seed, n, true); });
  if (sweep) return cases;
  add("strong_reflected_31_4", 64, reflected_31_4);
  add("strong_carrier_128_4", 32, carrier_128_4);
  add("strong_crystal_15_2", 64, [](uint64_t seed, int n) { return crystal_delta2(seed, n, 4); });
  add("strong_crystal_127_2", 48, [](uint64_t seed, int n) { return crystal_delta2(seed, n, 7); });
  return cases;
}

// FRAMES OF LISTED DRAWS

// A frame's noise, delay and arrival come from its draw number alone, so a
// listed draw reruns the same under any --seed. The option --draws
// FIRST:COUNT runs a range of draws in place of the listed ones, which is how
// rare noise realizations are found.
std::vector<int> draws_override;

// Binary maximal-length code of x^degree + x^tap + 1, an LFSR output of 1
// sent as +1, from the all-ones state
std::vector<int> lfsr_code(int degree, int tap) {
  std::vector<int> bits(size_t(degree), 1);
  const size_t length = (size_t(1) << degree) - 1;
  while (bits.size() < length) {
    const size_t n = bits.size() - size_t(degree);
    bits.push_back(bits[n] ^ bits[n + size_t(tap)]);
  }
  std::vector<int> code;
  for (int bit : bits) code.push_back(bit ? 1 : -1);
  return code;
}

struct DrawnFrame {
  TxFrameConfig frame;
  LinkOptions options;
  double bound = kDirectedBoundUnits;  // RX_TS against the direct path
  int detect_windows = 0;  // DETECT within this many symbols of the first chip, 0 leaves it open
};

struct DrawnOutcome {
  bool sent = false;
  bool good = false;
  bool done = false;
  uint32_t events = 0;
  double error = 0;
  double detect_symbols = -1;  // first DETECT after the first chip reached the port
  double pnr_db = 0;
  uint32_t pre_fp = 0;
};

// One frame with its events taken as they come. The frame must end with
// RX_DONE and CIR_DONE and no error event, after DETECT and SFD_DETECT, with
// RX_TS within the bound of the direct path.
DrawnOutcome drawn_frame(uint64_t seed, const DrawnFrame& drawn, const std::string& label) {
  DrawnOutcome result;
  std::string why;
  const Burst* burst = strong_burst(seed, drawn.frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", label.c_str(), why.c_str());
    return result;
  }
  result.sent = true;
  LinkOptions options = drawn.options;
  options.rx_ant_dly = uint32_t(Random(seed * 13 + 5).bits(10));
  Receiver rx(seed, options, label);
  rx.setup(drawn.frame);
  TsBench& ts = rx.ts();
  rx.arm();
  const double expected = rx.send(*burst, options.arrival_cycles);
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT);
  const int64_t first_chip =
      int64_t(rx.arm_cycle()) + options.arrival_cycles + std::llround(options.delay / 4.0) + kRxPortLatency;

  // events as they come
  const uint64_t limit = ts.cycle() + uint64_t(options.arrival_cycles) + rx.frame_cycles(*burst) + kCirCycles;
  int64_t detect = -1;
  uint32_t events = 0;
  while (ts.cycle() < limit) {
    if (!ts.run_until([&] { return ts.top().irq != 0; }, limit - ts.cycle())) break;
    const uint32_t status = ts.irq_status();
    if ((status & EU_IRQ_DETECT) && detect < 0) detect = int64_t(ts.cycle());
    events |= status;
    ts.write(EU_REG_IRQ_STATUS, status & (EU_IRQ_DETECT | EU_IRQ_SFD_DETECT));
    if (status & (EU_IRQ_CIR_DONE | kRxErrors)) break;
  }
  ts.run(4);
  events |= ts.irq_status();
  result.events = events;
  const uint64_t rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
  result.pre_fp = ts.read(EU_REG_PRE_FP);
  result.error = ts_error(rx_ts, expected);
  const double symbol_cycles = double(drawn.frame.sym_samples()) / 4.0;
  if (detect >= 0) result.detect_symbols = double(detect - first_chip) / symbol_cycles;

  bool good = true;
  result.done = (events & EU_IRQ_RX_DONE) && (events & EU_IRQ_CIR_DONE) && !(events & kRxErrors);
  if (!(events & EU_IRQ_DETECT)) good = ts.fail("no DETECT, events 0x%03x", events);
  else if (drawn.detect_windows > 0 && result.detect_symbols > drawn.detect_windows)
    good = ts.fail("DETECT %.1f symbols after the first chip, expected within %d", result.detect_symbols,
                   drawn.detect_windows);
  if (!result.done || !(events & EU_IRQ_SFD_DETECT)) {
    good = ts.fail("events 0x%03x without RX_DONE, CIR_DONE and SFD_DETECT or with an error", events);
  } else {
    double peak = 0;
    double noise = 0;
    rx.peak_and_noise(result.pre_fp, peak, noise);
    result.pnr_db = 10.0 * std::log10(std::max(peak, 1.0) / noise);
  }
  if (result.done && std::fabs(result.error) > drawn.bound) {
    good = ts.fail("RX_TS error %+.2f units (%+.2f samples), bound %.0f (PRE_FP 0x%08x)", result.error,
                   result.error / 64.0, drawn.bound, result.pre_fp);
    rx.print_taps(result.pre_fp);
    rx.print_strongest(result.pre_fp);
  }
  std::fprintf(stderr,
               "%s: delay %.2f arrival %" PRId64 ", events 0x%03x, DETECT %+.1f symbols after the first chip, "
               "pnr %.1f dB, RX_TS error %+.2f units\n",
               label.c_str(), options.delay, options.arrival_cycles, events, result.detect_symbols, result.pnr_db,
               result.error);
  result.good = ts.healthy() && good;
  return result;
}

using DrawnDraw = std::function<DrawnFrame(int draw)>;

// Every listed draw must be received on its path, and the RMS error over the
// draws must meet requirement target 1.
bool case_drawn(const std::string& name, uint64_t seed_base, const std::vector<int>& listed, const DrawnDraw& draw) {
  const std::vector<int>& draws = draws_override.empty() ? listed : draws_override;
  int failed = 0;
  int missed = 0;
  std::string failing;
  Tally tally;
  for (size_t index = 0; index < draws.size(); ++index) {
    const int n = draws[index];
    const DrawnFrame drawn = draw(n);
    if (index == 0)
      std::printf("%s: (%d, %d) P %d, truth pnr %.1f dB, draw %d first\n", name.c_str(), drawn.frame.code_len(),
                  drawn.frame.delta(), drawn.frame.pre_syms,
                  truth_pnr_db(channel_paths(drawn.options), drawn.options.amplitude, drawn.options.noise_sigma,
                               preamble_pulses(drawn.frame.code, kNominalAccSyms)),
                  n);
    const DrawnOutcome outcome = drawn_frame(seed_base + uint64_t(n), drawn, name + " draw " + std::to_string(n));
    if (!outcome.sent) return false;
    if (!outcome.good) {
      ++failed;
      failing += " " + std::to_string(n);
    }
    if (outcome.done) tally.add(outcome.error, outcome.pnr_db);
    else ++missed;
  }
  std::printf("%s: %zu draws, %d failed%s, %d without RX_TS, RMS %.1f ps over %d with RX_TS (worst %+.1f ps), "
              "target %.0f ps\n",
              name.c_str(), draws.size(), failed, failing.empty() ? "" : (" (draws" + failing + ")").c_str(), missed,
              tally.rms() * kPicoPerUnit, tally.count, tally.worst * kPicoPerUnit, kTargetPs);
  return failed == 0 && tally.count > 0 && tally.rms() * kPicoPerUnit <= kTargetPs;
}

// FIRST PATH ON A CODE COPY

// The target setting with a fixed front-end gain and no offsets, the direct
// path at 0.15 samples and its first chip 507 cycles after RX_START. A tap a
// whole number of 2 delta samples ahead of a path holds that path's code
// copy, and with the noise in phase it must still stay under the first-path
// threshold.
DrawnFrame copy_frame(const std::vector<int>& code, int delta_log2, const std::vector<int>& pattern) {
  DrawnFrame drawn;
  drawn.frame.code = code;
  drawn.frame.delta_log2 = delta_log2;
  drawn.frame.pre_syms = 64;
  drawn.frame.sfd = pattern;
  LinkOptions& options = drawn.options;
  options.delay = 0.15;
  options.arrival_cycles = 507;
  options.loop_cfg = target_loop_cfg(false);
  options.sfd_timeout = uint32_t(drawn.frame.pre_syms + drawn.frame.sfd_len() + 16);
  options.gain_db_per_step = 0.0;
  options.reference_on_any_path = true;
  drawn.bound = kMultipathBoundUnits;
  return drawn;
}

const std::vector<int> kCopySfd = {1, -1, 1, 1, 1, -1, -1, -1};

DrawnFrame copy_63_2(int) {
  DrawnFrame drawn = copy_frame(lfsr_code(6, 1), 1, kCopySfd);
  LinkOptions& options = drawn.options;
  options.phase = -0.40;
  options.echoes = {ChannelPath{9.63, std::polar(0.82, 0.43 + 0.40)},
                    ChannelPath{23.59, std::polar(0.38, -1.73 + 0.40)}};
  options.amplitude = 5.41;
  options.noise_sigma = 5.38;
  return drawn;
}

// The phases are not given for this channel, so each draw takes its own.
DrawnFrame copy_31_4(int n) {
  DrawnFrame drawn = copy_frame(lfsr_code(5, 2), 2, kCopySfd);
  Random random(uint64_t(n) * 7727 + 31);
  LinkOptions& options = drawn.options;
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  options.echoes = {ChannelPath{4.08, std::polar(0.32, random.uniform(0.0, 2.0 * M_PI))},
                    ChannelPath{7.71, std::polar(0.43, random.uniform(0.0, 2.0 * M_PI))},
                    ChannelPath{13.30, std::polar(0.29, random.uniform(0.0, 2.0 * M_PI))}};
  options.amplitude = 6.0;
  options.noise_sigma = 4.11;
  return drawn;
}

// STRONG FRAMES AT THE TARGET SETTING

// (63, 2) through a front end that follows agc_code at 1 dB a step, the noise
// at AGC_TARGET at AGC_INIT and the direct path 12 dB over it, the first chip
// 50 to 120 cycles after RX_START, while the AGC still steps the gain down.
DrawnFrame agc_sfd_63_2(int n) {
  Random random(uint64_t(n) * 7741 + 63);
  DrawnFrame drawn;
  drawn.frame.code = lfsr_code(6, 1);
  drawn.frame.delta_log2 = 1;
  drawn.frame.pre_syms = 64;
  drawn.frame.sfd = kStrongSfd;
  LinkOptions& options = drawn.options;
  options.delay = random.uniform(20.0, 300.0);
  options.arrival_cycles = random.range(50, 120);
  options.phase = -1.40;
  options.echoes = {ChannelPath{2.65, std::polar(0.25, 1.40 + 1.40)},
                    ChannelPath{10.82, std::polar(0.81, 2.40 + 1.40)}};
  options.reference_on_any_path = true;
  options.amplitude = 12.15;
  options.noise_sigma = kFollowedNoise;
  options.gain_db_per_step = 1.0;
  options.loop_cfg = target_loop_cfg(false);
  options.sfd_timeout = uint32_t(drawn.frame.pre_syms + drawn.frame.sfd_len() + 16);
  drawn.bound = kMultipathBoundUnits;
  return drawn;
}

// Code of 128 elements whose periodic autocorrelation is 108 at shifts 15 and
// 113 against 128 at the peak
std::vector<int> sidelobe_code_128() {
  std::vector<int> code;
  for (int i = 0; i < 128; ++i) code.push_back(i % 3 == 0 || (7919 * i) % 5 < 2 ? 1 : -1);
  return code;
}

// A single clean path at (128, 4) from a remote crystal off by ppm, which
// moves the carrier and the sample clock together, at a fixed front-end
// gain. Detection must come within six windows of the first chip, where the
// acquisition section puts the first soft value against a channel estimate
// inside a short preamble.
DrawnFrame sidelobe_128_4(int n, double ppm, double amplitude) {
  Random random(uint64_t(n) * 7753 + 128);
  DrawnFrame drawn;
  drawn.frame.code = sidelobe_code_128();
  drawn.frame.delta_log2 = 2;
  drawn.frame.pre_syms = 40;
  drawn.frame.sfd = kStrongSfd;
  LinkOptions& options = drawn.options;
  options.delay = random.uniform(20.0, 300.0);
  options.arrival_cycles = 300 + int64_t(random.bits(9));
  options.phase = random.uniform(0.0, 2.0 * M_PI);
  options.amplitude = amplitude;
  options.noise_sigma = kStrongNoise;
  options.gain_db_per_step = 0.0;
  options.cfo_ppm = ppm;
  options.sco_ppm = -ppm;
  options.loop_cfg = target_loop_cfg(false);
  options.sfd_timeout = uint32_t(drawn.frame.pre_syms + drawn.frame.sfd_len() + 16);
  drawn.bound = kDirectedBoundUnits;
  drawn.detect_windows = 6;
  return drawn;
}

// SLIPS AFTER THE ESTIMATE FREEZES

// Both channels run at (127, 4) with the m-sequence of x^7 + x + 1 in these
// table words, on a 7,987.2 MHz carrier, which leaves LOOP_RECIP at reset.
// Their path delays count from the first sample of the cycle of the first
// chip, half a sample ahead of the channel's zero delay.
constexpr uint32_t kSlipCodeWords[] = {0xd7ff7ffd, 0x7d57f77f, 0x7757d77f, 0x57fdd55f,
                                       0x75d7df7f, 0x5fd755d7, 0x7d5d5df7, 0x1557777d};

std::vector<int> table_code(const uint32_t* words, int length) {
  std::vector<int> code;
  for (int n = 0; n < length; ++n) code.push_back(chip_value(words[n / 16] >> (2 * (n % 16))));
  return code;
}

DrawnFrame slip_frame(const std::vector<int>& pattern) {
  DrawnFrame drawn;
  drawn.frame.code = table_code(kSlipCodeWords, 127);
  drawn.frame.delta_log2 = 2;
  drawn.frame.pre_syms = 64;
  drawn.frame.sfd = pattern;
  LinkOptions& options = drawn.options;
  options.carrier_hz = kRemoteCarrierHz;
  options.loop_cfg = target_loop_cfg(false);
  options.sfd_timeout = uint32_t(drawn.frame.pre_syms + drawn.frame.sfd_len() + 16);
  drawn.bound = kMultipathBoundUnits;
  return drawn;
}

// A direct path and a reflection 11.33 samples later at 0.68, through a front
// end that follows agc_code, with the noise at AGC_TARGET at AGC_INIT, and a
// remote oscillator 39.7 ppm fast
DrawnFrame slip_early_127_4(int) {
  DrawnFrame drawn = slip_frame({0, 1, 0, -1, 1, 0, 0, -1});
  LinkOptions& options = drawn.options;
  options.delay = -0.335 - kSendOffset;
  options.arrival_cycles = 157;
  options.phase = -2.34;
  options.echoes = {ChannelPath{11.33, std::polar(0.68, 1.97 + 2.34)}};
  options.amplitude = 11.19;
  options.noise_sigma = kFollowedNoise;
  options.gain_db_per_step = 1.0;
  options.cfo_ppm = -39.7;
  options.sco_ppm = 39.7;
  options.fp_pre_cfg = 0x00202440;
  options.fp_pre_tail = 0x000503F1;
  return drawn;
}

// A direct path and reflections 4.88 and 13.13 samples later at 0.76 and
// 0.28, a fixed front-end gain and no offset
DrawnFrame slip_lost_127_4(int) {
  DrawnFrame drawn = slip_frame({-1, 1, 1, -1, -1, 1, 0, 1, 1, 1, 0, -1, -1, 1, -1, -1, 0, -1, -1, -1, -1, 1, 1});
  LinkOptions& options = drawn.options;
  options.delay = -0.506 - kSendOffset;
  options.arrival_cycles = 486;
  options.phase = 0.92;
  options.echoes = {ChannelPath{4.88, std::polar(0.76, -0.30 - 0.92)},
                    ChannelPath{13.13, std::polar(0.28, 2.61 - 0.92)}};
  options.amplitude = 9.81;
  options.noise_sigma = kStrongNoise;
  options.gain_db_per_step = 0.0;
  options.fp_pre_tail = 0x000503F0;
  return drawn;
}

enum class SfdPlace { OnSfd, Early, Late, None };

struct SlipOutcome {
  bool sent = false;
  bool good = false;
  SfdPlace place = SfdPlace::None;
  bool on_path = false;
};

// One frame whose SFD_DETECT must come on its SFD: no earlier than the last
// SFD pulse at the port and no later than half a symbol after RMARKER. It
// must end with RX_DONE and CIR_DONE and no error event, and RX_TS must lie
// within the bound of the direct path.
SlipOutcome slip_check(uint64_t seed, const DrawnFrame& drawn, const std::string& label) {
  SlipOutcome result;
  std::string why;
  const Burst* burst = strong_burst(seed, drawn.frame, why);
  if (!burst) {
    std::fprintf(stderr, "%s: %s\n", label.c_str(), why.c_str());
    return result;
  }
  result.sent = true;
  LinkOptions options = drawn.options;
  options.rx_ant_dly = uint32_t(Random(seed * 13 + 5).bits(10));

  // A burst sent from lane 1 begins with an empty chip, which the delay
  // takes back, so the first chip keeps its place after RX_START.
  options.delay -= 2.0 * transmitter_draw(seed).lane;
  Receiver rx(seed, options, label);
  rx.setup(drawn.frame);
  TsBench& ts = rx.ts();
  rx.arm();
  const double expected = rx.send(*burst, options.arrival_cycles);
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT);
  const int64_t first_chip = int64_t(rx.arm_cycle()) + options.arrival_cycles + kRxPortLatency;

  // events as they come
  const FrameEvents seen = watch_frame(
      ts, ts.cycle() + uint64_t(options.arrival_cycles) + rx.frame_cycles(*burst) + kCirCycles);
  const int64_t detect = seen.detect;
  const int64_t sfd = seen.sfd;
  const uint32_t events = seen.events;
  const uint32_t status = ts.read(EU_REG_STATUS);
  const uint64_t rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
  const double error = ts_error(rx_ts, expected);

  const double arrival = expected + options.rx_ant_dly;
  const double symbol = double(drawn.frame.sym_samples()) / 4.0;
  const int64_t rmarker = ts.cycle_of(ts_wrap(uint64_t(std::llround(arrival))));
  const double last_pulse = arrival - 64.0 * double(2 << drawn.frame.delta_log2);
  const int64_t low = ts.cycle_of(ts_wrap(uint64_t(std::llround(last_pulse)))) + kHitToIrq;
  const int64_t high = rmarker + int64_t(symbol / 2.0);
  if (sfd >= 0) result.place = sfd < low ? SfdPlace::Early : sfd > high ? SfdPlace::Late : SfdPlace::OnSfd;

  bool good = true;
  const bool done = (events & EU_IRQ_RX_DONE) && (events & EU_IRQ_CIR_DONE) && !(events & kRxErrors);
  if (!(events & EU_IRQ_DETECT)) good = ts.fail("no DETECT");
  if (!done) good = ts.fail("events 0x%03x without RX_DONE and CIR_DONE or with an error", events);
  if (sfd < 0) {
    good = ts.fail("no SFD_DETECT");
  } else if (result.place != SfdPlace::OnSfd) {
    good = ts.fail("SFD_DETECT %+.1f symbols from RMARKER, expected %+.1f to %+.1f", double(sfd - rmarker) / symbol,
                   double(low - rmarker) / symbol, double(high - rmarker) / symbol);
  }
  result.on_path = done && std::fabs(error) <= drawn.bound;
  if (done && !result.on_path)
    good = ts.fail("RX_TS error %+.2f units (%+.2f symbols), bound %.0f", error,
                   error / (64.0 * drawn.frame.sym_samples()), drawn.bound);
  char hit[32] = "none";
  if (sfd >= 0) std::snprintf(hit, sizeof hit, "%+.2f symbols from RMARKER", double(sfd - rmarker) / symbol);
  char stamp[64] = "no RX_TS";
  if (done) {
    double peak = 0;
    double noise = 0;
    rx.peak_and_noise(ts.read(EU_REG_PRE_FP), peak, noise);
    const double pnr_db = 10.0 * std::log10(std::max(peak, 1.0) / noise);
    std::snprintf(stamp, sizeof stamp, "pnr %.1f dB, RX_TS error %+.2f units", pnr_db, error);
  }
  std::fprintf(stderr,
               "%s: events 0x%03x, DETECT %+.1f symbols after the first chip, SFD_DETECT %s, STATUS 0x%08x, %s\n",
               label.c_str(), events, detect < 0 ? -1.0 : double(detect - first_chip) / symbol, hit, status, stamp);
  result.good = ts.healthy() && good;
  return result;
}

// The listed draws of each channel lead with draws picked by a search over
// draw numbers for their rare noise and end with ordinary ones. The sweep
// counts a run of consecutive draws that holds some of the listed ones.
constexpr uint64_t kSlipEarlySeeds = 1274000;
constexpr uint64_t kSlipLostSeeds = 1275000;

std::vector<int> draw_run(int first, int count) {
  std::vector<int> draws;
  for (int n = first; n < first + count; ++n) draws.push_back(n);
  return draws;
}

// Every frame counts. The summary splits the failed frames by where their
// SFD_DETECT came.
bool case_slip(const std::string& name, uint64_t seed_base, const std::vector<int>& listed, const DrawnDraw& draw) {
  const std::vector<int>& draws = draws_override.empty() ? listed : draws_override;
  int received = 0;
  int early = 0;
  int late = 0;
  int lost = 0;
  int off_path = 0;
  std::string failing;
  for (size_t index = 0; index < draws.size(); ++index) {
    const int n = draws[index];
    const DrawnFrame drawn = draw(n);
    if (index == 0)
      std::printf("%s: (%d, %d) P %d S %d, truth pnr %.1f dB, draw %d first\n", name.c_str(), drawn.frame.code_len(),
                  drawn.frame.delta(), drawn.frame.pre_syms, drawn.frame.sfd_len(),
                  truth_pnr_db(channel_paths(drawn.options), drawn.options.amplitude, drawn.options.noise_sigma,
                               preamble_pulses(drawn.frame.code, drawn.frame.pre_syms)),
                  n);
    const SlipOutcome outcome = slip_check(seed_base + uint64_t(n), drawn, name + " draw " + std::to_string(n));
    if (!outcome.sent) return false;
    received += outcome.good;
    early += outcome.place == SfdPlace::Early;
    late += outcome.place == SfdPlace::Late;
    lost += outcome.place == SfdPlace::None;
    off_path += outcome.place == SfdPlace::OnSfd && !outcome.on_path;
    if (!outcome.good) failing += " " + std::to_string(n);
  }
  std::printf("%s: %zu draws, %d received on their SFD and direct path, %d with SFD_DETECT before the last SFD "
              "pulse, %d with it late, %d without it, %d on the SFD with RX_TS off the direct path%s\n",
              name.c_str(), draws.size(), received, early, late, lost, off_path,
              failing.empty() ? "" : (", failed draws" + failing).c_str());
  return received == int(draws.size());
}

// CASE TABLE

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<Pair> directed_pairs() {
  return {{15, 1},  {31, 1}, {63, 1}, {127, 1}, {128, 1}, {15, 2}, {31, 2}, {63, 2},
          {100, 2}, {127, 2}, {128, 2}, {15, 3}, {45, 3}, {64, 3}, {15, 4}, {32, 4},
          {15, 5},  {16, 5}};
}

std::vector<Pair> legal_pairs() {
  std::vector<Pair> pairs;
  for (int delta_log2 = 1; delta_log2 <= 5; ++delta_log2)
    for (int code_len = 15; code_len <= 128; ++code_len)
      if (pair_legal(code_len, delta_log2)) pairs.push_back({code_len, delta_log2});
  return pairs;
}

std::vector<Case> build_cases(bool sweep) {
  std::vector<Case> cases;
  const std::vector<Pair> pairs = sweep ? legal_pairs() : directed_pairs();
  for (const Pair& pair : pairs)
    cases.push_back({"known_delay_" + pair_name(pair), [pair](uint64_t seed) { return case_known_delay(seed, pair); }});

  // Amplitude 6 keeps the noisiest runs inside the 6-bit ADC.
  if (sweep) {
    const RmsRun clean{"rms", kTargetPairs, 84, 1.0, 10.0, 0.0};
    // The noisy runs hold the AGC off. At the reset AGC two of these frames
    // put the first path on a code copy ahead of the single path.
    RmsRun noisy{"rms_noisy", kTargetPairs, 84, 0.0, 6.0, 34.0};
    noisy.fixed_gain = true;
    cases.push_back({clean.name, [clean](uint64_t seed) { return case_rms(seed, clean); }});
    cases.push_back({noisy.name, [noisy](uint64_t seed) { return case_rms(seed, noisy); }});
    const RmsRun multipath{"rms_multipath", kTargetPairs, 84, 0.0, 6.0, 0.0, true, true};
    cases.push_back({multipath.name, [multipath](uint64_t seed) { return case_target1(seed, multipath); }});
    const UnderRun under{"direct_under_reflection", 8, {25, 27, 29, 31, 33, 35, 37, 39, 41, 43, 45}};
    cases.push_back({under.name, [under](uint64_t seed) { return case_under_reflection(seed, under); }});
    cases.push_back({"sco_sweep", case_drift_sweep});
    for (const StrongCase& entry : strong_cases(true)) cases.push_back({entry.name, entry.run});
    cases.push_back({"slip_sfd_early_L127_d4_sweep", [](uint64_t) {
                       return case_slip("slip_sfd_early_L127_d4_sweep", kSlipEarlySeeds, draw_run(2600, 400),
                                        slip_early_127_4);
                     }});
    cases.push_back({"slip_sfd_lost_L127_d4_sweep", [](uint64_t) {
                       return case_slip("slip_sfd_lost_L127_d4_sweep", kSlipLostSeeds, draw_run(0, 200),
                                        slip_lost_127_4);
                     }});
    return cases;
  }
  RmsRun noisy{"rms_short", kTargetPairs, 6, 0.0, 6.0, 34.0};
  noisy.fixed_gain = true;  // as rms_noisy
  cases.push_back({noisy.name, [noisy](uint64_t seed) { return case_rms(seed, noisy); }});
  const RmsRun multipath{"rms_multipath_short", kTargetPairs, 5, 0.0, 6.0, 0.0, true, true};
  cases.push_back({multipath.name, [multipath](uint64_t seed) { return case_target1(seed, multipath); }});
  const UnderRun under{"direct_under_reflection_short", 1, {25, 35, 45}};
  cases.push_back({under.name, [under](uint64_t seed) { return case_under_reflection(seed, under); }});
  cases.push_back({"sidelobe_guard_off", case_sidelobe_guard_off});
  cases.push_back({"weak_first_path", case_weak_first_path});
  cases.push_back({"long_echo_15_2", case_long_echo});

  // Frame 72 of the sweep's clean RMS run at (31, 2)
  cases.push_back({"early_sfd_31_2", [](uint64_t) {
                     const RmsRun clean{"early_sfd_31_2", {{31, 1}}, 84, 1.0, 10.0, 0.0};
                     const LinkOptions options = rms_options(1, clean, clean.pairs[0], 71);
                     return known_delay(171, 31, 1, options, kDirectedBoundUnits, clean.name).good;
                   }});
  cases.push_back({"short_sfd_default_cfg", [](uint64_t seed) {
                     LinkOptions options;
                     return known_delay(seed, 127, 2, options, kDirectedBoundUnits, "short_sfd_default_cfg", 8).good;
                   }});
  cases.push_back({"rx_counter_wrap", case_counter_wrap});
  cases.push_back({"sfd_missed", case_sfd_missed});
  cases.push_back({"sample_gap", [](uint64_t seed) { return case_upset(seed, Upset::SampleGap, "sample_gap"); }});
  cases.push_back({"pll_loss_rx", [](uint64_t seed) { return case_upset(seed, Upset::PllLoss, "pll_loss_rx"); }});
  cases.push_back({"tx_inside_rx", [](uint64_t seed) { return case_upset(seed, Upset::TxInside, "tx_inside_rx"); }});

  // Offsets at (127, 4) and (31, 16)
  for (const Pair& pair : {Pair{127, 2}, Pair{31, 4}}) {
    for (double ppm : {20.0, -40.0}) {
      const std::string away = "sco_" + ppm_name(ppm) + "_" + pair_name(pair);
      const std::string wrap = "sco_wrap_" + ppm_name(ppm) + "_" + pair_name(pair);
      cases.push_back({away, [=](uint64_t seed) { return case_sample_clock(seed, pair, ppm, WrapPlace::Away, away); }});
      cases.push_back(
          {wrap, [=](uint64_t seed) { return case_sample_clock(seed, pair, ppm, WrapPlace::BeforeBoundary, wrap); }});
    }
  }
  cases.push_back({"sco_no_drift_p20_127_4", case_no_drift});
  // Frame 4 of the sweep at (31, 16) and +20 ppm, where a slip follows the
  // detection within a symbol
  cases.push_back({"sco_slip_p20_31_16", [](uint64_t) {
                     bool built = false;
                     return drift_frame(1, Pair{31, 4}, 20.0, 4, "sco_slip_p20_31_16", &built).good;
                   }});
  for (double ppm : {40.0, -40.0}) {
    const std::string name = "sco_wrap_scan_" + ppm_name(ppm) + "_31_4";
    cases.push_back({name, [=](uint64_t seed) { return case_wrap_scan(seed, ppm, name); }});
  }
  for (const Pair& pair : {Pair{127, 2}, Pair{31, 4}})
    for (double ppm : {20.0, -20.0, 40.0, -40.0}) {
      const std::string name = "cfo_" + ppm_name(ppm) + "_" + pair_name(pair);
      cases.push_back({name, [=](uint64_t seed) { return case_carrier(seed, pair, ppm, 0.0, name); }});
    }

  // SFD after the first channel estimate: the offset search at reset values,
  // the offset search with the loop under oscillator offsets, and the rake
  // score alone
  cases.push_back({"sfd_first_estimate_31_4", [](uint64_t seed) {
                     return case_sfd_first_estimate(seed, Pair{31, 2}, "offset_31_4", LinkOptions{}, {0.0, 0.0},
                                                    "sfd_first_estimate_31_4");
                   }});
  cases.push_back({"sfd_first_estimate_loop_127_4", [](uint64_t seed) {
                     LinkOptions options;
                     options.loop_cfg = target_loop_cfg(false);
                     return case_sfd_first_estimate(seed, Pair{127, 2}, "loop_127_4", options,
                                                    {20.0, -27.0, 34.0, -40.0}, "sfd_first_estimate_loop_127_4");
                   }});
  cases.push_back({"sfd_first_estimate_rake_31_4", [](uint64_t seed) {
                     LinkOptions options;
                     options.offset_search = false;
                     return case_sfd_first_estimate(seed, Pair{31, 2}, "rake_31_4", options, {0.0, 0.0},
                                                    "sfd_first_estimate_rake_31_4");
                   }});

  // A receiver crystal 40 ppm fast raises the carrier and shortens the sample
  // period together.
  cases.push_back({"clock_p40_127_4", [](uint64_t seed) {
                     return case_carrier(seed, Pair{127, 2}, 40.0, -40.0, "clock_p40_127_4");
                   }});
  for (const StrongCase& entry : strong_cases(false)) cases.push_back({entry.name, entry.run});

  // Frames of listed draws. Each list leads with draws picked by a search over
  // draw numbers for their rare noise and ends with ordinary ones.
  cases.push_back({"copy_first_path_L63_d2", [](uint64_t) {
                     return case_drawn("copy_first_path_L63_d2", 630000, {594, 658, 984, 1301, 0, 1}, copy_63_2);
                   }});
  cases.push_back({"copy_first_path_L31_d4", [](uint64_t) {
                     return case_drawn("copy_first_path_L31_d4", 310000, {386, 490, 1307, 0, 1}, copy_31_4);
                   }});
  cases.push_back({"strong_agc_sfd_L63_d2", [](uint64_t) {
                     return case_drawn("strong_agc_sfd_L63_d2", 632000, {632, 765, 944, 0, 1}, agc_sfd_63_2);
                   }});
  cases.push_back({"strong_sidelobe_L128_d4", [](uint64_t) {
                     return case_drawn("strong_sidelobe_L128_d4", 128000, {2, 5, 32, 0, 1},
                                       [](int n) { return sidelobe_128_4(n, 20.3, 18.5); });
                   }});
  cases.push_back({"strong_sidelobe_m15p5_L128_d4", [](uint64_t) {
                     return case_drawn("strong_sidelobe_m15p5_L128_d4", 128500, {89, 9, 0, 1, 4},
                                       [](int n) { return sidelobe_128_4(n, -15.5, 15.9); });
                   }});
  cases.push_back({"slip_sfd_early_L127_d4", [](uint64_t) {
                     return case_slip("slip_sfd_early_L127_d4", kSlipEarlySeeds, {1801, 2611, 2842, 0, 1},
                                      slip_early_127_4);
                   }});
  cases.push_back({"slip_sfd_lost_L127_d4", [](uint64_t) {
                     return case_slip("slip_sfd_lost_L127_d4", kSlipLostSeeds, {44, 51, 52, 0, 1}, slip_lost_127_4);
                   }});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  bool sweep = false;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (!std::strcmp(argv[n], "--sweep")) sweep = true;
    else if (!std::strcmp(argv[n], "--draws") && n + 1 < argc) {
      int first = 0;
      int count = 0;
      if (std::sscanf(argv[++n], "%d:%d", &first, &count) != 2 || count <= 0) {
        std::fprintf(stderr, "--draws takes FIRST:COUNT\n");
        return 2;
      }
      for (int draw = first; draw < first + count; ++draw) draws_override.push_back(draw);
    }
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  int failures = 0;
  int ran = 0;
  for (const Case& entry : build_cases(sweep)) {
    if (!only.empty() && only != entry.name) continue;
    ++ran;
    bool good = false;
    try {
      good = entry.run(seed);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name.c_str(), error.what());
    }
    std::fflush(stderr);
    std::printf("%s loopback.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    failures += !good;
    for (const auto& [name, passed] : extra_results) {
      std::printf("%s loopback.%s seed=%" PRIu64 "\n", passed ? "PASS" : "FAIL", name.c_str(), seed);
      failures += !passed;
    }
    extra_results.clear();
    std::fflush(stdout);
  }
  if (ran == 0) {
    std::printf("FAIL loopback: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}
