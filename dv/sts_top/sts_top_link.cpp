#include "sts_top.h"

namespace sts_top {

// RECEIVE

// Early-detect, late-commit pulses: every STS pulse sent early with a random
// polarity
namespace {

Trits injection_chips(const Frame& frame, const StsFormat& layout, Random& random) {
  Trits chips(frame.chips.size(), 0);
  for (size_t n = 0; n < layout.pulses(); ++n)
    chips[frame.rmarker_chip + size_t(layout.pulse_chip(n))] = random.bits(1) ? 1 : -1;
  return chips;
}

// Every result word but the verdict is zero after a frame-end verdict.
void expect_results_zero(TsBench& ts, Outcome& outcome) {
  for (uint16_t address = kRelayResultFirst; address <= kRelayResultLast; address += 4) {
    const uint32_t word = ts.read(address);
    if (word == 0) continue;
    char text[96];
    std::snprintf(text, sizeof text, "result word 0x%04x is 0x%08x after a frame-end verdict", address, word);
    outcome.faults.push_back(text);
  }
}

// A frame-end verdict: the word for the SFD state of the frame, and zero
// result words
void expect_frame_end(TsBench& ts, Outcome& outcome) {
  const bool sfd_found = outcome.events & EU_IRQ_SFD_DETECT;
  const uint32_t expected = frame_end_verdict(sfd_found);
  if (outcome.verdict != expected) {
    char text[96];
    std::snprintf(text, sizeof text, "verdict 0x%04x at the frame end, expected 0x%04x with the SFD %s",
                  outcome.verdict, expected, sfd_found ? "found" : "not found");
    outcome.faults.push_back(text);
  }
  expect_results_zero(ts, outcome);
}

}  // namespace

// LOOP

// The reciprocal follows the carrier. At the target setting GAIN_AUTO stays
// set, so the hardware offsets KI for N and the STS spacing.
void program_loop(TsBench& ts, const Link& link) {
  ts.write(EU_REG_LOOP_RECIP, target_loop_recip(link.carrier_hz));
  ts.write(EU_REG_LOOP_CFG, link.target_setting ? target_loop_cfg(link.layout.segs != 0) : loop_cfg);
}

Outcome run_link(uint64_t seed, const Link& link, const std::string& name) {
  Outcome outcome;
  Random random(seed * 7 + 11);
  const StsSecret secret = draw_secret(random);
  const TxFrameConfig config = frame_config(link.pair, link.pre_syms);
  const int sym_samples = config.sym_samples();
  Frame frame = build_sts_frame(code_book().code(link.pair.code_len), config.delta(), link.pre_syms,
                                code_book().sfd(kSfdLen), link.layout, secret);
  if (!link.sts_on_air) std::fill(frame.chips.begin() + long(frame.rmarker_chip), frame.chips.end(), 0);

  // CHANNEL
  ChannelConfig channel_config;
  channel_config.paths = {ChannelPath{link.delay, 1.0}};
  for (const ChannelPath& echo : link.echoes)
    channel_config.paths.push_back(ChannelPath{link.delay + echo.delay, echo.gain});
  channel_config.amplitude = link.amplitude;
  channel_config.noise_sigma = link.noise_sigma;
  channel_config.phase = link.phase;
  // One oscillator error of the phone moves its carrier and sample clock
  // together, and the relay's own error comes on top of the phone's.
  channel_config.carrier_hz = link.carrier_hz;
  channel_config.cfo_ppm = -link.phone_ppm;
  channel_config.sco_ppm = link.phone_ppm;
  const double stretch = 1.0 + link.phone_ppm * 1e-6;
  channel_config.attack_advance = link.advance;
  channel_config.attack_gain = link.attack_gain;
  Channel channel(channel_config, seed * 977 + 3);
  std::vector<Complex> recorded;
  if (link.read_taps) channel.record(&recorded);

  // RECEIVER
  TsBench ts(seed, kWatchdogCycles, name);
  ts.reset();
  Access access{ts};
  if (link.prelude) link.prelude(ts, access);
  // The target setting leaves the AGC, ACQ_CFG0/1, both first-path
  // configurations and the relay thresholds at reset.
  const bool written = !link.target_setting;
  ts.write_frame(config);
  if (written) ts.write(EU_REG_FRONT_CFG, kFrontCfgFixedGain);
  ts.write(EU_REG_RX_ANT_DLY, link.rx_ant_dly);
  const int tail_log2 = sym_samples >= 124 ? 5 : 4;
  const int tail_start = (sym_samples - kStsD0 + sym_samples / 2 - (1 << tail_log2) / 2) % sym_samples;
  if (written)
    ts.write(EU_REG_FP_PRE_CFG, kThreshMult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                    2u << EU_FP_PRE_CFG_FLOOR_MARGIN_SHIFT | kBoundTaps << EU_FP_PRE_CFG_BOUND_SHIFT);
  ts.write(EU_REG_FP_PRE_TAIL, uint32_t(tail_start) << EU_FP_PRE_TAIL_START_SHIFT |
                                   uint32_t(tail_log2) << EU_FP_PRE_TAIL_LOG2_SHIFT);
  StsSecret receiver_secret = secret;
  if (link.wrong_key) receiver_secret.key[0] ^= 1;
  write_sts(access, link.layout, receiver_secret, written);
  for (const auto& [address, value] : link.relay_writes) access.write(address, value);
  if (front_cfg_override) ts.write(EU_REG_FRONT_CFG, *front_cfg_override);
  if (acq_cfg0_override) ts.write(EU_REG_ACQ_CFG0, *acq_cfg0_override);

  // The STS tail holds noise only: ahead of the reference path when the
  // margin leaves room, otherwise at the end of the window.
  const int taps = int(link.layout.window_taps());
  const int sts_tail = link.layout.margin >= 48 ? 0 : taps - 32;
  if (written)
    ts.write(EU_REG_FP_STS_CFG, kThreshMult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                    4u << EU_FP_PRE_CFG_FLOOR_MARGIN_SHIFT | kBoundTaps << EU_FP_PRE_CFG_BOUND_SHIFT);
  ts.write(EU_REG_FP_STS_TAIL, uint32_t(sts_tail) << EU_FP_PRE_TAIL_START_SHIFT | 5u << EU_FP_PRE_TAIL_LOG2_SHIFT);
  program_loop(ts, link);
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_RELAY_DONE | (kRxErrors & ~EU_IRQ_SFD_TIMEOUT));
  ts.read_counter();
  ts.clear_irq();
  ts.write(EU_REG_STICKY, 0x1F);

