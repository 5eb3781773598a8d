#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veu_relay_tb.h"
#include "eu_model_relay.h"
#include "verilated.h"

using namespace eu;

namespace {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  int range(int low, int high) { return low + int(next() % uint64_t(high - low + 1)); }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  double gauss() {
    double u1 = std::max(uniform(), 1e-300);
    double u2 = uniform();
    return std::sqrt(-2 * std::log(u1)) * std::cos(2 * M_PI * u2);
  }
  bool chance(double p) { return uniform() < p; }

 private:
  std::mt19937_64 engine_;
};

struct Outcome {
  int errors = 0;
  std::vector<std::string> notes;
  void fail(const std::string &text) {
    if (errors < 12) notes.push_back(text);
    errors++;
  }
};

int passed = 0, failed = 0;

void report(const std::string &name, const Outcome &out, const std::vector<std::string> &info = {}) {
  bool pass = out.errors == 0;
  std::printf("%s: %s (%d errors)\n", pass ? "PASS" : "FAIL", name.c_str(), out.errors);
  for (auto &n : info) std::printf("    %s\n", n.c_str());
  for (auto &n : out.notes) std::printf("    %s\n", n.c_str());
  std::fflush(stdout);
  (pass ? passed : failed)++;
}

std::string hex(uint64_t v) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)v);
  return text;
}

constexpr unsigned kResultOffset = 0x40;
constexpr uint64_t kWatchdog = 6000;  // cycles from the STS result to relay_done

uint32_t cfg_word(const RelayConfig &c, unsigned offset) {
  switch (offset) {
    case 0x00: return c.fp_diff;
    case 0x04: return c.peak_frac;
    case 0x08: return c.early_len | c.early_guard << 8 | c.early_mult << 16;
    case 0x0C: return c.power_lo | c.power_hi << 8;
    case 0x10: return c.min_pnr;
    case 0x14: return c.alias_mult | c.alias_guard << 8;
    default: return 0;
  }
}

const uint32_t kCfgMask[6] = {0xFFFF, 0xFF, 0xFFFFFFFF, 0xFFFF, 0xFFFF, 0xFFFF};

// BENCH
class Bench {
 public:
  explicit Bench(uint64_t seed, int latency_max = 3, int latency_min = 0)
      : rng_(seed), latency_min_(latency_min), latency_max_(latency_max) {
    ctx_ = std::make_unique<VerilatedContext>();
    // A failed assertion fails the case and the run goes on.
    ctx_->fatalOnError(false);
    dut_ = std::make_unique<Veu_relay_tb>(ctx_.get());
    reset(4);
  }
  ~Bench() { dut_->final(); }

  Outcome out;
  uint64_t max_latency = 0;
  int done_count = 0;

  void reset(int cycles) {
    dut_->rst_n = 0;
    for (int n = 0; n < cycles; n++) cycle();
    dut_->rst_n = 1;
    pending_ = false;
  }

  struct Access {
    bool ready = false;
    bool err = false;
    uint32_t rdata = 0;
  };

  Access access(bool write, unsigned offset, uint32_t wdata = 0, unsigned strb = 0xF, bool locked = false) {
    dut_->bus_sel = 1;
    dut_->bus_write = write;
    dut_->bus_offset = offset;
    dut_->bus_wdata = wdata;
    dut_->bus_strb = strb;
    dut_->bus_locked = locked;
    cycle();
    dut_->bus_sel = 0;
    dut_->bus_write = 0;
    dut_->bus_locked = 0;
    return last_;
  }

  void write_cfg(const RelayConfig &c) {
    for (unsigned offset = 0; offset <= 0x14; offset += 4) {
      Access a = access(true, offset, cfg_word(c, offset));
      if (a.err) out.fail("threshold write refused at " + hex(offset));
    }
  }

  void set_frame(const RelayFrame &f) {
    frame_ = f;
    dut_->code_len = unsigned(f.code.size());
    for (int w = 0; w < 8; w++) dut_->code[w] = 0;
    for (size_t m = 0; m < f.code.size(); m++) {
      // Zero elements alternate between 00 and 10, which must read as zero.
      unsigned bits = f.code[m] != 0 ? trit_bits(f.code[m]) : (m % 2 ? 2u : 0u);
      dut_->code[m / 16] |= bits << (2 * (m % 16));
    }
    dut_->sym_samples = f.sym_samples;
    dut_->spacing8 = f.spacing8;
    dut_->rx_ant_dly = f.rx_ant_dly;
  }

  void send_fp(const FpResult &r) {
    dut_->fp_valid = 1;
    dut_->fp_src = unsigned(r.src);
    dut_->fp_found = r.found;
    dut_->fp_first_path = r.first_path;
    dut_->fp_peak_idx = r.peak_idx;
    dut_->fp_peak_power = r.peak_power;
    dut_->fp_fp_power = r.fp_power;
    dut_->fp_noise = r.noise;
    cycle();
    dut_->fp_valid = 0;
  }

  void send_boundary(uint64_t time) {
    dut_->boundary = 1;
    dut_->boundary_time = time;
    cycle();
    dut_->boundary = 0;
    dut_->boundary_time = rng_.next() & 0xFFFFFFFFFFull;
  }

