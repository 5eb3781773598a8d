#include <algorithm>
#include <cstdlib>
#include <functional>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veu_fp_tb.h"
#include "eu_model_fp.h"
#include "eu_model_fp_double.h"
#include "fp_sts_cir.h"
#include "verilated.h"

using namespace eu;
using cdouble = std::complex<double>;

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

// SYNTHETIC CIR
// Raised-cosine chip pulse, roll-off 0.5, with t in chips.
double raised_cosine(double t) {
  const double beta = 0.5;
  if (std::fabs(t) < 1e-9) return 1.0;
  if (std::fabs(std::fabs(t) - 1.0 / (2 * beta)) < 1e-9) return M_PI / 4 * std::sin(M_PI * t) / (M_PI * t);
  return std::sin(M_PI * t) / (M_PI * t) * std::cos(M_PI * beta * t) / (1 - 4 * beta * beta * t * t);
}

struct Path {
  double delay;  // samples from index 0
  cdouble gain;
};

struct Job {
  FpJob job;
  std::vector<cdouble> exact;  // before quantization
  std::vector<Cplx> taps;
  std::vector<int> order;
  FpResult expected;
  FpTrace trace;
  FpDoubleResult reference;
  double truth = -1;  // true first path in units, if known
  std::string label;
};

std::vector<cdouble> make_cir(int size, bool cyclic, const std::vector<Path> &paths, double sigma, Rng &rng) {
  std::vector<cdouble> cir(size);
  for (int i = 0; i < size; i++) {
    cdouble value = 0;
    for (auto &p : paths) {
      if (cyclic) {
        for (int wrap = -3; wrap <= 3; wrap++) value += p.gain * raised_cosine((i - p.delay + wrap * size) / 2.0);
      } else {
        value += p.gain * raised_cosine((i - p.delay) / 2.0);
      }
    }
    cir[i] = value + cdouble(sigma * rng.gauss(), sigma * rng.gauss());
  }
  return cir;
}

void finish_job(Job &j, Rng &rng) {
  int size = j.job.size;
  int64_t limit = sat_max(kTapBits);
  j.taps.resize(size);
  for (int i = 0; i < size; i++) {
    j.taps[i].i = std::clamp<int64_t>(std::llround(j.exact[i].real()), -limit, limit);
    j.taps[i].q = std::clamp<int64_t>(std::llround(j.exact[i].imag()), -limit, limit);
  }
  if (j.job.src == CirSource::pre) {
    j.order = pcir_stream_order(size, j.job.cfg);
  } else {
    FpWindow w = fp_window(j.job);
    std::vector<int> rest;
    j.order.clear();
    for (int i = 0; i < size; i++) (w.in_tail(i, j.job) ? j.order : rest).push_back(i);

    // A shuffled order is only allowed while the guard is off.
    if (j.job.cfg.sidelobe_shift == 0)
      for (size_t n = rest.size(); n > 1; n--) std::swap(rest[n - 1], rest[rng.next() % n]);
    j.order.insert(j.order.end(), rest.begin(), rest.end());
  }
  j.expected = fp_model(j.job, j.taps, &j.trace);
  j.reference = fp_double_model(j.job, j.exact);
}

Job pre_job(int size, std::vector<Path> paths, double sigma, unsigned thresh, unsigned bound, Rng &rng,
            unsigned shift = 4) {
  Job j;
  j.job.src = CirSource::pre;
  j.job.size = size;
  int tail_log2 = 4;
  while ((1 << (tail_log2 + 1)) <= size / 4) tail_log2++;
  j.job.cfg = FpConfig{thresh, bound, unsigned(size / 2 - (1 << tail_log2) / 2), unsigned(tail_log2), shift};
  j.exact = make_cir(size, true, paths, sigma, rng);
  finish_job(j, rng);
  return j;
}

Job sts_job(int size, std::vector<Path> paths, double sigma, unsigned thresh, unsigned bound, Rng &rng,
            unsigned shift = 4) {
  Job j;
  j.job.src = CirSource::sts;
  j.job.size = size;
  j.job.cfg = FpConfig{thresh, bound, 0, 5, shift};
  j.exact = make_cir(size, false, paths, sigma, rng);
  finish_job(j, rng);
  return j;
}

// SOURCES AND BENCH
constexpr int kArmCycles = 530;  // longest code sidelobe sweep, L = 128, and its pipeline

struct Outcome {
  int errors = 0;
  std::vector<std::string> notes;
  void fail(const std::string &text) {
    if (errors < 12) notes.push_back(text);
    errors++;
  }
};

enum class Phase { idle, offer, stream, reads, wait_done };

struct Source {
  std::deque<Job> queue;
  Job current;
  Phase phase = Phase::idle;
  int delay = 0;  // cycles before the next offer
  uint64_t offer_cycle = 0;
  size_t sent = 0;
  bool tap_present = false;
  std::vector<int> reads;
  std::deque<std::pair<int, uint64_t>> answers;  // address, due cycle
  uint64_t tap_open = 0;  // first cycle tap_ready must be high
  bool stream_done = false;
  uint64_t last_tap_cycle = 0;
  bool rd_ready = false;  // decided once per cycle
};

struct Settings {
  double tap_rate = 1.0;     // chance a tap is presented when possible
  double rd_ready_rate = 1.0;
  int rd_latency_max = 1;
  int rd_latency_min = 1;
  int offer_gap_max = 40;
};

class Bench {
 public:
  Bench(const Settings &s, uint64_t seed) : set_(s), rng_(seed * 977 + 5) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Veu_fp_tb>(ctx_.get());
  }
  ~Bench() { dut_->final(); }

  Source src[2];
  FpContext context;  // code and STS layout for every job of this bench
  Outcome out;
  std::vector<Job> finished;
  std::vector<uint64_t> latency;  // tap_last to result
  int mismatches = 0;             // results that differ from the bit-true model

  void run(uint64_t limit) {
    for (int n = 0; n < 4; n++) cycle(true);

    // Arm, then leave the code sidelobe unit the longest sweep before any offer.
    hold_ = true;
    arm_ = true;
    cycle(false);
    arm_ = false;
    for (int n = 0; n < kArmCycles; n++) cycle(false);
    hold_ = false;
    uint64_t start = cycle_;
    while (!(src[0].queue.empty() && src[1].queue.empty() && src[0].phase == Phase::idle &&
             src[1].phase == Phase::idle && in_flight_.empty())) {
      cycle(false);
      if (cycle_ - start > limit) {
        out.fail("watchdog: " + std::to_string(limit) + " cycles passed");
        return;
      }
    }
  }

 private:
  void drive(int s, bool reset, bool again = false) {
    Source &so = src[s];
    bool job_valid = false;
    if (!again && !reset && !hold_ && so.phase == Phase::idle && !so.queue.empty()) {
      if (so.delay > 0) {
        so.delay--;
      } else {
        so.current = so.queue.front();
        so.queue.pop_front();
        so.phase = Phase::offer;
        so.offer_cycle = cycle_;
        so.sent = 0;
        so.tap_present = false;
        so.reads.clear();
        so.answers.clear();
        so.stream_done = false;
      }
    }
    job_valid = so.phase == Phase::offer;
    const FpJob &job = so.current.job;
    bool tap_valid = false;
    int idx = 0;
    Cplx tap;
    bool last = false;
    if (so.phase == Phase::stream && so.sent < so.current.order.size()) {
      if (!so.tap_present && !again) so.tap_present = rng_.chance(set_.tap_rate);
      if (so.tap_present) {
        tap_valid = true;
        idx = so.current.order[so.sent];
        tap = so.current.taps[idx];
        last = so.sent + 1 == so.current.order.size();
      }
    }
    if (!again) so.rd_ready = !reset && so.phase == Phase::reads && rng_.chance(set_.rd_ready_rate);
    bool rd_ready = so.rd_ready;
    bool data_valid = false;
    Cplx data;
    if (!so.answers.empty() && so.answers.front().second <= cycle_) {
      data_valid = true;
      data = so.current.taps[so.answers.front().first];
    }
    auto mask = [](int64_t v) { return uint32_t(v) & 0x0FFFFFFFu; };
    dut_->arm = arm_;
    dut_->code_len = unsigned(context.code.size());
    dut_->delta_log2 = unsigned(context.delta_log2);
    for (int w = 0; w < 8; w++) dut_->code[w] = 0;
    for (size_t e = 0; e < context.code.size(); e++) {
      const uint32_t trit = context.code[e] > 0 ? 1u : context.code[e] < 0 ? 3u : 0u;
      dut_->code[e / 16] |= trit << (2 * (e % 16));
    }
    dut_->sts_segs = unsigned(context.sts_segs);
    dut_->sts_spacing8 = context.sts_spacing8;
    dut_->sts_seg_kchips = unsigned(context.sts_kchips) & 0xFF;
    if (s == 0) {
      dut_->pre_job_valid = job_valid;
      dut_->pre_job_src = job_valid ? unsigned(job.src) : 0;
      dut_->pre_job_size = job.size;
      dut_->pre_job_thresh_mult = job.cfg.thresh_mult;
      dut_->pre_job_sidelobe_shift = job.cfg.sidelobe_shift;
      dut_->pre_job_floor_margin = job.floor_margin;
      dut_->pre_job_bound = job.cfg.bound;
      dut_->pre_job_tail_start = job.cfg.tail_start;
      dut_->pre_job_tail_log2 = job.cfg.tail_log2;
      dut_->pre_tap_valid = tap_valid;
      dut_->pre_tap_idx = idx;
      dut_->pre_tap_i = mask(tap.i);
      dut_->pre_tap_q = mask(tap.q);
      dut_->pre_tap_last = last;
      dut_->pre_rd_ready = rd_ready;
      dut_->pre_rd_data_valid = data_valid;
      dut_->pre_rd_data_i = mask(data.i);
      dut_->pre_rd_data_q = mask(data.q);
    } else {
      dut_->sts_job_valid = job_valid;
      dut_->sts_job_src = job_valid ? unsigned(job.src) : 1;
      dut_->sts_job_size = job.size;
      dut_->sts_job_thresh_mult = job.cfg.thresh_mult;
      dut_->sts_job_sidelobe_shift = job.cfg.sidelobe_shift;
      dut_->sts_job_floor_margin = job.floor_margin;
      dut_->sts_job_bound = job.cfg.bound;
      dut_->sts_job_tail_start = job.cfg.tail_start;
      dut_->sts_job_tail_log2 = job.cfg.tail_log2;
      dut_->sts_tap_valid = tap_valid;
      dut_->sts_tap_idx = idx;
      dut_->sts_tap_i = mask(tap.i);
      dut_->sts_tap_q = mask(tap.q);
      dut_->sts_tap_last = last;
      dut_->sts_rd_ready = rd_ready;
      dut_->sts_rd_data_valid = data_valid;
      dut_->sts_rd_data_i = mask(data.i);
      dut_->sts_rd_data_q = mask(data.q);
    }
  }

  struct Port {
    bool job_ready, job_done, tap_ready, rd_valid, job_valid, tap_valid, tap_last, rd_ready, data_valid;
    int rd_addr;
  };

  Port port(int s) {
    if (s == 0)
      return {bool(dut_->pre_job_ready), bool(dut_->pre_job_done), bool(dut_->pre_tap_ready), bool(dut_->pre_rd_valid),
              bool(dut_->pre_job_valid), bool(dut_->pre_tap_valid), bool(dut_->pre_tap_last), bool(dut_->pre_rd_ready),
              bool(dut_->pre_rd_data_valid), int(dut_->pre_rd_addr)};
    return {bool(dut_->sts_job_ready), bool(dut_->sts_job_done), bool(dut_->sts_tap_ready), bool(dut_->sts_rd_valid),
            bool(dut_->sts_job_valid), bool(dut_->sts_tap_valid), bool(dut_->sts_tap_last), bool(dut_->sts_rd_ready),
            bool(dut_->sts_rd_data_valid), int(dut_->sts_rd_addr)};
  }

  void cycle(bool reset) {
    dut_->rst_n = !reset;
    drive(0, reset);
    drive(1, reset);
    dut_->clk = 0;
    dut_->eval();

    // Zero-latency answers
    for (int s = 0; s < 2; s++) {
      Source &so = src[s];
      Port p = port(s);
      if (!reset && p.rd_valid && p.rd_ready && so.answers.empty() && !p.data_valid &&
          rng_.range(set_.rd_latency_min, set_.rd_latency_max) == 0) {
        so.answers.push_back({p.rd_addr % so.current.job.size, cycle_});
        drive(s, reset, true);
        dut_->eval();
        zero_latency_[s] = true;
      } else {
        zero_latency_[s] = false;
      }
    }
    if (!reset) observe();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  void observe() {
    // RESULT
    bool res = dut_->res_valid;
    FpResult seen;
    seen.src = CirSource(dut_->res_src);
    seen.found = dut_->res_found;
    seen.first_path = dut_->res_first_path;
    seen.peak_idx = dut_->res_peak_idx;
    seen.peak_power = dut_->res_peak_power;
    seen.fp_power = dut_->res_fp_power;
    seen.noise = dut_->res_noise;

    for (int s = 0; s < 2; s++) {
      Source &so = src[s];
      Port p = port(s);
      std::string name = s == 0 ? "pre" : "sts";

      // JOB
      if (p.job_ready && !in_flight_.empty()) out.fail(name + " job_ready while a job is in flight");
      if (so.phase == Phase::offer && p.job_ready) {
        accepted(s);
        so.phase = Phase::stream;
        so.tap_open = cycle_ + 2;
      }

      // TAPS
      bool open = so.phase == Phase::stream && !so.stream_done && cycle_ >= so.tap_open;
      if (p.tap_ready != open)
        out.fail(name + " tap_ready " + (p.tap_ready ? "high" : "low") + " at " + std::to_string(cycle_));
      if (so.phase == Phase::stream && p.tap_valid && p.tap_ready) {
        if (std::getenv("FP_TRACE") && so.sent < 1100)
          std::printf("cycle %llu: %s tap %d\n", (unsigned long long)cycle_, name.c_str(), so.current.order[so.sent]);
        so.sent++;
        so.tap_present = false;
        if (p.tap_last) {
          so.stream_done = true;
          so.phase = Phase::reads;
          so.last_tap_cycle = cycle_;
        }
      }

      // READS
      if (p.rd_valid && so.phase != Phase::reads) out.fail(name + " rd_valid outside the read phase");
      if (p.data_valid && !so.answers.empty() && so.answers.front().second <= cycle_) so.answers.pop_front();
      if (so.phase == Phase::reads && p.rd_valid && p.rd_ready) {
        so.reads.push_back(p.rd_addr);
        if (!zero_latency_[s]) {
          uint64_t due = cycle_ + std::max(1, rng_.range(set_.rd_latency_min, set_.rd_latency_max));
          if (!so.answers.empty()) due = std::max(due, so.answers.back().second + 1);
          so.answers.push_back({p.rd_addr % so.current.job.size, due});
        }
      }

      // DONE
      bool mine = res && !in_flight_.empty() && in_flight_.front() == s;
      if (p.job_done != mine) out.fail(name + " job_done " + (p.job_done ? "without" : "missing with") + " its result");
    }

    bool pre_valid = dut_->csr_pre_fp_valid;
    if (res) {
      if (in_flight_.empty()) {
        out.fail("result without a job");
        return;
      }
      int s = in_flight_.front();
      in_flight_.pop_front();
      Source &so = src[s];
      Job &j = so.current;
      if (seen != j.expected) {
        mismatches++;
        char text[400];
        std::snprintf(text, sizeof text,
                      "%s: found %d/%d first_path %u/%u peak %u/%u peak_power %llu/%llu fp_power %llu/%llu noise %llu/%llu (seen/model)",
                      j.label.c_str(), seen.found, j.expected.found, seen.first_path, j.expected.first_path, seen.peak_idx,
                      j.expected.peak_idx, (unsigned long long)seen.peak_power, (unsigned long long)j.expected.peak_power,
                      (unsigned long long)seen.fp_power, (unsigned long long)j.expected.fp_power,
                      (unsigned long long)seen.noise, (unsigned long long)j.expected.noise);
        out.fail(text);
      }
      if (seen.src != j.job.src) out.fail("result src differs from the job");
      if (j.job.context.code != context.code || j.job.context.delta_log2 != context.delta_log2 ||
          j.job.context.sts_segs != context.sts_segs ||
          j.job.context.sts_kchips != context.sts_kchips || j.job.context.sts_spacing8 != context.sts_spacing8)
        out.fail(j.label + ": job modelled with another code or STS layout than the bench drives");

      // Read addresses as a set
      std::vector<int> want = j.trace.reads, got = so.reads;
      std::sort(want.begin(), want.end());
      std::sort(got.begin(), got.end());
      if (got != want) out.fail(j.label + ": neighbourhood reads differ from f0-1 to f0+5");
      if (!so.answers.empty()) out.fail(j.label + ": result before every read was answered");

      bool pre = s == 0;
      if (pre_valid != pre) out.fail("csr.pre_fp_valid does not follow the preamble result");
      if (pre && pre_valid) {
        FpResult c;
        c.src = CirSource(dut_->csr_pre_fp_src);
        c.found = dut_->csr_pre_fp_found;
        c.first_path = dut_->csr_pre_fp_first_path;
        c.peak_idx = dut_->csr_pre_fp_peak_idx;
        c.peak_power = dut_->csr_pre_fp_peak_power;
        c.fp_power = dut_->csr_pre_fp_fp_power;
        c.noise = dut_->csr_pre_fp_noise;
        if (c != seen) out.fail("csr.pre_fp differs from res.result");
      }
      latency.push_back(cycle_ - so.last_tap_cycle);
      finished.push_back(j);
      finished.back().expected = seen;  // keep what the engine said for the statistics
      so.phase = Phase::idle;
      so.delay = rng_.range(0, set_.offer_gap_max);
    } else if (pre_valid) {
      out.fail("csr.pre_fp_valid without a result");
    }
  }

  void accepted(int s) {
    // Arrival order: the other source must not have been waiting longer.
    int other = 1 - s;
    if (src[other].phase == Phase::offer) {
      uint64_t mine = src[s].offer_cycle, theirs = src[other].offer_cycle;
      if (theirs < mine || (theirs == mine && other == 0))
        out.fail(std::string("job of ") + (s == 0 ? "pre" : "sts") + " taken ahead of an earlier one");
      if (port(other).job_ready) out.fail("job_ready on both sources");
    }
    in_flight_.push_back(s);
    if (std::getenv("FP_TRACE"))
      std::printf("cycle %llu: %s job %s size %d tail %u/%u bound %u\n", (unsigned long long)cycle_, s ? "sts" : "pre",
                  src[s].current.label.c_str(), src[s].current.job.size, src[s].current.job.cfg.tail_start,
                  src[s].current.job.cfg.tail_log2, src[s].current.job.cfg.bound);
  }

  Settings set_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Veu_fp_tb> dut_;
  uint64_t cycle_ = 0;
  bool hold_ = false;
  bool arm_ = false;
  std::deque<int> in_flight_;
  bool zero_latency_[2] = {false, false};
};

