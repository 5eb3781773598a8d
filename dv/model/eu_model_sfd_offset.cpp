#include "eu_model_sfd_offset.h"

#include <algorithm>
#include <cstdlib>

namespace eu {

SfdOffsetModel::SfdOffsetModel(const SfdOffsetConfig& config) : config_(config) {
  const int n = config_.sym_samples;
  span_ = std::min(OFFSETS, n / 4);
  ref_addr_ = ((n - D0 - (2 << config_.delta_log2)) % 1024 + 1024) % 1024;

  // DIFFERENTIAL PATTERN
  const int length = std::clamp(int(config_.pattern.size()), 4, 64);
  std::vector<int> p(size_t(length), 0);
  for (int m = 0; m < length && m < int(config_.pattern.size()); ++m) p[size_t(m)] = config_.pattern[size_t(m)];
  for (int a = 0; a < HISTORY && a < length; ++a) {
    const int m = length - 1 - a;
    const int now = p[size_t(m)];
    const int before = m > 0 ? p[size_t(m - 1)] : 1;
    pattern_[size_t(a)].valid = now != 0 && before != 0;
    pattern_[size_t(a)].negative = now * before < 0;
    nonzero_ += pattern_[size_t(a)].valid;
  }
  bar_places_ = std::min(length - 1, HISTORY);
  threshold_ = nonzero_ < MIN_POSITIONS ? 0 : (config_.fraction * nonzero_ + 255) / 256;

  const int64_t magnitude = config_.noise >> 4;
  level_ = 2 * magnitude * magnitude;
  edge_level_ = EDGE_LEVEL * int(magnitude);
}

void SfdOffsetModel::step(uint64_t cycle, const SfdOffsetTimebase& timebase,
                          const std::array<std::array<int, 2>, 2>& y) {
  const int n = config_.sym_samples;
  bool close = false;
  int captured_parity = -1;
  for (int c = 0; c < 2; ++c) {
    // A chip takes the address of its even lane, or else of its other lane,
    // which at pair phase 1 is lane 1 for chip 1 and lane 3 of the cycle
    // before for chip 0.
    const size_t even = size_t(2 * c);
    bool other_valid = timebase.lane_valid[even + 1];
    int other_addr = timebase.addr[even + 1];
    if (timebase.pair_phase && c == 0) {
      other_valid = lane3_valid_;
      other_addr = lane3_addr_;
    } else if (timebase.pair_phase) {
      other_valid = timebase.lane_valid[1];
      other_addr = timebase.addr[1];
    }
    if (!timebase.lane_valid[even] && !other_valid) continue;
    const int address = timebase.lane_valid[even] ? timebase.addr[even] : other_addr;
    const int u = ((address - ref_addr_) % n + n) % n >> 1;
    const bool repeat = last_known_ && u == last_u_;
    last_known_ = true;
    last_u_ = u;
    if (!timebase.preamble || repeat) continue;

    if (u >= span_) {
      if (open_) {
        open_ = false;
        close = true;
      }
      continue;
    }
    if (!open_) window_sym_ = timebase.sym_count;
    open_ = u != span_ - 1;
    close = close || u == span_ - 1;

    // The second chip of a cycle in the bank of the first is dropped.
    const bool clash = captured_parity == (u & 1);
    captured_parity = u & 1;
    if (clash) continue;

    // DIFFERENTIAL VALUE AND HISTORY
    const size_t j = size_t(u);
    const int gap = (window_sym_ - stamp_[j]) & (STAMPS - 1);
    const int64_t d = int64_t(y[size_t(c)][0]) * last_y_[j][0] + int64_t(y[size_t(c)][1]) * last_y_[j][1];
    const int rail_y = std::abs(y[size_t(c)][0]) + std::abs(y[size_t(c)][1]);
    const int rail_z = seen_[j] ? std::abs(last_y_[j][0]) + std::abs(last_y_[j][1]) : 0;
    const int strength = rail_y + rail_z;
    const bool balanced = BALANCE * rail_y >= rail_z && BALANCE * rail_z >= rail_y;
    const bool adjacent = seen_[j] && gap == 1;
    const int height = std::max(rail_y, rail_z);
    if (adjacent && !balanced && height >= edge_level_) edge_ = std::max(edge_, height);
    std::array<Entry, HISTORY> moved{};
    if (seen_[j] && gap != 0 && gap < HISTORY)
      for (int a = gap; a < HISTORY; ++a) moved[size_t(a)] = history_[j][size_t(a - gap)];
    moved[0].valid = adjacent && std::llabs(d) > level_ && balanced;
    moved[0].negative = d < 0;
    history_[j] = moved;
    last_y_[j] = y[size_t(c)];
    stamp_[j] = window_sym_ & (STAMPS - 1);
    seen_[j] = true;

    // SCORE
    int score = 0;
    for (int a = 0; a < HISTORY; ++a)
      if (pattern_[size_t(a)].valid)
        score += moved[size_t(a)].valid && moved[size_t(a)].negative == pattern_[size_t(a)].negative ? 1 : -1;
    // A tie of scores goes to the stronger offset, because the precursors of
    // a strong path score as fully as the path itself.
    if (threshold_ > 0 && score >= threshold_ &&
        (!found_ || score > top_ || (score == top_ && strength > top_strength_))) {
      found_ = true;
      top_ = score;
      top_strength_ = strength;
      top_offset_ = u;
    }
  }
  lane3_valid_ = timebase.lane_valid[3];
  lane3_addr_ = timebase.addr[3];

  if (close) {
    // EDGES OF THE LAST WINDOWS
    bool barred = false;
    for (int a = 0; a < bar_places_; ++a) {
      int height = 0;
      if (a == 0) height = edge_;
      for (size_t b = 0; a > 0 && b < edge_before_.size(); ++b)
        if (((window_sym_ - edge_sym_[b]) & SYM_MASK) == a) height = std::max(height, edge_before_[b]);
      barred = barred || (pattern_[size_t(a)].valid && 2 * height >= top_strength_);
    }
    if (found_ && barred) ++barred_;
    if (found_ && !barred && config_.enable) hits_.push_back({cycle + HIT_LATENCY, window_sym_, top_offset_, top_});
    found_ = false;
    for (size_t b = edge_before_.size() - 1; b > 0; --b) {
      edge_before_[b] = edge_before_[b - 1];
      edge_sym_[b] = edge_sym_[b - 1];
    }
    edge_before_[0] = edge_;
    edge_sym_[0] = window_sym_;
    edge_ = 0;
  }
}

}  // namespace eu
