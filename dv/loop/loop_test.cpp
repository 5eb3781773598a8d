#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veu_loop_tb.h"
#include "eu_model_loop.h"
#include "verilated.h"

using namespace eu;

namespace {

// REGISTERS
constexpr int kLoopCfg = 0x00;
constexpr int kLoopGain0 = 0x04;
constexpr int kLoopGainSts = 0x10;
constexpr int kLoopStep = 0x14;
constexpr int kLoopRecip = 0x18;
constexpr int kLoopGainSts1 = 0x1C;
constexpr int kLoopGainSts2 = 0x30;
constexpr int kLoopStsStep = 0x34;
constexpr int kClockOffset = 0x20;
constexpr int kLoopFreq = 0x24;
constexpr int kLoopStatus = 0x28;

constexpr int kRxIdle = 0;
constexpr int kRxPreamble = 2;
constexpr int kRxSfd = 3;
constexpr int kRxSts = 4;

constexpr double kSampleHz = 998.4e6;
constexpr double kTurn = 16777216.0;  // 2^24
constexpr uint64_t kWatchdogCycles = 4000000;
constexpr double kSoftNoise = 0.05;  // per rail against the amplitude, 23 dB
constexpr double kWeakTapNoise = 0.35;  // per rail, 9 dB

int64_t sext(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  const uint64_t mask = (bits == 64) ? ~uint64_t(0) : (uint64_t(1) << bits) - 1;
  return int64_t(((value & mask) ^ sign)) - int64_t(sign);
}

uint32_t cfg_word(const LoopConfig& c) {
  return uint32_t(c.enable) | uint32_t(c.drift_track) << 1 | uint32_t(c.sts_enable) << 2 |
         uint32_t(c.gain_auto) << 3 | uint32_t(c.sts_coherence) << 8;
}

// Gain set of a gain register, -1 for any other offset
int gain_set(int offset) {
  if (offset >= kLoopGain0 && offset <= kLoopGainSts) return (offset - kLoopGain0) / 4;
  if (offset == kLoopGainSts1) return 4;
  if (offset == kLoopGainSts2) return 5;
  return -1;
}

int gain_offset(int set) { return set < 4 ? kLoopGain0 + 4 * set : set == 4 ? kLoopGainSts1 : kLoopGainSts2; }

uint32_t recip_for(double carrier_hz) {
  return uint32_t(std::llround(kSampleHz * 1e6 / (256.0 * carrier_hz) * 2097152.0));
}

// NCO word of a carrier offset, the sign the coarse load uses: a fast remote
// oscillator makes the received phase advance.
double nco_units(double ppm, double carrier_hz) { return ppm * 1e-6 * carrier_hz / kSampleHz * kTurn; }

class Bench {
 public:
  explicit Bench(uint64_t seed, const std::string& name) : name_(name), model_(LoopConfig{}), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7FFFFFFF));
    // A failed assertion fails this case and leaves the later cases to run.
    ctx_->fatalOnError(false);
    dut_ = std::make_unique<Veu_loop_tb>(ctx_.get());
    reset();
  }
  ~Bench() { dut_->final(); }

  LoopInputs in;
  LoopModel& model() { return model_; }
  Veu_loop_tb& dut() { return *dut_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  bool good() const { return errors_ == 0 && !expired_ && !ctx_->gotError(); }

  void fail(const std::string& what) {
    if (errors_++ < 8) std::fprintf(stderr, "%s: cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, what.c_str());
  }

  void reset() {
    dut_->rst_n = 0;
    for (int n = 0; n < 3; ++n) clock_raw();
    dut_->rst_n = 1;
    LoopConfig config;
    config.drift = model_.config().drift;
    model_ = LoopModel(config);
    drift_reg_ = config.drift;
  }

  void set_drift_reg(int32_t drift) {
    drift_reg_ = drift;
    model_.config().drift = drift;
  }

  // One cycle with the inputs in `in`, compared with the model before the edge
  void tick() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    in.fit_done = dut_->fit_done;
    compare();
    const bool dropped = dut_->dropped;
    dut_->clk = 1;
    dut_->eval();
    model_.step(in);
    if (dropped != model_.sample_dropped()) fail("dropped sample flag differs from the model");
    if (dropped) ++drops_;
    if (dut_->loop_sat) ++sat_pulses_;
    ++cycle_;
    if (cycle_ > kWatchdogCycles && !expired_) {
      expired_ = true;
      std::fprintf(stderr, "%s: watchdog passed %llu cycles\n", name_.c_str(), (unsigned long long)kWatchdogCycles);
    }
    in.restart = in.coarse_load = in.detect = in.dec_valid = in.sts_valid = in.fit_done = false;
    bus_sel_ = false;
  }

  void run(int cycles) {
    for (int n = 0; n < cycles; ++n) tick();
  }

  // Register access in one cycle, the answer taken in the completing cycle
  bool access(bool write, int offset, uint32_t wdata, uint32_t* rdata, uint8_t strb = 0xF, bool locked = false) {
    bus_sel_ = true;
    bus_write_ = write;
    bus_offset_ = offset;
    bus_wdata_ = wdata;
    bus_strb_ = strb;
    bus_locked_ = locked;
    drive();
    dut_->clk = 0;
    dut_->eval();
    const bool err = dut_->bus_err;
    if (!dut_->bus_ready) fail("bus not ready in the access cycle");
    if (rdata) *rdata = dut_->bus_rdata;
    tick();
    if (write && !err) apply_write(offset, wdata, strb);
    return err;
  }

  bool write(int offset, uint32_t value) { return access(true, offset, value, nullptr); }
  uint32_t read(int offset) {
    uint32_t value = 0;
    if (access(false, offset, 0, &value)) fail("read error at offset " + std::to_string(offset));
    return value;
  }

  void configure(const LoopConfig& c) {
    model_.config().sym_samples = c.sym_samples;
    model_.config().spacing8 = c.spacing8;
    model_.config().settle_syms = c.settle_syms;
    write(kLoopCfg, cfg_word(c));
    for (int set = 0; set < 6; ++set) write(gain_offset(set), uint32_t(c.kp[size_t(set)]) | uint32_t(c.ki[size_t(set)]) << 8);
    write(kLoopStep, uint32_t(c.step1) | uint32_t(c.step2) << 16);
    write(kLoopStsStep, uint32_t(c.sts_step1) | uint32_t(c.sts_step2) << 16);
    write(kLoopRecip, c.recip);
  }

  // Acquisition events
  void restart() {
    in.restart = true;
    tick();
  }
  void detect() {
    in.detect = true;
    in.state = kRxPreamble;
    tick();
  }
  void coarse(int32_t word) {
    in.coarse_load = true;
    in.coarse_freq = word;
    tick();
  }

  // A decision with its soft value, then the rest of the symbol
  void symbol(int sym, int32_t re, int32_t im, int dec, int cycles) {
    in.soft_re = re;
    in.soft_im = im;
    in.dec_valid = true;
    in.dec_sym = sym;
    in.dec = dec;
    tick();
    run(cycles - 1);
  }

  // Ends the frame and waits for its result, at most 733 cycles after the
  // end and then four more
  void end_frame() {
    in.state = kRxSfd;
    tick();
    in.state = kRxIdle;
    const int limit = LoopModel::kSolveDelay + LoopFitModel::kSolveCyclesMax + LoopModel::kCopyDelay + 2;
    for (int n = 0; n < limit && !model_.result_copied(); ++n) tick();
    run(4);
    if (model_.fit_protocol_errors() > fit_errors_) {
      fit_errors_ = model_.fit_protocol_errors();
      fail("the fit's done came in another cycle than 383 cycles after its solve");
    }
  }

  int drops() const { return drops_; }
  int sat_pulses() const { return sat_pulses_; }

 private:
  void clock_raw() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }

  void drive() {
    dut_->restart = in.restart;
    dut_->coarse_load = in.coarse_load;
    dut_->coarse_freq = uint32_t(in.coarse_freq) & 0xFFFFFF;
    dut_->soft_re = uint32_t(in.soft_re) & 0xFFFFFF;
    dut_->soft_im = uint32_t(in.soft_im) & 0xFFFFFF;
    dut_->detect = in.detect;
    dut_->state = in.state;
    dut_->dec_valid = in.dec_valid;
    dut_->dec_sym = in.dec_sym & 0x3FFF;
    dut_->dec = in.dec < 0 ? 3 : in.dec > 0 ? 1 : 0;
    dut_->sts_active = in.sts_active;
    dut_->sts_valid = in.sts_valid;
    dut_->sts_re = uint32_t(in.sts_re) & 0xFFFFFF;
    dut_->sts_im = uint32_t(in.sts_im) & 0xFFFFFF;
    dut_->bus_sel = bus_sel_;
    dut_->bus_write = bus_write_;
    dut_->bus_offset = bus_offset_;
    dut_->bus_wdata = bus_wdata_;
    dut_->bus_strb = bus_strb_;
    dut_->bus_locked = bus_locked_;
    dut_->drift_reg = uint32_t(drift_reg_) & 0xFFFFFF;
    dut_->amplitude = uint32_t(in.amplitude) & 0xFFFFFF;
    dut_->frozen = in.frozen;
    dut_->sym_samples = uint32_t(model_.config().sym_samples);
    dut_->spacing8 = model_.config().spacing8;
  }

  void compare() {
    const int64_t fine = sext(dut_->fine_freq, 24);
    const int64_t step = sext(dut_->phase_step, 24);
    const int64_t drift = sext(dut_->drift, 24);
    const int64_t integrator = sext(dut_->integrator, 40);
    const int64_t offset = sext(dut_->clock_offset, 32);
    char text[256];
    auto check = [&](const char* what, int64_t got, int64_t want) {
      if (got == want) return;
      std::snprintf(text, sizeof text, "%s is %lld, the model gives %lld", what, (long long)got, (long long)want);
      fail(text);
    };
    check("fine_freq", fine, model_.fine_freq());
    check("phase_step", step, model_.phase_step());
    check("drift", drift, model_.drift());
    check("integrator", integrator, model_.integrator());
    check("clock offset", offset, model_.clock_offset());

    check("loop_sat", dut_->loop_sat, model_.loop_sat());
    check("status", dut_->status, model_.status());
    if (bus_sel_ && !bus_write_ && bus_offset_ == kClockOffset) check("CLOCK_OFFSET", sext(dut_->bus_rdata, 32), model_.offset_result());
    if (bus_sel_ && !bus_write_ && bus_offset_ == kLoopFreq) check("LOOP_FREQ", sext(dut_->bus_rdata, 32), model_.freq_result());
  }

  void apply_write(int offset, uint32_t value, uint8_t strb) {
    uint32_t mask = 0;
    for (int b = 0; b < 4; ++b)
      if (strb >> b & 1) mask |= 0xFFu << (8 * b);
    LoopConfig& c = model_.config();
    uint32_t old = 0;
    if (offset == kLoopCfg) old = cfg_word(c);
    else if (gain_set(offset) >= 0) {
      const size_t set = size_t(gain_set(offset));
      old = uint32_t(c.kp[set]) | uint32_t(c.ki[set]) << 8;
    } else if (offset == kLoopStep) old = uint32_t(c.step1) | uint32_t(c.step2) << 16;
    else if (offset == kLoopStsStep) old = uint32_t(c.sts_step1) | uint32_t(c.sts_step2) << 16;
    else if (offset == kLoopRecip) old = c.recip;
    const uint32_t word = (old & ~mask) | (value & mask);
    if (offset == kLoopCfg) {
      c.enable = word & 1;
      c.drift_track = word >> 1 & 1;
      c.sts_enable = word >> 2 & 1;
      c.gain_auto = word >> 3 & 1;
      c.sts_coherence = int(word >> 8 & 0xFF);
    } else if (gain_set(offset) >= 0) {
      const size_t set = size_t(gain_set(offset));
      c.kp[set] = int(word & 0x3F);
      c.ki[set] = int(word >> 8 & 0x3F);
    } else if (offset == kLoopStep) {
      c.step1 = int(word & 0x3FFF);
      c.step2 = int(word >> 16 & 0x3FFF);
    } else if (offset == kLoopStsStep) {
      c.sts_step1 = int(word & 0x3FFF);
      c.sts_step2 = int(word >> 16 & 0x3FFF);
    } else if (offset == kLoopRecip) {
      c.recip = word;
    }
  }

  std::string name_;
  LoopModel model_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Veu_loop_tb> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool expired_ = false;
  int drops_ = 0;
  int sat_pulses_ = 0;
  int fit_errors_ = 0;
  int32_t drift_reg_ = 0;
  bool bus_sel_ = false;
  bool bus_write_ = false;
  int bus_offset_ = 0;
  uint32_t bus_wdata_ = 0;
  uint8_t bus_strb_ = 0xF;
  bool bus_locked_ = false;
};