// CASES
int passed = 0, failed = 0;

void report(const std::string &name, const Outcome &out, const std::vector<std::string> &info = {}) {
  bool pass = out.errors == 0;
  std::printf("%s: %s (%d errors)\n", pass ? "PASS" : "FAIL", name.c_str(), out.errors);
  for (auto &n : info) std::printf("    %s\n", n.c_str());
  for (auto &n : out.notes) std::printf("    %s\n", n.c_str());
  std::fflush(stdout);
  (pass ? passed : failed)++;
}

double wrap_diff(double a, double b, int size, bool cyclic) {
  double d = a - b;
  if (cyclic) {
    double span = 64.0 * size;
    while (d > span / 2) d -= span;
    while (d < -span / 2) d += span;
  }
  return d;
}

const int kSizes[] = {60, 124, 128, 252, 256, 508, 512, 1016, 1024};
const double kTenPicoseconds = 10.0 / 15.65;  // in time units

Job explicit_job(CirSource src, int size, const FpConfig &cfg, const std::vector<Cplx> &taps, Rng &rng) {
  Job j;
  j.job.src = src;
  j.job.size = size;
  j.job.cfg = cfg;
  j.exact.resize(size);
  for (int i = 0; i < size; i++) j.exact[i] = cdouble(double(taps[i].i), double(taps[i].q));
  finish_job(j, rng);
  return j;
}

double sigma_for(double amplitude, double peak_to_noise_db) {
  return amplitude / std::sqrt(2.0) / std::pow(10.0, peak_to_noise_db / 20);
}

// Random single and multipath frames, checked bit-true and against the double model.
void case_random(const std::string &name, int frames, bool multipath, const Settings &set, uint64_t seed, bool stats,
                 double amp_log2_low = 16) {
  Rng rng(seed);
  Bench bench(set, seed);
  for (int f = 0; f < frames; f++) {
    int size = kSizes[rng.range(0, 8)];
    double amp = std::pow(2.0, amp_log2_low + (20 - amp_log2_low) * rng.uniform());
    double snr_db = 25 + 15 * rng.uniform();
    double sigma = sigma_for(amp, snr_db);
    double ref = size - kD0Samples + rng.uniform() * 2 - 1;
    unsigned shift = unsigned(rng.range(0, 7));
    std::vector<Path> paths{{ref, std::polar(amp, 2 * M_PI * rng.uniform())}};
    if (multipath)
      for (int r = rng.range(2, 3); r > 0; r--)
        paths.push_back({ref + rng.range(3, 30) + rng.uniform(), std::polar(amp * (0.2 + 0.6 * rng.uniform()), 2 * M_PI * rng.uniform())});
    bool sts = rng.chance(0.3);
    Job j;
    if (sts) {
      int sts_size = rng.chance(0.5) ? 256 : 128;
      double start = 40 + rng.uniform() * (sts_size - 90);
      for (auto &p : paths) p.delay += start - ref;
      j = sts_job(sts_size, paths, sigma, unsigned(rng.range(200, 255)), unsigned(rng.range(4, 80)), rng, shift);
      j.truth = 64 * start;
    } else {
      j = pre_job(size, paths, sigma, unsigned(rng.range(200, 255)), unsigned(rng.range(8, std::min(size - 1, 200))), rng,
                  shift);
      j.truth = 64 * ref;
    }
    j.label = name + " frame " + std::to_string(f);
    bench.src[sts ? 1 : 0].queue.push_back(j);
  }
  bench.run(200000ull * frames);

  // FIXED POINT AGAINST DOUBLE
  std::vector<std::string> info;
  int close = 0, count = 0, same_crossing = 0, guarded = 0, dropped_frames = 0;
  double sum_sq[3] = {0, 0, 0};
  int class_count[3] = {0, 0, 0};
  std::vector<std::string> apart;
  for (auto &j : bench.finished) {
    bool cyclic = j.job.src == CirSource::pre;
    double d = wrap_diff(j.expected.first_path, j.reference.first_path, j.job.size, cyclic);
    if (std::fabs(d) <= kTenPicoseconds) close++;
    count++;
    bool same = j.trace.crossing == j.reference.crossing && j.expected.found == j.reference.found &&
                j.trace.top == j.reference.top;
    if (same) same_crossing++;
    if (!same || std::fabs(d) > kTenPicoseconds) {
      char text[200];
      std::snprintf(text, sizeof text, "%s: shift %u, f0 %d/%d, m %d/%d, first path %.2f/%.2f units (fixed/double)",
                    j.label.c_str(), j.job.cfg.sidelobe_shift, j.trace.crossing, j.reference.crossing, j.trace.top,
                    j.reference.top, double(j.expected.first_path), j.reference.first_path);
      if (apart.size() < 4) apart.push_back(text);
    }
    if (j.job.cfg.sidelobe_shift != 0) guarded++;
    if (j.trace.dropped_below_peak > 0) dropped_frames++;
    int cls = j.job.cfg.sidelobe_shift == 0 ? 0 : j.job.cfg.sidelobe_shift <= 5 ? 1 : 2;
    double t = wrap_diff(j.expected.first_path, j.truth, j.job.size, cyclic);
    sum_sq[cls] += t * t;
    class_count[cls]++;
  }
  info.push_back(std::to_string(bench.mismatches) + " results differ from the bit-true model");
  if (count != frames) bench.out.fail("results " + std::to_string(count) + " of " + std::to_string(frames));
  char text[240];
  std::snprintf(text, sizeof text, "%d of %d first paths within 10 ps of the double model (%.1f%%), %d with the same f0, m and found",
                close, count, count ? 100.0 * close / count : 0.0, same_crossing);
  info.push_back(text);
  std::snprintf(text, sizeof text, "%d frames with the guard on, %d with a crossing from lo to p dropped by it", guarded,
                dropped_frames);
  info.push_back(text);
  const char *classes[3] = {"shift 0", "shift 1 to 5", "shift 6 to 7"};
  for (int c = 0; c < 3; c++) {
    if (!class_count[c]) continue;
    std::snprintf(text, sizeof text, "RMS to the true path with %s: %.2f units over %d frames", classes[c],
                  std::sqrt(sum_sq[c] / class_count[c]), class_count[c]);
    info.push_back(text);
  }
  for (auto &a : apart) info.push_back(a);
  if (stats && count && close < 0.98 * count) bench.out.fail("fewer than 98% of first paths within 10 ps of the double model");
  if (stats && (guarded == 0 || guarded == count)) bench.out.fail("random shifts did not cover the guard both on and off");
  report(name, bench.out, info);
}

