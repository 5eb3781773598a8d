#pragma once

#include <cstdint>
#include <vector>

#include "eu_model_common.h"
#include "eu_model_pcir.h"

namespace eu {

enum class CirSource { pre = 0, sts = 1 };

constexpr int kGuardTaps = 4;  // W of the sidelobe guard

struct FpJob {
  CirSource src = CirSource::pre;
  int size = 0;
  FpConfig cfg;
};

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
  bool in_tail(int index, const FpJob &job) const;
  bool in_window(int index, const FpJob &job) const;

  // Window taps among the next kGuardTaps indices
  std::vector<int> guard_taps(int index, const FpJob &job) const;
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
  std::vector<int> reads;  // addresses of the seven reads
};

FpResult fp_model(const FpJob &job, const std::vector<Cplx> &taps, FpTrace *trace = nullptr);

// Floor division for any signs
int64_t floor_div(int64_t num, int64_t den);

}  // namespace eu
