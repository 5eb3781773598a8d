#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "chain_link.h"
#include "eu_sts_frame.h"
#include "eu_target_setting.h"

using namespace eu;

namespace {

// The loop copies the frame's clock offset at most 733 cycles after the end
// of the frame (loop section, Frame result), which can be after RELAY_DONE.
constexpr int kLoopCopyCycles = 740;
constexpr double kOffsetBoundPpm = 0.2;
constexpr double kOffsetUnit = double(1u << EU_CLOCK_OFFSET_FRAC_BITS);  // CLOCK_OFFSET LSB per ppm
constexpr double kTargetPs = 60.0;
constexpr double kAmplitude = 6.0;
constexpr double kNominalPnrDb = 34.0;
constexpr int kPreambleSyms = 64;
constexpr int kLongPreambleSyms = 4096;
constexpr int kShortDriftSyms = 512;  // about 10 samples of drift at 40 ppm

// A single path with little noise must meet the 60 ps target on its own, so
// 4 units (62.6 ps) bounds the RX timestamp of a drift case.
constexpr double kDriftTsBoundUnits = 4.0;

// Every frame's RX_TS must land within two samples of the truth, whatever
// its clock offset.
constexpr double kRxTsLimitUnits = 128.0;

// The loop keeps the grid on the path to a fraction of a sample, which costs
// well under 1 dB of peak power against the frame without an offset.
constexpr double kDriftPeakBoundDb = 1.0;

const std::vector<double> kCarriersHz = {3.5e9, 4.5e9, 6.5e9, 8.0e9};
const std::vector<double> kGridPpm = {0.0, 1.0, -1.0, 10.0, -10.0, 20.0, -20.0, 40.0, -40.0};

std::string ppm_name(double ppm) {
  char text[32];
  std::snprintf(text, sizeof text, "%s%g", ppm < 0 ? "m" : "p", std::fabs(ppm));
  std::string name = text;
  for (char& c : name)
    if (c == '.') c = '_';
  return name;
}

std::string carrier_name(double carrier_hz) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1fg", carrier_hz / 1e9);
  std::string name = text;
  for (char& c : name)
    if (c == '.') c = '_';
  return name;
}

int code_weight(const TxFrameConfig& frame) {
  return int(std::count_if(frame.code.begin(), frame.code.end(), [](int value) { return value != 0; }));
}

// FRAMES

// Nothing but the oscillator error differs between runs of one seed, so a
// frame with and without an offset sees the same paths and noise.
struct Draw {
  Pair pair;
  double ppm = 0;
  double carrier_hz = 8.0e9;
  int pre_syms = kPreambleSyms;
  bool multipath = true;
  bool target = false;  // target setting, noise from a drawn truth peak-to-noise
  bool target1 = false;  // the range and lead of the target-1 runs
};

// Diagnosis of the target-1 run: frames per pair, a floor under which drawn
// frames are passed over, and cycles from RX_START to the first chip
int target1_frames = 84;
double target1_floor_db = 0.0;
int64_t target1_lead_cycles = kTarget1LeadCycles;

LinkSetup link_setup(uint64_t seed, const Draw& draw, const TxFrameConfig& frame) {
  Random random(seed * 6007 + uint64_t(draw.pair.code_len) * 11 + uint64_t(draw.pair.delta_log2));
  LinkSetup setup;
  const double delay = random.uniform(20.0, 300.0);
  setup.channel.paths = {ChannelPath{delay, 1.0}};
  if (draw.multipath)
    for (ChannelPath path : draw_reflections(random)) {
      path.delay += delay;
      setup.channel.paths.push_back(path);
    }
  setup.channel.amplitude = kAmplitude;
  setup.channel.noise_sigma = noise_for_pnr(kAmplitude, double(kPreambleSyms) * code_weight(frame), kNominalPnrDb);
  setup.channel.phase = random.uniform(0.0, 2.0 * M_PI);
  apply_oscillator(setup.channel, draw.ppm, draw.carrier_hz);
  setup.fp = link_fp_config(frame.sym_samples());
  setup.rx_ant_dly = uint32_t(random.bits(10));

  // Drawn last, so that every earlier draw is that of the bench setting
  if (draw.target) {
    const double pulses = preamble_pulses(frame.code, kPreambleSyms);
    const double high_db =
        draw.target1 ? target1_pnr_high_db(setup.channel.paths, frame.code, frame.delta(), pulses) : kTargetPnrHighDb;
    const double pnr_db = random.uniform(kTargetPnrLowDb, high_db);
    setup.channel.noise_sigma = noise_for_truth_pnr(setup.channel.paths, kAmplitude, pulses, pnr_db);
    setup.target_setting = true;
    if (draw.target1 && target1_lead_cycles > 0) setup.arrival_cycles = target1_lead_cycles;
  }
  setup.sfd_timeout = uint32_t(draw.pre_syms + 32);
  setup.record = draw.target1;
  setup.loop = LoopSetup{true, true, draw.carrier_hz};
  return setup;
}

double offset_bound_ppm(const ChannelConfig& channel, const Trits& chips, size_t first, size_t last);

// TRUTH

// The clock offset is e = f_remote/f_local - 1. The channel runs the
// transmitter's time at 1 + sco_ppm 1e-6 per receiver sample and turns the
// baseband by -cfo_ppm 1e-6 f_c per receiver second, that is by e f_c / f_s
// per sample, so both give e = sco_ppm 1e-6 with no further term. A channel
// whose two offsets disagree has no single truth and is refused.
double offset_truth_ppm(const ChannelConfig& channel) {
  if (channel.cfo_ppm != -channel.sco_ppm)
    throw std::runtime_error("carrier offset " + std::to_string(-channel.cfo_ppm) + " ppm and sample clock offset " +
                             std::to_string(channel.sco_ppm) + " ppm differ");
  return channel.sco_ppm;
}

bool rx_ts_within(const std::string& name, double error_units) {
  if (std::fabs(error_units) <= kRxTsLimitUnits) return true;
  std::fprintf(stderr, "%s: RX_TS error %+.2f units, beyond %.0f\n", name.c_str(), error_units, kRxTsLimitUnits);
  return false;
}

// ADC VIEW

// The AGC code that the channel applied at each cycle, and the strongest rail
// of the frame at the ADC.
struct AdcView {
  double peak = 0;    // LSB before rounding, gain included
  int clipped = 0;    // samples of either rail outside the 6-bit codes
  int arm_code = 0;   // first cycle after RX_START
  int first_code = 0;  // cycle of the first chip on the direct path
  int detect_code = 0;
  int lowest_code = 63;  // from the first chip to detection
  int highest_code = 0;
  bool complete = true;  // a code was recorded with every cycle of samples
};

