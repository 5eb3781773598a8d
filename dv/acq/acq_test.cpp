#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Veu_acq_tb.h"
#include "acq_timebase.h"
#include "eu_channel.h"
#include "eu_frame.h"
#include "eu_model_acq.h"
#include "eu_random.h"
#include "eu_target_setting.h"
#include "eu_watchdog.h"

using namespace eu;

namespace {

constexpr int RX_IDLE = 0;
constexpr int RX_SEARCH = 1;
constexpr int RX_PREAMBLE = 2;
constexpr int MAX_REPORTED = 8;

struct Setup {
  std::string name;
  int code_len = 31;
  int delta_log2 = 1;
  AcqConfig acq;
  ChannelConfig channel;
  int pre_syms = 64;
  int sfd_syms = 8;
  bool frame = true;
  double frame_start = 1360.0;  // samples, shortly after the search starts
  int32_t drift = 0;            // 2^-24 sample per sample
  uint32_t start_phase = 0;     // interpolator phase at the first stream cycle, 2^-24 sample
  bool dc_removal = false;      // the front's DC removal ahead of the stream
  uint64_t arm_cycle = 300;
  uint64_t cycles = 0;          // zero runs to two symbols past the frame
  int restart_after = -1;       // soft values after a detection before a resumed search
  int restarts = 0;
  bool restart_on_detect = false;  // noise runs: resume the search after every detection
  int reset_after = -1;            // soft values after the first detection before a reset
  double gap_probability = 0.0;    // stream.valid low while searching
  int config_after = -1;           // cycles after the frame end at which FRAME_CFG changes
  int config_delta_log2 = 2;       // and its new spacing
  int search_after = -1;           // cycles after the frame end at which a new search rises
  int end_delay = 0;               // cycles by which the frame end comes later
  uint64_t seed = 1;
  bool agc = false;  // the front's AGC at reset sets the stream level

  // rails set to spike_value in every search window, one in 7 cycles
  int spike_count = 0;
  int spike_value = 0;

  // a second frame on the first path, after the search that search_after raises
  double second_start = -1.0;  // samples
  Complex second_gain = 1.0;

  // checks beyond the model
  bool check_origin = true;
  bool check_cfo = false;
  double cfo_tolerance_rad = 0.1;  // residual phase per symbol
  int early_limit = -1;            // largest early estimate a frame may show
  int early_expect = -1;           // estimate the last windows should settle on, +-1
  int expect_detections = -1;
  double path_span = -1.0;  // samples after the direct path that the reference path may lie in
  std::vector<int> expect_kappas;  // tracking shift that the model chooses at each detection
  bool check_windows = false;      // coarse load and first estimated soft value by window count
  bool check_regrid = false;       // preamble soft values regain 7/8 of the amplitude after a late slip

  // slips after the freeze: soft values at slip_bound eighths of the amplitude
  // from one symbol after each slip on, an amplitude that never drops at a
  // slip, and the slips that the stimulus must hold
  bool check_slips = false;
  int slip_bound = 7;
  std::vector<std::pair<bool, int>> expect_slips;  // skip or invalid lane, and the pair phase of its cycle
  bool pass_over_reference = false;                // a skip at phase 1 passes over offset 0

  // the preamble ends without an SFD: every later soft value inside the dead zone
  bool check_dead_zone = false;

  // lock check
  int expect_lost = -1;            // lost pulses that the timer takes while the frame is on air
  int lost_at_detection = 0;       // detection whose track the first lost pulse must end, from 1
  int min_lost_percent = -1;       // of the detections whose window 8 closes in the run
  bool origin_after_lost = false;  // the origin check applies only after a lost detection
  double burst_start = -1.0;       // samples, a few preamble symbols on the first path
  int burst_syms = 0;
  int detect_symbols = -1;         // symbols of the preamble within which the detection must come
};

struct Outcome {
  bool pass = true;
  std::vector<std::string> notes;
  int detections = 0;
  int soft_values = 0;
  int early_values = 0;
  int32_t coarse = 0;
  bool coarse_seen = false;
  int last_early = 0;
  std::vector<int> kappas;
  int lost = 0;

  void fail(const std::string& text) {
    if (int(notes.size()) < MAX_REPORTED) notes.push_back(text);
    pass = false;
  }
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t sign = 1u << (bits - 1);
  value &= (sign << 1) - 1;
  return int32_t(value ^ sign) - int32_t(sign);
}

// DRIFTING STREAM
// Grid points follow the interpolator phase rules of the receive front, so
// invalid lanes and skips appear where the front would put them.
class StreamSource {
 public:
  StreamSource(Channel& channel, int32_t drift, uint32_t start_phase)
      : channel_(channel), drift_(drift), phase_(start_phase & 0xFFFFFF) {}

  StreamCycle next(int64_t cycle, bool valid) {
    StreamCycle out;
    out.valid = valid;
    if (!valid) return out;
    int64_t previous = 0;
    int64_t last_phi = 0;
    Complex mean = 0.0;
    for (int lane = 0; lane < 4; ++lane) {
      const int64_t phi = int64_t(phase_) + int64_t(lane + 1) * drift_;
      const int64_t whole = phi >> 24;
      const int64_t step = whole - previous;
      previous = whole;
      last_phi = phi;
      const int frac = int((phi >> 18) & 63);
      out.lane_valid[lane] = step != 1;
      out.skip[lane] = step == -1;
      if (!out.lane_valid[lane]) continue;
      out.phase[lane] = frac;
      const double time = double(4 * cycle + lane) + frac / 64.0;
      Complex value = channel_.sample_at(time) * gain_;
      if (dc_removal_) {
        mean += value / 4.0;
        value -= dc_estimate_;
      }
      if (rotation_ != 0) {
        const double turns = double(rotation_) * (time - rotation_start_) / 16777216.0;
        value *= std::polar(1.0, -2.0 * M_PI * turns);
      }
      out.i[lane] = std::clamp(Channel::quantize(value.real(), 8), -127, 127);
      out.q[lane] = std::clamp(Channel::quantize(value.imag(), 8), -127, 127);
    }
    phase_ = uint32_t(last_phi & 0xFFFFFF);
    if (dc_removal_) dc_estimate_ += (mean - dc_estimate_) / double(1 << DC_SHIFT);
    if (agc_) step_agc(cycle, out);
    return out;
  }

  // The front's DC removal at its reset time constant, ahead of the
  // interpolator and the derotator
  void enable_dc_removal() { dc_removal_ = true; }

  // The receive front's AGC at its reset setting, measured on the stream in
  // output LSB. The channel level is given at code 32.
  void enable_agc() { agc_ = true; }
  void freeze_agc(bool freeze) { agc_freeze_ = freeze; }

  // The front applies a loaded word from stream cycle start on.
  void derotate(int32_t word, int64_t start_cycle) {
    rotation_ = word;
    rotation_start_ = 4.0 * double(start_cycle);
  }

 private:
  Channel& channel_;
  int32_t drift_;
  uint32_t phase_ = 0;
  int32_t rotation_ = 0;
  double rotation_start_ = 0.0;
  static constexpr int DC_SHIFT = 8;  // FRONT_CFG DC_SHIFT
  bool dc_removal_ = false;
  Complex dc_estimate_ = 0.0;

  // AGC
  static constexpr int AGC_WINDOW = 64;   // FRONT_CFG AGC_WINDOW_LOG2 = 6
  static constexpr int AGC_TARGET = 16;   // FRONT_CFG AGC_TARGET
  static constexpr int AGC_INIT = 32;     // FRONT_CFG AGC_INIT
  static constexpr int64_t AGC_DELAY = 17;  // decision to the stream, FRONT_LATENCY and the loop delay
  bool agc_ = false;
  bool agc_freeze_ = false;
  int agc_code_ = AGC_INIT;
  int agc_count_ = 0;
  int64_t agc_sum_ = 0;
  double gain_ = 1.0;
  std::deque<std::pair<int64_t, int>> agc_pending_;

  void step_agc(int64_t cycle, const StreamCycle& out) {
    for (int lane = 0; lane < 4; ++lane) agc_sum_ += std::abs(out.i[lane]) + std::abs(out.q[lane]);
    if (++agc_count_ == AGC_WINDOW) {
      const int64_t mean = agc_sum_ / (4 * AGC_WINDOW);
      if (!agc_freeze_ && mean < AGC_TARGET && agc_code_ < 63) ++agc_code_;
      else if (!agc_freeze_ && mean > AGC_TARGET && agc_code_ > 0) --agc_code_;
      agc_sum_ = 0;
      agc_count_ = 0;
      agc_pending_.emplace_back(cycle + AGC_DELAY, agc_code_);
    }
    while (!agc_pending_.empty() && agc_pending_.front().first <= cycle) {
      gain_ = std::pow(10.0, double(agc_pending_.front().second - AGC_INIT) / 20.0);
      agc_pending_.pop_front();
    }
  }
};

struct Outputs {
  bool detect = false;
  int origin_addr = 0;
  bool soft_valid = false;
  int soft_sym = 0;
  int32_t soft_re = 0;
  int32_t soft_im = 0;
  int32_t amplitude = 0;
  bool early_valid = false;
  int early_chips = 0;
  int csr_early_chips = 0;
  bool coarse_load = false;
  int32_t coarse_freq = 0;
  int32_t csr_coarse_freq = 0;
  bool lost = false;
  int pair_phase = 0;
};

struct Slip {
  uint64_t cycle = 0;
  bool skip = false;
  int phase = 0;
  bool frozen = false;
  int passed = -1;          // offset u that a skip at phase 1 passes over
  int32_t amplitude = 0;    // of the last soft value before the slip
  bool clean_seen = false;  // a soft value of a window after the slip was checked
};

AcqConfig model_config(const Setup& setup) {
  AcqConfig config = setup.acq;
  config.pre_syms = setup.pre_syms;
  return config;
}

// TESTBENCH
class AcqBench {
 public:
  AcqBench(const Setup& setup, bool model_only)
      : setup_(setup), model_only_(model_only), context_(new VerilatedContext), model_(model_config(setup)) {
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(int(setup.seed & 0x7FFFFFFF));
    dut_.reset(new Veu_acq_tb(context_.get(), "acq"));
  }

  ~AcqBench() { dut_->final(); }

  Outcome run();

 private:
  void drive_config();
  void tick();
  Outputs read_outputs() const;
  Outputs model_outputs(uint64_t cycle, const Outputs& held) const;
  void compare(uint64_t cycle, const Outputs& out, Outcome& outcome);