// Directed channels.
void case_directed(const std::string &name, std::vector<Job> jobs, const Settings &set, uint64_t seed,
                   std::function<void(const Job &, Outcome &)> extra = nullptr) {
  Bench bench(set, seed);
  for (auto &j : jobs) bench.src[j.job.src == CirSource::pre ? 0 : 1].queue.push_back(j);
  bench.run(100000ull * jobs.size());
  if (bench.finished.size() != jobs.size()) bench.out.fail("results " + std::to_string(bench.finished.size()) + " of " + std::to_string(jobs.size()));
  std::vector<std::string> info{std::to_string(bench.mismatches) + " results differ from the bit-true model"};
  for (auto &j : bench.finished) {
    char text[240];
    std::snprintf(text, sizeof text, "%s: shift %u, found %d first_path %.2f samples (double %.2f), peak %u", j.label.c_str(),
                  j.job.cfg.sidelobe_shift, j.expected.found, j.expected.first_path / 64.0, j.reference.first_path / 64.0,
                  j.expected.peak_idx);
    info.push_back(text);
    if (extra) extra(j, bench.out);
  }
  report(name, bench.out, info);
}


// Explicit taps at the edges of the guard rule, with every window tap crossing.
void case_guard_edges(const Settings &set) {
  Rng rng(71);
  const int64_t full = (int64_t(1) << 27) - 1;
  std::vector<Job> jobs;
  std::vector<int> want;  // expected f0 per job

  auto add = [&](const std::string &label, CirSource src, int size, FpConfig cfg,
                 std::vector<std::pair<int, Cplx>> marks, int f0) {
    std::vector<Cplx> taps(size, Cplx{1, 0});
    for (auto &[index, value] : marks) taps[index] = value;
    Job j = explicit_job(src, size, cfg, taps, rng);
    j.label = label;
    jobs.push_back(j);
    want.push_back(f0);
  };

  // Preamble at N = 124 with the tail at 0 to 15, the window from 36 and the peak at 76
  FpConfig pre{0, 40, 0, 4, 4};
  add("ratio exactly 2^s keeps the tap", CirSource::pre, 124, pre, {{76, {100000, 0}}, {36, {10, 0}}, {38, {40, 0}}}, 36);
  add("ratio above 2^s drops the tap", CirSource::pre, 124, pre, {{76, {100000, 0}}, {36, {10, 0}}, {38, {40, 1}}}, 38);
  FpConfig off = pre;
  off.sidelobe_shift = 0;
  add("guard off keeps the tap", CirSource::pre, 124, off, {{76, {100000, 0}}, {36, {10, 0}}, {38, {40, 1}}}, 36);
  FpConfig wide = pre;
  wide.sidelobe_shift = 15;
  add("shift 15 on a full-scale tap", CirSource::pre, 124, wide, {{36, {full, 0}}, {37, {full, full}}}, 36);
  add("shift 15, ratio exactly 2^15", CirSource::pre, 124, wide, {{36, {1 << 19, 0}}, {39, {1 << 26, 1 << 26}}}, 36);
  add("shift 15, ratio above 2^15", CirSource::pre, 124, wide, {{36, {1 << 19, 0}}, {39, {1 << 26, (1 << 26) + 1}}}, 39);

  // STS at N = 128 with a strong tap after four weak ones
  FpConfig sts{0, 44, 40, 3, 4};
  add("tail tap outside the guard", CirSource::sts, 128, sts,
      {{80, {100000, 0}}, {36, {10, 0}}, {37, {10, 0}}, {38, {10, 0}}, {39, {10, 0}}, {40, {1000, 0}}}, 36);
  FpConfig moved = sts;
  moved.tail_start = 100;
  add("window tap inside the guard", CirSource::sts, 128, moved,
      {{80, {100000, 0}}, {36, {10, 0}}, {37, {10, 0}}, {38, {10, 0}}, {39, {10, 0}}, {40, {1000, 0}}}, 40);

  // The fourth tap needs a ratio of 2^(s + 4)
  add("fourth tap at 2^(s + 4) keeps the tap", CirSource::pre, 124, pre,
      {{76, {100000, 0}}, {36, {10, 0}}, {40, {160, 0}}}, 36);
  add("fourth tap above 2^(s + 4) drops the tap", CirSource::pre, 124, pre,
      {{76, {100000, 0}}, {36, {10, 0}}, {40, {160, 1}}}, 40);
  add("third tap above 2^s drops the tap", CirSource::pre, 124, pre,
      {{76, {100000, 0}}, {36, {10, 0}}, {39, {40, 1}}}, 39);

  for (size_t n = 0; n < jobs.size(); n++) jobs[n].truth = 64.0 * want[n];
  case_directed("guard_edges", jobs, set, 71, [](const Job &j, Outcome &out) {
    if (j.trace.crossing != int(j.truth / 64))
      out.fail(j.label + ": model f0 " + std::to_string(j.trace.crossing) + ", expected " + std::to_string(int(j.truth / 64)));
  });
}

// Job fields outside their natural range, as the engine limits them.
void case_job_limits(const Settings &set) {
  Rng rng(91);
  std::vector<Job> jobs;
  auto add = [&](const std::string &label, CirSource src, int size, FpConfig cfg, double delay) {
    double amp = 1 << 18;
    std::vector<cdouble> exact = make_cir(size, src == CirSource::pre, {{delay, std::polar(amp, 0.3)}}, sigma_for(amp, 35), rng);
    Job j;
    j.job.src = src;
    j.job.size = size;
    j.job.cfg = cfg;
    j.exact = exact;
    finish_job(j, rng);
    j.label = label;
    jobs.push_back(j);
  };

  add("bound and tail start above N", CirSource::pre, 124, FpConfig{255, 1023, 1000, 4, 4}, 76.2);
  add("tail longer than N", CirSource::pre, 60, FpConfig{255, 40, 20, 15, 4}, 12.4);
  add("every window tap crosses, guard off", CirSource::pre, 1024, FpConfig{0, 300, 100, 6, 0}, 976.3);
  add("every window tap crosses, guard on", CirSource::pre, 1024, FpConfig{0, 300, 100, 6, 4}, 976.3);
  add("tail covers the preamble CIR", CirSource::pre, 1024, FpConfig{255, 32, 0, 10, 4}, 976.0);
  add("tail covers the STS CIR", CirSource::sts, 128, FpConfig{255, 32, 0, 7, 4}, 60.0);

  case_directed("job_limits", jobs, set, 91, [](const Job &j, Outcome &out) {
    FpWindow w = fp_window(j.job);
    bool empty = true;
    for (int i = 0; i < j.job.size; i++)
      if (w.in_window(i, j.job)) empty = false;
    if (empty && (j.expected.found || j.expected.peak_power != 0 || int(j.expected.peak_idx) != w.start))
      out.fail(j.label + ": empty window not reported as peak at ws with power 0 and found 0");
    if (j.job.cfg.thresh_mult == 0 && j.job.cfg.sidelobe_shift == 0 &&
        (!j.expected.found || j.trace.crossing != j.trace.low))
      out.fail(j.label + ": with a zero multiple the crossing is not lo");
    if (j.job.cfg.bound >= unsigned(j.job.size) && w.start != 0) out.fail(j.label + ": window does not start at 0");
  });
}

// STS results that the relay checker depends on: no path in a noise-only CIR,
// and paths at both ends of the non-cyclic window.
void case_sts_edges(const Settings &set) {
  Rng rng(95);
  std::vector<Job> jobs;
  auto add = [&](const std::string &label, int size, FpConfig cfg, std::vector<Path> paths) {
    Job j;
    j.job.src = CirSource::sts;
    j.job.size = size;
    j.job.cfg = cfg;
    j.exact = make_cir(size, false, paths, paths.empty() ? 100 : sigma_for(1e6, 35), rng);
    finish_job(j, rng);
    j.label = label;
    jobs.push_back(j);
  };
  double amp = 1e6;
  add("noise only, 256 taps", 256, FpConfig{255, 80, 0, 5, 4}, {});
  add("noise only, 128 taps", 128, FpConfig{255, 80, 96, 5, 4}, {});
  add("path at tap 0", 256, FpConfig{255, 40, 200, 5, 4}, {{0.2, std::polar(amp, 0.3)}});
  add("path just before tap 0", 256, FpConfig{255, 40, 200, 5, 4}, {{-0.3, std::polar(amp, 1.1)}});
  add("path at the last tap of 256", 256, FpConfig{255, 40, 0, 5, 4}, {{255.2, std::polar(amp, 0.7)}});
  add("path at the last tap of 128", 128, FpConfig{255, 40, 0, 5, 4}, {{127.4, std::polar(amp, 2.0)}});

  case_directed("sts_relay_edges", jobs, set, 95, [](const Job &j, Outcome &out) {
    const std::string &l = j.label;
    if (l.rfind("noise only", 0) == 0 && j.expected.found)
      out.fail(l + ": model finds a path in noise");
    if (l.rfind("path", 0) == 0 && !j.expected.found) out.fail(l + ": model finds no path");
    if ((l == "path at tap 0" || l == "path just before tap 0") && j.expected.first_path > 64)
      out.fail(l + ": first path " + std::to_string(j.expected.first_path) + " units, expected below one sample");
    if (l.rfind("path at the last tap", 0) == 0 && j.expected.first_path < unsigned(64 * (j.job.size - 2)))
      out.fail(l + ": first path " + std::to_string(j.expected.first_path) + " units, expected in the last taps");
  });
}

// PEAK-RELATIVE FLOOR
std::vector<int> table_code(int length) {
  std::FILE *file = std::fopen("dv/tests/cases/codes.txt", "r");
  std::vector<int> code;
  if (!file) return code;
  char line[256];
  while (std::fgets(line, sizeof line, file)) {
    int l = 0;
    char text[200];
    if (std::sscanf(line, "%d %199s", &l, text) != 2 || l != length) continue;
    for (int e = 0; e < l; e++) code.push_back(text[e] == '+' ? 1 : text[e] == '-' ? -1 : 0);
  }
  std::fclose(file);
  return code;
}

// A path with the copies that the code's periodic autocorrelation leaves in the
// preamble CIR, one per code element of 2 delta samples.
std::vector<Path> with_copies(const std::vector<Path> &paths, const std::vector<int> &code, int delta) {
  const int length = int(code.size());
  std::vector<Path> all;
  auto correlation = [&](int k) {
    int sum = 0;
    for (int i = 0; i < length; i++) sum += code[size_t(i)] * code[size_t((i + k) % length)];
    return double(sum);
  };
  for (auto &p : paths)
    for (int k = 0; k < length; k++) all.push_back({p.delay - 2.0 * delta * k, p.gain * correlation(k) / correlation(0)});
  return all;
}

Job floor_pre_job(const std::vector<int> &code, int delta, std::vector<Path> paths, double sigma, unsigned margin,
                  unsigned shift, Rng &rng) {
  Job j;
  j.job.src = CirSource::pre;
  j.job.size = int(code.size()) * 2 * delta;
  j.job.floor_margin = margin;
  j.job.context.code = code;
  j.job.context.delta_log2 = delta == 2 ? 1 : delta == 4 ? 2 : delta == 8 ? 3 : delta == 16 ? 4 : 5;
  j.job.cfg = FpConfig{255, 64, 0, 4, shift};  // tail ahead of the window
  j.exact = make_cir(j.job.size, true, with_copies(paths, code, delta), sigma, rng);
  finish_job(j, rng);
  return j;
}

// STS CIR with the polarity sidelobes of M pulses every pulse spacing ahead of
// and behind the path, each a real Gaussian of power 1/M of the path.
Job floor_sts_job(const FpContext &context, std::vector<Path> paths, double sigma, unsigned margin, Rng &rng) {
  Job j;
  j.job.src = CirSource::sts;
  j.job.size = 256;
  j.job.floor_margin = margin;
  j.job.context = context;
  j.job.cfg = FpConfig{255, 120, 224, 5, 4};
  const double pulses = double(context.sts_segs) * context.sts_kchips * (context.sts_spacing8 ? 128 : 256);
  const int spacing = context.sts_spacing8 ? 16 : 8;
  std::vector<Path> all = paths;
  for (auto &p : paths)
    for (int k = -12; k <= 12; k++)
      if (k != 0) all.push_back({p.delay + spacing * k, p.gain * rng.gauss() / std::sqrt(pulses)});
  j.exact = make_cir(256, false, all, sigma, rng);
  finish_job(j, rng);
  return j;
}

