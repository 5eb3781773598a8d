#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

namespace eu {

struct AcqConfig {
  int code_len = 31;
  int delta_log2 = 1;
  std::vector<int> code;  // c_0 to c_{L-1}, each -1, 0 or +1
  int chip_shift = 3;
  int thresh_mult = 0x2C;  // u4.4
  int confirm_syms = 3;
  int cfo_pairs = 8;
  int pre_syms = 64;  // FRAME_CFG PRE_SYMS, limits the pairs
  int rake_before = 2;
  int rake_after = 4;
  int fp_guard = 16;
  int settle_syms = 8;          // PCIR_CFG SETTLE, the estimate freezes after it
  bool estimate_freeze = true;  // the carrier loop tracks
};

struct AcqStream {
  bool valid = false;
  std::array<bool, 4> lane_valid{};
  std::array<bool, 4> skip{};
  std::array<int, 4> i{};
  std::array<int, 4> q{};
};

// Timebase output that belongs to one stream cycle (seen two cycles later).
struct AcqTimebase {
  std::array<bool, 4> lane_valid{};
  std::array<int, 4> addr{};
  int sym_count = 0;
};

enum class AcqEventKind { Detect, Soft, Coarse, Early, Lost };

struct AcqEvent {
  AcqEventKind kind;
  uint64_t cycle = 0;  // cycle in which the output pulse is expected
  int origin_addr = 0;
  int position = 0;  // detected peak chip
  int window = 0;
  int sym = 0;
  int32_t re = 0;
  int32_t im = 0;
  int32_t amplitude = 0;
  int32_t freq = 0;  // 24-bit coarse word, sign-extended
  int theta = 0;
  int chips = 0;
};

class AcqModel {
 public:
  static constexpr int D0 = 48;
  static constexpr int FILL_CYCLES = 256;
  static constexpr int DETECT_LATENCY = 10;
  static constexpr int SOFT_LATENCY = 8;
  static constexpr int COARSE_LATENCY = 32;
  static constexpr int EARLY_LATENCY = 12;  // plus one cycle per further group of four offsets
  static constexpr int EARLY_SUM_DELAY = 2;  // the first group takes G_e this many cycles after the close
  static constexpr int DRAIN_CYCLES = 48;     // the setup holds this long after the last track cycle
  static constexpr int WINDOW_SHIFT_DELAY = 5;  // last chip of a search window to the next shift

  // lock check: lost when 8 E G_near <= 13 G_sum at the close of window 8
  static constexpr int LOCK_WINDOWS = 9;
  static constexpr int LOCK_NEAR_WEIGHT = 8;
  static constexpr int LOCK_EARLY_WEIGHT = 13;
  static constexpr int LOST_LATENCY = 11;
  static constexpr int LOCK_SPAN_MIN = 8;  // smallest E that is checked

  explicit AcqModel(const AcqConfig& config);

  void reset();

  // First half of a cycle: search edges, the frame end, the F_base clear and
  // a detection due now. Returns true with the origin when acq.detect is
  // expected this cycle.
  bool begin(uint64_t cycle, bool search, bool frame_idle, int* origin_addr);

  // Second half: the stream cycle seen now and the timebase that goes with it.
  void end(const AcqStream& stream, const AcqTimebase& timebase);

  std::deque<AcqEvent>& events() { return events_; }
  const std::deque<AcqEvent>& events() const { return events_; }

  // derived configuration
  int delta() const { return 1 << config_.delta_log2; }
  int symbol_chips() const { return config_.code_len << config_.delta_log2; }
  int n_samples() const { return 2 * symbol_chips(); }
  int ra() const { return ra_; }
  int rb() const { return rb_; }
  int early_span() const { return early_span_; }
  int early_latency() const { return EARLY_LATENCY + (std::max(early_span_, 1) - 1) / 4; }
  int pairs() const { return pairs_; }
  int a_ref() const { return n_samples() - D0 - 2 * delta(); }
  bool tracking() const { return state_ == State::Track; }
  bool detection_due(uint64_t cycle) const { return pending_detect_ && detect_cycle_ == cycle; }
  int recip(int code_len) const;

  // tracking shift of the last detection and the noise that acq.noise carries
  int kappa() const { return kappa_; }
  int pair_first() const { return pair_first_; }  // window of the first paired output
  int tracking_noise() const { return mu_; }
  const std::array<int, 3>& detect_counts() const { return detect_counts_; }

  // largest of the lock sums at offsets -1, 0 and +1
  int64_t near_sum() const { return std::max({g_minus_, g0_, g_plus_}); }

  // pair phase of the stream cycle that end() took last
  int last_pair_phase() const { return last_phase_; }