  // The channel starts a fixed number of cycles ahead of the RX_START pulse,
  // so the noise that meets the frame does not depend on the APB timing.
  const uint64_t attach_cycle = ts.cycle();
  ts.bench().attach(&channel, int64_t(attach_cycle));
  ts.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
  const uint64_t arm_cycle = ts.command(EU_CTRL_RX_START);
  if (arm_cycle != attach_cycle + uint64_t(kChannelLead))
    ts.fail("RX_START pulse %" PRIu64 " cycles after the channel start", arm_cycle - attach_cycle);

  // SEND
  const int64_t arrival_cycles = kArrivalCycles + arrival_delay;
  const double start = 4.0 * double(int64_t(arm_cycle) + arrival_cycles - int64_t(attach_cycle)) + 0.5;
  // The relay sends its preamble through its own channel and oscillator.
  // Its clock agrees with the phone's at the end of the preamble, where the
  // advance is taken. A relay that replaces the preamble leaves only the SFD
  // and STS of the phone on the air.
  Emitter relay;
  relay.ppm = link.relay_ppm;
  relay.pivot = (start + 2.0 * double(frame.preamble_chips) + link.delay - link.advance) / stretch;
  if (link.form != Form::None) {
    Emitter genuine;
    genuine.paths = channel_config.paths;
    const size_t genuine_first = link.form == Form::Replace ? frame.preamble_chips : 0;
    channel.transmit_from(genuine, frame.chips, start, genuine_first, frame.chips.size());
    relay.paths = {ChannelPath{link.delay - link.advance, link.attack_gain}};
    for (const ChannelPath& echo : link.relay_echoes)
      relay.paths.push_back(ChannelPath{link.delay - link.advance + echo.delay, echo.gain});
    channel.transmit_from(relay, frame.chips, start, 0, frame.preamble_chips);
  } else {
    channel.transmit(frame.chips, start, frame.preamble_chips);
  }
  // STS pulses from the relay's oscillator on a single path at the advance
  if (link.form == Form::Inject || link.form == Form::Combined) {
    Random pulses(seed * 13 + 17);
    const Trits chips = injection_chips(frame, link.layout, pulses);
    const Complex gain = link.form == Form::Combined ? link.inject_gain : link.attack_gain;
    relay.paths = {ChannelPath{link.delay - link.advance, gain}};
    channel.transmit_from(relay, chips, start, 0, chips.size());
  }
  const double attach_time = double(ts.counter_at(attach_cycle));
  const double arrival = attach_time + 64.0 * (start + 2.0 * double(frame.rmarker_chip) + link.delay) / stretch;
  outcome.truth = rx_truth(arrival, link.rx_ant_dly);
  const uint64_t frame_cycles = frame.chips.size() / 2;
  // A frame acquired late in its preamble whose SFD is missed ends at the
  // SFD timeout, which can lie past the frame (a 1,024-chip STS at (127, 4)).
  // No case writes SFD_TIMEOUT.
  const uint64_t sfd_timeout_cycles = uint64_t(EU_REG_SFD_TIMEOUT_RESET) * uint64_t(sym_samples) / 4;
  const uint64_t limit = uint64_t(arrival_cycles) + frame_cycles + sfd_timeout_cycles + kAfterFrameCycles;