bool report(const std::string& name, bool pass) {
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass;
}

// CLOSED LOOP
// The plant turns the soft value by the residual carrier phase. The
// derotator runs four raw samples a cycle and takes the phase steps.
struct Plant {
  double freq = 0;  // true offset, NCO units
  double phase = 0;  // turns
  double amplitude = 1 << 20;
  double noise = 0;  // per rail, in units of the amplitude
  // With freeze set the soft values after symbol 8 are against the frozen
  // estimate, and each shows the phase of the stream its lag before.
  bool freeze = false;
  int lag = 0;
  std::vector<double> history;

  void advance(const Bench& bench, Veu_loop_tb& dut) {
    (void)bench;
    history.push_back(phase);
    phase += 4.0 * (freq - double(sext(dut.fine_freq, 24))) / kTurn;
    phase -= double(sext(dut.phase_step, 24)) / kTurn;
    phase -= std::floor(phase + 0.5);
  }
  double lagged(int cycles) const {
    return cycles <= 0 || history.size() < size_t(cycles) ? phase : history[history.size() - size_t(cycles)];
  }
};

struct ClosedRun {
  std::vector<double> phase;  // residual phase at each symbol, turns
  std::vector<int64_t> fine;  // fine_freq after each symbol
};

ClosedRun run_closed(Bench& bench, Plant& plant, int first_sym, int symbols, int cycles_per_symbol,
                     std::normal_distribution<double>* gauss) {
  ClosedRun run;
  for (int sym = first_sym; sym < first_sym + symbols; ++sym) {
    std::complex<double> value = std::polar(plant.amplitude, 2 * M_PI * plant.lagged(plant.lag));
    if (plant.freeze) {
      bench.in.frozen = sym > 8;
      bench.in.amplitude = int32_t(plant.amplitude);
    }
    if (gauss && plant.noise > 0)
      value += plant.amplitude * plant.noise * std::complex<double>((*gauss)(bench.rng()), (*gauss)(bench.rng()));
    run.phase.push_back(plant.phase);
    bench.in.soft_re = int32_t(std::lround(std::clamp(value.real(), -8388607.0, 8388607.0)));
    bench.in.soft_im = int32_t(std::lround(std::clamp(value.imag(), -8388607.0, 8388607.0)));
    bench.in.dec_valid = true;
    bench.in.dec_sym = sym;
    bench.in.dec = 1;
    for (int n = 0; n < cycles_per_symbol; ++n) {
      plant.advance(bench, bench.dut());
      bench.tick();
    }
    run.fine.push_back(sext(bench.dut().fine_freq, 24));
  }
  return run;
}

LoopConfig tracking_config() {
  LoopConfig c;
  c.enable = true;
  c.drift_track = true;
  c.sts_enable = true;
  return c;
}

// Double exponential smoothing of the integrator after the updates of set 2,
// in double arithmetic
struct Smoother {
  double first = 0;
  double second = 0;
  int steps = 0;
  void add(double value) {
    if (steps++ == 0) {
      first = second = value;
      return;
    }
    first += (value - first) / 16.0;
    second += (first - second) / 16.0;
  }
  double level() const { return 2.0 * first - second; }
};

// Clock offset in 2^-16 ppm of an integrator in 2^-16 NCO unit
double offset_of(double integrator, uint32_t recip) { return integrator / 256.0 * double(recip) / 536870912.0; }

int floor_log2(int value) {
  int bits = 0;
  while (value >= 2 << bits) ++bits;
  return value < 1 ? 0 : bits;
}

// CASES

bool case_registers(uint64_t seed) {
  Bench b(seed, "registers");
  struct Field {
    int offset;
    uint32_t reset;
    uint32_t mask;
  };
  const Field fields[] = {{kLoopCfg, 0x00009A08u, 0xFF0Fu},        {kLoopGain0, 0x00000B01u, 0x3F3Fu},
                          {kLoopGain0 + 4, 0x00000E02u, 0x3F3Fu},  {kLoopGain0 + 8, 0x00001104u, 0x3F3Fu},
                          {kLoopGainSts, 0x00002803u, 0x3F3Fu},    {kLoopStep, 0x00200010u, 0x3FFF3FFFu},
                          {kLoopRecip, 0x3D090000u, 0xFFFFFFFFu},  {kLoopGainSts1, 0x00001104u, 0x3F3Fu},
                          {kLoopGainSts2, 0x00001808u, 0x3F3Fu},   {kLoopStsStep, 0x04000040u, 0x3FFF3FFFu}};
  bool good = true;
  for (const Field& field : fields)
    if (b.read(field.offset) != field.reset) {
      std::fprintf(stderr, "registers: offset 0x%02X resets to 0x%08X\n", field.offset, b.read(field.offset));
      good = false;
    }
  for (const Field& field : fields) {
    if (b.write(field.offset, 0xFFFFFFFFu)) good = false;
    if (b.read(field.offset) != field.mask) {
      std::fprintf(stderr, "registers: offset 0x%02X reads 0x%08X after all ones\n", field.offset, b.read(field.offset));
      good = false;
    }
  }
  // A locked write is refused and changes nothing.
  if (!b.access(true, kLoopRecip, 0x12345678u, nullptr, 0xF, true)) good = false;
  if (b.read(kLoopRecip) != 0xFFFFFFFFu) good = false;
  // Byte lanes
  if (b.access(true, kLoopRecip, 0x00AA0000u, nullptr, 0x4)) good = false;
  if (b.read(kLoopRecip) != 0xFFAAFFFFu) good = false;
  // Results are read only, the rest of the range is unmapped.
  for (int offset : {kClockOffset, kLoopFreq, kLoopStatus})
    if (!b.write(offset, 0)) good = false;
  uint32_t value = 0;
  for (int offset : {0x2C, 0x38, 0x3C, 0x02})
    if (!b.access(false, offset, 0, &value) || value != 0) good = false;
  if (b.access(false, kLoopStatus, 0, &value, 0xF, true)) good = false;
  return report("registers", good && b.good());
}

// A phase step with no frequency error, every stage
bool case_step_response(uint64_t seed) {
  Bench b(seed, "step_response");
  LoopConfig c = tracking_config();
  b.configure(c);
  b.restart();
  b.detect();
  const double word = 1234.0;
  b.coarse(int32_t(word));
  Plant plant;
  plant.freq = word;
  plant.phase = 0.15;
  const ClosedRun run = run_closed(b, plant, 8, 80, 127, nullptr);
  bool good = true;
  // The proportional step takes 2^-KP of the error at once.
  const double first = run.phase[1];
  // The integrator turns the phase on over the rest of the symbol.
  const double expected =
      0.15 * (1.0 - std::ldexp(1.0, -c.kp[0])) - 0.15 * std::ldexp(1.0, -c.ki[0]) * 4.0 * (127 - LoopModel::kUpdateCycles);
  if (std::fabs(first - expected) > 0.003) {
    std::fprintf(stderr, "step_response: phase %.4f after the first step, %.4f expected\n", first, expected);
    good = false;
  }
  if (std::fabs(run.phase.back()) > 0.002) {
    std::fprintf(stderr, "step_response: residual phase %.4f turn after 80 symbols\n", run.phase.back());
    good = false;
  }
  b.end_frame();
  return report("step_response", good && b.good());
}

