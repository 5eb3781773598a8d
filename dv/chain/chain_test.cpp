#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "chain_link.h"
#include "chain_timing.h"
#include "eu_double_model.h"

using namespace eu;

namespace {

constexpr double kTenPicoUnits = 10.0 / kPicoPerUnit;
constexpr double kFpAgreement = 0.98;
constexpr double kGainBoundDb = 1.0;
constexpr double kTargetPnrDb = 25.0;

std::vector<Complex> quantized(const std::vector<Complex>& recorded) {
  std::vector<Complex> samples(recorded.size());
  for (size_t n = 0; n < recorded.size(); ++n)
    samples[n] = Complex(Channel::quantize(recorded[n].real(), 6), Channel::quantize(recorded[n].imag(), 6));
  return samples;
}

int code_weight(const TxFrameConfig& frame) {
  return int(std::count_if(frame.code.begin(), frame.code.end(), [](int value) { return value != 0; }));
}

// PROCESSING GAIN

// A single path centred on the sample grid at 0 dB single-pulse SNR, with
// the carrier loop tracking as in operation. The m-sequence sidelobes of the path form a floor of their own, up to
// 20 log10(L + 1) below the peak, so the clean channel is put through the
// same accumulation and correlation and subtracted tap by tap before the
// noise floor is measured.
bool case_gain(uint64_t seed, const Pair& pair, int frames, const std::string& name) {
  constexpr double kAmplitude = 8.0;
  constexpr int kPeakGuard = 24;  // samples each side of the peak left out of the floor
  const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64);
  const int size = frame.sym_samples();
  double peak_sum = 0;
  double noise_sum = 0;
  double expected_sum = 0;
  double scale_worst = 0;
  double gain_worst = 0;
  int measured = 0;
  bool good = true;

  for (int n = 0; n < frames; ++n) {
    Random random(seed * 7717 + uint64_t(n) * 31 + uint64_t(pair.code_len) * 3 + uint64_t(pair.delta_log2));
    LinkSetup setup;
    setup.channel.paths = {ChannelPath{std::floor(random.uniform(20.0, 200.0)) + 0.5, 1.0}};
    setup.channel.amplitude = kAmplitude;
    setup.channel.noise_sigma = kAmplitude / std::sqrt(2.0);
    setup.channel.phase = random.uniform(0.0, 2.0 * M_PI);
    setup.fp = link_fp_config(size);
    setup.rx_ant_dly = uint32_t(random.bits(10));
    setup.loop = LoopSetup{true, true, setup.channel.carrier_hz};
    std::string why;
    const Burst* burst = cached_burst(frame, int(random.bits(1)), why);
    if (!burst) {
      std::fprintf(stderr, "%s: %s\n", name.c_str(), why.c_str());
      return false;
    }
    LinkReceiver rx(seed * 100 + uint64_t(n), setup, name);
    rx.start(frame);
    const LinkOutcome outcome = rx.run(*burst);
    if (!outcome.done) {
      good = rx.ts().fail("frame %d: %s", n, outcome.why.c_str());
      continue;
    }
    const FrameTiming timing = frame_timing(rx, outcome, frame, setup.settle_syms);
    const std::vector<Complex> cir = rx.taps();

    // Clean channel through the same accumulation, for the sidelobe floor
    // and the peak. There is no carrier offset, so the loop must leave no
    // turn over the symbols.
    std::vector<Complex> clean(rx.recorded().size());
    for (size_t k = 0; k < clean.size(); ++k) clean[k] = rx.channel().clean(double(k));
    const Trits code(frame.code.begin(), frame.code.end());
    DoubleAccumulation still = timing.accumulation;
    still.frequency = 0.0;
    const std::vector<Complex> floor_cir = double_receive_cir(clean, still, code, frame.delta());

    int peak = 0;
    for (int i = 1; i < size; ++i)
      if (std::norm(cir[size_t(i)]) > std::norm(cir[size_t(peak)])) peak = i;

    // The carrier phase left by the loop is not known, so the clean CIR is
    // turned onto the block's own around the peak before it is removed.
    Complex turn = 0.0;
    for (int d = -2; d <= 2; ++d) {
      const size_t i = size_t((peak + d + size) % size);
      turn += cir[i] * std::conj(floor_cir[i]);
    }
    turn /= std::abs(turn);
    double noise = 0;
    double sidelobe_power = 0;
    int floor_taps = 0;
    for (int i = 0; i < size; ++i) {
      const int distance = std::min((i - peak + size) % size, (peak - i + size) % size);
      if (distance <= kPeakGuard) continue;
      noise += std::norm(cir[size_t(i)] - 4.0 * turn * floor_cir[size_t(i)]);
      sidelobe_power += 16.0 * std::norm(floor_cir[size_t(i)]);
      ++floor_taps;
    }
    noise /= floor_taps;
    sidelobe_power /= floor_taps;
    const double peak_power = std::norm(cir[size_t(peak)]);

    const double variance = 2.0 * (setup.channel.noise_sigma * setup.channel.noise_sigma + 1.0 / 12.0);
    const double pulse_snr = kAmplitude * kAmplitude / variance;
    const double pulses = double(timing.nonzero_symbols) * code_weight(frame);
    const double scale_db = 10.0 * std::log10(peak_power / (16.0 * std::norm(floor_cir[size_t(peak)])));
    const double frame_error_db = 10.0 * std::log10((peak_power / noise) / (pulse_snr * pulses));
    if (std::fabs(scale_db) > std::fabs(scale_worst)) scale_worst = scale_db;
    if (std::fabs(frame_error_db) > std::fabs(gain_worst)) gain_worst = frame_error_db;
    ++measured;
    peak_sum += peak_power;
    noise_sum += noise;
    expected_sum += pulse_snr * pulses;
    std::fprintf(stderr,
                 "%s: frame %d, %d symbols accumulated, %.0f pulses (%.1f dB), peak %.1f dB over the noise (%+.2f dB), "
                 "sidelobe floor %.1f dB under it, peak %+.2f dB against the clean CIR\n",
                 name.c_str(), n, timing.nonzero_symbols, pulses, 10.0 * std::log10(pulses),
                 10.0 * std::log10(peak_power / noise), frame_error_db,
                 10.0 * std::log10(noise / std::max(sidelobe_power, 1e-9)), scale_db);
    good = rx.ts().healthy() && good;
  }
  if (measured == 0 || noise_sum <= 0 || peak_sum <= 0) return false;