  // ZEROIZE once the frame timer is in its STS state
  if (link.zeroize_in_sts >= 0) {
    bool in_sts = false;
    for (uint64_t waited = 0; waited < limit && !in_sts && ts.healthy(); waited += 64) {
      in_sts = ((status(ts) & EU_STATUS_RX_STATE_MASK) >> EU_STATUS_RX_STATE_SHIFT) == EU_RX_STS;
      if (!in_sts) ts.run(64);
    }
    if (!in_sts) {
      outcome.why = "receiver never in its STS state";
      return outcome;
    }
    // The drop ends the frame after its SFD, during the STS accumulation, so
    // the STS is dropped and the frame gets the NO_STS_FP frame-end verdict.
    ts.run(uint64_t(link.zeroize_in_sts));
    const uint32_t before = ts.irq_status();
    if (before & EU_IRQ_RELAY_DONE) outcome.faults.push_back("RELAY_DONE before ZEROIZE");
    ts.command(EU_CTRL_ZEROIZE);
    ts.run(4);
    const uint32_t state = status(ts);
    if (state & (EU_STATUS_RX_BUSY | EU_STATUS_KEY_VALID | EU_STATUS_RX_STATE_MASK)) {
      char text[64];
      std::snprintf(text, sizeof text, "STATUS 0x%04x after ZEROIZE in the STS", state);
      outcome.faults.push_back(text);
    }
    ts.run(16);
    outcome.events = ts.irq_status();
    outcome.relay_done = outcome.events & EU_IRQ_RELAY_DONE;
    outcome.frame_end = true;
    if (!outcome.relay_done) {
      outcome.why = "no RELAY_DONE by 20 cycles after ZEROIZE";
    } else {
      outcome.verdict = ts.read(EU_REG_RELAY_VERDICT);
      expect_frame_end(ts, outcome);
    }
    ts.clear_irq();
    ts.run(frame_cycles + kAfterFrameCycles);
    const uint32_t later = ts.irq_status();
    if (later & (EU_IRQ_RELAY_DONE | EU_IRQ_RX_DONE)) outcome.faults.push_back("RX_DONE or a second RELAY_DONE after ZEROIZE");
    if ((outcome.events | later) & EU_IRQ_ARM_ERROR) outcome.faults.push_back("ARM_ERROR after ZEROIZE");
    ts.clear_irq();
    if (!start_refused(ts, EU_CTRL_RX_START, "RX_START after ZEROIZE")) outcome.faults.push_back("RX_START taken");
    outcome.healthy = ts.healthy() && access.errors == 0;
    return outcome;
  }

