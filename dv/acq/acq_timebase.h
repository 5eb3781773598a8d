#pragma once

#include <array>
#include <cstdint>
#include <deque>

namespace eu {

struct StreamCycle {
  bool valid = false;
  std::array<bool, 4> lane_valid{};
  std::array<bool, 4> skip{};
  std::array<int, 4> i{};
  std::array<int, 4> q{};
  std::array<int, 4> phase{};
};

struct TimebaseCycle {
  StreamCycle stream;
  std::array<bool, 4> lane_valid{};
  std::array<int, 4> addr{};
  std::array<bool, 4> sym_start{};
  int sym_count = 0;
  bool detect = false;
  int state = 0;
  std::array<int, 4> lane_frame{};  // frame count of every lane
};

// Frame timebase of the frame timer: addresses follow the stream, a skip
// passes over one address and a detection sets lane 0 to the origin.
class Timebase {
 public:
  static constexpr int LATENCY = 2;

  void arm(int n_samples) {
    n_ = n_samples;
    last_ = n_samples - 1;
    count_ = 0;
  }

  TimebaseCycle step(const StreamCycle& in, bool detect, int origin_addr, int state) {
    TimebaseCycle out;
    out.stream = in;
    out.detect = detect;
    out.state = state;
    bool set = detect;
    const int count_at_start = detect ? 0 : count_;
    for (int lane = 0; lane < 4; ++lane) {
      const bool valid = in.valid && in.lane_valid[lane];
      out.lane_valid[lane] = valid;
      if (!valid) {
        out.addr[lane] = 0;
        out.lane_frame[lane] = set ? 0 : count_;
        continue;
      }
      if (set) {
        int addr = origin_addr;
        if (lane > 0 && in.skip[lane]) addr += 1;
        if (addr >= n_) addr -= n_;
        last_ = addr;
        count_ = 0;
        set = false;
      } else {
        int addr = last_ + (in.skip[lane] ? 2 : 1);
        if (addr >= n_) {
          addr -= n_;
          ++count_;
        }
        last_ = addr;
      }
      out.addr[lane] = last_;
      out.sym_start[lane] = last_ == 0;
      out.lane_frame[lane] = count_;
    }
    out.sym_count = out.lane_valid[0] ? out.lane_frame[0] : count_at_start;
    return out;
  }

  int n() const { return n_; }

 private:
  int n_ = 1024;
  int last_ = 1023;
  int count_ = 0;
};

}  // namespace eu