void floor_bench(const std::string &name, std::vector<Job> jobs, const Settings &set, uint64_t seed,
                 std::function<void(const Job &, Outcome &)> extra) {
  Bench bench(set, seed);
  bench.context = jobs.front().job.context;
  for (auto &j : jobs) {
    if (j.job.src == CirSource::sts) {
      if (!bench.context.code.empty()) j.job.context.code = bench.context.code;
      j.job.context.delta_log2 = bench.context.delta_log2;
    }
    if (j.job.src == CirSource::pre) {
      j.job.context.sts_segs = bench.context.sts_segs;
      j.job.context.sts_kchips = bench.context.sts_kchips;
      j.job.context.sts_spacing8 = bench.context.sts_spacing8;
    }
    j.expected = fp_model(j.job, j.taps, &j.trace);
    j.reference = fp_double_model(j.job, j.exact);
    bench.src[j.job.src == CirSource::pre ? 0 : 1].queue.push_back(j);
  }
  bench.run(100000ull * jobs.size());
  if (bench.finished.size() != jobs.size())
    bench.out.fail("results " + std::to_string(bench.finished.size()) + " of " + std::to_string(jobs.size()));
  std::vector<std::string> info{std::to_string(bench.mismatches) + " results differ from the bit-true model"};
  for (auto &j : bench.finished) {
    char text[260];
    std::snprintf(text, sizeof text,
                  "%s: margin %u, floor level %d, %d crossings under it, found %d first_path %.2f samples (double %.2f), peak %u",
                  j.label.c_str(), j.job.floor_margin, j.trace.floor_level, j.trace.floored, j.expected.found,
                  j.expected.first_path / 64.0, j.reference.first_path / 64.0, j.expected.peak_idx);
    info.push_back(text);
    extra(j, bench.out);
  }
  report(name, bench.out, info);
}

// THRESHOLD OF THE LARGER BAR
// The crossing rule that held before the class means were taken off, on the
// raw taps: the larger of thresh_mult/16 times the differenced tail noise and
// 4 delta times the copy power of the lower tail half, then the guard and the
// peak-relative floor. Gives the first tap from lo that passes, or -1.
int larger_bar_crossing(const Job &j, double *bar = nullptr) {
  const FpJob &job = j.job;
  const int size = job.size, lag = 2 << job.context.delta_log2, tail = 1 << job.cfg.tail_log2;
  auto power = [&](int index) {
    const Cplx &t = j.taps[size_t((index % size + size) % size)];
    return double(t.i) * double(t.i) + double(t.q) * double(t.q);
  };
  double noise = 0, plain = 0;
  for (int q = 0; q < tail; q++) {
    const int i = (int(job.cfg.tail_start) + q) % size;
    if (q < tail / 2) {
      plain += power(i);
      continue;
    }
    const Cplx &a = j.taps[size_t(i)], &b = j.taps[size_t((i - lag + size) % size)];
    noise += double(a.i - b.i) * double(a.i - b.i) + double(a.q - b.q) * double(a.q - b.q);
  }
  noise /= tail;
  plain /= tail / 2;
  const double threshold = std::max(noise * job.cfg.thresh_mult / 16, 2.0 * lag * std::max(0.0, plain - noise));
  if (bar) *bar = threshold;

  const FpWindow w = fp_window(job);
  int peak = -1;
  for (int i = 0; i < size; i++)
    if (w.in_window(i, job) && (peak < 0 || power(i) > power(peak))) peak = i;
  if (peak < 0) return -1;
  auto level = [](double x) { return x < 2 ? 0 : int(std::floor(std::log2(x))); };
  const int distance = floor_distance(job);
  const int floor_level = distance < 0 ? -1 : std::min(level(power(peak)) - distance, level(threshold) + kFloorRelMax);
  const int lo = w.low(peak, job);
  for (int d = 0; d <= w.span(lo, peak, job); d++) {
    const int i = (lo + d) % size;
    if (!w.in_window(i, job) || power(i) < threshold) continue;
    if (floor_level > level(threshold) && level(power(i)) < floor_level) continue;
    bool side = false;
    if (job.cfg.sidelobe_shift != 0)
      for (int k : w.guard_taps(i, job))
        if (power(k) > std::ldexp(power(i), int(job.cfg.sidelobe_shift) + w.guard_extra(i, k, job))) side = true;
    if (!side) return i;
  }
  return -1;
}

// PREAMBLE CIRS FROM THE TOP LEVEL
// Two benign target-3 frames at (31, 2) whose preamble first path lay ahead
// of the direct path, read back over APB. In trial 282 the crossing was the
// precursor of the direct path with the code copies of its class, and with
// the class means taken off the first path is the direct path. In trial 12 it
// is the precursor alone, lifted by noise, which the guard keeps.
Job saved_pre_job(const std::string &path, const std::string &label) {
  Job j;
  j.label = label;
  std::FILE *file = std::fopen(path.c_str(), "r");
  if (!file) return j;
  int size = 0, tail_start = 0, tail_log2 = 0, delta_log2 = 0;
  if (std::fscanf(file, " size %d tail_start %d tail_log2 %d delta_log2 %d code", &size, &tail_start, &tail_log2,
                  &delta_log2) != 4) {
    std::fclose(file);
    return j;
  }
  std::vector<int> code;
  int element = 0;
  const int length = size / (2 << delta_log2);
  for (int e = 0; e < length && std::fscanf(file, "%d", &element) == 1; e++) code.push_back(element);
  long long i = 0, q = 0;
  while (std::fscanf(file, "%lld %lld", &i, &q) == 2) j.exact.push_back(cdouble(double(i), double(q)));
  std::fclose(file);
  j.job.src = CirSource::pre;
  j.job.size = size;
  j.job.floor_margin = 2;
  j.job.context.code = code;
  j.job.context.delta_log2 = delta_log2;
  j.job.cfg = FpConfig{255, 32, unsigned(tail_start), unsigned(tail_log2), 4};
  return j;
}

void case_saved_pre_cirs(const Settings &set) {
  Rng rng(171);
  struct Saved {
    std::string file;
    double direct;  // direct path top, taps
    bool on_path;   // the first path lies on the direct path
  };
  const std::vector<Saved> saved = {{"dv/tests/cases/pre_cir_target3_benign_12.txt", 49.4, false},
                                    {"dv/tests/cases/pre_cir_target3_benign_282.txt", 59.6, true}};
  std::vector<Job> jobs;
  std::vector<std::string> missing;
  for (const Saved &entry : saved) {
    Job j = saved_pre_job(entry.file, entry.file.substr(entry.file.rfind('/') + 1));
    if (j.exact.size() != size_t(j.job.size) || j.job.size == 0) {
      missing.push_back(entry.file);
      continue;
    }
    j.truth = 64.0 * entry.direct;
    finish_job(j, rng);
    jobs.push_back(j);
  }
  floor_bench("pre_cir_ahead_of_direct_31_2", jobs, set, 171, [&](const Job &j, Outcome &out) {
    for (const std::string &file : missing) out.fail("can't read " + file);
    const double direct = j.truth / 64.0;
    const double first = j.expected.first_path / 64.0;
    const bool on_path = std::fabs(first - direct) < 0.5;
    const bool expected = j.label.find("282") != std::string::npos;
    std::printf("    %s: direct path %.1f, first path %.2f, double %.2f, larger bar crossing %d\n", j.label.c_str(),
                direct, first, j.reference.first_path / 64.0, larger_bar_crossing(j));
    if (!j.trace.cancel) out.fail(j.label + ": class means not taken off");
    if (on_path != expected)
      out.fail(j.label + ": first path " + (on_path ? "now on" : "not on") + " the direct path");
  });
}

// A 4,096-symbol preamble at (127, 4) from a remote clock 40 ppm fast, one
// path, read back over APB after the carrier loop had tracked it. The copies
// stand 48 dB under the path and change slowly across the CIR, so the class
// means of a tail half a symbol away leave up to 20 times the tap noise in the
// window taps ahead of the path. The copy residual bar holds them back. The
// path top lies midway between taps 968 and 969, which are within 0.1 dB.
void case_saved_long_preamble(const Settings &set) {
  Rng rng(181);
  const std::string file = "dv/tests/cases/pre_cir_long_preamble_p40_127_4.txt";
  Job j = saved_pre_job(file, "long_preamble_p40_127_4");
  const bool read = j.exact.size() == size_t(j.job.size) && j.job.size != 0;
  std::vector<Job> jobs;
  if (read) {
    j.job.floor_margin = 0;
    j.truth = 64.0 * 968.5;
    finish_job(j, rng);
    jobs.push_back(j);
  } else {
    Job empty = floor_pre_job(m_sequence(7), 4, {{900.0, cdouble(1 << 20, 0)}}, 1.0, 0, 5, rng);
    jobs.push_back(empty);
  }
  floor_bench("pre_cir_long_preamble_p40_127_4", jobs, set, 181, [&](const Job &j, Outcome &out) {
    if (!read) {
      out.fail("can't read " + file);
      return;
    }
    const double first = j.expected.first_path / 64.0;
    std::printf("    %s: threshold %llu, bar %llu, first path %.2f, double %.2f\n", j.label.c_str(),
                (unsigned long long)j.trace.threshold, (unsigned long long)j.trace.bar, first,
                j.reference.first_path / 64.0);
    if (!j.trace.cancel) out.fail(j.label + ": class means not taken off");
    if (std::fabs(first - j.truth / 64.0) > 0.5)
      out.fail(j.label + ": first path " + std::to_string(first - j.truth / 64.0) + " samples from the path");
  });
}

// Copies of a path that a code with a non-ideal periodic autocorrelation
// leaves ahead of it. With the floor at its reset margin only the path is
// reported, and with the floor off a copy is.
void case_floor_code_copies(const Settings &set) {
  Rng rng(101);
  struct Pair {
    int length, delta;
  };
  const Pair pairs[] = {{34, 2}, {62, 2}, {85, 4}, {122, 4}};
  for (const Pair &pair : pairs) {
    const std::vector<int> code = table_code(pair.length);
    std::vector<Job> jobs;
    if (code.empty()) {
      Outcome out;
      out.fail("no code of length " + std::to_string(pair.length) + " in dv/tests/cases/codes.txt");
      report("floor_code_copies_" + std::to_string(pair.length), out);
      continue;
    }
    const int size = pair.length * 2 * pair.delta;
    for (int n = 0; n < 4; n++) {
      const double amp = 1 << 20;
      const double ref = size - kD0Samples + rng.uniform();
      const unsigned margin = n < 3 ? 2 : 0;
      Job j = floor_pre_job(code, pair.delta, {{ref, std::polar(amp, 0.7 * n)}}, sigma_for(amp, 45), margin, 4, rng);
      j.job.cfg.thresh_mult = 16;  // the tail holds copies too, so a high multiple hides them

      // A tail of four taps is too short to difference, so with the floor off
      // nothing but the floor could hold the copies back.
      if (margin == 0) {
        j.job.cfg.tail_log2 = 2;
        finish_job(j, rng);
      }
      j.truth = 64 * ref;
      j.label = "L=" + std::to_string(pair.length) + " delta " + std::to_string(pair.delta) + (margin ? "" : " floor off");
      jobs.push_back(j);
    }
    floor_bench("floor_code_copies_" + std::to_string(pair.length), jobs, set, 101, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (j.job.floor_margin != 0 && (std::fabs(d) > 32 || !j.expected.found))
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the path with the floor on");
      if (j.job.floor_margin == 0 && d > -32)
        out.fail(j.label + ": no copy reported ahead of the path with the floor off");
    });
  }
}