  void send_sts_done(const RelayFrame &f) {
    dut_->sts_done = 1;
    dut_->lead = f.lead;
    dut_->pulses = f.pulses;
    dut_->acc_syms = f.acc_syms;
    dut_->sfd_offset_hit = f.sfd_offset_hit;
    dut_->sfd_offset = f.sfd_offset;
    bool was_busy = busy();
    cycle();
    dut_->sts_done = 0;
    // The offset is sampled with sts_done only.
    dut_->sfd_offset_hit = rng_.chance(0.5);
    dut_->sfd_offset = unsigned(rng_.range(0, 31));
    if (!was_busy && !busy()) out.fail("relay_busy did not rise after sts_done");
  }

  void abort_pulse() {
    dut_->rx_abort = 1;
    cycle();
    dut_->rx_abort = 0;
  }

  bool busy() const { return dut_->relay_busy; }
  bool done_seen() const { return done_; }
  void clear_done() { done_ = false; }
  void idle(int cycles) {
    for (int n = 0; n < cycles; n++) cycle();
  }

  // Runs until relay_done, returns false on the watchdog.
  bool wait_done(uint64_t limit = kWatchdog) {
    uint64_t start = cycle_;
    done_ = false;
    while (!done_) {
      if (cycle_ - start > limit) {
        out.fail("watchdog: no relay_done within " + std::to_string(limit) + " cycles");
        return false;
      }
      cycle();
    }
    max_latency = std::max(max_latency, cycle_ - start);
    return true;
  }

  std::array<uint32_t, kRelayResultWords> read_results() {
    std::array<uint32_t, kRelayResultWords> words{};
    for (int w = 0; w < kRelayResultWords; w++) {
      Access a = access(false, kResultOffset + 4 * w);
      if (a.err) out.fail("result read refused at word " + std::to_string(w));
      words[w] = a.rdata;
    }
    return words;
  }

  void cycle() {
    // Tap read answer
    bool answer = pending_ && countdown_ == 0;
    dut_->rd_ack = answer && !frame_.taps_err;
    dut_->rd_err = answer && frame_.taps_err;
    Cplx tap;
    if (answer && !frame_.taps_err && pending_addr_ < int(frame_.taps.size())) tap = frame_.taps[pending_addr_];
    dut_->rd_data_i = uint32_t(tap.i) & 0x1FFFFFF;
    dut_->rd_data_q = uint32_t(tap.q) & 0x1FFFFFF;

    dut_->clk = 0;
    dut_->eval();
    last_ = {bool(dut_->bus_ready), bool(dut_->bus_err), uint32_t(dut_->bus_rdata)};
    if (dut_->bus_sel && !dut_->bus_ready) out.fail("bus access not completed in its cycle");
    bool req = dut_->rd_req;
    int addr = dut_->rd_addr;
    if (dut_->relay_done) {
      done_ = true;
      done_count++;
    }
    if (req && pending_ && addr != pending_addr_) out.fail("read address changed before the answer");
    if (req && !busy()) out.fail("tap read while not busy");
    int window = frame_.spacing8 ? 256 : 128;
    if (req && addr >= window) out.fail("tap read outside the window: " + std::to_string(addr));

    dut_->clk = 1;
    dut_->eval();
    cycle_++;
    if (ctx_->gotError()) {
      out.fail("checker assertion failed at cycle " + std::to_string(cycle_));
      ctx_->gotError(false);
      ctx_->gotFinish(false);
    }

    if (!dut_->rst_n) {
      pending_ = false;
    } else if (answer) {
      pending_ = false;
      reads++;
    } else if (pending_) {
      countdown_--;
    } else if (req) {
      pending_ = true;
      pending_addr_ = addr;
      countdown_ = rng_.range(latency_min_, latency_max_);
    }
  }

  int reads = 0;