AdcView adc_view(const LinkSetup& setup, const Burst& burst, LinkReceiver& rx, const LinkOutcome& outcome) {
  AdcView view;
  const std::vector<Complex>& seen = rx.recorded();
  const std::vector<int>& code = rx.recorded_codes();
  const int64_t cycles = int64_t(seen.size() / 4);
  const int64_t attach = int64_t(rx.ts().cycle()) - cycles;
  view.complete = int64_t(code.size()) == cycles && cycles > 0;
  if (!view.complete) return view;
  const double start = 4.0 * double(kChannelLead + setup.arrival_cycles) + 0.5;
  const double first_path = rx.channel().first_path_delay();

  const int64_t first = int64_t(std::floor((start + first_path) / 4.0));
  const int64_t detect = outcome.detected ? int64_t(outcome.detect_cycle) - attach : cycles - 1;
  const double end = start + first_path + 2.0 * double(burst.chips.size()) + 48.0;
  const int64_t last = std::min(int64_t(std::ceil(end / 4.0)), cycles);
  view.arm_code = code[size_t(std::min<int64_t>(kChannelLead + 1, cycles - 1))];
  view.first_code = code[size_t(std::clamp<int64_t>(first, 0, cycles - 1))];
  view.detect_code = code[size_t(std::clamp<int64_t>(detect, 0, cycles - 1))];
  for (int64_t cycle = std::max<int64_t>(first, 0); cycle <= std::min(detect, cycles - 1); ++cycle) {
    view.lowest_code = std::min(view.lowest_code, code[size_t(cycle)]);
    view.highest_code = std::max(view.highest_code, code[size_t(cycle)]);
  }
  for (int64_t k = 4 * std::max<int64_t>(first - 8, 0); k < 4 * last; ++k)
    for (double rail : {seen[size_t(k)].real(), seen[size_t(k)].imag()}) {
      view.peak = std::max(view.peak, std::fabs(rail));
      const double rounded = std::floor(rail + 0.5);
      view.clipped += rounded > 31.0 || rounded < -32.0;
    }
  return view;
}

struct OffsetResult {
  bool done = false;
  bool read = false;  // CLOCK_OFFSET read with LOOP_STATUS VALID set
  double offset_ppm = 0;
  double truth_ppm = 0;
  double bound_ppm = 0;  // phase-noise bound of the preamble and SFD
  double ts_error = 0;  // units
  double pnr_db = 0;        // peak tap over the tail mean, as read back
  double truth_pnr_db = 0;  // from the channel's paths and noise
  double peak_power = 0;
  AdcView adc;  // target setting only
  std::string why;
};

OffsetResult run_frame(uint64_t seed, const Draw& draw, const std::string& name) {
  OffsetResult result;
  const TxFrameConfig frame = link_frame(draw.pair.code_len, draw.pair.delta_log2, draw.pre_syms);
  const LinkSetup setup = link_setup(seed, draw, frame);
  std::string why;
  const Burst* burst = cached_burst(frame, int(seed & 1), why);
  if (!burst) {
    result.why = why;
    return result;
  }
  result.bound_ppm = offset_bound_ppm(setup.channel, burst->chips, 0, burst->chips.size());
  result.truth_ppm = offset_truth_ppm(setup.channel);
  result.truth_pnr_db =
      truth_pnr_db(setup.channel.paths, setup.channel.amplitude, setup.channel.noise_sigma,
                   preamble_pulses(frame.code, kPreambleSyms));
  LinkReceiver rx(seed, setup, name);
  rx.start(frame);
  const LinkOutcome outcome = rx.run(*burst);
  if (setup.record) result.adc = adc_view(setup, *burst, rx, outcome);
  result.done = outcome.done;
  result.ts_error = outcome.error;
  if (!outcome.done) {
    result.why = outcome.why;
    return result;
  }
  double noise = 0;
  rx.peak_and_noise(outcome.pre_fp, result.peak_power, noise);
  result.pnr_db = 10.0 * std::log10(std::max(result.peak_power, 1.0) / noise);

  rx.ts().run(kLoopCopyCycles);
  const ApbResult status = rx.ts().apb().read(EU_REG_LOOP_STATUS);
  const ApbResult offset = rx.ts().apb().read(EU_REG_CLOCK_OFFSET);
  result.read = !offset.slverr && !offset.timeout && !status.slverr && (status.data & EU_LOOP_STATUS_VALID);
  result.offset_ppm = double(int32_t(offset.data)) / kOffsetUnit;
  if (offset.slverr || status.slverr) result.why = "CLOCK_OFFSET or LOOP_STATUS read gave PSLVERR";
  else if (!(status.data & EU_LOOP_STATUS_VALID)) result.why = "LOOP_STATUS VALID clear after the frame";
  if (!rx.ts().healthy()) {
    result.done = false;
    result.why = "bench errors";
  }
  return result;
}

// CLOCK OFFSET

bool check_offset(const OffsetResult& result, const Draw& draw, const std::string& name, Tally* tally, int* within) {
  if (!result.done || !result.read) {
    std::fprintf(stderr, "%s: %+.3f ppm at %.2f GHz, (%s), %s\n", name.c_str(), draw.ppm, draw.carrier_hz / 1e9,
                 pair_name(draw.pair).c_str(), result.why.c_str());
    return false;
  }
  const double error = result.offset_ppm - result.truth_ppm;
  const bool good = std::fabs(error) <= kOffsetBoundPpm;
  const bool timed = rx_ts_within(name, result.ts_error);
  if (tally) tally->add(error);
  if (within) *within += good;
  std::fprintf(stderr, "%s: %+.3f ppm at %.2f GHz (%s), CLOCK_OFFSET %+.4f ppm, error %+.4f ppm, RX_TS error %+.2f units%s\n",
               name.c_str(), draw.ppm, draw.carrier_hz / 1e9, pair_name(draw.pair).c_str(), result.offset_ppm, error,
               result.ts_error, good ? "" : ", outside 0.2 ppm");
  return good && timed;
}

bool case_offset(uint64_t seed, const Draw& draw, const std::string& name) {
  return check_offset(run_frame(seed, draw, name), draw, name, nullptr, nullptr);
}

// Every grid offset at every carrier, then seeded random offsets and
// carriers, each on a target pair in turn
bool case_offset_sweep(uint64_t seed, int random_frames, const std::string& name) {
  std::vector<Draw> draws;
  for (double carrier : kCarriersHz)
    for (double ppm : kGridPpm) draws.push_back(Draw{kTargetPairs[draws.size() % kTargetPairs.size()], ppm, carrier});
  Random random(seed * 4409 + 1);
  for (int n = 0; n < random_frames; ++n) {
    Draw draw{kTargetPairs[draws.size() % kTargetPairs.size()]};
    draw.ppm = random.uniform(-40.0, 40.0);
    draw.carrier_hz = random.uniform(3.5e9, 8.0e9);
    draws.push_back(draw);
  }
  Tally tally;
  std::map<std::string, Tally> by_pair;
  std::map<std::string, Tally> bound_by_pair;
  int within = 0;
  int failed = 0;
  for (size_t n = 0; n < draws.size(); ++n) {
    Tally single;
    const OffsetResult result = run_frame(seed * 1000 + n, draws[n], name);
    failed += !check_offset(result, draws[n], name, &single, &within);
    if (single.count == 0) continue;
    tally.add(single.sum);
    by_pair[pair_name(draws[n].pair)].add(single.sum);
    bound_by_pair[pair_name(draws[n].pair)].add(result.bound_ppm);
  }
  // Every frame reports the smoothed preamble estimate, so the ratio is that
  // of the preamble estimator.
  for (const auto& [pair, errors] : by_pair) {
    const double bound = bound_by_pair[pair].rms();
    std::printf("%s: (%s) %d frames, worst error %+.4f ppm, RMS %.4f ppm, bound RMS %.4f ppm, ratio %.2f\n",
                name.c_str(), pair.c_str(), errors.count, errors.worst, errors.rms(), bound,
                bound > 0 ? errors.rms() / bound : 0.0);
  }
  std::printf("%s: %zu frames, %d within 0.2 ppm, %d measured, worst error %+.4f ppm, RMS %.4f ppm, "
              "mean %+.4f ppm\n",
              name.c_str(), draws.size(), within, tally.count, tally.worst, tally.rms(), tally.mean());
  return failed == 0 && tally.count == int(draws.size());
}

