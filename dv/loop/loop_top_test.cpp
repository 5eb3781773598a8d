#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "eu_frame.h"
#include "txts_bench.h"

using namespace eu;

namespace {

constexpr uint64_t kWatchdogCycles = 2000000;
constexpr uint64_t kCirCycles = 12000;
constexpr double kCarrierHz = 8.0e9;
constexpr uint32_t kRecip8Ghz = 0x3CF00000u;  // 487.5 in u11.21
constexpr uint32_t kFrontCfgFixedGain = 0x20100608;
constexpr uint32_t kRxErrors = EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS;
constexpr int kD0 = 48;
constexpr double kTargetPpm = 0.2;
constexpr int64_t kChannelLead = 4;  // cycles from the channel's first sample to the RX_START pulse

// Loop registers
constexpr uint16_t kLoopCfg = EU_REG_LOOP_CFG;
constexpr uint16_t kLoopRecip = EU_REG_LOOP_RECIP;
constexpr uint16_t kClockOffset = EU_REG_CLOCK_OFFSET;
constexpr uint16_t kLoopStatus = EU_REG_LOOP_STATUS;
constexpr uint32_t kEnable = EU_LOOP_CFG_ENABLE;
constexpr uint32_t kDriftTrack = EU_LOOP_CFG_DRIFT_TRACK;
constexpr uint32_t kGainAuto = EU_LOOP_CFG_GAIN_AUTO;

// A single path with little noise, so the CIR alone must hold the timestamp.
constexpr double kBoundUnits = 4.0;

const CodeBook& code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

struct Burst {
  Trits chips;
  uint64_t t0 = 0;
  uint64_t rmarker = 0;
  size_t preamble_chips = 0;
};

TxFrameConfig frame_for(int code_len, int delta_log2, int pre_syms) {
  TxFrameConfig config;
  const Trits code = code_book().code(code_len);
  const Trits sfd = code_book().sfd(16);
  config.code.assign(code.begin(), code.end());
  config.sfd.assign(sfd.begin(), sfd.end());
  config.delta_log2 = delta_log2;
  config.pre_syms = pre_syms;
  return config;
}

// The chips as they left a transmitting eu_top
bool capture(uint64_t seed, const TxFrameConfig& frame, Burst& burst) {
  TsBench tx(seed, kWatchdogCycles, "transmitter");
  tx.reset();
  TxFrameConfig config = frame;
  tx.write_frame(config, 0);
  tx.read_counter();
  const TxSchedule span = tx_schedule(config);
  const uint64_t first = ts_wrap((tx.counter_at(tx.cycle()) & kCycleTimeMask) + kUnitsPerCycle * 300);
  config.tx_time = ts_wrap(first + kUnitsPerChip * span.span_chips);
  tx.write_tx_time(config.tx_time);
  tx.write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE);
  tx.bench().tx().clear();
  tx.command(EU_CTRL_TX_START);
  if (!tx.run_until([&] { return tx.top().irq != 0; }, 300 + span.port_cycles + 1000)) return false;
  for (const TxCycle& seen : tx.bench().tx()) {
    burst.chips.push_back(int8_t(chip_value(seen.chips)));
    burst.chips.push_back(int8_t(chip_value(seen.chips >> 2)));
  }
  const TxSchedule schedule = tx_schedule(config);
  burst.t0 = tx.counter_at(tx.bench().tx().front().cycle);
  burst.rmarker = schedule.rmarker;
  burst.preamble_chips = size_t(schedule.lane) + size_t(config.pre_syms) * size_t(config.symbol_chips());
  return tx.healthy() && burst.t0 == schedule.first_cycle;
}

struct Link {
  int code_len = 127;
  int delta_log2 = 2;
  double remote_ppm = 0;  // remote oscillator against ours, carrier and sample clock alike
  int pre_syms = 64;
  double amplitude = 10.0;
  double pnr_db = 0;  // nominal CIR peak-to-noise, zero for a fixed noise sigma
  double noise_sigma = 1.0;
  bool track = true;
};

struct Outcome {
  bool good = false;
  double offset_ppm = 0;
  double error_units = 0;
};

