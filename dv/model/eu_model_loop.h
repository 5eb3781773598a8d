#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "eu_model_loop_fit.h"

namespace eu {

struct LoopConfig {
  bool enable = false;
  bool drift_track = false;
  bool sts_enable = false;
  bool gain_auto = true;  // KI follows the frame configuration
  int sts_coherence = 154;  // u0.8, STS reference sum against its magnitudes
  std::array<int, 6> kp = {1, 2, 4, 3, 4, 8};  // sets 0 to 2 by symbol, 3 to 5 by STS block
  std::array<int, 6> ki = {11, 14, 17, 40, 17, 24};
  int step1 = 16;
  int step2 = 32;
  int sts_step1 = 64;  // LOOP_STS_STEP, in STS phase samples
  int sts_step2 = 1024;
  uint32_t recip = 0x3D090000u;  // u11.21
  int32_t drift = 0;  // DRIFT register
  // frame configuration
  int sym_samples = 508;  // N
  bool spacing8 = false;
  int settle_syms = 8;
};

// KI offset of a gain set under GAIN_AUTO
int loop_ki_offset(const LoopConfig& config, int set);

// Inputs of one cycle, as the loop sees them before the clock edge
struct LoopInputs {
  bool restart = false;
  bool coarse_load = false;
  int32_t coarse_freq = 0;
  bool detect = false;
  int state = 0;  // rx_state_e
  bool dec_valid = false;
  int dec_sym = 0;
  int dec = 0;  // -1, 0 or +1
  int32_t soft_re = 0;
  int32_t soft_im = 0;
  int32_t amplitude = 0;
  bool frozen = false;  // the rake estimate is frozen
  bool sts_active = false;
  bool sts_valid = false;
  int32_t sts_re = 0;
  int32_t sts_im = 0;
  // The fit's own done, held against the cycle that the frame fit section
  // gives for it
  bool fit_done = false;
};

// Vectoring CORDIC of the phase detector, angle in 2^-16 turn
int loop_cordic(int32_t x, int32_t y);

// Rounding shift of the gain stage
int64_t loop_round_shift(int64_t value, int shift);

// Clock offset in 2^-16 ppm from the integrator (2^-16 NCO unit) and the
// carrier reciprocal, with the clamp flag
int32_t loop_clock_offset(int64_t integrator, uint32_t recip, bool* clamped);

// Drift word in 2^-24 sample per sample from the clock offset
int32_t loop_drift(int32_t clock_offset);

class LoopModel {
 public:
  static constexpr int kRxSfd = 3;
  static constexpr int kRxSts = 4;
  static constexpr int kCordicCycles = 13;  // sample to angle
  static constexpr int kUpdateCycles = 16;  // sample to new integrator
  static constexpr int kOffsetCycles = 5;  // integrator to clock offset
  static constexpr int kDriftCycles = 4;  // clock offset to drift word
  static constexpr int kSolveDelay = 26;  // solve_req in cycle e + 26
  static constexpr int kCopyDelay = 6;  // result copied in cycle d + 6
  static constexpr int kSmoothShift = 4;
  static constexpr int kFitOfferAge = 15;
  static constexpr int kFitLagBase = 23;  // part 0 lag without the half symbol
  static constexpr int kStsLag4 = 32;
  static constexpr int kStsLag8 = 48;
  static constexpr int kPhaseHistory = 256;
  static constexpr int64_t kFitTimeMax = (int64_t(1) << 21) - 1;
  static constexpr int kRefBlocks = 8;
  static constexpr int kBlockCountMax = 16383;
  static constexpr int64_t kIntMax = (int64_t(1) << 39) - 1;
  static constexpr int64_t kIntMin = -(int64_t(1) << 39);

  explicit LoopModel(const LoopConfig& config) : config_(config) { reset(); }

  void reset();
  LoopConfig& config() { return config_; }