// A frequency error left after the coarse load is a phase ramp, which the
// integrator removes.
bool case_ramp_response(uint64_t seed, double error_units, int cycles_per_symbol, const std::string& name) {
  Bench b(seed, name);
  LoopConfig c = tracking_config();
  // The reset gains suit 508-sample symbols. KI follows the symbol length.
  const int scale = int(std::lround(std::log2(508.0 / (4.0 * cycles_per_symbol))));
  for (int set = 0; set < 3; ++set) c.ki[size_t(set)] -= scale;
  b.configure(c);
  b.restart();
  b.detect();
  const double truth = 3000.0;
  b.coarse(int32_t(truth - error_units));
  Plant plant;
  plant.freq = truth;
  const ClosedRun run = run_closed(b, plant, 8, 150, cycles_per_symbol, nullptr);
  bool good = true;
  const double final_error = double(run.fine.back()) - truth;
  if (std::fabs(final_error) > 1.0) {
    std::fprintf(stderr, "%s: integrator %lld for a true %.0f\n", name.c_str(), (long long)run.fine.back(), truth);
    good = false;
  }
  if (std::fabs(run.phase.back()) > 0.002) good = false;
  std::printf("%s: error %+.0f units, after 150 symbols integrator off by %+.2f units, phase %+.4f turn\n",
              name.c_str(), error_units, final_error, run.phase.back());
  b.end_frame();
  return report(name, good && b.good());
}

// The gain stage changes on the symbol counts, seen in the proportional step.
bool case_gain_steps(uint64_t seed) {
  Bench b(seed, "gain_steps");
  LoopConfig c = tracking_config();
  c.step1 = 20;
  c.step2 = 23;
  c.kp = {1, 3, 5, 2, 2, 2};
  c.ki = {30, 30, 30, 30, 30, 30};
  b.configure(c);
  b.restart();
  b.detect();
  b.coarse(0);
  bool good = true;
  const int angle = 0x400;  // 1/64 turn
  const int32_t re = int32_t(std::lround(1e6 * std::cos(2 * M_PI * angle / 65536.0)));
  const int32_t im = int32_t(std::lround(1e6 * std::sin(2 * M_PI * angle / 65536.0)));
  for (int sym = 17; sym <= 26; ++sym) {
    b.in.soft_re = re;
    b.in.soft_im = im;
    b.in.dec_valid = true;
    b.in.dec_sym = sym;
    b.in.dec = 1;
    b.tick();
    int64_t step = 0;
    for (int n = 1; n < 40; ++n) {
      if (b.dut().phase_step != 0) step = sext(b.dut().phase_step, 24);
      b.tick();
    }
    const int stage = sym < c.step1 ? 0 : sym < c.step2 ? 1 : 2;
    const int measured = loop_cordic(re, im);
    const int64_t want = loop_round_shift(int64_t(measured) * 256, c.kp[size_t(stage)]);
    if (step != want) {
      std::fprintf(stderr, "gain_steps: symbol %d gave a step of %lld, stage %d expects %lld\n", sym, (long long)step,
                   stage, (long long)want);
      good = false;
    }
    if (((b.read(kLoopStatus) >> 4) & 7) != uint32_t(stage)) good = false;
  }
  b.end_frame();
  return report("gain_steps", good && b.good());
}

// Phase detector angle against atan2, read through the proportional step
// with KP = 0 and no frequency change
bool case_detector_accuracy(uint64_t seed) {
  Bench b(seed, "detector_accuracy");
  LoopConfig c = tracking_config();
  c.kp = {0, 0, 0, 0, 0, 0};
  c.ki = {40, 40, 40, 40, 40, 40};
  b.configure(c);
  b.restart();
  b.detect();
  b.coarse(0);
  std::uniform_real_distribution<double> turn(-0.5, 0.5);
  double worst = 0;
  double worst_small = 0;
  bool good = true;
  for (int n = 0; n < 3000; ++n) {
    const double magnitude = std::ldexp(1.0, 6 + int(b.rng()() % 17)) * (1.0 + 0.4 * turn(b.rng()));
    const double angle = turn(b.rng());
    const int32_t re = int32_t(std::lround(magnitude * std::cos(2 * M_PI * angle)));
    const int32_t im = int32_t(std::lround(magnitude * std::sin(2 * M_PI * angle)));
    const int dec = (n & 1) ? 1 : -1;
    b.in.soft_re = re;
    b.in.soft_im = im;
    b.in.dec_valid = true;
    b.in.dec_sym = 5;
    b.in.dec = dec;
    b.tick();
    int64_t step = 0;
    for (int k = 1; k < 20; ++k) {
      if (b.dut().phase_step != 0) step = sext(b.dut().phase_step, 24);
      b.tick();
    }
    double truth = std::atan2(double(im), double(re)) / (2 * M_PI) + (dec < 0 ? 0.5 : 0.0);
    double error = double(step) / 256.0 - truth * 65536.0;
    error -= 65536.0 * std::round(error / 65536.0);
    const bool large = std::max(std::abs(re), std::abs(im)) >= 1024;
    (large ? worst : worst_small) = std::max(large ? worst : worst_small, std::fabs(error));
  }
  if (worst > 8.0 || worst_small > 11.0) good = false;
  std::printf("detector_accuracy: 3000 angles, largest error %.2f LSB from 2^10 up, %.2f LSB below (2^-16 turn)\n",
              worst, worst_small);
  return report("detector_accuracy", good && b.good());
}

// STS blocks are taken only inside segments, and the first one sets the
// channel phase.
bool case_sts_hold(uint64_t seed) {
  Bench b(seed, "sts_hold");
  LoopConfig c = tracking_config();
  b.configure(c);
  b.restart();
  b.detect();
  b.coarse(500);
  b.run(50);
  b.in.state = kRxSts;
  bool good = true;
  const double channel = 0.3;
  double phase = 0;
  int64_t before = 0;
  for (int segment = 0; segment < 3; ++segment) {
    b.in.sts_active = true;
    for (int block = 0; block < 40; ++block) {
      const double turn = channel + phase + 0.002 * ((block % 5) - 2);
      b.in.sts_re = int32_t(std::lround(3e5 * std::cos(2 * M_PI * turn)));
      b.in.sts_im = int32_t(std::lround(3e5 * std::sin(2 * M_PI * turn)));
      b.in.sts_valid = true;
      b.run(32);
    }
    if (!(b.read(kLoopStatus) & 4)) good = false;
    // Gap: blocks offered with active low are ignored and the integrator holds.
    b.in.sts_active = false;
    before = int64_t(sext(b.dut().integrator, 40));
    for (int block = 0; block < 30; ++block) {
      b.in.sts_re = 1000;
      b.in.sts_im = 900000;
      b.in.sts_valid = true;
      b.run(32);
      if (int64_t(sext(b.dut().integrator, 40)) != before || b.dut().phase_step != 0) good = false;
    }
    phase += 0.01;
  }
  b.in.sts_active = false;
  b.end_frame();
  if (!(b.read(kLoopStatus) & 1)) good = false;
  return report("sts_hold", good && b.good());
}

// The first eight STS blocks form the channel phase, which is held only when
// their vector sum keeps STS_COHERENCE/256 of their magnitudes. Blocks at 0
// and 90 degrees in turn keep 6/8 with the max + min / 2 magnitude, and
// blocks at 0 and 180 degrees keep nothing. Without a held phase the STS
// blocks leave the loop alone.
bool case_sts_coherence(uint64_t seed) {
  Bench b(seed, "sts_coherence");
  bool good = true;
  struct Trial {
    int coherence;
    int quarter_turns;  // between alternate blocks
    bool held;
  };
  for (const Trial& trial : {Trial{192, 1, true}, Trial{193, 1, false}, Trial{0, 2, true}, Trial{1, 2, false},
                             Trial{154, 0, true}, Trial{255, 0, true}}) {
    LoopConfig c = tracking_config();
    c.sts_coherence = trial.coherence;
    b.configure(c);
    b.restart();
    b.detect();
    b.coarse(700);
    b.run(50);
    b.in.state = kRxSts;
    b.in.sts_active = true;
    const uint32_t updates_before = b.read(kLoopStatus) >> 16;
    int64_t integrator = 0;
    for (int block = 0; block < 24; ++block) {
      const int quarter = block % 2 ? trial.quarter_turns : 0;
      const int32_t re[] = {1000, 0, -1000, 0};
      const int32_t im[] = {0, 1000, 0, -1000};
      b.in.sts_re = re[quarter];
      b.in.sts_im = im[quarter];
      b.in.sts_valid = true;
      b.run(40);
      if (block == 8) integrator = int64_t(sext(b.dut().integrator, 40));
    }
    const uint32_t status = b.read(kLoopStatus);
    const bool held = status & 4;
    const uint32_t updates = (status >> 16) - updates_before;
    const bool still = int64_t(sext(b.dut().integrator, 40)) == integrator;
    if (held != trial.held || (held ? updates != 16 : updates != 0 || !still)) {
      std::fprintf(stderr, "sts_coherence: STS_COHERENCE %d, blocks %d quarter turns apart: phase %s, %u updates\n",
                   trial.coherence, trial.quarter_turns, held ? "held" : "not held", updates);
      good = false;
    }
    b.in.sts_active = false;
    b.end_frame();
  }
  return report("sts_coherence", good && b.good());
}

// No phase sample, no change, and no update before the coarse load or
// after a detection.
bool case_hold_no_sample(uint64_t seed) {
  Bench b(seed, "hold_no_sample");
  LoopConfig c = tracking_config();
  b.configure(c);
  b.restart();
  b.detect();
  bool good = true;
  b.symbol(3, 1000, 500000, 1, 40);  // before the load
  if (b.dut().integrator != 0) good = false;
  b.coarse(-700);
  b.run(200);
  if (sext(b.dut().fine_freq, 24) != -700) good = false;
  b.symbol(4, 1000, 0, 0, 40);  // zero decision, skipped
  if (sext(b.dut().integrator, 40) != -700 * 65536) good = false;
  // A detection in flight drops the sample.
  b.in.soft_re = 1000;
  b.in.soft_im = 500000;
  b.in.dec_valid = true;
  b.in.dec = 1;
  b.tick();
  b.run(5);
  b.detect();
  b.run(40);
  if (sext(b.dut().integrator, 40) != -700 * 65536) good = false;
  b.end_frame();
  return report("hold_no_sample", good && b.good());
}