// One frame through the channel with the loop driving frequency and drift
Outcome receive(uint64_t seed, const Link& link, const std::string& name) {
  Outcome outcome;
  const TxFrameConfig frame = frame_for(link.code_len, link.delta_log2, link.pre_syms);
  Burst burst;
  if (!capture(seed ^ 0x7C5, frame, burst)) {
    std::fprintf(stderr, "%s: transmitter failed\n", name.c_str());
    return outcome;
  }

  Random random(seed * 31 + uint64_t(link.code_len));
  ChannelConfig channel;
  const double delay = random.uniform(20.0, 200.0);
  channel.paths = {ChannelPath{delay, 1.0}};
  channel.amplitude = link.amplitude;
  channel.noise_sigma = link.noise_sigma;
  if (link.pnr_db > 0) {
    double pulses = 0;
    for (int value : frame.code) pulses += value != 0 ? 64.0 : 0.0;
    channel.noise_sigma = link.amplitude * std::sqrt(pulses / (2.0 * std::pow(10.0, link.pnr_db / 10.0)));
  }
  channel.phase = random.uniform(0.0, 6.28);
  channel.carrier_hz = kCarrierHz;
  channel.cfo_ppm = -link.remote_ppm;  // our carrier lies below the remote's
  channel.sco_ppm = link.remote_ppm;  // and our sample period is longer
  Channel air(channel, seed * 977 + 3);

  TsBench rx(seed, kWatchdogCycles, name);
  rx.reset();
  const int sym_samples = frame.sym_samples();
  rx.write_frame(frame, 0);
  rx.write(EU_REG_FRONT_CFG, kFrontCfgFixedGain);
  rx.write(EU_REG_SFD_TIMEOUT, uint32_t(link.pre_syms + 32));
  const int tail_log2 = sym_samples >= 124 ? 5 : 4;
  const int tail_start = (sym_samples - kD0 + sym_samples / 2 - (1 << tail_log2) / 2) % sym_samples;
  rx.write(EU_REG_FP_PRE_CFG, 0xFFu << EU_FP_PRE_CFG_THRESH_MULT_SHIFT | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                  32u << EU_FP_PRE_CFG_BOUND_SHIFT);
  rx.write(EU_REG_FP_PRE_TAIL, uint32_t(tail_start) << EU_FP_PRE_TAIL_START_SHIFT |
                                   uint32_t(tail_log2) << EU_FP_PRE_TAIL_LOG2_SHIFT);
  rx.write(kLoopRecip, kRecip8Ghz);
  rx.write(kLoopCfg, link.track ? kEnable | kDriftTrack | kGainAuto : kGainAuto);
  rx.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
  rx.read_counter();
  rx.clear_irq();

  // The channel starts a fixed number of cycles ahead of the RX_START pulse,
  // so the noise that meets the frame does not depend on the APB timing.
  const uint64_t attach = rx.cycle();
  rx.bench().attach(&air, int64_t(attach));
  rx.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
  const uint64_t arm = rx.command(EU_CTRL_RX_START);
  if (arm != attach + uint64_t(kChannelLead))
    rx.fail("RX_START pulse %" PRIu64 " cycles after the channel start", arm - attach);

  const int64_t after_arm = 400;
  const double start = 4.0 * double(int64_t(arm) + after_arm - int64_t(attach)) + 0.5;
  air.transmit(burst.chips, start, burst.preamble_chips);
  const double rmarker_offset = double(ts_wrap(burst.rmarker - burst.t0));
  const double transmitted = 64.0 * (start + delay) + rmarker_offset;
  const double arrival = double(rx.counter_at(attach)) + transmitted / (1.0 + channel.sco_ppm * 1e-6);
  const double expected = rx_truth(arrival, 0);

  const bool ended = rx.run_until([&] { return rx.top().irq != 0; }, uint64_t(after_arm) + burst.chips.size() / 2 + kCirCycles);
  rx.run(4);
  const uint32_t events = rx.irq_status();
  const bool done = ended && (events & EU_IRQ_CIR_DONE) && (events & EU_IRQ_RX_DONE);
  const uint64_t rx_ts = rx.read_ts(EU_REG_RX_TS_LO);
  outcome.error_units = ts_error(rx_ts, expected);
  const int32_t offset = int32_t(rx.read(kClockOffset));
  const uint32_t status = rx.read(kLoopStatus);
  outcome.offset_ppm = double(offset) / 65536.0;
  bool good = done && (status & 1);
  if (!done) rx.fail("no frame, events 0x%03x", events);
  if (std::fabs(outcome.error_units) > kBoundUnits) rx.fail("RX_TS error %+.2f units", outcome.error_units);
  if (link.track && std::fabs(outcome.offset_ppm - link.remote_ppm) > kTargetPpm)
    rx.fail("clock offset %+.3f ppm for %+.1f ppm", outcome.offset_ppm, link.remote_ppm);
  std::printf("%s: remote %+.1f ppm, CLOCK_OFFSET %+.4f ppm (error %+.4f), %u loop updates, RX_TS error %+.2f units\n",
              name.c_str(), link.remote_ppm, outcome.offset_ppm, outcome.offset_ppm - link.remote_ppm, status >> 16,
              outcome.error_units);
  outcome.good = good && rx.healthy();
  return outcome;
}

bool report(const std::string& name, bool pass) {
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int n = 1; n < argc; ++n)
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);

  for (double ppm : {40.0, -40.0, 17.0, -3.0}) {
    Link link;
    link.remote_ppm = ppm;
    const std::string name = std::string("top_clock_") + (ppm < 0 ? "m" : "p") + std::to_string(int(std::fabs(ppm))) + "_127_4";
    report(name, receive(seed, link, name).good);
  }
  for (double ppm : {40.0, -25.0}) {
    Link link;
    link.code_len = 31;
    link.delta_log2 = 4;
    link.remote_ppm = ppm;
    // An m-sequence at (31, 16) leaves a copy of the path one element ahead,
    // which crosses the first-path threshold above about 42 dB, so the noise
    // holds the path near 36 dB.
    link.noise_sigma = 5.0;
    const std::string name = std::string("top_clock_") + (ppm < 0 ? "m" : "p") + std::to_string(int(std::fabs(ppm))) + "_31_16";
    report(name, receive(seed, link, name).good);
  }
  // Noise for a nominal 30 dB CIR peak-to-noise over 64 symbols
  for (double ppm : {40.0, -40.0, 20.0, -20.0, 5.0, -5.0}) {
    Link link;
    link.remote_ppm = ppm;
    link.amplitude = 6.0;
    link.pnr_db = 30.0;
    const std::string name = std::string("top_noisy_") + (ppm < 0 ? "m" : "p") + std::to_string(int(std::fabs(ppm))) + "_127_4";
    report(name, receive(seed, link, name).good);
  }

  // The longest preamble drifts by about 83 samples at 40 ppm.
  Link longest;
  longest.remote_ppm = 40.0;
  longest.pre_syms = 4096;
  report("top_long_preamble_p40_127_4", receive(seed, longest, "top_long_preamble_p40_127_4").good);
  return 0;
}
