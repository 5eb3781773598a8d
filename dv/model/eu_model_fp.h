#pragma once

#include <cstdint>
#include <vector>

#include "eu_model_common.h"
#include "eu_model_pcir.h"

namespace eu {

enum class CirSource { pre = 0, sts = 1 };

constexpr int kGuardTaps = 4;  // W of the sidelobe guard
constexpr int kGuardFarShift = 4;  // extra octaves against the last guard tap

constexpr int kMapTaps = 256;                        // crossing map slots
constexpr int kPreBoundMax = kMapTaps - kD0Samples - 1;  // preamble bound when N > 256
constexpr int kFloorRelMax = 15;     // octaves above the threshold level a tap level keeps

// Facts the engine takes from the register block rather than from the job
struct FpContext {
  std::vector<int> code;  // loaded preamble code, empty before the first arm
  int sts_segs = 1;  // smallest legal STS layout unless a job sets one
  int sts_kchips = 1;
  bool sts_spacing8 = false;
  int delta_log2 = 1;  // element spacing of the loaded frame
};

struct FpJob {
  CirSource src = CirSource::pre;
  int size = 0;
  FpConfig cfg;
  unsigned floor_margin = 0;  // octaves, 0 turns the floor off
  FpContext context;
};

// Worst periodic-autocorrelation sidelobe of a code
struct CodeSidelobe {
  int zero_lag = 0;  // R(0)
  int worst = 0;     // max |R(k)| over k from 1 to L - 1
  int spread = 0;    // floor(log2(R(0)^2 / worst^2)), 0 when worst is 0
  bool equal = false;  // one value of R(k) for every k from 1 to L - 1
};

CodeSidelobe code_sidelobe(const std::vector<int> &code);

// floor(log2 x), 0 for x = 0
int power_level(unsigned __int128 x);

// STS pulses M of the layout
int64_t sts_pulses(const FpContext &context);

// Preamble floor distance in octaves below the peak, or -1 when that floor is
// off. The STS floor follows the noise instead.
int floor_distance(const FpJob &job);

struct FpResult {
  CirSource src = CirSource::pre;
  bool found = false;
  unsigned first_path = 0;  // 10.6
  unsigned peak_idx = 0;
  uint64_t peak_power = 0;
  uint64_t fp_power = 0;
  uint64_t noise = 0;

  bool operator==(const FpResult &other) const {
    return src == other.src && found == other.found && first_path == other.first_path &&
           peak_idx == other.peak_idx && peak_power == other.peak_power &&
           fp_power == other.fp_power && noise == other.noise;
  }
  bool operator!=(const FpResult &other) const { return !(*this == other); }
};

// Values the engine forms from a job
struct FpWindow {
  int tail_exp = 0;
  int bound = 0;
  int start = 0;
  bool wrap = false;  // preamble window covers the whole CIR, so the search wraps
  int lag = 0;        // tail difference lag in taps, 0 for the plain tail mean
  bool cancel = false;  // class means of the tail taken off every tap, classes of the lag
  bool in_tail(int index, const FpJob &job) const;

  // Tail taps whose power or difference power enters the noise sum
  bool in_noise(int index, const FpJob &job) const;

  // Copy class r(i) of a tap, its index modulo the lag, 0 without cancellation
  int residue(int index, const FpJob &job) const;
  bool in_window(int index, const FpJob &job) const;

  // Window taps among the next kGuardTaps indices
  std::vector<int> guard_taps(int index, const FpJob &job) const;

  // Octaves added to the guard shift for guard tap `guard` of tap `index`
  int guard_extra(int index, int guard, const FpJob &job) const;

  // Search start lo for a peak at p
  int low(int peak, const FpJob &job) const;

  // Taps from index `from` up to index `to`, modulo N when the search wraps
  int span(int from, int to, const FpJob &job) const;

  // Index from lo up to the peak, in search order
  bool between(int lo, int index, int peak, const FpJob &job) const;

  // First path f0 from the candidate map: the first candidate from lo on, if it
  // lies no further than the peak, else the peak
  int search(const std::vector<bool> &map, int peak, const FpJob &job, bool *found) const;

  // Path top m, at most four rises from f0 and never past the peak
  template <typename Power>
  int walk(int f0, int peak, const FpJob &job, Power power) const {
    const int limit = std::min(4, span(f0, peak, job));
    int steps = 0;
    while (steps < limit && power(f0 + steps + 1) > power(f0 + steps)) steps++;
    return (f0 + steps) % job.size;
  }
};

FpWindow fp_window(const FpJob &job);

struct FpTrace {
  int peak = 0;
  int low = 0;
  int crossing = 0;  // f0
  int top = 0;       // m
  int offset = 0;
  int crossings = 0;  // window taps at or above the threshold
  int dropped = 0;    // crossings the guard removed
  int dropped_below_peak = 0;  // of those, from lo to p
  int floored = 0;             // crossings under the peak-relative floor
  int floored_below_peak = 0;  // of those, from lo to p
  int floor_level = -1;        // level a tap must reach, -1 with the floor open
  bool cancel = false;         // class means taken off
  uint64_t threshold = 0;      // T, clamped
  uint64_t bar = 0;            // B, copy residual bar
  std::vector<int> reads;  // addresses of the seven reads
};

constexpr int kLagMax = 8;  // longest tail difference lag
constexpr int kCopyBarShift = 2;  // copy residual bar, octaves under the mean lower-tail power

FpResult fp_model(const FpJob &job, const std::vector<Cplx> &taps, FpTrace *trace = nullptr);

// Floor division for any signs
int64_t floor_div(int64_t num, int64_t den);

}  // namespace eu