  Setup setup_;
  bool model_only_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Veu_acq_tb> dut_;
  AcqModel model_;
};

void AcqBench::drive_config() {
  const AcqConfig& config = setup_.acq;
  Veu_acq_tb& dut = *dut_;
  dut.code_len = config.code_len;
  dut.delta_log2 = config.delta_log2;
  dut.sfd_len = setup_.sfd_syms;
  dut.pre_syms = setup_.pre_syms;
  dut.sym_samples = 2 * (config.code_len << config.delta_log2);
  dut.chip_shift = config.chip_shift;
  dut.thresh_mult = config.thresh_mult;
  dut.confirm_syms = config.confirm_syms;
  dut.cfo_pairs = config.cfo_pairs;
  dut.settle_syms = config.settle_syms;
  dut.estimate_freeze = config.estimate_freeze;
  dut.rake_before = config.rake_before;
  dut.rake_after = config.rake_after;
  dut.fp_guard = config.fp_guard;
  for (int word = 0; word < 8; ++word) dut.code[word] = 0;
  for (int m = 0; m < config.code_len; ++m)
    dut.code[m / 16] |= trit_bits(config.code[size_t(m)]) << (2 * (m % 16));
}

Outputs AcqBench::read_outputs() const {
  const Veu_acq_tb& dut = *dut_;
  Outputs out;
  out.detect = dut.detect;
  out.origin_addr = dut.origin_addr;
  out.soft_valid = dut.soft_valid;
  out.soft_sym = dut.soft_sym;
  out.soft_re = sign_extend(dut.soft_re, 24);
  out.soft_im = sign_extend(dut.soft_im, 24);
  out.amplitude = sign_extend(dut.amplitude, 24);
  out.early_valid = dut.early_valid;
  out.early_chips = dut.early_chips;
  out.csr_early_chips = dut.csr_early_chips;
  out.coarse_load = dut.coarse_load;
  out.coarse_freq = sign_extend(dut.coarse_freq, 24);
  out.csr_coarse_freq = sign_extend(dut.csr_coarse_freq, 24);
  out.lost = dut.lost;
  out.pair_phase = dut.pair_phase & 1;
  return out;
}

// The model's own outputs stand in for the unit, to check the model against
// the channel before any RTL exists.
Outputs AcqBench::model_outputs(uint64_t cycle, const Outputs& held) const {
  Outputs out;
  out.early_chips = out.csr_early_chips = held.early_chips;
  out.coarse_freq = out.csr_coarse_freq = held.coarse_freq;
  for (const AcqEvent& event : model_.events()) {
    if (event.cycle != cycle) continue;
    switch (event.kind) {
      case AcqEventKind::Detect:
        out.detect = true;
        out.origin_addr = event.origin_addr;
        break;
      case AcqEventKind::Soft:
        out.soft_valid = true;
        out.soft_sym = event.sym & 0x3FFF;
        out.soft_re = event.re;
        out.soft_im = event.im;
        out.amplitude = event.amplitude;
        break;
      case AcqEventKind::Coarse:
        out.coarse_load = true;
        out.coarse_freq = out.csr_coarse_freq = event.freq;
        break;
      case AcqEventKind::Early:
        out.early_valid = true;
        out.early_chips = out.csr_early_chips = event.chips;
        break;
      case AcqEventKind::Lost:
        out.lost = true;
        break;
    }
  }
  return out;
}

void AcqBench::tick() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
}