// Polarity sidelobes of the STS every pulse spacing, at a peak-to-noise where
// they cross the largest multiple of the noise.
void case_floor_sts_sidelobes(const Settings &set) {
  Rng rng(111);
  const FpContext layouts[] = {{{}, 2, 4, false}, {{}, 1, 64, true}, {{}, 3, 6, false}};
  int layout_index = 0;
  for (const FpContext &context : layouts) {
    std::vector<Job> jobs;
    for (int n = 0; n < 5; n++) {
      const double amp = 1 << 20;
      const double ref = 120 + 20 * rng.uniform();
      const unsigned margin = n < 4 ? 4 : 0;
      Job j = floor_sts_job(context, {{ref, std::polar(amp, 0.9 * n)}}, sigma_for(amp, 60), margin, rng);
      j.truth = 64 * ref;
      j.label = "M=" + std::to_string(context.sts_segs * context.sts_kchips * (context.sts_spacing8 ? 128 : 256)) +
                (margin ? "" : " floor off");
      jobs.push_back(j);
    }
    floor_bench("floor_sts_sidelobes_" + std::to_string(layout_index++), jobs, set, 111,
                [](const Job &j, Outcome &out) {
                  const double d = j.expected.first_path - j.truth;
                  if (j.job.floor_margin != 0 && (std::fabs(d) > 32 || !j.expected.found))
                    out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the path with the floor on");
                  if (j.job.floor_margin == 0 && d > -32)
                    out.fail(j.label + ": no sidelobe reported ahead of the path with the floor off");
                });
  }
}

// A weak early path ahead of a strong one. It is kept above the floor of an
// m-sequence and of a long STS, and lost under the floor of a code whose worst
// sidelobe is 18 dB down, which is the limit of that code.
void case_floor_weak_early_path(const Settings &set) {
  Rng rng(121);
  std::vector<Job> jobs;
  const std::vector<int> msequence = m_sequence(5);
  for (int n = 0; n < 4; n++) {
    const double amp = 1 << 20;
    const double ref = 124 - kD0Samples + rng.uniform();
    const double first = ref - 8 - 4 * n - rng.uniform();
    Job j = floor_pre_job(msequence, 2, {{first, std::polar(amp / 10, 1.0 + n)}, {ref, std::polar(amp, 0.3)}},
                          sigma_for(amp, 45), 2, 4, rng);
    j.job.cfg.thresh_mult = 64;
    j.truth = 64 * first;
    j.label = "m-sequence 31, early path 20 dB down " + std::to_string(ref - first) + " samples ahead";
    jobs.push_back(j);
  }
  floor_bench("floor_weak_early_path_msequence", jobs, set, 121, [](const Job &j, Outcome &out) {
    const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
    if (std::fabs(d) > 32 || !j.expected.found) out.fail(j.label + ": missed by " + std::to_string(d / 64) + " samples");
  });

  jobs.clear();
  const FpContext long_sts{{}, 1, 64, true};
  for (int n = 0; n < 4; n++) {
    const double amp = 1 << 20;
    const double ref = 140 + rng.uniform();
    const double first = ref - 10 - 5 * n - rng.uniform();
    Job j = floor_sts_job(long_sts, {{first, std::polar(amp / 10, 0.5 + n)}, {ref, std::polar(amp, 0.1)}},
                          sigma_for(amp, 50), 4, rng);
    j.truth = 64 * first;
    j.label = "STS M=8192, early path 20 dB down " + std::to_string(ref - first) + " samples ahead";
    jobs.push_back(j);
  }
  floor_bench("floor_weak_early_path_sts", jobs, set, 122, [](const Job &j, Outcome &out) {
    const double d = j.expected.first_path - j.truth;
    if (std::fabs(d) > 32 || !j.expected.found) out.fail(j.label + ": missed by " + std::to_string(d / 64) + " samples");
  });

  jobs.clear();
  const std::vector<int> code = table_code(34);
  for (int n = 0; n < 2 && !code.empty(); n++) {
    const double amp = 1 << 20;
    const double ref = 136 - kD0Samples + rng.uniform();
    const double first = ref - 9 - 3 * n - rng.uniform();
    Job j = floor_pre_job(code, 2, {{first, std::polar(amp / 10, 1.0 + n)}, {ref, std::polar(amp, 0.3)}},
                          sigma_for(amp, 45), 2, 4, rng);
    j.job.cfg.thresh_mult = 64;
    j.truth = 64 * ref;
    j.label = "L=34, early path 20 dB down " + std::to_string(ref - first) + " samples ahead";
    jobs.push_back(j);
  }
  if (jobs.empty()) {
    Outcome out;
    out.fail("no code of length 34 in dv/tests/cases/codes.txt");
    report("floor_code_limit", out);
    return;
  }
  floor_bench("floor_code_limit", jobs, set, 123, [](const Job &j, Outcome &out) {
    const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
    if (j.trace.floored_below_peak == 0) out.fail(j.label + ": the floor drops no crossing from lo to p");
    if (std::fabs(d) > 32) out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the strong path");
  });
}

// CODE COPIES OF SEVERAL PATHS
// m-sequence CIRs at 29 to 35 dB peak-to-noise with two reflections a whole
// number of code elements after the direct path, so the copies of all three
// paths fall on the same classes and add. Only frames where a class with its
// noise passes the larger bar more than three samples ahead of the direct path
// are kept. With the class means taken off, the first path is the direct path.
void case_copies_of_paths(const Settings &set) {
  struct Pair {
    int order, delta;
  };
  const Pair pairs[] = {{5, 2}, {6, 2}, {5, 4}};
  constexpr size_t kFrames = 4;
  for (const Pair &pair : pairs) {
    const std::vector<int> code = m_sequence(pair.order);
    const int length = int(code.size()), lag = 2 * pair.delta, size = length * lag;
    const std::string name = "copies_of_paths_" + std::to_string(length) + "_" + std::to_string(pair.delta);
    Rng rng(191 + uint64_t(length) * 8 + uint64_t(pair.delta));
    std::vector<Job> jobs;
    int tried = 0;
    for (; tried < 4000 && jobs.size() < kFrames; tried++) {
      const double amp = 1 << 20;
      const double direct = size - kD0Samples + rng.uniform();
      const double phase = 2 * M_PI * rng.uniform();
      const double pnr = 29 + 6 * rng.uniform();
      const int near = lag == 4 ? rng.range(2, 4) : rng.range(1, 2);
      const int far = lag == 4 ? rng.range(5, 8) : rng.range(3, 5);
      const std::vector<Path> paths{
          {direct, std::polar(amp, phase)},
          {direct + lag * near + 0.4 * (rng.uniform() - 0.5),
           std::polar(amp * (0.6 + 0.3 * rng.uniform()), phase + 0.6 * (rng.uniform() - 0.5))},
          {direct + lag * far + 0.4 * (rng.uniform() - 0.5),
           std::polar(amp * (0.3 + 0.4 * rng.uniform()), phase + 0.6 * (rng.uniform() - 0.5))}};
      Job j = floor_pre_job(code, pair.delta, paths, sigma_for(amp, pnr), 2, 4, rng);
      j.truth = 64 * direct;
      const int crossing = larger_bar_crossing(j);
      if (crossing < 0) continue;
      const double ahead = -wrap_diff(64.0 * crossing, j.truth, size, true) / 64;
      if (ahead <= 3) continue;
      char text[160];
      std::snprintf(text, sizeof text, "(%d, %d) at %.1f dB, larger bar crosses %.1f samples ahead", length,
                    pair.delta, pnr, ahead);
      j.label = text;
      jobs.push_back(j);
    }
    if (jobs.size() < kFrames) {
      Outcome out;
      out.fail("only " + std::to_string(jobs.size()) + " of " + std::to_string(tried) +
               " frames pass the larger bar ahead of the direct path");
      report(name, out);
      continue;
    }
    std::printf("    %s: %zu of %d frames pass the larger bar ahead of the direct path\n", name.c_str(), jobs.size(),
                tried);
    floor_bench(name, jobs, set, 191, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (!j.trace.cancel) out.fail(j.label + ": class means not taken off");
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the direct path");
    });
  }
}

// The two target-1 channels whose preamble first path fell on a code copy 32
// samples ahead of the direct path: (63, 2) with reflections 9.63 and 23.59
// samples after the direct path at 0.82 and 0.38 of its amplitude and phases
// +0.43 and -1.73 rad against -0.40, at 32 dB, and (31, 4) with reflections
// 4.08, 7.71 and 13.30 samples after it at 0.32, 0.43 and 0.29, at 32.2 dB.
// The tail of 32 taps starts 40 samples after the direct path. Draws are kept
// where the larger bar crosses ahead of the direct path on a tap whose noise
// alone stays under it, so the copies are needed for the crossing.
void case_target1_copies(const Settings &set) {
  struct Channel {
    int order, delta;
    double pnr;
    std::vector<double> delays, gains, phases;  // reflections, phases empty when drawn
    double direct_phase;
  };
  const Channel channels[] = {{6, 2, 32.0, {9.63, 23.59}, {0.82, 0.38}, {0.43, -1.73}, -0.40},
                              {5, 4, 32.2, {4.08, 7.71, 13.30}, {0.32, 0.43, 0.29}, {}, 0.0}};
  constexpr size_t kFrames = 3;
  for (const Channel &channel : channels) {
    const std::vector<int> code = m_sequence(channel.order);
    const int length = int(code.size()), size = length * 2 * channel.delta;
    const std::string name = "target1_copies_" + std::to_string(length) + "_" + std::to_string(channel.delta);
    Rng rng(211 + uint64_t(length));
    std::vector<Job> jobs;
    int tried = 0;
    for (; tried < 4000 && jobs.size() < kFrames; tried++) {
      const double amp = 1 << 20;
      const double direct = size - kD0Samples + rng.uniform();
      const double turn = 2 * M_PI * rng.uniform();
      std::vector<Path> paths{{direct, std::polar(amp, channel.direct_phase + turn)}};
      for (size_t r = 0; r < channel.delays.size(); r++) {
        const double phase = channel.phases.empty() ? 2 * M_PI * rng.uniform() : channel.phases[r] + turn;
        paths.push_back({direct + channel.delays[r], std::polar(amp * channel.gains[r], phase)});
      }
      Rng draw = rng;
      Job j = floor_pre_job(code, channel.delta, paths, sigma_for(amp, channel.pnr), 2, 4, rng);
      j.job.cfg.tail_log2 = 5;
      j.job.cfg.tail_start = unsigned(size - kD0Samples + 40) % unsigned(size);
      finish_job(j, rng);
      j.truth = 64 * direct;
      double bar = 0;
      const int crossing = larger_bar_crossing(j, &bar);
      if (crossing < 0) continue;
      const double ahead = -wrap_diff(64.0 * crossing, j.truth, size, true) / 64;
      if (ahead <= 3) continue;

      // The same draw without its noise
      const Job clean = floor_pre_job(code, channel.delta, paths, 0.0, 2, 4, draw);
      const cdouble noise = j.exact[size_t(crossing)] - clean.exact[size_t(crossing)];
      if (std::norm(noise) >= bar) continue;
      char text[160];
      std::snprintf(text, sizeof text, "(%d, %d) draw %d, larger bar crosses %.1f samples ahead", length,
                    channel.delta, tried, ahead);
      j.label = text;
      jobs.push_back(j);
    }
    if (jobs.size() < kFrames) {
      Outcome out;
      out.fail("only " + std::to_string(jobs.size()) + " of " + std::to_string(tried) +
               " draws pass the larger bar ahead of the direct path on their copies");
      report(name, out);
      continue;
    }
    std::printf("    %s: %zu of %d draws pass the larger bar ahead of the direct path on their copies\n", name.c_str(),
                jobs.size(), tried);
    floor_bench(name, jobs, set, 211, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the direct path");
    });
  }
}

// A ternary code leaves copies that differ from tap to tap, so no class mean
// is taken off, and the first crossing is the one the larger bar gave.
void case_ternary_copies(const Settings &set) {
  const int lengths[] = {34, 122};
  for (int length : lengths) {
    const std::vector<int> code = table_code(length);
    const std::string name = "ternary_copies_" + std::to_string(length);
    if (code.empty()) {
      Outcome out;
      out.fail("no code of length " + std::to_string(length) + " in dv/tests/cases/codes.txt");
      report(name, out);
      continue;
    }
    Rng rng(201 + uint64_t(length));
    const int size = length * 4;
    std::vector<Job> jobs;
    for (int n = 0; n < 6; n++) {
      const double amp = 1 << 20;
      const double direct = size - kD0Samples + rng.uniform();
      const std::vector<Path> paths{{direct, std::polar(amp, 2 * M_PI * rng.uniform())},
                                    {direct + 6 + 4 * rng.uniform(), std::polar(amp * (0.5 + 0.3 * rng.uniform()), 2 * M_PI * rng.uniform())},
                                    {direct + 11 + 6 * rng.uniform(), std::polar(amp * (0.3 + 0.4 * rng.uniform()), 2 * M_PI * rng.uniform())}};
      Job j = floor_pre_job(code, 2, paths, sigma_for(amp, 29 + 6 * rng.uniform()), 2, 4, rng);
      j.truth = 64 * direct;
      j.label = "L=" + std::to_string(length) + " frame " + std::to_string(n);
      jobs.push_back(j);
    }
    floor_bench(name, jobs, set, 201, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      const int larger = larger_bar_crossing(j);
      if (j.trace.cancel) out.fail(j.label + ": class means taken off a ternary code");
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the direct path");
      if (larger != j.trace.crossing)
        out.fail(j.label + ": first crossing " + std::to_string(j.trace.crossing) + ", the larger bar gave " +
                 std::to_string(larger));
    });
  }
}