  // The front scales a sample by 4 (one output LSB is 1/4 ADC LSB), the
  // accumulator adds w_k x_k(a) and the correlation adds c_m acc(i + 2 delta m).
  // A path of amplitude A on the grid therefore gives a peak tap of 4 A times
  // the pulses accumulated (nonzero weights times code weight), and white
  // noise of variance s^2 per sample gives 16 s^2 per pulse on every tap. The
  // peak-to-noise over all frames must be the single-pulse SNR times the
  // pulses within 1 dB. One frame's floor holds too few taps to bound its
  // own gain that closely, so per frame only the peak is held to the clean
  // CIR's within 1 dB, which a turn left over the symbols would break.
  const double gain_error_db = 10.0 * std::log10((peak_sum / noise_sum) / (expected_sum / measured));
  std::printf("%s: %d frames, CIR peak-to-noise against single-pulse SNR times pulses %+.2f dB over all, "
              "worst frame %+.2f dB, worst peak against the clean CIR %+.2f dB, bound %.0f dB\n",
              name.c_str(), measured, gain_error_db, gain_worst, scale_worst, kGainBoundDb);
  return good && measured == frames && std::fabs(gain_error_db) <= kGainBoundDb &&
         std::fabs(scale_worst) <= kGainBoundDb;
}

// FIRST PATH AGAINST THE DOUBLE MODEL

struct ChainRun {
  std::string name;
  int frames_per_pair;
};