// The integrator and the clock offset clamp, each with the flag.
bool case_saturation(uint64_t seed) {
  Bench b(seed, "saturation");
  LoopConfig c = tracking_config();
  c.ki = {0, 0, 0, 0, 0, 0};
  c.kp = {24, 24, 24, 24, 24, 24};
  b.configure(c);
  b.restart();
  b.detect();
  b.coarse(0x7FF000);
  bool good = true;
  for (int sym = 0; sym < 6; ++sym) b.symbol(sym, 1000, 900000, 1, 20);
  if (sext(b.dut().integrator, 40) != LoopModel::kIntMax) good = false;
  if (!(b.read(kLoopStatus) & 8)) good = false;
  const int integrator_pulses = b.sat_pulses();
  if (integrator_pulses < 1) good = false;
  std::printf("saturation: integrator %lld, %d pulses\n", (long long)sext(b.dut().integrator, 40), integrator_pulses);
  // Clock offset clamp: the largest reciprocal with a large word
  b.restart();
  b.write(kLoopRecip, 0xFFFFFFFFu);
  b.detect();
  b.coarse(-0x200000);
  b.run(20);
  std::printf("saturation: clock offset %lld, %d pulses\n", (long long)sext(b.dut().clock_offset, 32), b.sat_pulses());
  if (sext(b.dut().clock_offset, 32) != INT32_MIN) good = false;
  if (b.sat_pulses() != integrator_pulses + 1) good = false;
  b.end_frame();
  if (sext(b.read(kClockOffset), 32) != INT32_MIN) good = false;
  std::printf("saturation: %d flag pulses\n", b.sat_pulses());
  return report("saturation", good && b.good());
}

// Clock offset and drift against the carrier, with doubles
bool case_offset_scaling(uint64_t seed) {
  Bench b(seed, "offset_scaling");
  LoopConfig c = tracking_config();
  c.enable = false;
  b.configure(c);
  bool good = true;
  double worst = 0;
  const double carriers[] = {3.4944e9, 3.9936e9, 4.4928e9, 6.4896e9, 7.4880e9, 7.9872e9, 8.0e9};
  for (double carrier : carriers) {
    b.write(kLoopRecip, recip_for(carrier));
    for (double ppm : {40.0, -40.0, 12.5, -3.3, 0.5, -0.05}) {
      b.restart();
      b.detect();
      const double units = nco_units(ppm, carrier);
      b.coarse(int32_t(std::lround(units)));
      b.run(30);
      b.end_frame();
      const double offset = double(sext(b.read(kClockOffset), 32)) / 65536.0;
      const double word = double(sext(b.read(kLoopFreq), 32));
      const double expected = word * kSampleHz / carrier / kTurn * 1e6;
      const double from_truth = std::fabs(offset - ppm);
      worst = std::max(worst, from_truth);
      // The word is rounded to one NCO unit, under 0.02 ppm at 3.5 GHz.
      if (std::fabs(offset - expected) > 2e-4 || from_truth > 0.02) {
        std::fprintf(stderr, "offset_scaling: %.4f GHz %+.2f ppm reads %+.5f ppm, the word gives %+.5f\n", carrier / 1e9,
                     ppm, offset, expected);
        good = false;
      }
      const double s = ppm * 1e-6;  // the receiver's sample period against the remote's
      const double drift_truth = -s / (1.0 + s) * kTurn;
      const double drift = double(sext(b.dut().drift, 24));
      if (std::fabs(drift - drift_truth) > 1.0 + std::fabs(offset - ppm) * 17.0) {
        std::fprintf(stderr, "offset_scaling: drift %.0f for %+.2f ppm, %.2f expected\n", drift, ppm, drift_truth);
        good = false;
      }
    }
  }
  std::printf("offset_scaling: largest error against the true offset %.4f ppm over 7 carriers\n", worst);
  return report("offset_scaling", good && b.good());
}

// The DRIFT register holds until the load, and without DRIFT_TRACK always.
bool case_drift_source(uint64_t seed) {
  Bench b(seed, "drift_source");
  LoopConfig c = tracking_config();
  b.configure(c);
  b.set_drift_reg(-333);
  b.restart();
  bool good = sext(b.dut().drift, 24) == -333;
  b.detect();
  b.run(20);
  good = good && sext(b.dut().drift, 24) == -333;
  b.coarse(int32_t(std::lround(nco_units(20.0, 7.9872e9))));
  b.run(20);
  good = good && std::abs(sext(b.dut().drift, 24) + 336) <= 1;
  b.write(kLoopCfg, 1);
  b.run(2);
  good = good && sext(b.dut().drift, 24) == -333;
  b.end_frame();
  return report("drift_source", good && b.good());
}

// Target 2 at unit level: a 64-symbol preamble after a coarse load with some
// error, noisy soft values, the clock offset read at frame end.
bool case_target_offset(uint64_t seed) {
  Bench b(seed, "target_offset");
  std::normal_distribution<double> gauss(0.0, 1.0);
  LoopConfig c = tracking_config();

  b.configure(c);
  bool good = true;
  double worst = 0;
  int frames = 0;
  for (double carrier : {3.9936e9, 7.9872e9}) {
    b.write(kLoopRecip, recip_for(carrier));
    for (double ppm : {40.0, -40.0, 25.0, -10.0, 1.0, -0.3}) {
      for (double coarse_ppm : {0.8, -0.8}) {
        b.restart();
        b.detect();
        const double truth = nco_units(ppm, carrier);
        b.coarse(int32_t(std::lround(truth + nco_units(coarse_ppm, carrier))));
        Plant plant;
        plant.freq = truth;
        plant.phase = std::uniform_real_distribution<double>(-0.4, 0.4)(b.rng());
        plant.noise = kSoftNoise;
        plant.freeze = true;
        plant.lag = LoopModel::kFitLagBase + 508 / 8;
        // Soft values start at symbol 13 and run to the end of a 64-symbol
        // preamble with an 8-symbol SFD, at (127, 4), against an estimate
        // frozen after symbol 8, so the frame fit gives the result.
        run_closed(b, plant, 13, 59, 127, &gauss);
        b.in.frozen = false;
        b.end_frame();
        const double offset = double(sext(b.read(kClockOffset), 32)) / 65536.0;
        worst = std::max(worst, std::fabs(offset - ppm));
        ++frames;
        if (std::fabs(offset - ppm) > 0.2) {
          std::fprintf(stderr, "target_offset: %.4f GHz %+.1f ppm with %+.1f ppm left reads %+.3f ppm\n", carrier / 1e9, ppm,
                       coarse_ppm, offset);
          good = false;
        }
      }
    }
  }
  std::printf("target_offset: %d frames, largest clock-offset error %.3f ppm (target 0.2 ppm)\n", frames, worst);
  return report("target_offset", good && b.good());
}

// A weak reference tap gives noisy STS angles after a preamble that has found
// the offset. The STS blocks of a 1,024-chip segment at spacing 4 must leave
// the frame's clock offset within the target.
bool case_sts_weak_tap(uint64_t seed) {
  Bench b(seed, "sts_weak_tap");
  std::normal_distribution<double> gauss(0.0, 1.0);
  LoopConfig c = tracking_config();
  c.sts_enable = true;
  b.configure(c);
  bool good = true;
  double worst = 0;
  int frames = 0;
  for (double ppm : {-20.702, 12.798, 40.0, -8.25}) {
    for (int draw = 0; draw < 6; ++draw) {
      b.restart();
      b.detect();
      const double truth = nco_units(ppm, 7.9872e9);
      b.coarse(int32_t(std::lround(truth)));
      Plant plant;
      plant.freq = truth;
      plant.freeze = true;
      plant.lag = LoopModel::kFitLagBase + 508 / 8;
      run_closed(b, plant, 13, 59, 127, nullptr);
      b.in.frozen = false;

      // STS blocks of 16 pulses, 32 cycles apart
      b.in.state = kRxSts;
      b.in.sts_active = true;
      const double channel = std::uniform_real_distribution<double>(-0.5, 0.5)(b.rng());
      for (int block = 0; block < 16; ++block) {
        std::complex<double> value = std::polar(400.0, 2 * M_PI * (channel + plant.lagged(LoopModel::kStsLag4)));
        value += 400.0 * kWeakTapNoise * std::complex<double>(gauss(b.rng()), gauss(b.rng()));
        b.in.sts_re = int32_t(std::lround(value.real()));
        b.in.sts_im = int32_t(std::lround(value.imag()));
        b.in.sts_valid = true;
        for (int n = 0; n < 32; ++n) {
          plant.advance(b, b.dut());
          b.tick();
        }
      }
      b.in.sts_active = false;
      b.end_frame();

      const double offset = double(sext(b.read(kClockOffset), 32)) / 65536.0;
      worst = std::max(worst, std::fabs(offset - ppm));
      ++frames;
      if (std::fabs(offset - ppm) > 0.2) {
        std::fprintf(stderr, "sts_weak_tap: %+.3f ppm reads %+.3f ppm\n", ppm, offset);
        good = false;
      }
    }
  }
  std::printf("sts_weak_tap: %d frames, largest clock-offset error %.3f ppm (target 0.2 ppm)\n", frames, worst);
  return report("sts_weak_tap", good && b.good());
}