  // Answer latency of the tap reads, cycles after the request cycle
  void set_latency(int low, int high) {
    latency_min_ = low;
    latency_max_ = high;
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Veu_relay_tb> dut_;
  Rng rng_;
  int latency_min_;
  int latency_max_;
  uint64_t cycle_ = 0;
  RelayFrame frame_;
  bool pending_ = false;
  int pending_addr_ = 0;
  int countdown_ = 0;
  bool done_ = false;
  Access last_;
};

// STS CIR
// A path at a fractional tap position with the chip pulse spread over its
// neighbours. Random polarities leave a sidelobe of every path at each whole
// pulse period, with a mean power of 1/pulses of the path.
struct StsPath {
  double at = 0;     // taps
  double power = 0;  // at the centre of the pulse
  double phase = 0;  // radians
};

struct StsCir {
  int window = 256;
  int period = 16;  // taps per pulse period, 8 at spacing 4 and 16 at spacing 8
  unsigned pulses = 8192;
  double noise = 0;  // per tap
  bool sidelobes = true;
  std::vector<StsPath> paths;
};

double chip_pulse(double offset) {
  double d = std::fabs(offset);
  if (d >= 2) return 0;
  double c = std::cos(M_PI * d / 4);
  return c * c * (1 - d / 2);
}

std::vector<Cplx> build_sts_taps(const StsCir &c, Rng &rng) {
  std::vector<double> re(c.window), im(c.window);
  double sigma = std::sqrt(c.noise / 2);
  for (int t = 0; t < c.window; t++) {
    re[t] = sigma * rng.gauss();
    im[t] = sigma * rng.gauss();
  }
  for (const auto &p : c.paths) {
    double amp = std::sqrt(p.power);
    for (int t = int(std::floor(p.at)) - 2; t <= int(std::floor(p.at)) + 3; t++) {
      if (t < 0 || t >= c.window) continue;
      double a = amp * chip_pulse(t - p.at);
      re[t] += a * std::cos(p.phase);
      im[t] += a * std::sin(p.phase);
    }
    if (!c.sidelobes || c.pulses == 0) continue;
    double side = std::sqrt(p.power / c.pulses / 2);
    int centre = int(std::lround(p.at));
    for (int k = -c.window / c.period; k <= c.window / c.period; k++) {
      int t = centre + k * c.period;
      if (k == 0 || t < 0 || t >= c.window) continue;
      re[t] += side * rng.gauss();
      im[t] += side * rng.gauss();
    }
  }
  std::vector<Cplx> taps(c.window);
  const int64_t limit = (int64_t(1) << 24) - 1;
  for (int t = 0; t < c.window; t++) {
    taps[t].i = std::clamp<int64_t>(std::llround(re[t]), -limit, limit);
    taps[t].q = std::clamp<int64_t>(std::llround(im[t]), -limit, limit);
  }
  return taps;
}

// SYNTHETIC FRAMES
struct Shape {
  int sym_samples = 1024;
  bool spacing8 = true;
  int code_len = 31;
  int zeros = 0;  // code elements set to zero
  unsigned acc_syms = 200;
  unsigned pulses = 8192;
  double amplitude = 24;  // per pulse and sample
  double snr_db = 35;     // STS peak to noise
  int lead = 110;
  int delay = 2;  // first path in samples after the reference
  double pre_shift = 0;  // preamble first path moved, time units
  double sts_peak_scale = 1, pre_fp_scale = 1;
  std::vector<std::pair<int, double>> extra;  // STS taps relative to the first path, power in noise units
};

uint64_t power_of(double amplitude) { return uint64_t(std::llround(amplitude * amplitude)); }

RelayFrame make_frame(const Shape &s, Rng &rng) {
  RelayFrame f;
  f.sym_samples = s.sym_samples;
  f.spacing8 = s.spacing8;
  f.code.resize(s.code_len);
  for (auto &c : f.code) c = rng.chance(0.5) ? 1 : -1;
  for (int z = 0; z < s.zeros; z++) f.code[rng.range(0, s.code_len - 1)] = 0;
  unsigned weight = 0;
  for (int c : f.code) weight += c != 0;
  f.acc_syms = s.acc_syms;
  f.pulses = s.pulses;
  f.lead = s.lead;
  f.boundary_time = rng.next() & 0xFFFFFFFFFFull;
  f.rx_ant_dly = unsigned(rng.range(0, 65535));

  double sts_amp = s.amplitude * s.pulses;
  double noise = sts_amp * sts_amp / std::pow(10.0, s.snr_db / 10);
  int first = s.lead + s.delay;
  int frac = rng.range(0, 63);
  StsCir cir;
  cir.window = s.spacing8 ? 256 : 128;
  cir.period = s.spacing8 ? 16 : 8;
  cir.pulses = s.pulses;
  cir.noise = noise;
  cir.paths.push_back({first + frac / 64.0, sts_amp * sts_amp, 0});
  for (auto &e : s.extra) cir.paths.push_back({double(first + e.first), noise * e.second, rng.uniform() * 2 * M_PI});
  f.taps = build_sts_taps(cir, rng);
  f.sts.src = CirSource::sts;
  f.sts.found = true;
  f.sts.first_path = unsigned(64 * first + frac);
  f.sts.peak_idx = unsigned(first);
  f.sts.peak_power = power_of(sts_amp * s.sts_peak_scale);
  f.sts.fp_power = power_of(sts_amp);
  f.sts.noise = uint64_t(noise);

  double pre_amp = s.amplitude * s.acc_syms * weight;
  f.pre_valid = true;
  f.pre.src = CirSource::pre;
  f.pre.found = true;
  int64_t pre_fp = 64 * int64_t(s.sym_samples - kD0Samples + s.delay) + frac + int64_t(s.pre_shift);
  f.pre.first_path = unsigned(std::clamp<int64_t>(pre_fp, 0, 64 * int64_t(s.sym_samples) - 1));
  // The peak never stands before the first path, or the result would read as
  // a wrapped back-search.
  int64_t pre_peak = int64_t(s.sym_samples - kD0Samples + s.delay);
  pre_peak = std::max<int64_t>(pre_peak, (int64_t(f.pre.first_path) - 32 + 63) / 64);
  f.pre.peak_idx = unsigned(pre_peak);
  f.pre.peak_power = power_of(pre_amp);
  f.pre.fp_power = power_of(pre_amp * std::sqrt(s.pre_fp_scale));
  f.pre.noise = power_of(pre_amp) / 1000;
  return f;
}

// THRESHOLD EDGES
// A knob sets one integer of the frame or of the thresholds. The edge is
// found on the model alone, by bisection between two values whose verdicts
// differ in the watched bits, and the bench then runs both sides.
struct Knob {
  std::string name;
  int64_t low = 0, high = 0;
  std::function<void(int64_t, RelayFrame &, RelayConfig &)> apply;
};

uint32_t model_verdict(RelayFrame f, RelayConfig c, const Knob &k, int64_t v) {
  k.apply(v, f, c);
  return relay_model(f, c).verdict();
}

// Returns the first value whose watched bits differ from those at low, or
// low when none of the end points differ.
int64_t find_edge(const RelayFrame &f, const RelayConfig &c, const Knob &k, uint32_t watch) {
  uint32_t start = model_verdict(f, c, k, k.low) & watch;
  if ((model_verdict(f, c, k, k.high) & watch) == start) return k.low;
  int64_t lo = k.low, hi = k.high;
  while (hi - lo > 1) {
    int64_t mid = lo + (hi - lo) / 2;
    if ((model_verdict(f, c, k, mid) & watch) == start)
      lo = mid;
    else
      hi = mid;
  }
  return hi;
}

struct RunOptions {
  bool pre_after_done = false;  // preamble result between sts_done and the STS result
  int wait = 40;                // cycles from sts_done to the STS result
};

// Runs one frame and compares every result word with the model.
void run_frame(Bench &b, const RelayFrame &f, const RelayConfig &cfg, const RunOptions &o, const std::string &label,
               RelayResult *seen_model = nullptr) {
  RelayTrace trace;
  RelayResult expected = relay_model(f, cfg, &trace);
  if (seen_model) *seen_model = expected;
  b.set_frame(f);
  b.send_boundary(f.boundary_time);
  b.idle(3);
  if (f.pre_valid && !o.pre_after_done) b.send_fp(f.pre);
  b.idle(2);
  b.send_sts_done(f);
  if (f.pre_valid && o.pre_after_done) b.send_fp(f.pre);
  b.idle(o.wait);
  b.send_fp(f.sts);
  if (!b.wait_done()) return;
  if (b.busy()) b.out.fail(label + ": relay_busy still high after relay_done");
  auto words = b.read_results();
  for (int w = 0; w < kRelayResultWords; w++) {
    if (words[w] != expected.words[w])
      b.out.fail(label + ": word " + std::to_string(w) + " is " + hex(words[w]) + ", model " + hex(expected.words[w]));
  }
}

// Runs a knob one step below its edge, at it and one step above, each on
// the bench against the model, and checks that the model's watched bits
// change exactly at the edge.
void case_edge(const std::string &name, const RelayFrame &base, const RelayConfig &cfg, const Knob &knob,
               uint32_t watch) {
  Bench b(std::hash<std::string>{}(name), 4);
  int64_t edge = find_edge(base, cfg, knob, watch);
  std::vector<std::string> info;
  uint32_t below = model_verdict(base, cfg, knob, edge - 1) & watch;
  uint32_t at = model_verdict(base, cfg, knob, edge) & watch;
  if (edge == knob.low || below == at) {
    b.out.fail("no edge of " + hex(watch) + " found for " + knob.name + " in " + std::to_string(knob.low) + " to " +
               std::to_string(knob.high));
  } else {
    for (int64_t v = edge - 1; v <= std::min(edge + 1, knob.high); v++) {
      RelayFrame f = base;
      RelayConfig c = cfg;
      knob.apply(v, f, c);
      b.write_cfg(c);
      RelayResult model;
      RunOptions o;
      o.wait = int(v - edge + 1) * 20 + 5;
      run_frame(b, f, c, o, knob.name + " " + std::to_string(v), &model);
      info.push_back(knob.name + " " + std::to_string(v) + ": verdict " + hex(model.verdict()));
    }
  }
  report("relay." + name, b.out, info);
}

// DIRECTED CASES
void case_verdict(const std::string &name, Shape s, uint32_t verdict, const RelayConfig &cfg = RelayConfig{},
                  std::function<void(RelayFrame &)> edit = nullptr) {
  Bench b(std::hash<std::string>{}(name));
  Rng rng(std::hash<std::string>{}(name) + 1);
  b.write_cfg(cfg);
  for (int n = 0; n < 4; n++) {
    RelayFrame f = make_frame(s, rng);
    if (edit) edit(f);
    RelayResult model;
    RunOptions o;
    o.pre_after_done = n % 2;
    o.wait = n == 3 ? 5 : 40 + 30 * n;
    run_frame(b, f, cfg, o, "frame " + std::to_string(n), &model);
    if (model.verdict() != verdict)
      b.out.fail("frame " + std::to_string(n) + ": model verdict " + hex(model.verdict()) + ", case built for " +
                 hex(verdict));
  }
  report("relay." + name, b.out, {"latency " + std::to_string(b.max_latency) + " cycles"});
}

constexpr uint32_t kAll = 0xF;
uint32_t fails(unsigned checks) { return kAll | checks << kVerdictFailed; }

void case_registers() {
  Bench b(7);
  RelayConfig defaults;
  for (unsigned offset = 0; offset <= 0x14; offset += 4) {
    auto a = b.access(false, offset);
    if (a.err || a.rdata != cfg_word(defaults, offset))
      b.out.fail("reset value at " + hex(offset) + " is " + hex(a.rdata));
  }
  Rng rng(8);
  for (unsigned offset = 0; offset <= 0x14; offset += 4) {
    uint32_t value = uint32_t(rng.next());
    uint32_t mask = kCfgMask[offset / 4];
    auto w = b.access(true, offset, value);
    auto r = b.access(false, offset);
    if (w.err || r.rdata != (value & mask)) b.out.fail("read back at " + hex(offset) + ": " + hex(r.rdata));

    // One byte lane only
    uint32_t other = uint32_t(rng.next());
    b.access(true, offset, other, 0x2);
    r = b.access(false, offset);
    uint32_t expect = ((value & ~0xFF00u) | (other & 0xFF00u)) & mask;
    if (r.rdata != expect) b.out.fail("strobed write at " + hex(offset) + ": " + hex(r.rdata));

    // Locked
    auto locked = b.access(true, offset, ~other, 0xF, true);
    auto after = b.access(false, offset, 0, 0xF, true);
    if (!locked.err) b.out.fail("locked write accepted at " + hex(offset));
    if (after.err || after.rdata != expect) b.out.fail("locked write changed " + hex(offset));
  }
  for (unsigned offset = kResultOffset; offset < kResultOffset + 4 * kRelayResultWords; offset += 4) {
    if (!b.access(true, offset, 0xFFFFFFFF).err) b.out.fail("result write accepted at " + hex(offset));
    auto r = b.access(false, offset);
    if (r.err || r.rdata != 0) b.out.fail("result at " + hex(offset) + " after reset: " + hex(r.rdata));
  }
  for (unsigned offset : {0x18u, 0x3Cu, 0x64u, 0x7Cu, 0x01u, 0x42u}) {
    if (!b.access(false, offset).err) b.out.fail("read of " + hex(offset) + " not refused");
    if (!b.access(true, offset, 1).err) b.out.fail("write of " + hex(offset) + " not refused");
  }
  b.write_cfg(defaults);
  report("relay.registers", b.out);
}

// Accesses and a job start in the first cycle with reset released
void case_first_cycle() {
  Bench b(51);
  Rng rng(52);
  RelayConfig defaults;
  b.reset(3);
  auto r = b.access(false, 0x00);
  if (r.err || r.rdata != defaults.fp_diff) b.out.fail("read in the first cycle: " + hex(r.rdata));
  b.reset(3);
  auto w = b.access(true, 0x00, 0x1234);
  if (w.err) b.out.fail("write in the first cycle refused");
  r = b.access(false, 0x00);
  if (r.rdata != 0x1234) b.out.fail("write in the first cycle lost: " + hex(r.rdata));
  b.reset(3);
  r = b.access(false, kResultOffset);
  if (r.err || r.rdata != 0) b.out.fail("verdict read in the first cycle: " + hex(r.rdata));

  // Job started in the first cycle
  Shape s;
  RelayFrame f = make_frame(s, rng);
  f.pre_valid = false;
  b.reset(3);
  b.set_frame(f);
  b.send_sts_done(f);
  b.idle(20);
  b.send_fp(f.sts);
  RelayResult model = relay_model(f, defaults);
  if (b.wait_done()) {
    auto words = b.read_results();
    // No boundary came since reset, and reset need not clear T(B), so the
    // timestamp words are left out.
    for (int n = 0; n < kRelayResultWords; n++)
      if (words[n] != model.words[n] && n != 7 && n != 8)
        b.out.fail("word " + std::to_string(n) + " is " + hex(words[n]) + ", model " + hex(model.words[n]));
  }
  report("relay.first_cycle_after_reset", b.out);
}

void case_abort() {
  Bench b(21);
  Rng rng(22);
  RelayConfig cfg;
  Shape s;
  s.sym_samples = 64;  // the pass covers the window past the aliasing limit
  RelayFrame first = make_frame(s, rng);
  run_frame(b, first, cfg, RunOptions{}, "first frame");
  auto before = b.read_results();
  b.clear_done();

  // Abort while waiting for the STS result
  RelayFrame f = make_frame(s, rng);
  b.set_frame(f);
  b.send_boundary(f.boundary_time);
  b.send_fp(f.pre);
  b.send_sts_done(f);
  b.idle(10);
  b.abort_pulse();
  b.idle(2);
  if (b.busy()) b.out.fail("busy after an abort while waiting");
  b.send_fp(f.sts);  // late result of the dropped frame
  b.idle(400);
  if (b.done_seen() || b.busy()) b.out.fail("the dropped frame was checked");

  // Abort in the tap pass
  b.send_fp(f.pre);
  b.send_sts_done(f);
  b.idle(40);
  b.send_fp(f.sts);
  int reads = b.reads;
  for (int n = 0; n < 400 && b.reads < reads + 20; n++) b.idle(1);
  b.abort_pulse();
  b.idle(12);
  if (b.busy()) b.out.fail("busy after an abort in the tap pass");
  b.idle(400);
  if (b.done_seen()) b.out.fail("relay_done after an abort");
  if (b.read_results() != before) b.out.fail("results changed by an aborted frame");

  RelayFrame last = make_frame(s, rng);
  run_frame(b, last, cfg, RunOptions{}, "frame after the aborts");
  report("relay.abort_mid_job", b.out);
}

void case_reset(const std::string &name, int reset_cycles) {
  Bench b(31);
  Rng rng(32);
  RelayConfig cfg;
  cfg.fp_diff = 300;
  b.write_cfg(cfg);
  Shape s;
  s.sym_samples = 64;
  RelayFrame f = make_frame(s, rng);
  run_frame(b, f, cfg, RunOptions{}, "first frame");

  b.set_frame(f);
  b.send_fp(f.pre);
  b.send_sts_done(f);
  b.idle(40);
  b.send_fp(f.sts);
  int reads = b.reads;
  for (int n = 0; n < 400 && b.reads < reads + 10; n++) b.idle(1);
  b.clear_done();
  b.reset(reset_cycles);
  if (b.busy()) b.out.fail("busy after reset");
  b.idle(300);
  if (b.done_seen()) b.out.fail("relay_done after reset");
  for (int w = 0; w < kRelayResultWords; w++)
    if (b.access(false, kResultOffset + 4 * w).rdata != 0) b.out.fail("result word not cleared by reset");
  if (b.access(false, 0).rdata != RelayConfig{}.fp_diff) b.out.fail("threshold not reset");

  RelayFrame next = make_frame(s, rng);
  run_frame(b, next, RelayConfig{}, RunOptions{}, "frame after reset");
  report("relay." + name, b.out);
}

// Starts a job on a frame and ends it by abort or reset somewhere between
// sts_done and the verdict.
void interrupt_job(Bench &b, const RelayFrame &f, Rng &rng, bool by_reset) {
  b.set_frame(f);
  b.send_boundary(f.boundary_time);
  b.send_fp(f.pre);
  b.send_sts_done(f);
  b.clear_done();
  int stop = rng.range(0, 160);
  int result_at = rng.range(0, 60);
  for (int n = 0; n < stop && !b.done_seen(); n++) {
    if (n == result_at) b.send_fp(f.sts);
    b.idle(1);
  }
  if (by_reset)
    b.reset(rng.range(2, 3));
  else
    b.abort_pulse();
  b.idle(rng.range(0, 12));
  if (b.busy()) b.idle(40);
  if (b.busy()) b.out.fail(std::string("relay_busy held after ") + (by_reset ? "reset" : "abort"));
}

void case_random(const std::string &name, int frames, uint64_t seed, int latency_max = 4) {
  Bench b(seed, latency_max);
  Rng rng(seed + 3);
  int verdicts[16] = {};
  int aliased = 0, passes = 0, late = 0, interrupted = 0;
  for (int n = 0; n < frames; n++) {
    RelayConfig cfg;
    if (rng.chance(0.5)) {
      cfg.fp_diff = rng.range(0, 600);
      cfg.peak_frac = rng.range(0, 255);
      cfg.early_len = rng.range(0, 80);
      cfg.early_guard = rng.range(0, 40);
      cfg.early_mult = rng.range(0, 400);
      cfg.power_lo = rng.range(0, 40);
      cfg.power_hi = rng.range(0, 255);
      cfg.min_pnr = rng.range(0, 3000);
      cfg.alias_mult = rng.range(0, 255);
      cfg.alias_guard = rng.range(0, 100);
    }
    b.write_cfg(cfg);
    Shape s;
    const int sizes[] = {60, 64, 96, 124, 128, 192, 256, 512, 1024};
    s.sym_samples = sizes[rng.range(0, 8)];
    s.spacing8 = rng.chance(0.6);
    s.code_len = rng.range(15, 127);
    s.zeros = rng.range(0, s.code_len / 2);
    s.acc_syms = rng.chance(0.05) ? 0 : rng.range(1, 4128);
    s.pulses = rng.chance(0.05) ? 0 : rng.range(1, 131072);
    s.amplitude = 2 + rng.uniform() * 40;
    double sts_amp = s.amplitude * std::max(1u, s.pulses);
    if (sts_amp > 1.2e7) s.amplitude *= 1.2e7 / sts_amp;
    s.snr_db = 10 + rng.uniform() * 40;
    s.lead = rng.range(20, s.spacing8 ? 200 : 90);
    s.delay = rng.range(-3, 5);
    s.pre_shift = rng.range(-500, 200);
    s.sts_peak_scale = std::pow(10.0, (rng.uniform() - 0.7) * 1.5);
    s.pre_fp_scale = std::pow(10.0, (rng.uniform() - 0.5) * 2);
    int extras = rng.range(0, 3);
    for (int e = 0; e < extras; e++) s.extra.push_back({rng.range(-60, 200), std::pow(10.0, rng.uniform() * 3)});
    RelayFrame f = make_frame(s, rng);
    f.pre_valid = rng.chance(0.9);
    f.pre.found = rng.chance(0.9);
    f.sts.found = rng.chance(0.9);
    f.taps_err = rng.chance(0.05);
    f.sfd_offset_hit = rng.chance(0.3);
    f.sfd_offset = unsigned(rng.range(0, 31));
    RunOptions o;
    o.pre_after_done = rng.chance(0.3);
    o.wait = rng.range(0, 120);
    if (rng.chance(0.06)) {
      // A fresh preamble result follows, so the interrupted one never counts.
      interrupt_job(b, f, rng, rng.chance(0.5));
      b.write_cfg(cfg);
      f.pre_valid = true;
      interrupted++;
    }
    RelayResult model;
    run_frame(b, f, cfg, o, "frame " + std::to_string(n), &model);
    verdicts[(model.verdict() >> 4) & 0xF]++;
    aliased += (model.verdict() & kVerdictAliased) != 0;
    late += (model.verdict() & kVerdictSfdLate) != 0;
    passes += (model.verdict() & kVerdictPass) != 0;
  }
  std::string spread;
  for (int v = 0; v < 16; v++) spread += std::to_string(verdicts[v]) + (v < 15 ? "/" : "");
  report("relay." + name, b.out,
         {std::to_string(frames) + " frames, " + std::to_string(passes) + " passed, " + std::to_string(aliased) +
              " aliased, " + std::to_string(late) + " with SFD_LATE, " + std::to_string(interrupted) +
              " after an interrupted job, failed-set counts " + spread,
          "latency up to " + std::to_string(b.max_latency) + " cycles from the STS result"});
}

void case_budget() {
  // Worst pass: N = 60 and the 256-tap window, so every tap after the
  // aliasing limit is read, with the read answered one cycle after the request.
  Bench b(41, 0);
  Rng rng(42);
  RelayConfig cfg;
  cfg.early_len = 255;
  cfg.early_guard = 0;
  cfg.alias_guard = 0;
  b.write_cfg(cfg);
  Shape s;
  s.sym_samples = 60;
  s.lead = 255;
  s.delay = 0;
  RelayFrame f = make_frame(s, rng);
  f.sts.first_path = 64 * 130;
  run_frame(b, f, cfg, RunOptions{}, "longest pass");
  if (b.max_latency > 1000) b.out.fail("verdict " + std::to_string(b.max_latency) + " cycles after the STS result");
  report("relay.budget_longest_pass", b.out, {"latency " + std::to_string(b.max_latency) + " cycles, " +
                                                  std::to_string(b.reads) + " tap reads"});
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  bool sweep = false;
  for (int n = 1; n < argc; n++)
    if (std::string(argv[n]) == "--sweep") sweep = true;

  if (sweep) {
    case_random("random_sweep", 3000, 1001, 8);
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }

  Shape benign;
  case_verdict("all_pass", benign, kAll | kVerdictPass);
  {
    Shape s = benign;
    s.zeros = 6;
    case_verdict("all_pass_code_zeros", s, kAll | kVerdictPass);
  }
  {
    Shape s = benign;
    s.pre_shift = -300;
    case_verdict("fail_fp_diff", s, fails(1u << kCheckFpDiff));
  }
  {
    Shape s = benign;
    s.sts_peak_scale = 1 / std::sqrt(8.0);
    case_verdict("fail_peak", s, fails(1u << kCheckPeak));
  }
  {
    Shape s = benign;
    s.extra = {{-12, 150}, {-13, 150}, {-14, 150}};
    case_verdict("fail_early", s, fails(1u << kCheckEarly));
  }
  {
    // Noise and region taps above 2^32, so the energy carries into its high word
    Shape s = benign;
    s.amplitude = 40;
    s.pulses = 65536;
    s.snr_db = 28;
    case_verdict("all_pass_high_power", s, kAll | kVerdictPass);
    s.extra = {{-9, 30}, {-11, 30}, {-13, 30}};
    case_verdict("fail_early_high_power", s, fails(1u << kCheckEarly));
  }
  {
    Shape s = benign;
    s.pre_fp_scale = 1.0 / 8;
    case_verdict("fail_power_low", s, fails(1u << kCheckPower));
  }
  {
    Shape s = benign;
    s.pre_fp_scale = 8;
    case_verdict("fail_power_high", s, fails(1u << kCheckPower));
  }
  {
    Shape s = benign;
    s.snr_db = 15;
    case_verdict("low_gain", s, kVerdictLowGain);
  }
  case_verdict("no_sts_fp", benign, kVerdictNoStsFp, RelayConfig{}, [](RelayFrame &f) { f.sts.found = false; });
  case_verdict("no_preamble_result", benign, 1u << kCheckEarly, RelayConfig{},
               [](RelayFrame &f) { f.pre_valid = false; });
  case_verdict("tap_read_err", benign, 0xB, RelayConfig{}, [](RelayFrame &f) { f.taps_err = true; });
  {
    Shape s = benign;
    s.sym_samples = 64;
    s.extra = {{60, 40}};
    case_verdict("aliased_benign", s, kAll | kVerdictAliased);
  }
  {
    // Review case C5: a relay that also adds a late echo keeps its relay reason.
    Shape s = benign;
    s.sym_samples = 64;
    s.extra = {{60, 40}};
    s.pre_shift = -300;
    case_verdict("aliased_with_relay_c5", s, fails(1u << kCheckFpDiff) | kVerdictAliased);
    s.extra = {{60, 40}, {-12, 150}, {-13, 150}};
    s.sts_peak_scale = 1 / std::sqrt(8.0);
    case_verdict("aliased_with_three_reasons_c5", s,
                 fails(1u << kCheckFpDiff | 1u << kCheckPeak | 1u << kCheckEarly) | kVerdictAliased);
  }
  {
    // Review case R5: benign frames with the 128-tap window at (31, 2) and (15, 2)
    Shape s = benign;
    s.spacing8 = false;
    s.code_len = 31;
    s.sym_samples = 124;
    s.lead = 30;
    case_verdict("benign_31_2_window_128_r5", s, kAll | kVerdictPass);
    s.code_len = 15;
    s.sym_samples = 60;
    case_verdict("benign_15_2_window_128_r5", s, kAll | kVerdictPass);

    // Review case R9: a reflection 110 samples late, 20 dB down, at (15, 2). The
    // preamble CIR folds it 10 samples ahead of the direct path, where it becomes
    // the preamble first path. The verdict must carry ALIASED with the relay reasons.
    s.lead = 10;
    s.extra = {{110, std::pow(10.0, 1.5)}};
    s.pre_shift = -640;
    s.pre_fp_scale = 0.01;
    case_verdict("reflection_110ns_15_2_r9", s,
                 fails(1u << kCheckFpDiff | 1u << kCheckPower) | kVerdictAliased);
  }
  {
    // Review case C2: the attacker's preamble alone is acquired and the SFD is
    // found by the search per chip offset on the genuine path, 10 chips later.
    Shape s = benign;
    auto late = [](unsigned chips) {
      return [chips](RelayFrame &f) {
        f.sfd_offset_hit = true;
        f.sfd_offset = chips;
      };
    };
    case_verdict("sfd_late_c2", s, kAll | kVerdictSfdLate, RelayConfig{}, late(10));
    case_verdict("sfd_late_no_sts_fp_c2", s, kVerdictNoStsFp | kVerdictSfdLate, RelayConfig{}, [](RelayFrame &f) {
      f.sts.found = false;
      f.sfd_offset_hit = true;
      f.sfd_offset = 31;
    });

    // The SFD path is measured from the preamble first path, here two samples
    // after the reference path, so an SFD path two chips after the reference
    // path is exactly FP_DIFF late.
    s.delay = 0;
    s.pre_shift = 128;
    case_verdict("sfd_offset_within_fp_diff", s, kAll | kVerdictPass, RelayConfig{}, late(1));
    case_verdict("sfd_offset_at_fp_diff", s, kAll | kVerdictPass, RelayConfig{}, [](RelayFrame &f) {
      f.sfd_offset_hit = true;
      f.sfd_offset = 2;
      f.pre.first_path = f.pre.first_path - (f.pre.first_path & 63u);
    });
    case_verdict("sfd_offset_past_fp_diff", s, kAll | kVerdictSfdLate, RelayConfig{}, [](RelayFrame &f) {
      f.sfd_offset_hit = true;
      f.sfd_offset = 2;
      f.pre.first_path = f.pre.first_path - (f.pre.first_path & 63u) - 1;
    });
    case_verdict("sfd_offset_without_preamble", benign, 1u << kCheckEarly | kVerdictSfdLate, RelayConfig{},
                 [](RelayFrame &f) {
                   f.pre_valid = false;
                   f.sfd_offset_hit = true;
                   f.sfd_offset = 2;
                 });
  }
  {
    Rng rng(91);
    Shape s = benign;
    s.pre_shift = -300;
    RelayFrame base = make_frame(s, rng);
    RelayConfig cfg;
    case_edge("edge_fp_diff_threshold", base, cfg,
              Knob{"FP_DIFF", 0, 4000, [](int64_t v, RelayFrame &, RelayConfig &c) { c.fp_diff = unsigned(v); }},
              0x10);
    case_edge("edge_sts_peak_power", base, cfg,
              Knob{"sts peak power", 0, int64_t(base.sts.peak_power),
                   [](int64_t v, RelayFrame &f, RelayConfig &) { f.sts.peak_power = uint64_t(v); }},
              0xFFF0);
  }
  case_registers();
  case_first_cycle();
  case_abort();
  case_reset("reset_mid_job", 2);
  case_reset("reset_one_cycle_mid_job", 1);
  case_budget();
  case_random("random_frames", 150, 77);

  std::printf("%d passed, %d failed\n", passed, failed);
  return 0;
}
