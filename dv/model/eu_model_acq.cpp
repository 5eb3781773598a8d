#include "eu_model_acq.h"

#include <algorithm>

namespace eu {

namespace {

constexpr int64_t SOFT_MAX = (int64_t(1) << 23) - 1;
constexpr int64_t SOFT_MIN = -(int64_t(1) << 23);
constexpr int64_t EARLY_SUM_MAX = (int64_t(1) << 24) - 1;
constexpr int64_t FLOOR_MAX = (int64_t(1) << 28) - 1;
constexpr int NOISE_MAX = (1 << 15) - 1;
constexpr int CORR_MAX = 896;
constexpr int CORDIC_ANGLES[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                   41,   20,   10,   5,    3,    1,   1,   0};

int64_t saturate(int64_t value, int64_t low, int64_t high) { return std::clamp(value, low, high); }

int64_t wrap_signed(int64_t value, int bits) {
  const int64_t modulus = int64_t(1) << bits;
  int64_t wrapped = value & (modulus - 1);
  if (wrapped >= modulus / 2) wrapped -= modulus;
  return wrapped;
}

int floor_log2(uint64_t value) {
  int result = -1;
  while (value) {
    value >>= 1;
    ++result;
  }
  return result;
}

}  // namespace

AcqModel::AcqModel(const AcqConfig& config) : config_(config) {
  const int chips = symbol_chips();
  ra_ = std::min(config_.rake_after, delta() + 5);
  rb_ = std::min(config_.rake_before, chips - ra_ - 14);
  early_span_ = std::max(0, std::min(64, chips - std::max(config_.fp_guard, 1)));
  pairs_ = std::min(std::max(config_.cfo_pairs, 1), std::max(1, config_.pre_syms - 14));
  for (int m = 0; m < config_.code_len; ++m) code_sum_ += config_.code[size_t(m)];
  reset();
}

void AcqModel::reset() {
  state_ = State::Idle;
  search_prev_ = false;
  drain_left_ = 0;
  settled_ = true;
  cycles_since_reset_ = 0;
  history_.clear();
  phase_ = 0;
  last_phase_ = 0;
  detect_cycle_now_ = false;
  lane3_i_ = lane3_q_ = 0;
  lane3_addressed_ = false;
  pair_sums_.clear();
  window_sum_.fill(0);
  common_i_ = common_q_ = 0;
  frozen_ = false;
  pending_detect_ = false;
  coarse_pending_ = false;
  early_pending_ = false;
  lost_pending_ = false;
  f_base_ = 0;
  noise_ = 0;
  run_ = 0;
  kappa_ = 0;
  window_kappa_ = 0;
  ran_ = false;
  pair_first_ = 0;
  mu_ = 0;
  shift_ = config_.chip_shift;
  shift_changes_.clear();
  events_.clear();
}

int AcqModel::recip(int code_len) const { return ((1 << 20) + code_len) / (2 * code_len); }

int AcqModel::magnitude(int yi, int yq) {
  const int a = std::abs(yi);
  const int b = std::abs(yq);
  return std::max(a, b) + (std::min(a, b) >> 1);
}

int AcqModel::cordic_angle(int64_t big_x, int64_t big_y) {
  int64_t x = big_x;
  int64_t y = big_y;
  int64_t z = 0;
  if (big_x < 0 && big_y >= 0) {
    x = big_y;
    y = -big_x;
    z = 16384;
  } else if (big_x < 0 && big_y < 0) {
    x = -big_y;
    y = big_x;
    z = -16384;
  }
  x = wrap_signed(x, 30);
  y = wrap_signed(y, 30);
  for (int i = 0; i < 16; ++i) {
    const int64_t old_x = x;
    const int64_t old_y = y;
    if (old_y >= 0) {
      x = old_x + (old_y >> i);
      y = old_y - (old_x >> i);
      z += CORDIC_ANGLES[i];
    } else {
      x = old_x - (old_y >> i);
      y = old_y + (old_x >> i);
      z -= CORDIC_ANGLES[i];
    }
    x = wrap_signed(x, 30);
    y = wrap_signed(y, 30);
    z = wrap_signed(z, 16);
  }
  return int(z);
}

int AcqModel::requantize(int sum, int shift) const {
  const int rounding = shift > 0 ? 1 << (shift - 1) : 0;
  return std::clamp((sum + rounding) >> shift, -7, 7);
}

int AcqModel::choose_kappa(const std::array<int, 3>& counts) const {
  const int limit = n_samples() / 256 + 1;
  for (int level = 0; level < 3; ++level)
    if (counts[size_t(level)] <= limit) return level;
  return 3;
}

void AcqModel::start_search() {
  state_ = State::Search;
  pc_ = 0;
  noise_ = 0;
  noise_updates_ = 0;
  window_peak_ = -1;
  window_pos_ = 0;
  run_ = 0;
  run_pos_ = 0;
  over_.fill(0);
  window_kappa_ = 0;
  ran_ = false;
  pending_detect_ = false;
}

bool AcqModel::begin(uint64_t cycle, bool search, bool frame_idle, int* origin_addr) {
  cycle_ = cycle;
  detect_cycle_now_ = false;
  emit_lost(cycle);

  // SEARCH EDGES
  // A search that rises while tracked work drains is taken once the drain is
  // over.
  const bool was_track = state_ == State::Track;
  const bool search_on = search && (state_ != State::Idle || settled_);
  const bool rise = search_on && !search_prev_;
  search_prev_ = search_on;
  if (rise) {
    start_search();
    pair_sums_.clear();
    window_sum_.fill(0);
    coarse_pending_ = false;
    lost_pending_ = false;
    // A rise cancels every window shift due after the next cycle.
    while (!shift_changes_.empty() && shift_changes_.back().first >= cycle + 2) shift_changes_.pop_back();
    shift_changes_.emplace_back(cycle + 2, config_.chip_shift);
  } else if (!search_on && state_ == State::Search) {
    state_ = State::Idle;
    pending_detect_ = false;
  }

  // FRAME END
  // Tracking stops in the first cycle in which the frame timer shows
  // RX_IDLE, and so does every coarse load not yet in the output register.
  if (state_ == State::Track && frame_idle) {
    state_ = State::Idle;
    if (coarse_pending_ && coarse_cycle_ != cycle) coarse_pending_ = false;
  }

  // DRAIN
  // The unit's state is track in the cycle of a detection as well.
  const bool track_state = was_track || (pending_detect_ && cycle == detect_cycle_);
  settled_ = !track_state && drain_left_ == 0;
  drain_left_ = track_state ? DRAIN_CYCLES : std::max(drain_left_ - 1, 0);

  // COARSE LOAD
  if (coarse_pending_ && cycle == coarse_cycle_) {
    coarse_pending_ = false;
    const int32_t word = int32_t(wrap_signed(int64_t(f_base_) + coarse_f_, 24));
    f_base_ = word;
    AcqEvent event{AcqEventKind::Coarse};
    event.cycle = cycle;
    event.freq = word;
    event.theta = coarse_theta_;
    events_.push_back(event);
  } else if (frame_idle) {
    f_base_ = 0;
  }

  // DETECTION
  if (!pending_detect_ || cycle != detect_cycle_) return false;
  pending_detect_ = false;
  state_ = State::Track;
  detect_cycle_now_ = true;
  const int n = n_samples();
  int origin = (4 * pc_ - 2 * detect_pos_ - 2 * delta() - D0) % n;
  if (origin < 0) origin += n;
  *origin_addr = origin;
  detect_counts_ = detect_over_;
  kappa_ = choose_kappa(detect_over_);
  mu_ = kappa_ > 0 ? (detect_noise_ + (1 << (kappa_ - 1))) >> kappa_ : detect_noise_;
  const int tracked = search_shift(kappa_);
  pair_first_ =
      kappa_ == 0 && tracked == search_shift(detect_window_kappa_) && tracked == search_shift(detect_next_kappa_)
          ? 0
          : 2;
  shift_changes_.emplace_back(cycle + 2, search_shift(kappa_));

  rake_ = Rake::Disarmed;
  window_ = 0;
  sum_re_ = sum_im_ = 0;
  frozen_ = false;
  const size_t offsets = size_t(ra_ + rb_ + 1);
  y_i_.assign(offsets, 0);
  y_q_.assign(offsets, 0);
  h_i_.assign(offsets, 0);
  h_q_.assign(offsets, 0);
  updates_ = 0;
  cfo_x_ = cfo_y_ = 0;
  c_prev_i_ = c_prev_q_ = 0;
  near_i_.fill(0);
  near_q_.fill(0);
  cfo_window_ = -1;
  coarse_pending_ = false;
  g0_ = 0;
  ge_.assign(size_t(early_span_ + 1), 0);
  early_ge_.assign(size_t(early_span_ + 1), 0);
  floor_b_ = 0;
  early_pending_ = false;
  g_minus_ = g_plus_ = g_sum_ = 0;
  lost_pending_ = false;

  AcqEvent event{AcqEventKind::Detect};
  event.cycle = cycle;
  event.origin_addr = origin;
  event.position = detect_pos_;
  events_.push_back(event);
  return true;
}

void AcqModel::end(const AcqStream& stream, const AcqTimebase& timebase) {
  bool closed = false;

  // CHIPS
  // A cycle with stream.valid low still moves the delay line and the pair
  // count, with zero samples.
  std::array<int, 2> yi{};
  std::array<int, 2> yq{};
  std::array<int, 2> mags{};
  ++cycles_since_reset_;
  while (!shift_changes_.empty() && shift_changes_.front().first <= cycle_) {
    shift_ = shift_changes_.front().second;
    shift_changes_.pop_front();
  }
  std::array<int, 4> lane_i{};
  std::array<int, 4> lane_q{};
  for (int lane = 0; lane < 4; ++lane)
    if (stream.valid && stream.lane_valid[lane]) {
      lane_i[size_t(lane)] = stream.i[lane];
      lane_q[size_t(lane)] = stream.q[lane];
    }

  // At pair phase 1 chip 0 takes lane 3 of the cycle before as it was
  // counted there.
  std::array<int, 4> rails{};  // chip 0 I and Q, chip 1 I and Q
  if (phase_ == 0)
    rails = {lane_i[0] + lane_i[1], lane_q[0] + lane_q[1], lane_i[2] + lane_i[3], lane_q[2] + lane_q[3]};
  else
    rails = {lane3_i_ + lane_i[0], lane3_q_ + lane_q[0], lane_i[1] + lane_i[2], lane_q[1] + lane_q[2]};
  std::array<int, 2> pair_sum{};
  for (int c = 0; c < 2; ++c) {
    const Chip chip{requantize(rails[size_t(2 * c)], shift_), requantize(rails[size_t(2 * c + 1)], shift_)};
    history_.push_back(chip);
    pair_sum[0] += chip.i;
    pair_sum[1] += chip.q;
  }
  const int excess = shift_ - config_.chip_shift;  // of this cycle's own chips
  const bool tracked = state_ == State::Track;

  // CORRELATOR
  const int length = config_.code_len;
  const int spacing = delta();
  for (int c = 0; c < 2; ++c) {
    const int64_t x = int64_t(history_.size()) - 2 + c;
    if (cycles_since_reset_ > FILL_CYCLES) {
      for (int m = 0; m < length; ++m) {
        const int64_t index = x - int64_t(length - 1 - m) * spacing;
        if (index < 0 || config_.code[m] == 0) continue;
        yi[c] += config_.code[m] * history_[size_t(index)].i;
        yq[c] += config_.code[m] * history_[size_t(index)].q;
      }
    }
  }

  // COMMON OUTPUT
  common_output(pair_sum, tracked);
  for (int c = 0; c < 2; ++c) {
    if (tracked) {
      yi[c] = std::clamp(yi[c] - common_i_, -CORR_MAX, CORR_MAX);
      yq[c] = std::clamp(yq[c] - common_q_, -CORR_MAX, CORR_MAX);
    }
    mags[c] = magnitude(yi[c], yq[c]);
  }

  if (state_ == State::Search) search_cycle(mags, rails, excess);

  if (tracked) {
    const int before = window_;

    // A chip takes the address of its even stream lane, or else of its other
    // lane, which is lane 3 of the cycle before for chip 0 at phase 1.
    for (int c = 0; c < 2; ++c) {
      const int even = 2 * c;
      int address = -1;
      if (timebase.lane_valid[size_t(even)]) address = timebase.addr[size_t(even)];
      else if (phase_ == 0 && timebase.lane_valid[size_t(even + 1)]) address = timebase.addr[size_t(even + 1)];
      else if (phase_ == 1 && c == 1 && timebase.lane_valid[1]) address = timebase.addr[1];
      else if (phase_ == 1 && c == 0 && lane3_addressed_) address = lane3_addr_;
      if (address >= 0) track_chip(c, address, yi[c], yq[c], mags[c], timebase.sym_count);
    }
    closed = window_ != before;

    // The pair takes the near outputs of both chips of the closing cycle.
    if (cfo_window_ >= 0) pair_window(cfo_window_);
    cfo_window_ = -1;
  }

  pc_ = (pc_ + 1) % (n_samples() / 4);

  // PAIR PHASE
  // The skip of lane 0 in the detection cycle is no slip, because the
  // timebase ignores it.
  int slips = 0;
  for (int lane = 0; lane < 4; ++lane) {
    const bool counted = stream.valid && stream.lane_valid[lane];
    if (!counted || (stream.skip[lane] && !(lane == 0 && detect_cycle_now_))) ++slips;
  }
  last_phase_ = phase_;
  phase_ = tracked ? phase_ ^ (slips & 1) : 0;
  lane3_i_ = lane_i[3];
  lane3_q_ = lane_q[3];
  lane3_addressed_ = timebase.lane_valid[3];
  lane3_addr_ = timebase.addr[3];
  detect_cycle_now_ = false;

  // EARLY FIRST PATH
  // Group g of four offsets takes its sums after stream cycle S + 2 + g.
  const int group = int(int64_t(cycle_) - int64_t(early_close_cycle_)) - EARLY_SUM_DELAY;
  const int groups = (std::max(early_span_, 1) + 3) / 4;
  if (early_pending_ && group >= 0 && group < groups) {
    for (int e = 4 * group + 1; e <= std::min(4 * group + 4, early_span_); ++e)
      early_ge_[size_t(e)] = ge_[size_t(e)];
  }
  if (early_pending_ && group == groups - 1) {
    early_pending_ = false;
    const int64_t threshold = early_b_ + ((16 * early_g0_ - early_b_) >> 2);
    int estimate = 0;
    for (int e = early_span_; e >= 1; --e)
      if (16 * early_ge_[size_t(e)] >= threshold) {
        estimate = e;
        break;
      }
    AcqEvent event{AcqEventKind::Early};
    event.cycle = early_close_cycle_ + early_latency();
    event.chips = estimate;
    event.window = window_ - 1;
    events_.push_back(event);
  }
  if (closed) {
    check_lock();
    early_pending_ = true;
    early_close_cycle_ = cycle_;
    early_g0_ = g0_;
    early_b_ = floor_b_;
  }
}

// The window sum restarts at every rise and after reset, and only the
// outputs of tracked cycles take the common output off.
void AcqModel::common_output(const std::array<int, 2>& pair_sum, bool tracked) {
  const size_t cycles = size_t(symbol_chips() / 2);
  pair_sums_.push_back(pair_sum);
  window_sum_[0] += pair_sum[0];
  window_sum_[1] += pair_sum[1];
  if (pair_sums_.size() > cycles) {
    window_sum_[0] -= pair_sums_.front()[0];
    window_sum_[1] -= pair_sums_.front()[1];
    pair_sums_.pop_front();
  }
  common_i_ = common_q_ = 0;
  if (!tracked) return;
  const int64_t coefficient = int64_t(code_sum_) * recip(config_.code_len);
  const int shift = 19 + config_.delta_log2;
  auto toward_zero = [&](int64_t product) {
    return int(product >= 0 ? product >> shift : (product + (int64_t(1) << shift) - 1) >> shift);
  };
  common_i_ = toward_zero(coefficient * window_sum_[0]);
  common_q_ = toward_zero(coefficient * window_sum_[1]);
}

int AcqModel::search_shift(int kappa) const { return std::min(7, config_.chip_shift + kappa); }

void AcqModel::search_cycle(const std::array<int, 2>& mags, const std::array<int, 4>& rails, int excess) {
  const int chips = symbol_chips();
  if (pc_ == 0) over_.fill(0);

  // RAILS OVER AT EACH LEVEL
  for (int level = 0; level < 3; ++level) {
    const int shift = std::min(7, config_.chip_shift + level);
    const int rounding = shift > 0 ? 1 << (shift - 1) : 0;
    for (int sum : rails) {
      const int step = (sum + rounding) >> shift;
      if (step > 7 || step < -7) ++over_[size_t(level)];
    }
  }

  // Magnitudes count in units of the search shift.
  const std::array<int, 2> scaled{mags[0] << excess, mags[1] << excess};
  for (int c = 0; c < 2; ++c)
    if (scaled[c] > window_peak_) {
      window_peak_ = scaled[c];
      window_pos_ = 2 * pc_ + c;
    }

  // NOISE ESTIMATE
  // Only primed cycles update it, so the zero outputs of the unfilled delay
  // line never pull it down.
  if (cycles_since_reset_ > FILL_CYCLES) {
    const int g = std::min<int>(8, floor_log2(noise_updates_ + 1));
    const int rounding = g > 0 ? 1 << (g - 1) : 0;
    noise_ = std::min(NOISE_MAX, noise_ + ((8 * (scaled[0] + scaled[1]) - noise_ + rounding) >> g));
    ++noise_updates_;
  }

  if (2 * pc_ + 1 != chips - 1) return;

  // WINDOW TEST AND CONFIRMATION
  const bool tested = noise_updates_ >= uint64_t(n_samples() / 4);
  const bool pass = tested && int64_t(256) * window_peak_ > int64_t(config_.thresh_mult) * noise_;
  const bool running = run_ > 0;  // as the last window left it
  const bool ran = ran_;          // as the window before left it
  ran_ = running;
  if (!pass) {
    run_ = 0;
  } else {
    const int difference = ((window_pos_ - run_pos_) % chips + chips) % chips;
    if (run_ > 0 && (difference == 0 || difference == 1 || difference == chips - 1)) ++run_;
    else run_ = 1;
    run_pos_ = window_pos_;
  }
  const bool detecting = pass && run_ >= std::max(config_.confirm_syms, 1) && !pending_detect_;
  if (detecting) {
    pending_detect_ = true;
    detect_cycle_ = cycle_ + DETECT_LATENCY;
    detect_pos_ = window_pos_;
    detect_noise_ = noise_;
    detect_over_ = over_;
    detect_window_kappa_ = window_kappa_;
  }
  window_peak_ = -1;

  // SHIFT OF THE NEXT WINDOW
  // It rises only within a run and falls only when neither of the two
  // windows tested before passed.
  const int chosen = choose_kappa(over_);
  if (running) window_kappa_ = std::max(window_kappa_, chosen);
  else if (!ran) window_kappa_ = 0;
  if (detecting) detect_next_kappa_ = window_kappa_;
  shift_changes_.emplace_back(cycle_ + WINDOW_SHIFT_DELAY, search_shift(window_kappa_));
}

void AcqModel::track_chip(int, int address, int yi, int yq, int mag, int sym_count) {
  const int n = n_samples();
  const int chips = symbol_chips();
  const int d = ((address - a_ref()) % n + n) % n;
  const int u = d >> 1;
  const int j = u <= ra_ ? u : u - chips;

  // outputs near the reference path
  const int near = u == chips - 1 ? 0 : u <= 1 ? u + 1 : -1;
  if (near >= 0) {
    near_i_[size_t(near)] = yi;
    near_q_[size_t(near)] = yq;
  }

  // early sums
  if (u == 0) g0_ = saturate(g0_ + mag, 0, EARLY_SUM_MAX);
  if (u == 1) g_plus_ = saturate(g_plus_ + mag, 0, EARLY_SUM_MAX);
  if (u == chips - 1) g_minus_ = saturate(g_minus_ + mag, 0, EARLY_SUM_MAX);
  if (early_span_ > 0 && u >= chips - early_span_) {
    const int e = chips - u;
    ge_[size_t(e)] = saturate(ge_[size_t(e)] + mag, 0, EARLY_SUM_MAX);
    g_sum_ = saturate(g_sum_ + mag, 0, EARLY_SUM_MAX);
  }

  // RAKE
  const bool in_span = j >= -rb_ && j <= ra_;
  auto capture = [&]() {
    const size_t k = size_t(j + rb_);
    const int64_t hi = h_i_[k] >> 4;  // integer part of the weight
    const int64_t hq = h_q_[k] >> 4;
    sum_re_ += int64_t(yi) * hi + int64_t(yq) * hq;
    sum_im_ += int64_t(yq) * hi - int64_t(yi) * hq;
    y_i_[k] = yi;
    y_q_[k] = yq;
  };
  switch (rake_) {
    case Rake::Disarmed:
      if (!in_span) rake_ = Rake::Armed;
      break;
    case Rake::Armed:
      if (!in_span) break;
      rake_ = Rake::Open;
      capture();
      if (j == ra_) {
        close_window(sym_count);
        rake_ = Rake::Disarmed;
      }
      break;
    case Rake::Open:
      if (in_span) {
        capture();
        if (j == ra_) {
          close_window(sym_count);
          rake_ = Rake::Disarmed;
        }
      } else {
        close_window(sym_count);
      }
      break;
  }
}

void AcqModel::close_window(int sym_count) {
  rake_ = Rake::Armed;
  const int w = window_;
  const int32_t re = int32_t(saturate(sum_re_, SOFT_MIN, SOFT_MAX));
  const int32_t im = int32_t(saturate(sum_im_, SOFT_MIN, SOFT_MAX));
  sum_re_ = sum_im_ = 0;

  // The amplitude takes every weight of the span, captured or not.
  int64_t power = 0;
  for (size_t k = 0; k < h_i_.size(); ++k) {
    const int64_t weight_i = h_i_[k] >> 4;
    const int64_t weight_q = h_q_[k] >> 4;
    power += weight_i * weight_i + weight_q * weight_q;
  }
  const int32_t amplitude = int32_t(saturate(power, SOFT_MIN, SOFT_MAX));

  AcqEvent soft{AcqEventKind::Soft};
  soft.cycle = cycle_ + SOFT_LATENCY;
  soft.window = w;
  soft.sym = sym_count;
  soft.re = re;
  soft.im = im;
  soft.amplitude = amplitude;
  events_.push_back(soft);

  cfo_window_ = w;

  // CHANNEL ESTIMATE UPDATE
  const bool frozen = config_.estimate_freeze && sym_count > config_.settle_syms && updates_ >= 4;
  if (w >= pair_first() + pairs_ + 5 && frozen) frozen_ = true;
  if (w >= pair_first() + pairs_ + 5 && !frozen) {
    int decision = 1;
    if (updates_ > 0) {
      const int32_t z = amplitude >> 2;
      decision = re > z ? 1 : re < -z ? -1 : 0;
    }
    if (decision != 0) {
      const int shift = std::min(4, updates_);
      for (size_t k = 0; k < h_i_.size(); ++k) {
        h_i_[k] = int(wrap_signed(h_i_[k] + ((16 * decision * y_i_[k] - h_i_[k]) >> shift), 16));
        h_q_[k] = int(wrap_signed(h_q_[k] + ((16 * decision * y_q_[k] - h_q_[k]) >> shift), 16));
      }
      updates_ = std::min(updates_ + 1, 15);
    }
  }

  floor_b_ = saturate(floor_b_ + mu_, 0, FLOOR_MAX);
  ++window_;
}

// LOCK CHECK
// The sums stand after the closing chip's stream cycle, both chips included.
void AcqModel::check_lock() {
  if (early_span_ < LOCK_SPAN_MIN || window_ != LOCK_WINDOWS) return;
  if (LOCK_NEAR_WEIGHT * early_span_ * near_sum() > LOCK_EARLY_WEIGHT * g_sum_) return;
  lost_pending_ = true;
  lost_cycle_ = cycle_ + LOST_LATENCY;
}

// The pulse needs the unit in track in its own cycle, that is with no rise
// and no frame end in the cycle before.
void AcqModel::emit_lost(uint64_t cycle) {
  if (!lost_pending_ || cycle != lost_cycle_) return;
  lost_pending_ = false;
  if (state_ != State::Track) return;
  AcqEvent event{AcqEventKind::Lost};
  event.cycle = cycle;
  event.window = LOCK_WINDOWS - 1;
  events_.push_back(event);
}

void AcqModel::pair_window(int w) {
  const int c_i = near_i_[0] + near_i_[1] + near_i_[2];
  const int c_q = near_q_[0] + near_q_[1] + near_q_[2];
  if (w >= pair_first() + 1 && w <= pair_first() + pairs_) {
    cfo_x_ += int64_t(c_i) * c_prev_i_ + int64_t(c_q) * c_prev_q_;
    cfo_y_ += int64_t(c_q) * c_prev_i_ - int64_t(c_i) * c_prev_q_;
  }
  c_prev_i_ = c_i;
  c_prev_q_ = c_q;
  if (w == pair_first() + pairs_) {
    const int theta = cordic_angle(cfo_x_, cfo_y_);
    const int shift = 12 + config_.delta_log2;
    const int64_t f = (int64_t(theta) * recip(config_.code_len) + (int64_t(1) << (shift - 1))) >> shift;
    coarse_theta_ = theta;
    coarse_f_ = int(wrap_signed(f, 24));
    coarse_pending_ = true;
    coarse_cycle_ = cycle_ + COARSE_LATENCY;
  }
}

}  // namespace eu