// DRIFT

// A 4,096-symbol preamble at 40 ppm drifts by about 83 samples. The same
// frame without an offset gives the peak power that the CIR must keep.
bool case_drift(uint64_t seed, const Pair& pair, double ppm, int pre_syms, const std::string& name) {
  Draw draw{pair, ppm, 6.5e9, pre_syms, false};
  Draw still = draw;
  still.ppm = 0.0;
  const OffsetResult reference = run_frame(seed, still, name + " without offset");
  const OffsetResult moved = run_frame(seed, draw, name);
  bool good = true;
  if (!reference.done) {
    std::fprintf(stderr, "%s: frame without offset: %s\n", name.c_str(), reference.why.c_str());
    good = false;
  }
  if (!moved.done) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), moved.why.c_str());
    return false;
  }
  const double peak_db = reference.done && reference.peak_power > 0 && moved.peak_power > 0
                             ? 10.0 * std::log10(moved.peak_power / reference.peak_power)
                             : -99.0;
  std::fprintf(stderr, "%s: frame without offset, RX_TS error %+.2f units, pnr %.1f dB\n", name.c_str(),
               reference.ts_error, reference.pnr_db);
  std::printf("%s: %d symbols at %+.0f ppm (%s), RX_TS error %+.2f units (%+.1f ps), peak power %+.2f dB against "
              "no offset, CLOCK_OFFSET %s%+.4f ppm\n",
              name.c_str(), draw.pre_syms, ppm, pair_name(pair).c_str(), moved.ts_error,
              moved.ts_error * kPicoPerUnit, peak_db, moved.read ? "" : "unread ", moved.offset_ppm);
  if (std::fabs(moved.ts_error) > kDriftTsBoundUnits) {
    std::fprintf(stderr, "%s: RX_TS error %+.2f units beyond %.0f\n", name.c_str(), moved.ts_error, kDriftTsBoundUnits);
    good = false;
  }
  if (std::fabs(peak_db) > kDriftPeakBoundDb) {
    std::fprintf(stderr, "%s: peak power %+.2f dB against the frame without offset\n", name.c_str(), peak_db);
    good = false;
  }
  return good;
}

// PEAK-TO-NOISE BANDS


// TARGET 1 WITH OFFSETS

struct Target1Band {
  int frames = 0;
  int misses = 0;
  Tally error;  // units
  Tally measured;  // peak-to-noise of the taps read back, dB
  double lowest = 1e9;
  double highest = -1e9;
  double adc_peak = 0;
  int clipped = 0;  // frames with a clipped ADC sample
  int first_low = 63;  // AGC code at the first chip
  int first_high = 0;
  int detect_low = 63;  // AGC code at detection
  int detect_high = 0;

  void add_adc(const AdcView& view) {
    adc_peak = std::max(adc_peak, view.peak);
    clipped += view.clipped > 0;
    first_low = std::min(first_low, view.first_code);
    first_high = std::max(first_high, view.first_code);
    detect_low = std::min(detect_low, view.detect_code);
    detect_high = std::max(detect_high, view.detect_code);
  }
};

// The target-1 channel at the target setting, with an oscillator error up to
// 40 ppm either way and a carrier from 3.5 to 8 GHz drawn for every frame.
// Every frame counts, and one without an RX timestamp is a miss.
bool case_target1(uint64_t seed, int frames_per_pair, int min_frames, const std::string& name) {
  Tally total;
  std::vector<Target1Band> bands(kTarget1PnrBands);
  std::vector<std::string> misses;
  int passed_over = 0;
  bool timed = true;
  bool viewed = true;
  for (const Pair& pair : kTargetPairs) {
    Tally tally;
    int pair_frames = 0;
    int pair_misses = 0;
    for (int n = 0; n < frames_per_pair; ++n) {
      Random random(seed * 3001 + uint64_t(n) * 19 + uint64_t(pair.code_len) * 3 + uint64_t(pair.delta_log2));
      Draw draw{pair};
      draw.ppm = random.uniform(-40.0, 40.0);
      draw.carrier_hz = random.uniform(3.5e9, 8.0e9);
      draw.target = true;
      draw.target1 = true;
      const uint64_t frame_seed = seed * 100000 + uint64_t(n) * 7 + uint64_t(pair.code_len);
      if (target1_floor_db > 0.0) {
        const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, draw.pre_syms);
        const ChannelConfig channel = link_setup(frame_seed, draw, frame).channel;
        if (truth_pnr_db(channel.paths, channel.amplitude, channel.noise_sigma,
                         preamble_pulses(frame.code, kPreambleSyms)) < target1_floor_db) {
          ++passed_over;
          continue;
        }
      }
      const OffsetResult result = run_frame(frame_seed, draw, name);
      ++pair_frames;
      Target1Band& band = bands[size_t(target1_pnr_band(result.truth_pnr_db))];
      ++band.frames;
      band.add_adc(result.adc);
      viewed &= result.adc.complete;
      char label[256];
      std::snprintf(label, sizeof label, "%s: (%s) frame %d, %+.3f ppm at %.2f GHz, truth %.1f dB", name.c_str(),
                    pair_name(pair).c_str(), n, draw.ppm, draw.carrier_hz / 1e9, result.truth_pnr_db);
      std::fprintf(stderr, "%s, ADC peak %.1f LSB, %d clipped samples, AGC code %d at the arm, %d at the first chip, "
                   "%d at detection, %d to %d between\n",
                   label, result.adc.peak, result.adc.clipped, result.adc.arm_code, result.adc.first_code,
                   result.adc.detect_code, result.adc.lowest_code, result.adc.highest_code);
      if (!result.done) {
        ++band.misses;
        ++pair_misses;
        misses.push_back(std::string(label) + ": " + result.why);
        continue;
      }
      timed &= rx_ts_within(label, result.ts_error);
      if (std::fabs(result.ts_error) > double(kUnitsPerSample))
        std::fprintf(stderr, "%s, RX_TS error %+.2f units, measured %.1f dB\n", label, result.ts_error, result.pnr_db);
      tally.add(result.ts_error);
      total.add(result.ts_error);
      band.error.add(result.ts_error);
      band.measured.add(result.pnr_db);
      band.lowest = std::min(band.lowest, result.pnr_db);
      band.highest = std::max(band.highest, result.pnr_db);
    }
    std::printf("%s: (%s) %d frames, %d without an RX timestamp, mean %+.1f ps, RMS %.1f ps\n", name.c_str(),
                pair_name(pair).c_str(), pair_frames, pair_misses, tally.mean() * kPicoPerUnit,
                tally.rms() * kPicoPerUnit);
  }

  for (const std::string& text : misses) std::printf("miss, no RX timestamp: %s\n", text.c_str());
  for (int n = 0; n < kTarget1PnrBands; ++n) {
    const Target1Band& band = bands[size_t(n)];
    std::printf("%s: truth %s, %d frames, %d misses", name.c_str(), target1_pnr_band_name(n).c_str(), band.frames,
                band.misses);
    if (band.measured.count)
      std::printf(", RMS %.1f ps, measured peak-to-noise mean %.1f dB, %.1f to %.1f dB", band.error.rms() * kPicoPerUnit,
                  band.measured.mean(), band.lowest, band.highest);
    if (band.frames)
      std::printf(", ADC peak up to %.1f LSB, %d clipped, AGC code %d to %d at the first chip and %d to %d at "
                  "detection",
                  band.adc_peak, band.clipped, band.first_low, band.first_high, band.detect_low, band.detect_high);
    std::printf("\n");
  }
  if (passed_over)
    std::printf("%s: %d frames under %.1f dB passed over\n", name.c_str(), passed_over, target1_floor_db);
  const int drawn = frames_per_pair * int(kTargetPairs.size()) - passed_over;
  std::printf("%s: %d frames, %zu misses without an RX timestamp, RMS %.1f ps over %d timestamped frames, "
              "mean %+.1f ps, worst %+.1f ps, target %.0f ps\n",
              name.c_str(), drawn, misses.size(), total.rms() * kPicoPerUnit, total.count,
              total.mean() * kPicoPerUnit, total.worst * kPicoPerUnit, kTargetPs);
  if (!viewed) std::printf("%s: the channel did not record the gain code of every cycle\n", name.c_str());
  return timed && viewed && misses.empty() && drawn >= min_frames && total.rms() * kPicoPerUnit <= kTargetPs;
}