// Random frames with the floor at random margins, bit-true against the model.
void case_floor_random(const std::string &name, int frames, const Settings &set, uint64_t seed) {
  Rng rng(seed);
  const int lengths[] = {31, 47, 63, 96, 127};
  const int length = lengths[rng.range(0, 4)];
  const std::vector<int> code = length == 31 ? m_sequence(5) : length == 63 ? m_sequence(6) : table_code(length);
  const int delta = length > 63 ? 2 : 4;
  FpContext context{code, rng.range(1, 4), rng.range(1, 128), rng.chance(0.5)};
  context.delta_log2 = delta == 2 ? 1 : 2;
  std::vector<Job> jobs;
  for (int f = 0; f < frames; f++) {
    const double amp = std::pow(2.0, 12 + 8 * rng.uniform());
    const double sigma = sigma_for(amp, 20 + 30 * rng.uniform());
    const unsigned margin = unsigned(rng.range(0, 8));
    const unsigned shift = unsigned(rng.range(0, 6));
    Job j;
    if (rng.chance(0.4)) {
      const double ref = 60 + 100 * rng.uniform();
      std::vector<Path> paths{{ref, std::polar(amp, 2 * M_PI * rng.uniform())}};
      for (int r = rng.range(0, 3); r > 0; r--)
        paths.push_back({ref + rng.range(-20, 30) + rng.uniform(), std::polar(amp * rng.uniform(), 2 * M_PI * rng.uniform())});
      j = floor_sts_job(context, paths, sigma, margin, rng);
      j.job.cfg.sidelobe_shift = shift;
      j.job.cfg.thresh_mult = unsigned(rng.range(16, 255));
    } else {
      const int size = length * 2 * delta;
      const double ref = size - kD0Samples + rng.uniform();
      std::vector<Path> paths{{ref, std::polar(amp, 2 * M_PI * rng.uniform())}};
      for (int r = rng.range(0, 3); r > 0; r--)
        paths.push_back({ref + rng.range(-30, 30) + rng.uniform(), std::polar(amp * rng.uniform(), 2 * M_PI * rng.uniform())});
      j = floor_pre_job(code, delta, paths, sigma, margin, shift, rng);
      j.job.cfg.thresh_mult = unsigned(rng.range(16, 255));
      j.job.cfg.bound = unsigned(rng.range(8, std::min(size - 1, 300)));
    }
    j.job.context = context;
    j.label = name + " frame " + std::to_string(f);
    jobs.push_back(j);
  }
  int floored = 0, cancelled = 0;
  floor_bench(name, jobs, set, seed, [&](const Job &j, Outcome &) {
    if (j.trace.floored_below_peak > 0) floored++;
    if (j.trace.cancel) cancelled++;
  });
  std::printf("    %s: %d of %d frames with a crossing from lo to p under the floor, %d with the class means taken off\n",
              name.c_str(), floored, frames, cancelled);
}

// STS CIR OF RANDOM POLARITIES
// The sidelobes come from the autocorrelation of one draw of M polarities on
// the slot grid of the layout, so they carry the structure of a real STS.
FpContext sts_context(const StsShape &shape) {
  FpContext context;
  context.sts_segs = shape.segs;
  context.sts_kchips = shape.kchips;
  context.sts_spacing8 = shape.spacing8;
  return context;
}

Job polarity_sts_job(const StsShape &shape, const std::vector<StsPath> &paths, double sigma, Rng &rng) {
  std::mt19937_64 engine(rng.next());
  const std::vector<int8_t> polarity = random_polarities(shape.pulses(), engine);
  Job j;
  j.job.src = CirSource::sts;
  j.job.size = shape.taps();
  j.job.floor_margin = 4;
  j.job.context = sts_context(shape);
  j.job.cfg = FpConfig{255, 32, 0, 5, 4};
  j.exact = sts_cir(shape, polarity_lags(shape, polarity, window_lags(shape)), paths, sigma, engine);
  finish_job(j, rng);
  return j;
}

std::string shape_name(const StsShape &shape) {
  return std::to_string(shape.segs) + "x" + std::to_string(shape.kchips) + "k_s" + std::to_string(shape.spacing());
}

// Sigma per part that puts the noise `below_db` under the mean polarity
// sidelobe of a path with peak `amplitude`
double sigma_under_sidelobes(const StsShape &shape, double amplitude, double below_db) {
  return amplitude / std::sqrt(2.0 * double(shape.pulses())) / std::pow(10.0, below_db / 20);
}

// A clean single path whose polarity sidelobes stand 10 dB over the noise,
// at the shortest and longest layouts of both spacings. No sidelobe may
// become the first path.
void case_sts_polarity_sidelobes(const Settings &set) {
  const std::vector<StsShape> shapes = {{1, 1, false, 0},   {2, 4, false, 1024}, {1, 64, false, 0},
                                        {4, 128, false, 0}, {1, 1, true, 0},     {1, 64, true, 0},
                                        {4, 128, true, 65528}};
  Rng rng(141);
  for (const StsShape &shape : shapes) {
    std::vector<Job> jobs;
    for (int n = 0; n < 24; n++) {
      const double amp = 1 << 22;
      const double tap = 64 + rng.range(0, shape.taps() / 2 - 24) + rng.uniform() - 0.5;
      Job j = polarity_sts_job(shape, {{tap, std::polar(amp, 1.1 * n)}}, sigma_under_sidelobes(shape, amp, 10), rng);
      j.truth = 64 * tap;
      j.label = "M=" + std::to_string(shape.pulses()) + " path at " + std::to_string(tap);
      jobs.push_back(j);
    }
    floor_bench("sts_polarity_sidelobes_" + shape_name(shape), jobs, set, 141, [](const Job &j, Outcome &out) {
      const double d = j.expected.first_path - j.truth;
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the path");
    });
  }
}

// Two equal paths one pulse spacing apart, so their sidelobes ahead of the
// first one add on the same taps, at high peak-to-noise
void case_sts_paths_on_one_residue(const Settings &set) {
  const std::vector<StsShape> shapes = {{1, 1, false, 0}, {1, 64, true, 0}, {4, 128, false, 0}};
  Rng rng(149);
  for (const StsShape &shape : shapes) {
    const int period = 2 * shape.spacing();
    std::vector<Job> jobs;
    for (int n = 0; n < 24; n++) {
      const double amp = 1 << 22;
      const double tap = shape.taps() / 2 + rng.uniform() - 0.5;
      Job j = polarity_sts_job(shape, {{tap, std::polar(amp, 0.3 * n)}, {tap + period, std::polar(amp, 2.1 + 0.7 * n)}},
                               sigma_under_sidelobes(shape, amp, 10), rng);
      j.truth = 64 * tap;
      j.label = "M=" + std::to_string(shape.pulses()) + " paths at " + std::to_string(tap) + " and " +
                std::to_string(tap + period);
      jobs.push_back(j);
    }
    floor_bench("sts_paths_on_one_residue_" + shape_name(shape), jobs, set, 149, [](const Job &j, Outcome &out) {
      const double d = j.expected.first_path - j.truth;
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": first path " + std::to_string(d / 64) + " samples from the first path");
    });
  }
}

// A clean single path at the per-tap SNR of the target-1 noise with 8,192
// pulses, at sampling phases across one sample
void case_sts_clean_path(const Settings &set) {
  const StsShape shape{1, 64, true, 0};
  Rng rng(143);
  std::vector<Job> jobs;
  for (int n = 0; n < 8; n++) {
    const double amp = 6.0 * double(shape.pulses());
    const double sigma = 5.4 * std::sqrt(double(shape.pulses()));
    const double tap = 70 + n / 8.0 - 0.5 + 0.1 * rng.uniform();
    Job j = polarity_sts_job(shape, {{tap, std::polar(amp, 0.8 * n)}}, sigma, rng);
    j.truth = 64 * tap;
    j.label = "path at " + std::to_string(tap);
    jobs.push_back(j);
  }
  floor_bench("sts_clean_path", jobs, set, 143, [](const Job &j, Outcome &out) {
    const double d = j.expected.first_path - j.truth;
    if (std::fabs(d) > 8 || !j.expected.found) out.fail(j.label + ": first path " + std::to_string(d) + " units from the path");
  });
}

// A direct path 20 dB below a reflection 6 to 12 samples later. The STS floor
// stands 2^floor_margin times over the noise and sidelobe level, so the
// direct path is kept at long layouts and lost at the shortest.
void case_sts_weak_direct(const Settings &set) {
  const std::vector<StsShape> shapes = {{1, 1, false, 0}, {2, 4, false, 1024}, {1, 64, true, 0}, {4, 128, false, 0}};
  Rng rng(145);
  for (const StsShape &shape : shapes) {
    std::vector<Job> jobs;
    for (int n = 0; n < 4; n++) {
      const double amp = 1 << 22;
      const double first = 70 + rng.uniform();
      const double later = first + 6 + 2 * n + rng.uniform();
      Job j = polarity_sts_job(shape, {{first, std::polar(amp / 10, 0.4 + n)}, {later, std::polar(amp, 1.3)}},
                               sigma_for(amp, 45), rng);
      j.truth = 64 * first;
      j.label = "M=" + std::to_string(shape.pulses()) + " direct path 20 dB down, " + std::to_string(later - first) +
                " samples ahead";
      jobs.push_back(j);
    }
    floor_bench("sts_weak_direct_" + shape_name(shape), jobs, set, 145, [](const Job &j, Outcome &out) {
      // top power of the direct path against the floor an octave either side
      const int first = int(std::lround(j.truth / 64));
      double top = 0;
      for (int i = first - 1; i <= first + 1; i++) top = std::max(top, std::norm(j.exact[size_t(i)]));
      const double floor = std::ldexp(1.0, j.trace.floor_level);
      const double d = j.expected.first_path - j.truth;
      if (j.trace.floor_level < 0 || top >= 2 * floor) {
        if (std::fabs(d) > 32 || !j.expected.found)
          out.fail(j.label + ": direct path above the floor missed by " + std::to_string(d / 64) + " samples");
      } else if (top < floor / 2 && std::fabs(d) <= 32) {
        out.fail(j.label + ": direct path under the floor reported");
      }
    });
  }
}

// Explicit STS taps at the edges of the sidelobe floor with M = 256. The tail
// (0 to 31) sets T = 2^20, the peak at 80 sets the sidelobe level P(p)/2^7 and
// so the noise, and the tap at 50 sits on either side of the floor level F.
void case_sts_floor_edges(const Settings &set) {
  Rng rng(147);
  std::vector<Job> jobs;
  std::vector<int> want;
  auto add = [&](const std::string &label, FpConfig cfg, unsigned margin, std::vector<std::pair<int, Cplx>> marks,
                 int f0, Cplx rest = Cplx{1, 0}) {
    std::vector<Cplx> taps(128, rest);
    for (int i = 0; i < 32; i++) taps[size_t(i)] = Cplx{1024, 0};
    for (auto &[index, value] : marks) taps[size_t(index)] = value;
    Job j = explicit_job(CirSource::sts, 128, cfg, taps, rng);
    j.job.floor_margin = margin;
    finish_job(j, rng);
    j.label = label;
    jobs.push_back(j);
    want.push_back(f0);
  };
  const FpConfig cfg{16, 40, 0, 5, 4};
  const Cplx peak40{1 << 20, 0};
  const Cplx peak30{(1 << 15) + 100, 0};

  // F = min(lev(2^20 + 2^33) + 1, 40, 35) = 34
  add("tap at 2^F kept", cfg, 1, {{80, peak40}, {50, {1 << 17, 0}}}, 50);
  add("tap one level under F dropped", cfg, 1, {{80, peak40}, {50, {(1 << 17) - 1, 0}}}, 80);

  // F = min(38, 40, 35) = 35, held by lev(T) + 15
  add("floor capped at lev(T) + 15", cfg, 5, {{80, peak40}, {50, {196608, 0}}}, 50);
  add("under the cap dropped", cfg, 5, {{80, peak40}, {50, {185000, 0}}}, 80);

  // F = min(lev(2^20 + 2^23) + 15, 30, 35) = 30, held by the peak level
  add("floor at the peak level keeps a tap of that level", cfg, 15, {{80, peak30}, {50, {1 << 15, 0}}}, 50);
  add("floor at the peak level drops a lower tap", cfg, 15, {{80, peak30}, {50, {(1 << 15) - 1, 0}}}, 80);

  // margin 0 turns the floor off
  add("floor off", cfg, 0, {{80, peak40}, {50, {2048, 0}}}, 50);

  // With a zero multiple every window tap crosses and the floor stops at
  // lev(T) + 15 = 15, so the first window tap from lo is kept.
  FpConfig zero = cfg;
  zero.thresh_mult = 0;
  add("zero multiple, floor at lev(T) + 15", zero, 1, {{80, peak40}, {50, {1 << 18, 1 << 17}}}, 40, Cplx{1 << 18, 0});

  for (size_t n = 0; n < jobs.size(); n++) jobs[n].truth = 64.0 * want[n];
  case_directed("sts_floor_edges", jobs, set, 147, [](const Job &j, Outcome &out) {
    if (j.trace.crossing != int(j.truth / 64))
      out.fail(j.label + ": model f0 " + std::to_string(j.trace.crossing) + ", expected " + std::to_string(int(j.truth / 64)) +
               " (floor level " + std::to_string(j.trace.floor_level) + ")");

    // noise = tail mean + floor(P(p) / 2^7)
    uint64_t peak = 0;
    for (int i = 32; i < 128; i++)
      peak = std::max(peak, uint64_t(j.taps[size_t(i)].i * j.taps[size_t(i)].i + j.taps[size_t(i)].q * j.taps[size_t(i)].q));
    const uint64_t noise = (uint64_t(1) << 20) + (peak >> 7);
    if (j.expected.noise != noise)
      out.fail(j.label + ": noise " + std::to_string(j.expected.noise) + ", expected " + std::to_string(noise));
  });
}