  // a window has made no update because of the freeze since the detection
  bool frozen() const { return frozen_; }

  // CORDIC angle of (x, y) in 2^-16 turn, as the unit forms it
  static int cordic_angle(int64_t x, int64_t y);
  static int magnitude(int yi, int yq);

 private:
  enum class State { Idle, Search, Track };
  enum class Rake { Disarmed, Armed, Open };

  struct Chip {
    int i;
    int q;
  };

  void start_search();
  void search_cycle(const std::array<int, 2>& mags, const std::array<int, 4>& rails, int excess);
  int search_shift(int kappa) const;
  void track_chip(int index, int address, int yi, int yq, int mag, int sym_count);
  void common_output(const std::array<int, 2>& pair_sum, bool tracked);
  void close_window(int sym_count);
  void pair_window(int w);
  void check_lock();
  void emit_lost(uint64_t cycle);
  int requantize(int sum, int shift) const;
  int choose_kappa(const std::array<int, 3>& counts) const;

  AcqConfig config_;
  int ra_ = 0;
  int rb_ = 0;
  int early_span_ = 0;
  int pairs_ = 1;
  int code_sum_ = 0;

  State state_ = State::Idle;
  bool search_prev_ = false;
  int drain_left_ = 0;
  bool settled_ = true;
  uint64_t cycle_ = 0;
  uint64_t cycles_since_reset_ = 0;
  std::vector<Chip> history_;  // every chip since reset

  // pair phase and the lane 3 that chip 0 takes at phase 1
  int phase_ = 0;
  int last_phase_ = 0;
  bool detect_cycle_now_ = false;
  int lane3_i_ = 0;
  int lane3_q_ = 0;
  bool lane3_addressed_ = false;
  int lane3_addr_ = 0;

  // window sums of the common output since the last rise
  std::deque<std::array<int, 2>> pair_sums_;
  std::array<int, 2> window_sum_{};
  int common_i_ = 0;
  int common_q_ = 0;

  // chip shift, and the changes due at a detection and at a rise
  int shift_ = 0;
  std::deque<std::pair<uint64_t, int>> shift_changes_;

  // search
  int pc_ = 0;
  int noise_ = 0;  // u11.4
  uint64_t noise_updates_ = 0;
  int window_peak_ = -1;
  int window_pos_ = 0;
  int run_ = 0;
  int run_pos_ = 0;
  bool pending_detect_ = false;
  uint64_t detect_cycle_ = 0;
  int detect_pos_ = 0;
  int detect_noise_ = 0;
  std::array<int, 3> over_{};  // R_0 to R_2 of the window
  std::array<int, 3> detect_over_{};
  std::array<int, 3> detect_counts_{};
  int kappa_ = 0;
  int window_kappa_ = 0;         // chosen from the last window, in force for the next
  bool ran_ = false;             // a run after the test of the window before the last
  int detect_window_kappa_ = 0;  // in force for the detecting window
  int detect_next_kappa_ = 0;    // chosen after it
  int pair_first_ = 0;

  // track
  int mu_ = 0;  // u11.4, at the tracking shift
  Rake rake_ = Rake::Disarmed;
  int window_ = 0;
  int64_t sum_re_ = 0;
  int64_t sum_im_ = 0;
  std::vector<int> y_i_, y_q_;  // last captured output per offset, index j + rb
  std::vector<int> h_i_, h_q_;  // channel estimate per offset
  int updates_ = 0;
  bool frozen_ = false;
  std::array<int, 3> near_i_{};  // last output at offsets -1, 0 and +1
  std::array<int, 3> near_q_{};
  int cfo_window_ = -1;  // window whose pair waits for the end of the cycle
  int64_t cfo_x_ = 0;
  int64_t cfo_y_ = 0;
  int c_prev_i_ = 0;
  int c_prev_q_ = 0;
  int32_t f_base_ = 0;
  bool coarse_pending_ = false;
  uint64_t coarse_cycle_ = 0;
  int coarse_f_ = 0;
  int coarse_theta_ = 0;

  // early first path
  int64_t g0_ = 0;
  std::vector<int64_t> ge_;
  std::vector<int64_t> early_ge_;  // G_e as each group of the comparison takes it
  int64_t floor_b_ = 0;
  bool early_pending_ = false;
  uint64_t early_close_cycle_ = 0;
  int64_t early_g0_ = 0;
  int64_t early_b_ = 0;

  // lock check
  int64_t g_minus_ = 0;  // offset -1
  int64_t g_plus_ = 0;   // offset +1
  int64_t g_sum_ = 0;
  bool lost_pending_ = false;
  uint64_t lost_cycle_ = 0;

  std::deque<AcqEvent> events_;
};

}  // namespace eu