// WHOLE FRAMES WITH AN STS

// A frame of target 2: the 64-symbol preamble, its SFD and an STS whose
// layout is drawn per frame. The STS secret is drawn per frame as well.
struct StsDraw {
  Pair pair;
  double ppm = 0;
  double carrier_hz = 8.0e9;
  StsFormat layout;
  bool wrong_key = false;  // the receiver's key differs, so the STS is incoherent
  bool sts_phase = true;   // LOOP_CFG STS_ENABLE
  bool target = false;     // target setting, noise from a drawn truth peak-to-noise
  std::vector<ChannelPath> paths;  // replaces the drawn paths, delays after the drawn first path
};

StsFormat shortest_layout() {
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 1;
  layout.gap0 = 256;
  return layout;
}

// One 65,536-chip segment at spacing 8, as in the relay runs
StsFormat relay_layout() {
  StsFormat layout;
  layout.segs = 1;
  layout.spacing8 = true;
  layout.seg_kchips = 64;
  layout.gap0 = 256;
  return layout;
}

// Segments log-uniform from 1 to 128 kchips, so the mean frame stays near
// the relay layout in length
StsFormat draw_layout(Random& random) {
  StsFormat layout;
  layout.segs = 1 + int(random.bits(2));
  layout.spacing8 = random.bits(1);
  layout.seg_kchips = std::clamp(int(std::lround(std::pow(2.0, random.uniform(0.0, 7.0)))), 1, 128);
  layout.gap0 = 256 + 8 * uint32_t(random.bits(8));
  layout.gap = layout.segs > 1 ? 8 * uint32_t(random.bits(10)) : 0;
  return layout;
}

std::string layout_name(const StsFormat& layout) {
  return std::to_string(layout.segs) + "x" + std::to_string(layout.seg_kchips) + "k_s" +
         std::to_string(layout.spacing());
}

// Layout classes by the STS chips of all segments together
const char* layout_class(const StsFormat& layout) {
  const size_t chips = size_t(layout.segs) * layout.segment_chips();
  if (chips <= 4096) return "short";
  if (chips <= 32768) return "middle";
  return "long";
}

// PHASE-NOISE BOUND

// Standard deviation in ppm of any unbiased estimate of the carrier offset
// from the frame's pulses, taken as carrier phase observations at the pulse
// times (Verification, clock offset on whole frames). With the pulse energy E
// after a filter matched to the whole channel, the noise variance s^2 per
// rail and the pulse times t (samples), var(w) = s^2 / (E sum (t - mean t)^2)
// in rad/sample. Quantization adds 1/12 LSB^2 per rail. The timing drift of
// the sample clock, which carries the same offset, adds under 1% and is left
// out.
double pulse_energy(const ChannelConfig& channel) {
  Channel shape(channel, 1);
  double energy = 0;
  constexpr int kPhases = 8;
  for (int phase = 0; phase < kPhases; ++phase) {
    const double fraction = double(phase) / kPhases;
    for (int n = -40; n <= 120; ++n) {
      Complex sum = 0;
      for (const ChannelPath& path : channel.paths)
        sum += path.gain * shape.pulse((double(n) + fraction - (path.delay - channel.paths[0].delay)) / 2.0);
      energy += std::norm(sum);
    }
  }
  return channel.amplitude * channel.amplitude * energy / kPhases;
}

double offset_bound_ppm(const ChannelConfig& channel, const Trits& chips, size_t first, size_t last) {
  double count = 0, sum = 0, square = 0;
  for (size_t c = first; c < last; ++c)
    if (chips[c] != 0) {
      const double t = 2.0 * double(c - first);
      count += 1;
      sum += t;
      square += t * t;
    }
  const double spread = square - sum * sum / std::max(count, 1.0);
  const double noise = channel.noise_sigma * channel.noise_sigma + 1.0 / 12.0;
  const double omega = std::sqrt(noise / (pulse_energy(channel) * std::max(spread, 1e-30)));
  return omega * SAMPLE_RATE_HZ / (2.0 * M_PI * channel.carrier_hz) * 1e6;
}

// The same bound when the preamble and SFD and the STS each have a phase of
// their own, as in a fit with an intercept per part
double split_bound_ppm(const ChannelConfig& channel, const Trits& chips, size_t split) {
  const double first = offset_bound_ppm(channel, chips, 0, split);
  const double second = offset_bound_ppm(channel, chips, split, chips.size());
  bool pulses = false;
  for (size_t c = split; c < chips.size(); ++c) pulses |= chips[c] != 0;
  if (!pulses) return first;
  return 1.0 / std::sqrt(1.0 / (first * first) + 1.0 / (second * second));
}

// RECEIVER

struct StsResult {
  bool done = false;
  double offset_ppm = 0;
  double ts_error = 0;
  double truth_ppm = 0;
  double bound_ppm = 0;           // whole frame
  double split_bound_ppm = 0;     // whole frame, preamble and STS each with its own phase
  double preamble_bound_ppm = 0;  // preamble and SFD alone
  double truth_pnr_db = 0;
  uint32_t status = 0;            // LOOP_STATUS
  uint64_t cycles = 0;
  std::string why;
};

StsSecret draw_secret(Random& random) {
  StsSecret secret;
  for (auto& word : secret.key) word = random.bits(32);
  for (auto& word : secret.counter) word = random.bits(32);
  return secret;
}

constexpr uint64_t kStsAfterFrameCycles = 20000;  // preamble CIR, STS job and relay checks