// STS blocks take gain sets 3, 4 and 5 by the count of STS phase samples
// before them, and set 4 adds its gear. Blocks of the reference sum, blocks
// offered in a gap and blocks offered while the detector is busy do not
// count. The first STS update raises STS_RESULT, a coarse load clears it,
// and a detection clears the count. The integral path is off, so the
// proportional step shows the set and the gear.
bool case_sts_gain_steps(uint64_t seed) {
  Bench b(seed, "sts_gain_steps");
  LoopConfig c = tracking_config();
  c.kp = {1, 2, 4, 2, 3, 9};
  c.ki = {40, 40, 40, 40, 40, 40};
  c.sts_step1 = 3;
  c.sts_step2 = 12;
  auto set_of = [&](int count) { return count < c.sts_step1 ? 3 : count < c.sts_step2 ? 4 : 5; };
  auto kp_of = [&](int count) {
    const int set = set_of(count);
    const int gear = set == 4 ? floor_log2(count) - floor_log2(c.sts_step1) : 0;
    return std::min(c.kp[size_t(set)] + gear, 24);
  };
  b.configure(c);
  bool good = true;
  auto block = [&](double turn, bool active) {
    b.in.sts_active = active;
    b.in.sts_re = int32_t(std::lround(3e5 * std::cos(2 * M_PI * turn)));
    b.in.sts_im = int32_t(std::lround(3e5 * std::sin(2 * M_PI * turn)));
    b.in.sts_valid = true;
  };
  enum Offer { kTaken, kGap, kBusy };
  const std::vector<Offer> offers = {kTaken, kTaken, kTaken, kGap, kTaken, kBusy, kTaken, kTaken, kTaken,
                                     kGap,   kTaken, kTaken, kBusy, kTaken, kTaken, kTaken, kTaken};
  const double channel = 0.2;
  const double turn = channel + 1.0 / 64.0;
  for (int frame = 0; frame < 2; ++frame) {
    if (frame == 0) b.restart();
    b.detect();
    b.coarse(0);
    b.run(50);
    b.in.state = kRxSts;
    for (int n = 0; n < LoopModel::kRefBlocks; ++n) {
      block(channel, true);
      b.run(40);
    }
    if (!(b.read(kLoopStatus) & 4)) {
      std::fprintf(stderr, "sts_gain_steps: channel phase not held\n");
      good = false;
    }
    block(channel, true);
    const int32_t ref_re = b.in.sts_re;
    const int32_t ref_im = b.in.sts_im;
    b.in.sts_valid = false;
    int taken = 0;
    bool raised = false;
    for (size_t n = 0; n < offers.size(); ++n) {
      block(turn, offers[n] != kGap);
      if (offers[n] == kBusy) {
        // a taken block, then one 5 cycles later while the detector is busy
        ++taken;
        raised = true;
        b.run(5);
        block(turn, true);
      }
      const int set = set_of(taken);
      int64_t step = 0;
      for (int k = 0; k < 40; ++k) {
        if (b.dut().phase_step != 0) step = sext(b.dut().phase_step, 24);
        b.tick();
      }
      if (offers[n] != kTaken) {
        if (step != 0 && offers[n] == kGap) {
          std::fprintf(stderr, "sts_gain_steps: a block in a gap stepped the phase\n");
          good = false;
        }
        continue;
      }
      const int error = int(int16_t(uint16_t(loop_cordic(b.in.sts_re, b.in.sts_im) - loop_cordic(ref_re, ref_im))));
      const int64_t want = loop_round_shift(int64_t(error) * 256, kp_of(taken));
      ++taken;
      raised = true;
      const uint32_t status = b.read(kLoopStatus);
      if (step != want || ((status >> 4) & 7) != uint32_t(set) || bool(status & 0x80) != raised) {
        std::fprintf(stderr,
                     "sts_gain_steps: frame %d, block %zu after %d taken: step %lld, set %u, STS_RESULT %d, "
                     "expected step %lld, set %d, STS_RESULT %d\n",
                     frame, n, taken - 1, (long long)step, (status >> 4) & 7, int(bool(status & 0x80)),
                     (long long)want, set, int(raised));
        good = false;
      }
    }
    b.in.sts_active = false;
    b.end_frame();
    if (!(b.read(kLoopStatus) & 0x80)) good = false;
  }
  b.coarse(0);
  b.run(2);
  if (b.read(kLoopStatus) & 0x80) {
    std::fprintf(stderr, "sts_gain_steps: STS_RESULT still set after a coarse load\n");
    good = false;
  }
  return report("sts_gain_steps", good && b.good());
}

// The frame's clock offset after a noisy preamble and an STS. The coherent
// reference sum loads the smoothed preamble estimate into the integrator
// when the channel phase becomes held, and every STS with phase samples
// reports the loop at the end of the STS, however short. Without coherent
// STS samples the frame-end level load makes the result the smoothed
// preamble estimate. The smoothing is redone in double arithmetic over the
// integrator after each update of set 2.
bool case_sts_fallback(uint64_t seed) {
  Bench b(seed, "sts_fallback");
  std::normal_distribution<double> gauss(0.0, 1.0);
  LoopConfig c = tracking_config();
  b.configure(c);
  bool good = true;
  struct Trial {
    const char* what;
    bool coherent;
    int blocks;  // after the reference sum
  };
  const Trial trials[] = {{"incoherent", false, 300}, {"short", true, 20}, {"middle", true, 120}, {"long", true, 1100}};
  double worst_fallback = 0;
  double worst_load = 0;
  for (const Trial& trial : trials)
    for (double ppm : {23.0, -7.5}) {
      b.restart();
      b.detect();
      const double truth = nco_units(ppm, 7.9872e9);
      b.coarse(int32_t(std::lround(truth + nco_units(0.6, 7.9872e9))));
      Plant plant;
      plant.freq = truth;
      plant.noise = kSoftNoise;
      Smoother smoother;
      for (int sym = 13; sym < 72; ++sym) {
        run_closed(b, plant, sym, 1, 127, &gauss);
        if (sym >= c.step2) smoother.add(double(sext(b.dut().integrator, 40)));
      }
      const double preamble_end = double(sext(b.dut().clock_offset, 32));

      b.in.state = kRxSts;
      b.in.sts_active = true;
      const double channel = std::uniform_real_distribution<double>(-0.5, 0.5)(b.rng());
      double loaded = 0;
      for (int block = 0; block < LoopModel::kRefBlocks + trial.blocks; ++block) {
        if (block == LoopModel::kRefBlocks) loaded = double(sext(b.dut().integrator, 40));
        const double turn = trial.coherent ? channel + plant.phase : channel + 0.5 * (block % 2);
        std::complex<double> value = std::polar(4e5, 2 * M_PI * turn);
        value += 4e5 * 0.05 * std::complex<double>(gauss(b.rng()), gauss(b.rng()));
        b.in.sts_re = int32_t(std::lround(value.real()));
        b.in.sts_im = int32_t(std::lround(value.imag()));
        b.in.sts_valid = true;
        for (int n = 0; n < 32; ++n) {
          plant.advance(b, b.dut());
          b.tick();
        }
      }
      b.in.sts_active = false;
      const double sts_end = double(sext(b.dut().clock_offset, 32));
      b.end_frame();
      const double raw = double(b.model().clock_offset());
      const double result = double(sext(b.read(kClockOffset), 32));
      const uint32_t status = b.read(kLoopStatus);
      const double smoothed = offset_of(smoother.level(), c.recip);
      std::printf("sts_fallback: %s STS at %+.1f ppm: CLOCK_OFFSET %+.4f ppm, smoothed preamble %+.4f ppm, preamble "
                  "end %+.4f ppm, end of STS %+.4f ppm\n",
                  trial.what, ppm, result / 65536.0 - ppm, smoothed / 65536.0 - ppm, preamble_end / 65536.0 - ppm,
                  sts_end / 65536.0 - ppm);
      bool right = bool(status & 4) == trial.coherent && bool(status & 0x80) == trial.coherent;
      if (trial.coherent) {
        // integrator loaded with the level when the channel phase was held
        const double load_error = std::fabs(loaded - smoother.level());
        worst_load = std::max(worst_load, load_error);
        right = right && result == raw && load_error <= 64.0;
      } else {
        worst_fallback = std::max(worst_fallback, std::fabs(result - smoothed));
        right = right && std::fabs(result - smoothed) <= 2.0;
      }
      if (!right) {
        std::fprintf(stderr,
                     "sts_fallback: %s STS at %+.1f ppm: CLOCK_OFFSET %.0f, end of STS %.0f, smoothed %.1f, integrator "
                     "%.0f at the ninth block against a level of %.1f, LOOP_STATUS 0x%08x\n",
                     trial.what, ppm, result, raw, smoothed, loaded, smoother.level(), status);
        good = false;
      }
    }
  std::printf("sts_fallback: largest difference from the smoothed preamble estimate %.2f LSB, of the loaded "
              "integrator from the level %.1f LSB\n",
              worst_fallback, worst_load);
  return report("sts_fallback", good && b.good());
}

// The frame result of a frame without an STS against the double smoothing of
// the integrator over the updates of gain set 2, and the raw clock offset
// when no update of set 2 came. At N = 124 KI is lowered by two.
bool case_offset_trend(uint64_t seed, int cycles_per_symbol, const std::string& name) {
  Bench b(seed, name);
  std::normal_distribution<double> gauss(0.0, 1.0);
  LoopConfig c = tracking_config();
  const int scale = int(std::lround(std::log2(508.0 / (4.0 * cycles_per_symbol))));
  for (int set = 0; set < 3; ++set) c.ki[size_t(set)] -= scale;
  bool good = true;
  double worst = 0;
  for (double ppm : {35.0, -12.0, 0.4}) {
    for (int step2 : {32, 200}) {
      c.step2 = step2;
      b.configure(c);
      b.restart();
      b.detect();
      const double truth = nco_units(ppm, 7.9872e9);
      b.coarse(int32_t(std::lround(truth + nco_units(0.6, 7.9872e9))));
      Plant plant;
      plant.freq = truth;
      plant.noise = kSoftNoise;
      Smoother smoother;
      for (int sym = 13; sym < 72; ++sym) {
        run_closed(b, plant, sym, 1, cycles_per_symbol, &gauss);
        if (sym >= step2) smoother.add(double(sext(b.dut().integrator, 40)));
      }
      const double raw = double(sext(b.dut().clock_offset, 32));
      b.end_frame();
      const double result = double(sext(b.read(kClockOffset), 32));
      const double expected = smoother.steps ? offset_of(smoother.level(), c.recip) : raw;
      worst = std::max(worst, std::fabs(result - expected));
      if (std::fabs(result - expected) > 2.0 || (b.read(kLoopStatus) & 0x80)) {
        std::fprintf(stderr, "%s: %+.1f ppm, STEP2 %d, CLOCK_OFFSET %.0f against %.1f\n", name.c_str(), ppm, step2,
                     result, expected);
        good = false;
      }
      if (smoother.steps)
        std::printf("%s: %+.1f ppm, error %+.4f ppm, raw end of the preamble %+.4f ppm\n", name.c_str(), ppm,
                    result / 65536.0 - ppm, raw / 65536.0 - ppm);
    }
  }
  std::printf("%s: 6 frames, largest difference %.2f LSB\n", name.c_str(), worst);
  return report(name, good && b.good());
}