Outcome AcqBench::run() {
  Outcome outcome;
  Veu_acq_tb& dut = *dut_;
  const AcqConfig& config = setup_.acq;
  const int n = 2 * (config.code_len << config.delta_log2);
  const int chips_per_symbol = n / 2;

  // STIMULUS
  Channel channel(setup_.channel, setup_.seed * 7919 + 17);
  CodeBook book(EU_CASES_DIR);
  Trits code(config.code.begin(), config.code.end());
  const Trits sfd = setup_.sfd_syms > 0 ? book.sfd(setup_.sfd_syms) : Trits{};
  const Frame frame = build_frame(code, 1 << config.delta_log2, setup_.pre_syms, sfd);
  if (setup_.frame) channel.transmit(frame.chips, setup_.frame_start, frame.preamble_chips);
  if (setup_.second_start >= 0.0) channel.inject(frame.chips, setup_.second_start, setup_.second_gain);
  if (setup_.burst_start >= 0.0) {
    const Frame burst = build_frame(code, 1 << config.delta_log2, setup_.burst_syms, Trits{});
    channel.inject(burst.chips, setup_.burst_start, 1.0);
  }
  StreamSource source(channel, setup_.drift, setup_.start_phase);
  if (setup_.agc) source.enable_agc();
  if (setup_.dc_removal) source.enable_dc_removal();
  const double reference_delay = [&] {
    double delay = 0.0;
    double strongest = -1.0;
    for (const auto& path : setup_.channel.paths)
      if (std::abs(path.gain) > strongest) {
        strongest = std::abs(path.gain);
        delay = path.delay;
      }
    return delay;
  }();
  double frame_end_sample = setup_.frame_start + 2.0 * double(frame.chips.size());
  const double last_end_sample =
      setup_.second_start >= 0.0 ? setup_.second_start + 2.0 * double(frame.chips.size()) : frame_end_sample;
  const uint64_t config_tail = setup_.config_after >= 0 ? uint64_t(setup_.config_after) + 128 : 0;
  const uint64_t cycles =
      setup_.cycles ? setup_.cycles
                    : uint64_t(last_end_sample / 4.0) + uint64_t(n / 2) + 64 + config_tail + uint64_t(setup_.end_delay);
  const int pairs = std::min(std::max(config.cfo_pairs, 1), std::max(1, setup_.pre_syms - 14));
  std::vector<uint64_t> window_cycles;  // soft values since the accepted detection
  bool estimate_seen = false;
  Watchdog watchdog(cycles + 16);
  watchdog.arm(cycles + 16, "acquisition " + setup_.name);

  // RESET
  drive_config();
  dut.rst_n = 0;
  dut.search = 0;
  dut.stream_valid = 0;
  dut.frame_valid = 0;
  dut.frame_state = RX_IDLE;
  for (int k = 0; k < 4; ++k) tick();
  dut.rst_n = 1;

  // TIMER EMULATION
  Timebase timebase;
  std::deque<TimebaseCycle> timebase_pipe;
  for (int k = 0; k < Timebase::LATENCY; ++k) timebase_pipe.push_back(TimebaseCycle{});
  int state = RX_IDLE;
  int frame_state = RX_IDLE;
  uint64_t search_low_cycle = UINT64_MAX;
  std::deque<std::pair<uint64_t, int>> decisions;
  int soft_since_detect = 0;
  int restarts_left = setup_.restarts;
  uint64_t restart_cycle = UINT64_MAX;
  uint64_t preamble_cycle = 0;
  uint64_t reset_cycle = UINT64_MAX;
  bool reset_done = false;
  uint64_t config_cycle = UINT64_MAX;
  uint64_t rearm_cycle = UINT64_MAX;
  Random gaps(setup_.seed * 31 + 5);

  // bookkeeping for the deadline, origin and coverage checks
  std::map<int, uint64_t> frame_start_cycle;  // frame count -> stream cycle of its first lane
  std::map<int, uint64_t> soft_cycle;
  uint64_t last_soft = 0;
  bool detected = false;
  int origin_error_checked = 0;
  bool path_checked = false;
  bool path_origin_checked = false;
  int last_frame_count = -1;
  std::vector<int> early_history;

  int32_t held_coarse = 0;
  int held_early = 0;
  int lost_taken = 0;
  uint64_t last_accepted = 0;

  // slips of the preamble after the detection, for check_regrid
  uint64_t last_slip = 0;
  int slip_windows = -1;  // soft values since the detection at the first slip
  int regrid_checked = 0;

  // pair phase of every stream cycle, and the slips and soft values of check_slips
  std::vector<int8_t> pair_phases(size_t(cycles), 0);
  std::vector<Slip> slips;
  int32_t last_amplitude = 0;
  int slip_checked = 0;
  int dead_zone_checked = 0;
  const int slip_reach = 3 + (model_.ra() + model_.rb() + (config.code_len - 1) * (1 << config.delta_log2)) / 2;
  const double preamble_end_sample = setup_.frame_start + double(setup_.pre_syms * n);

  for (uint64_t t = 0; t < cycles; ++t) {
    if (!watchdog.tick()) {
      outcome.fail("watchdog expired");
      break;
    }

    // A reset of the unit puts the frame timer back to idle as well, and the
    // receiver is armed again shortly after.
    const bool in_reset = t >= reset_cycle && t < reset_cycle + 4;
    dut.rst_n = !in_reset;
    if (t == reset_cycle) {
      model_.reset();
      state = RX_IDLE;
      detected = false;
      decisions.clear();
      held_coarse = 0;
      held_early = 0;
      last_soft = 0;
    }

    // timer state and search
    if (t == setup_.arm_cycle || (reset_cycle != UINT64_MAX && t == reset_cycle + 12)) {
      state = RX_SEARCH;
      timebase.arm(n);
    }
    if (t == rearm_cycle) {
      state = RX_SEARCH;
      timebase.arm(2 * (config.code_len << setup_.config_delta_log2));
      if (setup_.second_start >= 0.0) frame_end_sample = last_end_sample;
    }
    if (t == restart_cycle) {
      state = RX_SEARCH;
      search_low_cycle = t;
      restart_cycle = UINT64_MAX;
    }
    const bool search = state == RX_SEARCH && t != search_low_cycle;
    source.freeze_agc(state == RX_PREAMBLE);
    const bool stream_valid = !(setup_.gap_probability > 0.0 && state == RX_SEARCH &&
                                !model_.detection_due(t) && gaps.chance(setup_.gap_probability));
    StreamCycle stream = source.next(int64_t(t), stream_valid);
    if (setup_.check_regrid && detected && state == RX_PREAMBLE && stream.valid)
      for (int lane = 0; lane < 4; ++lane)
        if (!stream.lane_valid[lane] || stream.skip[lane]) {
          last_slip = t;
          if (slip_windows < 0) slip_windows = soft_since_detect;
        }
    if (setup_.spike_count > 0 && state == RX_SEARCH && t >= setup_.arm_cycle && stream.valid) {
      const int place = int((t - setup_.arm_cycle) % uint64_t(chips_per_symbol / 2)) - 2;
      const int rail = place / 7;
      if (place >= 0 && place % 7 == 0 && rail < setup_.spike_count) {
        const int lane = 2 * ((rail >> 1) & 1);
        auto& samples = rail & 1 ? stream.q : stream.i;
        samples[size_t(lane)] = setup_.spike_value / 2;
        samples[size_t(lane + 1)] = setup_.spike_value - setup_.spike_value / 2;
        stream.lane_valid[size_t(lane)] = stream.lane_valid[size_t(lane + 1)] = true;
      }
    }

    // The register block takes a FRAME_CFG write one cycle after the frame
    // timer shows the end of the frame at the earliest.
    if (t == config_cycle) {
      dut.delta_log2 = setup_.config_delta_log2;
      dut.sym_samples = 2 * (config.code_len << setup_.config_delta_log2);
    }

    // INPUTS
    dut.search = search;
    dut.stream_valid = stream.valid;
    uint64_t packed = 0;
    uint32_t lane_valid = 0, skip = 0, phase = 0;
    for (int lane = 0; lane < 4; ++lane) {
      packed |= uint64_t(uint8_t(stream.i[lane])) << (16 * lane);
      packed |= uint64_t(uint8_t(stream.q[lane])) << (16 * lane + 8);
      lane_valid |= uint32_t(stream.lane_valid[lane]) << lane;
      skip |= uint32_t(stream.skip[lane]) << lane;
      phase |= uint32_t(stream.phase[lane]) << (6 * lane);
    }
    dut.stream_sample = packed;
    dut.stream_lane_valid = lane_valid;
    dut.stream_skip = skip;
    dut.stream_phase = phase;

    const TimebaseCycle& shown = timebase_pipe.front();
    uint64_t frame_packed = 0, frame_addr = 0;
    uint32_t frame_lane_valid = 0, frame_sym_start = 0;
    for (int lane = 0; lane < 4; ++lane) {
      frame_packed |= uint64_t(uint8_t(shown.stream.i[lane])) << (16 * lane);
      frame_packed |= uint64_t(uint8_t(shown.stream.q[lane])) << (16 * lane + 8);
      frame_addr |= uint64_t(shown.addr[lane] & 0x3FF) << (10 * lane);
      frame_lane_valid |= uint32_t(shown.lane_valid[lane]) << lane;
      frame_sym_start |= uint32_t(shown.sym_start[lane]) << lane;
    }
    dut.frame_valid = shown.stream.valid;
    dut.frame_sample = frame_packed;
    dut.frame_addr = frame_addr;
    dut.frame_lane_valid = frame_lane_valid;
    dut.frame_sym_start = frame_sym_start;
    dut.frame_sym_count = shown.sym_count & 0x3FFF;
    dut.frame_detect = shown.detect;
    dut.frame_state = frame_state;
    dut.frame_dec_valid = 0;
    if (!decisions.empty() && decisions.front().first == t) {
      dut.frame_dec_valid = 1;
      dut.frame_dec_sym = decisions.front().second & 0x3FFF;
      dut.frame_dec = uint8_t(decisions.front().second >> 16);
      decisions.pop_front();
    }
    dut.frame_dec_last = 0;
    dut.eval();

    // MODEL, FIRST HALF
    int model_origin = 0;
    if (!in_reset && model_.begin(t, search, frame_state == RX_IDLE, &model_origin))
      outcome.kappas.push_back(model_.kappa());
    Outputs held;
    held.coarse_freq = held_coarse;
    held.early_chips = held_early;
    Outputs out = model_only_ ? model_outputs(t, held) : read_outputs();
    compare(t, out, outcome);

    // PAIR PHASE
    // It carries the phase of stream cycle t - 2, and the cycles of a reset
    // and the two after it are left out.
    const int want_phase = t >= 2 ? pair_phases[size_t(t - 2)] : 0;
    const bool near_reset = t < 2 || (reset_cycle != UINT64_MAX && t >= reset_cycle && t < reset_cycle + 6);
    if (model_only_) out.pair_phase = want_phase;
    if (!near_reset && out.pair_phase != want_phase)
      outcome.fail(format("cycle %llu: pair_phase %d, expected %d", (unsigned long long)t, out.pair_phase, want_phase));

    // UNIT RESULTS
    const bool dut_detect = out.detect;
    const int dut_origin = out.origin_addr;
    if (dut_detect) ++outcome.detections;
    if (out.soft_valid) {
      ++outcome.soft_values;
      ++soft_since_detect;
      const int sym = out.soft_sym;
      if (soft_cycle.count(sym) && state == RX_PREAMBLE)
        outcome.fail(format("cycle %llu: second soft value for symbol %d", (unsigned long long)t, sym));
      if (last_soft && t - last_soft < 8)
        outcome.fail(format("cycle %llu: soft values %llu cycles apart", (unsigned long long)t,
                            (unsigned long long)(t - last_soft)));
      soft_cycle[sym] = t;
      last_soft = t;
      if (detected) window_cycles.push_back(t);
      const int window = int(window_cycles.size()) - 1;
      if (setup_.check_windows && detected && !estimate_seen &&
          (out.amplitude != 0 || out.soft_re != 0 || out.soft_im != 0)) {
        estimate_seen = true;
        if (window != model_.pair_first() + pairs + 6)
          outcome.fail(format("cycle %llu: first estimated soft value in window %d, expected window %d",
                              (unsigned long long)t, window, model_.pair_first() + pairs + 6));
        else if (out.soft_re <= (out.amplitude >> 2))
          outcome.fail(format("cycle %llu: first estimated soft value re %d amp %d is not a preamble symbol",
                              (unsigned long long)t, out.soft_re, out.amplitude));
      }
      const int32_t dead = std::max(out.amplitude, 0) >> 2;
      const int32_t re = out.soft_re;
      const int dec = re > dead ? 1 : re < -dead ? 3 : 0;
      const bool preamble_chips = 4.0 * double(t) < setup_.frame_start + double(setup_.pre_syms * n);
      if (setup_.check_regrid && slip_windows >= 0 && state == RX_PREAMBLE && preamble_chips &&
          t > last_slip + uint64_t(3 * n / 4 + 16)) {
        ++regrid_checked;
        if (8 * int64_t(std::abs(re)) < 7 * int64_t(out.amplitude))
          outcome.fail(format("cycle %llu: soft value re %d against amplitude %d, %llu cycles after a slip",
                              (unsigned long long)t, re, out.amplitude, (unsigned long long)(t - last_slip)));
      }
      const uint64_t closing = t - AcqModel::SOFT_LATENCY;
      if (setup_.check_slips && detected && state == RX_PREAMBLE && preamble_chips) {
        bool dirty = false;
        for (Slip& slip : slips) {
          if (slip.cycle > closing) continue;
          const bool near = closing < slip.cycle + uint64_t(slip_reach);
          dirty = dirty || near;
          if (slip.frozen && !slip.clean_seen && out.amplitude < slip.amplitude)
            outcome.fail(format("cycle %llu: amplitude %d after the slip of cycle %llu, %d before it",
                                (unsigned long long)t, out.amplitude, (unsigned long long)slip.cycle,
                                slip.amplitude));
          if (!near) slip.clean_seen = true;
        }
        if (!dirty && model_.frozen()) {
          ++slip_checked;
          if (8 * int64_t(re) < int64_t(setup_.slip_bound) * out.amplitude)
            outcome.fail(format("cycle %llu: soft value re %d against amplitude %d, bound %d/8", (unsigned long long)t,
                                re, out.amplitude, setup_.slip_bound));
        }
      }
      if (setup_.check_dead_zone && detected && state == RX_PREAMBLE &&
          4.0 * double(closing) >= preamble_end_sample + reference_delay + 0.5 * n) {
        ++dead_zone_checked;
        if (out.amplitude <= 0 || dec != 0)
          outcome.fail(format("cycle %llu: soft value re %d outside the dead zone of amplitude %d after the preamble",
                              (unsigned long long)t, re, out.amplitude));
      }
      last_amplitude = out.amplitude;
      if (state == RX_PREAMBLE) decisions.emplace_back(t + 3, (sym & 0x3FFF) | (dec << 16));
      if (setup_.reset_after >= 0 && !reset_done && state == RX_PREAMBLE && soft_since_detect == setup_.reset_after) {
        reset_cycle = t + 12;
        reset_done = true;
      }
      if (setup_.restart_after >= 0 && restarts_left > 0 && state == RX_PREAMBLE &&
          soft_since_detect == setup_.restart_after) {
        restart_cycle = t + 12;
        --restarts_left;
      }
    }
    // A lost detection ends the frame like the SFD timeout: search low in
    // the next cycle and a new search from the one after.
    if (out.lost && state == RX_PREAMBLE) {
      if (!setup_.frame || 4.0 * double(t) <= frame_end_sample) ++outcome.lost;
      ++lost_taken;
      if (outcome.lost == 1 && setup_.lost_at_detection > 0 && outcome.detections != setup_.lost_at_detection)
        outcome.fail(format("cycle %llu: lost after detection %d, expected after detection %d",
                            (unsigned long long)t, outcome.detections, setup_.lost_at_detection));
      restart_cycle = t + 1;
    }
    if (out.coarse_load && setup_.check_windows) {
      const size_t closing = size_t(model_.pair_first() + pairs);
      if (window_cycles.size() <= closing || t != window_cycles[closing] + AcqModel::COARSE_LATENCY -
                                                       AcqModel::SOFT_LATENCY)
        outcome.fail(format("cycle %llu: coarse load after %zu soft values, expected 24 cycles after that of "
                            "window %zu",
                            (unsigned long long)t, window_cycles.size(), closing));
    }
    if (out.coarse_load) {
      held_coarse = out.coarse_freq;
      outcome.coarse = held_coarse;
      outcome.coarse_seen = true;
      source.derotate(held_coarse, int64_t(t) + 13);  // FRONT_LATENCY after the next port cycle
    }
    if (out.early_valid) {
      held_early = out.early_chips;
      outcome.last_early = held_early;
      ++outcome.early_values;
      early_history.push_back(held_early);
    }
    if (t == reset_cycle) {
      // outputs still show the state from before the reset edge
    } else if (out.coarse_freq != held_coarse || out.csr_coarse_freq != out.coarse_freq)
      outcome.fail(format("cycle %llu: coarse_freq %d / csr %d does not hold %d", (unsigned long long)t,
                          out.coarse_freq, out.csr_coarse_freq, held_coarse));
    if (t != reset_cycle && (out.early_chips != held_early || out.csr_early_chips != out.early_chips))
      outcome.fail(format("cycle %llu: early_chips %d / csr %d does not hold %d", (unsigned long long)t,
                          out.early_chips, out.csr_early_chips, held_early));

    // timer: accept a detection, advance the timebase
    const bool accepted = dut_detect && search && state == RX_SEARCH;
    if (accepted) {
      last_accepted = t;
      detected = true;
      soft_since_detect = 0;
      preamble_cycle = t;
      frame_start_cycle.clear();
      soft_cycle.clear();
      last_soft = 0;
      last_frame_count = -1;
      window_cycles.clear();
      estimate_seen = false;
    }
    const TimebaseCycle now = timebase.step(stream, accepted, dut_origin, state);
    timebase_pipe.push_back(now);
    timebase_pipe.pop_front();

    AcqTimebase model_timebase;
    model_timebase.lane_valid = now.lane_valid;
    model_timebase.addr = now.addr;
    model_timebase.sym_count = now.sym_count;
    AcqStream model_stream;
    model_stream.valid = stream.valid;
    model_stream.lane_valid = stream.lane_valid;
    model_stream.skip = stream.skip;
    model_stream.i = stream.i;
    model_stream.q = stream.q;
    if (!in_reset) model_.end(model_stream, model_timebase);
    pair_phases[size_t(t)] = int8_t(in_reset ? 0 : model_.last_pair_phase());

    // Slips while the preamble is tracked, with the offset that a skip at
    // phase 1 passes over
    if (setup_.check_slips && detected && !accepted && state == RX_PREAMBLE && stream.valid)
      for (int lane = 0; lane < 4; ++lane) {
        if (stream.lane_valid[lane] && !stream.skip[lane]) continue;
        Slip slip;
        slip.cycle = t;
        slip.skip = stream.skip[lane];
        slip.phase = model_.last_pair_phase();
        slip.frozen = model_.frozen();
        slip.amplitude = last_amplitude;
        if (slip.skip && slip.phase == 1) slip.passed = ((now.addr[lane] - 1 - model_.a_ref()) % n + n) % n >> 1;
        slips.push_back(slip);
      }

    if (detected && state != RX_IDLE) {
      for (int lane = 0; lane < 4; ++lane) {
        if (!now.lane_valid[lane]) continue;
        const int count = now.lane_frame[lane];
        if (count != last_frame_count) {
          frame_start_cycle.emplace(count, t);
          last_frame_count = count;
        }
      }
    }

    // Multipath frames: the reference path must lie on the direct path or a
    // reflection, and the detection must come within the preamble.
    if (setup_.path_span >= 0.0 && accepted && !path_checked) {
      path_checked = true;
      if (4.0 * double(t) > setup_.frame_start + double(setup_.pre_syms * n))
        outcome.fail(format("detection in cycle %llu, after the preamble", (unsigned long long)t));
    }
    if (setup_.detect_symbols >= 0 && accepted && outcome.detections == 1) {
      const double symbols = (4.0 * double(t) - setup_.frame_start - setup_.channel.paths.front().delay) / n;
      if (symbols > double(setup_.detect_symbols))
        outcome.fail(format("detection %.1f symbols into the preamble, expected within %d", symbols,
                            setup_.detect_symbols));
    }
    if (setup_.path_span >= 0.0 && setup_.frame && detected && state == RX_PREAMBLE && !path_origin_checked) {
      for (int lane = 0; lane < 4; ++lane) {
        if (!now.lane_valid[lane] || now.addr[lane] != 0) continue;
        const double code_start = double(4 * t + lane) - AcqModel::D0;
        const double relative = code_start - (setup_.frame_start + setup_.channel.paths.front().delay);
        const double error = relative - std::round(relative / n) * n;
        path_origin_checked = true;
        if (error < -2.0 || error > setup_.path_span + 2.0)
          outcome.fail(format("origin: reference path %.2f samples from the direct path, paths span %.2f", error,
                              setup_.path_span));
        break;
      }
    }

    // Frame origin against the channel: the sample D0 after the reference
    // path's code start must sit at address 0, within the chip grid.
    if (setup_.check_origin && setup_.frame && detected && state == RX_PREAMBLE && setup_.drift == 0 &&
        origin_error_checked < 4 && (!setup_.origin_after_lost || lost_taken > 0)) {
      for (int lane = 0; lane < 4; ++lane) {
        if (!now.lane_valid[lane] || now.addr[lane] != 0) continue;
        const double sample = double(4 * t + lane);
        const double code_start = sample - AcqModel::D0;
        const double relative = code_start - (setup_.frame_start + reference_delay);
        const double error = relative - std::round(relative / n) * n;
        const bool in_preamble = relative > 0 && relative < double(setup_.pre_syms) * n;
        if (in_preamble) {
          ++origin_error_checked;
          if (std::fabs(error) > 2.0)
            outcome.fail(format("origin: address 0 at sample %.0f is %.2f samples from the code start plus D0",
                                sample, error));
        }
      }
    }

    if (state == RX_SEARCH && accepted) state = RX_PREAMBLE;
    if (setup_.restart_on_detect && state == RX_PREAMBLE && t == preamble_cycle + 40) restart_cycle = t + 1;
    if (setup_.frame && state == RX_PREAMBLE && double(4 * t) > frame_end_sample + n + 4.0 * setup_.end_delay) {
      state = RX_IDLE;
      if (setup_.config_after >= 0) config_cycle = t + 1 + uint64_t(setup_.config_after);
      if (setup_.search_after >= 0) rearm_cycle = t + 1 + uint64_t(setup_.search_after);
    }
    frame_state = state;
    tick();
  }

  if (context_->gotError()) outcome.fail("assertion failed in the bound checker");

  // leftover expected events
  for (const auto& event : model_.events())
    if (event.cycle < cycles)
      outcome.fail(format("model event kind %d at cycle %llu not compared", int(event.kind),
                          (unsigned long long)event.cycle));

  // SOFT VALUE DEADLINE AND COVERAGE
  if (!soft_cycle.empty()) {
    const int first = soft_cycle.begin()->first;
    const int last = soft_cycle.rbegin()->first;
    for (int k = first; k <= last; ++k) {
      auto soft = soft_cycle.find(k);
      if (soft == soft_cycle.end()) {
        outcome.fail(format("no soft value for symbol %d", k));
        continue;
      }
      auto next = frame_start_cycle.find(k + 1);
      if (next != frame_start_cycle.end() && soft->second + 1 > next->second)
        outcome.fail(format("soft value of symbol %d in cycle %llu, frame %d starts in stream cycle %llu", k,
                            (unsigned long long)soft->second, k + 1, (unsigned long long)next->second));
    }
  }

  // CHECKS AGAINST THE CHANNEL
  if (setup_.expect_detections >= 0 && outcome.detections != setup_.expect_detections)
    outcome.fail(format("%d detections, expected %d", outcome.detections, setup_.expect_detections));
  if (setup_.expect_lost >= 0 && outcome.lost != setup_.expect_lost)
    outcome.fail(format("%d lost detections, expected %d", outcome.lost, setup_.expect_lost));
  if (setup_.origin_after_lost && origin_error_checked == 0)
    outcome.fail("no origin checked after the lost detection");

  // A detection whose window 8 closes after the run can't be lost yet.
  if (setup_.min_lost_percent >= 0) {
    const bool last_open = outcome.detections > 0 && cycles - last_accepted < uint64_t(11 * chips_per_symbol / 2);
    const int checked = outcome.detections - int(last_open);
    if (checked < 20 || 100 * lost_taken < setup_.min_lost_percent * checked)
      outcome.fail(format("%d of %d detections lost, expected at least %d%% of at least 20", lost_taken, checked,
                          setup_.min_lost_percent));
  }
  if (setup_.check_cfo) {
    const double offset_hz = setup_.channel.cfo_ppm * 1e-6 * setup_.channel.carrier_hz;
    const double truth = -offset_hz / SAMPLE_RATE_HZ * 16777216.0;
    const double residual = 2.0 * M_PI * (outcome.coarse - truth) / 16777216.0 * n;
    if (!outcome.coarse_seen) outcome.fail("no coarse load");
    else if (std::fabs(residual) > setup_.cfo_tolerance_rad)
      outcome.fail(format("coarse word %d, true %.1f, residual %.3f rad per symbol", outcome.coarse, truth, residual));
  }
  if (setup_.check_regrid && (slip_windows < 20 || regrid_checked < 10))
    outcome.fail(format("first slip %d soft values after the detection, %d soft values checked after the last",
                        slip_windows, regrid_checked));
  if (setup_.check_slips) {
    for (const auto& [skip, phase] : setup_.expect_slips) {
      const bool seen = std::any_of(slips.begin(), slips.end(), [&](const Slip& slip) {
        return slip.frozen && slip.skip == skip && slip.phase == phase;
      });
      if (!seen) outcome.fail(format("no %s at pair phase %d after the freeze", skip ? "skip" : "invalid lane", phase));
    }
    if (setup_.pass_over_reference &&
        std::none_of(slips.begin(), slips.end(), [](const Slip& slip) { return slip.frozen && slip.passed == 0; }))
      outcome.fail("no skip after the freeze passes over the reference offset");
    for (const Slip& slip : slips) {
      const double checked_until = 4.0 * double(slip.cycle + uint64_t(slip_reach + 8 + n / 4));
      if (slip.frozen && !slip.clean_seen && checked_until < preamble_end_sample)
        outcome.fail(format("no soft value checked after the slip of cycle %llu", (unsigned long long)slip.cycle));
    }
    if (slip_checked < 10) outcome.fail(format("%d soft values checked after the freeze", slip_checked));
  }
  if (setup_.check_dead_zone && dead_zone_checked < 8)
    outcome.fail(format("%d soft values checked after the preamble", dead_zone_checked));
  if (setup_.check_windows && !estimate_seen && outcome.detections > 0)
    outcome.fail(format("no estimated soft value, expected one in window %d", model_.pair_first() + pairs + 6));
  if (!setup_.expect_kappas.empty() && outcome.kappas != setup_.expect_kappas) {
    std::string seen, wanted;
    for (int kappa : outcome.kappas) seen += format(" %d", kappa);
    for (int kappa : setup_.expect_kappas) wanted += format(" %d", kappa);
    outcome.fail("model tracking shifts" + seen + ", the case is built for" + wanted);
  }
  if (setup_.early_limit >= 0)
    for (int estimate : early_history)
      if (estimate > setup_.early_limit || estimate >= chips_per_symbol) {
        outcome.fail(format("early estimate %d chips, limit %d, span %d", estimate, setup_.early_limit,
                            model_.early_span()));
        break;
      }
  if (setup_.early_expect >= 0 && std::abs(outcome.last_early - setup_.early_expect) > 1)
    outcome.fail(format("early estimate settled at %d, expected %d", outcome.last_early, setup_.early_expect));
  return outcome;
}

