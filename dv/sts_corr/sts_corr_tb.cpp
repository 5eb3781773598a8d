#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Veu_sts_corr_tb.h"
#include "Veu_sts_corr_tb___024root.h"
#include "eu_model_sts.h"
#include "eu_random.h"
#include "eu_watchdog.h"
#include "verilated.h"

using namespace eu;

namespace {

constexpr int kSampleBits = 8;
constexpr int kNeighbourReads = 7;
constexpr int64_t kTapMax = (int64_t(1) << (kStsTapBits - 1)) - 1;

constexpr int kAnyTap = 99;

enum class Signal { kRandom, kPulses };
enum class Abort { kNone, kAbort, kHaltOnly };

// A path at tap w + offset over pulses [from, to), each pulse pol * (i, q)
struct Path {
  int offset = 0;
  size_t from = 0;
  size_t to = SIZE_MAX;
  int i = 127;
  int q = -127;
};

struct Frame {
  StsLayout layout;
  std::vector<Path> paths;  // pulse signal; one full-scale path at tap w when empty
  int early = 0;
  int amplitude = 127;
  Signal signal = Signal::kRandom;
  Abort abort = Abort::kNone;
  int64_t abort_after = 0;  // cycles after the STS start
  bool force_sat = false;
  int expect_ref_tap = kAnyTap;  // chosen tap minus w, checked on the model
  bool edge_check = false;  // one path, every tap against an independent correlation
};

struct Case {
  std::string name;
  std::vector<Frame> frames;
  int sym_samples = 256;
  double skip_rate = 0.0;  // per valid lane
  double invalid_rate = 0.0;  // per lane
  int gen_latency = 30;
  double gen_bubble = 0.0;
  double read_rate = 0.0;  // new APB or relay read per cycle
  uint64_t seed = 1;
};

struct Lanes {
  bool valid[kLanes] = {};
  bool skip[kLanes] = {};
  int64_t address[kLanes] = {};  // unwrapped timebase address
  int i[kLanes] = {};
  int q[kLanes] = {};
};

struct TapRead {
  bool active = false;
  int addr = 0;
  int64_t issued = 0;
};

class Bench {
 public:
  Bench(const Case &c) : case_(c), rng_(c.seed), top_(new Veu_sts_corr_tb) {}

  bool run();

 private:
  // CLOCK
  void cycle();
  void reset();
  void drive_stream();
  void observe();
  void drive_fp();
  void drive_gen();
  void drive_reads();
  void fail(const char *what, int64_t detail = 0) {
    if (errors_ < 8) {
      std::printf("  %s: %s (%lld) at cycle %lld\n", case_.name.c_str(), what, (long long)detail,
                  (long long)now_);
    }
    ++errors_;
  }

  bool run_frame(const Frame &frame);
  void prepare_model();
  void check_frame(const Frame &frame);
  void check_edges(const Frame &frame);

  Case case_;
  Random rng_;
  std::unique_ptr<Veu_sts_corr_tb> top_;
  Watchdog watchdog_;
  int64_t now_ = 0;
  int errors_ = 0;

  // STREAM
  std::deque<Lanes> pipe_;
  int64_t next_address_ = 0;
  int64_t boundary_address_ = -1;  // unwrapped address of B for the frame under way
  bool want_boundary_ = false;
  std::vector<Cplx> samples_;  // by position from the reference RMARKER, as given
  std::vector<Cplx> signal_;  // pulse signal by position
  int64_t last_position_ = 0;
  int64_t expected_end_ = -1;
  int64_t first_position_ = 0;
  int64_t final_position_ = 0;

  // FRAME
  const Frame *frame_ = nullptr;
  std::vector<int> pols_;
  int lead_ = 0;
  int window_ = 0;
  StsResult model_;
  bool in_sts_ = false;
  int64_t sts_start_cycle_ = -1;
  bool begin_now_ = false;
  bool halt_now_ = false;
  bool forced_ = false;
  int forced_tap_ = -1;

  // POLARITY SOURCE
  bool gen_on_ = false;
  int64_t gen_ready_at_ = 0;
  size_t gen_next_ = 0;
  size_t pops_ = 0;
  int gen_starts_ = 0;
  int gen_stops_ = 0;

  // FIRST-PATH ENGINE SIDE
  enum class Fp { kIdle, kStream, kReads, kDone } fp_ = Fp::kIdle;
  int64_t fp_accepted_ = -1;
  int fp_reads_sent_ = 0;
  int fp_reads_back_ = 0;
  std::deque<int> fp_read_addrs_;
  int64_t fp_done_at_ = 0;
  std::vector<int> stream_idx_;
  std::vector<Cplx> stream_tap_;
  bool stream_last_seen_ = false;
  bool job_seen_ = false;
  bool job_done_now_ = false;
  int jobs_ = 0;

  // TAP READS
  TapRead apb_;
  TapRead relay_;
  bool owned_ = false;
  bool owned_prev_ = false;
  bool owned_prev2_ = false;
  bool taps_known_ = false;
  std::vector<Cplx> readable_;
  int reads_checked_ = 0;
  int reads_refused_ = 0;