// Set 4 narrows with every doubling of the STS block count b: KP4 + j and
// KI4 + 2j with j = floor(log2 b) - floor(log2 STEP1), each limited to 24 and
// 40 after the addition. The blocks keep one angle against the held channel
// phase, so every update shows its shifts in the phase step and the
// integrator step.
bool case_sts_gear(uint64_t seed) {
  Bench b(seed, "sts_gear");
  bool good = true;
  struct Trial {
    int kp4, ki4, step1, step2;
  };
  for (const Trial& trial : {Trial{20, 18, 2, 40}, Trial{22, 36, 5, 40}, Trial{4, 14, 0, 30}}) {
    LoopConfig c = tracking_config();
    c.kp = {24, 24, 24, 10, trial.kp4, 6};
    c.ki = {40, 40, 40, 30, trial.ki4, 20};
    c.sts_step1 = trial.step1;
    c.sts_step2 = trial.step2;
    b.configure(c);
    b.restart();
    b.detect();
    b.coarse(0);
    b.run(50);
    b.in.state = kRxSts;
    b.in.sts_active = true;
    auto block = [&](double turn) {
      b.in.sts_re = int32_t(std::lround(3e5 * std::cos(2 * M_PI * turn)));
      b.in.sts_im = int32_t(std::lround(3e5 * std::sin(2 * M_PI * turn)));
      b.in.sts_valid = true;
    };
    const double channel = -0.3;
    for (int n = 0; n < LoopModel::kRefBlocks; ++n) {
      block(channel);
      b.run(40);
    }
    block(channel);
    const int reference = loop_cordic(b.in.sts_re, b.in.sts_im);
    b.in.sts_valid = false;
    for (int count = 0; count < trial.step2 + 3; ++count) {
      block(channel + 1.0 / 128.0);
      const int error = int(int16_t(uint16_t(loop_cordic(b.in.sts_re, b.in.sts_im) - reference)));
      const int64_t before = sext(b.dut().integrator, 40);
      int64_t step = 0;
      for (int k = 0; k < 40; ++k) {
        if (b.dut().phase_step != 0) step = sext(b.dut().phase_step, 24);
        b.tick();
      }
      const int64_t moved = sext(b.dut().integrator, 40) - before;
      const int set = count < trial.step1 ? 3 : count < trial.step2 ? 4 : 5;
      const int gear = set == 4 ? floor_log2(count) - floor_log2(trial.step1) : 0;
      const int kp = std::min(c.kp[size_t(set)] + gear, 24);
      const int ki = std::min(c.ki[size_t(set)] + 2 * gear, 40);
      const int64_t want_step = loop_round_shift(int64_t(error) * 256, kp);
      const int64_t want_moved = loop_round_shift(int64_t(error) * (int64_t(1) << 24), ki);
      if (step != want_step || moved != want_moved) {
        std::fprintf(stderr,
                     "sts_gear: STEP1 %d, block count %d (set %d, gear %d): phase step %lld, integrator step %lld, "
                     "expected %lld and %lld\n",
                     trial.step1, count, set, gear, (long long)step, (long long)moved, (long long)want_step,
                     (long long)want_moved);
        good = false;
      }
    }
    b.in.sts_active = false;
    b.end_frame();
  }
  return report("sts_gear", good && b.good());
}

// The reference sum takes exactly eight blocks. A block offered in the cycle
// after the eighth, also at the end of a run of blocks in consecutive
// cycles, is not added, so the held channel phase is that of the eight. The
// ninth block here would turn the mean by about 75 degrees.
bool case_ninth_block(uint64_t seed) {
  Bench b(seed, "ninth_block");
  bool good = true;
  for (int spacing : {40, 1, 2}) {
    LoopConfig c = tracking_config();
    c.kp = {24, 24, 24, 0, 0, 0};
    c.ki = {40, 40, 40, 40, 40, 40};
    b.configure(c);
    b.restart();
    b.detect();
    b.coarse(0);
    b.run(50);
    b.in.state = kRxSts;
    b.in.sts_active = true;
    for (int n = 0; n < LoopModel::kRefBlocks + 1; ++n) {
      const bool ninth = n == LoopModel::kRefBlocks;
      b.in.sts_re = ninth ? 0 : 1000;
      b.in.sts_im = ninth ? 30000 : 0;
      b.in.sts_valid = true;
      b.run(ninth ? 40 : n + 1 == LoopModel::kRefBlocks ? 1 : spacing);
    }
    const bool held = b.read(kLoopStatus) & 4;
    b.in.sts_re = int32_t(std::lround(1000 * std::cos(2 * M_PI / 64)));
    b.in.sts_im = int32_t(std::lround(1000 * std::sin(2 * M_PI / 64)));
    b.in.sts_valid = true;
    const int error = int(int16_t(uint16_t(loop_cordic(b.in.sts_re, b.in.sts_im) - loop_cordic(1000, 0))));
    int64_t step = 0;
    for (int k = 0; k < 40; ++k) {
      if (b.dut().phase_step != 0) step = sext(b.dut().phase_step, 24);
      b.tick();
    }
    if (!held || step != int64_t(error) * 256) {
      std::fprintf(stderr, "ninth_block: blocks %d cycles apart: phase %s, step %lld against %lld\n", spacing,
                   held ? "held" : "not held", (long long)step, (long long)error * 256);
      good = false;
    }
    b.in.sts_active = false;
    b.end_frame();
  }
  return report("ninth_block", good && b.good());
}

// The frame-end level load in cycle e + 26 of a frame without STS phase
// samples. An update due in the same cycle is dropped with its phase step
// and does not count, and a coarse load or a restart in that cycle wins.
bool case_level_load(uint64_t seed) {
  Bench b(seed, "level_load");
  std::normal_distribution<double> gauss(0.0, 1.0);
  LoopConfig c = tracking_config();
  b.configure(c);
  bool good = true;
  // Without fit samples the fit has no result, so the fit's done loads the
  // level. A coarse load before the solve clears the level, a restart
  // cancels the solve.
  enum Kind { kPlain, kCoarse, kRestart };
  const char* names[] = {"alone", "with a coarse load", "with a restart"};
  for (int kind = kPlain; kind <= kRestart; ++kind) {
    b.restart();
    b.detect();
    const double truth = nco_units(-31.0, 7.9872e9);
    b.coarse(int32_t(std::lround(truth + nco_units(0.5, 7.9872e9))));
    Plant plant;
    plant.freq = truth;
    plant.noise = kSoftNoise;
    Smoother smoother;
    for (int sym = 13; sym < 72; ++sym) {
      run_closed(b, plant, sym, 1, 127, &gauss);
      if (sym >= c.step2) smoother.add(double(sext(b.dut().integrator, 40)));
    }
    const uint32_t updates = b.read(kLoopStatus) >> 16;
    const uint32_t copies = b.read(kLoopStatus) & 1;
    b.in.state = kRxSfd;
    b.tick();
    b.in.state = kRxIdle;
    bool stepped = false;
    bool loaded = false;
    double integrator = 0;
    const int limit = LoopModel::kSolveDelay + LoopFitModel::kSolveCyclesMax + LoopModel::kCopyDelay + 2;
    for (int k = 0; k < limit && !b.model().result_copied(); ++k) {
      if (kind == kCoarse && k == 20) {
        b.in.coarse_load = true;
        b.in.coarse_freq = 1234;
      }
      if (kind == kRestart && k == 20) b.in.restart = true;
      b.tick();
      stepped |= b.dut().phase_step != 0;
      if (b.model().level_loaded()) {
        loaded = true;
        integrator = double(sext(b.dut().integrator, 40));
      }
    }
    if (!loaded) integrator = double(sext(b.dut().integrator, 40));
    b.run(10);
    const uint32_t status = b.read(kLoopStatus);
    const double result = double(sext(b.read(kClockOffset), 32));
    bool right = !stepped && !(status & 0x100);
    if (kind == kPlain) {
      right = right && loaded && std::fabs(integrator - smoother.level()) <= 64.0 &&
              std::fabs(result - offset_of(smoother.level(), c.recip)) <= 2.0 && (status >> 16) == updates;
    } else if (kind == kCoarse) {
      right = right && !loaded && integrator == 1234.0 * 65536.0 &&
              result == std::floor(offset_of(1234.0 * 65536.0, c.recip) + 0.5);
    } else {
      right = right && !loaded && integrator == 0.0 && (status & 1) == copies;
    }
    if (!right) {
      std::fprintf(stderr,
                   "level_load: %s: integrator %.0f against a level of %.1f, CLOCK_OFFSET %.0f, %u updates after %u, "
                   "phase step %s, level load %s, LOOP_STATUS 0x%08x\n",
                   names[kind], integrator, smoother.level(), result, status >> 16, updates, stepped ? "seen" : "none",
                   loaded ? "seen" : "none", status);
      good = false;
    }
  }
  return report("level_load", good && b.good());
}