  // A frame with no STS ends at RX_DONE with the NO_STS_FP frame-end
  // verdict, and its preamble CIR still finishes.
  if (link.layout.segs == 0) {
    ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
    const bool done = ts.run_until([&] { return ts.top().irq != 0; }, limit);
    ts.run(kAfterFrameCycles);
    outcome.events = ts.irq_status();
    outcome.acquired = outcome.events & EU_IRQ_DETECT;
    outcome.rx_done = outcome.events & EU_IRQ_RX_DONE;
    outcome.relay_done = outcome.events & EU_IRQ_RELAY_DONE;
    outcome.frame_end = true;
    if (!done || !(outcome.events & EU_IRQ_CIR_DONE)) outcome.why = "no CIR_DONE";
    else if (!outcome.rx_done) outcome.why = "no RX_DONE";
    else if (!outcome.relay_done) outcome.why = "no RELAY_DONE for a frame with no STS";
    if (outcome.relay_done) {
      outcome.verdict = ts.read(EU_REG_RELAY_VERDICT);
      expect_frame_end(ts, outcome);
    }
    outcome.rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_error = ts_error(outcome.rx_ts, outcome.truth);
    outcome.healthy = ts.healthy() && access.errors == 0;
    std::fprintf(stderr, "%s: events 0x%04x, verdict %s, RX_TS error %+.1f units\n", name.c_str(), outcome.events,
                 verdict_text(outcome.verdict).c_str(), outcome.pre_error);
    return outcome;
  }

  // An SFD timeout does not end the wait, because every acquired frame ends
  // with RELAY_DONE, also one whose SFD never came.
  const bool ended = ts.run_until([&] { return ts.top().irq != 0; }, limit);
  ts.run(4);
  outcome.events = ts.irq_status();
  outcome.sticky = ts.read(EU_REG_STICKY);
  outcome.acquired = outcome.events & EU_IRQ_DETECT;
  outcome.relay_done = ended && (outcome.events & EU_IRQ_RELAY_DONE);
  outcome.rx_done = outcome.events & EU_IRQ_RX_DONE;
  char events[16];
  std::snprintf(events, sizeof events, "0x%04x", outcome.events);
  if (!ended) outcome.why = "no RELAY_DONE within " + std::to_string(limit) + " cycles, events " + events;
  else if (!outcome.relay_done) outcome.why = std::string("events ") + events + " without RELAY_DONE";

