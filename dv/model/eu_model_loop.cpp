#include "eu_model_loop.h"

#include <algorithm>

namespace eu {

namespace {

constexpr int kAtan[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
constexpr int kFirstStsSet = 3;
constexpr uint32_t kDriftScale = 34360;

int wrap16(int value) { return int(int16_t(uint16_t(unsigned(value) & 0xFFFFu))); }

// STS reference sums: eight soft values and their magnitudes never leave
// 28 bits, magnitudes are max + min / 2.
int64_t ref_abs(int64_t value) { return value < 0 ? -value : value; }
int64_t ref_magnitude(int64_t a, int64_t b) { return a > b ? a + (b >> 1) : b + (a >> 1); }

// floor(log2(x)) of the gear of set 4, 0 for 0
int gear_log2(int value) {
  int bits = 0;
  while (value > 1) {
    value >>= 1;
    ++bits;
  }
  return bits;
}

int64_t sign_extend(int64_t value, int bits) {
  const uint64_t mask = (uint64_t(1) << bits) - 1;
  const uint64_t sign = uint64_t(1) << (bits - 1);
  const uint64_t raw = uint64_t(value) & mask;
  return int64_t((raw ^ sign)) - int64_t(sign);
}

}  // namespace

int loop_cordic(int32_t x_in, int32_t y_in) {
  const int64_t x0 = int64_t(x_in) * 64;
  const int64_t y0 = int64_t(y_in) * 64;
  int64_t x = x0;
  int64_t y = y0;
  int z = 0;
  if (x0 < 0 && y0 >= 0) {
    x = y0;
    y = -x0;
    z = 16384;
  } else if (x0 < 0) {
    x = -y0;
    y = x0;
    z = -16384;
  }
  for (int i = 0; i < 12; ++i) {
    const int64_t dx = y >> i;
    const int64_t dy = x >> i;
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += kAtan[i];
    } else {
      x -= dx;
      y += dy;
      z -= kAtan[i];
    }
  }
  return wrap16(z);
}

int loop_ki_offset(const LoopConfig& config, int set) {
  if (set >= kFirstStsSet) return config.spacing8 ? 1 : 0;
  // round(log2(508 / N)) over the legal symbol lengths
  int lower = config.sym_samples >= 719 ? -1 : 0;
  for (int bound : {359, 179, 89, 44, 22}) lower += config.sym_samples <= bound;
  return -lower;
}

int64_t loop_round_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

int32_t loop_clock_offset(int64_t integrator, uint32_t recip, bool* clamped) {
  const __int128 freq = integrator >> 8;
  const __int128 product = freq * __int128(recip) + (__int128(1) << 28);
  const __int128 offset = product >> 29;
  const bool high = offset > INT32_MAX;
  const bool low = offset < INT32_MIN;
  if (clamped) *clamped = high || low;
  if (high) return INT32_MAX;
  if (low) return INT32_MIN;
  return int32_t(offset);
}

int32_t loop_drift(int32_t clock_offset) {
  const int64_t sum = int64_t(clock_offset) * int64_t(kDriftScale) + (int64_t(1) << 26);
  return int32_t(sign_extend(-(sum >> 27), 24));
}

void LoopModel::reset() {
  integrator_ = 0;
  tracking_ = false;
  drift_live_ = false;
  phase_held_ = false;
  held_phase_ = 0;
  ref_count_ = 0;
  ref_add_ = false;
  ref_issued_ = false;
  ref_re_ = 0;
  ref_im_ = 0;
  ref_mag_ = 0;
  sts_blocks_ = 0;
  sts_result_ = false;
  busy_ = 0;
  phase_step_ = 0;
  loop_sat_ = false;
  frame_sat_ = false;
  offset_clamped_prev_ = false;
  history_.assign(kOffsetCycles + kDriftCycles, Product{0, config_.recip});
  smooth1_step_ = false;
  smooth2_step_ = false;
  level_step_ = false;
  smooth_first_ = true;
  smooth_seed_ = false;
  level_valid_ = false;
  level_loaded_ = false;
  smooth1_ = 0;
  smooth2_ = 0;
  level_ = 0;
  was_receiving_ = false;
  drain_ = 0;
  fit_pending_.clear();
  fit_samples_.clear();
  fit_.clear();
  own_phase_ = 0;
  phase_history_.fill(0);
  cycle_ = 0;
  fit_count_ = 0;
  solving_ = false;
  solve_cycles_ = 0;
  copy_ = 0;
  copied_ = false;
  fit_loaded_ = false;
  fit_flag_ = false;
  fit_sat_ = false;
  fit_protocol_errors_ = 0;
  result_valid_ = false;
  offset_result_ = 0;
  freq_result_ = 0;
  updates_ = 0;
  last_set_ = 0;
  dropped_ = false;
  samples_.clear();
}

int32_t LoopModel::fine_freq() const { return int32_t(integrator_ >> 16); }

int32_t LoopModel::offset_at(int cycles_ago, bool* clamped) const {
  const Product& p = history_[history_.size() - size_t(cycles_ago)];
  return loop_clock_offset(p.integrator, p.recip, clamped);
}

int32_t LoopModel::clock_offset() const { return offset_at(kOffsetCycles, nullptr); }

int32_t LoopModel::drift() const {
  if (!drift_live_ || !config_.drift_track) return config_.drift;
  return loop_drift(offset_at(kOffsetCycles + kDriftCycles, nullptr));
}

uint32_t LoopModel::status() const {
  return uint32_t(result_valid_) | uint32_t(tracking_) << 1 | uint32_t(phase_held_) << 2 |
         uint32_t(frame_sat_) << 3 | uint32_t(last_set_) << 4 | uint32_t(sts_result_) << 7 |
         uint32_t(fit_flag_) << 8 | uint32_t(solving_) << 9 | uint32_t(updates_) << 16;
}

int LoopModel::fit_lag(int part) const {
  if (part == 1) return config_.spacing8 ? kStsLag8 : kStsLag4;
  return kFitLagBase + config_.sym_samples / 8;
}

void LoopModel::step(const LoopInputs& in) {
  const bool kill = in.restart || in.detect;
  const bool clear = in.restart || in.coarse_load;  // also the fit's clear
  const bool phase_held_before = phase_held_;
  const int32_t fine_out = fine_freq();
  const int32_t step_out = phase_step_;
  phase_history_[cycle_ % kPhaseHistory] = uint32_t(uint64_t(own_phase_) >> 8);

  // PHASE SAMPLE
  const bool take_pre = tracking_ && config_.enable && in.dec_valid && in.dec != 0;
  const bool sts_offer = tracking_ && config_.enable && config_.sts_enable && in.sts_active && in.sts_valid;
  const bool take_sts = sts_offer && phase_held_;
  const bool take_ref = ref_count_ == kRefBlocks && !ref_issued_;
  const bool take = (take_pre || take_sts || take_ref) && busy_ == 0 && !kill;
  dropped_ = (take_pre || take_sts) && busy_ != 0 && !kill;

  // SAMPLES IN FLIGHT
  bool update_due = false;
  bool capture = false;
  int capture_angle = 0;
  Sample done;
  for (Sample& s : samples_) {
    if (s.age == kCordicCycles && s.capture) {
      capture = true;
      capture_angle = s.angle;
    } else if (s.age == kCordicCycles) {
      s.error = s.sts ? wrap16(s.angle - held_phase_) : wrap16(s.angle + (s.negate ? 32768 : 0));
    } else if (s.age == kCordicCycles + 1) {
      int ki = config_.ki[size_t(s.set)];
      if (config_.gain_auto) ki = std::max(ki + loop_ki_offset(config_, s.set), 0);
      ki = std::min(ki + 2 * s.gear, 40);
      const int kp = std::min(config_.kp[size_t(s.set)] + s.gear, 24);
      s.int_step = loop_round_shift(int64_t(s.error) * (int64_t(1) << 24), ki);
      s.prop_step = int32_t(loop_round_shift(int64_t(s.error) * 256, kp));
    } else if (s.age == kCordicCycles + 2) {
      update_due = true;
      done = s;
    }
  }
  if (kill) {
    samples_.clear();
    capture = false;
    update_due = false;
  }

  // LEVEL LOAD
  // A restart or coarse load wins over the level load, which wins over an
  // update in the same cycle.
  // The fit load at the fit's done wins over both.
  const bool fit_done = solving_ && solve_cycles_ + 1 == LoopFitModel::kSolveDoneCycles && !clear;
  if (!clear && in.fit_done != fit_done) ++fit_protocol_errors_;
  const bool fit_load = fit_done && fit_.result_valid();
  const bool capture_load = capture && ref_coherent_;
  const bool end_load = fit_done && !fit_.result_valid() && !sts_result_;
  const bool level_load = !fit_load && level_valid_ && (capture_load || end_load) && !clear;
  const bool update = update_due && !in.coarse_load && !level_load && !fit_load;
  level_loaded_ = level_load;
  fit_loaded_ = fit_load;
  samples_.erase(std::remove_if(samples_.begin(), samples_.end(),
                                [](const Sample& s) { return s.age >= kCordicCycles + 2 || (s.capture && s.age >= kCordicCycles); }),
                 samples_.end());
  for (Sample& s : samples_) ++s.age;
  bool created = false;
  FitPending fit_created;
  if (take) {
    Sample s;
    s.age = 1;
    s.sts = !take_pre;
    s.negate = take_pre && in.dec < 0;
    s.capture = !take_pre && take_ref;
    const int sts_set = sts_blocks_ < config_.sts_step1   ? kFirstStsSet
                        : sts_blocks_ < config_.sts_step2 ? kFirstStsSet + 1
                                                          : kFirstStsSet + 2;
    s.set = take_pre ? (in.dec_sym < config_.step1 ? 0 : in.dec_sym < config_.step2 ? 1 : 2) : sts_set;
    if (s.set == kFirstStsSet + 1) s.gear = gear_log2(sts_blocks_) - gear_log2(config_.sts_step1);
    s.angle = take_pre   ? loop_cordic(in.soft_re, in.soft_im)
              : take_ref ? loop_cordic(int32_t(ref_re_ >> 3), int32_t(ref_im_ >> 3))
                         : loop_cordic(in.sts_re, in.sts_im);
    samples_.push_back(s);

    // FIT SAMPLE
    // Preamble symbols against the frozen estimate and STS phase samples,
    // each standing for the cycle its lag before
    const bool fit_pre = take_pre && in.frozen;
    const bool fit_sts = !take_pre && !take_ref;
    const int part = fit_pre ? 0 : 1;
    const int lag = fit_lag(part);
    if ((fit_pre || fit_sts) && fit_count_ >= lag && lag < kPhaseHistory) {
      created = true;
      FitPending& f = fit_created;
      f.age = 1;
      f.sts = s.sts;
      f.negate = s.negate;
      f.angle = s.angle;
      f.sample.part = part;
      f.sample.time = uint32_t(fit_count_ - lag);
      f.base = phase_history_[(cycle_ + kPhaseHistory - uint64_t(lag)) % kPhaseHistory];
      const int64_t x = ref_abs(fit_pre ? in.soft_re : in.sts_re);
      const int64_t y = ref_abs(fit_pre ? in.soft_im : in.sts_im);
      const int64_t scale = fit_pre ? std::max<int64_t>(in.amplitude, 0) : ref_mag_ >> 3;
      const int shift = std::max(gear_log2(int(std::min<int64_t>(scale, INT32_MAX))) - 4, 0);
      const int64_t level = std::min<int64_t>(ref_magnitude(x, y) >> shift, 63);
      f.sample.weight = uint32_t(level * level);
    }
  }
  busy_ = take ? kCordicCycles - 1 : std::max(busy_ - 1, 0);

  // FIT SAMPLES IN FLIGHT
  // A detection drops a fit sample up to a + 13, a restart or a coarse load
  // up to a + 15, where the fit's own clear drops it.
  bool offered = false;
  FitSample offer;
  for (FitPending& f : fit_pending_) {
    if (f.age == kCordicCycles)
      f.sample.error = f.sts ? wrap16(f.angle - held_phase_) : wrap16(f.angle + (f.negate ? 32768 : 0));
    if (f.age == kFitOfferAge) {
      offered = true;
      offer = f.sample;
      offer.phase = int64_t(int32_t(f.base + uint32_t(f.sample.error)));
    }
  }
  fit_pending_.erase(std::remove_if(fit_pending_.begin(), fit_pending_.end(),
                                    [&](const FitPending& f) {
                                      return f.age >= kFitOfferAge || (in.detect && f.age <= kCordicCycles) ||
                                             (clear && f.age < kFitOfferAge);
                                    }),
                     fit_pending_.end());
  for (FitPending& f : fit_pending_) ++f.age;
  if (created) fit_pending_.push_back(fit_created);

  // STS BLOCK COUNT
  if (kill) sts_blocks_ = 0;
  else if (take && !take_pre && !take_ref) sts_blocks_ = std::min(sts_blocks_ + 1, kBlockCountMax);

  // INTEGRATOR
  const int64_t sum = integrator_ + done.int_step;
  const bool int_sat = update && (sum > kIntMax || sum < kIntMin);
  bool clamped_now = false;
  const int32_t offset_now = offset_at(kOffsetCycles, &clamped_now);
  const int32_t freq_now = fine_freq();

  int64_t next = integrator_;
  if (in.restart) next = 0;
  else if (in.coarse_load) next = int64_t(sign_extend(in.coarse_freq, 24)) * 65536;
  else if (fit_load) next = fit_.result();
  else if (level_load) next = std::clamp(level_, kIntMin, kIntMax);
  else if (update) next = std::clamp(sum, kIntMin, kIntMax);

  phase_step_ = update ? done.prop_step : 0;
  if (in.restart || in.coarse_load) sts_result_ = false;
  else if (update && done.set >= kFirstStsSet) sts_result_ = true;
  const bool fit_sat = fit_sat_ || (fit_done && fit_.sat());
  loop_sat_ = int_sat || (clamped_now && !offset_clamped_prev_) || fit_sat;
  offset_clamped_prev_ = clamped_now;
  if (in.restart) frame_sat_ = false;
  else if (int_sat || clamped_now || fit_sat) frame_sat_ = true;

  // TRACKING STATE
  if (in.restart) {
    tracking_ = false;
    drift_live_ = false;
  } else if (in.coarse_load) {
    tracking_ = true;
    drift_live_ = true;
  } else if (in.detect) {
    tracking_ = false;
  }
  if (kill) phase_held_ = false;
  else if (capture) phase_held_ = ref_coherent_;
  if (capture) held_phase_ = capture_angle;

  // STS REFERENCE SUM
  ref_coherent_ = ref_length_ >= ref_limit_;
  ref_length_ = ref_magnitude(sum_abs_re_, sum_abs_im_) << 8;
  ref_limit_ = ref_mag_ * config_.sts_coherence;
  sum_abs_re_ = ref_abs(ref_re_);
  sum_abs_im_ = ref_abs(ref_im_);
  const bool add = ref_add_;
  const bool held_before = phase_held_before;
  if (kill) {
    ref_add_ = false;
    ref_count_ = 0;
    ref_issued_ = false;
    ref_re_ = 0;
    ref_im_ = 0;
    ref_mag_ = 0;
  } else {
    // A block in the cycle after the eighth is not a ninth.
    ref_add_ = sts_offer && !held_before && ref_count_ + int(add) < kRefBlocks;
    if (add) {
      ++ref_count_;
      ref_re_ += block_re_;
      ref_im_ += block_im_;
      ref_mag_ += ref_magnitude(block_abs_re_, block_abs_im_);
    }
    if (take && !take_pre && take_ref) ref_issued_ = true;
  }
  if (sts_offer) {
    block_re_ = in.sts_re;
    block_im_ = in.sts_im;
    block_abs_re_ = ref_abs(block_re_);
    block_abs_im_ = ref_abs(block_im_);
  }

  // INTEGRATOR SMOOTHING
  const int64_t smooth1 = smooth1_;
  const int64_t smooth2 = smooth2_;
  if (level_step_) level_ = 2 * smooth1 - smooth2;
  if (smooth2_step_) smooth2_ = smooth_seed_ ? smooth1 : smooth2 + ((smooth1 - smooth2) >> kSmoothShift);
  if (smooth1_step_) smooth1_ = smooth_first_ ? integrator_ : smooth1 + ((integrator_ - smooth1) >> kSmoothShift);
  if (in.restart || in.coarse_load) {
    smooth1_step_ = false;
    smooth2_step_ = false;
    level_step_ = false;
    smooth_first_ = true;
    smooth_seed_ = false;
    level_valid_ = false;
  } else {
    if (level_step_) level_valid_ = true;
    level_step_ = smooth2_step_;
    smooth_seed_ = smooth1_step_ && smooth_first_;
    smooth2_step_ = smooth1_step_;
    if (smooth1_step_) smooth_first_ = false;
    smooth1_step_ = update && done.set == 2;
  }

  // FRAME FIT
  // Offers of this cycle are in a solve of this cycle, and the fit takes
  // none while it solves.
  fit_sat_ = false;
  fit_offered_ = offered;
  fit_offer_ = offer;
  if (offered && !clear && !solving_) {
    if (fit_.add(offer)) fit_samples_.push_back(offer);
    fit_sat_ = fit_.full_drop();
  }
  const bool solve = drain_ == 1 && !clear;
  if (solving_ && ++solve_cycles_ > LoopFitModel::kSolveCyclesMax && solve_cycles_ == LoopFitModel::kSolveCyclesMax + 1)
    ++fit_protocol_errors_;
  if (fit_done) solving_ = false;
  if (solve) {
    fit_.solve();
    solving_ = true;
    solve_cycles_ = 0;
  }
  if (clear) {
    fit_.clear();
    fit_samples_.clear();
    solving_ = false;
    fit_flag_ = false;
  } else if (fit_load) {
    fit_flag_ = true;
  }

  // FRAME RESULT
  const bool receiving = in.state == kRxSfd || in.state == kRxSts;
  copied_ = !in.restart && copy_ == 1;
  if (copied_) {
    result_valid_ = true;
    offset_result_ = offset_now;
    freq_result_ = freq_now;
  }
  if (in.restart) {
    drain_ = 0;
    copy_ = 0;
  } else {
    if (was_receiving_ && !receiving) drain_ = kSolveDelay;
    else if (drain_ > 0) --drain_;
    if (fit_done) copy_ = kCopyDelay;
    else if (copy_ > 0) --copy_;
  }
  was_receiving_ = receiving;

  // OWN PHASE
  own_phase_ = clear ? 0 : sign_extend(own_phase_ + 4 * int64_t(fine_out) + step_out, 40);
  fit_count_ = clear ? 0 : std::min(fit_count_ + 1, kFitTimeMax);
  ++cycle_;

  if (in.detect || in.restart) {
    updates_ = 0;
    last_set_ = 0;
  } else if (update) {
    updates_ = std::min(updates_ + 1, 0xFFFF);
    last_set_ = done.set;
  }

  // The clock offset follows the integrator by kOffsetCycles and the drift
  // word by another kDriftCycles.
  history_.push_back(Product{integrator_, config_.recip});
  history_.pop_front();
  integrator_ = next;
}

}  // namespace eu