StsResult run_sts_frame(uint64_t seed, const StsDraw& draw, const std::string& name) {
  StsResult result;
  const TxFrameConfig config = link_frame(draw.pair.code_len, draw.pair.delta_log2, kPreambleSyms);
  Random random(seed * 7 + 11);
  const StsSecret secret = draw_secret(random);
  const Frame frame = build_sts_frame(link_code_book().code(draw.pair.code_len), config.delta(), kPreambleSyms,
                                      link_code_book().sfd(kLinkSfdLen), draw.layout, secret);
  Draw channel_draw{draw.pair, draw.ppm, draw.carrier_hz};
  channel_draw.target = draw.target;
  LinkSetup setup = link_setup(seed, channel_draw, config);
  setup.fp = link_fp_config(config.sym_samples());
  if (!draw.paths.empty()) {
    const double first = setup.channel.paths[0].delay;
    setup.channel.paths = draw.paths;
    for (ChannelPath& path : setup.channel.paths) path.delay += first;
  }
  result.truth_ppm = offset_truth_ppm(setup.channel);
  result.bound_ppm = offset_bound_ppm(setup.channel, frame.chips, 0, frame.chips.size());
  result.split_bound_ppm = split_bound_ppm(setup.channel, frame.chips, frame.rmarker_chip);
  result.preamble_bound_ppm = offset_bound_ppm(setup.channel, frame.chips, 0, frame.rmarker_chip);
  result.truth_pnr_db =
      truth_pnr_db(setup.channel.paths, setup.channel.amplitude, setup.channel.noise_sigma,
                   preamble_pulses(config.code, kPreambleSyms));

  Channel channel(setup.channel, seed * 977 + 3);
  TsBench ts(seed, 2 * kLinkWatchdogCycles, name);
  ts.reset();
  ts.write_frame(config, 0);
  ts.write(EU_REG_STS_CFG, draw.layout.cfg_word());
  ts.write(EU_REG_STS_GAP, draw.layout.gap_word());
  StsSecret receiver_secret = secret;
  if (draw.wrong_key) receiver_secret.key[0] ^= 1;
  for (unsigned word = 0; word < EU_STS_CTR_WORDS; ++word)
    ts.write(uint16_t(EU_REG_STS_CTR(word)), receiver_secret.counter[word]);
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word) ts.write(uint16_t(EU_REG_KEY(word)), receiver_secret.key[word]);
  if (!draw.target) ts.write(EU_REG_FRONT_CFG, kFixedGainFrontCfg);
  ts.write(EU_REG_RX_ANT_DLY, setup.rx_ant_dly);
  ts.write(EU_REG_SFD_TIMEOUT, setup.sfd_timeout);
  if (!draw.target) {
    ts.write(EU_REG_PCIR_CFG, setup.settle_syms << EU_PCIR_CFG_SETTLE_SYMS_SHIFT);
    ts.write(EU_REG_FP_PRE_CFG, setup.fp.thresh_mult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT |
                                    setup.fp.sidelobe_shift << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                    setup.fp.bound << EU_FP_PRE_CFG_BOUND_SHIFT);
  }
  ts.write(EU_REG_FP_PRE_TAIL, setup.fp.tail_start << EU_FP_PRE_TAIL_START_SHIFT |
                                   setup.fp.tail_log2 << EU_FP_PRE_TAIL_LOG2_SHIFT);

  // FP_STS_TAIL stays at reset, which puts the STS tail on the first 32 taps,
  // ahead of the reference path at the margin of 64 samples.
  if (draw.target) {
    ts.write(EU_REG_LOOP_RECIP, target_loop_recip(draw.carrier_hz));
    ts.write(EU_REG_LOOP_CFG, target_loop_cfg(draw.sts_phase));
  } else {
    program_loop(ts, setup.loop, config.sym_samples());
    ts.write(EU_REG_LOOP_CFG, EU_LOOP_CFG_ENABLE | EU_LOOP_CFG_DRIFT_TRACK | EU_LOOP_CFG_GAIN_AUTO |
                                  (draw.sts_phase ? EU_LOOP_CFG_STS_ENABLE : 0u) |
                                  (EU_REG_LOOP_CFG_RESET & EU_LOOP_CFG_STS_COHERENCE_MASK));
  }
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_RELAY_DONE | kLinkRxErrors);
  ts.read_counter();
  ts.clear_irq();

  // CHANNEL START
  const uint64_t attach_cycle = ts.cycle();
  ts.bench().attach(&channel, int64_t(attach_cycle));
  ts.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
  const uint64_t arm_cycle = ts.command(EU_CTRL_RX_START);
  if (arm_cycle != attach_cycle + uint64_t(kChannelLead))
    ts.fail("RX_START pulse %" PRIu64 " cycles after the channel start", arm_cycle - attach_cycle);

  const double start = 4.0 * double(int64_t(arm_cycle) + setup.arrival_cycles - int64_t(attach_cycle)) + 0.5;
  channel.transmit(frame.chips, start, frame.preamble_chips);
  const double attach_time = double(ts.counter_at(attach_cycle));
  const double transmitted = 64.0 * (start + 2.0 * double(frame.rmarker_chip) + channel.first_path_delay());
  const double truth = rx_truth(attach_time + transmitted / (1.0 + setup.channel.sco_ppm * 1e-6), setup.rx_ant_dly);
  const uint64_t limit = uint64_t(setup.arrival_cycles) + frame.chips.size() / 2 + kStsAfterFrameCycles;

  const bool ended = ts.run_until([&] { return ts.top().irq != 0; }, limit);
  ts.run(kLoopCopyCycles);
  result.cycles = ts.cycle() - arm_cycle;
  const uint32_t events = ts.irq_status();
  const ApbResult status = ts.apb().read(EU_REG_LOOP_STATUS);
  const ApbResult offset = ts.apb().read(EU_REG_CLOCK_OFFSET);
  result.status = status.data;
  result.offset_ppm = double(int32_t(offset.data)) / kOffsetUnit;
  result.ts_error = ts_error(ts.read_ts(EU_REG_RX_TS_LO), truth);
  result.done = ended && (events & EU_IRQ_RELAY_DONE) && !offset.slverr && !status.slverr &&
                (status.data & EU_LOOP_STATUS_VALID);
  if (!ended) result.why = "no RELAY_DONE within " + std::to_string(limit) + " cycles";
  else if (!(events & EU_IRQ_RELAY_DONE)) result.why = "events 0x" + LinkReceiver::hex(events);
  else if (!(status.data & EU_LOOP_STATUS_VALID)) result.why = "LOOP_STATUS VALID clear after the frame";
  if (!ts.healthy()) {
    result.done = false;
    result.why = "bench errors";
  }
  return result;
}

// TARGET 2 ON WHOLE FRAMES

constexpr double kHardErrorPpm = 2.0;  // ten times the target, a broken loop rather than a miss

// The frame list of the run. Each pair takes its frames in the same order:
// the first 36 put every grid offset on every layout kind, the rest draw the
// offset within 40 ppm either way. Every fourth frame has the shortest STS,
// every fourth the relay layout, and the other two a drawn layout.
std::vector<StsDraw> target2_draws(uint64_t seed, int frames_per_pair) {
  std::vector<StsDraw> draws;
  for (const Pair& pair : kTargetPairs) {
    Random random(seed * 8117 + uint64_t(pair.code_len) * 13 + uint64_t(pair.delta_log2));
    for (int n = 0; n < frames_per_pair; ++n) {
      StsDraw draw;
      draw.pair = pair;
      draw.target = true;
      const int kind = n % 4;
      draw.layout = kind == 0 ? shortest_layout() : kind == 1 ? relay_layout() : draw_layout(random);
      if (n < 36) {
        draw.ppm = kGridPpm[size_t(n) % kGridPpm.size()];
        draw.carrier_hz = kCarriersHz[size_t(n / 9) % kCarriersHz.size()];
      } else {
        draw.ppm = random.uniform(-40.0, 40.0);
        draw.carrier_hz = random.uniform(3.5e9, 8.0e9);
      }
      draws.push_back(draw);
    }
  }
  return draws;
}

