#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "chain_link.h"

using namespace eu;

namespace {

constexpr double kOffsetBoundPpm = 0.2;
constexpr double kOffsetUnit = double(1u << EU_CLOCK_OFFSET_FRAC_BITS);  // CLOCK_OFFSET LSB per ppm
constexpr double kTargetPs = 60.0;
constexpr double kTargetPnrDb = 25.0;
constexpr double kAmplitude = 6.0;
constexpr double kNominalPnrDb = 34.0;
constexpr int kPreambleSyms = 64;
constexpr int kLongPreambleSyms = 4096;

// A single path with little noise must meet the 60 ps target on its own, so
// 4 units (62.6 ps) bounds the RX timestamp of a drift case.
constexpr double kDriftTsBoundUnits = 4.0;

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
};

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
  setup.sfd_timeout = uint32_t(draw.pre_syms + 32);
  setup.record = false;
  setup.loop = LoopSetup{true, true, draw.carrier_hz};
  return setup;
}

struct OffsetResult {
  bool done = false;
  bool read = false;  // CLOCK_OFFSET read with LOOP_STATUS VALID set
  double offset_ppm = 0;
  double ts_error = 0;  // units
  double pnr_db = 0;
  double peak_power = 0;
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
  LinkReceiver rx(seed, setup, name);
  rx.start(frame);
  const LinkOutcome outcome = rx.run(*burst);
  result.done = outcome.done;
  result.ts_error = outcome.error;
  if (!outcome.done) {
    result.why = outcome.why;
    return result;
  }
  double noise = 0;
  rx.peak_and_noise(outcome.pre_fp, result.peak_power, noise);
  result.pnr_db = 10.0 * std::log10(std::max(result.peak_power, 1.0) / noise);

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
  const double error = result.offset_ppm - draw.ppm;
  const bool good = std::fabs(error) <= kOffsetBoundPpm;
  if (tally) tally->add(error);
  if (within) *within += good;
  std::fprintf(stderr, "%s: %+.3f ppm at %.2f GHz (%s), CLOCK_OFFSET %+.4f ppm, error %+.4f ppm, RX_TS error %+.2f units%s\n",
               name.c_str(), draw.ppm, draw.carrier_hz / 1e9, pair_name(draw.pair).c_str(), result.offset_ppm, error,
               result.ts_error, good ? "" : ", outside 0.2 ppm");
  return good;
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
  int within = 0;
  int failed = 0;
  for (size_t n = 0; n < draws.size(); ++n) {
    Tally single;
    failed += !check_offset(run_frame(seed * 1000 + n, draws[n], name), draws[n], name, &single, &within);
    if (single.count == 0) continue;
    tally.add(single.sum);
    by_pair[pair_name(draws[n].pair)].add(single.sum);
  }
  for (const auto& [pair, errors] : by_pair)
    std::printf("%s: (%s) %d frames, worst error %+.4f ppm, RMS %.4f ppm\n", name.c_str(), pair.c_str(), errors.count,
                errors.worst, errors.rms());
  std::printf("%s: %zu frames, %d within 0.2 ppm, %d measured, worst error %+.4f ppm, RMS %.4f ppm, "
              "mean %+.4f ppm\n",
              name.c_str(), draws.size(), within, tally.count, tally.worst, tally.rms(), tally.mean());
  return failed == 0 && tally.count == int(draws.size());
}

// DRIFT