void AcqBench::compare(uint64_t cycle, const Outputs& dut, Outcome& outcome) {
  auto& events = model_.events();
  bool want_detect = false, want_soft = false, want_coarse = false, want_early = false, want_lost = false;
  for (auto it = events.begin(); it != events.end();) {
    if (it->cycle > cycle) {
      ++it;
      continue;
    }
    const AcqEvent& event = *it;
    const unsigned long long at = cycle;
    if (event.cycle < cycle) {
      outcome.fail(format("cycle %llu: event kind %d due in cycle %llu was skipped", at, int(event.kind),
                          (unsigned long long)event.cycle));
    } else {
      switch (event.kind) {
        case AcqEventKind::Detect:
          want_detect = true;
          if (!dut.detect)
            outcome.fail(format("cycle %llu: detect expected (origin %d, peak chip %d), none seen", at,
                                event.origin_addr, event.position));
          else if (dut.origin_addr != event.origin_addr)
            outcome.fail(format("cycle %llu: origin_addr %d, expected %d (peak chip %d)", at, dut.origin_addr,
                                event.origin_addr, event.position));
          break;
        case AcqEventKind::Soft: {
          want_soft = true;
          const int32_t re = dut.soft_re;
          const int32_t im = dut.soft_im;
          const int32_t amplitude = dut.amplitude;
          if (!dut.soft_valid)
            outcome.fail(format("cycle %llu: soft value of window %d (symbol %d) expected, none seen", at,
                                event.window, event.sym));
          else if (int(dut.soft_sym) != (event.sym & 0x3FFF) || re != event.re || im != event.im ||
                   amplitude != event.amplitude)
            outcome.fail(format("cycle %llu: window %d soft sym %d re %d im %d amp %d, expected sym %d re %d im "
                                "%d amp %d",
                                at, event.window, dut.soft_sym, re, im, amplitude, event.sym, event.re, event.im,
                                event.amplitude));
          break;
        }
        case AcqEventKind::Coarse:
          want_coarse = true;
          if (!dut.coarse_load)
            outcome.fail(format("cycle %llu: coarse load expected (word %d, angle %d), none seen", at, event.freq,
                                event.theta));
          else if (dut.coarse_freq != event.freq)
            outcome.fail(format("cycle %llu: coarse word %d, expected %d (angle %d)", at,
                                dut.coarse_freq, event.freq, event.theta));
          break;
        case AcqEventKind::Early:
          want_early = true;
          if (!dut.early_valid)
            outcome.fail(format("cycle %llu: early estimate of window %d expected (%d chips), none seen", at,
                                event.window, event.chips));
          else if (int(dut.early_chips) != event.chips)
            outcome.fail(format("cycle %llu: window %d early_chips %d, expected %d", at, event.window,
                                dut.early_chips, event.chips));
          break;
        case AcqEventKind::Lost:
          want_lost = true;
          if (!dut.lost) outcome.fail(format("cycle %llu: lost expected after window %d, none seen", at, event.window));
          break;
      }
    }
    it = events.erase(it);
  }
  const unsigned long long at = cycle;
  if (dut.detect && !want_detect)
    outcome.fail(format("cycle %llu: detect with origin %d not expected", at, dut.origin_addr));
  if (dut.soft_valid && !want_soft)
    outcome.fail(format("cycle %llu: soft value for symbol %d not expected", at, dut.soft_sym));
  if (dut.coarse_load && !want_coarse)
    outcome.fail(format("cycle %llu: coarse load %d not expected", at, dut.coarse_freq));
  if (dut.early_valid && !want_early)
    outcome.fail(format("cycle %llu: early estimate %d not expected", at, dut.early_chips));
  if (dut.lost && !want_lost) outcome.fail(format("cycle %llu: lost not expected", at));
}