// One line per frame, read back by the report
void print_frame(const std::string& name, size_t index, const StsDraw& draw, const StsResult& result) {
  std::printf("frame %s %zu pair=%s class=%s layout=%s ppm=%+.4f carrier=%.4f pnr=%.2f %s error=%+.5f bound=%.5f "
              "preamble_bound=%.5f split_bound=%.5f status=0x%08x rx_ts=%+.2f cycles=%" PRIu64 "%s%s\n",
              name.c_str(), index, pair_name(draw.pair).c_str(), layout_class(draw.layout),
              layout_name(draw.layout).c_str(), result.truth_ppm, draw.carrier_hz / 1e9, result.truth_pnr_db,
              result.done ? "done" : "lost", result.offset_ppm - result.truth_ppm, result.bound_ppm,
              result.preamble_bound_ppm, result.split_bound_ppm, result.status, result.ts_error, result.cycles,
              result.why.empty() ? "" : " why=", result.why.c_str());
  std::fflush(stdout);
}

// A share of the list. The part turns every four frames, so that each part
// gets every layout kind.
bool case_target2_part(uint64_t seed, int frames_per_pair, int part, int parts, const std::string& name) {
  const std::vector<StsDraw> draws = target2_draws(seed, frames_per_pair);
  int ran = 0;
  int hard = 0;
  for (size_t n = 0; n < draws.size(); ++n) {
    if (int((n + n / 4) % size_t(parts)) != part) continue;
    const StsResult result = run_sts_frame(seed * 1000 + n, draws[n], name);
    print_frame(name, n, draws[n], result);
    ++ran;
    hard += !result.done || std::fabs(result.offset_ppm - result.truth_ppm) > kHardErrorPpm;
  }
  std::printf("part %d of %d: %d frames of %zu\n", part, parts, ran, draws.size());
  return hard == 0;
}

// A handful of frames for every landing: the shortest and the relay layout
// at the two ends of the offset range, and a drawn layout. Only a hard
// error fails it, the target is held by the full run.
bool case_target2_short(uint64_t seed, const std::string& name) {
  std::vector<StsDraw> draws(4);
  draws[0].pair = Pair{31, 1};
  draws[0].ppm = -40.0;
  draws[0].carrier_hz = 3.5e9;
  draws[0].layout = shortest_layout();
  draws[1].pair = Pair{127, 2};
  draws[1].ppm = 40.0;
  draws[1].carrier_hz = 8.0e9;
  draws[1].layout = relay_layout();
  draws[2].pair = Pair{63, 1};
  draws[2].ppm = 17.3;
  draws[2].carrier_hz = 6.5e9;
  draws[2].layout.segs = 2;
  draws[2].layout.seg_kchips = 3;
  draws[2].layout.gap0 = 512;
  draws[2].layout.gap = 1032;
  draws[3].pair = Pair{31, 2};
  draws[3].ppm = 1.0;
  draws[3].carrier_hz = 4.5e9;
  draws[3].layout = shortest_layout();
  draws[3].layout.spacing8 = true;
  int hard = 0;
  for (size_t n = 0; n < draws.size(); ++n) {
    draws[n].target = true;
    const StsResult result = run_sts_frame(seed * 1000 + 900 + n, draws[n], name);
    print_frame(name, n, draws[n], result);
    const double error = result.offset_ppm - result.truth_ppm;
    if (!result.done || std::fabs(error) > kHardErrorPpm) {
      std::fprintf(stderr, "%s: frame %zu %s, error %+.4f ppm\n", name.c_str(), n,
                   result.done ? "beyond the hard limit" : result.why.c_str(), error);
      ++hard;
    }
    hard += !rx_ts_within(name + " frame " + std::to_string(n), result.ts_error);
  }
  return hard == 0;
}

// Review case D4: a frame whose STS reference sum is not coherent (the
// receiver's key differs) must report the smoothed preamble estimate, which
// is what the same frame gives with STS_ENABLE clear.
bool case_incoherent_sts(uint64_t seed, const Pair& pair, double ppm, double carrier_hz, const std::string& name) {
  StsDraw draw;
  draw.pair = pair;
  draw.ppm = ppm;
  draw.carrier_hz = carrier_hz;
  draw.layout = relay_layout();
  draw.wrong_key = true;
  StsDraw without = draw;
  without.sts_phase = false;
  const StsResult result = run_sts_frame(seed, draw, name);
  const StsResult reference = run_sts_frame(seed, without, name + " without STS phase samples");
  print_frame(name, 0, draw, result);
  print_frame(name, 1, without, reference);
  bool good = result.done && reference.done;
  if (!good) std::fprintf(stderr, "%s: %s\n", name.c_str(), (result.done ? reference.why : result.why).c_str());
  if (result.status & EU_LOOP_STATUS_STS_PHASE) {
    std::fprintf(stderr, "%s: STS channel phase held with the wrong key\n", name.c_str());
    good = false;
  }
  if (result.offset_ppm != reference.offset_ppm) {
    std::fprintf(stderr, "%s: CLOCK_OFFSET %+.5f ppm, %+.5f ppm without STS phase samples\n", name.c_str(),
                 result.offset_ppm, reference.offset_ppm);
    good = false;
  }
  if (std::fabs(result.offset_ppm - result.truth_ppm) > kOffsetBoundPpm) {
    std::fprintf(stderr, "%s: error %+.4f ppm, outside 0.2 ppm\n", name.c_str(), result.offset_ppm - result.truth_ppm);
    good = false;
  }
  good &= rx_ts_within(name, result.ts_error);
  good &= rx_ts_within(name + " without STS phase samples", reference.ts_error);
  return good;
}

// Review case D7: the strongest tap, which the STS correlator takes as its
// reference, carries another phase than the channel that the rake combines.
// Three later paths, each weaker than the first but together stronger, turn
// the combined phase by about 1.5 rad, and the offset must still meet the
// truth.
bool case_tap_phase(uint64_t seed, const std::string& name) {
  StsDraw draw;
  draw.pair = Pair{63, 2};
  draw.ppm = 17.0;
  draw.carrier_hz = 6.5e9;
  draw.layout = relay_layout();
  const Complex turned = std::polar(0.8, 2.0);
  draw.paths = {ChannelPath{0.0, 1.0}, ChannelPath{4.0, turned}, ChannelPath{8.0, turned}, ChannelPath{12.0, turned}};

  // Taps at whole samples, the rake's weights taken as their magnitudes
  ChannelConfig shape_config;
  Channel shape(shape_config, 1);
  Complex reference = 0, combined = 0;
  for (int n = -16; n <= 32; ++n) {
    Complex tap = 0;
    for (const ChannelPath& path : draw.paths) tap += path.gain * shape.pulse((double(n) - path.delay) / 2.0);
    if (std::abs(tap) > std::abs(reference)) reference = tap;
    combined += tap * std::abs(tap);
  }
  const double step = std::arg(reference / combined);
  std::fprintf(stderr, "%s: reference tap %+.3f rad from the combined phase\n", name.c_str(), step);
  bool good = std::fabs(step) > 1.0;
  if (!good) std::fprintf(stderr, "%s: the channel does not turn the combined phase by 1 rad\n", name.c_str());

  const StsResult result = run_sts_frame(seed, draw, name);
  print_frame(name, 0, draw, result);
  if (!result.done) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), result.why.c_str());
    return false;
  }
  const double error = result.offset_ppm - result.truth_ppm;
  if (std::fabs(error) > kOffsetBoundPpm) {
    std::fprintf(stderr, "%s: error %+.4f ppm, outside 0.2 ppm\n", name.c_str(), error);
    good = false;
  }
  if (!(result.status & EU_LOOP_STATUS_STS_PHASE) || !(result.status & EU_LOOP_STATUS_FIT)) {
    std::fprintf(stderr, "%s: LOOP_STATUS 0x%08x, no STS phase samples or no fit\n", name.c_str(), result.status);
    good = false;
  }
  return good && rx_ts_within(name, result.ts_error);
}