// A 4,096-symbol preamble at 40 ppm drifts by about 83 samples. The same
// frame without an offset gives the peak power that the CIR must keep.
bool case_drift(uint64_t seed, const Pair& pair, double ppm, const std::string& name) {
  Draw draw{pair, ppm, 6.5e9, kLongPreambleSyms, false};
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

// TARGET 1 WITH OFFSETS

// The target-1 channel with an oscillator error up to 40 ppm either way and
// a carrier from 3.5 to 8 GHz drawn for every frame. Every frame must give a
// timestamp, and the RMS over the frames at 25 dB or more must meet 60 ps.
bool case_target1(uint64_t seed, int frames_per_pair, int min_frames, const std::string& name) {
  Tally total;
  int below = 0;
  bool good = true;
  for (const Pair& pair : kTargetPairs) {
    Tally tally;
    for (int n = 0; n < frames_per_pair; ++n) {
      Random random(seed * 3001 + uint64_t(n) * 19 + uint64_t(pair.code_len) * 3 + uint64_t(pair.delta_log2));
      Draw draw{pair};
      draw.ppm = random.uniform(-40.0, 40.0);
      draw.carrier_hz = random.uniform(3.5e9, 8.0e9);
      const OffsetResult result = run_frame(seed * 100000 + uint64_t(n) * 7 + uint64_t(pair.code_len), draw, name);
      if (!result.done) {
        std::fprintf(stderr, "%s: (%s) %+.2f ppm at %.2f GHz: %s\n", name.c_str(), pair_name(pair).c_str(), draw.ppm,
                     draw.carrier_hz / 1e9, result.why.c_str());
        good = false;
        continue;
      }
      if (result.pnr_db < kTargetPnrDb) {
        ++below;
        continue;
      }
      if (std::fabs(result.ts_error) > double(kUnitsPerSample))
        std::fprintf(stderr, "%s: (%s) frame %d, %+.3f ppm at %.2f GHz, RX_TS error %+.2f units, pnr %.1f dB\n",
                     name.c_str(), pair_name(pair).c_str(), n, draw.ppm, draw.carrier_hz / 1e9, result.ts_error,
                     result.pnr_db);
      tally.add(result.ts_error);
      total.add(result.ts_error);
    }
    std::fprintf(stderr, "%s: (%s) %d frames, mean %+.2f units, RMS %.2f units (%.1f ps)\n", name.c_str(),
                 pair_name(pair).c_str(), tally.count, tally.mean(), tally.rms(), tally.rms() * kPicoPerUnit);
  }
  std::printf("%s: %d of %d frames (%d under 25 dB left out), mean %+.1f ps, RMS %.1f ps, worst %+.1f ps, "
              "target %.0f ps\n",
              name.c_str(), total.count, frames_per_pair * int(kTargetPairs.size()), below,
              total.mean() * kPicoPerUnit, total.rms() * kPicoPerUnit, total.worst * kPicoPerUnit, kTargetPs);
  return good && total.count >= min_frames && total.rms() * kPicoPerUnit <= kTargetPs;
}

// CASE TABLE

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

enum class Mode { Short, Sweep, Target1 };

std::vector<Case> build_cases(Mode mode) {
  std::vector<Case> cases;
  if (mode == Mode::Target1) {
    cases.push_back({"target1_offset", [](uint64_t seed) { return case_target1(seed, 84, 500, "target1_offset"); }});
    return cases;
  }
  if (mode == Mode::Sweep) {
    cases.push_back({"offset_sweep", [](uint64_t seed) { return case_offset_sweep(seed, 64, "offset_sweep"); }});
    for (const Pair& pair : {Pair{31, 2}, Pair{63, 2}, Pair{127, 2}})
      for (double ppm : {40.0, -40.0}) {
        const std::string name = "drift_" + ppm_name(ppm) + "_" + pair_name(pair);
        cases.push_back({name, [=](uint64_t seed) { return case_drift(seed, pair, ppm, name); }});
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
  cases.push_back({"drift_p40_127_4", [](uint64_t seed) { return case_drift(seed, Pair{127, 2}, 40.0, "drift_p40_127_4"); }});
  cases.push_back({"target1_offset_short", [](uint64_t seed) { return case_target1(seed, 2, 1, "target1_offset_short"); }});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  Mode mode = Mode::Short;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (!std::strcmp(argv[n], "--sweep")) mode = Mode::Sweep;
    else if (!std::strcmp(argv[n], "--target1")) mode = Mode::Target1;
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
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
