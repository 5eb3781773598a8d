#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veu_loop_fit.h"
#include "eu_model_loop_fit.h"
#include "verilated.h"

namespace {

using i128 = __int128;
using u128 = unsigned __int128;

constexpr int kSpacing = 13;  // fewest cycles between two samples
constexpr int kSolveLimit = 700;
constexpr int kCountMax = 16383;
constexpr int64_t kResultMax = (int64_t(1) << 39) - 1;
constexpr int64_t kResultMin = -(int64_t(1) << 39);
constexpr double kResultScale = 4194304.0;  // 2^22
constexpr double kTurn = 65536.0;
constexpr double kCyclesPerSecond = 249.6e6;

struct Sample {
  int part = 0;
  uint32_t time = 0;
  int64_t phase = 0;
  uint32_t weight = 0;
  int32_t error = 0;
};

// EXACT SUMS
struct Sums {
  int64_t count = 0;
  i128 w = 0, t = 0, q = 0, p = 0, r = 0, v = 0;
};

struct Expected {
  bool valid = false;
  int64_t result = 0;
  bool clamped = false;
};

int bit_length(u128 x) {
  int n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

struct Float {
  uint64_t mant = 0;
  int exp = -256;
};

Float normalise(u128 x) {
  if (x == 0) return {};
  const int length = bit_length(x);
  Float f;
  f.mant = uint64_t(length >= 32 ? x >> (length - 32) : x << (32 - length));
  f.exp = length - 32;
  return f;
}

u128 magnitude(i128 x) { return x < 0 ? u128(-x) : u128(x); }

// The integer steps of the specification's solve, written from its text
Expected spec_solve(const Sums (&sums)[2]) {
  i128 cross[2], spread[2];
  u128 noise[2];
  bool part_in[2];
  for (int k = 0; k < 2; ++k) {
    const Sums& s = sums[k];
    cross[k] = s.w * s.r - s.t * s.p;
    spread[k] = s.w * s.q - s.t * s.t;
    noise[k] = u128(std::max<i128>(s.v, s.count)) * u128(s.w);
    part_in[k] = s.count >= 3 && spread[k] > 0;
  }
  Expected e;
  if (!part_in[0] && !part_in[1]) return e;
  e.valid = true;
  const bool both = part_in[0] && part_in[1];
  u128 factor[2] = {1, 1};
  if (both) {
    factor[0] = u128(sums[0].count) * noise[1];
    factor[1] = u128(sums[1].count) * noise[0];
  }
  uint64_t alpha[2] = {0, 0}, beta[2] = {0, 0};
  int x[2] = {0, 0}, y[2] = {0, 0};
  int sign[2] = {1, 1};
  int top_x = INT32_MIN, top_y = INT32_MIN;
  for (int k = 0; k < 2; ++k) {
    if (!part_in[k]) continue;
    const Float n = normalise(magnitude(cross[k]));
    const Float d = normalise(u128(spread[k]));
    const Float h = normalise(factor[k]);
    sign[k] = cross[k] < 0 ? -1 : 1;
    alpha[k] = n.mant * h.mant;
    beta[k] = d.mant * h.mant;
    x[k] = n.exp + h.exp;
    y[k] = d.exp + h.exp;
    top_x = std::max(top_x, x[k]);
    top_y = std::max(top_y, y[k]);
  }
  i128 a = 0;
  u128 b = 0;
  for (int k = 0; k < 2; ++k) {
    if (!part_in[k]) continue;
    const int dx = top_x - x[k];
    const int dy = top_y - y[k];
    a += i128(sign[k]) * i128(dx >= 64 ? 0 : alpha[k] >> dx);
    b += dy >= 64 ? 0 : beta[k] >> dy;
  }
  if (a == 0) return e;
  const Float fa = normalise(magnitude(a));
  const Float fb = normalise(b);
  const u128 q = (u128(fa.mant) << 32) / fb.mant;
  const int s = fa.exp + top_x - fb.exp - top_y - 10;
  u128 m;
  if (s >= 0) m = s > 40 ? (u128(1) << 41) : q << s;
  else if (-s >= 100) m = 0;
  else m = (q + (u128(1) << (-s - 1))) >> (-s);
  const i128 value = a < 0 ? -i128(m) : i128(m);
  if (value > kResultMax) {
    e.result = kResultMax;
    e.clamped = true;
  } else if (value < kResultMin) {
    e.result = kResultMin;
    e.clamped = true;
  } else {
    e.result = int64_t(value);
  }
  return e;
}

// DOUBLE REFERENCE
// Weighted least squares on times and phases centred per part, with each
// part scaled by its count over its floored weighted squared error.
struct Reference {
  bool valid = false;
  double result = 0;                // 2^-40 turn per sample
  double part_result[2] = {0, 0};  // each part's own slope
};

Reference reference_fit(const std::vector<Sample>& samples) {
  long double weight[2] = {0, 0}, time[2] = {0, 0}, phase[2] = {0, 0}, error[2] = {0, 0};
  int64_t count[2] = {0, 0};
  for (const Sample& s : samples) {
    if (s.weight == 0) continue;
    weight[s.part] += s.weight;
    time[s.part] += (long double)s.weight * s.time;
    phase[s.part] += (long double)s.weight * s.phase;
    error[s.part] += (long double)s.weight * s.error * s.error;
    ++count[s.part];
  }
  long double spread[2] = {0, 0}, cross[2] = {0, 0};
  for (const Sample& s : samples) {
    if (s.weight == 0) continue;
    const long double dt = s.time - time[s.part] / weight[s.part];
    const long double dp = s.phase - phase[s.part] / weight[s.part];
    spread[s.part] += s.weight * dt * dt;
    cross[s.part] += s.weight * dt * dp;
  }
  Reference ref;
  long double num = 0, den = 0;
  for (int k = 0; k < 2; ++k) {
    if (count[k] < 3 || spread[k] <= 0) continue;
    const long double scale = count[k] / std::max<long double>(error[k], count[k]);
    num += scale * cross[k];
    den += scale * spread[k];
    ref.part_result[k] = double(cross[k] / spread[k] * kResultScale);
  }
  ref.valid = den > 0;
  if (ref.valid) ref.result = double(num / den * kResultScale);
  return ref;
}

// BENCH
class Bench {
 public:
  Bench() : dut_(std::make_unique<Veu_loop_fit>()) {
    idle();
    dut_->rst_n = 0;
    for (int k = 0; k < 4; ++k) tick();
    dut_->rst_n = 1;
    tick();
  }

  ~Bench() { dut_->final(); }

  void idle() {
    dut_->clear = 0;
    dut_->in_valid = 0;
    dut_->solve_req = 0;
    dut_->in_part = 0;
    dut_->in_time = 0;
    dut_->in_phase = 0;
    dut_->in_weight = 0;
    dut_->in_err = 0;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    sat_pulses_ += dut_->sat;
    ++cycle_;
  }

  void clear() {
    dut_->clear = 1;
    tick();
    dut_->clear = 0;
  }

  void offer(const Sample& s) {
    dut_->in_valid = 1;
    dut_->in_part = s.part;
    dut_->in_time = s.time;
    dut_->in_phase = uint32_t(int32_t(s.phase));
    dut_->in_weight = s.weight;
    dut_->in_err = uint16_t(int16_t(s.error));
  }

  // Offers every sample at the given spacing, the solve pulse solve_gap
  // cycles after the last one (0 for the same cycle), and waits for done.
  // Returns the cycles from solve to done, or -1 when done never comes.
  int run(const std::vector<Sample>& samples, int spacing, int solve_gap) {
    for (size_t k = 0; k < samples.size(); ++k) {
      offer(samples[k]);
      if (k + 1 == samples.size() && solve_gap == 0) dut_->solve_req = 1;
      tick();
      idle();
      const int wait = k + 1 == samples.size() ? solve_gap : spacing;
      for (int c = 1; c < wait; ++c) tick();
    }
    if (samples.empty() || solve_gap > 0) {
      dut_->solve_req = 1;
      tick();
      idle();
    }
    for (int c = 1; c <= kSolveLimit + 50; ++c) {
      if (dut_->done) return c;
      tick();
    }
    return -1;
  }

  Veu_loop_fit& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  int sat_pulses() const { return sat_pulses_; }
  void reset_sat() { sat_pulses_ = 0; }

 private:
  std::unique_ptr<Veu_loop_fit> dut_;
  uint64_t cycle_ = 0;
  int sat_pulses_ = 0;
};

// STIMULUS
struct PartPlan {
  int samples = 0;
  uint32_t start = 0;       // time of the first sample
  uint32_t step = 100;      // cycles between samples, at least kSpacing
  double phase0 = 0;        // 2^-16 turn at the first sample
  double noise = 0;         // phase noise RMS, 2^-16 turn, at the reference weight
  uint32_t weight_lo = 1;   // weights drawn uniformly in [lo, hi]
  uint32_t weight_hi = 4095;
  uint32_t weight_ref = 1000;  // weight at which the noise is as given
};

// Slope in 2^-16 turn per cycle of a clock offset in ppm at a carrier in GHz
double slope_of(double ppm, double carrier_ghz) {
  return ppm * 1e-6 * carrier_ghz * 1e9 / kCyclesPerSecond * kTurn;
}

std::vector<Sample> make_part(std::mt19937_64& rng, int part, const PartPlan& plan, double slope) {
  std::vector<Sample> out;
  std::uniform_int_distribution<uint32_t> weight(plan.weight_lo, plan.weight_hi);
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int k = 0; k < plan.samples; ++k) {
    Sample s;
    s.part = part;
    s.time = plan.start + uint32_t(k) * plan.step;
    s.weight = weight(rng);
    const double sigma = s.weight ? plan.noise * std::sqrt(double(plan.weight_ref) / s.weight) : 0.0;
    const double err = sigma * gauss(rng);
    const double phase = plan.phase0 + slope * (double(s.time) - plan.start) + err;
    s.phase = int64_t(std::llround(phase));
    s.error = int32_t(std::clamp<long>(std::lround(err), -32768, 32767));
    out.push_back(s);
  }
  return out;
}

std::vector<Sample> merge(std::vector<Sample> a, const std::vector<Sample>& b) {
  a.insert(a.end(), b.begin(), b.end());
  std::stable_sort(a.begin(), a.end(), [](const Sample& x, const Sample& y) { return x.time < y.time; });
  return a;
}

// Sums as the specification takes them, with the count limit
void add_expected(Sums (&sums)[2], const Sample& s, int& drops) {
  if (s.weight == 0) return;
  Sums& p = sums[s.part];
  if (p.count == kCountMax) {
    ++drops;
    return;
  }
  const i128 w = s.weight, t = s.time, ph = s.phase, e = s.error;
  ++p.count;
  p.w += w;
  p.t += w * t;
  p.q += w * t * t;
  p.p += w * ph;
  p.r += w * t * ph;
  p.v += w * e * e;
}

// CASES
struct Outcome {
  std::vector<std::string> faults;
  double worst_error = 0;     // LSB against the double reference
  double worst_relative = 0;  // against the double result
  int solve_cycles = 0;        // longest from solve to done
};

struct Check {
  bool against_reference = true;
  double tolerance_lsb = 1.0;
  double tolerance_relative = 1.0 / 16777216.0;  // 2^-24
};

void check_set(Bench& bench, const std::vector<Sample>& samples, int spacing, int solve_gap, const Check& check,
               Outcome& out, const std::string& label) {
  for (const Sample& s : samples) {
    if (s.phase < INT32_MIN || s.phase > INT32_MAX || s.time >= (1u << 21) || s.weight > 4095 || s.error < -32768 ||
        s.error > 32767) {
      out.faults.push_back(label + ": stimulus outside the input widths");
      return;
    }
  }
  Sums sums[2];
  int drops = 0;
  for (const Sample& s : samples) add_expected(sums, s, drops);
  const Expected own = spec_solve(sums);

  // Expected values come from the loop model. The bench's own reading of the
  // specification's steps only checks the model.
  eu::LoopFitModel model;
  int model_drops = 0;
  for (const Sample& s : samples) {
    model.add(s.part, s.time, s.phase, s.weight, s.error);
    model_drops += model.full_drop();
  }
  model.solve();
  Expected expect;
  expect.valid = model.result_valid();
  expect.result = model.result();
  expect.clamped = model.sat();
  char line[512];
  if (own.valid != expect.valid || own.result != expect.result || own.clamped != expect.clamped ||
      model_drops != drops) {
    std::snprintf(line, sizeof line,
                  "%s: model gives %d %" PRId64 " clamp %d drops %d, the bench's reading of the steps %d %" PRId64
                  " clamp %d drops %d",
                  label.c_str(), int(expect.valid), expect.result, int(expect.clamped), model_drops, int(own.valid),
                  own.result, int(own.clamped), drops);
    out.faults.push_back(line);
  }
  bench.reset_sat();
  const int cycles = bench.run(samples, spacing, solve_gap);
  if (cycles < 0) {
    out.faults.push_back(label + ": no done within " + std::to_string(kSolveLimit) + " cycles");
    return;
  }
  out.solve_cycles = std::max(out.solve_cycles, cycles);
  const Veu_loop_fit& dut = bench.dut();
  const int64_t got = int64_t(uint64_t(dut.result) << 24) >> 24;
  if (bool(dut.result_valid) != expect.valid || got != expect.result) {
    std::snprintf(line, sizeof line, "%s: result_valid %d result %" PRId64 ", expected %d %" PRId64, label.c_str(),
                  int(dut.result_valid), got, int(expect.valid), expect.result);
    out.faults.push_back(line);
  }
  const int sat_expected = drops + (expect.clamped ? 1 : 0);
  if (bench.sat_pulses() != sat_expected) {
    std::snprintf(line, sizeof line, "%s: %d sat pulses, expected %d", label.c_str(), bench.sat_pulses(),
                  sat_expected);
    out.faults.push_back(line);
  }
  if (!check.against_reference || !expect.valid || expect.clamped || drops) return;
  const Reference ref = reference_fit(samples);
  if (!ref.valid) {
    out.faults.push_back(label + ": the double reference has no fit");
    return;
  }
  const double scale = std::max({std::fabs(ref.result), std::fabs(ref.part_result[0]), std::fabs(ref.part_result[1])});
  const double error = std::fabs(double(got) - ref.result);
  const double limit = check.tolerance_lsb + check.tolerance_relative * scale;
  out.worst_error = std::max(out.worst_error, error);
  if (std::fabs(ref.result) > 1e6) out.worst_relative = std::max(out.worst_relative, error / std::fabs(ref.result));
  if (error > limit) {
    std::snprintf(line, sizeof line, "%s: result %" PRId64 " against double %.3f, error %.3f LSB over %.3f",
                  label.c_str(), got, ref.result, error, limit);
    out.faults.push_back(line);
  }
}

struct Case {
  std::string name;
  std::function<void(Bench&, std::mt19937_64&, Outcome&)> body;
};

PartPlan preamble_plan(int symbols, uint32_t symbol_cycles, double noise) {
  PartPlan p;
  p.samples = symbols;
  p.start = 40;
  p.step = symbol_cycles;
  p.noise = noise;
  p.weight_lo = 800;
  p.weight_hi = 1200;
  return p;
}

PartPlan sts_plan(int blocks, uint32_t start, double noise) {
  PartPlan p;
  p.samples = blocks;
  p.start = start;
  p.step = 32;
  p.noise = noise;
  p.weight_lo = 200;
  p.weight_hi = 4095;
  return p;
}

std::vector<Case> build_cases() {
  std::vector<Case> cases;

  cases.push_back({"single_part", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 40; ++trial) {
      std::uniform_real_distribution<double> ppm(-40.0, 40.0);
      const double slope = slope_of(ppm(rng), 8.0);
      const int part = trial % 2;
      PartPlan plan = part ? sts_plan(200, 5000, 300.0) : preamble_plan(64, 127, 600.0);
      const auto samples = make_part(rng, part, plan, slope);
      b.clear();
      check_set(b, samples, kSpacing, 1 + trial % 20, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  // A phase step between the preamble's reference and the STS reference
  // must not move the slope when each part has its own intercept.
  cases.push_back({"two_parts_step", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 30; ++trial) {
      std::uniform_real_distribution<double> ppm(-40.0, 40.0);
      const double offset = ppm(rng);
      const double slope = slope_of(offset, 6.5);
      PartPlan pre = preamble_plan(64, 31, trial < 10 ? 0.0 : 900.0);
      PartPlan sts = sts_plan(128, 40 + 64 * 31 + 500, trial < 10 ? 0.0 : 400.0);
      sts.phase0 = slope * (double(sts.start) - pre.start) + 0.37 * kTurn;  // step of 0.37 turn
      const auto samples = merge(make_part(rng, 0, pre, slope), make_part(rng, 1, sts, slope));
      b.clear();
      check_set(b, samples, kSpacing, 5, Check{}, out, "trial " + std::to_string(trial));
      if (trial < 10) {
        // Without noise the slope stays within the phase quantisation of the truth
        const double truth = slope * kResultScale;
        const int64_t got = int64_t(uint64_t(b.dut().result) << 24) >> 24;
        if (std::fabs(double(got) - truth) > 2e-4 * std::fabs(truth) + 2000.0) {
          char line[256];
          std::snprintf(line, sizeof line, "trial %d: step biases the slope, %" PRId64 " against %.1f", trial, got,
                        truth);
          out.faults.push_back(line);
        }
      }
    }
  }});

  cases.push_back({"weights_100x", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 20; ++trial) {
      const double slope = slope_of(trial % 2 ? 23.0 : -31.0, 3.5);
      PartPlan pre = preamble_plan(100, 127, 500.0);
      pre.weight_lo = 3000;
      pre.weight_hi = 4095;
      pre.weight_ref = 3500;
      PartPlan sts = sts_plan(300, 40 + 100 * 127 + 1000, 500.0);
      sts.weight_lo = 30;
      sts.weight_hi = 41;
      sts.weight_ref = 35;
      sts.phase0 = slope * (double(sts.start) - pre.start) - 0.2 * kTurn;
      const auto samples = merge(make_part(rng, 0, pre, slope), make_part(rng, 1, sts, slope));
      b.clear();
      check_set(b, samples, kSpacing, 13, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  // The longest legal frame at the largest weight, phases near the ends of
  // their 32 bits and times up to the end of fit_time_t
  cases.push_back({"long_frame_limits", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 2; ++trial) {
      const double slope = slope_of(trial ? 40.0 : -40.0, 8.0);
      PartPlan pre = preamble_plan(4160, 256, 300.0);
      pre.start = 0;
      pre.weight_lo = pre.weight_hi = 4095;
      pre.phase0 = trial ? -2147000000.0 : 2147000000.0;
      PartPlan sts = sts_plan(8192, 0, 300.0);
      sts.step = 90;
      sts.start = (1u << 21) - 1 - 8191 * sts.step;
      sts.weight_lo = sts.weight_hi = 4095;
      sts.phase0 = pre.phase0 + slope * (double(sts.start) - pre.start);
      auto samples = merge(make_part(rng, 0, pre, slope), make_part(rng, 1, sts, slope));
      b.clear();
      check_set(b, samples, kSpacing, 0, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  cases.push_back({"count_limit", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    PartPlan pre = preamble_plan(kCountMax + 5, kSpacing, 100.0);
    const auto samples = make_part(rng, 0, pre, slope_of(12.0, 8.0));
    b.clear();
    check_set(b, samples, kSpacing, 3, Check{}, out, "count");
  }});

  cases.push_back({"result_clamp", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int sign = -1; sign <= 1; sign += 2) {
      PartPlan pre = preamble_plan(8, 20, 0.0);
      const auto samples = make_part(rng, 0, pre, sign * 200000.0);
      b.clear();
      check_set(b, samples, kSpacing, 2, Check{}, out, sign < 0 ? "negative" : "positive");
    }
  }});

  cases.push_back({"clear_during_solve", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 20; ++trial) {
      PartPlan pre = preamble_plan(20, 50, 200.0);
      const auto samples = make_part(rng, 0, pre, slope_of(5.0, 4.0));
      b.clear();
      for (const Sample& s : samples) {
        b.offer(s);
        b.tick();
        b.idle();
        for (int c = 1; c < 20; ++c) b.tick();
      }
      b.dut().solve_req = 1;
      b.tick();
      b.idle();
      std::uniform_int_distribution<int> when(1, 400);
      const int at = when(rng);
      for (int c = 1; c < at && !b.dut().done; ++c) b.tick();
      b.dut().clear = 1;
      b.tick();
      b.idle();
      for (int c = 0; c < 800; ++c) {
        if (b.dut().busy || b.dut().done || b.dut().result_valid || b.dut().result) {
          out.faults.push_back("trial " + std::to_string(trial) + ": busy, done or a result after the clear");
          break;
        }
        b.tick();
      }
      check_set(b, samples, kSpacing, 4, Check{}, out, "after clear " + std::to_string(trial));
    }
  }});

  cases.push_back({"no_contribution", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    PartPlan two = preamble_plan(2, 50, 100.0);
    b.clear();
    check_set(b, make_part(rng, 0, two, 10.0), kSpacing, 1, Check{}, out, "two samples");
    std::vector<Sample> same(5);
    for (auto& s : same) s = Sample{1, 777, 1234, 100, 3};
    b.clear();
    check_set(b, same, kSpacing, 1, Check{}, out, "one time");
    b.clear();
    check_set(b, {}, kSpacing, 1, Check{}, out, "empty");
    std::vector<Sample> light = make_part(rng, 0, preamble_plan(10, 50, 100.0), 3.0);
    for (auto& s : light) s.weight = 0;
    b.clear();
    check_set(b, light, kSpacing, 1, Check{}, out, "weight zero");
  }});

  cases.push_back({"flat_phase", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    PartPlan pre = preamble_plan(30, 50, 0.0);
    pre.phase0 = -123456.0;
    b.clear();
    check_set(b, make_part(rng, 0, pre, 0.0), kSpacing, 1, Check{}, out, "flat");
  }});

  // A flat part gives N_k = 0 and the lowest exponent beside a sloped part
  cases.push_back({"one_flat_part", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 4; ++trial) {
      PartPlan pre = preamble_plan(40, 60, 0.0);
      PartPlan sts = sts_plan(60, 40 + 40 * 60 + 300, trial < 2 ? 0.0 : 200.0);
      const double slope = slope_of(trial % 2 ? 9.0 : -9.0, 6.0);
      const bool flat_first = trial < 2;
      const auto samples = merge(make_part(rng, 0, pre, flat_first ? 0.0 : slope),
                                 make_part(rng, 1, sts, flat_first ? slope : 0.0));
      b.clear();
      check_set(b, samples, kSpacing, 2, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  // Parts with opposite slopes whose terms cancel in the numerator
  cases.push_back({"cancelling_parts", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 20; ++trial) {
      PartPlan pre = preamble_plan(50, 100, 0.0);
      PartPlan sts = sts_plan(50, 40 + 50 * 100 + 100, 0.0);
      sts.step = 100;
      sts.weight_lo = sts.weight_hi = 1000;
      pre.weight_lo = pre.weight_hi = 1000;
      const double slope = slope_of(40.0, 8.0) * (1.0 + 1e-3 * trial);
      auto a = make_part(rng, 0, pre, slope);
      auto c = make_part(rng, 1, sts, -slope_of(40.0, 8.0));
      const auto samples = merge(a, c);
      b.clear();
      check_set(b, samples, kSpacing, 1, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  cases.push_back({"solve_timing", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int gap = 0; gap <= 14; ++gap) {
      PartPlan pre = preamble_plan(12, 40, 300.0);
      b.clear();
      check_set(b, make_part(rng, 0, pre, slope_of(-7.0, 5.0)), kSpacing, gap, Check{}, out,
                "gap " + std::to_string(gap));
    }
  }});

  cases.push_back({"random", [](Bench& b, std::mt19937_64& rng, Outcome& out) {
    for (int trial = 0; trial < 300; ++trial) {
      std::uniform_int_distribution<int> pick(0, 9);
      std::uniform_real_distribution<double> unit(0.0, 1.0);
      PartPlan pre;
      pre.samples = pick(rng) < 2 ? pick(rng) : 3 + int(unit(rng) * 300);
      pre.start = uint32_t(unit(rng) * 1000);
      pre.step = kSpacing + uint32_t(unit(rng) * 400);
      pre.noise = unit(rng) * 3000;
      pre.weight_lo = pick(rng) < 2 ? 0 : 1 + uint32_t(unit(rng) * 2000);
      pre.weight_hi = pre.weight_lo + uint32_t(unit(rng) * (4095 - pre.weight_lo));
      pre.weight_ref = std::max<uint32_t>(1, (pre.weight_lo + pre.weight_hi) / 2);
      pre.phase0 = (unit(rng) - 0.5) * 4e9;
      PartPlan sts;
      sts.samples = pick(rng) < 3 ? pick(rng) : 3 + int(unit(rng) * 600);
      sts.start = pre.start + uint32_t(pre.samples) * pre.step + uint32_t(unit(rng) * 70000);
      sts.step = kSpacing + uint32_t(unit(rng) * 200);
      sts.noise = unit(rng) * 3000;
      sts.weight_lo = uint32_t(unit(rng) * 4095);
      sts.weight_hi = sts.weight_lo + uint32_t(unit(rng) * (4095 - sts.weight_lo));
      sts.weight_ref = std::max<uint32_t>(1, (sts.weight_lo + sts.weight_hi) / 2);
      const double slope = slope_of((unit(rng) - 0.5) * 100.0, 3.5 + 4.5 * unit(rng));
      sts.phase0 = pre.phase0 + slope * (double(sts.start) - pre.start) + (unit(rng) - 0.5) * kTurn;
      auto samples = merge(make_part(rng, 0, pre, slope), make_part(rng, 1, sts, slope));
      bool fits = true;
      for (const Sample& s : samples) {
        fits &= s.phase >= INT32_MIN && s.phase <= INT32_MAX && s.time < (1u << 21);
      }
      if (!fits) continue;
      b.clear();
      check_set(b, samples, kSpacing + pick(rng), pick(rng) * 2, Check{}, out, "trial " + std::to_string(trial));
    }
  }});

  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--case") && k + 1 < argc) only = argv[++k];
    else if (argv[k][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[k]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);
  Bench bench;
  int failures = 0;
  int ran = 0;
  for (const Case& c : build_cases()) {
    if (!only.empty() && c.name != only) continue;
    ++ran;
    std::mt19937_64 rng(seed * 1000003u + std::hash<std::string>{}(c.name));
    Outcome out;
    c.body(bench, rng, out);
    std::printf("%s loop_fit.%s seed=%" PRIu64 " worst=%.3f LSB relative=%.3g solve=%d cycles\n",
                out.faults.empty() ? "PASS" : "FAIL", c.name.c_str(), seed, out.worst_error, out.worst_relative,
                out.solve_cycles);
    for (size_t k = 0; k < out.faults.size() && k < 8; ++k) std::printf("    %s\n", out.faults[k].c_str());
    failures += !out.faults.empty();
    std::fflush(stdout);
  }
  if (ran == 0) {
    std::printf("FAIL loop_fit: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}