  // RESULTS
  // A verdict with SFD_MISSING, or after a sample gap or PLL loss, comes
  // from the frame end and not from an STS job.
  outcome.frame_end = outcome.relay_done && ((ts.read(EU_REG_RELAY_VERDICT) & EU_VERDICT_SFD_MISSING) ||
                                             (outcome.events & (EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS)));
  // Such a frame has no RX timestamp of its own, so its errors stay zero.
  if (outcome.frame_end) {
    outcome.verdict = ts.read(EU_REG_RELAY_VERDICT);
    outcome.early = ts.read(EU_REG_ACQ_EARLY) & 0x1FF;
    outcome.sfd_offset = (status(ts) & (EU_STATUS_SFD_OFFSET_MASK | EU_STATUS_SFD_BY_OFFSET)) >> EU_STATUS_SFD_OFFSET_SHIFT;
    expect_frame_end(ts, outcome);
    if ((outcome.verdict & EU_VERDICT_SFD_MISSING) &&
        !(outcome.events & (EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS)))
      outcome.faults.push_back("SFD_MISSING without an SFD timeout or a drop");
    if (outcome.sticky & EU_STICKY_STS_SAT) outcome.faults.push_back("STS_SAT set");
  } else if (outcome.relay_done) {
    outcome.rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_fp = ts.read(EU_REG_PRE_FP);

    // peak tap against the mean of the preamble tail taps
    auto tap_power = [&](int tap) {
      const double i = double(int32_t(ts.read(uint16_t(EU_TAP_I(tap)))));
      const double q = double(int32_t(ts.read(uint16_t(EU_TAP_Q(tap)))));
      return i * i + q * q;
    };
    double noise_power = 0;
    for (int d = 0; d < (1 << tail_log2); ++d) noise_power += tap_power((tail_start + d) % sym_samples);
    noise_power = std::max(noise_power / double(1 << tail_log2), 1.0);
    const int peak_tap = int((outcome.pre_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT);
    outcome.pnr_db = 10.0 * std::log10(std::max(tap_power(peak_tap), 1.0) / noise_power);
    outcome.early = ts.read(EU_REG_ACQ_EARLY) & 0x1FF;
    outcome.sfd_offset = (status(ts) & (EU_STATUS_SFD_OFFSET_MASK | EU_STATUS_SFD_BY_OFFSET)) >> EU_STATUS_SFD_OFFSET_SHIFT;
    outcome.verdict = ts.read(EU_REG_RELAY_VERDICT);
    outcome.relay_pre = int32_t(ts.read(EU_REG_RELAY_PRE_FP));
    outcome.relay_sts = int32_t(ts.read(EU_REG_RELAY_STS_FP));
    outcome.sts_fp = ts.read(EU_REG_STS_FP);
    outcome.sts_ts = ts.read_ts(EU_REG_STS_TS_LO);
    outcome.reference = reference_from_rx_ts(outcome.rx_ts, link.rx_ant_dly, outcome.pre_fp, sym_samples);
    outcome.sts_error = ts_error(outcome.sts_ts, outcome.truth);
    outcome.pre_error = ts_error(outcome.rx_ts, outcome.truth);

    std::string why;
    if (!verdict_consistent(outcome.verdict, why)) outcome.faults.push_back("verdict " + why);
    if ((outcome.verdict & EU_VERDICT_SFD_LATE) && !(outcome.sfd_offset & 0x20))
      outcome.faults.push_back("SFD_LATE without an SFD found by the search per chip offset");
    if (outcome.relay_pre != relay_pre_fp(outcome.pre_fp, sym_samples))
      outcome.faults.push_back("RELAY_PRE_FP " + std::to_string(outcome.relay_pre) + ", PRE_FP gives " +
                               std::to_string(relay_pre_fp(outcome.pre_fp, sym_samples)));
    const bool sts_found = outcome.sts_fp & EU_PRE_FP_FOUND_MASK;
    if (bool(outcome.verdict & EU_VERDICT_NO_STS_FP) == sts_found)
      outcome.faults.push_back("NO_STS_FP does not follow STS_FP FOUND");
    // ACQ_EARLY after the frame need not be the estimate that placed the
    // window, so the lead is taken back out of STS_FP and RELAY_STS_FP and
    // checked against the range that 2E + MARGIN allows.
    if (sts_found) {
      const int32_t difference = int32_t(outcome.sts_fp & 0xFFFF) - outcome.relay_sts;
      outcome.lead = difference / 64;
      const int margin = link.layout.margin;
      const bool clamped = outcome.lead == taps - 1;
      const bool in_range = outcome.lead >= std::min(margin, taps - 1) && outcome.lead <= taps - 1 &&
                            outcome.lead <= margin + 128 && (clamped || (outcome.lead - margin) % 2 == 0);
      if (difference % 64 != 0 || !in_range)
        outcome.faults.push_back("RELAY_STS_FP " + std::to_string(outcome.relay_sts) + " and STS_FP give lead " +
                                 std::to_string(double(difference) / 64.0) + ", outside 2E + MARGIN");
      if (outcome.sts_ts != sts_timestamp(outcome.reference, outcome.relay_sts, link.rx_ant_dly))
        outcome.faults.push_back("STS_TS is not the reference RMARKER plus RELAY_STS_FP less RX_ANT_DLY");
    }
    if (outcome.sticky & EU_STICKY_STS_SAT) outcome.faults.push_back("STS_SAT set");
  }

  // TAPS AT THE PREAMBLE INSTANT
  if (print_instant && outcome.relay_done && !outcome.frame_end && outcome.lead >= 0) {
    auto sts_power = [&](int tap) -> uint64_t {
      if (tap < 0 || tap >= taps) return 0;
      const int64_t i = int32_t(ts.read(uint16_t(EU_STS_TAP_I(tap))));
      const int64_t q = int32_t(ts.read(uint16_t(EU_STS_TAP_Q(tap))));
      return uint64_t(i * i + q * q);
    };
    const int64_t x = int64_t(outcome.relay_pre) + 64 * int64_t(outcome.lead);
    const int64_t shifted = x + 32;
    const int instant = int(shifted >= 0 ? shifted / 64 : -((-shifted + 63) / 64));
    const int period = taps / 16;
    std::string text = "instant tap " + std::to_string(instant) + " power " + std::to_string(sts_power(instant));
    for (int side : {-1, 1}) {
      text += side < 0 ? ", early side" : ", late side";
      for (int k = 1; k <= 8; ++k) text += " " + std::to_string(sts_power(instant + side * k * period));
    }
    const int sts_tap = int((outcome.sts_fp & 0xFFFF) >> 6);
    text += ", STS first-path tap " + std::to_string(sts_tap) + " power " + std::to_string(sts_power(sts_tap));
    std::fprintf(stderr, "%s: %s; powers >> 25: PRE_FP %u PRE_PEAK %u PRE_NOISE %u STS_FP %u STS_PEAK %u STS_NOISE %u\n",
                 name.c_str(), text.c_str(), ts.read(EU_REG_PRE_FP_POWER), ts.read(EU_REG_PRE_PEAK_POWER),
                 ts.read(EU_REG_PRE_NOISE), ts.read(EU_REG_STS_FP_POWER), ts.read(EU_REG_STS_PEAK_POWER),
                 ts.read(EU_REG_STS_NOISE));
  }

  // STS TAPS
  if (outcome.relay_done && !outcome.frame_end && link.read_taps) {
    std::vector<double> power(static_cast<size_t>(taps));
    for (int t = 0; t < taps; ++t) {
      const double i = double(int32_t(ts.read(uint16_t(EU_STS_TAP_I(t)))));
      const double q = double(int32_t(ts.read(uint16_t(EU_STS_TAP_Q(t)))));
      power[size_t(t)] = i * i + q * q;
    }
    const double origin = double(ts_signed(outcome.reference - uint64_t(std::llround(attach_time)))) / 64.0;
    auto sample = [&](double position) {
      const double k = origin + position;
      const long index = long(std::floor(k));
      if (index < 0 || size_t(index + 1) >= recorded.size()) return Complex(0.0);
      auto quantized = [&](long n) {
        return Complex(Channel::quantize(recorded[size_t(n)].real(), 6), Channel::quantize(recorded[size_t(n)].imag(), 6));
      };
      const double fraction = k - double(index);
      return quantized(index) * (1.0 - fraction) + quantized(index + 1) * fraction;
    };
    const int lead = outcome.lead >= 0 ? outcome.lead : sts_window_lead(int(outcome.early), link.layout.margin, taps);
    const std::vector<Complex> model = sts_correlation(sample, link.layout, sts_polarities(secret, link.layout.pulses()), lead);
    std::vector<double> model_power(model.size());
    for (size_t t = 0; t < model.size(); ++t) model_power[t] = std::norm(model[t]);

    const auto peak = [&](const std::vector<double>& values) {
      return int(std::max_element(values.begin() + (sts_tail == 0 ? 32 : 0),
                                  values.begin() + (sts_tail == 0 ? taps : taps - 32)) - values.begin());
    };
    const int seen_peak = peak(power);
    const int model_peak = peak(model_power);
    const int reported_peak = int((outcome.sts_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT);
    const double true_peak = lead - ts_error(outcome.reference, arrival) / 64.0;
    double mean_seen = 0, mean_model = 0;
    for (int t = 0; t < taps; ++t) {
      mean_seen += power[size_t(t)] / taps;
      mean_model += model_power[size_t(t)] / taps;
    }
    double cross = 0, seen_square = 0, model_square = 0;
    for (int t = 0; t < taps; ++t) {
      const double a = power[size_t(t)] - mean_seen;
      const double b = model_power[size_t(t)] - mean_model;
      cross += a * b;
      seen_square += a * a;
      model_square += b * b;
    }
    const double likeness = cross / std::sqrt(std::max(seen_square * model_square, 1e-30));
    std::fprintf(stderr, "%s: STS peak tap %d, reported %d, model %d, truth %.1f, profile likeness %.3f\n",
                 name.c_str(), seen_peak, reported_peak, model_peak, true_peak, likeness);
    if (seen_peak != reported_peak) outcome.faults.push_back("STS_FP PEAK is not the strongest tap read");
    if (std::abs(seen_peak - model_peak) > 1) outcome.faults.push_back("STS peak tap away from the model's");
    if (std::fabs(seen_peak - true_peak) > 1.5) outcome.faults.push_back("STS peak tap away from the path");
    if (likeness < 0.9) outcome.faults.push_back("STS tap powers unlike the model's");
  }

  outcome.healthy = ts.healthy() && access.errors == 0;
  std::fflush(stdout);
  if (outcome.frame_end)
    std::fprintf(stderr, "%s: (%d, %d) %s adv %.1f ns, relay %+.1f ppm, phone %+.1f ppm at %.2f GHz, verdict %s at the frame end, "
                 "events 0x%04x, early %u\n",
                 name.c_str(), link.pair.code_len, 1 << link.pair.delta_log2, form_name(link.form),
                 link.advance / kSamplesPerNs, link.relay_ppm, link.phone_ppm, link.carrier_hz / 1e9, verdict_text(outcome.verdict).c_str(), outcome.events,
                 outcome.early);
  else std::fprintf(stderr,
               "%s: (%d, %d) %s adv %.1f ns, relay %+.1f ppm, phone %+.1f ppm at %.2f GHz, verdict %s, RX_TS error %+.1f, STS_TS error %+.1f units, "
               "RELAY_PRE_FP %d RELAY_STS_FP %d lead %d early %u, SFD offset %s, pnr %.1f dB%s%s\n",
               name.c_str(), link.pair.code_len, 1 << link.pair.delta_log2, form_name(link.form),
               link.advance / kSamplesPerNs, link.relay_ppm, link.phone_ppm, link.carrier_hz / 1e9,
               verdict_text(outcome.verdict).c_str(), outcome.pre_error, outcome.sts_error, outcome.relay_pre,
               outcome.relay_sts, outcome.lead, outcome.early,
               outcome.sfd_offset & 0x20 ? std::to_string(outcome.sfd_offset & 0x1F).c_str() : "none", outcome.pnr_db, outcome.why.empty() ? "" : ", ", outcome.why.c_str());
  for (const std::string& fault : outcome.faults) std::fprintf(stderr, "%s: %s\n", name.c_str(), fault.c_str());
  return outcome;
}

// A frame that must give a verdict, follow every reporting rule and match
// the expected verdict
bool expect_frame(const Outcome& outcome, Verdict expected, const std::string& name) {
  std::string why;
  if (!outcome.relay_done) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), outcome.why.c_str());
    return false;
  }
  if (!verdict_expected(outcome.verdict, expected, why)) {
    std::fprintf(stderr, "%s: %s, verdict %s\n", name.c_str(), why.c_str(), verdict_text(outcome.verdict).c_str());
    return false;
  }
  return outcome.faults.empty() && outcome.healthy;
}