// Random stimulus against the model, bit for bit
bool case_random(uint64_t seed, int frames) {
  const std::string name = "random_" + std::to_string(seed);
  Bench b(seed, name);
  std::mt19937_64& rng = b.rng();
  auto pick = [&](int low, int high) { return int(std::uniform_int_distribution<int>(low, high)(rng)); };
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  int updates = 0;
  for (int frame = 0; frame < frames; ++frame) {
    LoopConfig c;
    c.enable = chance(0.9);
    c.drift_track = chance(0.7);
    c.sts_enable = chance(0.7);
    c.sts_coherence = chance(0.3) ? pick(0, 255) : 154;
    c.gain_auto = chance(0.7);
    const int lengths[] = {60, 124, 252, 508, 1016, 1524};
    c.sym_samples = lengths[pick(0, 5)];
    c.spacing8 = chance(0.5);
    for (int set = 0; set < 6; ++set) {
      c.kp[size_t(set)] = chance(0.1) ? pick(0, 63) : pick(0, 8);
      c.ki[size_t(set)] = chance(0.1) ? pick(0, 63) : pick(8, 24);
    }
    c.step1 = pick(0, 40);
    c.step2 = pick(c.step1, 80);
    c.sts_step1 = chance(0.1) ? pick(0, 16383) : pick(0, 30);
    c.sts_step2 = chance(0.1) ? pick(0, 16383) : chance(0.1) ? pick(0, 30) : pick(std::min(c.sts_step1, 60), 60);
    c.recip = chance(0.1) ? uint32_t(rng()) : recip_for(std::uniform_real_distribution<double>(3.4e9, 8.1e9)(rng));
    b.configure(c);
    b.set_drift_reg(pick(-3000, 3000));
    b.restart();
    b.run(pick(0, 30));
    b.detect();
    if (chance(0.9)) b.coarse(chance(0.1) ? int32_t(rng() & 0xFFFFFF) - 0x800000 : pick(-6000, 6000));
    const int period = pick(13, 260);
    const int symbols = pick(5, 90);
    for (int sym = 0; sym < symbols; ++sym) {
      if (chance(0.02)) b.detect();
      if (chance(0.02)) b.coarse(pick(-6000, 6000));
      const int dec = chance(0.15) ? 0 : chance(0.3) ? -1 : 1;
      const double amplitude = chance(0.05) ? 8388607.0 : std::uniform_real_distribution<double>(0.0, 5e6)(rng);
      const double turn = std::uniform_real_distribution<double>(-0.5, 0.5)(rng);
      b.in.state = sym + 1 == symbols ? kRxSfd : kRxPreamble;
      // acquisition's amplitude runs until the estimate freezes and then
      // holds, and a frame may end its freeze early
      const bool was_frozen = b.in.frozen;
      b.in.frozen = sym > 8 && chance(0.95);
      if (!(was_frozen && b.in.frozen))
        b.in.amplitude = chance(0.05) ? pick(0, 40)
                                      : int32_t(std::min(amplitude * std::uniform_real_distribution<double>(0.5, 2.0)(rng), 8388607.0));
      b.symbol(sym, int32_t(std::clamp(amplitude * std::cos(2 * M_PI * turn), -8388608.0, 8388607.0)),
               int32_t(std::clamp(amplitude * std::sin(2 * M_PI * turn), -8388608.0, 8388607.0)), dec,
               chance(0.05) ? pick(1, 14) : period);
      ++updates;
    }
    if (chance(0.6)) {
      b.in.state = kRxSts;
      const bool coherent = chance(0.5);
      const double channel = std::uniform_real_distribution<double>(-0.5, 0.5)(rng);
      for (int segment = 0; segment < pick(1, 4); ++segment) {
        b.in.sts_active = true;
        for (int block = 0; block < pick(1, 30); ++block) {
          const double turn = coherent ? channel + std::uniform_real_distribution<double>(-0.15, 0.15)(rng)
                                       : std::uniform_real_distribution<double>(-0.5, 0.5)(rng);
          b.in.sts_re = int32_t(std::lround(4e5 * std::cos(2 * M_PI * turn)));
          b.in.sts_im = int32_t(std::lround(4e5 * std::sin(2 * M_PI * turn)));
          b.in.sts_valid = true;
          // Blocks come at least 32 cycles apart in a frame, closer ones
          // test the reference sum and the busy detector.
          b.run(chance(0.05) ? pick(1, 14) : pick(14, 64));
        }
        b.in.sts_active = false;
        for (int block = 0; block < pick(0, 5); ++block) {
          b.in.sts_valid = true;
          b.run(32);
        }
      }
    }
    if (chance(0.2)) b.restart();
    b.end_frame();
    b.read(kClockOffset);
    b.read(kLoopFreq);
    b.read(kLoopStatus);
  }
  std::printf("%s: %d frames, %d symbols, %d samples dropped while the detector was busy\n", name.c_str(), frames,
              updates, b.drops());
  return report(name, b.good());
}

// FRAME FIT

// A frame of the fit cases: preamble and SFD symbols, then STS blocks, each
// value measured on the stream its lag before the decision or block. The
// bench keeps the residual phase of every cycle to present the lagged one.
struct FitFrame {
  double ppm = 0;
  double carrier_hz = 7.9872e9;
  double coarse_ppm = 0.5;  // left after the coarse load
  int sym_samples = 508;
  int first_sym = 13;  // first soft value, the SFD's 8 symbols end at 72
  int settle_syms = 8;  // the estimate is frozen after this symbol
  double soft_amplitude = 262144.0;
  double soft_noise = 0.05;  // per rail against the amplitude
  int sts_blocks = 0;  // after the reference sum
  int block_cycles = 32;
  double block_amplitude = 4e5;
  double block_noise = 0.05;
  double sts_step = 0;  // turns added to every STS block after the reference sum
};

// What the bench itself presented for each fit sample, for an oracle fit
// with the true phase variance of each sample
struct FitRecord {
  int part = 0;
  double time = 0;  // cycles since the coarse load
  double phase = 0;  // turns, presented angle plus the own phase of its cycle
  double variance = 0;  // turns squared
};

struct FitRun {
  std::vector<FitRecord> records;
  double truth = 0;  // 2^-40 turn per sample
};

// Oracle weighted least squares: one slope, an intercept per part, each
// sample weighted by its true inverse phase variance. Also gives the
// standard deviation of that slope.
struct Oracle {
  bool valid = false;
  double result = 0;  // 2^-40 turn per sample
  double sigma = 0;
};

Oracle oracle_fit(const std::vector<FitRecord>& records, bool one_intercept = false) {
  Oracle fit;
  double w[2] = {0, 0}, wt[2] = {0, 0}, wp[2] = {0, 0};
  for (const FitRecord& r : records) {
    const size_t k = one_intercept ? 0 : size_t(r.part);
    w[k] += 1.0 / r.variance;
    wt[k] += r.time / r.variance;
    wp[k] += r.phase / r.variance;
  }
  double spread = 0, cross = 0;
  for (const FitRecord& r : records) {
    const size_t k = one_intercept ? 0 : size_t(r.part);
    const double dt = r.time - wt[k] / w[k];
    spread += dt * dt / r.variance;
    cross += dt * (r.phase - wp[k] / w[k]) / r.variance;
  }
  fit.valid = spread > 0;
  if (!fit.valid) return fit;
  // turns per cycle to 2^-40 turn per sample
  const double scale = std::ldexp(1.0, 40) / 4.0;
  fit.result = cross / spread * scale;
  fit.sigma = std::sqrt(1.0 / spread) * scale;
  return fit;
}

LoopConfig fit_config(const FitFrame& frame) {
  LoopConfig c = tracking_config();
  c.sym_samples = frame.sym_samples;
  c.recip = recip_for(frame.carrier_hz);
  return c;
}

FitRun run_fit_frame(Bench& b, const FitFrame& frame, std::normal_distribution<double>& gauss) {
  FitRun run;
  const double truth = nco_units(frame.ppm, frame.carrier_hz);
  run.truth = truth * 65536.0;
  b.restart();
  b.detect();
  b.coarse(int32_t(std::lround(truth + nco_units(frame.coarse_ppm, frame.carrier_hz))));

  // residual phase of every cycle since the coarse load, and the own phase
  std::vector<double> residual = {std::uniform_real_distribution<double>(-0.5, 0.5)(b.rng())};
  std::vector<double> own = {0.0};
  auto advance = [&] {
    const double fine = double(sext(b.dut().fine_freq, 24));
    const double step = double(sext(b.dut().phase_step, 24));
    double next = residual.back() + 4.0 * (truth - fine) / kTurn - step / kTurn;
    next -= std::floor(next + 0.5);
    residual.push_back(next);
    own.push_back(own.back() + (4.0 * fine + step) / kTurn);
    b.tick();
  };
  auto present = [&](int part, int lag, double amplitude, double noise, double extra, bool keep) {
    const size_t at = residual.size() - 1 >= size_t(lag) ? residual.size() - 1 - size_t(lag) : 0;
    const std::complex<double> value =
        std::polar(amplitude, 2 * M_PI * (residual[at] + extra)) +
        amplitude * noise * std::complex<double>(gauss(b.rng()), gauss(b.rng()));
    if (keep && residual.size() - 1 >= size_t(lag)) {
      FitRecord record;
      record.part = part;
      record.time = double(at);
      // unwrapped against the residual the value was made from
      const std::complex<double> turned = value * std::polar(1.0, -2 * M_PI * (residual[at] + extra));
      record.phase = own[at] + residual[at] + extra + std::arg(turned) / (2 * M_PI);
      record.variance = noise * noise / (4.0 * M_PI * M_PI);
      run.records.push_back(record);
    }
    return value;
  };

  const int cycles = frame.sym_samples / 4;
  const int pre_lag = LoopModel::kFitLagBase + frame.sym_samples / 8;
  b.in.amplitude = int32_t(frame.soft_amplitude);
  for (int sym = frame.first_sym; sym < 72; ++sym) {
    b.in.state = sym >= 64 ? kRxSfd : kRxPreamble;
    b.in.frozen = sym > frame.settle_syms;
    const std::complex<double> value = present(0, pre_lag, frame.soft_amplitude, frame.soft_noise, 0.0, b.in.frozen);
    b.in.soft_re = int32_t(std::lround(value.real()));
    b.in.soft_im = int32_t(std::lround(value.imag()));
    b.in.dec_valid = true;
    b.in.dec_sym = sym;
    b.in.dec = 1;
    for (int n = 0; n < cycles; ++n) advance();
  }
  b.in.frozen = false;

  if (frame.sts_blocks > 0) {
    b.in.state = kRxSts;
    b.in.sts_active = true;
    const double channel = std::uniform_real_distribution<double>(-0.5, 0.5)(b.rng());
    const int sts_lag = frame.block_cycles == 32 ? LoopModel::kStsLag4 : LoopModel::kStsLag8;
    for (int block = 0; block < LoopModel::kRefBlocks + frame.sts_blocks; ++block) {
      const bool sample = block >= LoopModel::kRefBlocks;
      const std::complex<double> value = present(1, sts_lag, frame.block_amplitude, frame.block_noise,
                                                 channel + (sample ? frame.sts_step : 0.0), sample);
      b.in.sts_re = int32_t(std::lround(value.real()));
      b.in.sts_im = int32_t(std::lround(value.imag()));
      b.in.sts_valid = true;
      for (int n = 0; n < frame.block_cycles; ++n) advance();
    }
    b.in.sts_active = false;
  }
  b.end_frame();
  return run;
}

// The model's fit against the double fit of the model's own samples, within
// the truncation that the Frame fit section allows
bool fit_matches_reference(const std::string& name, const LoopModel& model) {
  const FitReference reference = fit_reference(model.fit_samples());
  const LoopFitModel& fit = model.fit();
  const double tolerance = 1.0 + std::ldexp(std::fabs(reference.result), -24);
  if (fit.result_valid() != reference.valid || std::fabs(double(fit.result()) - reference.result) > tolerance) {
    std::fprintf(stderr, "%s: fit result %lld (valid %d), double fit %.1f (valid %d) of %zu samples\n", name.c_str(),
                 (long long)fit.result(), int(fit.result_valid()), reference.result, int(reference.valid),
                 model.fit_samples().size());
    return false;
  }
  return true;
}