// FRAME REPORT

// LSB of CLOCK_OFFSET in ppm, whose rounding adds q^2/12 to the bound
constexpr double kOffsetLsbPpm = 1.0 / kOffsetUnit;
constexpr double kBoundFactor = 1.5;

struct FrameLine {
  std::string pair, layout_class;
  double error = 0, bound = 0, preamble_bound = 0, split_bound = 0, rx_ts = 0;
  double pnr = 0;  // truth peak-to-noise, dB
  uint32_t status = 0;  // LOOP_STATUS
  bool done = false;
  std::string text;
  bool sts_samples() const { return status & EU_LOOP_STATUS_STS_PHASE; }
  // A frame whose STS gave no phase sample is held to the bound of its
  // preamble and SFD.
  double rule_bound() const { return sts_samples() ? bound : preamble_bound; }
};

struct Group {
  Tally error;
  Tally bound;
  Tally rule_bound;
  Tally split_bound;
  double worst_bound = 0;
  int frames = 0;
  int within = 0;
  int lost = 0;
  int without_sts = 0;  // frames without STS phase samples
  std::string worst_text;  // frame line of the worst error
  void add(const FrameLine& line) {
    ++frames;
    if (!line.done) {
      ++lost;
      worst_text = line.text;
      return;
    }
    if (!lost && (error.count == 0 || std::fabs(line.error) > std::fabs(error.worst))) worst_text = line.text;
    error.add(line.error);
    within += std::fabs(line.error) <= kOffsetBoundPpm;
    bound.add(line.bound);
    rule_bound.add(line.rule_bound());
    split_bound.add(line.split_bound);
    worst_bound = std::max(worst_bound, line.bound);
    without_sts += !line.sts_samples();
  }
  // 1.5 sqrt(mean(bound^2) + q^2/12), with the STS in the bound where the
  // frame has STS phase samples
  double limit() const {
    const double square = rule_bound.rms() * rule_bound.rms();
    return kBoundFactor * std::sqrt(square + kOffsetLsbPpm * kOffsetLsbPpm / 12.0);
  }
  bool target_met() const { return frames > 0 && lost == 0 && within == frames; }
  bool bound_met() const { return frames > 0 && lost == 0 && error.rms() <= limit(); }
  static double ratio(const Tally& measured, const Tally& limit) {
    return limit.rms() > 0 ? measured.rms() / limit.rms() : 0.0;
  }
  // One table row from the frames column on
  void print(const char* pair, const char* group_name) const {
    std::printf("%-8s %-7s %6d %6d  %+10.4f  %9.4f  %9.4f  %11.4f  %6.2f  %9.4f  %-4s  %9.4f  %6.2f  %5d\n", pair,
                group_name, frames, within, error.worst, error.rms(), rule_bound.rms(), worst_bound,
                ratio(error, rule_bound), limit(), bound_met() ? "met" : "miss", split_bound.rms(),
                ratio(error, split_bound), without_sts);
  }
};

// Reply times of the round tests (50 to 208 us in test-twr) and the SS-TWR
// ToF error that a clock offset error e gives, e T_reply / 2
const std::vector<std::pair<const char*, double>> kReplyTimes = {{"50 us", 50e-6}, {"100 us", 100e-6},
                                                                 {"208 us", 208e-6}};

bool read_frames(const std::string& path, int expected_parts, std::vector<FrameLine>& lines, std::set<int>& parts,
                 size_t& listed) {
  FILE* file = std::fopen(path.c_str(), "r");
  if (!file) {
    std::fprintf(stderr, "target2 report: cannot read %s\n", path.c_str());
    return false;
  }
  char text[1024];
  bool good = true;
  while (std::fgets(text, sizeof text, file)) {
    int part = 0, parts_seen = 0, ran = 0;
    size_t total = 0;
    if (std::sscanf(text, "part %d of %d: %d frames of %zu", &part, &parts_seen, &ran, &total) == 4) {
      good &= parts_seen == expected_parts;
      parts.insert(part);
      listed = total;
      continue;
    }
    if (std::strncmp(text, "frame ", 6)) continue;
    char pair[16], group[16], state[8];
    FrameLine line;
    if (std::sscanf(text, "frame %*s %*zu pair=%15s class=%15s layout=%*s ppm=%*f carrier=%*f pnr=%lf %7s error=%lf "
                    "bound=%lf preamble_bound=%lf split_bound=%lf status=%x rx_ts=%lf",
                    pair, group, &line.pnr, state, &line.error, &line.bound, &line.preamble_bound,
                    &line.split_bound, &line.status, &line.rx_ts) != 10) {
      std::fprintf(stderr, "target2 report: unparsed line in %s: %s", path.c_str(), text);
      good = false;
      continue;
    }
    line.pair = pair;
    line.layout_class = group;
    line.text = text;
    line.done = !std::strcmp(state, "done");
    lines.push_back(line);
  }
  std::fclose(file);
  return good;
}