// The target-1 channel with a direct path and two or three reflections at
// amplitude 6, and noise for a nominal 34 dB peak-to-noise over 64 symbols.
// The loop stays disabled, so the derotation is the coarse word throughout.
bool case_chain(uint64_t seed, const ChainRun& run) {
  constexpr double kAmplitude = 6.0;
  constexpr double kNominalPnrDb = 34.0;
  int frames = 0;
  int agreeing = 0;
  int below = 0;
  int edge = 0;
  Tally difference;
  Tally block_error;
  Tally model_error;
  bool good = true;

  for (const Pair& pair : kTargetPairs) {
    const TxFrameConfig frame = link_frame(pair.code_len, pair.delta_log2, 64);
    const int size = frame.sym_samples();
    for (int n = 0; n < run.frames_per_pair; ++n) {
      Random random(seed * 1000 + uint64_t(n) * 17 + uint64_t(pair.code_len) * 5 + uint64_t(pair.delta_log2));
      LinkSetup setup;
      const double delay = random.uniform(20.0, 300.0);
      setup.channel.paths = {ChannelPath{delay, 1.0}};
      for (ChannelPath path : draw_reflections(random)) {
        path.delay += delay;
        setup.channel.paths.push_back(path);
      }
      setup.channel.amplitude = kAmplitude;
      setup.channel.noise_sigma = noise_for_pnr(kAmplitude, 64.0 * code_weight(frame), kNominalPnrDb);
      setup.channel.phase = random.uniform(0.0, 2.0 * M_PI);
      setup.fp = link_fp_config(size);
      setup.rx_ant_dly = uint32_t(random.bits(10));
      std::string why;
      const Burst* burst = cached_burst(frame, int(random.bits(1)), why);
      if (!burst) {
        std::fprintf(stderr, "%s: %s\n", run.name.c_str(), why.c_str());
        return false;
      }
      const std::string tag = run.name + " (" + pair_name(pair) + " frame " + std::to_string(n) + ")";
      LinkReceiver rx(seed * 100 + uint64_t(n), setup, tag);
      rx.start(frame);
      const LinkOutcome outcome = rx.run(*burst);
      ++frames;
      if (!outcome.done) {
        good = rx.ts().fail("%s", outcome.why.c_str());
        continue;
      }
      if (outcome.boundary % kUnitsPerSample != 0)
        good = rx.ts().fail("T(B) 0x%010" PRIx64 " off the sample grid with DRIFT at zero", outcome.boundary);

      const FrameTiming timing = frame_timing(rx, outcome, frame, setup.settle_syms);
      edge += timing.near_edge;
      const Trits code(frame.code.begin(), frame.code.end());
      const std::vector<Complex> taps =
          double_receive_cir(quantized(rx.recorded()), timing.accumulation, code, frame.delta());
      const LinkFirstPath model = double_first_path(size, setup.fp, frame.code, frame.delta_log2, taps);

      // Peak-to-noise of the model CIR over the programmed tail
      double tail = 0;
      const int tail_taps = 1 << setup.fp.tail_log2;
      for (int d = 0; d < tail_taps; ++d) tail += std::norm(taps[size_t((setup.fp.tail_start + d) % size)]);
      const double pnr_db = 10.0 * std::log10(std::norm(taps[size_t(model.peak)]) / std::max(tail / tail_taps, 1e-9));

      const double block_fp = double(outcome.pre_fp & EU_PRE_FP_INDEX_MASK);
      double gap = block_fp - model.first_path;
      const double span = 64.0 * size;
      while (gap > span / 2) gap -= span;
      while (gap <= -span / 2) gap += span;
      const double model_ts = double(outcome.boundary) + model.first_path - span - setup.rx_ant_dly;
      const double model_ts_error = ts_error(uint64_t(std::llround(model_ts)) & kTsMask, outcome.expected) +
                               (model_ts - std::round(model_ts));

      if (pnr_db < kTargetPnrDb) {
        ++below;
      } else {
        block_error.add(outcome.error);
        model_error.add(model_ts_error);
      }
      difference.add(gap);
      const bool agrees = std::fabs(gap) <= kTenPicoUnits;
      agreeing += agrees;
      if (!agrees)
        std::fprintf(stderr, "%s: PRE_FP 0x%08x first path %.2f, model %.2f (peak %d, crossing %d), "
                     "difference %+.2f units, %d symbols, pnr %.1f dB\n",
                     tag.c_str(), outcome.pre_fp, block_fp, model.first_path, model.peak, model.crossing, gap,
                     timing.nonzero_symbols, pnr_db);
      good = rx.ts().healthy() && good;
    }
  }

  const double share = frames ? double(agreeing) / frames : 0.0;
  std::printf("%s: %d frames, first path within 10 ps of the double model on %d (%.1f%%, needs %.0f%%), "
              "RMS difference %.2f units (%.1f ps), worst %+.2f units\n",
              run.name.c_str(), frames, agreeing, 100.0 * share, 100.0 * kFpAgreement, difference.rms(),
              difference.rms() * kPicoPerUnit, difference.worst);
  std::printf("%s: RX_TS against the direct path over %d frames at %.0f dB or more (%d left out): block RMS "
              "%.1f ps mean %+.1f ps, double model RMS %.1f ps mean %+.1f ps; %d frames with detection near a "
              "frame edge\n",
              run.name.c_str(), block_error.count, kTargetPnrDb, below, block_error.rms() * kPicoPerUnit,
              block_error.mean() * kPicoPerUnit, model_error.rms() * kPicoPerUnit, model_error.mean() * kPicoPerUnit,
              edge);
  return good && frames > 0 && share >= kFpAgreement;
}

// CASE TABLE

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<Case> build_cases(bool sweep) {
  std::vector<Case> cases;
  const int gain_frames = sweep ? 24 : 6;
  for (const Pair& pair : kTargetPairs) {
    const std::string name = "gain_" + pair_name(pair);
    cases.push_back({name, [=](uint64_t seed) { return case_gain(seed, pair, gain_frames, name); }});
  }
  const ChainRun run = sweep ? ChainRun{"fp_double", 84} : ChainRun{"fp_double_short", 5};
  cases.push_back({run.name, [=](uint64_t seed) { return case_chain(seed, run); }});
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
    std::printf("%s chain.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL chain: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}