// Target-1 channels on the STS CIR of 8,192 pulses: a direct path and two or
// three reflections 2 to 30 samples later, each 20 dB below to 20 dB above it,
// the strongest at amplitude 6 and the noise of a 64-symbol preamble at a
// nominal 34 dB. We report the error of the first path against the direct
// path and check the fixed-point engine against the double model.
void case_sts_target1(const std::string &name, int frames, const Settings &set, uint64_t seed) {
  const StsShape shape{1, 64, true, 0};
  const int lengths[] = {31, 63, 127};
  Rng rng(seed);
  std::vector<Job> jobs;
  for (int f = 0; f < frames; f++) {
    const std::vector<int> code = table_code(lengths[f % 3]);
    const double nonzero = double(std::count_if(code.begin(), code.end(), [](int c) { return c != 0; }));
    const double sigma = 6.0 * std::sqrt(64.0 * nonzero / (2.0 * std::pow(10.0, 3.4)));
    const double pulses = double(shape.pulses());
    const double first = 64 + 2 * rng.range(0, 16) + rng.uniform() - 0.5;
    std::vector<StsPath> paths{{first, 1.0}};
    double strongest = 1.0;
    for (int r = 2 + rng.range(0, 1); r > 0; r--) {
      const double gain = std::pow(10.0, (-20 + 40 * rng.uniform()) / 20);
      paths.push_back({first + 2 + 28 * rng.uniform(), std::polar(gain, 2 * M_PI * rng.uniform())});
      strongest = std::max(strongest, gain);
    }
    const cdouble scale = std::polar(6.0 * pulses / strongest, 2 * M_PI * rng.uniform());
    for (StsPath &path : paths) path.gain *= scale;
    Job j = polarity_sts_job(shape, paths, sigma * std::sqrt(pulses), rng);
    j.truth = 64 * first;
    j.label = name + " frame " + std::to_string(f);
    jobs.push_back(j);
  }
  int close = 0, late = 0, floored = 0, walked = 0;
  double square = 0, core_square = 0, sum = 0;
  floor_bench(name, jobs, set, seed, [&](const Job &j, Outcome &) {
    const double d = j.reference.first_path - j.truth;
    if (std::fabs(double(j.expected.first_path) - j.reference.first_path) <= kTenPicoseconds) close++;
    square += d * d;
    sum += d;
    if (std::fabs(d) <= 64) {
      core_square += d * d;
      return;
    }
    late++;

    // why the direct path was missed, from the model's trace
    const int first = int(std::lround(j.truth / 64));
    double top = 0;
    for (int i = first - 1; i <= first + 1; i++) top = std::max(top, std::norm(j.exact[size_t(i)]));
    if (j.trace.floor_level >= 0 && power_level(uint64_t(top)) < j.trace.floor_level) floored++;
    else if (std::abs(j.trace.crossing - first) <= 1) walked++;
  });
  const int core = frames - late;
  std::printf("    %s: double model against the direct path: mean %.2f units, RMS %.2f units (%.0f ps), %d of %d frames "
              "more than a sample off, the rest %.2f units RMS (%.0f ps)\n",
              name.c_str(), sum / frames, std::sqrt(square / frames), 15.65 * std::sqrt(square / frames), late, frames,
              std::sqrt(core_square / std::max(core, 1)), 15.65 * std::sqrt(core_square / std::max(core, 1)));
  std::printf("    %s: of those, %d with the direct path under the floor, %d crossing on it and walking to a later "
              "top, %d crossing elsewhere (guard or threshold)\n",
              name.c_str(), floored, walked, late - floored - walked);
  std::printf("    %s: fixed point within 10 ps of the double model on %d of %d frames\n", name.c_str(), close, frames);
  Outcome out;
  if (close * 100 < 98 * frames) out.fail("fixed point within 10 ps of the double model on fewer than 98% of frames");
  report(name + "_fixed_vs_double", out);
}

