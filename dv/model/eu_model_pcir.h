#pragma once

#include <cstdint>
#include <vector>

#include "eu_model_common.h"

namespace eu {

struct FpConfig {
  unsigned thresh_mult = 0;  // u4.4
  unsigned bound = 0;
  unsigned tail_start = 0;
  unsigned tail_log2 = 0;
  unsigned sidelobe_shift = 4;  // zero disables the guard
};

struct PcirConfig {
  int code_len = 15;
  int delta_log2 = 1;
  std::vector<int> code;  // L elements, +1, 0 or -1
  int settle_syms = 0;
  FpConfig fp;

  int delta() const { return 1 << delta_log2; }
  int symbol_samples() const { return 2 * code_len * delta(); }
};

class PcirModel {
 public:
  // Start a new accumulation, as at frame.detect.
  void detect(const PcirConfig &config);

  // A valid timebase lane taken by the unit, in arrival order.
  void lane(int64_t frame, int addr, const Cplx &sample);

  // A decision as seen on the frame interface.
  void decision(int64_t symbol, int dec, bool last);

  // Accumulation dropped before dec_last.
  void drop();

  bool accumulating() const { return state_ == State::accumulate; }
  bool last_seen() const { return state_ == State::done; }
  int64_t last_symbol() const { return last_symbol_; }

  // Code symbol of a lane.
  int64_t symbol_of(int64_t frame, int addr) const;

  // Accumulate, clamp and correlate. Only after dec_last.
  void finish();

  // RESULTS
  std::vector<Cplx> acc;
  std::vector<Cplx> taps;
  bool acc_sat = false;
  bool tap_sat = false;
  int64_t committed = 0;  // committed samples
  int64_t nonzero_weights = 0;

  // Streaming order of the taps and the documented cycle counts
  std::vector<int> stream_order() const;
  int64_t block_cycles() const;
  int64_t correlation_cycles() const;  // job_valid rise to the tap_last handshake
  int64_t offer_after_decision() const;  // dec_last decision to the job_valid rise
  int64_t offer_after_lane() const;  // last lane of symbol K to the job_valid rise

  const PcirConfig &config() const { return config_; }

 private:
  enum class State { idle, accumulate, done };

  struct Entry {
    int64_t symbol;
    Cplx sample;
  };

  PcirConfig config_;
  State state_ = State::idle;
  int64_t last_symbol_ = -1;
  std::vector<std::vector<Entry>> lanes_;  // per address, in arrival order
  std::vector<std::pair<int64_t, int>> weights_;  // (symbol, weight) in arrival order
};

// Streaming order of a preamble CIR for a given size and first-path setup.
std::vector<int> pcir_stream_order(int size, const FpConfig &fp);

}  // namespace eu