// Review case D6: the preamble and the STS at phase-noise variances 10 and
// 100 times apart, with block energies on their own scale. The result must
// match the model and the model's fit its double fit. Against the oracle fit
// with the true variances, the RMS difference over the frames must stay
// within half the oracle's deviation, which holds for a fit whose variance
// is at most 1.25 times the oracle's, because the difference of an unbiased
// fit from the best one has the difference of their variances. Every frame
// must also lie within four deviations of the truth.
bool case_fit_weights(uint64_t seed) {
  const std::string name = "fit_weights";
  Bench b(seed, name);
  std::normal_distribution<double> gauss(0.0, 1.0);
  bool good = true;
  double worst_oracle = 0, worst_truth = 0, square_oracle = 0;
  int frames = 0;
  for (double ratio : {10.0, 100.0})
    for (bool sts_noisier : {true, false})
      for (double ppm : {-17.3, 31.0}) {
        FitFrame frame;
        frame.ppm = ppm;
        frame.sts_blocks = 400;
        frame.soft_noise = sts_noisier ? 0.04 : 0.04 * std::sqrt(ratio);
        frame.block_noise = sts_noisier ? 0.04 * std::sqrt(ratio) : 0.04;
        frame.block_amplitude = sts_noisier ? 9e5 : 1.5e5;
        b.configure(fit_config(frame));
        const FitRun run = run_fit_frame(b, frame, gauss);
        const Oracle oracle = oracle_fit(run.records);
        const double result = double(b.model().fit().result());
        const double from_oracle = std::fabs(result - oracle.result) / oracle.sigma;
        const double from_truth = std::fabs(result - run.truth) / oracle.sigma;
        worst_oracle = std::max(worst_oracle, from_oracle);
        square_oracle += from_oracle * from_oracle;
        worst_truth = std::max(worst_truth, from_truth);
        ++frames;
        good &= fit_matches_reference(name, b.model());
        const bool loaded = (b.read(kLoopStatus) & 0x100) != 0;
        std::printf("%s: variance ratio %.0f, STS %s, %+.1f ppm: %+.2f deviations from the oracle, %+.2f from the truth\n",
                    name.c_str(), ratio, sts_noisier ? "noisier" : "cleaner", ppm, (result - oracle.result) / oracle.sigma,
                    (result - run.truth) / oracle.sigma);
        if (!loaded || from_truth > 4.0) {
          std::fprintf(stderr,
                       "%s: variance ratio %.0f, STS %s, %+.1f ppm: fit %.0f, oracle %.0f, truth %.0f, deviation %.0f, "
                       "FIT %d\n",
                       name.c_str(), ratio, sts_noisier ? "noisier" : "cleaner", ppm, result, oracle.result, run.truth,
                       oracle.sigma, int(loaded));
          good = false;
        }
      }
  const double rms_oracle = std::sqrt(square_oracle / std::max(frames, 1));
  std::printf("%s: %d frames, fit %.2f deviations RMS and at most %.2f from the oracle, at most %.2f from the truth\n",
              name.c_str(), frames, rms_oracle, worst_oracle, worst_truth);
  good &= rms_oracle <= 0.5;
  return report(name, good && b.good());
}

// Review case D7: the STS blocks carry a phase step against the preamble
// after the reference sum. Each part has its own intercept, so the slope
// stays within four deviations of the truth, where one intercept would be
// pulled off.
bool case_fit_phase_step(uint64_t seed) {
  const std::string name = "fit_phase_step";
  Bench b(seed, name);
  std::normal_distribution<double> gauss(0.0, 1.0);
  bool good = true;
  for (double step : {0.08, -0.2, 0.45}) {
    FitFrame frame;
    frame.ppm = 12.5;
    frame.sts_blocks = 120;
    frame.sts_step = step;
    b.configure(fit_config(frame));
    const FitRun run = run_fit_frame(b, frame, gauss);
    const Oracle oracle = oracle_fit(run.records);
    const Oracle single = oracle_fit(run.records, true);
    const double result = double(b.model().fit().result());
    good &= fit_matches_reference(name, b.model());
    std::printf("%s: step %+.2f turn, fit %+.2f deviations from the truth, one intercept %+.2f\n", name.c_str(), step,
                (result - run.truth) / oracle.sigma, (single.result - run.truth) / oracle.sigma);
    if (std::fabs(result - run.truth) > 4.0 * oracle.sigma || !(b.read(kLoopStatus) & 0x100)) {
      std::fprintf(stderr, "%s: step %+.2f turn: fit %.0f, truth %.0f, deviation %.0f\n", name.c_str(), step, result,
                   run.truth, oracle.sigma);
      good = false;
    }
  }
  return report(name, good && b.good());
}

// Fit samples as close as the detector allows: symbols 13 to 16 cycles
// apart, each frame compared with the model every cycle
bool case_fit_close_samples(uint64_t seed) {
  const std::string name = "fit_close_samples";
  bool good = true;
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int period : {13, 14, 15, 16}) {
    Bench b(seed, name + "_" + std::to_string(period));
    LoopConfig c = tracking_config();
    c.sym_samples = 60;
    b.configure(c);
    b.restart();
    b.detect();
    const double truth = nco_units(11.0, 6.4896e9);
    b.coarse(int32_t(std::lround(truth)));
    Plant plant;
    plant.freq = truth;
    plant.noise = kSoftNoise;
    plant.freeze = true;
    plant.lag = LoopModel::kFitLagBase + 60 / 8;
    run_closed(b, plant, 9, 40, period, &gauss);
    b.end_frame();
    const uint32_t status = b.read(kLoopStatus);
    std::printf("%s: symbols %d cycles apart, %zu fit samples, FIT %d, %s\n", name.c_str(), period,
                b.model().fit_samples().size(), int((status >> 8) & 1), b.good() ? "as the model" : "differs from the model");
    good &= b.good() && (status & 0x100);
  }
  return report(name, good);
}

// Review case D9: at 40 ppm either way the clock offset is
// e = f_remote/f_local - 1 to every order. The plant turns the phase by
// exactly e f_c / f_s per sample, CLOCK_OFFSET must match the model bit for
// bit and lie within 16 LSB of e, while e/(1 + e) lies 105 LSB away at
// 40 ppm.
bool case_offset_definition(uint64_t seed) {
  const std::string name = "offset_definition";
  Bench b(seed, name);
  std::normal_distribution<double> gauss(0.0, 1.0);
  bool good = true;
  double worst = 0;
  for (double carrier : {7.9872e9, 3.9936e9})
    for (double ppm : {40.0, -40.0}) {
      FitFrame frame;
      frame.ppm = ppm;
      frame.carrier_hz = carrier;
      frame.soft_noise = 0.002;
      frame.block_noise = 0.002;
      frame.sts_blocks = 1500;
      b.configure(fit_config(frame));
      run_fit_frame(b, frame, gauss);
      good &= fit_matches_reference(name, b.model());
      const double offset = double(sext(b.read(kClockOffset), 32));
      const double exact = ppm * 65536.0;
      const double e = ppm * 1e-6;
      const double inverse = e / (1.0 + e) * 1e6 * 65536.0;
      worst = std::max(worst, std::fabs(offset - exact));
      std::printf("%s: %.4f GHz %+.0f ppm: CLOCK_OFFSET %+.0f LSB from e, %+.0f LSB from e/(1 + e)\n", name.c_str(),
                  carrier / 1e9, ppm, offset - exact, offset - inverse);
      if (std::fabs(offset - exact) > 16.0 || offset != double(b.model().offset_result())) good = false;
    }
  std::printf("%s: CLOCK_OFFSET within %.0f LSB of the definition\n", name.c_str(), worst);
  return report(name, good && b.good());
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
  }

  const std::vector<std::pair<std::string, std::function<void()>>> cases = {
      {"registers", [&] { case_registers(seed); }},
      {"step_response", [&] { case_step_response(seed); }},
      {"ramp_response_127", [&] { case_ramp_response(seed, 40.0, 127, "ramp_response_127"); }},
      {"ramp_response_15", [&] { case_ramp_response(seed, -25.0, 15, "ramp_response_15"); }},
      {"gain_steps", [&] { case_gain_steps(seed); }},
      {"detector_accuracy", [&] { case_detector_accuracy(seed); }},
      {"sts_hold", [&] { case_sts_hold(seed); }},
      {"sts_weak_tap", [&] { case_sts_weak_tap(seed); }},
      {"sts_coherence", [&] { case_sts_coherence(seed); }},
      {"sts_gain_steps", [&] { case_sts_gain_steps(seed); }},
      {"sts_fallback", [&] { case_sts_fallback(seed); }},
      {"sts_gear", [&] { case_sts_gear(seed); }},
      {"ninth_block", [&] { case_ninth_block(seed); }},
      {"level_load", [&] { case_level_load(seed); }},
      {"hold_no_sample", [&] { case_hold_no_sample(seed); }},
      {"saturation", [&] { case_saturation(seed); }},
      {"offset_scaling", [&] { case_offset_scaling(seed); }},
      {"drift_source", [&] { case_drift_source(seed); }},
      {"target_offset", [&] { case_target_offset(seed); }},
      {"offset_trend", [&] { case_offset_trend(seed, 127, "offset_trend"); }},
      {"offset_trend_124", [&] { case_offset_trend(seed, 31, "offset_trend_124"); }},
      {"fit_weights", [&] { case_fit_weights(seed); }},
      {"fit_phase_step", [&] { case_fit_phase_step(seed); }},
      {"offset_definition", [&] { case_offset_definition(seed); }},
      {"fit_close_samples", [&] { case_fit_close_samples(seed); }},
      {"random_" + std::to_string(seed * 100 + 1), [&] { case_random(seed * 100 + 1, 40); }},
      {"random_" + std::to_string(seed * 100 + 2), [&] { case_random(seed * 100 + 2, 40); }},
  };
  int ran = 0;
  for (const auto& [name, run] : cases)
    if (only.empty() || only == name) {
      run();
      ++ran;
    }
  if (ran == 0) {
    std::printf("FAIL loop: no case named %s\n", only.c_str());
    return 1;
  }
  return 0;
}