// A benign single path: PASS, both first paths on the truth
bool expect_benign(const Outcome& outcome, const std::string& name, double bound) {
  bool good = expect_frame(outcome, Verdict::Pass, name);
  if (outcome.relay_done && std::fabs(outcome.sts_error) > bound) {
    std::fprintf(stderr, "%s: STS_TS error %+.2f units, bound %.0f\n", name.c_str(), outcome.sts_error, bound);
    good = false;
  }
  if (outcome.relay_done && std::abs(outcome.relay_sts - outcome.relay_pre) > 2 * bound) {
    std::fprintf(stderr, "%s: STS first path %+d units from the preamble's\n", name.c_str(),
                 outcome.relay_sts - outcome.relay_pre);
    good = false;
  }
  return good;
}

Link single_path(uint64_t seed, const Pair& pair, const StsFormat& layout) {
  Random random(seed * 31 + uint64_t(pair.code_len) * 7 + uint64_t(pair.delta_log2));
  Link link;
  link.pair = pair;
  link.layout = layout;
  link.delay = random.uniform(20.0, 200.0);
  link.phase = random.uniform(0.0, 6.28);
  link.rx_ant_dly = uint32_t(random.bits(10));
  return link;
}

// CHANNEL DRAWS

// Direct path plus two or three reflections 2 to 30 samples later, each
// from 20 dB below to 20 dB above the direct path. The strongest path has
// an amplitude of 6, and the noise is set for a nominal 34 dB, which gives
// a measured preamble CIR peak-to-noise of about 25 to 35 dB. Frames
// measured under 25 dB are counted apart.
Link benign_draw(uint64_t seed, const Pair& pair, const StsFormat& layout) {
  Random random(seed * 7919 + uint64_t(pair.code_len) * 131 + uint64_t(pair.delta_log2));
  Link link;
  link.pair = pair;
  link.layout = layout;
  link.delay = random.uniform(20.0, 300.0);
  link.phase = random.uniform(0.0, 6.28);
  link.rx_ant_dly = uint32_t(random.bits(10));
  link.echoes.resize(2 + random.bits(1));
  for (ChannelPath& path : link.echoes) {
    path.delay = random.uniform(2.0, 30.0);
    path.gain = std::polar(std::pow(10.0, random.uniform(-20.0, 20.0) / 20.0), random.uniform(0.0, 2.0 * M_PI));
  }
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  const TxFrameConfig config = frame_config(pair);
  const double pulses = double(link.pre_syms) *
                        double(std::count_if(config.code.begin(), config.code.end(), [](int v) { return v != 0; }));
  link.noise_sigma = kMultipathAmplitude * std::sqrt(pulses / (2.0 * std::pow(10.0, kNominalPnrDb / 10.0)));
  return link;
}

// The attacker's copy arrives from 10 dB below to 10 dB above the strongest
// genuine path. A relay that replaces the preamble sends it at 0 to 6 dB
// above, and the strongest path on air keeps the multipath amplitude.
Link relay_draw(uint64_t seed, const Pair& pair, const StsFormat& layout, Form form, double advance_ns) {
  Link link = benign_draw(seed, pair, layout);
  Random random(seed * 104729 + 5);
  link.form = form;
  link.advance = advance_ns * kSamplesPerNs;
  const double boost_db = form == Form::Replace ? random.uniform(0.0, 6.0) : random.uniform(-10.0, 10.0);
  const double boost = std::pow(10.0, boost_db / 20.0);
  link.attack_gain = std::polar(strongest_gain(link) * boost, random.uniform(0.0, 2.0 * M_PI));
  link.amplitude /= std::max(boost, 1.0);
  return link;
}

}  // namespace sts_top