// CODE SIDELOBE RESTART
// The unit is started with one code and started again d cycles later with
// another, with d stepping over the first sweep and past the last stage of
// its pipeline. With a gap the table and length change that many cycles
// before the restart, as after an abort and the writes of a new frame. The
// second sweep alone must give the model's spread, ready 4L + 6 cycles after
// its start. Every distance near the start and the end of the first sweep is
// taken, and every third in between (every ninth for 127 elements), which
// still meets each slice phase.
void case_code_sidelobe_restart() {
  struct Pair {
    std::vector<int> first, second;
  };
  const std::vector<Pair> pairs = {{m_sequence(5), m_sequence(7)}, {m_sequence(6), m_sequence(7)},
                                   {table_code(34), m_sequence(7)}, {m_sequence(7), m_sequence(5)},
                                   {m_sequence(7), table_code(34)}};
  const int gaps[] = {0, 40};

  auto context = std::make_unique<VerilatedContext>();
  auto dut = std::make_unique<Veu_fp_tb>(context.get());
  uint64_t cycle = 0;
  auto load = [&](const std::vector<int> &code) {
    for (int w = 0; w < 8; w++) dut->sidelobe_code[w] = 0;
    for (size_t e = 0; e < code.size(); e++) {
      const uint32_t trit = code[e] > 0 ? 1u : code[e] < 0 ? 3u : 0u;
      dut->sidelobe_code[e / 16] |= trit << (2 * (e % 16));
    }
    dut->sidelobe_code_len = unsigned(code.size());
  };
  auto step = [&]() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
  };

  dut->rst_n = 0;
  for (int n = 0; n < 4; n++) step();
  dut->rst_n = 1;

  Outcome out;
  int runs = 0;
  for (const Pair &pair : pairs) {
    const int first_len = int(pair.first.size());
    const int second_len = int(pair.second.size());
    const std::string label = "L=" + std::to_string(first_len) + " then L=" + std::to_string(second_len);
    if (pair.first.empty() || pair.second.empty()) {
      out.fail("no code of length 34 in dv/tests/cases/codes.txt");
      continue;
    }
    const CodeSidelobe expected = code_sidelobe(pair.second);
    for (int gap : gaps) {
      const int sweep = 4 * first_len;
      for (int d = 1; d <= sweep + 12; d++) {
        if (gap >= d || (d > gap + 16 && d < sweep - 12 && d % (first_len > 64 ? 9 : 3) != 0)) continue;
        runs++;
        while (dut->sidelobe_busy) step();
        load(pair.first);
        dut->sidelobe_start = 1;
        step();
        dut->sidelobe_start = 0;
        for (int t = 1; t < d; t++) {
          if (t == d - gap) load(pair.second);
          step();
        }
        load(pair.second);
        dut->sidelobe_start = 1;
        const uint64_t start = cycle;
        step();
        dut->sidelobe_start = 0;

        // outputs of each cycle, read before its rising edge
        const std::string where = label + ", d " + std::to_string(d) + ", gap " + std::to_string(gap);
        const uint64_t ready = start + 4 * uint64_t(second_len) + 6;
        uint64_t valid_at = 0;
        while (cycle <= ready + 4) {
          dut->clk = 0;
          dut->eval();
          if (dut->sidelobe_valid && !valid_at) valid_at = cycle;
          if (cycle == ready && dut->sidelobe_busy) out.fail(where + ": busy when ready");
          step();
        }
        if (valid_at != ready) {
          out.fail(where + ": valid " + (valid_at ? std::to_string(int64_t(valid_at - start)) + " cycles" : "never") +
                   " after the restart, expected " + std::to_string(ready - start));
          continue;
        }
        const bool ideal = expected.worst == 0;
        if (bool(dut->sidelobe_ideal) != ideal || (!ideal && int(dut->sidelobe_spread) != expected.spread))
          out.fail(where + ": spread " + std::to_string(int(dut->sidelobe_spread)) + " ideal " +
                   std::to_string(int(dut->sidelobe_ideal)) + ", expected " + std::to_string(expected.spread) +
                   " ideal " + std::to_string(int(ideal)));
      }
    }
  }
  dut->final();
  report("code_sidelobe_restart", out, {std::to_string(runs) + " restarts, " + std::to_string(cycle) + " cycles"});
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  bool sweep = false;
  for (int n = 1; n < argc; n++)
    if (std::string(argv[n]) == "--sweep") sweep = true;

  Settings easy;
  Settings stress;
  stress.tap_rate = 0.7;
  stress.rd_ready_rate = 0.5;
  stress.rd_latency_min = 0;
  stress.rd_latency_max = 4;
  stress.offer_gap_max = 3;

  // SINGLE PATH AND MULTIPATH
  case_random("single_path_random_delay", 150, false, easy, 11, true);
  case_random("multipath_random", 150, true, easy, 12, true);
  case_random("backpressure_reads_back_to_back", 120, true, stress, 13, true);

  // JOB LIMITS AND SIDELOBE GUARD
  case_job_limits(easy);
  case_guard_edges(easy);
  case_sts_edges(easy);
  {
    Rng rng(81);
    std::vector<Job> jobs;
    const double fractions[] = {0.0, 0.1, -0.1};
    for (int n = 0; n < 6; n++) {
      bool sts = n == 5;
      int size = sts ? 256 : kSizes[1 + 2 * (n % 4)];
      double amp = 1 << 20;
      double ref = (sts ? 120 : size - kD0Samples) + fractions[n % 3];
      std::vector<cdouble> exact = make_cir(size, !sts, {{ref, std::polar(amp, 0.7 * n)}}, sigma_for(amp, 40), rng);
      for (unsigned shift : {4u, 0u}) {
        Job j;
        j.job.src = sts ? CirSource::sts : CirSource::pre;
        j.job.size = size;
        j.job.cfg = sts ? FpConfig{255, 32, 0, 5, shift} : FpConfig{255, 32, unsigned(size / 4), 5, shift};
        j.exact = exact;
        finish_job(j, rng);
        j.truth = 64 * ref;
        j.label = std::string(sts ? "STS" : "N=") + (sts ? "" : std::to_string(size)) + " delay " + std::to_string(ref);
        jobs.push_back(j);
      }
    }
    case_directed("sidelobe_40db_guard_on_off", jobs, easy, 81, [](const Job &j, Outcome &out) {
      bool cyclic = j.job.src == CirSource::pre;
      double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, cyclic);
      bool on = j.job.cfg.sidelobe_shift != 0;
      if (on && (std::fabs(d) > 16 || !j.expected.found))
        out.fail(j.label + ": guard on, first path " + std::to_string(d / 64) + " samples from the path");
      // Guard off, noise can also lift the second sidelobe (2.5 chips early) over the threshold.
      if (!on && std::fabs(d + 192) > 32 && std::fabs(d + 320) > 32)
        out.fail(j.label + ": guard off, sidelobe not reported (" + std::to_string(d / 64) + " samples from the path)");
    });
  }

  // WEAK FIRST PATH
  {
    Rng rng(21);
    std::vector<Job> jobs;
    for (int n = 0; n < 6; n++) {
      int size = kSizes[rng.range(1, 8)];
      double amp = 1 << 20;
      double ref = size - kD0Samples + rng.uniform();
      double first = ref - rng.range(6, 30) - rng.uniform();
      std::vector<Path> paths{{first, std::polar(amp / 10, 1.0)}, {ref, std::polar(amp, 0.3)}};
      Job j = pre_job(size, paths, amp * 0.00387, 255, 48, rng);
      j.truth = 64 * first;
      j.label = "N=" + std::to_string(size);
      jobs.push_back(j);
    }
    for (int n = 0; n < 8; n++) {
      int size = kSizes[1 + n % 8];
      double amp = 1 << 20;
      double ref = size - kD0Samples + n / 8.0;
      double first = ref - 6;
      std::vector<Path> paths{{first, std::polar(amp / 10, 0.4 * n)}, {ref, std::polar(amp, 0.3)}};
      Job j = pre_job(size, paths, sigma_for(amp, 45), 255, 48, rng, n < 4 ? 4 : 5);
      j.job.cfg.tail_start = unsigned(size - 32);
      j.job.cfg.tail_log2 = 4;
      finish_job(j, rng);
      j.truth = 64 * first;
      j.label = "N=" + std::to_string(size) + " 6 samples ahead";
      jobs.push_back(j);
    }
    case_directed("first_path_20db_below", jobs, easy, 21, [](const Job &j, Outcome &out) {
      double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": weak first path missed by " + std::to_string(d / 64) + " samples");
    });
  }

  // STRONG REFLECTIONS
  // A direct path 20 dB below a reflection five samples later at (63, 4). The
  // reflection's rising edge four taps after the direct path stands more than
  // 2^4 above it, but the tap three after lies near its null.
  {
    Rng rng(141);
    std::vector<Job> jobs;
    const double fractions[] = {0.0, 0.2, -0.2, 0.1, -0.1, 0.3};
    for (int n = 0; n < 6; n++) {
      const int size = 504;
      const double amp = 1 << 20;
      const double ref = size - kD0Samples + fractions[n];
      const double first = ref - 5.0;
      Job j = pre_job(size, {{first, std::polar(amp / 10, 0.7 * n)}, {ref, std::polar(amp, 0.3)}}, sigma_for(amp, 45),
                      255, 32, rng);
      j.truth = 64 * first;
      j.label = "(63, 4) direct path 20 dB down 5 samples ahead, phase " + std::to_string(fractions[n]);
      jobs.push_back(j);
    }
    case_directed("reflection_20db_guard_63_4", jobs, easy, 141, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": missed by " + std::to_string(d / 64) + " samples");
    });
  }

  // A direct path 20 dB below two reflections at (31, 2). The m-sequence
  // leaves copies of the reflections about 30 dB down in every tap, the tail
  // too, and 15.9 times the plain tail mean stands above the direct path.
  {
    Rng rng(161);
    std::vector<Job> jobs;
    const std::vector<int> msequence = m_sequence(5);
    for (int n = 0; n < 6; n++) {
      const double amp = 1 << 20;
      const double ref = 124 - kD0Samples + rng.uniform();
      const double first = ref - 10 - rng.uniform();
      const double second = ref + 6 + 3 * rng.uniform();
      Job j = floor_pre_job(msequence, 2,
                            {{first, std::polar(amp / 10, 0.8 * n)}, {ref, std::polar(amp, 0.3)},
                             {second, std::polar(amp * 0.8, 1.9 + n)}},
                            sigma_for(amp, 37), 2, 4, rng);
      j.job.cfg.tail_log2 = 5;
      finish_job(j, rng);
      j.truth = 64 * first;
      j.label = "(31, 2) direct path 20 dB down " + std::to_string(ref - first) + " samples ahead";
      jobs.push_back(j);
    }
    // The plain tail mean of the same CIRs must miss the direct path in at
    // least half of them, or the case does not hold the copies it is written for.
    int plain_misses = 0;
    for (const Job &j : jobs) {
      FpJob plain = j.job;
      plain.context.delta_log2 = 5;
      const FpResult without = fp_model(plain, j.taps);
      if (std::fabs(wrap_diff(without.first_path, j.truth, j.job.size, true)) > 32) plain_misses++;
    }
    bool first_job = true;
    floor_bench("reflection_20db_copies_31_2", jobs, easy, 161, [&](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": missed by " + std::to_string(d / 64) + " samples");
      if (first_job && plain_misses * 2 < int(jobs.size()))
        out.fail("the plain tail mean misses the direct path in only " + std::to_string(plain_misses) + " frames");
      first_job = false;
    });
    std::printf("    the plain tail mean misses the direct path in %d of %zu frames\n", plain_misses, jobs.size());
  }

  // A direct path 20 dB below a reflection 18 samples later at (15, 2). With
  // the reference path at index 12 the direct path lies at index 54 to 55, after
  // the peak, and only the wrapped search reaches it.
  {
    Rng rng(151);
    std::vector<Job> jobs;
    for (int n = 0; n < 6; n++) {
      const double amp = 1 << 20;
      const double ref = 12 + rng.uniform() - 0.5;
      const double first = ref - 18 - rng.uniform() * 0.5;
      Job j = pre_job(60, {{first, std::polar(amp / 10, 0.9 * n)}, {ref, std::polar(amp, 0.3)}}, sigma_for(amp, 45),
                      255, 32, rng);
      j.job.cfg.tail_start = 34;
      j.job.cfg.tail_log2 = 4;
      finish_job(j, rng);
      j.truth = 64 * (first + 60);
      j.label = "(15, 2) direct path 20 dB down at " + std::to_string(first + 60);
      jobs.push_back(j);
    }

    // The direct path at index 0, so the walk from its rising edge at 59
    // crosses the end of the CIR.
    for (int n = 0; n < 2; n++) {
      const double amp = 1 << 20;
      const double first = 0.2 * (rng.uniform() - 0.5);
      Job j = pre_job(60, {{first, std::polar(amp / 10, 0.4 + n)}, {12.0 + first, std::polar(amp, 0.3)}},
                      sigma_for(amp, 45), 255, 32, rng);
      j.job.cfg.tail_start = 34;
      j.job.cfg.tail_log2 = 4;
      finish_job(j, rng);
      j.truth = 64 * (first < 0 ? first + 60 : first);
      j.label = "(15, 2) direct path 20 dB down at " + std::to_string(first) + ", walk across the end";
      jobs.push_back(j);
    }
    case_directed("reflection_20db_wrap_15_2", jobs, easy, 151, [](const Job &j, Outcome &out) {
      const double d = wrap_diff(j.expected.first_path, j.truth, j.job.size, true);
      if (std::fabs(d) > 32 || !j.expected.found)
        out.fail(j.label + ": missed by " + std::to_string(d / 64) + " samples");
      if (j.trace.low <= int(j.expected.peak_idx)) out.fail(j.label + ": search start does not wrap");
    });
  }

  // ALIASING AT N = 60
  {
    Rng rng(31);
    std::vector<Job> jobs;
    for (int n = 0; n < 8; n++) {
      double amp = 1 << 20;
      double ref = 12 + rng.uniform();
      double late = ref + 49 + rng.uniform() * 2;  // lands at index 1 to 3 after the wrap
      std::vector<Path> paths{{ref, std::polar(amp, 0.2)}, {late, std::polar(amp * 0.5, 1.3)}};
      Job j = pre_job(60, paths, amp * 0.00387, 255, 40, rng, n < 4 ? 4 : 0);
      j.job.cfg.tail_start = 28;
      j.job.cfg.tail_log2 = 4;
      finish_job(j, rng);
      j.truth = 64 * (late - 60);
      j.label = "alias " + std::to_string(n);
      jobs.push_back(j);
    }
    case_directed("alias_n60", jobs, easy, 31, [](const Job &j, Outcome &out) {
      double d = wrap_diff(j.expected.first_path, j.truth, 60, true);
      if (j.job.cfg.sidelobe_shift != 0 && std::fabs(d) > 32) out.fail(j.label + ": aliased path not reported first");

      // The aliased path stands about 39 dB above the noise, so with the guard off its
      // precursor sidelobe crosses and may be reported instead.
      if (j.job.cfg.sidelobe_shift == 0 && std::fabs(d) > 32 && std::fabs(d + 192) > 32)
        out.fail(j.label + ": neither the aliased path nor its sidelobe reported first");
    });
  }

  // NO CROSSING
  {
    Rng rng(41);
    std::vector<Job> jobs;
    for (int n = 0; n < 4; n++) {
      int size = kSizes[rng.range(0, 8)];
      double sigma = 1000;
      double ref = size - kD0Samples + rng.uniform();
      std::vector<Path> paths{{ref, std::polar(sigma * 3, 0.5)}};
      Job j = pre_job(size, paths, sigma, 255, 30, rng);
      j.label = "N=" + std::to_string(size);
      jobs.push_back(j);
    }
    case_directed("no_crossing", jobs, easy, 41, [](const Job &j, Outcome &out) {
      if (j.expected.found) out.fail(j.label + ": found set without a crossing");
    });
  }

  // LATENCY WITH AN IDEAL READ PORT
  {
    Rng rng(51);
    std::vector<Job> jobs;
    const unsigned shifts[] = {4, 0, 7, 15};
    for (int n = 0; n < 4; n++) {
      int size = kSizes[rng.range(0, 8)];
      double ref = size - kD0Samples + rng.uniform();
      Job j = pre_job(size, {{ref, std::polar(1e6, 0.1)}}, 100, 64, 40, rng, shifts[n]);
      j.label = "N=" + std::to_string(size);
      jobs.push_back(j);
    }
    Job s = sts_job(256, {{100.3, std::polar(1e6, 0.4)}}, 100, 64, 40, rng);
    s.label = "STS";
    jobs.push_back(s);
    Settings ideal;
    ideal.offer_gap_max = 0;
    Bench bench(ideal, 51);
    for (auto &j : jobs) bench.src[j.job.src == CirSource::pre ? 0 : 1].queue.push_back(j);
    bench.run(100000);
    std::vector<std::string> info;
    for (auto l : bench.latency) {
      info.push_back("tap_last to result " + std::to_string(l) + " cycles");
      if (l != 91) bench.out.fail("latency " + std::to_string(l) + ", expected 91");
    }
    if (bench.latency.size() != jobs.size()) bench.out.fail("missing results");
    report("latency_91", bench.out, info);
  }

  // PEAK-RELATIVE FLOOR
  case_floor_code_copies(easy);
  case_floor_sts_sidelobes(easy);
  case_floor_weak_early_path(easy);
  case_floor_random("floor_random", 60, stress, 131);

  // STS CIR OF RANDOM POLARITIES
  case_sts_polarity_sidelobes(easy);
  case_sts_paths_on_one_residue(easy);
  case_sts_clean_path(easy);
  case_sts_weak_direct(stress);
  case_sts_floor_edges(easy);
  case_sts_target1("sts_target1", 60, easy, 151);
  case_saved_pre_cirs(easy);
  case_saved_long_preamble(easy);
  case_copies_of_paths(stress);
  case_target1_copies(easy);
  case_ternary_copies(easy);

  // CODE SIDELOBE
  case_code_sidelobe_restart();

  // SAME-CYCLE OFFERS
  {
    Rng rng(61);
    Settings tie;
    tie.offer_gap_max = 0;
    Bench bench(tie, 61);
    for (int n = 0; n < 6; n++) {
      Job p = pre_job(124, {{76.3, std::polar(1e6, 0.1)}}, 100, 64, 40, rng);
      p.label = "pre " + std::to_string(n);
      Job s = sts_job(128, {{60.7, std::polar(1e6, 0.4)}}, 100, 64, 40, rng);
      s.label = "sts " + std::to_string(n);
      bench.src[0].queue.push_back(p);
      bench.src[1].queue.push_back(s);
    }
    bench.run(200000);
    if (bench.finished.size() != 12) bench.out.fail("missing results");
    report("both_sources_arrival_order", bench.out);
  }

  if (sweep) {
    // Sweeps 4 to 7 and 12 to 15 reach down to path amplitudes of 2^8, where the tap rounding counts.
    for (uint64_t s = 0; s < 16; s++)
      case_random("sweep_" + std::to_string(s), 250, s & 1, s & 2 ? stress : easy, 1000 + s, true, s & 4 ? 8 : 16);
    for (uint64_t s = 0; s < 8; s++) case_floor_random("sweep_floor_" + std::to_string(s), 200, s & 1 ? stress : easy, 2000 + s);
    case_sts_target1("sweep_sts_target1", 500, stress, 152);
  }

  std::printf("fp: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