// Merges the parts of the run and prints every pair and layout class beside
// its bound. Each group gives two cases, the target of 0.2 ppm on every frame
// and the rule against the bound, so a miss is listed by pair and class.
int target2_report(const std::vector<std::string>& paths, int parts) {
  std::vector<FrameLine> lines;
  std::set<int> seen_parts;
  size_t listed = 0;
  bool whole = true;
  for (const std::string& path : paths) whole &= read_frames(path, parts, lines, seen_parts, listed);
  if (int(seen_parts.size()) != parts || lines.size() != listed || lines.empty()) {
    std::printf("FAIL offset.target2_run: %zu frame lines from %zu of %d parts, %zu listed\n", lines.size(),
                seen_parts.size(), parts, listed);
    return 1;
  }
  std::map<std::string, std::map<std::string, Group>> groups;
  Group total;
  std::map<std::string, Group> by_class;
  std::map<std::string, Group> by_pair;
  std::vector<Group> by_band(kTargetPnrBands);
  int late = 0;
  for (const FrameLine& line : lines) {
    by_band[size_t(target_pnr_band(line.pnr))].add(line);
    groups[line.pair][line.layout_class].add(line);
    by_class[line.layout_class].add(line);
    by_pair[line.pair].add(line);
    total.add(line);
    if (line.done && std::fabs(line.rx_ts) > kRxTsLimitUnits) {
      ++late;
      std::printf("RX_TS beyond %.0f units: %s", kRxTsLimitUnits, line.text.c_str());
    }
  }
  const char* kClasses[] = {"short", "middle", "long"};
  int failures = 0;
  // The bound is RMS over the group, of the whole frame where it has STS
  // phase samples and of its preamble and SFD otherwise. The limit is the
  // rule of the bound, and the split bound gives each part its own phase.
  std::printf("pair     class   frames within  worst (ppm)  RMS (ppm)  bound RMS  bound worst   ratio      limit  rule  "
              "split RMS   ratio  no STS\n");
  for (const Pair& pair : kTargetPairs)
    for (const char* group_name : kClasses) groups[pair_name(pair)][group_name].print(pair_name(pair).c_str(), group_name);
  for (const Pair& pair : kTargetPairs) by_pair[pair_name(pair)].print(pair_name(pair).c_str(), "all");
  for (const char* group_name : kClasses) by_class[group_name].print("all", group_name);
  total.print("all", "all");
  std::printf("target 2 over %d frames: %d within 0.2 ppm, %d without a result, worst %+.4f ppm, RMS %.4f ppm, "
              "phase-noise bound RMS %.4f ppm, %d frames without STS phase samples, %d with RX_TS beyond %.0f units\n",
              total.frames, total.within, total.lost, total.error.worst, total.error.rms(), total.rule_bound.rms(),
              total.without_sts, late, kRxTsLimitUnits);
  for (int n = 0; n < kTargetPnrBands; ++n)
    std::printf("truth peak-to-noise %s: %d frames, %d misses without a clock offset, %d within 0.2 ppm, "
                "RMS %.4f ppm\n",
                target_pnr_band_name(n).c_str(), by_band[size_t(n)].frames, by_band[size_t(n)].lost,
                by_band[size_t(n)].within, by_band[size_t(n)].error.rms());
  for (const auto& [label, reply] : kReplyTimes)
    std::printf("SS-TWR ToF error from the clock offset at a %s reply: worst %.1f ps, RMS %.1f ps\n", label,
                std::fabs(total.error.worst) * 1e-6 * reply / 2.0 * 1e12, total.error.rms() * 1e-6 * reply / 2.0 * 1e12);
  for (const Pair& pair : kTargetPairs)
    for (const char* group_name : kClasses) {
      const Group& group = groups[pair_name(pair)][group_name];
      const std::string label = pair_name(pair) + "_" + group_name;
      if (!group.target_met() && !group.worst_text.empty())
        std::printf("worst of %s %s: %s", pair_name(pair).c_str(), group_name, group.worst_text.c_str());
      std::printf("%s offset.target2_%s\n", group.target_met() ? "PASS" : "FAIL", label.c_str());
      std::printf("%s offset.target2_bound_%s\n", group.bound_met() ? "PASS" : "FAIL", label.c_str());
      failures += !group.target_met() + !group.bound_met();
    }
  std::printf("%s offset.target2_rx_ts\n", late == 0 ? "PASS" : "FAIL");
  std::printf("%s offset.target2_run\n", whole ? "PASS" : "FAIL");
  return failures || late || !whole ? 1 : 0;
}

// CASE TABLE

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

enum class Mode { Short, Sweep, Target1, Target2 };

// Frames per pair of the target-2 run and the process that runs a share
int target2_frames = 100;
int target2_part = 0;
int target2_parts = 1;

std::vector<Case> build_cases(Mode mode) {
  std::vector<Case> cases;
  if (mode == Mode::Target2) {
    cases.push_back({"target2_part" + std::to_string(target2_part), [](uint64_t seed) {
                       return case_target2_part(seed, target2_frames, target2_part, target2_parts,
                                                "target2_part" + std::to_string(target2_part));
                     }});
    return cases;
  }
  if (mode == Mode::Target1) {
    cases.push_back({"target1_offset", [](uint64_t seed) {
                       return case_target1(seed, target1_frames, target1_floor_db > 0.0 ? 1 : 500, "target1_offset");
                     }});
    return cases;
  }
  if (mode == Mode::Sweep) {
    cases.push_back({"offset_sweep", [](uint64_t seed) { return case_offset_sweep(seed, 64, "offset_sweep"); }});
    for (const Pair& pair : kTargetPairs)
      for (double ppm : {40.0, -40.0}) {
        const std::string name = "drift_" + ppm_name(ppm) + "_" + pair_name(pair);
        cases.push_back({name, [=](uint64_t seed) { return case_drift(seed, pair, ppm, kLongPreambleSyms, name); }});
      }
    return cases;
  }

  const std::vector<Draw> directed = {
      {{127, 2}, 0.0, 8.0e9},   {{127, 2}, 40.0, 8.0e9}, {{63, 1}, -40.0, 3.5e9},
      {{31, 2}, 10.0, 6.5e9},   {{63, 2}, -20.0, 4.5e9}, {{31, 1}, 1.0, 4.5e9},
  };
  for (const Draw& draw : directed) {
    const std::string name = "offset_" + ppm_name(draw.ppm) + "_" + carrier_name(draw.carrier_hz) + "_" +
                             pair_name(draw.pair);
    cases.push_back({name, [=](uint64_t seed) { return case_offset(seed, draw, name); }});
  }
  // The 4,096-symbol preambles run in the sweep and in the loop's top-level
  // program, so the short run keeps the drift case to 512 symbols.
  cases.push_back({"drift_p40_127_4_512", [](uint64_t seed) {
                     return case_drift(seed, Pair{127, 2}, 40.0, kShortDriftSyms, "drift_p40_127_4_512");
                   }});
  cases.push_back({"target1_offset_short", [](uint64_t seed) { return case_target1(seed, 2, 1, "target1_offset_short"); }});
  cases.push_back({"target2_short", [](uint64_t seed) { return case_target2_short(seed, "target2_short"); }});
  cases.push_back({"incoherent_sts_127_4", [](uint64_t seed) {
                     return case_incoherent_sts(seed, Pair{127, 2}, -23.0, 6.5e9, "incoherent_sts_127_4");
                   }});
  cases.push_back({"tap_phase_63_4", [](uint64_t seed) { return case_tap_phase(seed, "tap_phase_63_4"); }});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  Mode mode = Mode::Short;
  std::vector<std::string> reports;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--target2")) mode = Mode::Target2;
    else if (!std::strcmp(argv[n], "--frames") && n + 1 < argc) target2_frames = std::atoi(argv[++n]);
    else if (!std::strcmp(argv[n], "--part") && n + 1 < argc) {
      if (std::sscanf(argv[++n], "%d/%d", &target2_part, &target2_parts) != 2 || target2_parts < 1 ||
          target2_part < 0 || target2_part >= target2_parts) {
        std::fprintf(stderr, "--part takes k/n with 0 <= k < n\n");
        return 2;
      }
    }
    else if (!std::strcmp(argv[n], "--report") && n + 1 < argc) reports.push_back(argv[++n]);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (!std::strcmp(argv[n], "--sweep")) mode = Mode::Sweep;
    else if (!std::strcmp(argv[n], "--target1")) mode = Mode::Target1;
    else if (!std::strcmp(argv[n], "--target1-frames") && n + 1 < argc) target1_frames = std::atoi(argv[++n]);
    else if (!std::strcmp(argv[n], "--target1-floor") && n + 1 < argc) target1_floor_db = std::atof(argv[++n]);
    else if (!std::strcmp(argv[n], "--target1-lead") && n + 1 < argc) target1_lead_cycles = std::atoll(argv[++n]);
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  if (!reports.empty()) return target2_report(reports, int(reports.size()));
  Verilated::commandArgs(argc, argv);

  int failures = 0;
  int ran = 0;
  for (const Case& entry : build_cases(mode)) {
    if (!only.empty() && only != entry.name) continue;
    ++ran;
    bool good = false;
    try {
      good = entry.run(seed);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name.c_str(), error.what());
    }
    std::fflush(stderr);
    std::printf("%s offset.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL offset: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}