  // RESULTS
  std::vector<Cplx> ref_sums_;
  std::vector<int64_t> ref_cycles_;
  std::vector<int64_t> active_edges_;  // rise, fall, rise, ...
  bool active_prev_ = false;
  int fifo_peak_ = 0;
  int64_t stream_cycles_ = 0;
  int sat_pulses_ = 0;
  int sts_done_ = 0;
  int64_t done_cycle_ = 0;
  int sts_end_ = 0;
  bool busy_prev_ = false;
};

void Bench::reset() {
  top_->rst_n = 0;
  for (int n = 0; n < 4; ++n) {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }
  top_->rst_n = 1;
}

// One lane set enters the stream, and the set of two cycles ago leaves the timebase.
void Bench::drive_stream() {
  Lanes in;
  for (int l = 0; l < kLanes; ++l) {
    in.valid[l] = !rng_.chance(case_.invalid_rate);
    in.skip[l] = in.valid[l] && rng_.chance(case_.skip_rate);
    const int amplitude = frame_ ? frame_->amplitude : 127;
    in.i[l] = int(rng_.range(-amplitude, amplitude));
    in.q[l] = int(rng_.range(-amplitude, amplitude));
  }
  uint32_t valid = 0, skip = 0;
  for (int l = 0; l < kLanes; ++l) {
    valid |= uint32_t(in.valid[l]) << l;
    skip |= uint32_t(in.skip[l]) << l;
  }
  top_->in_valid = 1;
  top_->in_lane_valid = valid;
  top_->in_skip = skip;
  pipe_.push_back(in);

  Lanes out;
  if (pipe_.size() > 2) {
    out = pipe_.front();
    pipe_.pop_front();
  }

  // Timebase addresses and the boundary
  const int64_t n = case_.sym_samples;
  for (int l = 0; l < kLanes; ++l) {
    if (!out.valid[l]) continue;
    next_address_ += out.skip[l] ? 1 : 0;
    out.address[l] = next_address_++;
    const int64_t offset = out.address[l] % n;
    if (want_boundary_ && (offset == 0 || (offset == 1 && out.skip[l]))) {
      want_boundary_ = false;
      boundary_address_ = out.address[l] - offset;
    }
  }

  // Samples by position: the model sees what was given and zero where a position was passed over
  uint64_t addr_word = 0, i_word = 0, q_word = 0;
  for (int l = 0; l < kLanes; ++l) {
    int i = out.i[l], q = out.q[l];
    if (out.valid[l] && boundary_address_ >= 0 && frame_) {
      const int64_t position = kD0Samples + out.address[l] - boundary_address_;
      if (position >= 0) {
        // An edge check keeps random samples outside the window span, where no tap may take them.
        const bool spanned = position >= first_position_ && position <= final_position_;
        if (frame_->signal == Signal::kPulses && (spanned || !frame_->edge_check)) {
          const bool inside = position < int64_t(signal_.size());
          i = inside ? int(signal_[position].i) : 0;
          q = inside ? int(signal_[position].q) : 0;
        }
        if (position >= int64_t(samples_.size())) samples_.resize(position + 1);
        samples_[position] = Cplx{i, q};
        last_position_ = position;
      }
    }
    addr_word |= uint64_t(out.address[l] % n) << (10 * l);
    i_word |= uint64_t(uint8_t(i)) << (kSampleBits * l);
    q_word |= uint64_t(uint8_t(q)) << (kSampleBits * l);
  }
  top_->out_addr = addr_word;
  top_->out_i = uint32_t(i_word);
  top_->out_q = uint32_t(q_word);
}

void Bench::drive_gen() {
  const bool ready = gen_on_ && now_ >= gen_ready_at_ && gen_next_ < pols_.size() &&
                     !rng_.chance(case_.gen_bubble);
  top_->gen_valid = ready;
  top_->gen_pol = ready ? (pols_[gen_next_] > 0) : 0;
}

void Bench::drive_fp() {
  top_->job_ready = fp_ == Fp::kIdle;
  top_->tap_ready = fp_ == Fp::kStream && now_ >= fp_accepted_ + 2 && !stream_last_seen_;
  top_->rd_valid = 0;
  top_->rd_addr = 0;
  if (fp_ == Fp::kReads && fp_reads_sent_ < kNeighbourReads && now_ >= fp_done_at_) {
    if (fp_read_addrs_.size() <= size_t(fp_reads_sent_)) {
      fp_read_addrs_.push_back(int(rng_.range(0, window_ - 1)));
    }
    top_->rd_valid = 1;
    top_->rd_addr = fp_read_addrs_[fp_reads_sent_];
  }
  top_->job_done = job_done_now_;
}

void Bench::drive_reads() {
  for (TapRead *read : {&apb_, &relay_}) {
    if (!read->active && rng_.chance(case_.read_rate)) {
      read->active = true;
      read->addr = int(rng_.range(0, (window_ ? window_ : 128) - 1));
      read->issued = now_;
    }
  }
  top_->apb_req = apb_.active;
  top_->apb_addr = apb_.addr;
  top_->relay_req = relay_.active;
  top_->relay_addr = relay_.addr;
}

void Bench::observe() {
  if (std::getenv("STS_TRACE") &&
      (top_->gen_start || top_->gen_stop || top_->relay_sts_done || top_->sts_end ||
       top_->begin_sts || top_->halt || top_->arm || top_->job_done)) {
    std::printf("    %lld: start %d stop %d done %d end %d begin %d halt %d arm %d jobdone %d busy %d\n",
                (long long)now_, top_->gen_start, top_->gen_stop, top_->relay_sts_done,
                top_->sts_end, top_->begin_sts, top_->halt, top_->arm, top_->job_done,
                top_->sts_busy);
  }
  // Polarity source
  if (top_->gen_ready) {
    if (!top_->gen_valid) fail("polarity taken while not valid");
    ++pops_;
    ++gen_next_;
  }
  if (top_->gen_start) {
    taps_known_ = false;
    ++gen_starts_;
    gen_on_ = true;
    gen_next_ = 0;
    gen_ready_at_ = now_ + case_.gen_latency;
    owned_ = true;
  }
  if (top_->gen_stop) {
    ++gen_stops_;
    gen_on_ = false;
    owned_ = false;
  }

  // First-path engine side
  if (top_->job_valid && top_->job_ready) {
    if (fp_ != Fp::kIdle) fail("job accepted while busy");
    if (top_->job_src != 1) fail("job source", top_->job_src);
    if (int(top_->job_size) != window_) fail("job size", top_->job_size);
    fp_ = Fp::kStream;
    fp_accepted_ = now_;
    ++jobs_;
  }
  if (top_->tap_valid) {
    if (!top_->tap_ready) fail("tap offered while not ready");
    stream_idx_.push_back(int(top_->tap_idx));
    stream_tap_.push_back(Cplx{sign_extend(uint32_t(top_->tap_i), kTapBits),
                               sign_extend(uint32_t(top_->tap_q), kTapBits)});
    if (top_->tap_last) {
      stream_cycles_ = now_ - fp_accepted_;
      stream_last_seen_ = true;
      fp_ = Fp::kReads;
      fp_done_at_ = now_ + 5;
      fp_reads_sent_ = 0;
      fp_reads_back_ = 0;
      fp_read_addrs_.clear();
    }
  }
  if (top_->rd_valid && top_->rd_ready) ++fp_reads_sent_;
  if (top_->rd_data_valid) {
    if (fp_reads_back_ >= fp_reads_sent_) {
      fail("neighbourhood data without a read");
    } else {
      const int addr = fp_read_addrs_[fp_reads_back_++];
      Cplx got{sign_extend(uint32_t(top_->rd_data_i), kTapBits),
               sign_extend(uint32_t(top_->rd_data_q), kTapBits)};
      if (got != model_.taps[addr]) fail("neighbourhood read", addr);
    }
    if (fp_reads_back_ == kNeighbourReads) {
      fp_ = Fp::kDone;
      fp_done_at_ = now_ + 3;
    }
  }
  job_done_now_ = false;
  if (fp_ == Fp::kDone && now_ >= fp_done_at_) {
    job_done_now_ = true;
    fp_ = Fp::kIdle;
  }

  // Tap reads
  struct Port {
    TapRead *read;
    bool ack, err;
    uint32_t i, q;
  } ports[2] = {{&apb_, bool(top_->apb_ack), bool(top_->apb_err), uint32_t(top_->apb_data_i),
                 uint32_t(top_->apb_data_q)},
                {&relay_, bool(top_->relay_ack), bool(top_->relay_err),
                 uint32_t(top_->relay_data_i), uint32_t(top_->relay_data_q)}};
  for (Port &port : ports) {
    if ((port.ack || port.err) && !port.read->active) fail("tap read answered without a request");
    if (port.ack && port.err) fail("tap read acked and refused");
    if (port.err) {
      if (!owned_prev_ && !owned_prev2_) fail("tap read refused while the taps were free");
      ++reads_refused_;
      port.read->active = false;
    } else if (port.ack) {
      Cplx got{sign_extend(port.i, kStsTapBits), sign_extend(port.q, kStsTapBits)};
      const int addr = port.read->addr;
      const Cplx expected = addr < int(readable_.size()) ? readable_[addr] : Cplx{};
      if (taps_known_ && got != expected) fail("tap read data", addr);
      ++reads_checked_;
      port.read->active = false;
    }
  }

  // Results
  if (top_->ref_valid) {
    if (!top_->ref_active) fail("reference sum outside a segment");
    ref_sums_.push_back(Cplx{sign_extend(uint32_t(top_->ref_re), 24),
                             sign_extend(uint32_t(top_->ref_im), 24)});
    ref_cycles_.push_back(now_);
  }
  if (bool(top_->ref_active) != active_prev_) active_edges_.push_back(now_);
  fifo_peak_ = std::max(fifo_peak_, int(top_->rootp->eu_sts_corr_tb__DOT__u_corr__DOT__u_fifo__DOT__count_q));
  active_prev_ = top_->ref_active;
  if (top_->sts_sat) ++sat_pulses_;
  if (top_->relay_sts_done) {
    ++sts_done_;
    done_cycle_ = now_;
    if (!top_->job_valid) fail("sts_done without the job");
    prepare_model();
  }
  if (top_->sts_end) {
    ++sts_end_;
    if (now_ != expected_end_) fail("frame end cycle", now_ - expected_end_);
  }
  if (top_->sts_busy && !busy_prev_ && !in_sts_) fail("busy outside a frame");
  busy_prev_ = top_->sts_busy;
}

void Bench::cycle() {
  drive_stream();
  drive_gen();
  drive_fp();
  drive_reads();
  top_->begin_sts = begin_now_;
  top_->halt = halt_now_;
  top_->csr_abort = halt_now_ && frame_ && frame_->abort == Abort::kAbort;
  top_->clk = 0;
  top_->eval();
  observe();

  // Expected frame end: the cycle after a timebase lane reaches the last window position
  if (in_sts_ && expected_end_ < 0 && frame_ && boundary_address_ >= 0 && now_ >= sts_start_cycle_) {
    if (last_position_ >= final_position_ && frame_->abort == Abort::kNone) expected_end_ = now_ + 1;
  }

  top_->clk = 1;
  top_->eval();
  owned_prev2_ = owned_prev_;
  owned_prev_ = owned_;
  begin_now_ = false;
  halt_now_ = false;
  top_->arm = 0;
  top_->set = 0;
  top_->early_valid = 0;
  ++now_;
  if (!watchdog_.tick()) fail("watchdog");
}

bool Bench::run_frame(const Frame &frame) {
  frame_ = &frame;
  window_ = sts_window(frame.layout);
  const std::vector<int64_t> chips = sts_pulse_chips(frame.layout);
  pols_.assign(chips.size(), 1);
  for (int &pol : pols_) pol = rng_.chance(0.5) ? 1 : -1;
  lead_ = sts_lead(frame.layout, frame.early);
  first_position_ = sts_first_position(frame.layout, lead_);
  final_position_ = sts_last_position(frame.layout, lead_);
  // An abort must fall inside the STS, which lasts about a quarter cycle per position.
  const int64_t abort_after = std::min<int64_t>(frame.abort_after, final_position_ / 8);
  samples_.clear();
  last_position_ = 0;
  expected_end_ = -1;
  stream_idx_.clear();
  stream_tap_.clear();
  stream_last_seen_ = false;
  ref_sums_.clear();
  ref_cycles_.clear();
  active_edges_.clear();
  sat_pulses_ = 0;
  sts_done_ = 0;
  sts_end_ = 0;
  pops_ = 0;
  gen_starts_ = 0;
  gen_stops_ = 0;
  jobs_ = 0;
  forced_ = false;
  boundary_address_ = -1;

  // Pulse signal: every pulse at the reference path at full scale, or the frame's paths
  signal_.clear();
  if (frame.signal == Signal::kPulses) {
    std::vector<Path> paths = frame.paths;
    if (paths.empty()) paths.push_back(Path{0, 0, SIZE_MAX, frame.amplitude, -frame.amplitude});
    signal_.assign(2 * chips.back() + 3, Cplx{});
    for (const Path &path : paths) {
      for (size_t n = path.from; n < chips.size() && n < path.to; ++n) {
        Cplx &x = signal_[2 * chips[n] + path.offset];
        x.i = std::clamp<int64_t>(x.i + int64_t(pols_[n]) * path.i, -128, 127);
        x.q = std::clamp<int64_t>(x.q + int64_t(pols_[n]) * path.q, -128, 127);
      }
    }
  }

  // Arm, set, early estimate
  top_->segs = frame.layout.segs;
  top_->spacing8 = frame.layout.spacing8;
  top_->seg_kchips = frame.layout.seg_kchips;
  top_->gap0 = frame.layout.gap0;
  top_->gap = frame.layout.gap;
  top_->margin = frame.layout.margin;
  top_->fp_thresh_mult = 0x44;
  top_->fp_tail_start = uint32_t(rng_.range(0, window_ + 20));
  top_->fp_tail_log2 = uint32_t(rng_.range(0, 9));
  top_->arm = 1;
  cycle();
  top_->set = 1;
  cycle();
  for (int n = 0; n < 3; ++n) cycle();
  top_->early_valid = 1;
  top_->early_chips = uint32_t(rng_.range(0, 64));
  cycle();
  top_->early_valid = 1;
  top_->early_chips = uint32_t(frame.early);
  cycle();

  // Boundary: the next frame start at the timebase output, begin two cycles later
  want_boundary_ = true;
  in_sts_ = true;
  watchdog_.arm(uint64_t(8 * chips.back() + 400000), case_.name);
  while (want_boundary_ && errors_ == 0 && !watchdog_.expired()) cycle();
  cycle();
  begin_now_ = true;
  cycle();
  sts_start_cycle_ = now_;

  // Run to the end of the job
  bool aborted = false;
  while (errors_ == 0 && !watchdog_.expired()) {
    if (frame.abort != Abort::kNone && !aborted && now_ >= sts_start_cycle_ + abort_after) {
      halt_now_ = true;
      aborted = true;
      cycle();
      for (int n = 0; n < 20; ++n) cycle();
      break;
    }
    if (frame.force_sat && !forced_ && pops_ > 40) {
      // Preload the reference tap near the top; every later term at it is positive.
      auto *root = top_->rootp;
      const int period = frame.layout.spacing8 ? 16 : 8;
      const int residue = lead_ % period;
      const int row = lead_ / period;
      auto &taps = root->eu_sts_corr_tb__DOT__u_acc__DOT__taps;
      const int turn = frame.layout.spacing8 ? 4 : 2;
      const int head = int(root->eu_sts_corr_tb__DOT__u_acc__DOT__ring_phase);
      const int slot = (residue / 4 - head + turn) % turn;
      const int base = ((row * 4 + slot) * kLanes + residue % 4) * 2 * kStsTapBits;
      const int64_t high = kTapMax - 1000;
      for (int bit = 0; bit < 2 * kStsTapBits; ++bit) {
        const int64_t part = bit < kStsTapBits ? high : -high;
        const bool one = (uint64_t(part) >> (bit % kStsTapBits)) & 1;
        const int at = base + bit;
        taps[at / 32] = (taps[at / 32] & ~(1u << (at % 32))) | (uint32_t(one) << (at % 32));
      }
      forced_ = true;
      forced_tap_ = lead_;
    }
    cycle();
    if (fp_ == Fp::kIdle && jobs_ == 1 && !job_done_now_) break;
  }
  in_sts_ = false;
  for (int n = 0; n < 4; ++n) cycle();
  if (watchdog_.expired()) return false;

  if (frame.abort == Abort::kNone) {
    check_frame(frame);
    if (frame.edge_check) check_edges(frame);
  } else {
    if (sts_done_ != 0 || jobs_ != 0) fail("job after an abort");
    if (sts_end_ != 0) fail("frame end after an abort");
    if (gen_starts_ != 1 || gen_stops_ != 1) fail("generator start and stop", gen_stops_);
    if (top_->sts_busy) fail("busy after an abort");
  }
  frame_ = nullptr;
  return errors_ == 0;
}

// The taps are final when the job is offered.
void Bench::prepare_model() {
  model_ = sts_correlate(frame_->layout, samples_, pols_, lead_);
  if (forced_) {
    // The preloaded tap must stop at the limits; the other taps follow the model.
    model_.taps[forced_tap_] = Cplx{kTapMax, -kTapMax - 1};
    model_.saturated = true;
  }
  readable_ = model_.taps;
  taps_known_ = true;
}

void Bench::check_frame(const Frame &frame) {
  const size_t pulses = pols_.size();
  if (sts_done_ != 1) {
    fail("no STS job");
    return;
  }
  if (gen_starts_ != 1 || gen_stops_ != 1) fail("generator start and stop", gen_starts_);
  if (frame.force_sat && !forced_) fail("tap never preloaded");
  if (pops_ != pulses) fail("polarity pops", int64_t(pops_));
  if (sts_end_ != 1) fail("frame ends", sts_end_);
  if (sts_done_ != 1 || jobs_ != 1) fail("STS jobs", jobs_);
  if (int(top_->relay_lead) != lead_) fail("relay lead", top_->relay_lead);
  if (size_t(top_->relay_pulses) != pulses) fail("relay pulses", top_->relay_pulses);
  if (bool(top_->relay_sts_sat) != model_.saturated) fail("relay saturation", model_.saturated);
  if (sat_pulses_ != (model_.saturated ? 1 : 0)) fail("saturation pulses", sat_pulses_);
  if (top_->sts_busy) fail("busy after the job");

  // Stream order: the tail first, then increasing index, every index once
  const int tail_start = int(top_->fp_tail_start) >= window_ ? 0 : int(top_->fp_tail_start);
  int exponent = int(top_->fp_tail_log2);
  while ((1 << exponent) > window_) --exponent;
  const int tail_len = 1 << exponent;
  std::vector<int> order;
  for (int j = 0; j < tail_len; ++j) order.push_back((tail_start + j) % window_);
  for (int t = 0; t < window_; ++t) {
    if ((t - tail_start + window_) % window_ >= tail_len) order.push_back(t);
  }
  if (stream_idx_ != order) fail("stream order", int64_t(stream_idx_.size()));
  for (size_t n = 0; n < stream_idx_.size() && n < stream_tap_.size(); ++n) {
    if (stream_tap_[n] != model_.taps[stream_idx_[n]]) {
      fail("tap value", stream_idx_[n]);
    }
  }

  // Reference sums: the chosen tap's blocks after the two choice blocks
  if (ref_sums_ != model_.ref_sums) fail("reference sums", int64_t(ref_sums_.size()));
  if (frame.expect_ref_tap != kAnyTap && model_.ref_tap != lead_ + frame.expect_ref_tap) {
    fail("model reference tap", model_.ref_tap - lead_);
  }

  // Without slips or generator waits a period is P/4 cycles: active rises 15 periods before
  // the first block sum of a segment and falls one period after the last one. The first
  // segment's first block is at tap w and not offered: its end lies 32 periods and the quad
  // distance from tap w to the chosen tap before the first offered sum.
  const bool steady = case_.skip_rate == 0 && case_.invalid_rate == 0 && case_.gen_bubble == 0;
  const size_t blocks = size_t(frame.layout.seg_kchips) * 1024 / sts_spacing(frame.layout) / 16;
  if (steady && ref_cycles_.size() == model_.ref_sums.size() && blocks > 2) {
    const int64_t quads = sts_spacing(frame.layout) / 2;
    const bool gaps = (frame.layout.gap & ~7) != 0;
    const int64_t shift = 32 * quads + model_.ref_tap / 4 - lead_ / 4;
    std::vector<int64_t> expected;
    for (int seg = 0; seg < frame.layout.segs; ++seg) {
      if (seg == 0) {
        expected.push_back(ref_cycles_[0] - shift - 15 * quads);
      } else if (gaps) {
        expected.push_back(ref_cycles_[seg * blocks - 2] - 15 * quads);
      }
      if (seg == frame.layout.segs - 1) {
        expected.push_back(std::min(ref_cycles_.back() + quads, done_cycle_));
      } else if (gaps) {
        expected.push_back(ref_cycles_[(seg + 1) * blocks - 3] + quads);
      }
    }
    if (active_edges_ != expected) fail("active edges", int64_t(active_edges_.size()));
  }
}

// The independent correlation pairs every pulse n with every sent pulse m of
// the path: pulse n reads the sample 2 chip(n) - w + t, which holds pulse m
// when t = w + offset - 2 (chip(n) - chip(m)).
void Bench::check_edges(const Frame &frame) {
  if (frame.paths.size() != 1 || frame.signal != Signal::kPulses) {
    fail("edge check needs one path of pulses");
    return;
  }
  const Path &path = frame.paths.front();
  const std::vector<int64_t> chips = sts_pulse_chips(frame.layout);
  const int64_t at = lead_ + path.offset;
  const int period = 2 * sts_spacing(frame.layout);
  const std::complex<double> amplitude(path.i, path.q);
  std::vector<std::complex<double>> expected(static_cast<size_t>(window_));
  for (size_t n = 0; n < chips.size(); ++n) {
    const auto nearest = std::lower_bound(chips.begin(), chips.end(), chips[n] - at / 2 - 1);
    for (size_t m = std::max(path.from, size_t(nearest - chips.begin())); m < chips.size() && m < path.to; ++m) {
      const int64_t tap = at - 2 * (chips[n] - chips[m]);
      if (tap >= window_) break;
      if (tap >= 0) expected[size_t(tap)] += double(pols_[n] * pols_[m]) * amplitude;
    }
  }

  std::vector<Cplx> streamed(static_cast<size_t>(window_));
  for (size_t n = 0; n < stream_idx_.size() && n < stream_tap_.size(); ++n) {
    if (stream_idx_[n] >= 0 && stream_idx_[n] < window_) streamed[size_t(stream_idx_[n])] = stream_tap_[n];
  }
  auto same = [](const Cplx &tap, std::complex<double> value) {
    return double(tap.i) == value.real() && double(tap.q) == value.imag();
  };

  // First and last 32 taps against the model, tap by tap
  for (int t = 0; t < window_; ++t) {
    const bool edge = t < 32 || t >= window_ - 32;
    if (edge && streamed[size_t(t)] != model_.taps[size_t(t)]) fail("edge tap against the model", t);
  }

  // Every tap against the independent correlation, and nothing off the spacing grid
  double sidelobes = 0;
  double largest = 0;
  int counted = 0;
  for (int t = 0; t < window_; ++t) {
    if (!same(streamed[size_t(t)], expected[size_t(t)])) fail("tap against the independent correlation", t);
    const int64_t distance = t - at;
    const bool on_grid = ((distance % period) + period) % period == 0;
    if (!on_grid && streamed[size_t(t)] != Cplx{}) fail("tap off the spacing grid", t);
    if (on_grid && std::llabs(distance) > period) {
      sidelobes += std::norm(expected[size_t(t)]);
      largest = std::max(largest, std::norm(expected[size_t(t)]));
      ++counted;
    }
  }
  if (!same(streamed[size_t(at)], double(chips.size() - path.from) * amplitude)) fail("path tap", at);

  // The sidelobe at k spacings is the path times the sum of pol(n) pol(n - k).
  const double mean_level = std::norm(amplitude) * double(chips.size());
  std::printf("  %s: %d sidelobe taps at %.2f times the mean polarity sidelobe, largest %.2f\n",
              case_.name.c_str(), counted, counted ? sidelobes / counted / mean_level : 0.0,
              largest / mean_level);
}

bool Bench::run() {
  reset();
  watchdog_.arm(100000, case_.name);
  for (int n = 0; n < 20; ++n) cycle();
  for (const Frame &frame : case_.frames) {
    if (!run_frame(frame)) break;
  }
  // A last round of reads on the final taps
  for (int n = 0; n < 200 && errors_ == 0; ++n) cycle();
  top_->final();
  std::printf("  %s: %lld cycles, FIFO peak %d quads, last tap stream %lld cycles\n",
              case_.name.c_str(), (long long)now_, fifo_peak_, (long long)stream_cycles_);
  return errors_ == 0;
}

// CASES
Frame frame_of(bool spacing8, int segs, int kchips, int gap0, int gap, int early, int margin) {
  Frame frame;
  frame.layout.spacing8 = spacing8;
  frame.layout.segs = segs;
  frame.layout.seg_kchips = kchips;
  frame.layout.gap0 = gap0;
  frame.layout.gap = gap;
  frame.layout.margin = margin;
  frame.early = early;
  return frame;
}

std::vector<Case> short_cases() {
  std::vector<Case> cases;
  auto add = [&](const std::string &name, std::vector<Frame> frames, double skip, double invalid,
                 uint64_t seed) {
    Case c;
    c.name = name;
    c.frames = frames;
    c.skip_rate = skip;
    c.invalid_rate = invalid;
    c.read_rate = 0.02;
    c.seed = seed;
    c.sym_samples = 60 + 4 * int(seed % 240);
    cases.push_back(c);
  };
  add("sts_corr.spacing8_plain", {frame_of(true, 1, 1, 256, 0, 10, 20)}, 0, 0, 1);
  add("sts_corr.spacing4_plain", {frame_of(false, 1, 1, 256, 0, 10, 20)}, 0, 0, 2);
  add("sts_corr.lead_zero", {frame_of(true, 1, 1, 256, 0, 0, 0)}, 0, 0, 3);
  add("sts_corr.lead_clamped8", {frame_of(true, 1, 1, 256, 0, 64, 255)}, 0, 0, 4);
  add("sts_corr.lead_clamped4", {frame_of(false, 1, 1, 300, 0, 64, 40)}, 0, 0, 5);
  add("sts_corr.slips8", {frame_of(true, 2, 2, 512, 64, 20, 16)}, 0.003, 0.003, 6);
  add("sts_corr.slips4", {frame_of(false, 3, 1, 264, 8, 33, 7)}, 0.004, 0.002, 7);
  add("sts_corr.gap_zero", {frame_of(false, 2, 1, 256, 0, 5, 3)}, 0.002, 0.002, 8);
  add("sts_corr.four_segments", {frame_of(true, 4, 1, 1024, 200, 40, 9)}, 0.002, 0.001, 9);
  {
    Frame frame = frame_of(true, 2, 4, 256, 32, 12, 30);
    frame.abort = Abort::kAbort;
    frame.abort_after = 700;
    Frame halted = frame_of(false, 1, 2, 256, 0, 12, 30);
    halted.abort = Abort::kHaltOnly;
    halted.abort_after = 900;
    add("sts_corr.abort_then_frame",
        {frame, frame_of(true, 1, 1, 256, 0, 12, 30), halted, frame_of(false, 1, 1, 256, 0, 3, 1)},
        0.002, 0.002, 10);
  }
  add("sts_corr.back_to_back",
      {frame_of(true, 1, 1, 256, 0, 10, 5), frame_of(false, 2, 1, 512, 16, 60, 100),
       frame_of(true, 1, 2, 256, 0, 1, 1)},
      0.001, 0.001, 11);
  {
    Frame frame = frame_of(false, 1, 4, 256, 0, 8, 4);
    frame.signal = Signal::kPulses;
    add("sts_corr.pulses_full_scale", {frame}, 0.002, 0.002, 12);
  }
  {
    Frame frame = frame_of(true, 1, 2, 256, 0, 8, 4);
    frame.signal = Signal::kPulses;
    frame.force_sat = true;
    add("sts_corr.forced_saturation", {frame}, 0.0, 0.0, 13);
  }
  {
    Case &c = cases.emplace_back();
    c.name = "sts_corr.slow_generator";
    c.frames = {frame_of(false, 1, 2, 256, 0, 64, 255)};
    c.gen_latency = 120;
    c.gen_bubble = 0.25;
    c.read_rate = 0.05;
    c.seed = 14;
  }
  {
    // Review case R12: the longest STS at full scale and +40 ppm must not saturate.
    Frame frame = frame_of(false, 4, 128, 65528, 65528, 64, 255);
    frame.signal = Signal::kPulses;
    add("sts_corr.longest_full_scale4", {frame}, 40e-6, 0.0, 16);
  }
  // Reference-tap choice at each candidate, at both spacings, with a weaker path beside it
  for (bool spacing8 : {false, true}) {
    for (int offset = -2; offset <= 2; ++offset) {
      Frame frame = frame_of(spacing8, 1, 1, 256, 0, 10, 20);
      frame.signal = Signal::kPulses;
      const int weaker = (offset + 5) % 5 - 2;
      frame.paths = {Path{offset, 0, SIZE_MAX, 90, -40}, Path{weaker, 0, SIZE_MAX, 60, 50}};
      frame.expect_ref_tap = offset;
      const std::string name = std::string("sts_corr.choice") + (spacing8 ? "8" : "4") + "_" +
                               (offset < 0 ? "m" : "p") + std::to_string(std::abs(offset));
      add(name, {frame}, spacing8 ? 0.0 : 0.001, 0.0, uint64_t(30 + offset + (spacing8 ? 10 : 0)));
    }
  }
  // Equal magnitudes: the earlier tap wins; one more at the later tap makes it win
  for (bool spacing8 : {false, true}) {
    Frame frame = frame_of(spacing8, 1, 1, 256, 0, 10, 20);
    frame.signal = Signal::kPulses;
    frame.paths = {Path{-1, 0, SIZE_MAX, 80, 0}, Path{2, 0, SIZE_MAX, 0, -80},
                   Path{-2, 0, SIZE_MAX, 40, 40}};
    frame.expect_ref_tap = -1;
    add(std::string("sts_corr.choice_tie") + (spacing8 ? "8" : "4"), {frame}, 0, 0,
        uint64_t(50 + spacing8));
    frame.paths.push_back(Path{2, 5, 6, 0, -1});
    frame.expect_ref_tap = 2;
    add(std::string("sts_corr.choice_tie_broken") + (spacing8 ? "8" : "4"), {frame}, 0, 0,
        uint64_t(52 + spacing8));
  }
  // The choice blocks are not offered: the chosen tap is strong only in them
  for (bool spacing8 : {false, true}) {
    Frame frame = frame_of(spacing8, 2, 1, 256, 64, 10, 20);
    frame.signal = Signal::kPulses;
    frame.paths = {Path{2, 0, 32, 110, 20}, Path{2, 32, SIZE_MAX, -30, 35},
                   Path{-2, 16, SIZE_MAX, 100, 100}};
    frame.expect_ref_tap = 2;
    add(std::string("sts_corr.choice_blocks_not_offered") + (spacing8 ? "8" : "4"), {frame}, 0, 0,
        uint64_t(54 + spacing8));
  }
  // Candidates clipped at the window ends
  {
    Frame first = frame_of(false, 1, 1, 256, 0, 0, 0);
    first.signal = Signal::kPulses;
    first.paths = {Path{2, 0, SIZE_MAX, 70, 70}, Path{1, 0, SIZE_MAX, 60, 0}};
    first.expect_ref_tap = 2;
    Frame last = frame_of(true, 1, 1, 256, 0, 64, 255);
    last.signal = Signal::kPulses;
    last.paths = {Path{-2, 0, SIZE_MAX, -70, 70}, Path{0, 0, SIZE_MAX, 0, 60}};
    last.expect_ref_tap = -2;
    add("sts_corr.choice_window_ends", {first, last}, 0, 0, 56);
  }
  {
    Case &c = cases.emplace_back();
    c.name = "sts_corr.read_contention";
    c.frames = {frame_of(true, 1, 1, 256, 0, 30, 0), frame_of(true, 1, 1, 256, 0, 31, 0)};
    c.read_rate = 0.5;
    c.seed = 15;
  }
  // One clean path with random samples outside the window span: the first
  // and last 32 taps against the model, every tap against an independent
  // correlation. Lead 65 at spacing 8 puts the early neighbours on taps 1 and
  // 17, as in the benign runs of target 3. The stream has no skips, because a
  // pulse on a passed-over position is lost to every tap.
  {
    Frame long8 = frame_of(true, 1, 64, 256, 0, 0, 65);
    Frame short4 = frame_of(false, 1, 4, 256, 0, 0, 65);
    Frame segments8 = frame_of(true, 3, 2, 264, 64, 1, 1);
    for (Frame *frame : {&long8, &short4, &segments8}) {
      frame->signal = Signal::kPulses;
      frame->edge_check = true;
    }
    long8.paths = {Path{0, 0, SIZE_MAX, 100, -60}};
    short4.paths = {Path{-1, 0, SIZE_MAX, -90, 70}};
    segments8.paths = {Path{2, 0, SIZE_MAX, 40, 110}};
    add("sts_corr.edge_taps", {long8, short4, segments8}, 0.0, 0.002, 17);
  }
  return cases;
}

std::vector<Case> sweep_cases() {
  std::vector<Case> cases;
  Random rng(2026);
  for (int n = 0; n < 40; ++n) {
    Case c;
    c.name = "sts_corr.sweep_" + std::to_string(n);
    const int frames = int(rng.range(1, 3));
    for (int f = 0; f < frames; ++f) {
      Frame frame = frame_of(rng.chance(0.5), int(rng.range(1, 4)), int(rng.range(1, 6)),
                             int(rng.range(256, 2000)), int(rng.range(0, 600)),
                             int(rng.range(0, 64)), int(rng.range(0, 255)));
      if (rng.chance(0.2)) {
        frame.abort = rng.chance(0.5) ? Abort::kAbort : Abort::kHaltOnly;
        frame.abort_after = rng.range(1, 3000);
      }
      if (rng.chance(0.2)) frame.signal = Signal::kPulses;
      c.frames.push_back(frame);
    }
    c.sym_samples = 60 + 4 * int(rng.range(0, 241));
    c.skip_rate = rng.chance(0.5) ? rng.uniform(0, 0.004) : 0.0;
    c.invalid_rate = rng.chance(0.5) ? rng.uniform(0, 0.004) : 0.0;
    c.gen_latency = int(rng.range(1, 60));
    c.gen_bubble = rng.chance(0.3) ? rng.uniform(0, 0.3) : 0.0;
    c.read_rate = rng.uniform(0, 0.2);
    c.seed = rng.next();
    cases.push_back(c);
  }

  // The longest STS at spacing 8 and full scale, at +40 ppm and at -40 ppm
  for (bool fast : {true, false}) {
    Case c;
    c.name = std::string("sts_corr.longest_full_scale8_") + (fast ? "fast" : "slow");
    Frame frame = frame_of(true, 4, 128, 65528, 65528, 64, 255);
    frame.signal = Signal::kPulses;
    c.frames = {frame};
    c.skip_rate = fast ? 40e-6 : 0.0;
    c.invalid_rate = fast ? 0.0 : 40e-6;
    c.read_rate = 0.001;
    c.seed = fast ? 21 : 22;
    cases.push_back(c);
  }
  return cases;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  bool sweep = false;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (std::string(argv[n]) == "--sweep") sweep = true;
    if (std::string(argv[n]) == "--case" && n + 1 < argc) only = argv[++n];
  }
  std::vector<Case> cases = sweep ? sweep_cases() : short_cases();
  int failed = 0;
  for (const Case &c : cases) {
    if (!only.empty() && c.name != only) continue;
    Bench bench(c);
    const bool pass = bench.run();
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", c.name.c_str());
    std::fflush(stdout);
    failed += pass ? 0 : 1;
  }
  return failed == 0 ? 0 : 1;
}
