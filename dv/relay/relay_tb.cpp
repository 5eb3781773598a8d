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
    case 0x18:
      return c.space_margin | c.space_count << 4 | unsigned(c.space_early) << 8 | unsigned(c.space_late) << 9 |
             c.space_mult << 16;
    case 0x1C: return c.floor_noise | c.floor_side << 16;
    case 0x20: return c.depth;
    default: return 0;
  }
}

constexpr unsigned kCfgLast = 0x20;
const uint32_t kCfgMask[9] = {0xFFFF, 0xFF, 0xFFFFFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0x00FF03FF, 0xFFFFFFFF, 0xFFFF};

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
    for (unsigned offset = 0; offset <= kCfgLast; offset += 4) {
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

  void send_detect() {
    dut_->detect = 1;
    cycle();
    dut_->detect = 0;
  }

  // Frame end without an STS job, returns the cycle of the pulse
  uint64_t send_frame_end(bool sfd_found) {
    dut_->frame_end = 1;
    dut_->frame_sfd = sfd_found;
    uint64_t at = cycle_;
    cycle();
    dut_->frame_end = 0;
    dut_->frame_sfd = rng_.chance(0.5);
    return at;
  }

  void send_detect_with_fp(const FpResult &r) {
    dut_->detect = 1;
    send_fp(r);
    dut_->detect = 0;
  }

  // sts_done with a frame's facts, without starting a new read log
  void pulse_sts_done(const RelayFrame &f) {
    dut_->sts_done = 1;
    dut_->lead = f.lead;
    dut_->pulses = f.pulses;
    dut_->acc_syms = f.acc_syms;
    cycle();
    dut_->sts_done = 0;
  }

  void send_frame_end_with_sts_done(bool sfd_found, const RelayFrame &f) {
    dut_->frame_end = 1;
    dut_->frame_sfd = sfd_found;
    pulse_sts_done(f);
    dut_->frame_end = 0;
  }

  void send_sts_done(const RelayFrame &f) {
    job_reads_.clear();
    job_cost_ = 0;
    dut_->sts_done = 1;
    dut_->lead = f.lead;
    dut_->pulses = f.pulses;
    dut_->acc_syms = f.acc_syms;
    dut_->sfd_offset_hit = f.sfd_offset_hit;
    dut_->sfd_offset = f.sfd_offset;
    bool was_busy = busy();
    cycle();
    dut_->sts_done = 0;
    // The facts are sampled with sts_done only.
    dut_->sfd_offset_hit = rng_.chance(0.5);
    dut_->sfd_offset = unsigned(rng_.range(0, 31));
    dut_->lead = unsigned(rng_.range(0, 255));
    dut_->pulses = unsigned(rng_.range(0, 131071));
    dut_->acc_syms = unsigned(rng_.range(0, 4128));
    if (!was_busy && !busy()) out.fail("relay_busy did not rise after sts_done");
  }

  void abort_pulse() {
    dut_->rx_abort = 1;
    cycle();
    dut_->rx_abort = 0;
  }

  bool busy() const { return dut_->relay_busy; }
  bool busy_in_last_cycle() const { return busy_before_edge_; }
  bool done_seen() const { return done_; }
  void clear_done() { done_ = false; }
  void idle(int cycles) {
    for (int n = 0; n < cycles; n++) cycle();
  }

  uint64_t now() const { return cycle_; }
  uint64_t done_cycle() const { return done_at_; }
  uint32_t done_verdict() const { return done_verdict_; }
  const std::vector<int> &job_reads() const { return job_reads_; }
  // Cycles the job's reads cost, each its answer time after the request plus one
  uint64_t job_cost() const { return job_cost_; }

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
    bool refused = frame_.taps_err || int(job_reads_.size()) - 1 == frame_.err_read;
    dut_->rd_ack = answer && !refused;
    dut_->rd_err = answer && refused;
    Cplx tap;
    if (answer && !refused && pending_addr_ < int(frame_.taps.size())) tap = frame_.taps[pending_addr_];
    dut_->rd_data_i = uint32_t(tap.i) & 0x1FFFFFF;
    dut_->rd_data_q = uint32_t(tap.q) & 0x1FFFFFF;

    dut_->clk = 0;
    dut_->eval();
    last_ = {bool(dut_->bus_ready), bool(dut_->bus_err), uint32_t(dut_->bus_rdata)};
    busy_before_edge_ = dut_->relay_busy;
    if (dut_->bus_sel && !dut_->bus_ready) out.fail("bus access not completed in its cycle");
    bool req = dut_->rd_req;
    int addr = dut_->rd_addr;
    if (dut_->relay_done) {
      done_ = true;
      done_count++;
      done_at_ = cycle_;
      done_verdict_ = dut_->relay_verdict;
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
      job_cost_ += cycle_ - request_cycle_;
    } else if (pending_) {
      countdown_--;
    } else if (req) {
      pending_ = true;
      request_cycle_ = cycle_ - 1;
      pending_addr_ = addr;
      job_reads_.push_back(addr);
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
  uint64_t done_at_ = 0;
  bool busy_before_edge_ = false;
  uint32_t done_verdict_ = 0;
  std::vector<int> job_reads_;  // addresses of the job's reads, in order
  uint64_t job_cost_ = 0;
  uint64_t request_cycle_ = 0;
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
  int frac = -1;         // time units past the first-path tap, random when negative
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
  int frac = s.frac >= 0 ? s.frac : rng.range(0, 63);
  StsCir cir;
  cir.window = s.spacing8 ? 256 : 128;
  cir.period = s.spacing8 ? 16 : 8;
  cir.pulses = s.pulses;
  cir.noise = noise;
  cir.paths.push_back({first + frac / 64.0, sts_amp * sts_amp, 0});
  for (auto &e : s.extra) cir.paths.push_back({double(first + e.first), noise * e.second, rng.uniform() * 2 * M_PI});
  f.taps = build_sts_taps(cir, rng);

  // Both engines report the power of the path's top tap.
  double top = chip_pulse((frac >= 32 ? 1 : 0) - frac / 64.0);
  f.sts.src = CirSource::sts;
  f.sts.found = true;
  f.sts.first_path = unsigned(64 * first + frac);
  f.sts.peak_idx = unsigned(first);
  f.sts.peak_power = power_of(sts_amp * top * s.sts_peak_scale);
  f.sts.fp_power = power_of(sts_amp * top);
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
  f.pre.peak_power = power_of(pre_amp * top);
  f.pre.fp_power = power_of(pre_amp * top * std::sqrt(s.pre_fp_scale));
  // Noise per tap is sigma^2 times the sum count of either CIR.
  f.pre.noise = uint64_t(noise / std::max(1u, s.pulses) * s.acc_syms * weight);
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
  int abort_at = -1;            // rx_abort this many cycles after the STS result
};

void check_reads(Bench &b, const RelayTrace &trace, const std::string &label) {
  const auto &seen = b.job_reads();
  if (seen == trace.addresses) return;
  size_t n = 0;
  while (n < seen.size() && n < trace.addresses.size() && seen[n] == trace.addresses[n]) n++;
  b.out.fail(label + ": " + std::to_string(seen.size()) + " tap reads, model " +
             std::to_string(trace.addresses.size()) + ", first difference at read " + std::to_string(n) + " (tap " +
             (n < seen.size() ? std::to_string(seen[n]) : "none") + ", model " +
             (n < trace.addresses.size() ? std::to_string(trace.addresses[n]) : "none") + ")");
}

void check_words(Bench &b, const RelayResult &expected, const std::string &label) {
  if (b.done_verdict() != expected.verdict())
    b.out.fail(label + ": verdict with relay_done " + hex(b.done_verdict()) + ", model " + hex(expected.verdict()));
  auto words = b.read_results();
  for (int w = 0; w < kRelayResultWords; w++) {
    if (words[w] != expected.words[w])
      b.out.fail(label + ": word " + std::to_string(w) + " is " + hex(words[w]) + ", model " + hex(expected.words[w]));
  }
}

// Runs one frame from its detection and compares every result word and
// every tap read with the model.
void run_frame(Bench &b, const RelayFrame &f, const RelayConfig &cfg, const RunOptions &o, const std::string &label,
               RelayResult *seen_model = nullptr) {
  RelayTrace trace;
  RelayResult expected = relay_model(f, cfg, &trace);
  if (seen_model) *seen_model = expected;
  b.set_frame(f);
  b.send_detect();
  b.send_boundary(f.boundary_time);
  b.idle(3);
  if (f.pre_valid && !o.pre_after_done) b.send_fp(f.pre);
  b.idle(2);
  b.send_sts_done(f);
  if (f.pre_valid && o.pre_after_done) b.send_fp(f.pre);
  b.idle(o.wait);
  b.clear_done();
  uint64_t start = b.now();
  b.send_fp(f.sts);
  for (int n = 0; n < o.abort_at && !b.done_seen(); n++) b.idle(1);
  if (o.abort_at >= 0 && !b.done_seen()) b.abort_pulse();
  if (!b.done_seen() && !b.wait_done()) return;
  const uint64_t latency = b.done_cycle() - start;
  b.max_latency = std::max(b.max_latency, latency);

  // Job bound from the STS result, once the code weight is counted
  const uint64_t bound = f.sts.found ? std::max<uint64_t>(146, 43 + uint64_t(trace.outside) + b.job_cost()) : 146;
  if (o.wait >= 32 && latency > bound)
    b.out.fail(label + ": relay_done " + std::to_string(latency) + " cycles after the STS result, bound " +
               std::to_string(bound));
  if (b.busy()) b.out.fail(label + ": relay_busy still high after relay_done");
  check_reads(b, trace, label);
  check_words(b, expected, label);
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
  for (unsigned offset = 0; offset <= kCfgLast; offset += 4) {
    auto a = b.access(false, offset);
    if (a.err || a.rdata != cfg_word(defaults, offset))
      b.out.fail("reset value at " + hex(offset) + " is " + hex(a.rdata));
  }
  Rng rng(8);
  for (unsigned offset = 0; offset <= kCfgLast; offset += 4) {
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
  for (unsigned offset : {0x24u, 0x3Cu, 0x64u, 0x7Cu, 0x01u, 0x42u}) {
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
  b.send_boundary(f.boundary_time);
  b.send_fp(f.pre);
  b.reset(3);
  b.set_frame(f);
  b.send_sts_done(f);
  b.idle(20);
  b.send_fp(f.sts);
  // T(B) is held through reset and the preamble result is not.
  if (b.wait_done()) check_words(b, relay_model(f, defaults), "job in the first cycle");
  report("relay.first_cycle_after_reset", b.out);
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

// PREAMBLE INSTANT
// Places the preamble first path x time units after the first STS tap. The
// peak index N - 1 keeps it clear of the wrapped rule.
void place_instant(RelayFrame &f, int64_t x) {
  int64_t pre = x - 64 * int64_t(f.lead);
  f.pre.first_path = unsigned(pre + 64 * (int64_t(f.sym_samples) - kD0Samples));
  f.pre.peak_idx = f.sym_samples - 1;
}

int64_t instant_of(int64_t x) {
  int64_t shifted = x + 32;
  return shifted >= 0 ? shifted / 64 : -((-shifted + 63) / 64);
}

// Instants at the window edges and on both sides of the half-sample rounding
void case_instant_sweep(const std::string &name, bool spacing8) {
  Bench b(std::hash<std::string>{}(name), 2);
  Rng rng(std::hash<std::string>{}(name) + 1);
  RelayConfig cfg;
  cfg.space_late = true;
  b.write_cfg(cfg);
  Shape s;
  s.spacing8 = spacing8;
  s.lead = spacing8 ? 210 : 82;
  int window = spacing8 ? 256 : 128;
  std::vector<int64_t> places = {-97, -96, -33, -32, -31, -1, 0, 31, 32, 33, 64 * 9 + 31, 64 * 9 + 32};
  for (int64_t edge : {64 * int64_t(window - 1), 64 * int64_t(window)})
    for (int64_t d : {-33, -32, -31, 31, 32}) places.push_back(edge + d);
  int inside = 0;
  for (int64_t x : places) {
    RelayFrame f = make_frame(s, rng);
    place_instant(f, x);
    RelayTrace trace;
    relay_model(f, cfg, &trace);
    if (trace.instant != instant_of(x)) b.out.fail("model instant " + std::to_string(trace.instant));
    inside += trace.instant >= 0 && trace.instant < window;
    run_frame(b, f, cfg, RunOptions{}, "x " + std::to_string(x));
  }
  report("relay." + name, b.out,
         {std::to_string(places.size()) + " instants, " + std::to_string(inside) + " inside the window"});
}

// DEPTH
// Review case D1: the shortest STS (256 pulses at spacing 4) and a direct
// path 18 dB below a reflection 10 samples later. The STS tail mean holds
// the reflection's polarity sidelobes, 24 dB under it, and the STS first
// path lands on the reflection because the first-path floor lies 16 times
// above the sidelobe mean. The verdict must say STS_SHORT and name no relay.
RelayFrame d1_frame(Rng &rng) {
  Shape s;
  s.spacing8 = false;
  s.lead = 40;
  s.pulses = 256;
  s.frac = 0;
  RelayFrame f = make_frame(s, rng);
  unsigned weight = 0;
  for (int c : f.code) weight += c != 0;
  double q = double(f.acc_syms) * weight;
  double reflection = double(f.sts.peak_power);
  double direct = reflection * std::pow(10.0, -1.8);
  int first = s.lead + s.delay;
  StsCir cir;
  cir.window = 128;
  cir.period = 8;
  cir.pulses = 256;
  cir.noise = reflection / 256 / 4;
  cir.paths = {{double(first), direct, 0}, {double(first + 10), reflection, 1.0}};
  f.taps = build_sts_taps(cir, rng);
  f.sts.noise = uint64_t(reflection / 256);
  f.sts.first_path = unsigned(64 * (first + 10));
  f.sts.peak_idx = unsigned(first + 10);
  f.sts.fp_power = f.sts.peak_power;
  f.pre.fp_power = uint64_t(double(f.pre.peak_power) * std::pow(10.0, -1.8));
  f.pre.peak_idx += 10;
  f.pre.noise = uint64_t(double(f.sts.noise) * q / 256);
  return f;
}

void case_depth_d1(const std::string &name, const RelayConfig &cfg) {
  Bench b(std::hash<std::string>{}(name), 3);
  Rng rng(std::hash<std::string>{}(name) + 1);
  b.write_cfg(cfg);
  const uint32_t want = kVerdictStsShort | 1u << kCheckGain | 1u << kCheckEarly;
  std::vector<std::string> info;
  for (int n = 0; n < 4; n++) {
    RelayFrame f = d1_frame(rng);
    RelayResult model;
    run_frame(b, f, cfg, RunOptions{}, "frame " + std::to_string(n), &model);
    if (model.verdict() != want)
      b.out.fail("frame " + std::to_string(n) + ": verdict " + hex(model.verdict()) + " in the model, D1 needs " +
                 hex(want));
  }
  report("relay." + name, b.out, info);
}

// VOUCHING
// A benign direct path whose STS first path took a reflection two samples
// later, as two paths 1 chip apart are resolved differently by the two
// first-path rules. The preamble first path lies on the direct path, 138
// units ahead of the STS first path, and the STS CIR holds the direct path
// at the preamble instant, sts_db under the reflection. The preamble sees
// it pre_db under its peak.
RelayFrame vouch_frame(Rng &rng, double sts_db, double pre_db) {
  Shape s;
  s.frac = 0;
  RelayFrame f = make_frame(s, rng);
  double reflection = double(f.sts.peak_power);
  int first = s.lead + s.delay;
  StsCir cir;
  cir.pulses = f.pulses;
  cir.noise = double(f.sts.noise);
  cir.paths = {{double(first), reflection * std::pow(10.0, -sts_db / 10), 0.4}, {double(first + 2), reflection, 1.9}};
  f.taps = build_sts_taps(cir, rng);
  f.sts.first_path = unsigned(64 * (first + 2) + 10);
  f.sts.peak_idx = unsigned(first + 2);
  f.sts.fp_power = f.sts.peak_power;
  f.pre.fp_power = uint64_t(double(f.pre.peak_power) * std::pow(10.0, -pre_db / 10));
  f.pre.peak_idx += 2;
  return f;
}

void case_vouch(const std::string &name, double sts_db, uint32_t verdict, std::function<void(RelayFrame &)> edit = nullptr) {
  Bench b(std::hash<std::string>{}(name), 3);
  Rng rng(std::hash<std::string>{}(name) + 1);
  RelayConfig cfg;
  b.write_cfg(cfg);
  for (int n = 0; n < 4; n++) {
    RelayFrame f = vouch_frame(rng, sts_db, sts_db);
    if (edit) edit(f);
    RelayResult model;
    RelayTrace trace;
    relay_model(f, cfg, &trace);
    RunOptions o;
    o.wait = 40 + 10 * n;
    run_frame(b, f, cfg, o, "frame " + std::to_string(n), &model);
    if (model.verdict() != verdict)
      b.out.fail("frame " + std::to_string(n) + ": model verdict " + hex(model.verdict()) + ", case built for " +
                 hex(verdict) + (trace.vouched ? ", vouched" : ", not vouched"));
  }
  report("relay." + name, b.out);
}

// SPACING RULE
// Review case D2: the attacker's copy stands 2 samples early in the preamble,
// and random-polarity pulses at the same advance fill the STS taps at the
// instant and at every pulse spacing. The STS first path moves onto the
// copy, so the first-path difference does not see it.
RelayFrame incoherent_frame(bool spacing8, Rng &rng, double neighbour_scale = 1, int lead = -1, int advance = 2) {
  Shape s;
  s.spacing8 = spacing8;
  s.pulses = 4096;
  s.lead = lead >= 0 ? lead : spacing8 ? 110 : 60;
  s.frac = 0;
  RelayFrame f = make_frame(s, rng);
  int period = spacing8 ? 16 : 8;
  int window = spacing8 ? 256 : 128;
  int copy = s.lead + s.delay - advance;
  unsigned weight = 0;
  for (int c : f.code) weight += c != 0;
  double q = double(f.acc_syms) * weight;
  f.pre.fp_power = f.pre.peak_power / 32;
  f.pre.first_path -= 64 * advance;
  double predicted = double(f.pre.fp_power) * f.pulses * f.pulses / (q * q);
  for (int k = -window / period; k <= window / period; k++) {
    int t = copy + k * period;
    if (t < 0 || t >= window) continue;
    double scale = k == 0 ? 1 : neighbour_scale * (0.3 + 0.7 * rng.uniform());
    double amplitude = std::sqrt(predicted * scale);
    double phase = rng.uniform() * 2 * M_PI;
    f.taps[t].i = std::llround(amplitude * std::cos(phase));
    f.taps[t].q = std::llround(amplitude * std::sin(phase));
  }
  f.sts.first_path = unsigned(64 * copy);
  // The train fills one tap in every pulse period of the tail as well.
  f.sts.noise += uint64_t(predicted * neighbour_scale / period);
  return f;
}

// A region clear of every pulse spacing, so that the early energy does not
// see the pulse train
RelayConfig spacing_config() {
  RelayConfig cfg;
  cfg.early_len = 7;
  return cfg;
}

void case_spacing(const std::string &name, bool spacing8, bool reset_config = false) {
  Bench b(std::hash<std::string>{}(name), 3);
  Rng rng(std::hash<std::string>{}(name) + 1);
  RelayConfig cfg = reset_config ? RelayConfig{} : spacing_config();
  uint32_t want = fails(1u << kCheckPower);
  b.write_cfg(cfg);
  for (int n = 0; n < 4; n++) {
    RelayFrame f = incoherent_frame(spacing8, rng);
    RelayResult model;
    run_frame(b, f, cfg, RunOptions{}, "frame " + std::to_string(n), &model);
    if (model.verdict() != want)
      b.out.fail("frame " + std::to_string(n) + ": model verdict " + hex(model.verdict()) + ", case built for " +
                 hex(want));
  }
  report("relay." + name, b.out);
}

// The same attack with the copy 54 samples ahead of a genuine path at the
// smallest lead (the window margin of 64 at reset), so that the copy's
// instant lies less than one pulse period after the window start. No tap
// ahead of it at a whole spacing is inside the window, so the spacing rule
// reads the late side. The STS first path lies on the copy, so neither the
// first-path difference nor the depth rule applies, and the requirements
// forbid a pass with the timestamp advanced.
void case_spacing_window_start(const std::string &name) {
  Bench b(std::hash<std::string>{}(name), 3);
  Rng rng(std::hash<std::string>{}(name) + 1);
  RelayConfig cfg;
  b.write_cfg(cfg);
  int passes = 0;
  for (int n = 0; n < 4; n++) {
    RelayFrame f = incoherent_frame(true, rng, 1, 64, 54);
    RelayResult model;
    run_frame(b, f, cfg, RunOptions{}, "frame " + std::to_string(n), &model);
    passes += (model.verdict() & kVerdictPass) != 0;
  }
  if (passes) b.out.fail(std::to_string(passes) + " of 4 frames pass in the model with the timestamp 54 samples early");
  report("relay." + name, b.out);
}

// The same frames without the spacing rule pass, which shows that the
// band alone would let them through.
void case_spacing_off(const std::string &name, bool spacing8) {
  Bench b(std::hash<std::string>{}(name), 3);
  Rng rng(std::hash<std::string>{}(name) + 1);
  RelayConfig cfg = spacing_config();
  cfg.space_early = false;
  b.write_cfg(cfg);
  RelayFrame f = incoherent_frame(spacing8, rng);
  RelayResult model;
  run_frame(b, f, cfg, RunOptions{}, "frame", &model);
  if (model.verdict() != (kAll | kVerdictPass)) b.out.fail("model verdict " + hex(model.verdict()));
  report("relay." + name, b.out);
}

// FRAME END
// A frame end while idle gives relay_done two cycles later. One that comes
// during a job is held and gives its relay_done two cycles after the job's.
void case_frame_end() {
  Bench b(61, 2);
  Rng rng(62);
  RelayConfig cfg;
  auto expect_end = [&](bool sfd, const std::string &label) {
    b.clear_done();
    b.send_detect();
    b.idle(3);
    uint64_t at = b.send_frame_end(sfd);
    if (!b.busy_in_last_cycle()) b.out.fail(label + ": not busy in the cycle of frame_end");
    if (!b.busy()) b.out.fail(label + ": not busy in the cycle after frame_end");
    if (!b.wait_done(10)) return;
    if (b.done_cycle() != at + 2)
      b.out.fail(label + ": relay_done " + std::to_string(b.done_cycle() - at) + " cycles after frame_end");
    check_words(b, relay_frame_end(sfd), label);
  };
  expect_end(false, "SFD missing");
  expect_end(true, "no STS job");

  // After a job, so that every word changes
  Shape s;
  RelayFrame f = make_frame(s, rng);
  run_frame(b, f, cfg, RunOptions{}, "job");
  expect_end(false, "SFD missing after a job");

  // Held during a job
  for (int at : {0, 1, 30, 60}) {
    RelayFrame g = make_frame(s, rng);
    RelayTrace trace;
    RelayResult model = relay_model(g, cfg, &trace);
    std::string label = "held " + std::to_string(at);
    b.set_frame(g);
    b.send_detect();
    b.send_boundary(g.boundary_time);
    b.send_fp(g.pre);
    b.send_sts_done(g);
    b.idle(5);
    b.send_fp(g.sts);
    b.clear_done();
    b.idle(at);
    if (b.done_seen()) {
      b.out.fail(label + ": job ended before the frame end");
      continue;
    }
    b.send_frame_end(at % 2);
    if (!b.wait_done()) continue;
    check_reads(b, trace, label);
    uint64_t first = b.done_cycle();
    if (b.done_verdict() != model.verdict()) b.out.fail(label + ": job verdict " + hex(b.done_verdict()));
    if (!b.busy()) b.out.fail(label + ": not busy in the cycle after the job's relay_done");
    b.clear_done();
    if (!b.wait_done(10)) continue;
    if (b.done_cycle() != first + 2)
      b.out.fail(label + ": held end gave relay_done " + std::to_string(b.done_cycle() - first) +
                 " cycles after the job's");
    if (b.busy()) b.out.fail(label + ": busy after the held end's relay_done");
    check_words(b, relay_frame_end(at % 2), label);
  }

  // An sts_done in the cycle after a frame end, while its verdict is
  // formed, is ignored, and so is the STS result that follows.
  RelayFrame g = make_frame(s, rng);
  b.set_frame(g);
  b.send_detect();
  int count = b.done_count;
  b.send_frame_end(false);
  b.send_sts_done(g);
  b.send_fp(g.sts);
  b.idle(200);
  if (b.done_count != count + 1)
    b.out.fail(std::to_string(b.done_count - count) + " relay_done pulses for a frame end and an ignored sts_done");
  if (b.busy()) b.out.fail("busy after the ignored sts_done");
  // Reset drops a held frame end together with the job.
  g = make_frame(s, rng);
  b.set_frame(g);
  b.send_detect();
  b.send_fp(g.pre);
  b.send_sts_done(g);
  b.idle(5);
  b.send_fp(g.sts);
  b.idle(10);
  b.send_frame_end(false);
  b.idle(3);
  count = b.done_count;
  b.reset(2);
  b.idle(300);
  if (b.done_count != count || b.busy()) b.out.fail("a held frame end survived reset");
  if (b.read_results()[0] != 0) b.out.fail("verdict not cleared by reset");
  report("relay.frame_end_verdicts", b.out, {"SFD missing and no STS job, idle and held behind a job"});
}

// PREAMBLE RESULT FLAG
// A result before detect does not count, one in the cycle of detect does,
// and one in the cycle before relay_done counts for the next job.
void case_pre_flag() {
  Bench b(71, 1, 1);
  Rng rng(72);
  RelayConfig cfg;
  Shape s;

  RelayFrame f = make_frame(s, rng);
  b.set_frame(f);
  b.send_boundary(f.boundary_time);
  b.send_fp(f.pre);
  b.send_detect();
  b.send_sts_done(f);
  b.idle(10);
  b.send_fp(f.sts);
  RelayFrame without = f;
  without.pre_valid = false;
  if (b.wait_done()) check_words(b, relay_model(without, cfg), "result before detect");

  f = make_frame(s, rng);
  b.set_frame(f);
  b.send_boundary(f.boundary_time);
  b.send_detect_with_fp(f.pre);
  b.send_sts_done(f);
  b.idle(10);
  b.send_fp(f.sts);
  if (b.wait_done()) check_words(b, relay_model(f, cfg), "result with detect");

  // Measure the job, then repeat it with a preamble result of the next frame
  // one and two cycles before relay_done.
  RelayFrame next = make_frame(s, rng);
  for (int before : {1, 2}) {
    f = make_frame(s, rng);
    b.set_frame(f);
    b.send_boundary(f.boundary_time);
    b.send_detect();
    b.send_fp(f.pre);
    b.send_sts_done(f);
    b.idle(10);
    uint64_t start = b.now();
    b.send_fp(f.sts);
    if (!b.wait_done()) break;
    uint64_t length = b.done_cycle() - start;

    b.send_detect();
    b.send_fp(f.pre);
    b.send_sts_done(f);
    b.idle(10);
    uint64_t again = b.now();
    b.send_fp(f.sts);
    b.clear_done();
    b.idle(int(length) - 1 - before);
    b.send_fp(next.pre);
    if (!b.wait_done()) break;
    if (b.done_cycle() - again != length) b.out.fail("the repeated job took another length, the case missed its cycle");

    // The next job comes without a detect, so only the flag decides.
    RelayFrame g = next;
    g.pre_valid = before == 1;
    g.boundary_time = f.boundary_time;
    b.set_frame(g);
    b.send_sts_done(g);
    b.idle(10);
    b.send_fp(g.sts);
    if (b.wait_done()) check_words(b, relay_model(g, cfg), "result " + std::to_string(before) + " before relay_done");
  }
  report("relay.preamble_result_flag", b.out);
}

// An sts_done during a job, or in the cycle of a frame end, starts nothing.
void case_sts_done_ignored() {
  Bench b(81, 3);
  Rng rng(82);
  RelayConfig cfg;
  Shape s;
  RelayFrame f = make_frame(s, rng);
  RelayFrame other = make_frame(s, rng);
  RelayTrace trace;
  RelayResult model = relay_model(f, cfg, &trace);
  b.set_frame(f);
  b.send_detect();
  b.send_boundary(f.boundary_time);
  b.send_fp(f.pre);
  b.send_sts_done(f);
  b.idle(5);
  b.send_fp(f.sts);
  b.clear_done();
  int count = b.done_count;
  b.idle(20);
  b.pulse_sts_done(other);
  b.idle(3);
  b.send_fp(other.sts);
  if (b.wait_done()) {
    check_reads(b, trace, "sts_done during a job");
    check_words(b, model, "sts_done during a job");
  }
  b.idle(300);
  if (b.done_count != count + 1) b.out.fail("a second relay_done after an sts_done during a job");

  // Frame end and sts_done in one cycle
  b.send_detect();
  count = b.done_count;
  b.clear_done();
  b.send_frame_end_with_sts_done(true, other);
  b.idle(3);
  b.send_fp(other.sts);
  b.idle(300);
  if (b.done_count != count + 1)
    b.out.fail(std::to_string(b.done_count - count) + " relay_done for a frame end with sts_done");
  check_words(b, relay_frame_end(true), "frame end with sts_done");
  if (b.busy()) b.out.fail("busy after a frame end with sts_done");
  report("relay.sts_done_ignored", b.out);
}

// An abort has no effect on a job.
void case_abort_ignored() {
  Bench b(21, 3);
  Rng rng(22);
  RelayConfig cfg;
  Shape s;
  s.sym_samples = 64;
  for (int at : {2, 20, 60}) {
    RelayFrame f = make_frame(s, rng);
    RelayTrace trace;
    RelayResult model = relay_model(f, cfg, &trace);
    b.set_frame(f);
    b.send_detect();
    b.send_boundary(f.boundary_time);
    b.send_fp(f.pre);
    b.send_sts_done(f);
    b.idle(8);
    b.send_fp(f.sts);
    b.clear_done();
    b.idle(at);
    b.abort_pulse();
    if (!b.wait_done()) continue;
    check_reads(b, trace, "abort at " + std::to_string(at));
    check_words(b, model, "abort at " + std::to_string(at));
  }
  report("relay.abort_ignored", b.out);
}

// Values of every bit length up to the field widths, with every threshold
// drawn over its whole field, for the scaled form
uint64_t any_bits(Rng &rng, int bits) {
  int n = rng.range(0, bits);
  if (rng.chance(0.05)) n = bits;
  if (n == 0) return 0;
  uint64_t v = rng.next() & ((n >= 64 ? ~uint64_t(0) : (uint64_t(1) << n) - 1));
  return v | uint64_t(1) << (n - 1);
}

void case_extremes(const std::string &name, int frames, uint64_t seed) {
  Bench b(seed, 2);
  Rng rng(seed + 1);
  int passes = 0;
  for (int n = 0; n < frames; n++) {
    RelayConfig cfg;
    cfg.fp_diff = unsigned(any_bits(rng, 16));
    cfg.peak_frac = unsigned(any_bits(rng, 8));
    cfg.early_len = unsigned(any_bits(rng, 8));
    cfg.early_guard = unsigned(any_bits(rng, 8));
    cfg.early_mult = unsigned(any_bits(rng, 16));
    cfg.power_lo = unsigned(any_bits(rng, 8));
    cfg.power_hi = unsigned(any_bits(rng, 8));
    cfg.min_pnr = unsigned(any_bits(rng, 16));
    cfg.alias_mult = unsigned(any_bits(rng, 8));
    cfg.alias_guard = unsigned(any_bits(rng, 8));
    cfg.space_margin = unsigned(any_bits(rng, 4));
    cfg.space_count = unsigned(any_bits(rng, 4));
    cfg.space_early = rng.chance(0.5);
    cfg.space_late = rng.chance(0.5);
    cfg.space_mult = unsigned(any_bits(rng, 8));
    cfg.floor_noise = unsigned(any_bits(rng, 16));
    cfg.floor_side = unsigned(any_bits(rng, 16));
    cfg.depth = unsigned(any_bits(rng, 16));
    b.write_cfg(cfg);

    Shape s;
    s.sym_samples = rng.chance(0.5) ? 60 : int(any_bits(rng, 10)) + 16;
    s.spacing8 = rng.chance(0.5);
    s.code_len = rng.range(1, 127);
    s.lead = rng.range(0, s.spacing8 ? 255 : 127);
    RelayFrame f = make_frame(s, rng);
    f.acc_syms = unsigned(std::min<uint64_t>(any_bits(rng, 13), kAccSymsMax));
    f.pulses = unsigned(any_bits(rng, 17));
    for (auto &c : f.code) c = rng.chance(0.1) ? 0 : (rng.chance(0.5) ? 1 : -1);
    for (FpResult *r : {&f.pre, &f.sts}) {
      r->peak_power = any_bits(rng, 57);
      r->fp_power = any_bits(rng, 57);
      r->noise = any_bits(rng, 57);
      r->found = rng.chance(0.9);
    }
    f.pre.first_path = unsigned(any_bits(rng, 16));
    f.pre.peak_idx = unsigned(any_bits(rng, 10));
    f.sts.first_path = unsigned(rng.range(0, 64 * (s.spacing8 ? 256 : 128) - 1));
    f.sts.peak_idx = unsigned(any_bits(rng, 10));
    f.lead = unsigned(any_bits(rng, 22));
    f.sfd_offset_hit = rng.chance(0.5);
    f.sfd_offset = unsigned(any_bits(rng, 5));
    const int64_t top = (int64_t(1) << 24) - 1;
    for (auto &t : f.taps) {
      int64_t i = int64_t(any_bits(rng, 24)), q = int64_t(any_bits(rng, 24));
      t.i = rng.chance(0.02) ? -top - 1 : (rng.chance(0.5) ? -i : std::min(i, top));
      t.q = rng.chance(0.02) ? -top - 1 : (rng.chance(0.5) ? -q : std::min(q, top));
    }
    RunOptions o;
    o.wait = rng.range(0, 60);
    RelayResult model;
    run_frame(b, f, cfg, o, "frame " + std::to_string(n), &model);
    passes += (model.verdict() & kVerdictPass) != 0;
  }
  report("relay." + name, b.out, {std::to_string(frames) + " frames, " + std::to_string(passes) + " passed"});
}

// Starts a job on a frame and ends it by reset somewhere between sts_done
// and the verdict.
void interrupt_job(Bench &b, const RelayFrame &f, Rng &rng) {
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
  b.reset(rng.range(2, 3));
  b.idle(rng.range(0, 12));
  if (b.busy()) b.idle(40);
  if (b.busy()) b.out.fail("relay_busy held after reset");
}

void case_random(const std::string &name, int frames, uint64_t seed, int latency_max = 4) {
  Bench b(seed, latency_max);
  Rng rng(seed + 3);
  int verdicts[16] = {};
  int aliased = 0, passes = 0, late = 0, interrupted = 0, ends = 0, short_sts = 0, pre_late = 0;
  for (int n = 0; n < frames; n++) {
    RelayConfig cfg;
    if (rng.chance(0.4)) {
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
      cfg.space_margin = rng.range(0, 15);
      cfg.space_count = rng.range(0, 15);
      cfg.space_early = rng.chance(0.7);
      cfg.space_late = rng.chance(0.4);
      cfg.space_mult = rng.range(0, 255);
      cfg.floor_noise = rng.range(0, 400);
      cfg.floor_side = rng.range(0, 2000);
      cfg.depth = rng.range(0, 200);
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
    // Benign frames keep both first paths on one path.
    bool benign = rng.chance(0.4);
    if (benign) {
      s.snr_db = 25 + rng.uniform() * 20;
      s.sym_samples = std::max(s.sym_samples, 128);
    } else {
      s.pre_shift = rng.range(-500, 200);
      s.sts_peak_scale = std::pow(10.0, (rng.uniform() - 0.7) * 1.5);
      s.pre_fp_scale = std::pow(10.0, (rng.uniform() - 0.5) * 2);
      int extras = rng.range(0, 3);
      for (int e = 0; e < extras; e++) s.extra.push_back({rng.range(-60, 200), std::pow(10.0, rng.uniform() * 3)});
    }
    RelayFrame f = make_frame(s, rng);
    f.pre_valid = benign || rng.chance(0.9);
    f.pre.found = benign || rng.chance(0.9);
    f.sts.found = benign || rng.chance(0.9);
    f.taps_err = !benign && rng.chance(0.03);
    if (!benign && rng.chance(0.05)) f.err_read = rng.range(0, 12);
    f.sfd_offset_hit = rng.chance(0.3);
    f.sfd_offset = unsigned(rng.range(0, 31));
    RunOptions o;
    o.pre_after_done = rng.chance(0.3);
    o.wait = rng.range(0, 120);
    if (rng.chance(0.05)) o.abort_at = rng.range(0, 100);
    if (rng.chance(0.08)) {
      bool sfd = rng.chance(0.5);
      b.send_detect();
      b.idle(rng.range(0, 5));
      b.clear_done();
      b.send_frame_end(sfd);
      if (b.wait_done(10)) check_words(b, relay_frame_end(sfd), "frame end before frame " + std::to_string(n));
      ends++;
    }
    if (rng.chance(0.06)) {
      // A fresh preamble result follows, so the interrupted one never counts.
      interrupt_job(b, f, rng);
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
    short_sts += (model.verdict() & kVerdictStsShort) != 0;
    pre_late += (model.verdict() & kVerdictPreLate) != 0;
  }
  std::string spread;
  for (int v = 0; v < 16; v++) spread += std::to_string(verdicts[v]) + (v < 15 ? "/" : "");
  report("relay." + name, b.out,
         {std::to_string(frames) + " frames, " + std::to_string(passes) + " passed, " + std::to_string(aliased) +
              " aliased, " + std::to_string(late) + " with SFD_LATE, " + std::to_string(short_sts) +
              " with STS_SHORT, " + std::to_string(pre_late) + " with PRE_LATE, " + std::to_string(interrupted) +
              " after a reset mid-job, " + std::to_string(ends) + " frame ends, failed-set counts " + spread,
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
    case_random("random_sweep", 40000, 1001, 8);
    case_extremes("random_field_extremes_sweep", 20000, 2002);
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
    case_verdict("fail_fp_diff", s, fails(1u << kCheckFpDiff | 1u << kCheckPower));
  }
  {
    Shape s = benign;
    s.sts_peak_scale = 1 / std::sqrt(8.0);
    case_verdict("fail_gain_peak", s, fails(1u << kCheckGain));
  }
  {
    Shape s = benign;
    s.extra = {{-9, 150}, {-10, 150}, {-11, 150}};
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
    s.snr_db = 10;
    case_verdict("low_gain", s, kVerdictLowGain);
  }
  case_verdict("no_sts_fp", benign, kVerdictNoStsFp, RelayConfig{}, [](RelayFrame &f) { f.sts.found = false; });
  case_verdict("no_preamble_result", benign, 1u << kCheckEarly, RelayConfig{},
               [](RelayFrame &f) { f.pre_valid = false; });
  case_verdict("tap_read_err", benign, 1u << kCheckFpDiff | 1u << kCheckGain, RelayConfig{},
               [](RelayFrame &f) { f.taps_err = true; });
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
    case_verdict("aliased_with_relay_c5", s, fails(1u << kCheckFpDiff | 1u << kCheckPower) | kVerdictAliased);
    s.extra = {{60, 40}, {-12, 150}, {-13, 150}};
    s.sts_peak_scale = 1 / std::sqrt(8.0);
    case_verdict("aliased_with_three_reasons_c5", s,
                 fails(0xF) | kVerdictAliased);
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
    s.snr_db = 40;
    s.extra = {{110, std::pow(10.0, 2.0)}};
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
    // and a fraction after the reference path. With the fraction taken off,
    // an SFD path two chips after the reference path is exactly FP_DIFF late.
    s.frac = 0;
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
    // Preamble first path on a reflection 3 samples after the direct path
    // that the STS resolved
    Shape s = benign;
    s.frac = 0;
    s.extra = {{3, std::pow(10.0, 3.5)}};
    case_verdict("pre_late_passes", s, kAll | kVerdictPass | kVerdictPreLate, RelayConfig{}, [](RelayFrame &f) {
      f.pre.first_path += 192;
      f.pre.peak_idx += 3;
    });
  }
  case_depth_d1("sts_short_direct_18db_d1", RelayConfig{});
  {
    // Review case D8: the shortest STS at spacing 8, 128 pulses. A MIN_PNR
    // over 64 can never be met there, so the layout ends with STS_SHORT and
    // names no gain or relay reason. At the reset MIN_PNR it is judged.
    Shape s = benign;
    s.pulses = 128;
    RelayConfig unreachable;
    unreachable.min_pnr = 65;
    case_verdict("sts_short_layout_128_d8", s, kVerdictStsShort, unreachable);
    s.pre_shift = -300;
    case_verdict("sts_short_layout_128_advanced_d8", s, kVerdictStsShort, unreachable);
    s.pre_shift = 0;
    case_verdict("layout_128_judged_at_reset", s, kAll | kVerdictPass);
  }
  case_vouch("vouch_direct_6db_below_reflection", 6, kAll | kVerdictPass);
  case_vouch("vouch_direct_10db_below_reflection_fails", 10, fails(1u << kCheckFpDiff));
  case_vouch("vouch_direct_18db_below_reflection_fails", 18, fails(1u << kCheckFpDiff));
  case_vouch("vouch_needs_the_instant_read", 6, 1u << kCheckFpDiff | 1u << kCheckGain | 1u << (4 + kCheckFpDiff),
             [](RelayFrame &f) { f.err_read = 0; });
  case_verdict("no_sts_fp_with_preamble", benign, kVerdictNoStsFp, RelayConfig{}, [](RelayFrame &f) {
    f.sts.found = false;
  });
  case_verdict("instant_read_err", benign, 1u << kCheckFpDiff | 1u << kCheckGain, RelayConfig{},
               [](RelayFrame &f) { f.err_read = 0; });
  case_verdict("region_read_err", benign, 1u << kCheckFpDiff | 1u << kCheckGain, RelayConfig{},
               [](RelayFrame &f) { f.err_read = 9; });
  case_instant_sweep("instant_window_128", false);
  case_instant_sweep("instant_window_256", true);
  case_spacing("spacing_incoherent_d2_spacing4", false);
  case_spacing("spacing_incoherent_d2_spacing8", true);
  case_spacing("spacing_incoherent_d2_reset_spacing4", false, true);
  case_spacing("spacing_incoherent_d2_reset_spacing8", true, true);
  case_spacing_window_start("spacing_copy_near_window_start_d2");
  {
    // A neighbour that holds noise and a polarity sidelobe together. At
    // 35 dB the sidelobe bar (16 P_at / pulses) lies near 6 times the STS
    // noise and the noise bar at 10 times, so a neighbour of 13 times the
    // noise stands over either bar alone but under their sum.
    auto neighbour = [](double times_noise) {
      return [times_noise](RelayFrame &f) {
        RelayTrace trace;
        relay_model(f, RelayConfig{}, &trace);
        Cplx &tap = f.taps[trace.instant - 16];
        tap.i = std::llround(std::sqrt(times_noise * double(f.sts.noise)));
        tap.q = 0;
      };
    };
    case_verdict("spacing_noise_and_sidelobe_under_sum", benign, kAll | kVerdictPass, RelayConfig{}, neighbour(13));
    case_verdict("spacing_noise_and_sidelobe_over_sum", benign, fails(1u << kCheckPower), RelayConfig{},
                 neighbour(20));
  }
  case_spacing_off("spacing_off_incoherent_passes_spacing4", false);
  case_spacing_off("spacing_off_incoherent_passes_spacing8", true);
  {
    // The late side sees a benign reflection at one pulse spacing.
    Shape s = benign;
    s.frac = 0;
    s.pulses = 4096;
    s.extra = {{16, std::pow(10.0, 2.0)}};
    case_verdict("spacing_late_side_reflection", s, kAll | kVerdictPass);
    RelayConfig late;
    late.space_late = true;
    case_verdict("spacing_late_side_reflection_fails", s, fails(1u << kCheckPower), late);
  }
  case_frame_end();
  case_pre_flag();

  // THRESHOLD EDGES
  {
    Rng rng(91);
    RelayConfig cfg;
    auto cfg_knob = [](const std::string &name, int64_t high, unsigned RelayConfig::*field) {
      return Knob{name, 0, high, [field](int64_t v, RelayFrame &, RelayConfig &c) { c.*field = unsigned(v); }};
    };
    // The STS tap at the preamble instant, real, up to the STS first-path amplitude
    auto instant_knob = [](const RelayFrame &frame, int instant) {
      return Knob{"instant tap I", 0, std::llround(std::sqrt(double(frame.sts.fp_power))),
                  [instant](int64_t v, RelayFrame &f, RelayConfig &) {
                    f.taps[instant].i = v;
                    f.taps[instant].q = 0;
                  }};
    };
    Shape s = benign;
    s.pre_shift = -300;
    RelayFrame advanced = make_frame(s, rng);
    case_edge("edge_fp_diff", advanced, cfg, cfg_knob("FP_DIFF", 4000, &RelayConfig::fp_diff), 1u << 4);

    s = benign;
    s.frac = 0;
    s.extra = {{3, std::pow(10.0, 3.5)}};
    RelayFrame late = make_frame(s, rng);
    late.pre.first_path += 192;
    late.pre.peak_idx += 3;
    case_edge("edge_pre_late", late, cfg, cfg_knob("FP_DIFF", 4000, &RelayConfig::fp_diff), kVerdictPreLate);

    s = benign;
    s.sts_peak_scale = std::sqrt(0.5);
    case_edge("edge_peak_frac", make_frame(s, rng), cfg, cfg_knob("PEAK_FRAC", 255, &RelayConfig::peak_frac),
              1u << (4 + kCheckGain));

    RelayFrame plain = make_frame(benign, rng);
    RelayConfig side_off = cfg;
    side_off.floor_side = 0;
    case_edge("edge_floor_noise", plain, side_off, cfg_knob("FLOOR_NOISE", 65535, &RelayConfig::floor_noise),
              1u << (4 + kCheckGain));
    RelayConfig noise_off = cfg;
    noise_off.floor_noise = 0;
    case_edge("edge_floor_side", plain, noise_off, cfg_knob("FLOOR_SIDE", 65535, &RelayConfig::floor_side),
              1u << (4 + kCheckGain));
    case_edge("edge_early_mult", plain, cfg, cfg_knob("EARLY_MULT", 65535, &RelayConfig::early_mult),
              1u << (4 + kCheckEarly));
    // Past pulses/2 the layout rule takes over from LOW_GAIN.
    case_edge("edge_min_pnr", plain, cfg, cfg_knob("MIN_PNR", plain.pulses / 2, &RelayConfig::min_pnr),
              kVerdictLowGain);
    case_edge("edge_sts_peak_power", plain, cfg,
              Knob{"STS peak power", 0, int64_t(plain.sts.peak_power),
                   [](int64_t v, RelayFrame &f, RelayConfig &) { f.sts.peak_power = uint64_t(v); }},
              kVerdictLowGain);

    s = benign;
    s.pre_fp_scale = 2;
    case_edge("edge_power_lo", make_frame(s, rng), cfg, cfg_knob("POWER_LO", 255, &RelayConfig::power_lo),
              1u << (4 + kCheckPower));
    s.pre_fp_scale = 0.5;
    case_edge("edge_power_hi", make_frame(s, rng), cfg, cfg_knob("POWER_HI", 255, &RelayConfig::power_hi),
              1u << (4 + kCheckPower));

    // Instant tap amplitude, one unit either side of the band's upper end
    RelayTrace trace;
    relay_model(plain, cfg, &trace);
    int instant = trace.instant;
    case_edge("edge_instant_tap", plain, cfg, instant_knob(plain, instant), 1u << (4 + kCheckPower));

    // Spacing rule: the strongest neighbour at half the instant's power
    // fails up to SPACE_MARGIN 10 at 4,096 pulses.
    RelayConfig spacing = spacing_config();
    RelayFrame train = incoherent_frame(true, rng, 0);
    relay_model(train, spacing, &trace);
    int at = trace.instant;
    uint64_t p_at = uint64_t(power(train.taps[at]));
    train.taps[at - 16].i = std::llround(std::sqrt(p_at / 2.0));
    train.taps[at - 16].q = 0;
    case_edge("edge_space_margin", train, spacing,
              cfg_knob("SPACE_MARGIN", 15, &RelayConfig::space_margin), 1u << (4 + kCheckPower));
    case_edge("edge_space_count", train, spacing, cfg_knob("SPACE_COUNT", 15, &RelayConfig::space_count),
              1u << (4 + kCheckPower));
    // The neighbour moved to the last spacing read at reset
    RelayFrame far = incoherent_frame(true, rng, 0);
    relay_model(far, spacing, &trace);
    at = trace.instant;
    far.taps[at - 16 * 6].i = std::llround(std::sqrt(double(power(far.taps[at])) / 2.0));
    case_edge("edge_space_count_far", far, spacing, cfg_knob("SPACE_COUNT", 15, &RelayConfig::space_count),
              1u << (4 + kCheckPower));
    case_edge("edge_neighbour_tap", train, spacing,
              Knob{"neighbour tap I", 0, std::llround(std::sqrt(p_at / 2.0)),
                   [at](int64_t v, RelayFrame &f, RelayConfig &) {
                     f.taps[at - 16].i = v;
                     f.taps[at - 16].q = 0;
                   }},
              1u << (4 + kCheckPower));
    // A neighbour 8 times the predicted STS noise counts from SPACE_MULT 128 down.
    RelayFrame faint = incoherent_frame(true, rng, 0);
    relay_model(faint, spacing, &trace);
    at = trace.instant;
    unsigned weight = 0;
    for (int c : faint.code) weight += c != 0;
    double noise = double(faint.pre.noise) * faint.pulses / (double(faint.acc_syms) * weight);
    faint.taps[at - 16].i = std::llround(std::sqrt(8 * noise));
    faint.taps[at - 16].q = 0;
    case_edge("edge_space_mult", faint, spacing, cfg_knob("SPACE_MULT", 255, &RelayConfig::space_mult),
              1u << (4 + kCheckPower));

    // Depth, by the STS floor and by the pulse count
    // The depth rule applies only with the preamble first path more than
    // FP_DIFF ahead of the STS first path.
    s = benign;
    s.snr_db = 25;
    s.pre_shift = -200;
    RelayFrame floor_deep = make_frame(s, rng);
    floor_deep.pre.fp_power = floor_deep.pre.peak_power / 50;
    case_edge("edge_depth_floor", floor_deep, cfg, cfg_knob("DEPTH", 65535, &RelayConfig::depth), kVerdictStsShort);
    case_edge("edge_depth_pre_fp_power", floor_deep, cfg,
              Knob{"preamble first-path power", 0, int64_t(floor_deep.pre.peak_power),
                   [](int64_t v, RelayFrame &f, RelayConfig &) { f.pre.fp_power = uint64_t(v); }},
              kVerdictStsShort);
    case_edge("edge_depth_gap", floor_deep, cfg, cfg_knob("FP_DIFF", 4000, &RelayConfig::fp_diff),
              kVerdictStsShort);
    s = benign;
    s.snr_db = 45;
    s.pulses = 256;
    s.pre_shift = -200;
    RelayFrame few = make_frame(s, rng);
    few.pre.fp_power = few.pre.peak_power / 50;
    case_edge("edge_depth_pulses", few, cfg, cfg_knob("DEPTH", 65535, &RelayConfig::depth), kVerdictStsShort);

    s = benign;
    s.sym_samples = 64;
    s.extra = {{60, 5}};
    case_edge("edge_alias_mult", make_frame(s, rng), cfg, cfg_knob("ALIAS_MULT", 255, &RelayConfig::alias_mult),
              kVerdictAliased);
    case_edge("edge_alias_guard", make_frame(s, rng), cfg, cfg_knob("ALIAS_GUARD", 64, &RelayConfig::alias_guard),
              kVerdictAliased);

    case_edge("edge_early_len", plain, cfg, cfg_knob("EARLY_LEN", 255, &RelayConfig::early_len),
              1u << kCheckEarly);
    s = benign;
    s.extra = {{-9, 150}, {-10, 150}, {-11, 150}};
    RelayFrame early = make_frame(s, rng);
    case_edge("edge_early_guard", early, cfg, cfg_knob("EARLY_GUARD", 255, &RelayConfig::early_guard),
              1u << (4 + kCheckEarly));

    // Vouching: the instant tap against the STS first-path power, and DEPTH
    // against the STS floor with the direct path 7.5 dB under the reflection
    // in the STS and level with the peak in the preamble, so that the depth
    // rule stays off up to the edge
    RelayFrame vouch = vouch_frame(rng, 6, 6);
    relay_model(vouch, cfg, &trace);
    int vouch_at = trace.instant;
    case_edge("edge_vouch_instant_tap", vouch, cfg, instant_knob(vouch, vouch_at), 1u << (4 + kCheckFpDiff));
    case_edge("edge_vouch_depth", vouch_frame(rng, 7.5, 0), cfg, cfg_knob("DEPTH", 45000, &RelayConfig::depth),
              1u << (4 + kCheckFpDiff));

    RelayFrame sfd = make_frame(benign, rng);
    sfd.sfd_offset_hit = true;
    case_edge("edge_sfd_offset", sfd, cfg,
              Knob{"sfd_offset", 0, 31, [](int64_t v, RelayFrame &f, RelayConfig &) { f.sfd_offset = unsigned(v); }},
              kVerdictSfdLate);

    // Review case D8: 128 pulses keep the STS peak at most 64 over its noise.
    s = benign;
    s.pulses = 128;
    case_edge("edge_min_pnr_layout_d8", make_frame(s, rng), cfg, cfg_knob("MIN_PNR", 200, &RelayConfig::min_pnr),
              kVerdictStsShort | kVerdictLowGain | kVerdictPass);
  }

  case_registers();
  case_first_cycle();
  case_abort_ignored();
  case_sts_done_ignored();
  case_reset("reset_mid_job", 2);
  case_reset("reset_one_cycle_mid_job", 1);
  case_budget();
  case_random("random_frames", 300, 77, 5);
  case_extremes("random_field_extremes", 200, 88);

  std::printf("%d passed, %d failed\n", passed, failed);
  return 0;
}