// CASES
AcqConfig acq_config(const CodeBook& book, int code_len, int delta_log2) {
  AcqConfig config;
  config.code_len = code_len;
  config.delta_log2 = delta_log2;
  const Trits code = book.code(code_len);
  config.code.assign(code.begin(), code.end());
  config.chip_shift = 3;
  return config;
}

// The register reset values, with the code of the pair
AcqConfig reset_config(const CodeBook& book, int code_len, int delta_log2) {
  AcqConfig config;
  config.code_len = code_len;
  config.delta_log2 = delta_log2;
  const Trits code = book.code(code_len);
  config.code.assign(code.begin(), code.end());
  return config;
}

// Noise per rail at which the AGC holds its target mean of |I|+|Q|
double agc_sigma() { return 16.0 / (2.0 * std::sqrt(2.0 / M_PI)); }

constexpr int kNoiseWindows = 5000;

// noise per rail that puts the correlator peak about 8 times above its mean
// noise magnitude
double noisy_sigma(int code_len, double amplitude) {
  const double chip_amplitude = 1.6 * amplitude / 8.0;
  const double chip_sigma = std::sqrt(double(code_len)) * chip_amplitude / 11.2;
  return chip_sigma * 8.0 / std::sqrt(2.0);
}

std::vector<Setup> build_cases(const CodeBook& book, uint64_t seed) {
  std::vector<Setup> cases;
  Random random(seed);
  const int pairs[6][2] = {{31, 1}, {15, 1}, {63, 2}, {127, 2}, {32, 4}, {128, 2}};

  // DETECTION AND ORIGIN
  for (const auto& pair : pairs) {
    for (int noisy = 0; noisy < 2; ++noisy) {
      Setup setup;
      setup.code_len = pair[0];
      setup.delta_log2 = pair[1];
      setup.name = format("detect_%s_L%d_d%d", noisy ? "noisy" : "clean", pair[0], 1 << pair[1]);
      setup.acq = acq_config(book, pair[0], pair[1]);
      setup.channel.amplitude = 24.0;
      setup.channel.noise_sigma = noisy ? noisy_sigma(pair[0], 24.0) : 0.3;
      setup.channel.paths = {{random.uniform(0.0, 40.0), std::polar(1.0, random.uniform(0.0, 6.28))}};
      setup.channel.phase = random.uniform(0.0, 6.28);
      setup.pre_syms = 48;
      setup.frame_start = 1360.0 + double(random.range(0, 2 * pair[0] << pair[1]));
      setup.seed = seed * 1000 + cases.size();
      setup.expect_detections = 1;
      cases.push_back(setup);
    }
  }

  // COARSE CARRIER OFFSET
  const double offsets[4] = {-40.0, -17.5, 23.0, 40.0};
  const int cfo_pairs[2][2] = {{127, 2}, {31, 1}};
  for (const auto& pair : cfo_pairs)
    for (double ppm : offsets) {
      Setup setup;
      setup.code_len = pair[0];
      setup.delta_log2 = pair[1];
      setup.name = format("cfo_%+.1fppm_L%d_d%d", ppm, pair[0], 1 << pair[1]);
      setup.acq = acq_config(book, pair[0], pair[1]);
      setup.channel.amplitude = 24.0;
      setup.channel.noise_sigma = 2.0;
      setup.channel.cfo_ppm = ppm;
      setup.channel.carrier_hz = 8.0e9;
      setup.channel.paths = {{random.uniform(0.0, 20.0), 1.0}};
      setup.pre_syms = 40;
      setup.check_cfo = true;
      setup.seed = seed * 1000 + cases.size();
      setup.expect_detections = 1;
      cases.push_back(setup);
    }

  // EARLY FIRST PATH AT THE SHORTEST SYMBOLS
  const int short_pairs[2] = {31, 15};
  for (int length : short_pairs) {
    for (int variant = 0; variant < 2; ++variant) {
      Setup setup;
      setup.code_len = length;
      setup.delta_log2 = 1;
      setup.acq = acq_config(book, length, 1);
      setup.channel.amplitude = 24.0;
      setup.channel.noise_sigma = 0.3;
      setup.pre_syms = 48;
      setup.seed = seed * 1000 + cases.size();
      setup.expect_detections = 1;
      const double base = random.uniform(4.0, 12.0);
      if (variant == 0) {
        // strongest path first, reflections trailing inside the guard
        setup.name = format("early_trailing_L%d_d2", length);
        setup.channel.paths = {{base, 1.0}, {base + 6.0, Complex(0.0, 0.5)}, {base + 14.0, -0.3}};
        setup.early_limit = 1;
      } else {
        // weak first path 5 chips ahead of the strongest
        setup.name = format("early_leading_L%d_d2", length);
        setup.channel.paths = {{base, 0.6}, {base + 10.0, 1.0}, {base + 18.0, Complex(0.3, 0.3)}};
        setup.early_limit = 6;
        setup.early_expect = 5;
        setup.check_origin = true;
      }
      cases.push_back(setup);
    }
  }

  // EARLY PATH ON OFFSETS WRITTEN DURING THE COMPARISON
  // The next symbol adds to offsets near 21 chips (L = 15) and 51 chips
  // (L = 31) while the sums are still compared, so the early path sits there
  // and its strength steps across the level.
  const int scan_pairs[2][2] = {{15, 42}, {31, 102}};
  for (const auto& pair : scan_pairs) {
    for (int step = 0; step < 8; ++step) {
      Setup setup;
      setup.code_len = pair[0];
      setup.delta_log2 = 1;
      setup.acq = acq_config(book, pair[0], 1);
      setup.acq.fp_guard = 1;
      setup.channel.amplitude = 24.0;
      setup.channel.noise_sigma = 0.3;
      setup.pre_syms = 48;
      setup.seed = seed * 1000 + cases.size();
      setup.expect_detections = 1;
      const double base = random.uniform(4.0, 12.0);
      const double strength = 0.30 + 0.04 * step;
      setup.name = format("early_scan_%.2f_L%d_d2", strength, pair[0]);
      setup.channel.paths = {{base, strength}, {base + pair[1], 1.0}};
      setup.check_origin = false;
      cases.push_back(setup);
    }
  }

  // SLIPS IN BOTH DIRECTIONS
  for (int sign : {1, -1}) {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = format("slips_%s_L31_d2", sign > 0 ? "late" : "early");
    setup.acq = acq_config(book, 31, 1);
    setup.acq.rake_after = 31;  // clamped to delta + 5
    setup.acq.rake_before = 31;
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.paths = {{7.3, 1.0}, {12.0, 0.4}};
    setup.drift = sign * (1 << 15);  // a slip every 512 samples
    setup.check_origin = false;
    setup.pre_syms = 48;
    setup.seed = seed * 1000 + cases.size();
    setup.expect_detections = 1;
    cases.push_back(setup);
  }

  // SLIP AFTER DETECTION
  // The detection comes in cycle 1301 and a borrow 86 cycles later moves the
  // reference path from offset 0 to offset -1 while the symbols are paired.
  {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 4;
    setup.name = "cfo_slip_after_detect_L31_d16";
    setup.acq = acq_config(book, 31, 4);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = 20.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.paths = {{4.5, 1.0}};
    setup.drift = 3023;  // first borrow in stream cycle 1387, lane 1
    setup.pre_syms = 24;
    setup.check_cfo = true;
    setup.check_origin = false;
    setup.seed = seed * 1000 + cases.size();
    setup.expect_detections = 1;
    cases.push_back(setup);
  }

  // SLIP ON THE LAST RAKE OFFSET
  // The frame start puts a lane-3 slip on the chip at ra, so the next chip
  // repeats ra at the start of the following cycle.
  {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = "slip_on_rake_end_L31_d2";
    setup.acq = acq_config(book, 31, 1);
    setup.acq.rake_after = 31;
    setup.acq.rake_before = 31;
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.paths = {{7.3, 1.0}, {12.0, 0.4}};
    setup.drift = 1 << 15;
    setup.frame_start = 1376.0;
    setup.check_origin = false;
    setup.pre_syms = 48;
    setup.seed = seed * 1000 + cases.size();
    setup.expect_detections = 1;
    cases.push_back(setup);
  }

  // NOISE ONLY
  const int noise_pairs[2][2] = {{31, 1}, {127, 2}};
  for (const auto& pair : noise_pairs) {
    Setup setup;
    setup.code_len = pair[0];
    setup.delta_log2 = pair[1];
    setup.name = format("noise_only_L%d_d%d", pair[0], 1 << pair[1]);
    setup.acq = acq_config(book, pair[0], pair[1]);
    setup.acq.chip_shift = 4;
    setup.channel.noise_sigma = 20.0;
    setup.frame = false;
    setup.check_origin = false;
    setup.restart_on_detect = true;
    const int symbols = 400;
    setup.cycles = setup.arm_cycle + uint64_t(symbols) * uint64_t(pair[0] << pair[1]) / 2;
    setup.expect_detections = 0;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // NOISE AT THE RESET SETTING
  // Every register at reset and the AGC on, from a start level up to 12 dB
  // either side of its target. No window may pass confirmation.
  const int reset_pairs[6][2] = {{15, 1}, {31, 1}, {63, 1}, {127, 1}, {127, 2}, {16, 5}};
  for (const auto& pair : reset_pairs) {
    Setup setup;
    setup.code_len = pair[0];
    setup.delta_log2 = pair[1];
    const int n = 2 * (pair[0] << pair[1]);
    setup.name = format("noise_reset_N%d", n);
    setup.acq = reset_config(book, pair[0], pair[1]);
    setup.agc = true;
    setup.channel.noise_sigma = agc_sigma() * std::pow(10.0, random.uniform(-12.0, 12.0) / 20.0);
    setup.frame = false;
    setup.check_origin = false;
    setup.restart_on_detect = true;
    setup.cycles = setup.arm_cycle + uint64_t(kNoiseWindows) * uint64_t(n / 4);
    setup.expect_detections = 0;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // LOW PEAK-TO-NOISE AT THE RESET SETTING
  // The target channel at its lowest truth peak-to-noise, 25 dB: a direct
  // path and two or three reflections 2 to 30 samples later and 1 to 20 dB
  // below it. The frame comes 400 cycles after the search starts.
  const int target_pairs[6][2] = {{31, 1}, {31, 2}, {63, 1}, {63, 2}, {127, 1}, {127, 2}};
  for (const auto& pair : target_pairs) {
    Setup setup;
    setup.code_len = pair[0];
    setup.delta_log2 = pair[1];
    const int n = 2 * (pair[0] << pair[1]);
    setup.name = format("pnr25_L%d_d%d", pair[0], 1 << pair[1]);
    setup.acq = reset_config(book, pair[0], pair[1]);
    setup.agc = true;
    setup.pre_syms = 64;
    const double direct = random.uniform(0.0, 40.0);
    setup.channel.paths = {{direct, 1.0}};
    setup.path_span = 0.0;
    const int reflections = 2 + int(random.bits(1));
    for (int k = 0; k < reflections; ++k) {
      const double delay = random.uniform(2.0, 30.0);
      const double loss_db = random.uniform(1.0, 20.0);
      setup.channel.paths.push_back(
          {direct + delay, std::polar(std::pow(10.0, -loss_db / 20.0), random.uniform(0.0, 2.0 * M_PI))});
      setup.path_span = std::max(setup.path_span, delay);
    }
    const Trits code = book.code(pair[0]);
    const double pulses = double(setup.pre_syms) *
                          double(std::count_if(code.begin(), code.end(), [](int trit) { return trit != 0; }));
    setup.channel.noise_sigma = agc_sigma() * std::pow(10.0, random.uniform(-12.0, 12.0) / 20.0);
    setup.channel.amplitude =
        setup.channel.noise_sigma / noise_for_truth_pnr(setup.channel.paths, 1.0, pulses, kTargetPnrLowDb);
    setup.channel.phase = random.uniform(0.0, 6.28);
    setup.frame_start = 4.0 * double(setup.arm_cycle + 400) + double(random.range(0, n - 1));
    setup.check_origin = false;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // TRACKING SHIFT OF STRONG FRAMES
  // A single path at 40 ppm whose rail sums peak near 85, 170 and 250 at
  // CHIP_SHIFT 3. The coarse word must hold 4 sigma of the angle error that
  // Acquisition, Coarse carrier offset, gives for C = 8 at the per-symbol SNR
  // of these frames at their tracking shift (34 dB with the 4-bit rounding
  // counted as noise, sigma 0.0031 rad), plus 0.0009 rad for the CORDIC and
  // the word.
  const double strong[3] = {50.0, 100.0, 160.0};
  for (int kappa = 1; kappa <= 3; ++kappa) {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = format("strong_kappa%d_L31_d2", kappa);
    setup.acq = acq_config(book, 31, 1);
    setup.channel.amplitude = strong[kappa - 1];
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = 40.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.paths = {{4.5, 1.0}};
    setup.channel.phase = 0.3;
    setup.pre_syms = 64;
    setup.check_cfo = true;
    setup.cfo_tolerance_rad = 0.0135;
    setup.check_windows = true;
    setup.expect_kappas = {kappa};
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // A frame near the noise at the reset setting, with the AGC, at a truth
  // peak-to-noise of 30 dB
  {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = "near_noise_kappa0_L63_d2";
    setup.acq = reset_config(book, 63, 1);
    setup.agc = true;
    setup.pre_syms = 64;
    setup.channel.paths = {{random.uniform(0.0, 40.0), 1.0}};
    const Trits code = book.code(63);
    const double pulses = double(setup.pre_syms) *
                          double(std::count_if(code.begin(), code.end(), [](int trit) { return trit != 0; }));
    setup.channel.noise_sigma = agc_sigma();
    setup.channel.amplitude = setup.channel.noise_sigma / noise_for_truth_pnr(setup.channel.paths, 1.0, pulses, 30.0);
    setup.channel.cfo_ppm = -25.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.phase = random.uniform(0.0, 6.28);
    setup.frame_start = 4.0 * double(setup.arm_cycle + 400) + double(random.range(0, 251));
    setup.check_origin = false;
    setup.check_windows = true;
    setup.expect_kappas = {0};
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // COUNT AT THE LIMIT
  // A weak clean frame whose own rails stay far below every level, and in
  // every search window a few rails set to one sum. Q is 1 at N = 60 and 124
  // and 2 at N = 508, and the sums sit on either side of the edge of each level,
  // mostly at CHIP_SHIFT 3.
  struct Limit {
    int code_len;
    int count;
    int value;
    int kappa;
    int chip_shift;
  };
  const Limit limits[] = {{31, 1, 60, 0, 3},   {31, 2, 60, 1, 3},   {31, 2, 59, 0, 3},   {31, 2, -61, 1, 3},
                          {31, 2, -60, 0, 3},  {31, 2, 120, 2, 3},  {31, 2, 119, 1, 3},  {31, 2, -121, 2, 3},
                          {31, 2, 240, 3, 3},  {31, 2, 239, 2, 3},  {31, 2, -241, 3, 3}, {31, 1, -241, 0, 3},
                          {31, 3, 254, 3, 3},  {15, 1, 60, 0, 3},   {15, 2, 60, 1, 3},   {31, 2, 240, 2, 4},
                          {31, 2, 254, 1, 5},  {31, 2, -16, 2, 0},  {31, 2, -15, 1, 0},  {127, 2, 60, 0, 3},
                          {127, 3, 60, 1, 3}};
  for (const Limit& limit : limits) {
    Setup setup;
    setup.code_len = limit.code_len;
    setup.delta_log2 = 1;
    setup.name = format("limit_%d_at_%d_L%d_d2", limit.count, limit.value, limit.code_len);
    if (limit.chip_shift != 3) setup.name += format("_s%d", limit.chip_shift);
    setup.acq = acq_config(book, limit.code_len, 1);
    setup.acq.chip_shift = limit.chip_shift;
    // The guard leaves no early span at codes of 31 and shorter, and so no
    // lock check. At the largest shifts the frame's chips are all zero, which
    // the check takes for a lost detection.
    setup.acq.fp_guard = 63;
    const double levels[8] = {2.5, 6.0, 8.0, 12.0, 40.0, 80.0, 80.0, 80.0};
    setup.channel.amplitude = levels[limit.chip_shift];
    setup.channel.noise_sigma = 0.5;
    setup.channel.cfo_ppm = 15.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.paths = {{random.uniform(0.0, 20.0), 1.0}};
    setup.pre_syms = 40;
    setup.spike_count = limit.count;
    setup.spike_value = limit.value;
    setup.check_origin = false;
    setup.expect_kappas = {limit.kappa};
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // SHORT PREAMBLES
  // CFO_PAIRS at 8 is cut to PRE_SYMS - 14, so C is 2, 3, 6 and 8.
  for (int pre_syms : {16, 17, 20, 64}) {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = format("short_preamble_%d_L31_d2", pre_syms);
    setup.acq = acq_config(book, 31, 1);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = -30.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.paths = {{random.uniform(0.0, 20.0), 1.0}};
    setup.channel.phase = random.uniform(0.0, 6.28);
    setup.pre_syms = pre_syms;
    setup.check_windows = true;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // A search resumed after a strong frame must requantize with CHIP_SHIFT
  // again, or the weak frame that follows reaches the correlator as zeros.
  // The earlier rise comes while the last windows drain and is taken late.
  for (int after : {20, 200}) {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = format("resume_after_strong_%d_L31_d2", after);
    setup.acq = acq_config(book, 31, 1);
    setup.channel.amplitude = 160.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = 20.0;
    setup.channel.carrier_hz = 8.0e9;
    setup.channel.paths = {{4.5, 1.0}};
    setup.pre_syms = 24;
    setup.sfd_syms = 8;
    setup.search_after = after;
    setup.config_delta_log2 = 1;
    setup.second_start = setup.frame_start + 124.0 * 48.0 + 400.0;
    setup.second_gain = 0.1;
    setup.check_origin = false;
    setup.expect_kappas = {3, 0};
    setup.expect_detections = 2;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // RESUMED SEARCH
  for (int restarts = 1; restarts <= 2; ++restarts) {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = format("search_restart_%d_L63_d2", restarts);
    setup.acq = acq_config(book, 63, 1);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = 12.0;
    setup.channel.paths = {{3.6, 1.0}};
    setup.pre_syms = 96;
    setup.restart_after = 20;
    setup.restarts = restarts;
    setup.expect_detections = 1 + restarts;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }
  // A search resumed within a strong frame, twice, so that the chips before
  // the rise at the tracking shift reach the new search windows.
  {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = "search_restart_strong_L63_d2";
    setup.acq = acq_config(book, 63, 1);
    setup.channel.amplitude = 160.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.cfo_ppm = 12.0;
    setup.channel.paths = {{3.6, 1.0}};
    setup.pre_syms = 96;
    setup.restart_after = 20;
    setup.restarts = 2;
    setup.expect_kappas = {2, 2, 2};
    setup.expect_detections = 3;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // PREAMBLE-ONLY ADVANCE
  // The attacker copy sits 3 ns ahead of the genuine path, over it or in its
  // place, and the SFD comes on the genuine path only.
  for (const Attack attack : {Attack::Overlay, Attack::Replace}) {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = attack == Attack::Overlay ? "advance_overlay_L31_d2" : "advance_replace_L31_d2";
    setup.acq = acq_config(book, 31, 1);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = noisy_sigma(31, 24.0) / 2.0;
    setup.channel.paths = {{20.0, 1.0}, {27.0, 0.4}};
    setup.channel.attack = attack;
    setup.channel.attack_advance = 3.0;
    setup.channel.attack_gain = std::polar(1.5, 0.7);
    setup.check_origin = false;
    setup.pre_syms = 48;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // RESET WHILE TRACKING
  {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = "reset_in_track_L63_d2";
    setup.acq = acq_config(book, 63, 1);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.cfo_ppm = -8.0;
    setup.channel.paths = {{11.2, 1.0}, {15.0, 0.3}};
    setup.pre_syms = 96;
    setup.reset_after = 20;
    setup.expect_detections = 2;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // STREAM GAPS WHILE SEARCHING
  for (const auto& pair : {std::pair<int, int>{31, 1}, std::pair<int, int>{128, 2}}) {
    Setup setup;
    setup.code_len = pair.first;
    setup.delta_log2 = pair.second;
    setup.name = format("search_gaps_L%d_d%d", pair.first, 1 << pair.second);
    setup.acq = acq_config(book, pair.first, pair.second);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = noisy_sigma(pair.first, 24.0);
    setup.channel.paths = {{random.uniform(0.0, 30.0), 1.0}};
    setup.gap_probability = 0.05;
    setup.check_origin = false;
    setup.pre_syms = 40;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // CONFIGURATION CLAMPS
  for (const auto& pair : {std::pair<int, int>{15, 1}, std::pair<int, int>{16, 5}, std::pair<int, int>{128, 2}}) {
    Setup setup;
    setup.code_len = pair.first;
    setup.delta_log2 = pair.second;
    setup.name = format("clamps_L%d_d%d", pair.first, 1 << pair.second);
    setup.acq = acq_config(book, pair.first, pair.second);
    setup.acq.confirm_syms = 0;
    setup.acq.cfo_pairs = 0;
    setup.acq.fp_guard = 0;
    setup.acq.rake_after = 31;
    setup.acq.rake_before = 31;
    setup.acq.chip_shift = 0;
    setup.acq.thresh_mult = pair.first >= 64 ? 0xFF : 0x80;  // a clean (15, 2) window peaks near 14 times its mean
    setup.channel.amplitude = 4.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.paths = {{random.uniform(0.0, 30.0), 1.0}, {40.0, 0.5}};
    setup.pre_syms = 32;
    setup.check_origin = false;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // FRAME_CFG WRITTEN AFTER THE FRAME
  // The lock ends with the frame. A write in the first cycle it allows falls
  // on windows still in the rake and the early scan, and a later one on an
  // idle unit.
  for (int after : {1, 200}) {
    Setup setup;
    setup.code_len = 15;
    setup.delta_log2 = 1;
    setup.name = format("config_after_frame_%d_L15_d2", after);
    setup.acq = acq_config(book, 15, 1);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.paths = {{random.uniform(0.0, 20.0), 1.0}, {random.uniform(24.0, 30.0), 0.4}};
    setup.pre_syms = 48;
    setup.config_after = after;
    setup.config_delta_log2 = 2;
    setup.check_origin = false;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // A search that rises soon after the early write must wait for the windows
  // still in the unit. The spacing goes from 4 to 2, which shortens the early
  // scan, and the frame end is moved against the last window.
  const int search_shifts[] = {2, 9, 16};
  for (int shift : search_shifts) {
    Setup setup;
    setup.code_len = 15;
    setup.delta_log2 = 2;
    setup.name = format("config_then_search_%d_L15_d4", shift);
    setup.acq = acq_config(book, 15, 2);
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 0.3;
    setup.channel.paths = {{10.0, 1.0}};
    setup.end_delay = shift;
    setup.pre_syms = 48;
    setup.config_after = 1;
    setup.config_delta_log2 = 1;
    setup.search_after = 3;
    setup.check_origin = false;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }
  // SLIP AFTER THE FREEZE
  // The strong reflected channel of the target runs at (63, 2). The grid
  // moves by about 112 ppm with the channel's sample clock, so the chips stay
  // on the paths until the first carry, 30 symbols after the frame start and
  // after the estimate froze. The next carry comes after the preamble.
  {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = "slip_after_freeze_L63_d2";
    setup.acq = acq_config(book, 63, 1);
    setup.channel.amplitude = 12.0;
    setup.channel.noise_sigma = 1.0;
    setup.channel.paths = {{7.3, std::polar(1.0, -1.40)},
                           {9.95, std::polar(0.25, 1.40)},
                           {18.12, std::polar(0.81, 2.40)}};
    setup.drift = 1881;
    setup.channel.sco_ppm = -1e6 * double(setup.drift) / (16777216.0 + double(setup.drift));
    setup.check_origin = false;
    setup.check_regrid = true;
    setup.seed = seed * 1000 + cases.size();
    setup.expect_detections = 1;
    cases.push_back(setup);
  }

  // SLIPS AFTER THE FREEZE, BY KIND AND PAIR PHASE
  // The same channel with the chips kept on the frame's sample pairs. The
  // drift and the interpolator phase at the start place the slips: a single
  // one after the freeze at phase 0, or a first one before the freeze and a
  // second one after it at phase 1. A drift of 2,097 slips every 8,000
  // samples.
  struct SlipCase {
    const char* name;
    int32_t drift;
    uint32_t start_phase;
    bool skip;
    int phase;
    bool reference;
  };
  const SlipCase slip_cases[] = {
      {"slip_invalid_phase0_L63_d2", 1881, 0, false, 0, false},
      {"slip_invalid_phase1_L63_d2", 2097, 8389216, false, 1, false},
      {"slip_skip_phase0_L63_d2", -1881, 0, true, 0, false},
      {"slip_skip_phase1_L63_d2", -2097, 8388000, true, 1, false},
      {"slip_skip_reference_L63_d2", -2097, 8274762, true, 1, true},
  };
  for (const SlipCase& slip : slip_cases) {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = slip.name;
    setup.acq = acq_config(book, 63, 1);
    setup.channel.amplitude = 12.0;
    setup.channel.noise_sigma = 1.0;
    setup.channel.paths = {{7.3, std::polar(1.0, -1.40)},
                           {9.95, std::polar(0.25, 1.40)},
                           {18.12, std::polar(0.81, 2.40)}};
    setup.drift = slip.drift;
    setup.start_phase = slip.start_phase;
    setup.channel.sco_ppm = -1e6 * double(setup.drift) / (16777216.0 + double(setup.drift));
    setup.check_origin = false;
    setup.check_slips = true;
    setup.expect_slips = {{slip.skip, slip.phase}};
    setup.pass_over_reference = slip.reference;
    setup.seed = seed * 1000 + cases.size();
    setup.expect_detections = 1;
    cases.push_back(setup);
  }

  // PREAMBLE WITHOUT AN SFD, CODE WITH A LARGE SUM
  // The front's DC removal takes the mean of the preamble chips into its
  // estimate, and after the preamble the residue reaches every output as the
  // residue times the code sum (24 here). With the common output taken off,
  // the soft values that follow stay inside the dead zone.
  {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = "no_sfd_ternary_sum24_L31_d2";
    setup.acq = acq_config(book, 31, 1);
    for (int i = 0; i < 31; ++i) setup.acq.code[size_t(i)] = i == 4 ? 0 : i == 7 || i == 17 || i == 18 ? -1 : 1;
    setup.channel.amplitude = 24.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.paths = {{5.6, 1.0}, {11.0, std::polar(0.4, 1.9)}};
    setup.channel.phase = 0.7;
    setup.dc_removal = true;
    setup.pre_syms = 64;
    setup.sfd_syms = 0;
    setup.end_delay = 16 * 31;  // sixteen symbols of the tail
    setup.check_origin = false;
    setup.check_dead_zone = true;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // LOCK CHECK
  // The sparse-chip input: a 26-element ternary code, a fixed gain and 2 LSB
  // of noise, so that most 4-bit chips are zero at CHIP_SHIFT 3. A burst of
  // three preamble symbols is detected and then leaves the unit tracking noise
  // alone. That detection must be lost at window 8, and the frame that starts
  // about ten symbols after it must then be detected on its path.
  const int ternary[26] = {1, -1, 1, -1, -1, -1, 1, 1, 0, -1, -1, -1, 0, 1, 1, -1, -1, -1, 1, 1, 1, 1, -1, -1, -1, -1};
  {
    Setup setup;
    setup.code_len = 26;
    setup.delta_log2 = 1;
    setup.name = "lock_lost_burst_L26_d2";
    setup.acq = reset_config(book, 31, 1);
    setup.acq.code_len = 26;
    setup.acq.code.assign(ternary, ternary + 26);
    setup.channel.noise_sigma = 2.0;
    setup.channel.amplitude = 17.0;
    setup.channel.paths = {{6.0, 1.0}};
    setup.pre_syms = 32;
    setup.burst_start = 4.0 * double(setup.arm_cycle + 60) + 40.0;
    setup.burst_syms = 3;
    setup.frame_start = 4.0 * double(setup.arm_cycle + 408);
    setup.origin_after_lost = true;
    setup.expect_lost = 1;
    setup.lost_at_detection = 1;
    setup.expect_detections = 2;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // Noise detections forced by a low threshold and a run of one window, over
  // the AGC at reset and over the sparse input. A detection that the check
  // keeps is ended after window 11 so that the next one can follow. The model
  // gives the cycle of every lost pulse. The check keeps about one noise
  // detection in a hundred, so at least nine in ten must be lost.
  Random lock_random(seed * 7717 + 41);
  const int lock_pairs[3][2] = {{31, 1}, {63, 1}, {127, 1}};
  for (const auto& pair : lock_pairs) {
    Setup setup;
    setup.code_len = pair[0];
    setup.delta_log2 = pair[1];
    setup.name = format("lock_lost_noise_L%d_d%d", pair[0], 1 << pair[1]);
    setup.acq = reset_config(book, pair[0], pair[1]);
    setup.acq.thresh_mult = 0x10;
    setup.acq.confirm_syms = 1;
    setup.agc = true;
    setup.channel.noise_sigma = agc_sigma() * std::pow(10.0, lock_random.uniform(-12.0, 12.0) / 20.0);
    setup.frame = false;
    setup.check_origin = false;
    setup.restart_after = 12;
    setup.restarts = 1 << 20;
    setup.min_lost_percent = 90;
    setup.cycles = setup.arm_cycle + 600 * uint64_t(pair[0] << pair[1]) / 2;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }
  {
    Setup setup;
    setup.code_len = 26;
    setup.delta_log2 = 1;
    setup.name = "lock_lost_noise_sparse_L26_d2";
    setup.acq = reset_config(book, 31, 1);
    setup.acq.code_len = 26;
    setup.acq.code.assign(ternary, ternary + 26);
    setup.acq.thresh_mult = 0x10;
    setup.acq.confirm_syms = 1;
    setup.channel.noise_sigma = 2.0;
    setup.frame = false;
    setup.check_origin = false;
    setup.restart_after = 12;
    setup.restarts = 1 << 20;
    setup.min_lost_percent = 90;
    setup.cycles = setup.arm_cycle + 1200 * 26;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // An early span of 7 offsets makes no check, so noise detections stay.
  {
    Setup setup;
    setup.code_len = 31;
    setup.delta_log2 = 1;
    setup.name = "lock_short_span_L31_d2";
    setup.acq = reset_config(book, 31, 1);
    setup.acq.thresh_mult = 0x10;
    setup.acq.confirm_syms = 1;
    setup.acq.fp_guard = 55;
    setup.channel.noise_sigma = agc_sigma();
    setup.frame = false;
    setup.check_origin = false;
    setup.restart_after = 12;
    setup.restarts = 1 << 20;
    setup.expect_lost = 0;
    setup.cycles = setup.arm_cycle + 200 * 31;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // Frames at a truth peak-to-noise of 25 dB, as the low peak-to-noise cases
  // above, must keep their detection.
  for (const auto& pair : target_pairs) {
    Setup setup;
    setup.code_len = pair[0];
    setup.delta_log2 = pair[1];
    const int n = 2 * (pair[0] << pair[1]);
    setup.name = format("lock_kept_pnr25_L%d_d%d", pair[0], 1 << pair[1]);
    setup.acq = reset_config(book, pair[0], pair[1]);
    setup.agc = true;
    setup.pre_syms = 64;
    const double direct = lock_random.uniform(0.0, 40.0);
    setup.channel.paths = {{direct, 1.0}};
    const int reflections = 2 + int(lock_random.bits(1));
    for (int k = 0; k < reflections; ++k) {
      const double delay = lock_random.uniform(2.0, 30.0);
      const double loss_db = lock_random.uniform(1.0, 20.0);
      setup.channel.paths.push_back(
          {direct + delay, std::polar(std::pow(10.0, -loss_db / 20.0), lock_random.uniform(0.0, 2.0 * M_PI))});
    }
    const Trits code = book.code(pair[0]);
    const double pulses = double(setup.pre_syms) *
                          double(std::count_if(code.begin(), code.end(), [](int trit) { return trit != 0; }));
    setup.channel.noise_sigma = agc_sigma() * std::pow(10.0, lock_random.uniform(-12.0, 12.0) / 20.0);
    setup.channel.amplitude =
        setup.channel.noise_sigma / noise_for_truth_pnr(setup.channel.paths, 1.0, pulses, kTargetPnrLowDb);
    setup.channel.phase = lock_random.uniform(0.0, 6.28);
    setup.frame_start = 4.0 * double(setup.arm_cycle + 400) + double(lock_random.range(0, n - 1));
    setup.check_origin = false;
    setup.expect_lost = 0;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }

  // STRONG FRAMES CLAMPED AT THE SEARCH SHIFT
  // A 128-element code whose periodic autocorrelation has a sidelobe of 108
  // at shifts 15 and 113, a single clean path at a fixed gain 18.5 and 15.9
  // ADC LSB over 2 ADC LSB of noise (four stream LSB to one ADC LSB), and a
  // common oscillator 20.3 and -15.5 ppm off on 8 GHz. At CHIP_SHIFT 3 about a
  // quarter of the rails of a window clamp, and a search at that shift alone
  // misses each of these frames or detects it late, on a sidelobe position
  // that the carrier moves from window to window.
  {
    std::vector<int> code;
    for (int i = 0; i < 128; ++i) code.push_back(i % 3 == 0 || (7919 * i) % 5 < 2 ? 1 : -1);
    struct Clamped {
      double ppm;
      double amplitude;  // ADC LSB
      int frame;         // draw of delay, phase and start
    };
    const Clamped clamped[] = {{20.3, 18.5, 4}, {20.3, 18.5, 26}, {-15.5, 15.9, 4}, {-15.5, 15.9, 47}};
    for (const Clamped& frame : clamped) {
      Random draw(uint64_t(frame.frame) * 7127 + 3);
      Setup setup;
      setup.code_len = 128;
      setup.delta_log2 = 2;
      setup.name = format("search_clamp_%+.1fppm_%d_L128_d4", frame.ppm, frame.frame);
      setup.acq = reset_config(book, 128, 2);
      setup.acq.code = code;
      setup.channel.amplitude = 4.0 * frame.amplitude;
      setup.channel.noise_sigma = 4.0 * 2.0;
      setup.channel.cfo_ppm = frame.ppm;
      setup.channel.sco_ppm = -frame.ppm;
      setup.channel.carrier_hz = 8.0e9;
      setup.channel.paths = {{draw.uniform(0.0, 40.0), 1.0}};
      setup.channel.phase = draw.uniform(0.0, 6.28);
      setup.pre_syms = 40;
      setup.frame_start = 4.0 * double(setup.arm_cycle + 300) + double(draw.range(0, 1023));
      setup.check_origin = false;
      setup.path_span = 0.0;
      setup.detect_symbols = 7;
      setup.expect_detections = 1;
      setup.seed = uint64_t(frame.frame) * 7127 + (frame.ppm > 0.0 ? 1 : 2);
      cases.push_back(setup);
    }
  }

  // A frame at the fixed gain of code 32 whose noise alone clamps about a
  // quarter of the rails at CHIP_SHIFT 3: a direct path and a reflection 12
  // samples later and 20 dB stronger, at 6 ADC LSB, for a truth peak-to-noise
  // of 30 dB. A window at the search shift can pass, and the windows of the
  // raised shift that follow it must keep the run going.
  {
    Setup setup;
    setup.code_len = 63;
    setup.delta_log2 = 1;
    setup.name = "search_clamp_noise_L63_d2";
    setup.acq = reset_config(book, 63, 1);
    setup.pre_syms = 64;
    const double direct = 30.0;
    setup.channel.paths = {{direct, 0.1}, {direct + 12.0, std::polar(1.0, 2.4)}};
    setup.channel.amplitude = 4.0 * 6.0;
    const Trits code = book.code(63);
    const double pulses = double(setup.pre_syms) *
                          double(std::count_if(code.begin(), code.end(), [](int trit) { return trit != 0; }));
    setup.channel.noise_sigma = 4.0 * 6.0 * std::sqrt(pulses / (2.0 * std::pow(10.0, 30.0 / 10.0)));
    setup.channel.phase = 1.1;
    setup.frame_start = 4.0 * double(setup.arm_cycle + 400) + 153.0;
    setup.check_origin = false;
    setup.path_span = 12.0;
    setup.detect_symbols = 16;
    setup.expect_detections = 1;
    setup.seed = 63001;
    cases.push_back(setup);
  }

  // A code of ones but for its first 22 elements, at CHIP_SHIFT 0, with a
  // frame at the top of the stream and a run of eight, so that the scaled
  // magnitudes hold the noise estimate at its limit through the windows that
  // confirm
  {
    Setup setup;
    setup.code_len = 128;
    setup.delta_log2 = 1;
    setup.name = "search_noise_limit_L128_d2";
    setup.acq = reset_config(book, 128, 1);
    setup.acq.code.assign(128, 1);
    for (int i = 0; i < 22; ++i) setup.acq.code[size_t(i)] = -1;
    setup.acq.chip_shift = 0;
    setup.acq.confirm_syms = 8;
    setup.channel.amplitude = 160.0;
    setup.channel.noise_sigma = 2.0;
    setup.channel.paths = {{10.0, 1.0}};
    setup.pre_syms = 64;
    setup.check_origin = false;
    setup.expect_detections = 1;
    setup.seed = seed * 1000 + cases.size();
    cases.push_back(setup);
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  bool model_only = false;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--case") && k + 1 < argc) only = argv[++k];
    else if (!std::strcmp(argv[k], "--model-only")) model_only = true;
    else if (argv[k][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[k]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  int failures = 0;
  int ran = 0;
  try {
    const CodeBook book(EU_CASES_DIR);
    for (const Setup& setup : build_cases(book, seed)) {
      if (!only.empty() && setup.name.find(only) == std::string::npos) continue;
      ++ran;
      AcqBench bench(setup, model_only);
      const Outcome outcome = bench.run();
      std::string kappas;
      for (int kappa : outcome.kappas) kappas += format("%s%d", kappas.empty() ? "" : ",", kappa);
      std::printf("%s acq%s.%s seed=%llu detections=%d soft=%d early=%d coarse=%d kappa=%s lost=%d\n",
                  outcome.pass ? "PASS" : "FAIL", model_only ? ".model" : "", setup.name.c_str(),
                  (unsigned long long)seed, outcome.detections, outcome.soft_values, outcome.last_early,
                  outcome.coarse, kappas.c_str(), outcome.lost);
      for (const auto& note : outcome.notes) std::printf("    %s\n", note.c_str());
      std::fflush(stdout);
      failures += !outcome.pass;
    }
  } catch (const std::exception& error) {
    std::printf("FAIL acq: %s\n", error.what());
    return 1;
  }
  if (ran == 0) {
    std::printf("FAIL acq: no case matches %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}