  // Outputs of the current cycle
  int32_t fine_freq() const;
  int32_t phase_step() const { return phase_step_; }
  int32_t drift() const;
  int32_t clock_offset() const;
  bool loop_sat() const { return loop_sat_; }
  int64_t integrator() const { return integrator_; }
  int32_t offset_result() const { return offset_result_; }
  int32_t freq_result() const { return freq_result_; }
  int sts_blocks() const { return sts_blocks_; }
  bool sts_result() const { return sts_result_; }
  uint32_t status() const;
  bool sample_dropped() const { return dropped_; }
  bool level_valid() const { return level_valid_; }
  int64_t level() const { return level_; }
  bool level_loaded() const { return level_loaded_; }
  bool fit_loaded() const { return fit_loaded_; }
  bool solving() const { return solving_; }
  bool fit_offered() const { return fit_offered_; }  // at the last edge
  const FitSample& fit_offer() const { return fit_offer_; }
  bool result_copied() const { return copied_; }  // copy at the last edge
  const LoopFitModel& fit() const { return fit_; }
  const std::vector<FitSample>& fit_samples() const { return fit_samples_; }
  int64_t own_phase() const { return own_phase_; }
  // Protocol errors of the handed-over done: none pending, or later than 700
  // cycles after the solve
  int fit_protocol_errors() const { return fit_protocol_errors_; }
  int fit_lag(int part) const;

  // Advance over one clock edge with the inputs of the cycle before it
  void step(const LoopInputs& in);

 private:
  struct Sample {
    int age = 0;  // cycles since the sample was taken
    bool sts = false;
    bool negate = false;
    bool capture = false;
    int set = 0;
    int gear = 0;  // added to the shifts of set 4
    int angle = 0;
    int error = 0;
    int64_t int_step = 0;
    int32_t prop_step = 0;
  };

  LoopConfig config_;
  int64_t integrator_ = 0;
  bool tracking_ = false;
  bool drift_live_ = false;
  bool phase_held_ = false;
  int held_phase_ = 0;
  // STS reference sum and its coherence pipeline
  int ref_count_ = 0;
  bool ref_add_ = false;
  bool ref_issued_ = false;
  int64_t block_re_ = 0;
  int64_t block_im_ = 0;
  int64_t block_abs_re_ = 0;
  int64_t block_abs_im_ = 0;
  int64_t ref_re_ = 0;
  int64_t ref_im_ = 0;
  int64_t ref_mag_ = 0;
  int64_t sum_abs_re_ = 0;
  int64_t sum_abs_im_ = 0;
  int64_t ref_limit_ = 0;
  int64_t ref_length_ = 0;
  bool ref_coherent_ = false;
  int busy_ = 0;  // cycles the CORDIC stays busy
  std::vector<Sample> samples_;
  int32_t phase_step_ = 0;
  bool loop_sat_ = false;
  bool frame_sat_ = false;
  bool offset_clamped_prev_ = false;
  struct Product {
    int64_t integrator = 0;
    uint32_t recip = 0;
  };
  // Multiplier inputs of the cycles before this one, the last at the back
  std::deque<Product> history_;
  int32_t offset_at(int cycles_ago, bool* clamped) const;
  // A fit sample on its way to the fit, offered at age 15
  struct FitPending {
    int age = 0;
    FitSample sample;
    bool sts = false;
    bool negate = false;
    int angle = 0;
    uint32_t base = 0;  // own phase of the sample's cycle, 2^-16 turn
  };
  std::vector<FitPending> fit_pending_;
  std::vector<FitSample> fit_samples_;  // taken since the last clear
  LoopFitModel fit_;
  int64_t own_phase_ = 0;  // 40 bits, 2^-24 turn
  std::array<uint32_t, kPhaseHistory> phase_history_{};
  uint64_t cycle_ = 0;
  int64_t fit_count_ = 0;  // cycles since the last restart or coarse load
  bool solving_ = false;
  int solve_cycles_ = 0;
  int copy_ = 0;
  bool copied_ = false;
  bool fit_loaded_ = false;
  bool fit_flag_ = false;  // LOOP_STATUS FIT
  bool fit_offered_ = false;
  FitSample fit_offer_;
  bool fit_sat_ = false;
  int fit_protocol_errors_ = 0;
  int sts_blocks_ = 0;  // STS phase samples since the last detection or restart
  bool sts_result_ = false;
  // Double exponential smoothing of the integrator over the updates of set 2
  bool smooth1_step_ = false;
  bool smooth2_step_ = false;
  bool level_step_ = false;
  bool smooth_first_ = true;
  bool smooth_seed_ = false;
  bool level_valid_ = false;
  bool level_loaded_ = false;  // level load at the last edge
  int64_t smooth1_ = 0;
  int64_t smooth2_ = 0;
  int64_t level_ = 0;
  bool was_receiving_ = false;
  int drain_ = 0;  // counts to the solve
  bool result_valid_ = false;
  int32_t offset_result_ = 0;
  int32_t freq_result_ = 0;
  int updates_ = 0;
  int last_set_ = 0;
  bool dropped_ = false;
};

}  // namespace eu
