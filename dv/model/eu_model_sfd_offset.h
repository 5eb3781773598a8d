#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace eu {

struct SfdOffsetConfig {
  int sym_samples = 124;  // N
  int delta_log2 = 1;
  std::vector<int> pattern;  // p_0 to p_{S-1}, each -1, 0 or +1
  bool enable = true;
  int fraction = 0x80;  // u0.8
  int noise = 0;        // acquisition noise estimate, u11.4
};

// Timebase of one cycle as the frame timer gives it out.
struct SfdOffsetTimebase {
  std::array<bool, 4> lane_valid{};
  std::array<int, 4> addr{};
  int sym_count = 0;
  bool preamble = false;  // frame state is RX_PREAMBLE
  int pair_phase = 0;     // acquisition's pair phase of the cycle
};

struct SfdOffsetHit {
  uint64_t cycle = 0;  // cycle of the hit output
  int sym = 0;
  int offset = 0;
  int score = 0;
};

class SfdOffsetModel {
 public:
  static constexpr int OFFSETS = 32;
  static constexpr int HISTORY = 16;
  static constexpr int MIN_POSITIONS = 8;  // fewer differential positions switch the search off
  static constexpr int STAMPS = 32;        // symbol of the last capture is kept modulo 32
  static constexpr int D0 = 48;
  static constexpr int HIT_LATENCY = 10;  // timebase cycle of the closing chip to the hit
  static constexpr int BALANCE = 4;       // largest ratio of the two rail sums of a valid entry
  static constexpr int EDGE_LEVEL = 8;    // edge height over the noise estimate
  static constexpr int EDGE_PLACES = HISTORY;  // places at which an edge can bar a window
  static constexpr int SYM_MASK = (1 << 14) - 1;

  explicit SfdOffsetModel(const SfdOffsetConfig& config);

  // One cycle: the timebase seen in this cycle and the two correlator
  // outputs of its chips, {i, q} per chip.
  void step(uint64_t cycle, const SfdOffsetTimebase& timebase, const std::array<std::array<int, 2>, 2>& y);

  std::deque<SfdOffsetHit>& hits() { return hits_; }
  int span() const { return span_; }
  int threshold() const { return threshold_; }
  int nonzero() const { return nonzero_; }
  int64_t level() const { return level_; }
  int barred() const { return barred_; }

 private:
  struct Entry {
    bool valid = false;
    bool negative = false;
  };

  SfdOffsetConfig config_;
  int span_ = 0;
  int ref_addr_ = 0;
  int nonzero_ = 0;
  int threshold_ = 0;
  int64_t level_ = 0;
  int edge_level_ = 0;
  int bar_places_ = 0;  // min(S - 1, 16)
  std::array<Entry, HISTORY> pattern_{};  // position a meets the symbol a before the newest

  bool last_known_ = false;
  int last_u_ = 0;
  bool lane3_valid_ = false;  // lane 3 of the timebase cycle before
  int lane3_addr_ = 0;
  bool open_ = false;
  int window_sym_ = 0;
  bool found_ = false;
  int top_ = 0;
  int top_strength_ = 0;
  int top_offset_ = 0;
  int edge_ = 0;  // largest edge height of the open window
  std::array<int, EDGE_PLACES - 1> edge_before_{};  // of the last windows
  std::array<int, EDGE_PLACES - 1> edge_sym_{};
  int barred_ = 0;  // windows with a passing offset that an edge barred
  std::array<std::array<int, 2>, OFFSETS> last_y_{};
  std::array<bool, OFFSETS> seen_{};
  std::array<int, OFFSETS> stamp_{};
  std::array<std::array<Entry, HISTORY>, OFFSETS> history_{};
  std::deque<SfdOffsetHit> hits_;
};

}  // namespace eu
